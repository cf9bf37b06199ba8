// oxbow_spare_request_queue: auto-replace requests and host commands in one
// FIFO, oldest first, one enqueue per edge (command before requests, lower
// channel first), no duplicates; the set of requests waiting for a spare.
module oxbow_spare_request_queue
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic         [   NUM_CH-1:0] spare_req_i,      // level, synchronous
    input  logic         [   NUM_CH-1:0] auto_mask_i,
    input  logic                         cmd_valid_i,      // one cycle per command write
    input  cmd_t                         cmd_i,
    input  seq_t                         seq_i,
    input  map_entry_t   [   NUM_CH-1:0] map_i,
    input  spare_state_t [NUM_SPARE-1:0] pool_i,
    // dispatch decisions of the sequencer, acting at the same edge
    input  logic                         head_pop_i,
    input  logic                         park_valid_i,
    input  logic         [     CH_W-1:0] park_ch_i,
    input  logic                         wait_take_i,
    // candidates offered to the sequencer
    output logic                         head_valid_o,
    output cmd_t                         head_o,
    output logic                         wait_valid_o,
    output logic         [     CH_W-1:0] wait_ch_o,        // lowest waiting channel
    // status
    output ch_state_e    [   NUM_CH-1:0] ch_state_o,
    output logic         [NUM_SPARE-1:0] retire_queued_o,
    output cmd_status_t                  cmd_status_o,
    output logic                         cmd_err_ev_o
);

  `include "oxbow_assert.svh"

  // One entry per channel and one per spare at most: the FIFO never fills
  localparam int unsigned DEPTH = queue_depth(NUM_CH, NUM_SPARE);
  localparam int unsigned AW = queue_aw(NUM_CH, NUM_SPARE);
  localparam int unsigned CNT_W = AW + 1;
  localparam int unsigned ENTRY_W = $bits(cmd_t);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [AW-1:0] wr_ptr_d;
  logic [AW-1:0] wr_ptr_q;
  logic [AW-1:0] rd_ptr_d;
  logic [AW-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_d;
  logic [CNT_W-1:0] count_q;
  logic [NUM_CH-1:0] replace_queued_d;
  logic [NUM_CH-1:0] replace_queued_q;
  logic [NUM_CH-1:0] restore_queued_d;
  logic [NUM_CH-1:0] restore_queued_q;
  logic [NUM_SPARE-1:0] retire_queued_d;
  logic [NUM_SPARE-1:0] retire_queued_q;
  logic [NUM_CH-1:0] waiting_d;
  logic [NUM_CH-1:0] waiting_q;
  cmd_status_t cmd_status_d;
  cmd_status_t cmd_status_q;
  logic cmd_err_ev_d;
  logic cmd_err_ev_q;

  // ---------------------------------------------------------------------------
  // Per-channel state, from flops only (9.4), first match wins
  // ---------------------------------------------------------------------------
  logic busy;
  logic [NUM_CH-1:0] served;
  logic [NUM_CH-1:0] running;

  assign busy = (seq_i.state != SEQ_IDLE);

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      served[ch]  = map_i[ch].served;
      running[ch] = busy && (seq_i.ch == CH_W'(ch));
      if (running[ch] && (seq_i.kind == JOB_REPLACE)) begin
        ch_state_o[ch] = CH_REPLACING;
      end else if (running[ch] && (seq_i.kind == JOB_RESTORE)) begin
        ch_state_o[ch] = CH_RESTORING;
      end else if (running[ch] && (seq_i.kind == JOB_MOVE)) begin
        ch_state_o[ch] = CH_MOVING;
      end else if (restore_queued_q[ch]) begin
        ch_state_o[ch] = CH_RESTORE_QUEUED;
      end else if (replace_queued_q[ch]) begin
        ch_state_o[ch] = CH_QUEUED;
      end else if (waiting_q[ch]) begin
        ch_state_o[ch] = CH_NO_SPARE;
      end else if (map_i[ch].served && map_i[ch].unhealthy) begin
        ch_state_o[ch] = CH_SPARED_FAULTY;
      end else if (map_i[ch].served) begin
        ch_state_o[ch] = CH_SPARED;
      end else begin
        ch_state_o[ch] = CH_NORMAL;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command checks (9.2), decided at the edge that samples cmd_valid
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0] cmd_ch_hit;  // one-hot of the command's channel, zero if out of range
  logic [NUM_SPARE-1:0] cmd_sp_hit;  // same for the spare of a RETIRE
  logic [NUM_SPARE-1:0] retired;
  logic cmd_ch_busy;
  logic cmd_ch_pending;
  logic cmd_ch_served;
  cmd_result_e cmd_result;
  logic cmd_accept;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      cmd_ch_hit[ch] = (cmd_i.idx == IDX_W'(ch));
    end
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      cmd_sp_hit[sp] = (cmd_i.idx == IDX_W'(sp));
      retired[sp] = pool_i[sp].retired;
    end
  end

  assign cmd_ch_busy = |(cmd_ch_hit & running);
  assign cmd_ch_pending = |(cmd_ch_hit & (replace_queued_q | restore_queued_q | waiting_q));
  assign cmd_ch_served = |(cmd_ch_hit & served);

  always_comb begin
    cmd_result = RES_NONE;
    unique case (cmd_i.op)
      CMD_REPLACE, CMD_RESTORE: begin
        if (cmd_ch_hit == '0) begin
          cmd_result = RES_ERR_INDEX;
        end else if (cmd_ch_busy) begin
          cmd_result = RES_ERR_BUSY;
        end else if (cmd_ch_pending) begin
          cmd_result = RES_ERR_QUEUED;
        end else if (cmd_ch_served == (cmd_i.op == CMD_REPLACE)) begin
          // REPLACE needs a channel on its primary, RESTORE one on a spare
          cmd_result = RES_ERR_STATE;
        end else begin
          cmd_result = RES_ACCEPTED;
        end
      end
      CMD_RETIRE: begin
        if (cmd_sp_hit == '0) begin
          cmd_result = RES_ERR_INDEX;
        end else if (|(cmd_sp_hit & retire_queued_q)) begin
          cmd_result = RES_ERR_QUEUED;
        end else if (|(cmd_sp_hit & retired)) begin
          cmd_result = RES_ERR_STATE;
        end else begin
          cmd_result = RES_ACCEPTED;
        end
      end
      default: cmd_result = RES_NONE;
    endcase
  end

  assign cmd_accept = cmd_valid_i && (cmd_result == RES_ACCEPTED);

  always_comb begin
    cmd_status_d = cmd_status_q;
    if (cmd_valid_i) begin
      cmd_status_d = '{result: cmd_result, op: cmd_i.op, idx: cmd_i.idx};
    end
  end

  assign cmd_err_ev_d = cmd_valid_i && (cmd_result != RES_ACCEPTED);

  // ---------------------------------------------------------------------------
  // Auto requests: eligible only from NORMAL, lowest channel first
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0] auto_eligible;
  logic auto_valid;
  logic [CH_W-1:0] auto_ch;
  logic [NUM_CH-1:0] auto_hit;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      auto_eligible[ch] = spare_req_i[ch] && auto_mask_i[ch] && (ch_state_o[ch] == CH_NORMAL);
    end
  end

  always_comb begin
    auto_ch = '0;
    for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
      if (auto_eligible[ch]) begin
        auto_ch = CH_W'(ch);
      end
    end
  end

  assign auto_valid = |auto_eligible;

  // Only the picked channel is written this edge; the others wait
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      auto_hit[ch] = auto_valid && (auto_ch == CH_W'(ch));
    end
  end

  // ---------------------------------------------------------------------------
  // FIFO: an accepted command takes the write, else the picked request
  // ---------------------------------------------------------------------------
  logic wr_en;
  cmd_t wr_entry;
  logic [ENTRY_W-1:0] rd_data;
  cmd_t head;
  logic [NUM_CH-1:0] head_ch_hit;
  logic [NUM_SPARE-1:0] head_sp_hit;

  assign wr_en = cmd_accept || auto_valid;
  assign wr_entry = cmd_accept ? cmd_i : '{op: CMD_REPLACE, idx: IDX_W'(auto_ch)};

  oxbow_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(wr_entry),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(rd_data)
  );

  assign head_valid_o = (count_q != '0);
  // An empty FIFO offers a zero entry rather than a stale word
  assign head = head_valid_o ? cmd_t'(rd_data) : '0;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      head_ch_hit[ch] = (head.idx == IDX_W'(ch));
    end
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      head_sp_hit[sp] = (head.idx == IDX_W'(sp));
    end
  end

  assign wr_ptr_d = wr_en ? wr_ptr_q + AW'(1) : wr_ptr_q;
  assign rd_ptr_d = head_pop_i ? rd_ptr_q + AW'(1) : rd_ptr_q;
  assign count_d  = count_q + CNT_W'(wr_en) - CNT_W'(head_pop_i);

  // ---------------------------------------------------------------------------
  // Queued bits and the wait set
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0] park_hit;
  logic [NUM_CH-1:0] wait_lowest;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      park_hit[ch] = park_valid_i && (park_ch_i == CH_W'(ch));
    end
  end

  always_comb begin
    wait_ch_o = '0;
    for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
      if (waiting_q[ch]) begin
        wait_ch_o = CH_W'(ch);
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      wait_lowest[ch] = waiting_q[ch] && (wait_ch_o == CH_W'(ch));
    end
  end

  assign wait_valid_o = |waiting_q;

  always_comb begin
    replace_queued_d = replace_queued_q;
    restore_queued_d = restore_queued_q;
    retire_queued_d  = retire_queued_q;
    if (head_pop_i) begin
      unique case (head.op)
        CMD_REPLACE: replace_queued_d = replace_queued_d & ~head_ch_hit;
        CMD_RESTORE: restore_queued_d = restore_queued_d & ~head_ch_hit;
        CMD_RETIRE:  retire_queued_d = retire_queued_d & ~head_sp_hit;
        default:     ;
      endcase
    end
    // A new entry never names the popped channel or spare: both were queued
    if (cmd_accept) begin
      unique case (cmd_i.op)
        CMD_REPLACE: replace_queued_d = replace_queued_d | cmd_ch_hit;
        CMD_RESTORE: restore_queued_d = restore_queued_d | cmd_ch_hit;
        CMD_RETIRE:  retire_queued_d = retire_queued_d | cmd_sp_hit;
        default:     ;
      endcase
    end else if (auto_valid) begin
      replace_queued_d = replace_queued_d | auto_hit;
    end
  end

  // park and wait_take never act at the same edge (dispatch ranks 2 and 4)
  assign waiting_d = (waiting_q | park_hit) & ~(wait_take_i ? wait_lowest : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      replace_queued_q <= '0;
      restore_queued_q <= '0;
      retire_queued_q <= '0;
      waiting_q <= '0;
      cmd_status_q <= '0;
      cmd_err_ev_q <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q <= count_d;
      replace_queued_q <= replace_queued_d;
      restore_queued_q <= restore_queued_d;
      retire_queued_q <= retire_queued_d;
      waiting_q <= waiting_d;
      cmd_status_q <= cmd_status_d;
      cmd_err_ev_q <= cmd_err_ev_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign head_o = head;
  assign retire_queued_o = retire_queued_q;
  assign cmd_status_o = cmd_status_q;
  assign cmd_err_ev_o = cmd_err_ev_q;

  // The pool's view is read for RETIRE's retired check only; the job's new
  // and old spares play no part in a channel's state
  logic unused_inputs;
  assign unused_inputs = ^{pool_i, map_i, seq_i};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `OXB_ASSERT_IMPL(a_no_write_full, wr_en, count_q < CNT_W'(DEPTH), clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_no_pop_empty, head_pop_i, head_valid_o, clk_i, rst_ni)
  `OXB_ASSERT(
      a_one_pending_per_channel,
      ((replace_queued_q & restore_queued_q) | (replace_queued_q & waiting_q) | (restore_queued_q & waiting_q)) == '0,
      clk_i, rst_ni)
  `OXB_ASSERT(a_count_is_queued_bits, int'(count_q) == ($countones(replace_queued_q) + $countones
              (restore_queued_q) + $countones(retire_queued_q)), clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_wait_take_valid, wait_take_i, wait_valid_o, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_park_new_bit, park_valid_i, (park_hit & waiting_q) == '0 && park_hit != '0,
                   clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_park_not_with_take, park_valid_i, !wait_take_i, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_cmd_has_op, cmd_valid_i, cmd_i.op != CMD_NONE, clk_i, rst_ni)
  // The head's bit is set, so a pop clears exactly one pending bit
  `OXB_ASSERT_IMPL(a_head_replace_bit, head_valid_o && (head_o.op == CMD_REPLACE),
                   (head_ch_hit & replace_queued_q) != '0, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_head_restore_bit, head_valid_o && (head_o.op == CMD_RESTORE),
                   (head_ch_hit & restore_queued_q) != '0, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_head_retire_bit, head_valid_o && (head_o.op == CMD_RETIRE),
                   (head_sp_hit & retire_queued_q) != '0, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_head_op_legal, head_valid_o, head_o.op != CMD_NONE, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_head_known, {head_valid_o, head_o, wait_valid_o, wait_ch_o}, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_status_known, {ch_state_o, retire_queued_o, cmd_status_o, cmd_err_ev_o},
                    clk_i, rst_ni)

  `OXB_COVER(c_cmd_and_auto, cmd_accept && auto_valid, clk_i, rst_ni)
  `OXB_COVER(c_auto_tie, $countones(auto_eligible) > 1, clk_i, rst_ni)
  `OXB_COVER(c_write_and_pop, wr_en && head_pop_i, clk_i, rst_ni)
  `OXB_COVER(c_err_index, cmd_valid_i && (cmd_result == RES_ERR_INDEX), clk_i, rst_ni)
  `OXB_COVER(c_err_busy, cmd_valid_i && (cmd_result == RES_ERR_BUSY), clk_i, rst_ni)
  `OXB_COVER(c_err_queued, cmd_valid_i && (cmd_result == RES_ERR_QUEUED), clk_i, rst_ni)
  `OXB_COVER(c_err_state, cmd_valid_i && (cmd_result == RES_ERR_STATE), clk_i, rst_ni)

endmodule
