// oxbow_spare_pool: spare health (synchronized spare_fault_i, RETIRE), the
// channel-to-spare map, allocation of the lowest free healthy spare and the
// move request for a channel served by an unhealthy spare.
module oxbow_spare_pool
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic         [NUM_SPARE-1:0] spare_fault_i,   // asynchronous
    input  logic         [NUM_SPARE-1:0] fault_clr_i,     // FAULT W1C, one cycle
    input  seq_t                         seq_i,
    input  logic                         retire_valid_i,  // RETIRE executed at this edge
    input  logic         [     SP_W-1:0] retire_idx_i,
    output map_entry_t   [   NUM_CH-1:0] map_o,
    output spare_state_t [NUM_SPARE-1:0] pool_o,
    output logic                         alloc_valid_o,   // a spare is free and healthy
    output logic         [     SP_W-1:0] alloc_idx_o,     // lowest such spare
    output logic                         move_valid_o,    // a move can start now
    output logic         [     CH_W-1:0] move_ch_o,
    output logic         [     SP_W-1:0] move_old_o,
    output logic                         fault_ev_o       // one cycle from a fault's rise
);

  `include "oxbow_assert.svh"

  // ---------------------------------------------------------------------------
  // Fault synchronizers: a fault first sampled at edge f is seen before f + 2
  // ---------------------------------------------------------------------------
  logic [NUM_SPARE-1:0] fault_sync;

  for (genvar sp = 0; sp < NUM_SPARE; sp++) begin : g_fault_sync
    oxbow_sync_cell u_fault_sync (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (spare_fault_i[sp]),
        .q_o   (fault_sync[sp])
    );
  end

  // ---------------------------------------------------------------------------
  // Pool flops: the map is held per spare, so a spare serves one channel
  // ---------------------------------------------------------------------------
  logic [NUM_SPARE-1:0] serving_d;
  logic [NUM_SPARE-1:0] serving_q;
  logic [NUM_SPARE-1:0][CH_W-1:0] ch_d;
  logic [NUM_SPARE-1:0][CH_W-1:0] ch_q;
  logic [NUM_SPARE-1:0] faulty_d;
  logic [NUM_SPARE-1:0] faulty_q;
  logic [NUM_SPARE-1:0] retired_d;
  logic [NUM_SPARE-1:0] retired_q;
  logic fault_ev_d;
  logic fault_ev_q;

  logic busy;
  logic new_is_spare;
  logic old_is_spare;
  logic done_edge;
  logic [NUM_SPARE-1:0] is_new;
  logic [NUM_SPARE-1:0] is_old;
  logic [NUM_SPARE-1:0] in_seq;
  logic [NUM_SPARE-1:0] retire_hit;

  assign busy = (seq_i.state != SEQ_IDLE);
  assign new_is_spare = (seq_i.kind == JOB_REPLACE) || (seq_i.kind == JOB_MOVE);
  assign old_is_spare = (seq_i.kind == JOB_RESTORE) || (seq_i.kind == JOB_MOVE);
  // The edge leaving DONE updates the map
  assign done_edge = (seq_i.state == SEQ_DONE);

  always_comb begin
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      is_new[sp] = busy && new_is_spare && (seq_i.new_sp == SP_W'(sp));
      is_old[sp] = busy && old_is_spare && (seq_i.old_sp == SP_W'(sp));
      in_seq[sp] = is_new[sp] || is_old[sp];
      retire_hit[sp] = retire_valid_i && (retire_idx_i == SP_W'(sp));
    end
  end

  // Sticky fault; a clear loses against a fault still high
  assign faulty_d   = fault_sync | (faulty_q & ~fault_clr_i);
  assign fault_ev_d = |(fault_sync & ~faulty_q);
  assign retired_d  = retired_q | retire_hit;

  always_comb begin
    serving_d = serving_q;
    ch_d = ch_q;
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      if (done_edge && is_old[sp]) begin
        serving_d[sp] = 1'b0;
        ch_d[sp] = '0;
      end
      if (done_edge && is_new[sp]) begin
        serving_d[sp] = 1'b1;
        ch_d[sp] = seq_i.ch;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serving_q <= '0;
      ch_q <= '0;
      faulty_q <= '0;
      retired_q <= '0;
      fault_ev_q <= 1'b0;
    end else begin
      serving_q <= serving_d;
      ch_q <= ch_d;
      faulty_q <= faulty_d;
      retired_q <= retired_d;
      fault_ev_q <= fault_ev_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation and move: priority picks over at most four spares
  // ---------------------------------------------------------------------------
  logic [NUM_SPARE-1:0] unhealthy;
  logic [NUM_SPARE-1:0] free;
  logic [NUM_SPARE-1:0] unhealthy_serving;

  assign unhealthy = faulty_q | retired_q;
  assign free = ~serving_q & ~unhealthy & ~in_seq;
  assign unhealthy_serving = serving_q & unhealthy;

  always_comb begin
    alloc_idx_o = '0;
    move_old_o  = '0;
    for (int sp = NUM_SPARE - 1; sp >= 0; sp--) begin
      if (free[sp]) begin
        alloc_idx_o = SP_W'(sp);
      end
      if (unhealthy_serving[sp]) begin
        move_old_o = SP_W'(sp);
      end
    end
  end

  always_comb begin
    move_ch_o = '0;
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      if (move_old_o == SP_W'(sp)) begin
        move_ch_o = ch_q[sp];
      end
    end
  end

  assign alloc_valid_o = |free;
  assign move_valid_o  = (|unhealthy_serving) && alloc_valid_o;

  // ---------------------------------------------------------------------------
  // Views: the channel-to-spare map and the pool state
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][NUM_SPARE-1:0] serves;  // spare sp serves channel ch

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      map_o[ch] = '0;
      for (int sp = 0; sp < NUM_SPARE; sp++) begin
        serves[ch][sp] = serving_q[sp] && (ch_q[sp] == CH_W'(ch));
        if (serves[ch][sp]) begin
          map_o[ch].served = 1'b1;
          map_o[ch].unhealthy = map_o[ch].unhealthy | unhealthy[sp];
          map_o[ch].spare = map_o[ch].spare | SP_W'(sp);
        end
      end
    end
  end

  always_comb begin
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      pool_o[sp] = '{
          serving: serving_q[sp],
          faulty: faulty_q[sp],
          retired: retired_q[sp],
          in_seq: in_seq[sp],
          ch: ch_q[sp]
      };
    end
  end

  assign fault_ev_o = fault_ev_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_map_rules
    `OXB_ASSERT_ONEHOT0(a_one_spare_per_channel, serves[ch], clk_i, rst_ni)
  end
  `OXB_ASSERT(a_retired_sticky, ($past(retired_q) & ~retired_q) == '0, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_alloc_free, alloc_valid_o, ((free >> alloc_idx_o) & NUM_SPARE'(1)) != '0,
                   clk_i, rst_ni)
  `OXB_ASSERT_IMPL(
      a_alloc_healthy, alloc_valid_o,
      !pool_o[alloc_idx_o].faulty && !pool_o[alloc_idx_o].retired && !pool_o[alloc_idx_o].in_seq && !pool_o[alloc_idx_o].serving,
      clk_i, rst_ni)
  `OXB_ASSERT_IMPL(
      a_move_from_unhealthy, move_valid_o,
      (((unhealthy_serving >> move_old_o) & NUM_SPARE'(1)) != '0) && (pool_o[move_old_o].ch == move_ch_o),
      clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_map_only_at_done, $past(seq_i.state) != SEQ_DONE, $stable(serving_q)
                   && $stable(ch_q), clk_i, rst_ni)
  for (genvar sp = 0; sp < NUM_SPARE; sp++) begin : g_spare_rules
    `OXB_ASSERT_IMPL(a_ch_zero_when_free, !serving_q[sp], ch_q[sp] == '0, clk_i, rst_ni)
    `OXB_ASSERT_IMPL(a_ch_in_range, serving_q[sp], int'(ch_q[sp]) < int'(NUM_CH), clk_i, rst_ni)
  end
  // RETIRE runs only from IDLE, on a spare in range not yet retired
  `OXB_ASSERT_IMPL(a_retire_legal, retire_valid_i,
                   !busy && (retire_hit != '0) && ((retire_hit & retired_q) == '0), clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_map_known, map_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_pool_known, pool_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_picks_known, {alloc_valid_o, alloc_idx_o, move_valid_o, move_ch_o,
                                    move_old_o, fault_ev_o}, clk_i, rst_ni)

  `OXB_COVER(c_pool_exhausted, !alloc_valid_o, clk_i, rst_ni)
  `OXB_COVER(c_clear_while_fault, |(fault_clr_i & fault_sync & faulty_q), clk_i, rst_ni)
  `OXB_COVER(c_move_due, move_valid_o, clk_i, rst_ni)

endmodule
