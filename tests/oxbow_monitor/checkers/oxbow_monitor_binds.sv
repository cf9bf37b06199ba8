// oxbow_monitor_binds: binds the checkers of tests/oxbow_monitor/checkers/ into
// every instance of their units, with the unit's own parameters. Compiled
// with the benches, never with the RTL; the binds are at file level, so
// they act in whatever top the file is compiled with.

bind oxbow_frame_sched oxbow_frame_ref_chk #(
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
    .tb_o           (tb_o),
    .frame_o        (frame_o),
    .sync_early_o   (sync_early_o),
    .sync_missing_o (sync_missing_o),
    .ref_t_o        (),
    .ref_valid_o    (),
    .ref_real_o     (),
    .ref_prev_t_o   (),
    .ref_prev_live_o(),
    .ref_pend_o     (),
    .ref_started_o  (),
    .ref_t3_o       (),
    .ref_act_o      (),
    .ref_act_free_o (),
    .ref_seen_o     (),
    .ref_busy_o     (),
    .ref_stopped_o  (),
    .ref_free_run_o (),
    .ref_sync_hist_o(),
    .ref_strobe_o   (),
    .ref_disc_o     (),
    .ref_age_o      (),
    .ref_cnt_o      ()
);

bind oxbow_afe_switch oxbow_afe_switch_chk #(.NUM_CH(NUM_CH)) u_afe_switch_chk (.*);

bind oxbow_delay_readout oxbow_delay_readout_chk #(
    .NUM_CH     (NUM_CH),
    .DAC_BITS   (DAC_BITS),
    .SETTLE_CYC (SETTLE_CYC),
    .SM_SETTINGS(SM_SETTINGS),
    .TDC_TAPS   (TDC_TAPS)
) u_delay_readout_chk (.*);

bind oxbow_trim_bank oxbow_trim_bank_chk #(
    .NUM_CH  (NUM_CH),
    .DAC_BITS(DAC_BITS)
) u_trim_bank_chk (.*);
