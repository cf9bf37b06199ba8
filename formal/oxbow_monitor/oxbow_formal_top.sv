// oxbow_formal_top: proof harness over frame_sched and afe_switch with free
// inputs. A reference model of frame start (spec 4.3) gives the reference
// edge of every frame; the slot schedule, the switch drive and the frame flags
// are checked against it. Helper invariants make the proofs k-inductive.
module oxbow_formal_top
  import oxbow_monitor_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                sync_i,
    input logic                enable_i,
    input logic [PERIOD_W-1:0] frame_period_i,
    input cfg_t                cfg_i
);

  // ---------------------------------------------------------------------------
  // Schedule figures typed from the specification's formulas, so that a
  // wrong derived constant in the package cannot hide behind itself.
  // ---------------------------------------------------------------------------
  localparam int unsigned SPEC_CONNECT_CYC = 32;
  localparam int unsigned SPEC_REPORT_CYC = 32;
  localparam int unsigned SPEC_STEPS = SM_SETTINGS * 2 * DAC_BITS;
  localparam int unsigned SPEC_DISCONNECT = SPEC_CONNECT_CYC + SPEC_STEPS * SETTLE_CYC;
  localparam int unsigned SPEC_SLOT_CYC = SPEC_DISCONNECT + SPEC_REPORT_CYC;
  localparam int unsigned SPEC_FRAME_CYC = NUM_CH * SPEC_SLOT_CYC;
  localparam int unsigned SPEC_FRAME_BUSY = SYNC_OFS + SPEC_FRAME_CYC;
  localparam int unsigned SPEC_SYNC_LAT = 2;
  localparam int unsigned SPEC_T_FRAME_START = SPEC_SYNC_LAT + 1;

  if ((SPEC_SLOT_CYC != SLOT_CYC) || (SPEC_DISCONNECT != C_DISCONNECT)
      || (SPEC_FRAME_BUSY != FRAME_BUSY) || (SPEC_T_FRAME_START != T_FRAME_START))
  begin : g_spec_figures
    $error("oxbow_formal_top: package schedule constants differ from the specification");
  end

  // Frame time: one bit wider than FRAME_PERIOD, saturating, so that no wrap
  // can fake a deadline or a slot position.
  localparam int unsigned T_W = PERIOD_W + 1;
  localparam logic [T_W-1:0] T_MAX = '1;
  localparam logic [T_W-1:0] T_ONE = T_W'(1);
  localparam logic [T_W-1:0] T_ACT = T_W'(SPEC_SYNC_LAT);
  localparam logic [T_W-1:0] T_START = T_W'(SPEC_T_FRAME_START);
  localparam logic [T_W-1:0] T_SLOT0 = T_W'(SYNC_OFS);
  localparam logic [T_W-1:0] T_SLOTS_END = T_W'(SYNC_OFS + SPEC_FRAME_CYC);
  localparam logic [T_W-1:0] T_BUSY = T_W'(SPEC_FRAME_BUSY);
  localparam logic [T_W-1:0] T_BUSY_LAST = T_W'(SPEC_FRAME_BUSY + SPEC_SYNC_LAT - 1);
  localparam logic [T_W-1:0] T_WAIT_MAX = T_W'(1) << PERIOD_W;
  localparam logic [PERIOD_W-1:0] P_BUSY = PERIOD_W'(SPEC_FRAME_BUSY);

  // Edges since the last connect, saturating; wide enough for a slot and more
  localparam int unsigned AGE_W = SLOT_CYC_W + 1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_SLOT = AGE_W'(SPEC_SLOT_CYC);
  localparam logic [AGE_W-1:0] AGE_SLOT_PRE = AGE_W'(SPEC_SLOT_CYC - 1);
  localparam logic [AGE_W-1:0] AGE_DISCONNECT = AGE_W'(SPEC_DISCONNECT);
  localparam logic [AGE_W-1:0] AGE_GAP = AGE_W'(SPEC_SLOT_CYC - SPEC_DISCONNECT);
  localparam logic [AGE_W-1:0] AGE_GAP_PRE = AGE_W'(SPEC_SLOT_CYC - SPEC_DISCONNECT - 1);
  localparam int unsigned CNT_W = CH_W + 1;
  localparam logic [CNT_W-1:0] CNT_ALL = CNT_W'(NUM_CH);

  // Timebase positions (the timebase describes the coming edge)
  localparam logic [SLOT_CYC_W-1:0] CYC_AFTER_CONNECT = SLOT_CYC_W'(1);
  localparam logic [SLOT_CYC_W-1:0] CYC_DISCONNECT = SLOT_CYC_W'(SPEC_DISCONNECT);
  localparam logic [SLOT_CYC_W-1:0] CYC_AFTER_DISCONNECT = SLOT_CYC_W'(SPEC_DISCONNECT + 1);

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  timebase_t                 tb;
  frame_state_t              frame_state;
  logic                      sync_early;
  logic                      sync_missing;
  logic         [NUM_CH-1:0] sw;
  logic         [NUM_CH-1:0] dm_en;
  logic                      slot_strobe;

  oxbow_frame_sched u_frame_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sync_i        (sync_i),
      .enable_i      (enable_i),
      .frame_period_i(frame_period_i),
      .tb_o          (tb),
      .frame_o       (frame_state),
      .sync_early_o  (sync_early),
      .sync_missing_o(sync_missing)
  );

  oxbow_afe_switch u_afe_switch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tb_i         (tb),
      .cfg_i        (cfg_i),
      .sw_o         (sw),
      .dm_en_o      (dm_en),
      .slot_strobe_o(slot_strobe)
  );

  // Reset in the first step; afterwards reset is free, so every property also
  // holds across a reset in operation.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of frame start. After edge e: sync_hist_q[0] is sync_i
  // as sampled at e, ref_t_q the frame time t of e. A sync sampled at edge s
  // is decided at s + SYNC_LAT, from the frame time of s; its reference edge
  // is s. A free-running frame's reference edge is the first edge whose frame
  // time reaches P = max(FRAME_PERIOD, FRAME_BUSY), with FRAME_PERIOD as held
  // at the decision edge. Leaving reset or STOPPED with ENABLE set starts a
  // virtual frame (no slots, no busy window) at t = T_FRAME_START.
  // ---------------------------------------------------------------------------
  logic [         2:0] sync_hist_q;
  logic [     T_W-1:0] ref_t_q;
  logic                ref_valid_q;  // a real or virtual frame's time is counting
  logic                ref_real_q;  // the current frame is a real one (has slots)
  logic                act_start_q;  // the last edge decided a frame start (t = 2)
  logic                act_free_q;  // the last frame decided was free-running
  logic                exp_free_run_q;
  logic                frame_seen_q;  // a frame-start edge since reset
  logic                exp_stopped_q;  // STOPPED: reads 0 in reset, set from the first edge

  logic                sync_rise_act;
  logic [     T_W-1:0] sample_t;
  logic                sample_busy;
  logic [PERIOD_W-1:0] period_clamped;
  logic                deadline;
  logic                accept_sync;
  logic                start_free;
  logic                start_frame;
  logic                start_virtual;
  logic [     T_W-1:0] ref_t_d;
  logic                ref_real_d;
  logic                exp_busy_d;
  logic                ref_valid_d;
  logic                exp_busy;
  logic                exp_sync_early;

  // The decision at the coming edge concerns the sync sampled one edge ago.
  assign sync_rise_act = sync_hist_q[1] && !sync_hist_q[2];
  assign sample_t = ref_t_q - T_ONE;
  assign sample_busy = ref_valid_q && ref_real_q && (sample_t < T_BUSY);
  assign period_clamped = (frame_period_i > P_BUSY) ? frame_period_i : P_BUSY;
  assign deadline = ref_valid_q && (sample_t >= T_W'(period_clamped));
  assign accept_sync = sync_rise_act && enable_i && !sample_busy;
  assign start_free = deadline && enable_i && !accept_sync;
  assign start_frame = accept_sync || start_free;
  assign start_virtual = !ref_valid_q && enable_i && !accept_sync;

  always_comb begin
    ref_t_d    = ref_t_q;
    ref_real_d = ref_real_q;
    if (start_frame) begin
      ref_t_d    = T_ACT;
      ref_real_d = 1'b1;
    end else if (start_virtual) begin
      ref_t_d    = T_START;
      ref_real_d = 1'b0;
    end else if (ref_valid_q && (ref_t_q != T_MAX)) begin
      ref_t_d = ref_t_q + T_ONE;
    end
  end

  // Busy window as frame_sched sees it: frame-start edge to t = FRAME_BUSY + 2
  assign exp_busy_d  = ref_real_d && (ref_t_d >= T_START) && (ref_t_d <= T_BUSY_LAST);
  assign ref_valid_d = enable_i || exp_busy_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_hist_q    <= '0;
      ref_t_q        <= '0;
      ref_valid_q    <= 1'b0;
      ref_real_q     <= 1'b0;
      act_start_q    <= 1'b0;
      act_free_q     <= 1'b0;
      exp_free_run_q <= 1'b0;
      frame_seen_q   <= 1'b0;
      exp_stopped_q  <= 1'b0;
    end else begin
      sync_hist_q   <= {sync_hist_q[1:0], sync_i};
      ref_t_q       <= ref_t_d;
      ref_valid_q   <= ref_valid_d;
      ref_real_q    <= ref_real_d;
      exp_stopped_q <= !ref_valid_d;
      act_start_q   <= start_frame;
      if (start_frame) begin
        act_free_q <= start_free;
      end
      if (act_start_q) begin
        exp_free_run_q <= act_free_q;
        frame_seen_q   <= 1'b1;
      end
    end
  end

  assign exp_busy = ref_real_q && (ref_t_q >= T_START) && (ref_t_q <= T_BUSY_LAST);
  assign exp_sync_early = sync_rise_act && sample_busy;

  // ---------------------------------------------------------------------------
  // Observed history. After edge e: conn_age_q is e minus the last connect
  // edge before e; conn_cnt_q counts the connects of the current frame before
  // e; open_age_q counts the edges before e, back from e - 1, after which
  // every switch was open; *_prev_q hold the values after e - 1.
  // ---------------------------------------------------------------------------
  logic [ AGE_W-1:0] conn_age_q;
  logic [ CNT_W-1:0] conn_cnt_q;
  logic [ AGE_W-1:0] open_age_q;
  logic              disconnect_q;  // edge e was a disconnect edge
  logic [NUM_CH-1:0] sw_prev_q;
  logic [NUM_CH-1:0] dm_en_prev_q;
  logic [NUM_CH-1:0] ofs_mask_prev_q;  // mask as held before edge e
  logic [NUM_CH-1:0] dly_mask_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conn_age_q      <= AGE_MAX;
      conn_cnt_q      <= '0;
      open_age_q      <= AGE_MAX;
      disconnect_q    <= 1'b0;
      sw_prev_q       <= '0;
      dm_en_prev_q    <= '0;
      ofs_mask_prev_q <= '0;
      dly_mask_prev_q <= '0;
    end else begin
      if (slot_strobe) begin
        conn_age_q <= AGE_W'(1);
      end else if (conn_age_q != AGE_MAX) begin
        conn_age_q <= conn_age_q + AGE_W'(1);
      end
      if (act_start_q) begin
        conn_cnt_q <= '0;
      end else if (slot_strobe && (conn_cnt_q != '1)) begin
        conn_cnt_q <= conn_cnt_q + CNT_W'(1);
      end
      if (sw != '0) begin
        open_age_q <= '0;
      end else if (open_age_q != AGE_MAX) begin
        open_age_q <= open_age_q + AGE_W'(1);
      end
      disconnect_q    <= tb.disconnect;
      sw_prev_q       <= sw;
      dm_en_prev_q    <= dm_en;
      ofs_mask_prev_q <= cfg_i.ofs_mask;
      dly_mask_prev_q <= cfg_i.dly_mask;
    end
  end

  // A connect edge opens slot conn_cnt_q of the frame
  logic [NUM_CH-1:0] new_slot_onehot;
  logic              slot_due;

  assign new_slot_onehot = NUM_CH'(1) << conn_cnt_q;
  // Slot 0 at t = SYNC_OFS, every further slot SLOT_CYC after the one before
  assign slot_due = ref_real_q && (((conn_cnt_q == '0) && (ref_t_q == T_SLOT0))
                                   || ((conn_cnt_q != '0) && (conn_cnt_q < CNT_ALL)
                                       && (conn_age_q == AGE_SLOT)));

  // ---------------------------------------------------------------------------
  // Properties, checked on the state after every edge
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init_q) begin
`ifdef OXB_PROVE_SLOT_LEN
      // The frame-start edge is T_FRAME_START after the reference edge that
      // the specification defines from sync_i, ENABLE and FRAME_PERIOD.
      a_frame_start_ref : assert (tb.frame_start == act_start_q);
      a_busy_ref : assert (frame_state.busy == exp_busy);
      a_stopped_ref : assert (frame_state.stopped == exp_stopped_q);
      a_free_run_ref : assert (frame_state.free_run == exp_free_run_q);
      a_sync_missing_ref : assert (sync_missing == (act_start_q && act_free_q));
      a_sync_early_ref : assert (sync_early == exp_sync_early);
      // Constant slot length
      if (slot_strobe) begin
        a_slots_per_frame : assert (conn_cnt_q < CNT_ALL);
      end
      if (slot_strobe && (conn_cnt_q == '0)) begin
        a_slot0_offset : assert (ref_real_q && (ref_t_q == T_SLOT0));
      end
      if (slot_strobe && (conn_cnt_q != '0)) begin
        a_slot_spacing : assert (conn_age_q == AGE_SLOT);
      end
      if (slot_due) begin
        a_slot_present : assert (slot_strobe);
      end
      if (tb.frame_start && frame_seen_q) begin
        a_frame_complete : assert (conn_cnt_q == CNT_ALL);
      end
      a_disconnect_offset : assert (disconnect_q == (conn_age_q == AGE_DISCONNECT));
      // The switch and monitor enable of the slot's own channel close at its
      // connect (if enabled), change at no other edge but its disconnect,
      // and are open from the disconnect on.
      if (slot_strobe) begin
        a_sw_close_slot_channel : assert (sw == (new_slot_onehot & ofs_mask_prev_q));
        a_dm_en_rise_slot_channel : assert (dm_en == (new_slot_onehot & dly_mask_prev_q));
      end
      if (!slot_strobe && !disconnect_q) begin
        a_sw_held : assert ((sw == sw_prev_q) && (dm_en == dm_en_prev_q));
      end
      if (disconnect_q) begin
        a_open_at_disconnect : assert ((sw == '0) && (dm_en == '0));
      end
`endif
`ifdef OXB_PROVE_ONE_CONNECTED
      // At most one channel connected; a switch closes only after every switch
      // has been open for the report gap (SLOT_CYC - C_DISCONNECT edges).
      a_sw_onehot0 : assert ((sw & (sw - NUM_CH'(1))) == '0);
      a_dm_en_onehot0 : assert ((dm_en & (dm_en - NUM_CH'(1))) == '0);
      if ((sw & ~sw_prev_q) != '0) begin
        a_sw_break_before_make : assert ((sw_prev_q == '0) && (open_age_q >= AGE_GAP));
      end
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // Helper invariants, asserted (and so proved) in every task. They tie the
  // units' registers to the model and to the history above so that the
  // properties are inductive in a few steps instead of a frame's length.
  // They read unit internals by hierarchical name.
  // ---------------------------------------------------------------------------
  logic [T_W-1:0] design_sample_t;
  logic [T_W-1:0] next_t;  // frame time of the coming edge, which tb describes
  logic [T_W-1:0] tb_t;  // frame time implied by the timebase position
  logic           in_frame;  // a real frame, after its frame-start edge
  logic           tb_in_first;  // the timebase is at a slot's first two cycles
  logic           tb_cyc_in_window;  // the coming edge lies in connect .. disconnect

  assign design_sample_t = T_W'(u_frame_sched.sample_t_q);
  assign next_t = ref_t_q + T_ONE;
  assign tb_t = T_SLOT0 + T_W'(tb.slot_idx) * T_W'(SPEC_SLOT_CYC) + T_W'(tb.slot_cyc);
  assign in_frame = ref_valid_q && ref_real_q && (ref_t_q >= T_START);
  assign tb_in_first = tb.in_slot && (tb.slot_cyc <= CYC_AFTER_CONNECT);
  assign tb_cyc_in_window = tb.in_slot && (tb.slot_cyc >= CYC_AFTER_CONNECT)
                            && (tb.slot_cyc <= CYC_DISCONNECT);

  always_comb begin
    if (!init_q) begin
      // Synchronizer and frame control against the model
      h_sync_meta : assert (u_frame_sched.u_sync.meta_q == sync_hist_q[0]);
      h_sync_level : assert (u_frame_sched.u_sync.sync_q == sync_hist_q[1]);
      h_sync_prev : assert (u_frame_sched.sync_prev_q == sync_hist_q[2]);
      h_no_ref : assert (u_frame_sched.no_ref_q == !ref_valid_q);
      h_real : assert (u_frame_sched.real_frame_q == ref_real_q);
      h_free_pend : assert (u_frame_sched.free_pend_q == act_free_q);
      h_busy : assert (u_frame_sched.busy_q == exp_busy);
      h_stopped : assert (u_frame_sched.stopped_q == exp_stopped_q);
      h_free_run : assert (u_frame_sched.free_run_q == exp_free_run_q);
      h_missing : assert (u_frame_sched.sync_missing_q == (act_start_q && act_free_q));
      h_frame_start : assert (tb.frame_start == act_start_q);
      h_act_t : assert (!act_start_q || (ref_real_q && ref_valid_q && (ref_t_q == T_ACT)));
      h_lag : assert (!ref_valid_q || (design_sample_t == sample_t));
      h_t_floor : assert (!ref_valid_q || (ref_t_q >= T_ACT));
      h_t_wait : assert (!ref_valid_q || (ref_t_q <= T_WAIT_MAX));
      h_stopped_t :
      assert (ref_valid_q || !ref_real_q
                            || ((design_sample_t >= T_BUSY) && (ref_t_q > T_BUSY_LAST)));
      h_seen : assert (!in_frame || frame_seen_q);
      // Timebase against the frame time of the coming edge
      h_tb_range :
      assert (!tb.in_slot
                           || ((int'(tb.slot_idx) < int'(NUM_CH))
                               && (int'(tb.slot_cyc) < int'(SPEC_SLOT_CYC))));
      h_tb_slot :
      assert (tb.in_slot
                          == (ref_valid_q && ref_real_q && (next_t >= T_SLOT0)
                              && (next_t < T_SLOTS_END)));
      h_tb_time : assert (!tb.in_slot || (tb_t == next_t));
      h_tb_connect : assert (tb.connect == (tb.in_slot && (tb.slot_cyc == '0)));
      h_tb_disconnect : assert (tb.disconnect == (tb.in_slot && (tb.slot_cyc == CYC_DISCONNECT)));
      // Strobe and history against the timebase
      h_strobe : assert (slot_strobe == (tb.in_slot && (tb.slot_cyc == CYC_AFTER_CONNECT)));
      h_disconnect_q :
      assert (disconnect_q == (tb.in_slot && (tb.slot_cyc == CYC_AFTER_DISCONNECT)));
      h_age_in_slot :
      assert (!(tb.in_slot && !tb_in_first) || (conn_age_q == AGE_W'(tb.slot_cyc - 1'b1)));
      h_age_slot_start :
      assert (!(tb_in_first && (tb.slot_idx != '0))
                                  || (conn_age_q == AGE_SLOT_PRE + AGE_W'(tb.slot_cyc)));
      h_age_gap :
      assert (!(!tb.in_slot || (tb_in_first && (tb.slot_idx == '0)))
                           || (conn_age_q >= AGE_SLOT_PRE));
      h_cnt_in_slot :
      assert (!tb.in_slot || (conn_cnt_q == (CNT_W'(tb.slot_idx) + CNT_W'(!tb_in_first))));
      h_cnt_before : assert (!(in_frame && (next_t < T_SLOT0)) || (conn_cnt_q == '0));
      h_cnt_after :
      assert (!(frame_seen_q && !(in_frame && (next_t < T_SLOTS_END))) || (conn_cnt_q == CNT_ALL));
      // Switch drive against the timebase: closed only in connect ..
      // disconnect of the slot's own channel, constant there
      h_sw_window :
      assert ((sw == '0) || (tb_cyc_in_window && (sw == (NUM_CH'(1) << tb.slot_idx))));
      h_dm_en_window :
      assert ((dm_en == '0) || (tb_cyc_in_window && (dm_en == (NUM_CH'(1) << tb.slot_idx))));
      h_sw_prev :
      assert (!(tb.in_slot && (tb.slot_cyc > CYC_AFTER_CONNECT)
                            && (tb.slot_cyc <= CYC_DISCONNECT))
                          || ((sw == sw_prev_q) && (dm_en == dm_en_prev_q)));
      h_sw_prev_open :
      assert ((tb.in_slot && (tb.slot_cyc > CYC_AFTER_CONNECT)
                                 && (tb.slot_cyc <= CYC_AFTER_DISCONNECT))
                               || (sw_prev_q == '0));
      // Edges open before the coming one: at least the report gap at a connect
      h_open_report :
      assert (!(tb.in_slot && (tb.slot_cyc > CYC_DISCONNECT))
                             || (open_age_q >= AGE_W'(tb.slot_cyc - CYC_AFTER_DISCONNECT)));
      h_open_idle : assert (!(!tb.in_slot || (tb.slot_cyc == '0)) || (open_age_q >= AGE_GAP_PRE));
      h_open_disabled :
      assert (!(tb_cyc_in_window && (sw == '0))
                               || (open_age_q >= AGE_GAP_PRE + AGE_W'(tb.slot_cyc)));
      h_open_connect :
      assert (!(tb.in_slot && (tb.slot_cyc == CYC_AFTER_CONNECT)) || (open_age_q >= AGE_GAP));
    end
  end

  // Outputs the proofs do not observe
  logic unused_outputs;
  assign unused_outputs = ^{frame_state.frame_num};

endmodule
