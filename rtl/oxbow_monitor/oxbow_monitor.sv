// oxbow_monitor: time-shared health-monitor engine for up to NUM_CH analog
// front-end channels (offset-voltage search, SAR-ADC delay readout, trims
// and spare requests), locked to the servo sync pulse.
module oxbow_monitor
  import oxbow_monitor_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              sync_i,
    // Avalon-MM slave (configuration and status)
    input  logic [  CSR_AW-1:0]               avs_address_i,
    input  logic                              avs_read_i,
    input  logic                              avs_write_i,
    input  logic [        31:0]               avs_writedata_i,
    input  logic [         3:0]               avs_byteenable_i,
    output logic [        31:0]               avs_readdata_o,
    output logic                              avs_readdatavalid_o,
    output logic                              avs_waitrequest_o,
    // Avalon-ST source (records)
    output logic [   REC_W-1:0]               aso_data_o,
    output logic                              aso_valid_o,
    input  logic                              aso_ready_i,
    // shared offset-voltage instrument
    output logic [  NUM_CH-1:0]               sw_o,                 // SW1 and SW2 of channel k
    output logic [DAC_BITS-1:0]               dac_beta_o,
    output logic                              dac_sign_o,
    output logic [         2:0]               sm_o,                 // {SM3, SM2, SM1}
    input  logic                              comp_i,               // asynchronous
    // per-channel SAR-ADC delay monitors
    output logic [  NUM_CH-1:0]               dm_en_o,
    input  logic [  NUM_CH-1:0]               dm_finish_i,          // asynchronous
    input  logic [  NUM_CH-1:0][TDC_TAPS-1:0] dm_code_i,
    // per-channel recalibration and spare
    output logic [  NUM_CH-1:0][  TRIM_W-1:0] trim_o,               // {S, beta}
    output logic [  NUM_CH-1:0]               spare_req_o,
    // timing and interrupt
    output logic                              slot_strobe_o,
    output logic                              irq_o
);
  `include "oxbow_assert.svh"

  // Elaboration-time range checks of the package parameters (spec section 2)
  if (NUM_CH < 1 || NUM_CH > 16) begin : g_bad_num_ch
    $error("NUM_CH %0d outside 1..16", NUM_CH);
  end
  if (DAC_BITS < 4 || DAC_BITS > 12) begin : g_bad_dac_bits
    $error("DAC_BITS %0d outside 4..12", DAC_BITS);
  end
  if (SETTLE_CYC < 16 || SETTLE_CYC > 64) begin : g_bad_settle
    $error("SETTLE_CYC %0d outside 16..64", SETTLE_CYC);
  end
  if (SM_SETTINGS < 1 || SM_SETTINGS > 4) begin : g_bad_sm_settings
    $error("SM_SETTINGS %0d outside 1..4", SM_SETTINGS);
  end
  if (TDC_TAPS < 2 || TDC_TAPS > 15) begin : g_bad_taps
    $error("TDC_TAPS %0d outside 2..15", TDC_TAPS);
  end
  if (SYNC_OFS < 8 || SYNC_OFS > 4095) begin : g_bad_sync_ofs
    $error("SYNC_OFS %0d outside 8..4095", SYNC_OFS);
  end
  if (FIFO_DEPTH < 4 || FIFO_DEPTH > 64 || (FIFO_DEPTH & (FIFO_DEPTH - 1)) != 0) begin : g_bad_fifo
    $error("FIFO_DEPTH %0d not a power of two in 4..64", FIFO_DEPTH);
  end

  logic                                      rst_n;
  timebase_t                                 timebase;
  frame_state_t                              frame_state;
  cfg_t                                      cfg_active;
  logic                                      engine_enable;
  logic                                      sync_early;
  logic                                      sync_missing;
  ofs_result_t                               ofs_result;
  dly_result_t                               dly_result;
  logic         [DROP_CNT_W-1:0]             drop_cnt;
  logic                                      drop_cnt_clr;
  logic                                      drop_event;
  logic                                      error_event;
  logic                                      spare_event;
  logic         [    NUM_CH-1:0]             spare_clr;
  logic         [    NUM_CH-1:0][TRIM_W-1:0] trim_preload;
  logic         [    NUM_CH-1:0]             trim_preload_en;

  // Asynchronous assert makes the outputs safe at once; release is synchronous.
  oxbow_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  oxbow_frame_sched u_frame_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .sync_i        (sync_i),
      .enable_i      (engine_enable),
      .frame_period_i(cfg_active.frame_period),
      .tb_o          (timebase),
      .frame_o       (frame_state),
      .sync_early_o  (sync_early),
      .sync_missing_o(sync_missing)
  );

  oxbow_afe_switch u_afe_switch (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tb_i         (timebase),
      .cfg_i        (cfg_active),
      .sw_o         (sw_o),
      .dm_en_o      (dm_en_o),
      .slot_strobe_o(slot_strobe_o)
  );

  oxbow_offset_search u_offset_search (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .tb_i      (timebase),
      .cfg_i     (cfg_active),
      .comp_i    (comp_i),
      .dac_beta_o(dac_beta_o),
      .dac_sign_o(dac_sign_o),
      .sm_o      (sm_o),
      .result_o  (ofs_result)
  );

  oxbow_delay_readout u_delay_readout (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .tb_i       (timebase),
      .cfg_i      (cfg_active),
      .dm_finish_i(dm_finish_i),
      .dm_code_i  (dm_code_i),
      .result_o   (dly_result)
  );

  oxbow_trim_bank u_trim_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tb_i         (timebase),
      .cfg_i        (cfg_active),
      .ofs_result_i (ofs_result),
      .preload_i    (trim_preload),
      .preload_en_i (trim_preload_en),
      .spare_clr_i  (spare_clr),
      .trim_o       (trim_o),
      .spare_req_o  (spare_req_o),
      .spare_event_o(spare_event)
  );

  oxbow_result_path u_result_path (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .tb_i          (timebase),
      .cfg_i         (cfg_active),
      .frame_i       (frame_state),
      .ofs_result_i  (ofs_result),
      .dly_result_i  (dly_result),
      .st_data_o     (aso_data_o),
      .st_valid_o    (aso_valid_o),
      .st_ready_i    (aso_ready_i),
      .drop_cnt_o    (drop_cnt),
      .drop_cnt_clr_i(drop_cnt_clr),
      .drop_event_o  (drop_event),
      .error_event_o (error_event)
  );

  oxbow_csr u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .avs_address_i      (avs_address_i),
      .avs_read_i         (avs_read_i),
      .avs_write_i        (avs_write_i),
      .avs_writedata_i    (avs_writedata_i),
      .avs_byteenable_i   (avs_byteenable_i),
      .avs_readdata_o     (avs_readdata_o),
      .avs_readdatavalid_o(avs_readdatavalid_o),
      .avs_waitrequest_o  (avs_waitrequest_o),
      .tb_i               (timebase),
      .frame_i            (frame_state),
      .sync_early_i       (sync_early),
      .sync_missing_i     (sync_missing),
      .drop_event_i       (drop_event),
      .error_event_i      (error_event),
      .spare_event_i      (spare_event),
      .drop_cnt_i         (drop_cnt),
      .spare_req_i        (spare_req_o),
      .trim_i             (trim_o),
      .cfg_o              (cfg_active),
      .enable_o           (engine_enable),
      .drop_cnt_clr_o     (drop_cnt_clr),
      .spare_clr_o        (spare_clr),
      .preload_o          (trim_preload),
      .preload_en_o       (trim_preload_en),
      .irq_o              (irq_o)
  );

  // Block-level invariants: one channel at a time on the shared instrument,
  // and the instrument idle whenever no channel is connected.
  `OXB_ASSERT_ONEHOT0(a_sw_onehot, sw_o, clk_i, rst_n)
  `OXB_ASSERT_ONEHOT0(a_dm_en_onehot, dm_en_o, clk_i, rst_n)
  `OXB_ASSERT_IMPL(a_dac_idle_when_open, sw_o == '0, dac_beta_o == '0 && !dac_sign_o && sm_o == '0,
                   clk_i, rst_n)
  `OXB_ASSERT_KNOWN(a_outputs_known, {sw_o, dm_en_o, dac_beta_o, dac_sign_o, sm_o, aso_valid_o,
                                      trim_o, spare_req_o, slot_strobe_o, irq_o,
                                      avs_readdatavalid_o, avs_waitrequest_o}, clk_i, rst_n)

endmodule
