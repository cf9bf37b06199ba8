// oxbow_spare_sequencer_chk: step durations of oxbow_spare_sequencer against
// the job's copies of WARMUP, SETTLE and DEADTIME (section 7.1), taken from
// the unit's timing port as held before the dispatch edge.
module oxbow_spare_sequencer_chk
  import oxbow_spare_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input timing_t timing_i,
    input seq_t    seq_o
);

  `include "oxbow_assert.svh"

  localparam int unsigned RUN_W = TIME_W + 1;
  localparam logic [RUN_W-1:0] RUN_ONE = RUN_W'(1);
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  // History: the job's copies (taken at each idle edge, so a dispatch edge
  // leaves the bank held before it), the step before the last edge and the
  // edges the current step has lasted
  logic       [TIME_W-1:0] warmup_q;
  logic       [TIME_W-1:0] settle_q;
  logic       [TIME_W-1:0] dead_q;
  seq_state_e              prev_state_q;
  logic       [ RUN_W-1:0] run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warmup_q     <= '0;
      settle_q     <= '0;
      dead_q       <= '0;
      prev_state_q <= SEQ_IDLE;
      run_q        <= '0;
    end else begin
      if (seq_o.state == SEQ_IDLE) begin
        warmup_q <= timing_i.warmup;
        settle_q <= timing_i.settle;
        dead_q   <= timing_i.deadtime;
      end
      prev_state_q <= seq_o.state;
      if (seq_o.state != prev_state_q) begin
        run_q <= RUN_ONE;
      end else if (run_q != RUN_MAX) begin
        run_q <= run_q + RUN_ONE;
      end
    end
  end

  // A step left normally (not by an abort to IDLE) lasted exactly its time
  logic step_left;
  logic step_changed;
  logic one_cycle_prev;
  logic copies_at_minima;

  assign step_changed = (seq_o.state != prev_state_q);
  assign step_left = step_changed && (seq_o.state != SEQ_IDLE);
  assign one_cycle_prev = (prev_state_q == SEQ_OUT) || (prev_state_q == SEQ_ISO_IN) ||
      (prev_state_q == SEQ_PWR_DN) || (prev_state_q == SEQ_DONE);
  assign copies_at_minima = (warmup_q >= WARMUP_MIN) && (settle_q >= SETTLE_MIN) &&
      (dead_q >= DEADTIME_MIN);

  // H and T go to the sync point and only the step is timed: the job's
  // fields are checked in the unit itself
  logic unused_timing;
  assign unused_timing = ^{timing_i.handover_ofs, timing_i.sync_timeout, seq_o.kind, seq_o.ch,
                          seq_o.new_sp, seq_o.old_sp};

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  `OXB_ASSERT_IMPL(a_warmup_length, step_left && (prev_state_q == SEQ_WARMUP),
                   run_q == RUN_W'(warmup_q), clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_settle_length, step_left && (prev_state_q == SEQ_SETTLE),
                   run_q == RUN_W'(settle_q), clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_dead_length, step_left && (prev_state_q == SEQ_DEAD), run_q == RUN_W'(dead_q),
                   clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_one_cycle_steps, step_changed && one_cycle_prev, run_q == RUN_ONE, clk_i,
                   rst_ni)
  `OXB_ASSERT_IMPL(a_copies_at_minima, seq_o.state != SEQ_IDLE, copies_at_minima, clk_i, rst_ni)

  // Test-plan cover points: every step of every job kind
  `OXB_COVER(c_replace_warmup, (seq_o.state == SEQ_WARMUP) && (seq_o.kind == JOB_REPLACE), clk_i,
             rst_ni)
  `OXB_COVER(c_replace_settle, (seq_o.state == SEQ_SETTLE) && (seq_o.kind == JOB_REPLACE), clk_i,
             rst_ni)
  `OXB_COVER(c_replace_wait, (seq_o.state == SEQ_WAIT) && (seq_o.kind == JOB_REPLACE), clk_i,
             rst_ni)
  `OXB_COVER(c_replace_dead, (seq_o.state == SEQ_DEAD) && (seq_o.kind == JOB_REPLACE), clk_i,
             rst_ni)
  `OXB_COVER(c_replace_out, (seq_o.state == SEQ_OUT) && (seq_o.kind == JOB_REPLACE), clk_i, rst_ni)
  `OXB_COVER(c_replace_iso_in, (seq_o.state == SEQ_ISO_IN) && (seq_o.kind == JOB_REPLACE), clk_i,
             rst_ni)
  `OXB_COVER(c_replace_pwr_dn, (seq_o.state == SEQ_PWR_DN) && (seq_o.kind == JOB_REPLACE), clk_i,
             rst_ni)
  `OXB_COVER(c_replace_done, (seq_o.state == SEQ_DONE) && (seq_o.kind == JOB_REPLACE), clk_i,
             rst_ni)
  `OXB_COVER(c_restore_warmup, (seq_o.state == SEQ_WARMUP) && (seq_o.kind == JOB_RESTORE), clk_i,
             rst_ni)
  `OXB_COVER(c_restore_settle, (seq_o.state == SEQ_SETTLE) && (seq_o.kind == JOB_RESTORE), clk_i,
             rst_ni)
  `OXB_COVER(c_restore_wait, (seq_o.state == SEQ_WAIT) && (seq_o.kind == JOB_RESTORE), clk_i,
             rst_ni)
  `OXB_COVER(c_restore_dead, (seq_o.state == SEQ_DEAD) && (seq_o.kind == JOB_RESTORE), clk_i,
             rst_ni)
  `OXB_COVER(c_restore_out, (seq_o.state == SEQ_OUT) && (seq_o.kind == JOB_RESTORE), clk_i, rst_ni)
  `OXB_COVER(c_restore_iso_in, (seq_o.state == SEQ_ISO_IN) && (seq_o.kind == JOB_RESTORE), clk_i,
             rst_ni)
  `OXB_COVER(c_restore_pwr_dn, (seq_o.state == SEQ_PWR_DN) && (seq_o.kind == JOB_RESTORE), clk_i,
             rst_ni)
  `OXB_COVER(c_restore_done, (seq_o.state == SEQ_DONE) && (seq_o.kind == JOB_RESTORE), clk_i,
             rst_ni)
  `OXB_COVER(c_move_warmup, (seq_o.state == SEQ_WARMUP) && (seq_o.kind == JOB_MOVE), clk_i, rst_ni)
  `OXB_COVER(c_move_settle, (seq_o.state == SEQ_SETTLE) && (seq_o.kind == JOB_MOVE), clk_i, rst_ni)
  `OXB_COVER(c_move_wait, (seq_o.state == SEQ_WAIT) && (seq_o.kind == JOB_MOVE), clk_i, rst_ni)
  `OXB_COVER(c_move_dead, (seq_o.state == SEQ_DEAD) && (seq_o.kind == JOB_MOVE), clk_i, rst_ni)
  `OXB_COVER(c_move_out, (seq_o.state == SEQ_OUT) && (seq_o.kind == JOB_MOVE), clk_i, rst_ni)
  `OXB_COVER(c_move_iso_in, (seq_o.state == SEQ_ISO_IN) && (seq_o.kind == JOB_MOVE), clk_i, rst_ni)
  `OXB_COVER(c_move_pwr_dn, (seq_o.state == SEQ_PWR_DN) && (seq_o.kind == JOB_MOVE), clk_i, rst_ni)
  `OXB_COVER(c_move_done, (seq_o.state == SEQ_DONE) && (seq_o.kind == JOB_MOVE), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Formal: the same properties as immediate assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      if (step_left && (prev_state_q == SEQ_WARMUP)) begin
        a_warmup_length : assert (run_q == RUN_W'(warmup_q));
      end
      if (step_left && (prev_state_q == SEQ_SETTLE)) begin
        a_settle_length : assert (run_q == RUN_W'(settle_q));
      end
      if (step_left && (prev_state_q == SEQ_DEAD)) begin
        a_dead_length : assert (run_q == RUN_W'(dead_q));
      end
      if (step_changed && one_cycle_prev) begin
        a_one_cycle_steps : assert (run_q == RUN_ONE);
      end
      if (seq_o.state != SEQ_IDLE) begin
        a_copies_at_minima : assert (copies_at_minima);
      end
    end
  end
`endif

endmodule
