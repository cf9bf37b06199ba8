// oxbow_monitor: time-shared health-monitor engine for up to NUM_CH analog
// front-end channels (offset-voltage search, SAR-ADC delay readout, trims
// and spare requests), locked to the servo sync pulse.
module oxbow_monitor
  import oxbow_monitor_pkg::*;
#(
    parameter  int unsigned NUM_CH      = 16,           // channels, 1..16
    parameter  int unsigned DAC_BITS    = 10,           // offset DAC bits, 4..12
    parameter  int unsigned SETTLE_CYC  = 16,           // cycles per search step, 16..64
    parameter  int unsigned SM_SETTINGS = 4,            // SM1/SM2 settings searched, 1..4
    parameter  int unsigned TDC_TAPS    = 8,            // delay-line taps, 2..15
    parameter  int unsigned SYNC_OFS    = 256,          // sync edge to slot 0 connect, 8..4095
    parameter  int unsigned FIFO_DEPTH  = 32,           // result FIFO records, power of 2, 4..64
    localparam int unsigned TRIM_W      = DAC_BITS + 1  // {sign, magnitude}
) (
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

  // Elaboration-time range checks of the parameters (spec section 2); the
  // maxima are the package's, to which the shared types are sized
  localparam int unsigned NUM_CH_MIN = 1;
  localparam int unsigned DAC_BITS_MIN = 4;
  localparam int unsigned SETTLE_CYC_MIN = 16;
  localparam int unsigned SM_SETTINGS_MIN = 1;
  localparam int unsigned TDC_TAPS_MIN = 2;
  localparam int unsigned SYNC_OFS_MIN = 8;
  localparam int unsigned FIFO_DEPTH_MIN = 4;

  if (NUM_CH < NUM_CH_MIN || NUM_CH > NUM_CH_MAX) begin : g_bad_num_ch
    $error("NUM_CH %0d outside %0d..%0d", NUM_CH, NUM_CH_MIN, NUM_CH_MAX);
  end
  if (DAC_BITS < DAC_BITS_MIN || DAC_BITS > DAC_BITS_MAX) begin : g_bad_dac_bits
    $error("DAC_BITS %0d outside %0d..%0d", DAC_BITS, DAC_BITS_MIN, DAC_BITS_MAX);
  end
  if (SETTLE_CYC < SETTLE_CYC_MIN || SETTLE_CYC > SETTLE_CYC_MAX) begin : g_bad_settle
    $error("SETTLE_CYC %0d outside %0d..%0d", SETTLE_CYC, SETTLE_CYC_MIN, SETTLE_CYC_MAX);
  end
  if (SM_SETTINGS < SM_SETTINGS_MIN || SM_SETTINGS > SM_SETTINGS_MAX) begin : g_bad_sm_settings
    $error("SM_SETTINGS %0d outside %0d..%0d", SM_SETTINGS, SM_SETTINGS_MIN, SM_SETTINGS_MAX);
  end
  if (TDC_TAPS < TDC_TAPS_MIN || TDC_TAPS > TDC_TAPS_MAX) begin : g_bad_taps
    $error("TDC_TAPS %0d outside %0d..%0d", TDC_TAPS, TDC_TAPS_MIN, TDC_TAPS_MAX);
  end
  if (SYNC_OFS < SYNC_OFS_MIN || SYNC_OFS > SYNC_OFS_MAX) begin : g_bad_sync_ofs
    $error("SYNC_OFS %0d outside %0d..%0d", SYNC_OFS, SYNC_OFS_MIN, SYNC_OFS_MAX);
  end
  if (FIFO_DEPTH < FIFO_DEPTH_MIN || FIFO_DEPTH > FIFO_DEPTH_MAX
      || (FIFO_DEPTH & (FIFO_DEPTH - 1)) != 0) begin : g_bad_fifo
    $error(
        "FIFO_DEPTH %0d not a power of two in %0d..%0d", FIFO_DEPTH, FIFO_DEPTH_MIN, FIFO_DEPTH_MAX
    );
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

  oxbow_frame_sched #(
      .NUM_CH     (NUM_CH),
      .DAC_BITS   (DAC_BITS),
      .SETTLE_CYC (SETTLE_CYC),
      .SM_SETTINGS(SM_SETTINGS),
      .SYNC_OFS   (SYNC_OFS)
  ) u_frame_sched (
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

  oxbow_afe_switch #(
      .NUM_CH(NUM_CH)
  ) u_afe_switch (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tb_i         (timebase),
      .cfg_i        (cfg_active),
      .sw_o         (sw_o),
      .dm_en_o      (dm_en_o),
      .slot_strobe_o(slot_strobe_o)
  );

  oxbow_offset_search #(
      .DAC_BITS   (DAC_BITS),
      .SETTLE_CYC (SETTLE_CYC),
      .SM_SETTINGS(SM_SETTINGS)
  ) u_offset_search (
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

  oxbow_delay_readout #(
      .NUM_CH     (NUM_CH),
      .DAC_BITS   (DAC_BITS),
      .SETTLE_CYC (SETTLE_CYC),
      .SM_SETTINGS(SM_SETTINGS),
      .TDC_TAPS   (TDC_TAPS)
  ) u_delay_readout (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .tb_i       (timebase),
      .cfg_i      (cfg_active),
      .dm_finish_i(dm_finish_i),
      .dm_code_i  (dm_code_i),
      .result_o   (dly_result)
  );

  oxbow_trim_bank #(
      .NUM_CH  (NUM_CH),
      .DAC_BITS(DAC_BITS)
  ) u_trim_bank (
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

  oxbow_result_path #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_result_path (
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

  oxbow_csr #(
      .NUM_CH     (NUM_CH),
      .DAC_BITS   (DAC_BITS),
      .SETTLE_CYC (SETTLE_CYC),
      .SM_SETTINGS(SM_SETTINGS),
      .TDC_TAPS   (TDC_TAPS),
      .SYNC_OFS   (SYNC_OFS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_csr (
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
