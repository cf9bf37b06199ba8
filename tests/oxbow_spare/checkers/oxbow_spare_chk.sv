// oxbow_spare_chk: checks across the units of oxbow_spare (section 11): every
// output switchover at the handover strobe and at X = R + H of the reference
// of section 6 (oxbow_spare_sync_ref), the dead window exactly the job's
// DEADTIME, and each make only onto a source warmed up and settled for the
// job's copies. Reads the block's ports and the units' ports between them.
module oxbow_spare_chk
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input logic                                clk_i,
    input logic                                rst_ni,         // the units' synchronized reset
    input logic                                rst_block_ni,   // the block's reset port
    input logic                                sync_i,
    // unit ports between the units: csr timing_o and force_o, sequencer
    // seq_o, sync_point strobes
    input timing_t                             timing_i,
    input logic                                force_i,
    input seq_t                                seq_i,
    input logic                                sync_strobe_i,
    input logic                                free_strobe_i,
    // the block's analog controls
    input logic    [   NUM_CH-1:0]             pri_in_iso_o,
    input logic    [   NUM_CH-1:0]             pri_out_iso_o,
    input logic    [   NUM_CH-1:0]             pri_pwr_dn_o,
    input logic    [NUM_SPARE-1:0]             sp_pwr_en_o,
    input logic    [NUM_SPARE-1:0]             sp_in_en_o,
    input logic    [NUM_SPARE-1:0][NUM_CH-1:0] sp_in_sel_o,
    input logic    [NUM_SPARE-1:0]             sp_out_en_o,
    input logic    [NUM_SPARE-1:0][NUM_CH-1:0] sp_out_sel_o
);

  `include "oxbow_assert.svh"

  localparam int unsigned RUN_W = TIME_W + 2;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;
  localparam int unsigned SINCE_W = TIME_W + 2;

  // ---------------------------------------------------------------------------
  // The reference of section 6, from sync_i and the active H and T
  // ---------------------------------------------------------------------------
  logic [SINCE_W-1:0] ref_since;
  logic [ TIME_W-1:0] ref_ofs;
  logic [ TIME_W-1:0] ref_timeout;
  logic               ref_phaseless;
  logic               ref_missing;
  logic               ref_new;
  logic               ref_first;
  logic               ref_sync_strobe;
  logic               ref_free_strobe;
  logic               ref_missing_ev;
  logic               ref_early_ev;
  logic [        2:0] ref_sync_hist;
  logic [SINCE_W-1:0] ref_prev_since;
  logic [ TIME_W-1:0] ref_prev_ofs;
  logic               ref_prev_phaseless;
  logic               ref_prev_missing;

  oxbow_spare_sync_ref u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sync_i          (sync_i),
      .handover_ofs_i  (timing_i.handover_ofs),
      .sync_timeout_i  (timing_i.sync_timeout),
      .since_o         (ref_since),
      .ofs_o           (ref_ofs),
      .timeout_o       (ref_timeout),
      .phaseless_o     (ref_phaseless),
      .missing_o       (ref_missing),
      .new_ref_o       (ref_new),
      .first_o         (ref_first),
      .sync_strobe_o   (ref_sync_strobe),
      .free_strobe_o   (ref_free_strobe),
      .missing_ev_o    (ref_missing_ev),
      .early_ev_o      (ref_early_ev),
      .sync_hist_o     (ref_sync_hist),
      .prev_since_o    (ref_prev_since),
      .prev_ofs_o      (ref_prev_ofs),
      .prev_phaseless_o(ref_prev_phaseless),
      .prev_missing_o  (ref_prev_missing)
  );

  logic unused_ref;
  assign unused_ref = ^{
      seq_i.kind,
      seq_i.ch,
      seq_i.new_sp,
      seq_i.old_sp,
      ref_timeout,
      ref_new,
      ref_first,
      ref_sync_strobe,
      ref_free_strobe,
      ref_missing_ev,
      ref_early_ev,
      ref_sync_hist
  };

  // ---------------------------------------------------------------------------
  // History
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0] undriven;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      undriven[ch] = pri_out_iso_o[ch];
      for (int sp = 0; sp < NUM_SPARE; sp++) begin
        if (sp_out_en_o[sp] && sp_out_sel_o[sp][ch]) begin
          undriven[ch] = 1'b0;
        end
      end
    end
  end

  // Cycles a condition has held before the current edge, saturating
  function automatic logic [RUN_W-1:0] run_next(logic level, logic [RUN_W-1:0] run);
    if (!level) begin
      return '0;
    end
    return (run == RUN_MAX) ? run : run + RUN_W'(1);
  endfunction

  // The job's copies: the active bank as held before the dispatch edge
  logic       [   TIME_W-1:0]             warmup_q;
  logic       [   TIME_W-1:0]             settle_q;
  logic       [   TIME_W-1:0]             dead_q;
  logic       [   NUM_CH-1:0]             pri_out_iso_p_q;
  logic       [NUM_SPARE-1:0]             sp_out_en_p_q;
  logic       [NUM_SPARE-1:0][NUM_CH-1:0] sp_out_sel_p_q;
  logic       [NUM_SPARE-1:0][NUM_CH-1:0] sp_in_sel_p_q;
  logic       [   NUM_CH-1:0][ RUN_W-1:0] undriven_run_q;
  logic       [   NUM_CH-1:0][ RUN_W-1:0] pri_pwr_run_q;
  logic       [   NUM_CH-1:0][ RUN_W-1:0] pri_in_run_q;
  logic       [NUM_SPARE-1:0][ RUN_W-1:0] sp_pwr_run_q;
  logic       [NUM_SPARE-1:0][ RUN_W-1:0] sp_in_run_q;
  // seq, strobes and FORCE as held before the last edge and the one before
  seq_state_e                             state_p1_q;
  seq_state_e                             state_p2_q;
  logic                                   strobe_taken_p1_q;
  logic                                   strobe_taken_p2_q;
  logic                                   sync_strobe_p1_q;
  logic                                   sync_strobe_p2_q;
  logic                                   forced_p1_q;
  logic                                   forced_p2_q;
  logic                                   force_p1_q;
  logic                                   force_p2_q;

  logic                                   strobe_taken;
  assign strobe_taken = sync_strobe_i || (free_strobe_i && force_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warmup_q          <= WARMUP_RST;
      settle_q          <= SETTLE_RST;
      dead_q            <= DEADTIME_RST;
      pri_out_iso_p_q   <= '0;
      sp_out_en_p_q     <= '0;
      sp_out_sel_p_q    <= '0;
      sp_in_sel_p_q     <= '0;
      undriven_run_q    <= '0;
      pri_pwr_run_q     <= '0;
      pri_in_run_q      <= '0;
      sp_pwr_run_q      <= '0;
      sp_in_run_q       <= '0;
      state_p1_q        <= SEQ_IDLE;
      state_p2_q        <= SEQ_IDLE;
      strobe_taken_p1_q <= 1'b0;
      strobe_taken_p2_q <= 1'b0;
      sync_strobe_p1_q  <= 1'b0;
      sync_strobe_p2_q  <= 1'b0;
      forced_p1_q       <= 1'b0;
      forced_p2_q       <= 1'b0;
      force_p1_q        <= 1'b0;
      force_p2_q        <= 1'b0;
    end else begin
      if (seq_i.state == SEQ_IDLE) begin
        warmup_q <= timing_i.warmup;
        settle_q <= timing_i.settle;
        dead_q   <= timing_i.deadtime;
      end
      pri_out_iso_p_q   <= pri_out_iso_o;
      sp_out_en_p_q     <= sp_out_en_o;
      sp_out_sel_p_q    <= sp_out_sel_o;
      sp_in_sel_p_q     <= sp_in_sel_o;
      state_p1_q        <= seq_i.state;
      state_p2_q        <= state_p1_q;
      strobe_taken_p1_q <= strobe_taken;
      strobe_taken_p2_q <= strobe_taken_p1_q;
      sync_strobe_p1_q  <= sync_strobe_i;
      sync_strobe_p2_q  <= sync_strobe_p1_q;
      forced_p1_q       <= free_strobe_i && force_i;
      forced_p2_q       <= forced_p1_q;
      force_p1_q        <= force_i;
      force_p2_q        <= force_p1_q;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        undriven_run_q[ch] <= run_next(undriven[ch], undriven_run_q[ch]);
        pri_pwr_run_q[ch]  <= run_next(!pri_pwr_dn_o[ch], pri_pwr_run_q[ch]);
        pri_in_run_q[ch]   <= run_next(!pri_in_iso_o[ch], pri_in_run_q[ch]);
      end
      for (int sp = 0; sp < NUM_SPARE; sp++) begin
        sp_pwr_run_q[sp] <= run_next(sp_pwr_en_o[sp], sp_pwr_run_q[sp]);
        // Input on and on the same channel since the run began
        sp_in_run_q[sp] <= run_next(
            sp_in_en_o[sp] && ((sp_in_sel_o[sp] == sp_in_sel_p_q[sp]) || (sp_in_run_q[sp] == '0)),
            sp_in_run_q[sp]
        );
      end
    end
  end

  // A break releases a source from its node, a make connects one
  logic break_edge;
  logic make_edge;
  logic out_change;
  logic at_switchover;
  logic break_at_ref;

  assign break_edge = ((pri_out_iso_o & ~pri_out_iso_p_q) != '0) ||
      ((~sp_out_en_o & sp_out_en_p_q) != '0);
  assign make_edge = ((~pri_out_iso_o & pri_out_iso_p_q) != '0) ||
      ((sp_out_en_o & ~sp_out_en_p_q) != '0);
  assign out_change = (pri_out_iso_o != pri_out_iso_p_q) || (sp_out_en_o != sp_out_en_p_q) ||
      (sp_out_sel_o != sp_out_sel_p_q);
  assign at_switchover = ((state_p1_q == SEQ_DEAD) && (state_p2_q == SEQ_WAIT)) ||
      (state_p1_q == SEQ_OUT);
  // X = R + H of the current reference or of the one it replaced at most
  // two edges ago: real, or free-running with FORCE held before the
  // sequencer's acting edge X - 1
  assign break_at_ref = ((ref_since == SINCE_W'(ref_ofs)) && !ref_phaseless &&
                         (!ref_missing || force_p2_q)) ||
      ((ref_prev_since == SINCE_W'(ref_prev_ofs)) && (ref_since <= SINCE_W'(SYNC_LAT + 1)) &&
       !ref_prev_phaseless && (!ref_prev_missing || force_p2_q));

  // Readiness figures at a make, against the job's copies
  logic [RUN_W-1:0] ready_pwr;
  logic [RUN_W-1:0] ready_in;
  assign ready_pwr = RUN_W'(warmup_q) + RUN_W'(settle_q);
  assign ready_in  = RUN_W'(settle_q);

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  // Switchovers only at the strobe: the break one edge after the sequencer
  // took a strobe in WAIT, at X = R + H; the make DEADTIME edges after it
  `OXB_ASSERT_IMPL(a_break_at_strobe, break_edge,
                   (state_p1_q == SEQ_DEAD) && (state_p2_q == SEQ_WAIT) && strobe_taken_p2_q,
                   clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_break_at_ref, break_edge, break_at_ref, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_make_after_dead, make_edge, state_p1_q == SEQ_OUT, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_out_change_at_switchover, out_change, at_switchover, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_forced_only_with_force, break_edge && !sync_strobe_p2_q, forced_p2_q, clk_i,
                   rst_ni)

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_node_checks
    // The dead window lasts exactly the job's DEADTIME
    `OXB_ASSERT_IMPL(a_dead_window_bound, undriven[ch], undriven_run_q[ch] < RUN_W'(dead_q), clk_i,
                     rst_ni)
    `OXB_ASSERT_IMPL(a_dead_window_exact, !undriven[ch] && (undriven_run_q[ch] != '0),
                     undriven_run_q[ch] == RUN_W'(dead_q), clk_i, rst_ni)
    // A primary made onto its node by a restore has warmed up and settled
    `OXB_ASSERT_IMPL(a_primary_ready_at_make, !pri_out_iso_o[ch] && pri_out_iso_p_q[ch],
                     (pri_pwr_run_q[ch] >= ready_pwr) && (pri_in_run_q[ch] >= ready_in), clk_i,
                     rst_ni)
  end

  for (genvar sp = 0; sp < NUM_SPARE; sp++) begin : g_spare_checks
    // A spare made onto a node has warmed up and settled on that sensor
    `OXB_ASSERT_IMPL(a_spare_ready_at_make, sp_out_en_o[sp] && !sp_out_en_p_q[sp],
                     (sp_pwr_run_q[sp] >= ready_pwr) && (sp_in_run_q[sp] >= ready_in), clk_i,
                     rst_ni)
  end

`ifndef SYNTHESIS
  // Test-plan cover points: reset asserted in every step of every job kind.
  // Sampled at the falling edge of the block's reset, so the step and job are
  // the ones held when it asserted; the units' reset, sampled there too, was
  // released (not the reset at the start); not disabled by reset, unlike the
  // macros.
  `define OXS_RESET_COVER(name, state_c, kind_c) \
    name : cover property (@(negedge rst_block_ni) rst_ni && ($time > 0) && \
      (seq_i.state == state_c) && (seq_i.kind == kind_c));
  `OXS_RESET_COVER(c_reset_in_idle, SEQ_IDLE, JOB_NONE)
  `OXS_RESET_COVER(c_reset_in_replace_warmup, SEQ_WARMUP, JOB_REPLACE)
  `OXS_RESET_COVER(c_reset_in_replace_settle, SEQ_SETTLE, JOB_REPLACE)
  `OXS_RESET_COVER(c_reset_in_replace_wait, SEQ_WAIT, JOB_REPLACE)
  `OXS_RESET_COVER(c_reset_in_replace_dead, SEQ_DEAD, JOB_REPLACE)
  `OXS_RESET_COVER(c_reset_in_replace_out, SEQ_OUT, JOB_REPLACE)
  `OXS_RESET_COVER(c_reset_in_replace_iso_in, SEQ_ISO_IN, JOB_REPLACE)
  `OXS_RESET_COVER(c_reset_in_replace_pwr_dn, SEQ_PWR_DN, JOB_REPLACE)
  `OXS_RESET_COVER(c_reset_in_replace_done, SEQ_DONE, JOB_REPLACE)
  `OXS_RESET_COVER(c_reset_in_restore_warmup, SEQ_WARMUP, JOB_RESTORE)
  `OXS_RESET_COVER(c_reset_in_restore_settle, SEQ_SETTLE, JOB_RESTORE)
  `OXS_RESET_COVER(c_reset_in_restore_wait, SEQ_WAIT, JOB_RESTORE)
  `OXS_RESET_COVER(c_reset_in_restore_dead, SEQ_DEAD, JOB_RESTORE)
  `OXS_RESET_COVER(c_reset_in_restore_out, SEQ_OUT, JOB_RESTORE)
  `OXS_RESET_COVER(c_reset_in_restore_iso_in, SEQ_ISO_IN, JOB_RESTORE)
  `OXS_RESET_COVER(c_reset_in_restore_pwr_dn, SEQ_PWR_DN, JOB_RESTORE)
  `OXS_RESET_COVER(c_reset_in_restore_done, SEQ_DONE, JOB_RESTORE)
  `OXS_RESET_COVER(c_reset_in_move_warmup, SEQ_WARMUP, JOB_MOVE)
  `OXS_RESET_COVER(c_reset_in_move_settle, SEQ_SETTLE, JOB_MOVE)
  `OXS_RESET_COVER(c_reset_in_move_wait, SEQ_WAIT, JOB_MOVE)
  `OXS_RESET_COVER(c_reset_in_move_dead, SEQ_DEAD, JOB_MOVE)
  `OXS_RESET_COVER(c_reset_in_move_out, SEQ_OUT, JOB_MOVE)
  `OXS_RESET_COVER(c_reset_in_move_iso_in, SEQ_ISO_IN, JOB_MOVE)
  `OXS_RESET_COVER(c_reset_in_move_pwr_dn, SEQ_PWR_DN, JOB_MOVE)
  `OXS_RESET_COVER(c_reset_in_move_done, SEQ_DONE, JOB_MOVE)
  `undef OXS_RESET_COVER
`endif

  // ---------------------------------------------------------------------------
  // Formal: the same properties as immediate assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      if (break_edge) begin
        a_break_at_strobe :
        assert ((state_p1_q == SEQ_DEAD) && (state_p2_q == SEQ_WAIT) && strobe_taken_p2_q);
        a_break_at_ref : assert (break_at_ref);
      end
      if (make_edge) begin
        a_make_after_dead : assert (state_p1_q == SEQ_OUT);
      end
      if (out_change) begin
        a_out_change_at_switchover : assert (at_switchover);
      end
      if (break_edge && !sync_strobe_p2_q) begin
        a_forced_only_with_force : assert (forced_p2_q);
      end
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_node_checks_f
    always_comb begin
      if (rst_ni) begin
        if (undriven[ch]) begin
          a_dead_window_bound : assert (undriven_run_q[ch] < RUN_W'(dead_q));
        end
        if (!undriven[ch] && (undriven_run_q[ch] != '0)) begin
          a_dead_window_exact : assert (undriven_run_q[ch] == RUN_W'(dead_q));
        end
        if (!pri_out_iso_o[ch] && pri_out_iso_p_q[ch]) begin
          a_primary_ready_at_make :
          assert ((pri_pwr_run_q[ch] >= ready_pwr) && (pri_in_run_q[ch] >= ready_in));
        end
      end
    end
  end

  for (genvar sp = 0; sp < NUM_SPARE; sp++) begin : g_spare_checks_f
    always_comb begin
      if (rst_ni && sp_out_en_o[sp] && !sp_out_en_p_q[sp]) begin
        a_spare_ready_at_make :
        assert ((sp_pwr_run_q[sp] >= ready_pwr) && (sp_in_run_q[sp] >= ready_in));
      end
    end
  end
`endif

endmodule
