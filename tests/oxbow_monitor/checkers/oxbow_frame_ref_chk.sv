// oxbow_frame_ref_chk: the frame-start reference model of the specification
// (section 4.3: frames spaced by FRAME_SPACING, deferred frame start, busy
// window over overlapping frames) and the slot history, checked against
// oxbow_frame_sched's ports. Bound into every frame_sched instance; the formal
// harness instantiates it too and reads the model state from its outputs.
module oxbow_frame_ref_chk
  import oxbow_monitor_pkg::*;
#(
    parameter int unsigned NUM_CH = 16,
    parameter int unsigned DAC_BITS = 10,
    parameter int unsigned SETTLE_CYC = 16,
    parameter int unsigned SM_SETTINGS = 4,
    parameter int unsigned SYNC_OFS = 256,
    // Widths of the model state: frame time one bit over FRAME_PERIOD (it
    // saturates, so no wrap fakes a deadline), edge ages over the largest
    // legal slot (6,208 edges) and connect counts up to 16 and beyond
    localparam int unsigned T_W = PERIOD_W + 1,
    localparam int unsigned AGE_W = 14,
    localparam int unsigned CNT_W = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sync_i,
    input logic enable_i,
    input logic [PERIOD_W-1:0] frame_period_i,
    input timebase_t tb_o,
    input frame_state_t frame_o,
    input logic sync_early_o,
    input logic sync_missing_o,
    // Model state after the last edge, for a harness (open in the bind)
    output logic [T_W-1:0] ref_t_o,  // frame time t of the last edge
    output logic ref_valid_o,  // a real or virtual frame counts
    output logic ref_real_o,  // the current frame has slots
    output logic [T_W-1:0] ref_prev_t_o,  // frame time of the last edge in the frame before
    output logic ref_prev_live_o,  // the frame before has slots, its busy window runs
    output logic ref_pend_o,  // a decided frame waits for its frame start
    output logic ref_started_o,  // the latest frame has had its frame start
    output logic ref_t3_o,  // the coming edge is t = T_FRAME_START of a new frame
    output logic ref_act_o,  // the coming edge is a frame-start edge
    output logic ref_act_free_o,  // the frame decided last is free-running
    output logic ref_seen_o,  // a frame start since reset
    output logic ref_busy_o,  // LIVE.RUNNING as specified
    output logic ref_stopped_o,
    output logic ref_free_run_o,
    output logic [2:0] ref_sync_hist_o,  // sync_i at the last three edges
    output logic ref_strobe_o,  // the last edge was a connect edge
    output logic ref_disc_o,  // the last edge was a disconnect edge
    output logic [AGE_W-1:0] ref_age_o,  // last edge minus the connect before it
    output logic [CNT_W-1:0] ref_cnt_o  // connects of the frame before the last edge
);

  `include "oxbow_assert.svh"

  // ---------------------------------------------------------------------------
  // Schedule figures from the specification's formulas (section 2)
  // ---------------------------------------------------------------------------
  localparam int unsigned CONNECT_CYC_SPEC = 32;
  localparam int unsigned REPORT_CYC_SPEC = 32;
  localparam int unsigned STEPS_SPEC = SM_SETTINGS * 2 * DAC_BITS;
  localparam int unsigned DISCONNECT_SPEC = CONNECT_CYC_SPEC + STEPS_SPEC * SETTLE_CYC;
  localparam int unsigned SLOT_CYC_SPEC = DISCONNECT_SPEC + REPORT_CYC_SPEC;
  localparam int unsigned FRAME_CYC_SPEC = NUM_CH * SLOT_CYC_SPEC;
  localparam int unsigned FRAME_BUSY_SPEC = SYNC_OFS + FRAME_CYC_SPEC;
  localparam int unsigned SYNC_LAT_SPEC = 2;
  localparam int unsigned T_FRAME_START_SPEC = SYNC_LAT_SPEC + 1;
  // Shortest frame spacing: the slots' length, longer only where the sync
  // offset is as long as the slots (one edge past slot 0's connect)
  localparam int unsigned FRAME_SPACING_SPEC =
      (SYNC_OFS >= FRAME_CYC_SPEC) ? SYNC_OFS + 1 : FRAME_CYC_SPEC;

  localparam logic [T_W-1:0] T_MAX = '1;
  localparam logic [T_W-1:0] T_ONE = T_W'(1);
  localparam logic [T_W-1:0] T_ACT = T_W'(SYNC_LAT_SPEC);
  localparam logic [T_W-1:0] T_START = T_W'(T_FRAME_START_SPEC);
  localparam logic [T_W-1:0] T_SLOT0 = T_W'(SYNC_OFS);
  localparam logic [T_W-1:0] T_SPACING = T_W'(FRAME_SPACING_SPEC);
  localparam logic [T_W-1:0] T_BUSY = T_W'(FRAME_BUSY_SPEC);
  localparam logic [T_W-1:0] T_BUSY_LAST = T_W'(FRAME_BUSY_SPEC + SYNC_LAT_SPEC - 1);
  localparam logic [PERIOD_W-1:0] P_SPACING = PERIOD_W'(FRAME_SPACING_SPEC);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_SLOT = AGE_W'(SLOT_CYC_SPEC);
  localparam logic [AGE_W-1:0] AGE_DISCONNECT = AGE_W'(DISCONNECT_SPEC);
  localparam logic [CNT_W-1:0] CNT_ALL = CNT_W'(NUM_CH);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  // Record pushes and trim update in the slot (section 4.2)
  localparam int unsigned C_PUSH_OFS_SPEC = DISCONNECT_SPEC + 4;
  localparam int unsigned C_PUSH_DLY_SPEC = DISCONNECT_SPEC + 5;
  localparam int unsigned C_SLOT_DONE_SPEC = C_PUSH_DLY_SPEC + 1;
  // Frame time of the last slot's C_SLOT_DONE edge, the latest frame start
  // of the frame after, and the frame time t_q holds two edges before that
  // edge, when act_d is decided
  localparam int unsigned T_DONE_SPEC = FRAME_BUSY_SPEC - SLOT_CYC_SPEC + C_SLOT_DONE_SPEC;
  localparam logic [T_W-1:0] T_DONE_PRE = T_W'(T_DONE_SPEC - 2);

  // ---------------------------------------------------------------------------
  // Frame-start model. After edge e: sync_hist_q[0] is sync_i as sampled at
  // e, t_q the frame time of e in the latest frame (the one decided last). A
  // sync sampled at edge s is decided at s + SYNC_LAT from the frame time of
  // s and becomes t = 0; it is accepted at t >= FRAME_SPACING of the current
  // frame and flagged early below. A free-running frame's reference edge is
  // the first edge whose frame time reaches P = max(FRAME_PERIOD,
  // FRAME_SPACING); a deadline passed with ENABLE = 0 in a busy window starts
  // its frame at the first edge decided with ENABLE = 1.
  // Leaving reset or STOPPED with ENABLE set starts a virtual frame (no
  // slots, no busy window) at t = T_FRAME_START.
  //
  // Frames overlap: a new frame's reference may lie in the previous frame's
  // tail (t >= FRAME_SPACING, before its busy window ends). prev_t_q counts the
  // previous frame's time on from the decision edge while prev_live_q says
  // that frame has slots and its busy window is not over. The new frame's
  // frame-start edge is its t = 3, or, while the previous frame's last slot
  // has not reached C_SLOT_DONE, that edge (previous frame time T_DONE =
  // FRAME_BUSY - SLOT_CYC + C_SLOT_DONE), which is the specification's
  // max(T_FRAME_START, FRAME_BUSY - (SLOT_CYC - C_SLOT_DONE) - t_r); pend_q
  // marks a decided frame whose frame start is still to come. Only the frame
  // before the latest is kept: a new decision needs t >= FRAME_SPACING +
  // SYNC_LAT >= SYNC_OFS - 1 of the latest frame, when the latest frame has
  // started (at t <= max(T_FRAME_START, SYNC_OFS - 26)), so its busy window,
  // which ends after any earlier one, covers the earlier frames' RUNNING, and
  // the new frame start waits for the latest frame's last slot.
  // ---------------------------------------------------------------------------
  logic [         2:0] sync_hist_q;
  logic [     T_W-1:0] t_q;
  logic                valid_q;
  logic                real_q;
  logic [     T_W-1:0] prev_t_q;
  logic                prev_live_q;
  logic                pend_q;
  logic                started_q;
  logic                t3_q;
  logic                act_q;
  logic                act_free_q;
  logic                free_run_q;
  logic                stopped_q;
  logic                seen_q;

  logic                sync_rise;
  logic [     T_W-1:0] sample_t;
  logic                sample_early;
  logic [PERIOD_W-1:0] period_clamped;
  logic                deadline;
  logic                accept_sync;
  logic                start_free;
  logic                start_frame;
  logic                start_virtual;
  logic [     T_W-1:0] t_d;
  logic                real_d;
  logic [     T_W-1:0] prev_t_d;
  logic                prev_live_d;
  logic                act_d;
  logic                pend_d;
  logic                started_d;
  logic                busy_d;
  logic                valid_d;
  logic                busy;
  logic                exp_sync_early;

  // The decision at the coming edge concerns the sync sampled one edge ago
  assign sync_rise = sync_hist_q[1] && !sync_hist_q[2];
  assign sample_t = t_q - T_ONE;
  assign sample_early = valid_q && real_q && (sample_t < T_SPACING);
  assign period_clamped = (frame_period_i > P_SPACING) ? frame_period_i : P_SPACING;
  assign deadline = valid_q && (sample_t >= T_W'(period_clamped));
  assign accept_sync = sync_rise && enable_i && !sample_early;
  assign start_free = deadline && enable_i && !accept_sync;
  assign start_frame = accept_sync || start_free;
  assign start_virtual = !valid_q && enable_i && !accept_sync;

  always_comb begin
    t_d         = t_q;
    real_d      = real_q;
    prev_t_d    = prev_t_q;
    prev_live_d = prev_live_q;
    if (prev_live_q) begin
      prev_t_d    = prev_t_q + T_ONE;
      prev_live_d = (prev_t_q < T_BUSY_LAST);
    end
    if (start_frame) begin
      t_d         = T_ACT;
      real_d      = 1'b1;
      // the decision edge in the time of the frame decided before
      prev_t_d    = (t_q == T_MAX) ? T_MAX : t_q + T_ONE;
      prev_live_d = valid_q && real_q && (t_q < T_BUSY_LAST);
    end else if (start_virtual) begin
      t_d         = T_START;
      real_d      = 1'b0;
      prev_live_d = 1'b0;
    end else if (valid_q && (t_q != T_MAX)) begin
      t_d = t_q + T_ONE;
    end
  end

  // Frame-start edge: the edge after the decision (t = 3) unless the
  // previous frame's last slot reaches C_SLOT_DONE later; act_d says the
  // edge after the coming one is the frame-start edge
  always_comb begin
    act_d = 1'b0;
    if (start_frame) begin
      act_d = !prev_live_d || (t_q >= T_DONE_PRE);
    end else if (pend_q) begin
      act_d = (prev_t_q >= T_DONE_PRE);
    end
  end
  assign pend_d = (start_frame || pend_q) && !act_d;
  assign started_d = act_q || (started_q && !start_frame && !start_virtual);

  // Busy window as frame_sched reports it: from a frame's frame-start edge to
  // its FRAME_BUSY + 2, the union over the latest and the previous frame
  assign busy_d = (real_d && started_d && (t_d <= T_BUSY_LAST)) || prev_live_d;
  assign valid_d = enable_i || busy_d;
  assign busy = (real_q && started_q && (t_q <= T_BUSY_LAST)) || prev_live_q;
  assign exp_sync_early = sync_rise && sample_early;

  // ---------------------------------------------------------------------------
  // Slot history on the timebase strobes. strobe_q / disc_q: the last edge
  // was a connect / disconnect edge; age_q: the last edge minus the connect
  // edge before it; cnt_q: connects of the current frame before the last
  // edge. since_q / in_frame_q: the same age and "a connect since the frame
  // start" one edge earlier, for the checks on the timebase itself.
  // ---------------------------------------------------------------------------
  logic             strobe_q;
  logic             disc_q;
  logic [AGE_W-1:0] age_q;
  logic [CNT_W-1:0] cnt_q;
  logic [AGE_W-1:0] since_q;
  logic             in_frame_q;
  logic             slot_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_hist_q <= '0;
      t_q         <= '0;
      valid_q     <= 1'b0;
      real_q      <= 1'b0;
      prev_t_q    <= '0;
      prev_live_q <= 1'b0;
      pend_q      <= 1'b0;
      started_q   <= 1'b0;
      t3_q        <= 1'b0;
      act_q       <= 1'b0;
      act_free_q  <= 1'b0;
      free_run_q  <= 1'b0;
      stopped_q   <= 1'b0;
      seen_q      <= 1'b0;
      strobe_q    <= 1'b0;
      disc_q      <= 1'b0;
      age_q       <= AGE_MAX;
      cnt_q       <= '0;
      since_q     <= AGE_MAX;
      in_frame_q  <= 1'b0;
    end else begin
      sync_hist_q <= {sync_hist_q[1:0], sync_i};
      t_q         <= t_d;
      valid_q     <= valid_d;
      real_q      <= real_d;
      prev_t_q    <= prev_t_d;
      prev_live_q <= prev_live_d;
      pend_q      <= pend_d;
      started_q   <= started_d;
      stopped_q   <= !valid_d;
      t3_q        <= start_frame;
      act_q       <= act_d;
      if (start_frame) begin
        act_free_q <= start_free;
      end
      if (act_q) begin
        free_run_q <= act_free_q;
        seen_q     <= 1'b1;
      end
      strobe_q <= tb_o.connect;
      disc_q   <= tb_o.disconnect;
      if (strobe_q) begin
        age_q <= AGE_W'(1);
      end else if (age_q != AGE_MAX) begin
        age_q <= age_q + AGE_W'(1);
      end
      if (act_q) begin
        cnt_q <= '0;
      end else if (strobe_q && (cnt_q != CNT_MAX)) begin
        cnt_q <= cnt_q + CNT_W'(1);
      end
      if (tb_o.connect) begin
        since_q <= AGE_W'(1);
      end else if (since_q != AGE_MAX) begin
        since_q <= since_q + AGE_W'(1);
      end
      if (tb_o.frame_start) begin
        in_frame_q <= 1'b0;
      end else if (tb_o.connect) begin
        in_frame_q <= 1'b1;
      end
    end
  end

  // Slot 0 at t = SYNC_OFS, every further slot SLOT_CYC after the one before
  assign slot_due = real_q && (((cnt_q == '0) && (t_q == T_SLOT0))
                               || ((cnt_q != '0) && (cnt_q < CNT_ALL) && (age_q == AGE_SLOT)));

  // Positions of the strobes in the slot, on the timebase of the coming edge
  logic at_push_ofs;
  logic at_push_dly;
  assign at_push_ofs = tb_o.in_slot && (int'(tb_o.slot_cyc) == C_PUSH_OFS_SPEC);
  assign at_push_dly = tb_o.in_slot && (int'(tb_o.slot_cyc) == C_PUSH_DLY_SPEC);

  assign ref_t_o = t_q;
  assign ref_valid_o = valid_q;
  assign ref_real_o = real_q;
  assign ref_prev_t_o = prev_t_q;
  assign ref_prev_live_o = prev_live_q;
  assign ref_pend_o = pend_q;
  assign ref_started_o = started_q;
  assign ref_t3_o = t3_q;
  assign ref_act_o = act_q;
  assign ref_act_free_o = act_free_q;
  assign ref_seen_o = seen_q;
  assign ref_busy_o = busy;
  assign ref_stopped_o = stopped_q;
  assign ref_free_run_o = free_run_q;
  assign ref_sync_hist_o = sync_hist_q;
  assign ref_strobe_o = strobe_q;
  assign ref_disc_o = disc_q;
  assign ref_age_o = age_q;
  assign ref_cnt_o = cnt_q;

  // Timebase fields this checker does not look at
  logic unused_inputs;
  assign unused_inputs = ^{tb_o, frame_o.frame_num};

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  // Frame start and frame flags as the model gives them
  `OXB_ASSERT(a_frame_start_ref, tb_o.frame_start == act_q, clk_i, rst_ni)
  `OXB_ASSERT(a_busy_ref, frame_o.busy == busy, clk_i, rst_ni)
  `OXB_ASSERT(a_stopped_ref, frame_o.stopped == stopped_q, clk_i, rst_ni)
  `OXB_ASSERT(a_free_run_ref, frame_o.free_run == free_run_q, clk_i, rst_ni)
  `OXB_ASSERT(a_sync_missing_ref, sync_missing_o == (t3_q && act_free_q), clk_i, rst_ni)
  `OXB_ASSERT(a_sync_early_ref, sync_early_o == exp_sync_early, clk_i, rst_ni)
  // Constant slot length against the model's frame time
  `OXB_ASSERT_IMPL(a_slots_per_frame, strobe_q, cnt_q < CNT_ALL, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_slot0_offset, strobe_q && (cnt_q == '0), real_q && (t_q == T_SLOT0), clk_i,
                   rst_ni)
  `OXB_ASSERT_IMPL(a_slot_spacing, strobe_q && (cnt_q != '0), age_q == AGE_SLOT, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_slot_present, slot_due, strobe_q, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_frame_complete, tb_o.frame_start && seen_q, cnt_q == CNT_ALL, clk_i, rst_ni)
  `OXB_ASSERT(a_disconnect_offset, disc_q == (age_q == AGE_DISCONNECT), clk_i, rst_ni)
  // The same spacing on the timebase itself, one edge ahead of the strobes
  `OXB_ASSERT_IMPL(a_connect_spacing, tb_o.connect && in_frame_q, since_q == AGE_SLOT, clk_i,
                   rst_ni)
  `OXB_ASSERT_IMPL(a_disconnect_after_connect, tb_o.disconnect,
                   in_frame_q && (since_q == AGE_DISCONNECT), clk_i, rst_ni)

  `OXB_ASSERT(a_push_ofs_position, tb_o.push_ofs == at_push_ofs, clk_i, rst_ni)
  `OXB_ASSERT(a_push_dly_position, tb_o.push_dly == at_push_dly, clk_i, rst_ni)
  `OXB_ASSERT(a_trim_upd_position, tb_o.trim_upd == at_push_ofs, clk_i, rst_ni)

  `OXB_COVER(c_sync_accept, accept_sync, clk_i, rst_ni)
  `OXB_COVER(c_sync_early, sync_early_o, clk_i, rst_ni)
  `OXB_COVER(c_sync_missing, start_free, clk_i, rst_ni)
  `OXB_COVER(c_sync_at_deadline, accept_sync && deadline, clk_i, rst_ni)
  // The limits of acceptance, a frame start deferred into the previous
  // frame's last slot, RUNNING carried from one frame into the next, and
  // slot 0 connecting at the edge after the previous frame's last slot
  `OXB_COVER(c_sync_at_frame_cyc, accept_sync && (sample_t == T_SPACING), clk_i, rst_ni)
  `OXB_COVER(c_sync_early_last, exp_sync_early && (sample_t == T_SPACING - T_ONE), clk_i, rst_ni)
  `OXB_COVER(c_frame_start_deferred, act_q && !t3_q, clk_i, rst_ni)
  `OXB_COVER(c_busy_overlap, started_q && prev_live_q && (prev_t_q == T_BUSY_LAST), clk_i, rst_ni)
  `OXB_COVER(c_slot0_at_busy_end, strobe_q && (cnt_q == '0) && prev_live_q && (prev_t_q == T_BUSY),
             clk_i, rst_ni)
  `OXB_COVER(c_stopped, frame_o.stopped, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Formal: the same properties as immediate assertions on the state after
  // every edge (SymbiYosys takes no sequences)
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_frame_start_ref : assert (tb_o.frame_start == act_q);
      a_busy_ref : assert (frame_o.busy == busy);
      a_stopped_ref : assert (frame_o.stopped == stopped_q);
      a_free_run_ref : assert (frame_o.free_run == free_run_q);
      a_sync_missing_ref : assert (sync_missing_o == (t3_q && act_free_q));
      a_sync_early_ref : assert (sync_early_o == exp_sync_early);
      if (strobe_q) begin
        a_slots_per_frame : assert (cnt_q < CNT_ALL);
      end
      if (strobe_q && (cnt_q == '0)) begin
        a_slot0_offset : assert (real_q && (t_q == T_SLOT0));
      end
      if (strobe_q && (cnt_q != '0)) begin
        a_slot_spacing : assert (age_q == AGE_SLOT);
      end
      if (slot_due) begin
        a_slot_present : assert (strobe_q);
      end
      if (tb_o.frame_start && seen_q) begin
        a_frame_complete : assert (cnt_q == CNT_ALL);
      end
      a_disconnect_offset : assert (disc_q == (age_q == AGE_DISCONNECT));
      if (tb_o.connect && in_frame_q) begin
        a_connect_spacing : assert (since_q == AGE_SLOT);
      end
      if (tb_o.disconnect) begin
        a_disconnect_after_connect : assert (in_frame_q && (since_q == AGE_DISCONNECT));
      end
      a_push_ofs_position : assert (tb_o.push_ofs == at_push_ofs);
      a_push_dly_position : assert (tb_o.push_dly == at_push_dly);
      a_trim_upd_position : assert (tb_o.trim_upd == at_push_ofs);
    end
  end
`endif

endmodule
