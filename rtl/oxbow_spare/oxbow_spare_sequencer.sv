// oxbow_spare_sequencer: dispatches one job at a time (move, waiting request,
// queue head) and walks it through warm-up, settle, strobe wait, dead time
// and isolation, each step timed in cycles by the active timing bank.
module oxbow_spare_sequencer
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  timing_t                      timing_i,        // active bank, frozen while busy
    input  logic                         enable_i,        // CTRL.ENABLE: dispatch allowed
    input  logic                         force_i,         // CTRL.FORCE
    input  logic                         sync_strobe_i,
    input  logic                         free_strobe_i,
    // request queue
    input  logic                         head_valid_i,
    input  cmd_t                         head_i,
    input  logic                         wait_valid_i,
    input  logic         [     CH_W-1:0] wait_ch_i,
    // spare pool
    input  map_entry_t   [   NUM_CH-1:0] map_i,
    input  spare_state_t [NUM_SPARE-1:0] pool_i,
    input  logic                         alloc_valid_i,
    input  logic         [     SP_W-1:0] alloc_idx_i,
    input  logic                         move_valid_i,
    input  logic         [     CH_W-1:0] move_ch_i,
    input  logic         [     SP_W-1:0] move_old_i,
    // state and job (registered)
    output seq_t                         seq_o,
    // dispatch decisions, combinational, acting at the coming edge
    output logic                         head_pop_o,
    output logic                         park_valid_o,
    output logic         [     CH_W-1:0] park_ch_o,
    output logic                         wait_take_o,
    output logic                         retire_valid_o,
    output logic         [     SP_W-1:0] retire_idx_o,
    // events, one cycle from the event edge
    output logic                         done_ev_o,
    output logic                         no_spare_ev_o,
    output logic                         forced_ev_o
);

  `include "oxbow_assert.svh"

  localparam logic [TIME_W-1:0] STEP_LAST = TIME_W'(1);

  seq_t seq_d;
  seq_t seq_q;
  // Step counter: a timed step entered at edge a with N loaded leaves at a + N
  logic [TIME_W-1:0] step_cnt_d;
  logic [TIME_W-1:0] step_cnt_q;
  // The job's copies of SETTLE and DEADTIME (WARMUP goes straight into the
  // counter), taken from the active bank held before the dispatch edge
  logic [TIME_W-1:0] settle_d;
  logic [TIME_W-1:0] settle_q;
  logic [TIME_W-1:0] dead_d;
  logic [TIME_W-1:0] dead_q;
  logic done_ev_d;
  logic done_ev_q;
  logic no_spare_ev_d;
  logic no_spare_ev_q;
  logic forced_ev_d;
  logic forced_ev_q;

  // ---------------------------------------------------------------------------
  // Dispatch: first match wins (move, waiting request, queue head)
  // ---------------------------------------------------------------------------
  logic idle;
  logic dispatch_ok;
  logic head_turn;
  logic head_replace;
  logic head_restore;
  logic head_retire;
  logic take_move;
  logic take_wait;
  logic take_head_replace;
  logic park_head;
  logic take_restore;
  logic take_retire;
  logic [SP_W-1:0] restore_old;

  assign idle = (seq_q.state == SEQ_IDLE);
  assign dispatch_ok = idle && enable_i;
  assign head_replace = head_valid_i && (head_i.op == CMD_REPLACE);
  assign head_restore = head_valid_i && (head_i.op == CMD_RESTORE);
  assign head_retire = head_valid_i && (head_i.op == CMD_RETIRE);

  assign take_move = dispatch_ok && move_valid_i;
  assign take_wait = dispatch_ok && !move_valid_i && wait_valid_i && alloc_valid_i;
  assign head_turn = dispatch_ok && !move_valid_i && !(wait_valid_i && alloc_valid_i);
  assign take_head_replace = head_turn && head_replace && alloc_valid_i;
  assign park_head = head_turn && head_replace && !alloc_valid_i;
  assign take_restore = head_turn && head_restore;
  assign take_retire = head_turn && head_retire;

  // The spare serving the head's channel: the old source of a RESTORE
  always_comb begin
    restore_old = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (head_i.idx == CH_W'(ch)) begin
        restore_old = map_i[ch].spare;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Abort: the new spare of a REPLACE or MOVE faulted before the break
  // ---------------------------------------------------------------------------
  logic new_sp_faulty;
  logic new_is_spare;
  logic before_break;
  logic abort;
  logic strobe_taken;
  logic step_last;

  always_comb begin
    new_sp_faulty = 1'b0;
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      if (seq_q.new_sp == SP_W'(sp)) begin
        new_sp_faulty = pool_i[sp].faulty;
      end
    end
  end

  assign new_is_spare = (seq_q.kind == JOB_REPLACE) || (seq_q.kind == JOB_MOVE);
  assign before_break = (seq_q.state == SEQ_WARMUP) || (seq_q.state == SEQ_SETTLE) ||
      (seq_q.state == SEQ_WAIT);
  assign abort = before_break && new_is_spare && new_sp_faulty;
  assign strobe_taken = sync_strobe_i || (free_strobe_i && force_i);
  assign step_last = (step_cnt_q == STEP_LAST);

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  always_comb begin
    seq_d = seq_q;
    step_cnt_d = step_cnt_q;
    settle_d = settle_q;
    dead_d = dead_q;
    if (idle) begin
      // Loaded at every idle edge, so a dispatch edge leaves the copies of
      // the bank held just before it
      step_cnt_d = timing_i.warmup;
      settle_d = timing_i.settle;
      dead_d = timing_i.deadtime;
      if (take_move) begin
        seq_d = '{
            state: SEQ_WARMUP,
            kind: JOB_MOVE,
            ch: move_ch_i,
            new_sp: alloc_idx_i,
            old_sp: move_old_i
        };
      end else if (take_wait) begin
        seq_d = '{
            state: SEQ_WARMUP,
            kind: JOB_REPLACE,
            ch: wait_ch_i,
            new_sp: alloc_idx_i,
            old_sp: '0
        };
      end else if (take_head_replace) begin
        seq_d = '{
            state: SEQ_WARMUP,
            kind: JOB_REPLACE,
            ch: CH_W'(head_i.idx),
            new_sp: alloc_idx_i,
            old_sp: '0
        };
      end else if (take_restore) begin
        seq_d = '{
            state: SEQ_WARMUP,
            kind: JOB_RESTORE,
            ch: CH_W'(head_i.idx),
            new_sp: '0,
            old_sp: restore_old
        };
      end
    end else if (abort) begin
      // Abort wins over a strobe at the same edge
      seq_d = SEQ_RST;
    end else begin
      unique case (seq_q.state)
        SEQ_WARMUP: begin
          if (step_last) begin
            seq_d.state = SEQ_SETTLE;
            step_cnt_d  = settle_q;
          end else begin
            step_cnt_d = step_cnt_q - TIME_W'(1);
          end
        end
        SEQ_SETTLE: begin
          if (step_last) begin
            seq_d.state = SEQ_WAIT;
          end else begin
            step_cnt_d = step_cnt_q - TIME_W'(1);
          end
        end
        SEQ_WAIT: begin
          if (strobe_taken) begin
            seq_d.state = SEQ_DEAD;
            step_cnt_d  = dead_q;
          end
        end
        SEQ_DEAD: begin
          if (step_last) begin
            seq_d.state = SEQ_OUT;
          end else begin
            step_cnt_d = step_cnt_q - TIME_W'(1);
          end
        end
        SEQ_OUT: seq_d.state = SEQ_ISO_IN;
        SEQ_ISO_IN: seq_d.state = SEQ_PWR_DN;
        SEQ_PWR_DN: seq_d.state = SEQ_DONE;
        // The done edge: the pool updates the map at the same edge
        SEQ_DONE: seq_d = SEQ_RST;
        default: seq_d = SEQ_RST;
      endcase
    end
  end

  assign done_ev_d = (seq_q.state == SEQ_DONE);
  assign no_spare_ev_d = park_head;
  assign forced_ev_d = (seq_q.state == SEQ_WAIT) && !abort && !sync_strobe_i && free_strobe_i &&
      force_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SEQ_RST;
      step_cnt_q <= '0;
      settle_q <= '0;
      dead_q <= '0;
      done_ev_q <= 1'b0;
      no_spare_ev_q <= 1'b0;
      forced_ev_q <= 1'b0;
    end else begin
      seq_q <= seq_d;
      step_cnt_q <= step_cnt_d;
      settle_q <= settle_d;
      dead_q <= dead_d;
      done_ev_q <= done_ev_d;
      no_spare_ev_q <= no_spare_ev_d;
      forced_ev_q <= forced_ev_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign seq_o = seq_q;
  assign head_pop_o = take_head_replace || park_head || take_restore || take_retire;
  // An aborted REPLACE goes back to the wait set, without a NO_SPARE event
  assign park_valid_o = park_head || (abort && (seq_q.kind == JOB_REPLACE));
  assign park_ch_o = park_head ? CH_W'(head_i.idx) : seq_q.ch;
  assign wait_take_o = take_wait;
  assign retire_valid_o = take_retire;
  assign retire_idx_o = SP_W'(head_i.idx);
  assign done_ev_o = done_ev_q;
  assign no_spare_ev_o = no_spare_ev_q;
  assign forced_ev_o = forced_ev_q;

  // Only the faulty bit of the new spare decides an abort; the sync point
  // takes H and T itself
  logic unused_inputs;
  assign unused_inputs = ^{pool_i, timing_i.handover_ofs, timing_i.sync_timeout};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `OXB_ASSERT(a_state_legal, seq_o.state <= SEQ_DONE, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_idle_no_job, seq_o.state == SEQ_IDLE, seq_o == SEQ_RST, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_busy_has_kind, seq_o.state != SEQ_IDLE, seq_o.kind != JOB_NONE, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(
      a_job_in_range, seq_o.state != SEQ_IDLE,
      int'(seq_o.ch) < int'(NUM_CH) && int'(seq_o.new_sp) < int'(NUM_SPARE) && int'(seq_o.old_sp) < int'(NUM_SPARE),
      clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_move_two_spares, seq_o.kind == JOB_MOVE, seq_o.new_sp != seq_o.old_sp, clk_i,
                   rst_ni)
  // One job at a time: a job starts only from IDLE and keeps its fields
  `OXB_ASSERT_IMPL(a_dispatch_from_idle, (seq_o.state == SEQ_WARMUP) && ($past(seq_o.state)
                   != SEQ_WARMUP), $past(seq_o.state) == SEQ_IDLE, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_job_held, (seq_o.state != SEQ_IDLE) && ($past(seq_o.state) != SEQ_IDLE),
                   {seq_o.kind, seq_o.ch, seq_o.new_sp, seq_o.old_sp} == $past
                   ({seq_o.kind, seq_o.ch, seq_o.new_sp, seq_o.old_sp}), clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_decisions_only_idle,
                   head_pop_o || wait_take_o || retire_valid_o || no_spare_ev_d, dispatch_ok,
                   clk_i, rst_ni)
  `OXB_ASSERT_ONEHOT0(a_one_decision, {take_move, take_wait, take_head_replace, park_head,
                                       take_restore, take_retire}, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_spare_job_has_spare, take_move || take_wait || take_head_replace,
                   alloc_valid_i, clk_i, rst_ni)
  // DEAD is entered only from WAIT on a strobe; forced only with FORCE
  `OXB_ASSERT_IMPL(a_dead_from_wait_strobe, (seq_o.state == SEQ_DEAD) && ($past(seq_o.state)
                   != SEQ_DEAD), ($past(seq_o.state) == SEQ_WAIT) && $past
                   (sync_strobe_i || (free_strobe_i && force_i)), clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_forced_with_force, forced_ev_o, $past(force_i && free_strobe_i)
                   && (seq_o.state == SEQ_DEAD), clk_i, rst_ni)
  // From DEAD on a job always completes
  `OXB_ASSERT_NEXT(a_dead_completes, seq_o.state == SEQ_DEAD,
                   (seq_o.state == SEQ_DEAD) || (seq_o.state == SEQ_OUT), clk_i, rst_ni)
  `OXB_ASSERT_NEXT(a_out_completes, seq_o.state == SEQ_OUT, seq_o.state == SEQ_ISO_IN, clk_i,
                   rst_ni)
  `OXB_ASSERT_NEXT(a_iso_in_completes, seq_o.state == SEQ_ISO_IN, seq_o.state == SEQ_PWR_DN, clk_i,
                   rst_ni)
  `OXB_ASSERT_NEXT(a_pwr_dn_completes, seq_o.state == SEQ_PWR_DN, seq_o.state == SEQ_DONE, clk_i,
                   rst_ni)
  `OXB_ASSERT_NEXT(a_done_to_idle, seq_o.state == SEQ_DONE, seq_o.state == SEQ_IDLE, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_restore_no_abort, seq_o.kind == JOB_RESTORE, !abort, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_seq_known, seq_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_decisions_known, {head_pop_o, park_valid_o, park_ch_o, wait_take_o,
                                        retire_valid_o, retire_idx_o}, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_events_known, {done_ev_o, no_spare_ev_o, forced_ev_o}, clk_i, rst_ni)

  `OXB_COVER(c_move, take_move, clk_i, rst_ni)
  `OXB_COVER(c_wait_take, take_wait, clk_i, rst_ni)
  `OXB_COVER(c_head_replace, take_head_replace, clk_i, rst_ni)
  `OXB_COVER(c_park, park_head, clk_i, rst_ni)
  `OXB_COVER(c_restore, take_restore, clk_i, rst_ni)
  `OXB_COVER(c_retire, take_retire, clk_i, rst_ni)
  `OXB_COVER(c_abort_warmup, abort && (seq_q.state == SEQ_WARMUP), clk_i, rst_ni)
  `OXB_COVER(c_abort_settle, abort && (seq_q.state == SEQ_SETTLE), clk_i, rst_ni)
  `OXB_COVER(c_abort_wait, abort && (seq_q.state == SEQ_WAIT), clk_i, rst_ni)
  `OXB_COVER(c_forced, forced_ev_d, clk_i, rst_ni)
  `OXB_COVER(c_strobe_at_settle_end, (seq_q.state == SEQ_SETTLE) && step_last && strobe_taken,
             clk_i, rst_ni)

endmodule
