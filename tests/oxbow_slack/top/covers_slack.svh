// Cover points of the test plan (specification, section 16) for make coverage,
// included in tb_top: each names an event that a test of the plan has to reach,
// seen on the top's ports, the units' ports and the count_edge probe only.
// tests/cases/oxbow_slack/cover_points.txt maps the plan's items to them.

// Registered views (declared with a value: never random at the first edge)
bit cv_armed = 1'b0;  // one clk_i edge out of reset seen
bit cv_active_q = 1'b0;
bit cv_writer_q = 1'b0;
bit cv_rec_sweep_q = 1'b0;
bit cv_pending_q = 1'b0;
bit cv_now_q = 1'b0;
bit cv_in_wait = 1'b0;  // sweep window open (opened .. done, time-out or abort)
bit cv_in_rec = 1'b0;  // linear record outstanding (record .. acknowledge)
bit cv_slack_warn_q = 1'b0;
bit cv_irq_q = 1'b0;
logic [NUM_MON-1:0] cv_rec_mask_q = '0;
logic [NUM_MON-1:0] cv_warn_q = '0;
logic [NUM_MON-1:0] cv_warn_clr_q = '0;
logic [7:0] cv_ptr_q = '0;
int cv_ratio_pct = 100;
int cv_since_change = 0;  // clk_i edges since dly_code_o or mon_en_o changed
logic [NUM_MON-1:0][DLY_BITS-1:0] cv_code_q = '0;
logic [NUM_MON-1:0] cv_en_q = '0;
logic [NUM_MON-1:0][DLY_BITS-1:0] cv_code_req_q = '0;
bit cv_wt_write_q = 1'b0;  // WIN_TIMEOUT write accepted at the last edge, a window open

// Per-monitor conditions folded to one bit each
logic [3:0] cv_status_seen;  // RESULT statuses of the monitors just recorded
logic [3:0] cv_trend_seen;  // trend statuses of all monitors
logic cv_viol_sat;
logic cv_act_sat;
logic cv_guard_sat;
logic cv_min_changed;
oxbow_slack_pkg::mon_min_t [NUM_MON-1:0] cv_min_q;

always_comb begin
  cv_status_seen = '0;
  cv_trend_seen = '0;
  cv_viol_sat = 1'b0;
  cv_act_sat = 1'b0;
  cv_guard_sat = 1'b0;
  for (int m = 0; m < NUM_MON; m++) begin
    if (cv_rec_mask_q[m] && u_dut.u_sweep.result_o[m].valid)
      cv_status_seen[u_dut.u_sweep.result_o[m].status] = 1'b1;
    cv_trend_seen[u_dut.u_trend.trend_o[m].status] = 1'b1;
    if (u_dut.u_core_count.viol_cnt_o[m] == '1) cv_viol_sat = 1'b1;
    if (u_dut.u_core_count.act_cnt_o[m] == '1) cv_act_sat = 1'b1;
    if (u_dut.u_guard.win_en_i[m] && u_dut.u_guard.viol_cnt_i[m] == '1) cv_guard_sat = 1'b1;
  end
  cv_min_changed = (u_dut.u_history.min_o != cv_min_q);
end

always @(posedge clk_i) begin
  cv_armed <= (rst_ni === 1'b1);
  cv_active_q <= (u_dut.u_sweep.active_o === 1'b1);
  cv_writer_q <= (u_dut.u_history.writer_busy_o === 1'b1);
  cv_rec_sweep_q <= (u_dut.u_sweep.rec_sweep_o === 1'b1);
  if (u_dut.u_sweep.rec_sweep_o === 1'b1) cv_rec_mask_q <= u_dut.u_sweep.rec_mask_o;
  cv_pending_q <= (u_dut.u_sweep.pending_o === 1'b1);
  cv_now_q <= (u_dut.u_sweep.sweep_now_i === 1'b1);
  if (rst_ni !== 1'b1 || u_dut.u_sweep.done_i || u_dut.u_sweep.timeout_i ||
      u_dut.u_sweep.win_abort_o)
    cv_in_wait <= 1'b0;
  else if (u_dut.u_sweep.opened_i && u_dut.u_sweep.active_o) cv_in_wait <= 1'b1;
  if (rst_ni !== 1'b1 || u_dut.u_sweep.rec_ack_i || !u_dut.u_sweep.active_o) cv_in_rec <= 1'b0;
  else if (u_dut.u_sweep.rec_linear_o) cv_in_rec <= 1'b1;
  cv_slack_warn_q <= slack_warn_o;
  cv_irq_q <= irq_o;
  cv_warn_q <= u_dut.u_guard.warn_o;
  cv_warn_clr_q <= u_dut.u_guard.warn_clr_i;
  cv_ptr_q <= 8'(u_dut.u_history.ptr_o);
  cv_min_q <= u_dut.u_history.min_o;
  cv_ratio_pct <= int'(u_clk.ratio_now * 100.0);
  cv_code_q <= dly_code_o;
  cv_en_q <= mon_en_o;
  cv_code_req_q <= u_dut.u_dly_drive.code_req_i;
  cv_wt_write_q <= wt_accepting() && u_dut.u_dly_drive.win_open_o;
  if (dly_code_o != cv_code_q || mon_en_o != cv_en_q) cv_since_change <= 1;
  else if (cv_since_change < 1000) cv_since_change <= cv_since_change + 1;
end

// sweep_ratio: SAR sweeps at each clock ratio, every status
`OXB_COVER(c_sar_sweep_r025, u_dut.u_sweep.rec_sweep_o && cv_ratio_pct == 25, clk_i, rst_ni)
`OXB_COVER(c_sar_sweep_r050, u_dut.u_sweep.rec_sweep_o && cv_ratio_pct == 50, clk_i, rst_ni)
`OXB_COVER(c_sar_sweep_r100, u_dut.u_sweep.rec_sweep_o && cv_ratio_pct == 100, clk_i, rst_ni)
`OXB_COVER(c_sar_sweep_r150, u_dut.u_sweep.rec_sweep_o && cv_ratio_pct == 150, clk_i, rst_ni)
`OXB_COVER(c_sar_sweep_r200, u_dut.u_sweep.rec_sweep_o && cv_ratio_pct == 200, clk_i, rst_ni)
`OXB_COVER(c_status_ok, cv_rec_sweep_q && cv_status_seen[0], clk_i, rst_ni)
`OXB_COVER(c_status_not_exercised, cv_rec_sweep_q && cv_status_seen[1], clk_i, rst_ni)
`OXB_COVER(c_status_no_slack, cv_rec_sweep_q && cv_status_seen[2], clk_i, rst_ni)
`OXB_COVER(c_status_beyond_range, cv_rec_sweep_q && cv_status_seen[3], clk_i, rst_ni)
`OXB_COVER(c_sweep_masked_monitor, u_dut.u_sweep.rec_sweep_o && !(&u_dut.u_sweep.rec_mask_o),
           clk_i, rst_ni)
// sweep_timer: a start requested by the timer, a request while one is pending
`OXB_COVER(c_timer_request, u_dut.u_sweep.pending_o && !cv_pending_q && !cv_now_q, clk_i, rst_ni)
`OXB_COVER(c_request_while_pending, u_dut.u_sweep.sweep_now_i && u_dut.u_sweep.pending_o, clk_i,
           rst_ni)
// linear_mode: records of the codes, the last code
`OXB_COVER(c_linear_record, u_dut.u_sweep.rec_linear_o, clk_i, rst_ni)
`OXB_COVER(c_linear_last_code, u_dut.u_sweep.rec_linear_o && (&u_dut.u_sweep.rec_code_o), clk_i,
           rst_ni)
// count_exact: windows at the extreme ratios, CNT_LAST read
`OXB_COVER(c_window_r025, u_dut.u_core_count.done_o && cv_ratio_pct == 25, clk_i, rst_ni)
`OXB_COVER(c_window_r200, u_dut.u_core_count.done_o && cv_ratio_pct == 200, clk_i, rst_ni)
`OXB_COVER(c_window_obs_one, u_dut.u_core_count.done_o && u_dut.u_core_count.obs_cyc_i <= 1, clk_i,
           rst_ni)
`OXB_COVER(c_cnt_last_read, avs_read_i && !avs_waitrequest_o && avs_address_i == 14'h01A, clk_i,
           rst_ni)
// guard_warn: warnings, host and automatic clearing, automatic codes
`OXB_COVER(c_warn_rise, u_dut.u_guard.ev_warn_o, clk_i, rst_ni)
`OXB_COVER(c_slack_warn_rise, slack_warn_o && !cv_slack_warn_q, clk_i, rst_ni)
`OXB_COVER(c_warn_host_clear, |(cv_warn_q & ~u_dut.u_guard.warn_o & cv_warn_clr_q), clk_i, rst_ni)
`OXB_COVER(c_warn_clean_clear, |(cv_warn_q & ~u_dut.u_guard.warn_o & ~cv_warn_clr_q), clk_i, rst_ni)
`OXB_COVER(
    c_guard_auto_code,
    u_dut.u_guard.opened_i && !u_dut.u_guard.sweep_active_i && |(u_dut.u_guard.warn_auto_i & u_dut.u_guard.win_en_i),
    clk_i, rst_ni)
`OXB_COVER(c_guard_window_done, u_dut.u_guard.done_i && !u_dut.u_guard.sweep_active_i, clk_i,
           rst_ni)
// trend_alarm: alarm, every trend status, every TREND_N
`OXB_COVER(c_trend_done, u_dut.u_trend.ev_done_o, clk_i, rst_ni)
`OXB_COVER(c_trend_alarm, u_dut.u_trend.ev_alarm_o, clk_i, rst_ni)
`OXB_COVER(c_trend_insufficient, u_dut.u_trend.ev_done_o && cv_trend_seen[0], clk_i, rst_ni)
`OXB_COVER(c_trend_valid, u_dut.u_trend.ev_done_o && cv_trend_seen[1], clk_i, rst_ni)
`OXB_COVER(c_trend_no_degradation, u_dut.u_trend.ev_done_o && cv_trend_seen[2], clk_i, rst_ni)
`OXB_COVER(c_trend_n8, u_dut.u_trend.start_i && u_dut.u_trend.trend_n_i == 2'd0, clk_i, rst_ni)
`OXB_COVER(c_trend_n16, u_dut.u_trend.start_i && u_dut.u_trend.trend_n_i == 2'd1, clk_i, rst_ni)
`OXB_COVER(c_trend_n32, u_dut.u_trend.start_i && u_dut.u_trend.trend_n_i >= 2'd2, clk_i, rst_ni)
// hist_wrap: ring wrap, full ring, a minimum updated
`OXB_COVER(c_hist_wrap, cv_ptr_q == 8'(HIST_DEPTH - 1) && u_dut.u_history.ptr_o == '0, clk_i,
           rst_ni)
`OXB_COVER(c_hist_full, u_dut.u_history.rec_sweep_i && u_dut.u_history.fill_o == 9'(HIST_DEPTH),
           clk_i, rst_ni)
`OXB_COVER(c_min_update, cv_min_changed && cv_armed, clk_i, rst_ni)
// hist_race: bus reads held behind the writer and behind trend
`OXB_COVER(c_bus_wait_writer,
           u_dut.u_history.bus_rd_i && u_dut.u_history.bus_wait_o && u_dut.u_history.writer_busy_o,
           clk_i, rst_ni)
`OXB_COVER(c_bus_wait_trend,
           u_dut.u_history.bus_rd_i && u_dut.u_history.bus_wait_o && u_dut.u_history.tr_req_i,
           clk_i, rst_ni)
// core_clock_stop / core_reset_window: time-outs in a sweep and in the guard,
// a core reset with a window open, a time-out of a request held by a busy crossing
`OXB_COVER(c_timeout_sweep, u_dut.u_sweep.ev_core_clock_o, clk_i, rst_ni)
`OXB_COVER(c_timeout_guard, u_dut.u_guard.ev_core_clock_o, clk_i, rst_ni)
`OXB_COVER(c_timeout_busy_crossing, u_dut.u_dly_drive.timeout_o && !u_dut.u_dly_drive.win_open_o,
           clk_i, rst_ni)
`OXB_COVER(c_core_reset_in_window, !core_rst_ni && u_dut.u_dly_drive.win_open_o, clk_i, rst_ni)
`OXB_COVER(c_core_stopped_in_window, !u_clk.core_run && u_dut.u_dly_drive.win_open_o, clk_i, rst_ni)
// timeout_lowered: a time-out in the cycle after a WIN_TIMEOUT write accepted
// in a window (the bound lowered to or below the running timer + 1), in a
// sweep window and in a guard window
`OXB_COVER(c_timeout_lowered_sweep,
           cv_wt_write_q && u_dut.u_dly_drive.timeout_o && u_dut.u_sweep.active_o, clk_i, rst_ni)
`OXB_COVER(c_timeout_lowered_guard,
           cv_wt_write_q && u_dut.u_dly_drive.timeout_o && !u_dut.u_sweep.active_o, clk_i, rst_ni)
// reset_in_sweep: block reset in a sweep and in a record (no disable: the reset is the point)
c_reset_in_sweep :
cover property (@(posedge clk_i) cv_armed && !rst_ni && cv_active_q);
c_reset_in_record :
cover property (@(posedge clk_i) cv_armed && !rst_ni && cv_writer_q);
// abort_sweep: CMD.ABORT in OPEN, WAIT and REC, ENABLE 0 in a sweep
`OXB_COVER(
    c_abort_open,
    u_dut.u_sweep.abort_cmd_i && u_dut.u_sweep.active_o && u_dut.u_sweep.open_req_o && !cv_in_wait && !cv_in_rec,
    clk_i, rst_ni)
`OXB_COVER(c_abort_wait, u_dut.u_sweep.abort_cmd_i && cv_in_wait, clk_i, rst_ni)
`OXB_COVER(c_abort_rec, u_dut.u_sweep.abort_cmd_i && cv_in_rec, clk_i, rst_ni)
`OXB_COVER(c_disable_in_sweep, !u_dut.u_sweep.enable_i && u_dut.u_sweep.active_o, clk_i, rst_ni)
`OXB_COVER(c_sweep_abort_event, u_dut.u_sweep.ev_abort_o, clk_i, rst_ni)
// cnt_saturation: both counters saturated, CNT_SAT, a saturated guard window
`OXB_COVER(c_viol_saturated, u_dut.u_core_count.done_o && cv_viol_sat, clk_i, rst_ni)
`OXB_COVER(c_act_saturated, u_dut.u_core_count.done_o && cv_act_sat, clk_i, rst_ni)
`OXB_COVER(c_cnt_sat_event, u_dut.u_core_count.sat_o, clk_i, rst_ni)
`OXB_COVER(c_guard_saturated,
           u_dut.u_guard.done_i && !u_dut.u_guard.sweep_active_i && cv_guard_sat, clk_i, rst_ni)
// shadow_write: the request changes while a window is open
`OXB_COVER(c_code_req_in_window,
           u_dut.u_dly_drive.win_open_o && u_dut.u_dly_drive.code_req_i != cv_code_req_q, clk_i,
           rst_ni)
`OXB_COVER(
    c_open_at_settle,
    u_dut.u_dly_drive.opened_o && cv_since_change + 1 == ((u_dut.u_dly_drive.settle_cyc_i == 0) ? 1 : int'(u_dut.u_dly_drive.settle_cyc_i)),
    clk_i, rst_ni)
// bus_random: held reads, unmapped reads, event W1C, interrupt
`OXB_COVER(c_bus_read_held, avs_read_i && avs_waitrequest_o, clk_i, rst_ni)
`OXB_COVER(c_bus_unmapped_read, avs_read_i && avs_address_i >= 14'h01C && avs_address_i < 14'h040,
           clk_i, rst_ni)
`OXB_COVER(c_events_w1c, avs_write_i && avs_address_i == 14'h012 && avs_writedata_i[6:0] != 0,
           clk_i, rst_ni)
`OXB_COVER(c_irq_rise, irq_o && !cv_irq_q, clk_i, rst_ni)
