// oxbow_formal_top: proof harness over frame_sched and afe_switch with free
// inputs, at the configuration given by its parameters. The properties are
// the immediate assertions of the checkers oxbow_frame_ref_chk (the one
// frame-start reference of spec 4.3, also bound in simulation) and
// oxbow_afe_switch_chk; helper invariants here make them k-inductive, and
// cover points show that the schedule's events are reachable.
module oxbow_formal_top
  import oxbow_monitor_pkg::*;
#(
    parameter int unsigned NUM_CH = 16,
    parameter int unsigned DAC_BITS = 10,
    parameter int unsigned SETTLE_CYC = 16,
    parameter int unsigned SM_SETTINGS = 4,
    parameter int unsigned SYNC_OFS = 256
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                sync_i,
    input logic                enable_i,
    input logic [PERIOD_W-1:0] frame_period_i,
    input cfg_t                cfg_i
);

  // ---------------------------------------------------------------------------
  // Schedule figures from the specification's formulas (section 2)
  // ---------------------------------------------------------------------------
  localparam int unsigned SPEC_STEPS = SM_SETTINGS * 2 * DAC_BITS;
  localparam int unsigned SPEC_DISCONNECT = 32 + SPEC_STEPS * SETTLE_CYC;
  localparam int unsigned SPEC_SLOT_CYC = SPEC_DISCONNECT + 32;
  localparam int unsigned SPEC_FRAME_CYC = NUM_CH * SPEC_SLOT_CYC;
  localparam int unsigned SPEC_FRAME_BUSY = SYNC_OFS + SPEC_FRAME_CYC;
  localparam int unsigned SPEC_SYNC_LAT = 2;
  localparam int unsigned SPEC_T_FRAME_START = SPEC_SYNC_LAT + 1;
  localparam int unsigned SPEC_FRAME_SPACING =
      (SYNC_OFS >= SPEC_FRAME_CYC) ? SYNC_OFS + 1 : SPEC_FRAME_CYC;
  localparam int unsigned SPEC_C_SLOT_DONE = SPEC_DISCONNECT + 6;
  // Frame time of the last slot's C_SLOT_DONE edge: the latest frame start
  // of the frame after (section 4.3)
  localparam int unsigned SPEC_T_DONE = SPEC_FRAME_BUSY - SPEC_SLOT_CYC + SPEC_C_SLOT_DONE;

  // Widths of the reference model's state (oxbow_frame_ref_chk)
  localparam int unsigned T_W = PERIOD_W + 1;
  localparam int unsigned AGE_W = 14;
  localparam int unsigned CNT_W = 5;
  localparam logic [T_W-1:0] T_ONE = T_W'(1);
  localparam logic [T_W-1:0] T_ACT = T_W'(SPEC_SYNC_LAT);
  localparam logic [T_W-1:0] T_START = T_W'(SPEC_T_FRAME_START);
  localparam logic [T_W-1:0] T_SLOT0 = T_W'(SYNC_OFS);
  localparam logic [T_W-1:0] T_SLOTS_END = T_W'(SYNC_OFS + SPEC_FRAME_CYC);
  localparam logic [T_W-1:0] T_SPACING = T_W'(SPEC_FRAME_SPACING);
  localparam logic [T_W-1:0] T_BUSY = T_W'(SPEC_FRAME_BUSY);
  localparam logic [T_W-1:0] T_DONE = T_W'(SPEC_T_DONE);
  localparam logic [T_W-1:0] T_DONE_PRE = T_W'(SPEC_T_DONE - 2);
  localparam logic [T_W-1:0] T_DONE_LAST = T_W'(SPEC_T_DONE - 1);
  localparam logic [T_W-1:0] T_BUSY_LAST = T_W'(SPEC_FRAME_BUSY + SPEC_SYNC_LAT - 1);
  localparam logic [T_W-1:0] T_WAIT_MAX = T_W'(1) << PERIOD_W;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_SLOT_PRE = AGE_W'(SPEC_SLOT_CYC - 1);
  localparam logic [AGE_W-1:0] AGE_GAP = AGE_W'(SPEC_SLOT_CYC - SPEC_DISCONNECT);
  localparam logic [AGE_W-1:0] AGE_GAP_PRE = AGE_W'(SPEC_SLOT_CYC - SPEC_DISCONNECT - 1);
  localparam logic [CNT_W-1:0] CNT_ALL = CNT_W'(NUM_CH);

  // ---------------------------------------------------------------------------
  // Units under proof, with the harness's configuration
  // ---------------------------------------------------------------------------
  timebase_t                 tb;
  frame_state_t              frame_state;
  logic                      sync_early;
  logic                      sync_missing;
  logic         [NUM_CH-1:0] sw;
  logic         [NUM_CH-1:0] dm_en;
  logic                      slot_strobe;

  localparam int unsigned SLOT_CYC_W = $bits(tb.slot_cyc);
  localparam logic [SLOT_CYC_W-1:0] CYC_AFTER_CONNECT = SLOT_CYC_W'(1);
  localparam logic [SLOT_CYC_W-1:0] CYC_DISCONNECT = SLOT_CYC_W'(SPEC_DISCONNECT);
  localparam logic [SLOT_CYC_W-1:0] CYC_AFTER_DISCONNECT = SLOT_CYC_W'(SPEC_DISCONNECT + 1);

  oxbow_frame_sched #(
      .NUM_CH     (NUM_CH),
      .DAC_BITS   (DAC_BITS),
      .SETTLE_CYC (SETTLE_CYC),
      .SM_SETTINGS(SM_SETTINGS),
      .SYNC_OFS   (SYNC_OFS)
  ) u_frame_sched (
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

  oxbow_afe_switch #(
      .NUM_CH(NUM_CH)
  ) u_afe_switch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tb_i         (tb),
      .cfg_i        (cfg_i),
      .sw_o         (sw),
      .dm_en_o      (dm_en),
      .slot_strobe_o(slot_strobe)
  );

  // ---------------------------------------------------------------------------
  // Checkers: the properties, and the frame-start reference model
  // ---------------------------------------------------------------------------
  logic [  T_W-1:0] ref_t;
  logic             ref_valid;
  logic             ref_real;
  logic [  T_W-1:0] ref_prev_t;
  logic             ref_prev_live;
  logic             ref_pend;
  logic             ref_started;
  logic             ref_t3;
  logic             ref_act;
  logic             ref_act_free;
  logic             ref_seen;
  logic             ref_busy;
  logic             ref_stopped;
  logic             ref_free_run;
  logic [      2:0] ref_sync_hist;
  logic             ref_strobe;
  logic             ref_disc;
  logic [AGE_W-1:0] ref_age;
  logic [CNT_W-1:0] ref_cnt;

  oxbow_frame_ref_chk #(
      .NUM_CH     (NUM_CH),
      .DAC_BITS   (DAC_BITS),
      .SETTLE_CYC (SETTLE_CYC),
      .SM_SETTINGS(SM_SETTINGS),
      .SYNC_OFS   (SYNC_OFS)
  ) u_frame_ref_chk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sync_i         (sync_i),
      .enable_i       (enable_i),
      .frame_period_i (frame_period_i),
      .tb_o           (tb),
      .frame_o        (frame_state),
      .sync_early_o   (sync_early),
      .sync_missing_o (sync_missing),
      .ref_t_o        (ref_t),
      .ref_valid_o    (ref_valid),
      .ref_real_o     (ref_real),
      .ref_prev_t_o   (ref_prev_t),
      .ref_prev_live_o(ref_prev_live),
      .ref_pend_o     (ref_pend),
      .ref_started_o  (ref_started),
      .ref_t3_o       (ref_t3),
      .ref_act_o      (ref_act),
      .ref_act_free_o (ref_act_free),
      .ref_seen_o     (ref_seen),
      .ref_busy_o     (ref_busy),
      .ref_stopped_o  (ref_stopped),
      .ref_free_run_o (ref_free_run),
      .ref_sync_hist_o(ref_sync_hist),
      .ref_strobe_o   (ref_strobe),
      .ref_disc_o     (ref_disc),
      .ref_age_o      (ref_age),
      .ref_cnt_o      (ref_cnt)
  );

  oxbow_afe_switch_chk #(
      .NUM_CH(NUM_CH)
  ) u_afe_switch_chk (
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
  // Reachability (mode cover, one define per task): slot 0 of a sync frame
  // connects; the last slot disconnects, the next frame is accepted at
  // t = FRAME_SPACING (FRAME_CYC at the small configuration) or free-runs
  // from there, its frame start is deferred and its slot 0 connects at the
  // edge after the last slot's last cycle.
  // The deep covers lie 1,630 edges and more after the reset, so their task
  // fixes the environment to one path per task (ENABLE = 1, one sync pulse
  // after the reset, no reset after the first step; then either FRAME_PERIOD
  // = 0, so P = FRAME_SPACING, or a second sync at t = FRAME_SPACING with the
  // deadline further on) and checks from a late step on only; a witness
  // needs one path, the proofs keep every input free.
  // ---------------------------------------------------------------------------
`ifdef OXB_COVER_SLOT0
  always_comb begin
    if (!init_q && rst_ni) begin
      c_slot0_after_sync :
      cover (ref_strobe && (ref_cnt == '0) && ref_seen && !frame_state.free_run);
    end
  end
`endif
`ifdef OXB_COVER_NEXT
  `define OXB_COVER_PATH
`endif
`ifdef OXB_COVER_DEEP
  `define OXB_COVER_PATH
`endif
`ifdef OXB_COVER_EDGE
  `define OXB_COVER_PATH
`endif
`ifdef OXB_COVER_PATH
  // Steps since the first, saturating. The first sync pulse is high at steps
  // 1 and 2 (sampled at step 2, the frame's t = 0). In task next a second
  // pulse is high at steps FRAME_SPACING + 1 and + 2, a sync sampled at
  // t = FRAME_SPACING of the first frame, the first edge at which the
  // specification accepts one; otherwise FRAME_PERIOD is 0 and the next
  // frame free-runs from t = P = FRAME_SPACING. Either next frame has its
  // reference in the first frame's tail, so its frame start is deferred to the last slot's
  // C_SLOT_DONE edge and its slot 0 connects at the first frame's
  // t = FRAME_BUSY. One path each, which the solver follows.
  localparam int unsigned ENV_W = 16;
  localparam logic [ENV_W-1:0] ENV_MAX = '1;
  localparam logic [ENV_W-1:0] ENV_SECOND = ENV_W'(SPEC_FRAME_SPACING + 1);
  logic [ENV_W-1:0] env_step_q = '0;

  always_ff @(posedge clk_i) begin
    if (env_step_q != ENV_MAX) begin
      env_step_q <= env_step_q + ENV_W'(1);
    end
  end

  // In task next FRAME_PERIOD puts the free-run deadline past the second
  // sync, so only a sync frame can start at the edge that the cover names
`ifdef OXB_COVER_NEXT
  localparam bit ENV_SECOND_ON = 1'b1;
  localparam logic [PERIOD_W-1:0] ENV_PERIOD = PERIOD_W'(SPEC_FRAME_BUSY + 64);
`else
  localparam bit ENV_SECOND_ON = 1'b0;
  localparam logic [PERIOD_W-1:0] ENV_PERIOD = '0;
`endif
  logic env_sync;
  assign env_sync = (env_step_q == ENV_W'(1)) || (env_step_q == ENV_W'(2))
                    || (ENV_SECOND_ON && ((env_step_q == ENV_SECOND)
                                          || (env_step_q == ENV_SECOND + ENV_W'(1))));

  always_comb begin
    if (!init_q) begin
      assume (rst_ni && enable_i && (frame_period_i == ENV_PERIOD));
      assume (sync_i == env_sync);
    end
    // Each cover names a design event (the timebase frame-start strobe, a
    // connect) at the edge that the model gives for it: in mode cover the
    // assertions are not in the model, so a cover of model state alone
    // would be reached whatever the design does
    if (!init_q && rst_ni) begin
`ifdef OXB_COVER_DEEP
      c_last_disconnect : cover (ref_disc && (ref_cnt == CNT_ALL));
      c_free_run_start : cover (tb.frame_start && ref_act && ref_act_free);
      c_frame_start_deferred : cover (tb.frame_start && ref_act && !ref_t3);
`endif
`ifdef OXB_COVER_NEXT
      c_sync_at_frame_cyc :
      cover (tb.frame_start && ref_act && !ref_act_free && ref_prev_live
             && (ref_prev_t == ref_t + T_SPACING));
`endif
`ifdef OXB_COVER_EDGE
      c_slot0_at_busy_end :
      cover (ref_strobe && (ref_cnt == '0) && ref_prev_live && (ref_prev_t == T_BUSY));
`endif
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Helper invariants, asserted (and so proved) in every task. They tie the
  // units' and checkers' registers to the reference model so that the
  // properties are inductive in a few steps instead of a frame's length.
  // They read unit and checker internals by hierarchical name.
  // ---------------------------------------------------------------------------
  logic [   T_W-1:0] design_sample_t;
  logic [   T_W-1:0] sample_t;
  logic [   T_W-1:0] next_t;  // frame time of the coming edge, which tb describes
  logic [   T_W-1:0] tb_t;  // frame time implied by the timebase position
  logic [   T_W-1:0] prev_next_t;  // the same in the frame before, while it is live
  logic              in_frame;  // a real frame, after its frame-start edge
  logic              own_latest;  // the coming edge lies in a slot of the latest frame
  logic              own_prev;  // the coming edge lies in a slot of the frame before
  logic [ CNT_W-1:0] cnt_of_slot;  // connects counted by the edge the timebase describes
  logic              tb_in_first;  // the timebase is at a slot's first two cycles
  logic              tb_cyc_in_window;  // the coming edge lies in connect .. disconnect
  logic [NUM_CH-1:0] sw_prev;
  logic [NUM_CH-1:0] dm_en_prev;
  logic [ AGE_W-1:0] open_age;
  logic [ AGE_W-1:0] since;

  assign design_sample_t = T_W'(u_frame_sched.sample_t_q);
  assign sample_t = ref_t - T_ONE;
  assign next_t = ref_t + T_ONE;
  assign tb_t = T_SLOT0 + T_W'(tb.slot_idx) * T_W'(SPEC_SLOT_CYC) + T_W'(tb.slot_cyc);
  assign prev_next_t = ref_prev_t + T_ONE;
  assign in_frame = ref_valid && ref_real && ref_started;
  assign own_latest = ref_valid && ref_real && (next_t >= T_SLOT0) && (next_t < T_SLOTS_END);
  assign own_prev = ref_prev_live && (prev_next_t >= T_SLOT0) && (prev_next_t < T_SLOTS_END);
  assign cnt_of_slot = CNT_W'(tb.slot_idx) + CNT_W'(!tb_in_first);
  assign tb_in_first = tb.in_slot && (tb.slot_cyc <= CYC_AFTER_CONNECT);
  assign tb_cyc_in_window = tb.in_slot && (tb.slot_cyc >= CYC_AFTER_CONNECT)
                            && (tb.slot_cyc <= CYC_DISCONNECT);
  assign sw_prev = u_afe_switch_chk.sw_prev_q;
  assign dm_en_prev = u_afe_switch_chk.dm_en_prev_q;
  assign open_age = AGE_W'(u_afe_switch_chk.open_age_q);
  assign since = u_frame_ref_chk.since_q;

  always_comb begin
    if (!init_q) begin
      // Synchronizer and frame control against the model
      h_sync_meta : assert (u_frame_sched.u_sync.meta_q == ref_sync_hist[0]);
      h_sync_level : assert (u_frame_sched.u_sync.sync_q == ref_sync_hist[1]);
      h_sync_prev : assert (u_frame_sched.sync_prev_q == ref_sync_hist[2]);
      h_no_ref : assert (u_frame_sched.no_ref_q == !ref_valid);
      h_real : assert (u_frame_sched.real_frame_q == ref_real);
      h_free_pend : assert (u_frame_sched.free_pend_q == ref_act_free);
      h_busy : assert (u_frame_sched.busy_q == ref_busy);
      h_stopped : assert (u_frame_sched.stopped_q == ref_stopped);
      h_free_run : assert (u_frame_sched.free_run_q == ref_free_run);
      h_start_pend : assert (u_frame_sched.start_pend_q == ref_pend);
      h_missing : assert (u_frame_sched.sync_missing_q == (ref_t3 && ref_act_free));
      h_frame_start : assert (tb.frame_start == ref_act);
      // Model state of the frame start: t = 3 or deferred to the previous
      // frame's C_SLOT_DONE edge, the previous frame at least FRAME_SPACING ahead
      h_act_t :
      assert (!ref_act || (ref_real && ref_valid && !ref_started && !ref_pend
                           && ((ref_t == T_ACT) || (ref_prev_live && (ref_prev_t == T_DONE_LAST)))));
      h_t3 : assert (!ref_t3 || (ref_real && ref_valid && !ref_started && (ref_t == T_ACT)));
      h_pend :
      assert (!ref_pend || (ref_real && ref_valid && !ref_started && ref_prev_live
                            && (ref_prev_t <= T_DONE_PRE)));
      h_unstarted : assert (!(ref_real && ref_valid && !ref_started) || ref_pend || ref_act);
      h_started : assert (!ref_started || (ref_real && (ref_t >= T_START)));
      // A frame start inside the previous frame's tail is not before its
      // last slot's C_SLOT_DONE edge
      h_started_done : assert (!(ref_started && ref_prev_live) || (ref_prev_t >= T_DONE));
      h_prev :
      assert (!ref_prev_live || (ref_real && ref_valid && (ref_prev_t <= T_BUSY_LAST)
                                 && (ref_prev_t >= ref_t + T_SPACING)));
      h_lag : assert (!ref_valid || (design_sample_t == sample_t));
      h_t_floor : assert (!ref_valid || (ref_t >= T_ACT));
      h_t_wait : assert (!ref_valid || (ref_t <= T_WAIT_MAX));
      h_stopped_t :
      assert (ref_valid || !ref_real || ((design_sample_t >= T_BUSY) && (ref_t > T_BUSY_LAST)));
      h_seen : assert (!in_frame || ref_seen);
      // Timebase against the frame time of the coming edge
      h_tb_range :
      assert (!tb.in_slot
                           || ((int'(tb.slot_idx) < int'(NUM_CH))
                               && (int'(tb.slot_cyc) < int'(SPEC_SLOT_CYC))));
      h_tb_slot : assert (tb.in_slot == (own_latest || own_prev));
      h_tb_time : assert (!tb.in_slot || (tb_t == (own_prev ? prev_next_t : next_t)));
      h_tb_connect : assert (tb.connect == (tb.in_slot && (tb.slot_cyc == '0)));
      h_tb_disconnect : assert (tb.disconnect == (tb.in_slot && (tb.slot_cyc == CYC_DISCONNECT)));
      h_start_not_connect : assert (!(tb.frame_start && tb.connect));
      // Strobe and history against the timebase
      h_strobe : assert (slot_strobe == (tb.in_slot && (tb.slot_cyc == CYC_AFTER_CONNECT)));
      h_ref_strobe : assert (ref_strobe == slot_strobe);
      h_chk_connect : assert (u_afe_switch_chk.connect_q == ref_strobe);
      h_chk_disconnect : assert (u_afe_switch_chk.disconnect_q == ref_disc);
      h_disconnect_q : assert (ref_disc == (tb.in_slot && (tb.slot_cyc == CYC_AFTER_DISCONNECT)));
      h_age_in_slot :
      assert (!(tb.in_slot && !tb_in_first) || (ref_age == AGE_W'(tb.slot_cyc - 1'b1)));
      h_age_slot_start :
      assert (!(tb_in_first && (tb.slot_idx != '0))
                                  || (ref_age == AGE_SLOT_PRE + AGE_W'(tb.slot_cyc)));
      h_age_gap :
      assert (!(!tb.in_slot || (tb_in_first && (tb.slot_idx == '0))) || (ref_age >= AGE_SLOT_PRE));
      h_since :
      assert (since == (ref_strobe ? AGE_W'(1) : ((ref_age == AGE_MAX) ? AGE_MAX : ref_age + 1'b1)));
      h_in_frame : assert (u_frame_ref_chk.in_frame_q == ((ref_cnt != '0) || ref_strobe));
      // The previous frame's last slot runs on after the new frame's start,
      // which clears the count
      h_cnt_in_slot :
      assert (!tb.in_slot || (ref_cnt == ((own_prev && ref_started) ? '0 : cnt_of_slot)));
      h_cnt_before : assert (!(in_frame && (next_t < T_SLOT0)) || (ref_cnt == '0));
      h_cnt_after :
      assert (!(ref_seen && !(in_frame && (next_t < T_SLOTS_END))
                && !(ref_prev_live && !ref_started && (prev_next_t < T_SLOTS_END)))
              || (ref_cnt == CNT_ALL));
      // Switch drive against the timebase: closed only in connect ..
      // disconnect of the slot's own channel, constant there
      h_sw_window :
      assert ((sw == '0) || (tb_cyc_in_window && (sw == (NUM_CH'(1) << tb.slot_idx))));
      h_dm_en_window :
      assert ((dm_en == '0) || (tb_cyc_in_window && (dm_en == (NUM_CH'(1) << tb.slot_idx))));
      h_sw_prev :
      assert (!(tb.in_slot && (tb.slot_cyc > CYC_AFTER_CONNECT) && (tb.slot_cyc <= CYC_DISCONNECT))
                          || ((sw == sw_prev) && (dm_en == dm_en_prev)));
      h_sw_prev_open :
      assert ((tb.in_slot && (tb.slot_cyc > CYC_AFTER_CONNECT)
                                 && (tb.slot_cyc <= CYC_AFTER_DISCONNECT))
                               || (sw_prev == '0));
      // Edges open before the coming one: at least the report gap at a connect
      h_open_report :
      assert (!(tb.in_slot && (tb.slot_cyc > CYC_DISCONNECT))
                             || (open_age >= AGE_W'(tb.slot_cyc - CYC_AFTER_DISCONNECT)));
      h_open_idle : assert (!(!tb.in_slot || (tb.slot_cyc == '0)) || (open_age >= AGE_GAP_PRE));
      h_open_disabled :
      assert (!(tb_cyc_in_window && (sw == '0)) || (open_age >= AGE_GAP_PRE + AGE_W'(tb.slot_cyc)));
      h_open_connect :
      assert (!(tb.in_slot && (tb.slot_cyc == CYC_AFTER_CONNECT)) || (open_age >= AGE_GAP));
    end
  end

  // Outputs the proofs do not observe
  logic unused_outputs;
  assign unused_outputs = ^{frame_state.frame_num, T_BUSY};

endmodule
