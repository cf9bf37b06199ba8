// oxbow_frame_sched: sync detection, frame start (accept, ignore early,
// free-run, deferred past the previous frame's last report), frame counter and
// the timebase of slots and steps. The only counter of time in the block.
module oxbow_frame_sched
  import oxbow_monitor_pkg::*;
#(
    parameter int unsigned NUM_CH      = 16,
    parameter int unsigned DAC_BITS    = 10,
    parameter int unsigned SETTLE_CYC  = 16,
    parameter int unsigned SM_SETTINGS = 4,
    parameter int unsigned SYNC_OFS    = 256
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        sync_i,          // asynchronous servo sync pulse
    input  logic                        enable_i,        // CTRL.ENABLE, acts at once
    input  logic         [PERIOD_W-1:0] frame_period_i,  // active FRAME_PERIOD
    output timebase_t                   tb_o,
    output frame_state_t                frame_o,
    output logic                        sync_early_o,    // one-cycle event
    output logic                        sync_missing_o   // one-cycle event
);

  `include "oxbow_assert.svh"

  // Schedule of this configuration (specification section 2)
  localparam int unsigned STEP_CYC = SETTLE_CYC;
  localparam int unsigned STEPS = steps(DAC_BITS, SM_SETTINGS);
  localparam int unsigned SLOT_CYC = slot_cyc(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned C_DISCONNECT = c_disconnect(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned C_PUSH_OFS = c_push_ofs(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned C_PUSH_DLY = c_push_dly(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned C_TRIM_UPD = C_PUSH_OFS;
  localparam int unsigned C_SLOT_DONE = c_slot_done(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned FRAME_SPACING = frame_spacing(
      NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS, SYNC_OFS
  );
  localparam int unsigned FRAME_BUSY = frame_busy(
      NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS, SYNC_OFS
  );

  // ---------------------------------------------------------------------------
  // Frame time of the sample edge. A sync seen by the edge detector now was
  // first sampled SYNC_LAT - 1 edges ago, so the frame logic keeps a lagged
  // frame time: in the cycle before edge n it holds t(n - SYNC_LAT), the
  // frame time of the edge that sampled the sync under decision. Acceptance
  // and the free-run deadline compare the same value, so a sync at the
  // deadline edge wins by priority. The counter is as wide as FRAME_PERIOD
  // and saturates, so it never wraps into a false deadline.
  // ---------------------------------------------------------------------------
  localparam logic [PERIOD_W-1:0] SAMPLE_T_MAX = '1;
  // Frames are spaced by the slots' length: a frame referenced at t >=
  // FRAME_CYC connects its slot 0 at or after the current frame's last slot
  // (FRAME_SPACING is longer only where SYNC_OFS exceeds the slots)
  localparam logic [PERIOD_W-1:0] SPACING_T = PERIOD_W'(FRAME_SPACING);
  localparam logic [PERIOD_W-1:0] BUSY_T = PERIOD_W'(FRAME_BUSY);
  // after the act edge (t = SYNC_LAT) of a new frame: sample edge t = 1
  localparam logic [PERIOD_W-1:0] SAMPLE_T_NEW = PERIOD_W'(SYNC_LAT - 1);
  // after t = T_FRAME_START of the virtual frame that leaves reset or STOPPED
  localparam logic [PERIOD_W-1:0] SAMPLE_T_VIRTUAL = PERIOD_W'(T_FRAME_START - 1);
  // the timebase is one edge ahead of its edge and the lagged time SYNC_LAT
  // behind: slot 0 is loaded when the lagged time is SYNC_OFS - T_FRAME_START
  localparam logic [PERIOD_W-1:0] SAMPLE_T_SLOT0 = PERIOD_W'(SYNC_OFS - T_FRAME_START);

  // A slot is loaded with slot cycle zero, the connect edge
  localparam logic [SLOT_CYC_W-1:0] CYC_CONNECT = SLOT_CYC_W'(C_CONNECT);
  // Timebase positions, one edge before the event (the timebase leads)
  localparam logic [SLOT_CYC_W-1:0] CYC_LAST = SLOT_CYC_W'(SLOT_CYC - 1);
  localparam logic [SLOT_CYC_W-1:0] CYC_PRE_STEP = SLOT_CYC_W'(C_FIRST_STEP - 1);
  localparam logic [SLOT_CYC_W-1:0] CYC_PRE_DISCONNECT = SLOT_CYC_W'(C_DISCONNECT - 1);
  localparam logic [SLOT_CYC_W-1:0] CYC_PRE_PUSH_OFS = SLOT_CYC_W'(C_PUSH_OFS - 1);
  localparam logic [SLOT_CYC_W-1:0] CYC_PRE_PUSH_DLY = SLOT_CYC_W'(C_PUSH_DLY - 1);
  localparam logic [SLOT_CYC_W-1:0] CYC_PRE_TRIM_UPD = SLOT_CYC_W'(C_TRIM_UPD - 1);
  localparam logic [SLOT_CYC_W-1:0] CYC_PRE_SLOT_DONE = SLOT_CYC_W'(C_SLOT_DONE - 1);
  localparam logic [SLOT_CYC_W-1:0] CYC_SLOT_DONE = SLOT_CYC_W'(C_SLOT_DONE);
  localparam logic [STEP_CYC_W-1:0] STEP_CYC_LAST = STEP_CYC_W'(STEP_CYC - 1);
  localparam logic [STEP_IDX_W-1:0] STEP_IDX_LAST = STEP_IDX_W'(STEPS - 1);
  localparam logic [CH_W-1:0] SLOT_IDX_LAST = CH_W'(NUM_CH - 1);
  // Step decode as counters: a search runs bit DAC_BITS-1 down to 0, then the
  // sign flips, and after both signs the setting advances
  localparam logic [STEP_BIT_W-1:0] STEP_BIT_MSB = STEP_BIT_W'(DAC_BITS - 1);
  localparam logic [STEP_BIT_W-1:0] STEP_BIT_LSB = '0;
  localparam logic [SET_W-1:0] STEP_SET_FIRST = '0;

  // ---------------------------------------------------------------------------
  // Sync synchronizer and rising-edge detector
  // ---------------------------------------------------------------------------
  logic sync_level;
  logic sync_prev_q;
  logic sync_rise;

  oxbow_sync_cell u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sync_i),
      .q_o   (sync_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_prev_q <= 1'b0;
    end else begin
      sync_prev_q <= sync_level;
    end
  end

  assign sync_rise = sync_level && !sync_prev_q;

  // ---------------------------------------------------------------------------
  // Frame control
  // ---------------------------------------------------------------------------
  logic [PERIOD_W-1:0] sample_t_d;
  logic [PERIOD_W-1:0] sample_t_q;
  logic real_frame_d;  // the lagged time belongs to a real (not virtual) frame
  logic real_frame_q;
  logic no_ref_d;  // no time reference: out of reset or STOPPED, not counting
  logic no_ref_q;
  logic free_pend_d;  // the frame being started is a free-running one
  logic free_pend_q;
  logic start_pend_d;  // a committed frame start waits for the last slot's report
  logic start_pend_q;
  logic sync_missing_d;
  logic sync_missing_q;
  logic busy_d;
  logic busy_q;
  logic free_run_d;
  logic free_run_q;
  logic stopped_d;
  logic stopped_q;
  logic [FRAME_NUM_W-1:0] frame_num_d;
  logic [FRAME_NUM_W-1:0] frame_num_q;

  logic [PERIOD_W-1:0] period_clamped;
  logic sample_early;
  logic deadline;
  logic accept_sync;
  logic start_free;
  logic start_frame;
  logic start_virtual;
  logic start_blocked;
  logic start_deferred;
  logic slot0_start;

  timebase_t tb_d;
  timebase_t tb_q;

  // P = max(FRAME_PERIOD, FRAME_SPACING)
  assign period_clamped = (frame_period_i > SPACING_T) ? frame_period_i : SPACING_T;

  // The sample edge of the sync seen now lay less than FRAME_SPACING after the
  // current frame's reference edge
  assign sample_early = real_frame_q && (sample_t_q < SPACING_T);
  // Greater-or-equal: a period shortened while waiting starts the frame at
  // once instead of waiting for a wrap
  assign deadline = !no_ref_q && (sample_t_q >= period_clamped);

  assign accept_sync = sync_rise && !sample_early && enable_i;
  assign start_free = deadline && enable_i && !accept_sync;
  assign start_frame = accept_sync || start_free;
  assign start_virtual = no_ref_q && enable_i && !accept_sync;
  assign slot0_start = real_frame_q && !no_ref_q && (sample_t_q == SAMPLE_T_SLOT0);

  // ---------------------------------------------------------------------------
  // Frame-start edge. A frame committed now (its t = SYNC_LAT is the coming
  // edge) starts at t = T_FRAME_START, the edge after that, unless that edge
  // lies in a slot of the previous frame before its last slot has pushed its
  // records: that slot still uses the active bank, the frame number and
  // FREE_RUN. The start is then held pending and taken at the last slot's
  // c = C_SLOT_DONE. tb_q describes the coming edge, so the edge after it is
  // in such a slot when tb_q is in a slot other than the last, in the last
  // slot before c = C_SLOT_DONE - 1, or when slot 0 of the previous frame is
  // loaded now. Compares only, no adder in the path.
  // ---------------------------------------------------------------------------
  assign start_blocked = slot0_start || (tb_q.in_slot && ((tb_q.slot_idx != SLOT_IDX_LAST)
                                                           || (tb_q.slot_cyc < CYC_PRE_SLOT_DONE)));
  // The edge after the coming one is c = C_SLOT_DONE of the last slot
  assign start_deferred = start_pend_q && tb_q.in_slot && (tb_q.slot_idx == SLOT_IDX_LAST)
                        && (tb_q.slot_cyc == CYC_PRE_SLOT_DONE);

  always_comb begin
    start_pend_d = start_pend_q;
    if (start_frame) begin
      start_pend_d = start_blocked;
    end else if (start_deferred) begin
      start_pend_d = 1'b0;
    end
  end

  always_comb begin
    sample_t_d   = sample_t_q;
    real_frame_d = real_frame_q;
    free_pend_d  = free_pend_q;
    if (start_frame) begin
      sample_t_d   = SAMPLE_T_NEW;
      real_frame_d = 1'b1;
      free_pend_d  = start_free;
    end else if (start_virtual) begin
      sample_t_d   = SAMPLE_T_VIRTUAL;
      real_frame_d = 1'b0;
    end else if (!no_ref_q && (sample_t_q != SAMPLE_T_MAX)) begin
      sample_t_d = sample_t_q + PERIOD_W'(1);
    end
  end

  // RUNNING: from the frame-start edge to the edge t = FRAME_BUSY + SYNC_LAT,
  // the end of the busy window as seen here. A frame committed inside the
  // previous busy window restarts the lagged time before that end, so RUNNING
  // stays high into the new frame.
  always_comb begin
    if (tb_q.frame_start) begin
      busy_d = 1'b1;
    end else if (sample_t_q == BUSY_T) begin
      busy_d = 1'b0;
    end else begin
      busy_d = busy_q;
    end
  end

  // Clearing ENABLE stops at once when idle; a busy frame completes first
  assign stopped_d = !enable_i && !busy_d;
  assign no_ref_d = stopped_d;
  assign sync_missing_d = start_free;

  // FREE_RUN and the frame number change only at frame-start edges; FREE_RUN
  // keeps describing the last frame through WAIT and STOPPED
  always_comb begin
    free_run_d  = free_run_q;
    frame_num_d = frame_num_q;
    if (tb_q.frame_start) begin
      free_run_d  = free_pend_q;
      frame_num_d = frame_num_q + FRAME_NUM_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Timebase: each field is the value for the coming edge, built from the
  // value for this edge with short counters, so every strobe is a flop
  // ---------------------------------------------------------------------------
  always_comb begin
    tb_d = '0;
    tb_d.phase = PH_IDLE;
    tb_d.frame_start = (start_frame && !start_blocked) || start_deferred;
    if (tb_q.in_slot && (tb_q.slot_cyc != CYC_LAST)) begin
      tb_d.in_slot = 1'b1;
      tb_d.phase = tb_q.phase;
      tb_d.slot_idx = tb_q.slot_idx;
      tb_d.slot_cyc = tb_q.slot_cyc + SLOT_CYC_W'(1);
      if (tb_q.slot_cyc == CYC_PRE_STEP) begin
        tb_d.phase = PH_SEARCH;
        tb_d.step_start = 1'b1;
        tb_d.step_set = STEP_SET_FIRST;
        tb_d.step_sign = 1'b0;
        tb_d.step_bit = STEP_BIT_MSB;
      end else if (tb_q.slot_cyc == CYC_PRE_DISCONNECT) begin
        tb_d.phase = PH_REPORT;
        tb_d.disconnect = 1'b1;
      end else if (tb_q.phase == PH_SEARCH) begin
        tb_d.step_idx  = tb_q.step_idx;
        tb_d.step_set  = tb_q.step_set;
        tb_d.step_sign = tb_q.step_sign;
        tb_d.step_bit  = tb_q.step_bit;
        if (tb_q.step_cyc == STEP_CYC_LAST) begin
          tb_d.step_start = 1'b1;
          tb_d.step_idx   = tb_q.step_idx + STEP_IDX_W'(1);
          if (tb_q.step_bit == STEP_BIT_LSB) begin
            tb_d.step_bit  = STEP_BIT_MSB;
            tb_d.step_sign = !tb_q.step_sign;
            if (tb_q.step_sign) begin
              tb_d.step_set = tb_q.step_set + SET_W'(1);
            end
          end else begin
            tb_d.step_bit = tb_q.step_bit - STEP_BIT_W'(1);
          end
        end else begin
          tb_d.step_cyc = tb_q.step_cyc + STEP_CYC_W'(1);
        end
      end
      tb_d.push_ofs = (tb_q.slot_cyc == CYC_PRE_PUSH_OFS);
      tb_d.push_dly = (tb_q.slot_cyc == CYC_PRE_PUSH_DLY);
      tb_d.trim_upd = (tb_q.slot_cyc == CYC_PRE_TRIM_UPD);
    end else if (tb_q.in_slot && (tb_q.slot_idx != SLOT_IDX_LAST)) begin
      tb_d.in_slot = 1'b1;
      tb_d.phase = PH_CONNECT;
      tb_d.slot_idx = tb_q.slot_idx + CH_W'(1);
      tb_d.connect = 1'b1;
    end else if (slot0_start) begin
      // Outside a slot, or at the last cycle of the previous frame's last
      // slot: a frame referenced FRAME_CYC after the previous one connects
      // its slot 0 at the edge right after that slot
      tb_d.in_slot = 1'b1;
      tb_d.phase   = PH_CONNECT;
      tb_d.connect = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_t_q <= '0;
      real_frame_q <= 1'b0;
      no_ref_q <= 1'b1;
      free_pend_q <= 1'b0;
      start_pend_q <= 1'b0;
      sync_missing_q <= 1'b0;
      busy_q <= 1'b0;
      free_run_q <= 1'b0;
      stopped_q <= 1'b0;
      frame_num_q <= '0;
      tb_q <= '0;
    end else begin
      sample_t_q <= sample_t_d;
      real_frame_q <= real_frame_d;
      no_ref_q <= no_ref_d;
      free_pend_q <= free_pend_d;
      start_pend_q <= start_pend_d;
      sync_missing_q <= sync_missing_d;
      busy_q <= busy_d;
      free_run_q <= free_run_d;
      stopped_q <= stopped_d;
      frame_num_q <= frame_num_d;
      tb_q <= tb_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign tb_o = tb_q;
  assign frame_o = '{
          busy: busy_q,
          free_run: free_run_q,
          stopped: stopped_q,
          frame_num: frame_num_q
      };
  // Set in the status register at the act edge t_s + SYNC_LAT; both terms
  // are flops, so the pulse is short and glitch-free at the next edge
  assign sync_early_o = sync_rise && sample_early;
  assign sync_missing_o = sync_missing_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `OXB_ASSERT(a_slot_idx_range, int'(tb_o.slot_idx) < int'(NUM_CH), clk_i, rst_ni)
  `OXB_ASSERT(a_slot_cyc_range, int'(tb_o.slot_cyc) < int'(SLOT_CYC), clk_i, rst_ni)
  `OXB_ASSERT(a_step_idx_range, int'(tb_o.step_idx) < int'(STEPS), clk_i, rst_ni)
  `OXB_ASSERT(a_step_cyc_range, int'(tb_o.step_cyc) < int'(STEP_CYC), clk_i, rst_ni)
  `OXB_ASSERT(a_step_set_range, int'(tb_o.step_set) < int'(SM_SETTINGS), clk_i, rst_ni)
  `OXB_ASSERT(a_step_bit_range, int'(tb_o.step_bit) < int'(DAC_BITS), clk_i, rst_ni)
  // The step counters agree with the step index: j = (2m + S) x DAC_BITS +
  // DAC_BITS - 1 - b
  `OXB_ASSERT_IMPL(
      a_step_fields_match_idx, tb_o.phase == PH_SEARCH,
      int'(tb_o.step_idx) == (2 * int'(tb_o.step_set) + int'(tb_o.step_sign) + 1) * int'(DAC_BITS) - 1 - int'(tb_o.step_bit),
      clk_i, rst_ni)
  `OXB_ASSERT_IMPL(
      a_step_fields_zero, tb_o.phase != PH_SEARCH,
      (tb_o.step_idx == '0) && (tb_o.step_set == '0) && !tb_o.step_sign && (tb_o.step_bit == '0) && (tb_o.step_cyc == '0),
      clk_i, rst_ni)
  `OXB_ASSERT_NEXT(a_slot_cyc_advance, tb_o.in_slot && (tb_o.slot_cyc != CYC_LAST),
                   tb_o.in_slot && (tb_o.slot_cyc == $past(tb_o.slot_cyc) + SLOT_CYC_W'(1)), clk_i,
                   rst_ni)
  `OXB_ASSERT_NEXT(a_slot_cyc_wrap, tb_o.in_slot && (tb_o.slot_cyc == CYC_LAST),
                   !tb_o.in_slot || (tb_o.slot_cyc == CYC_CONNECT), clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_connect_at_c0, tb_o.connect, tb_o.in_slot && (tb_o.slot_cyc == CYC_CONNECT),
                   clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_c0_is_connect, tb_o.in_slot && (tb_o.slot_cyc == CYC_CONNECT), tb_o.connect,
                   clk_i, rst_ni)
  `OXB_ASSERT_IMPL(
      a_idle_outside_slot, !tb_o.in_slot,
      (tb_o.phase == PH_IDLE) && !(tb_o.connect || tb_o.step_start || tb_o.disconnect || tb_o.push_ofs || tb_o.push_dly || tb_o.trim_upd),
      clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_phase_in_slot, tb_o.in_slot, tb_o.phase != PH_IDLE, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_step_start_in_search, tb_o.step_start,
                   (tb_o.phase == PH_SEARCH) && (tb_o.step_cyc == '0), clk_i, rst_ni)
  // The last step ends exactly at the disconnect
  `OXB_ASSERT_IMPL(a_last_step_position, tb_o.step_start && (tb_o.step_idx == STEP_IDX_LAST),
                   tb_o.slot_cyc == SLOT_CYC_W'(C_DISCONNECT - STEP_CYC), clk_i, rst_ni)
  // A frame-start edge lies outside any slot or in the tail of a last slot,
  // after its records are pushed: no slot sees its bank, frame number or
  // FREE_RUN change before it has reported
  `OXB_ASSERT_IMPL(
      a_start_after_report, tb_o.frame_start,
      !tb_o.in_slot || ((tb_o.slot_idx == SLOT_IDX_LAST) && (tb_o.slot_cyc >= CYC_SLOT_DONE)),
      clk_i, rst_ni)
  // Slot 0 is loaded only after the previous frame's last slot: outside a
  // slot or at that slot's last cycle (the slot-0 branch would drop it else)
  `OXB_ASSERT_IMPL(
      a_slot0_after_slots, slot0_start,
      !tb_q.in_slot || ((tb_q.slot_idx == SLOT_IDX_LAST) && (tb_q.slot_cyc == CYC_LAST)), clk_i,
      rst_ni)
  // A pending start is never lost: it waits in a slot of the previous frame
  // not past the last slot's report, so the timebase reaches its firing edge,
  // and that comes before the new frame's slot 0 and before any further commit
  `OXB_ASSERT_IMPL(
      a_pending_in_slot, start_pend_q,
      tb_q.in_slot && ((tb_q.slot_idx != SLOT_IDX_LAST) || (tb_q.slot_cyc < CYC_SLOT_DONE)), clk_i,
      rst_ni)
  `OXB_ASSERT_IMPL(a_pending_before_slot0, slot0_start, !start_pend_q, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_commit_not_pending, start_frame, !start_pend_q, clk_i, rst_ni)
  // The previous frame's slot 0 is loaded from the lagged time, so it must be
  // loaded by the time a new frame restarts that time: a frame referenced at
  // t >= SYNC_OFS - T_FRAME_START, which FRAME_SPACING (>= SYNC_OFS + 1 where
  // the offset is as long as the slots) guarantees
  `OXB_ASSERT_IMPL(a_commit_after_slot0, start_frame && real_frame_q, sample_t_q >= SAMPLE_T_SLOT0,
                   clk_i, rst_ni)
  `OXB_ASSERT_ONEHOT0(a_state_exclusive, {frame_o.busy, frame_o.stopped}, clk_i, rst_ni)
  `OXB_ASSERT_NEXT(a_free_run_at_frame_start, !tb_o.frame_start, $stable(frame_o.free_run), clk_i,
                   rst_ni)
  `OXB_ASSERT_KNOWN(a_tb_known, tb_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_frame_known, frame_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_sync_early_known, sync_early_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_sync_missing_known, sync_missing_o, clk_i, rst_ni)

  `OXB_COVER(c_sync_accept, accept_sync, clk_i, rst_ni)
  `OXB_COVER(c_sync_early, sync_early_o, clk_i, rst_ni)
  `OXB_COVER(c_sync_missing, start_free, clk_i, rst_ni)
  `OXB_COVER(c_sync_at_deadline, accept_sync && deadline, clk_i, rst_ni)
  `OXB_COVER(c_sync_at_frame_cyc, accept_sync && real_frame_q && (sample_t_q == SPACING_T), clk_i,
             rst_ni)
  `OXB_COVER(c_start_deferred, start_deferred, clk_i, rst_ni)
  `OXB_COVER(c_free_run_at_frame_cyc, start_free && (sample_t_q == SPACING_T), clk_i, rst_ni)
  `OXB_COVER(c_slot0_at_last_cycle, slot0_start && tb_q.in_slot, clk_i, rst_ni)
  `OXB_COVER(c_stopped, frame_o.stopped, clk_i, rst_ni)

endmodule
