// tb_top: top-level testbench of oxbow_monitor against the C model (DPI-C):
// clock, the DUT and the bench components wired to it (the sequencer drives
// the reset pin), and the test chosen by +test=<name> (seed by +seed=<n>).
// The parameters are the block's; every figure of the bench comes from them.
module tb_top
  import oxbow_tb_pkg::*;
#(
    parameter int unsigned NUM_CH      = 16,
    parameter int unsigned DAC_BITS    = 10,
    parameter int unsigned SETTLE_CYC  = 16,
    parameter int unsigned SM_SETTINGS = 4,
    parameter int unsigned TDC_TAPS    = 8,
    parameter int unsigned SYNC_OFS    = 256,
    parameter int unsigned FIFO_DEPTH  = 32
);
  localparam tb_cfg_t CFG = tb_config(
      NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS, TDC_TAPS, SYNC_OFS, FIFO_DEPTH
  );
  localparam time CLK_HALF = 10ns;  // 50 MHz

  oxbow_tb_if #(
      .NUM_CH  (NUM_CH),
      .DAC_BITS(DAC_BITS),
      .TDC_TAPS(TDC_TAPS)
  ) dif ();

  // No edge at time 0, whatever the random initial state: low first, so the
  // reset (driven by the sequencer) falls at time 0 before the first rising edge
  initial begin
    dif.clk_i = 1'b0;
    forever #CLK_HALF dif.clk_i = ~dif.clk_i;
  end

  oxbow_monitor #(
      .NUM_CH     (NUM_CH),
      .DAC_BITS   (DAC_BITS),
      .SETTLE_CYC (SETTLE_CYC),
      .SM_SETTINGS(SM_SETTINGS),
      .TDC_TAPS   (TDC_TAPS),
      .SYNC_OFS   (SYNC_OFS),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_dut (
      .clk_i              (dif.clk_i),
      .rst_ni             (dif.rst_ni),
      .sync_i             (dif.sync_i),
      .avs_address_i      (dif.avs_address_i),
      .avs_read_i         (dif.avs_read_i),
      .avs_write_i        (dif.avs_write_i),
      .avs_writedata_i    (dif.avs_writedata_i),
      .avs_byteenable_i   (dif.avs_byteenable_i),
      .avs_readdata_o     (dif.avs_readdata_o),
      .avs_readdatavalid_o(dif.avs_readdatavalid_o),
      .avs_waitrequest_o  (dif.avs_waitrequest_o),
      .aso_data_o         (dif.aso_data_o),
      .aso_valid_o        (dif.aso_valid_o),
      .aso_ready_i        (dif.aso_ready_i),
      .sw_o               (dif.sw_o),
      .dac_beta_o         (dif.dac_beta_o),
      .dac_sign_o         (dif.dac_sign_o),
      .sm_o               (dif.sm_o),
      .comp_i             (dif.comp_i),
      .dm_en_o            (dif.dm_en_o),
      .dm_finish_i        (dif.dm_finish_i),
      .dm_code_i          (dif.dm_code_i),
      .trim_o             (dif.trim_o),
      .spare_req_o        (dif.spare_req_o),
      .slot_strobe_o      (dif.slot_strobe_o),
      .irq_o              (dif.irq_o)
  );

  // Bench components (they refer to each other by these instance names)
  tb_sequencer #(.CFG(CFG)) u_seq (.dif(dif));
  tb_frame_tracker #(.CFG(CFG)) u_trk (.dif(dif));
  tb_sync_gen #(.CFG(CFG)) u_sync (.dif(dif));
  tb_bus_driver #(.CFG(CFG)) u_bus (.dif(dif));
  tb_stream_sink #(.CFG(CFG)) u_sink (.dif(dif));
  tb_plant_adapter #(.CFG(CFG)) u_plant (.dif(dif));
  tb_scoreboard #(.CFG(CFG)) u_sb (.dif(dif));
  tb_strobe_monitor #(.CFG(CFG)) u_strobe (.dif(dif));
  tb_coverage #(.CFG(CFG)) u_cov (.dif(dif));
  tb_tests #(.CFG(CFG)) u_tests (.dif(dif));

  // Test selection; the model takes the configuration at time 0
  initial begin
    string test_name;
    int seed;
    bit known;
    if (oxm_model_configure(
            NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS, TDC_TAPS, SYNC_OFS, FIFO_DEPTH
        ) != 0) begin
      $display("TEST FAILED: configuration outside the specification's ranges");
      $fatal(1, "model configuration refused");
    end
    if (oxm_plant_lsb_uv() != lsb_uv(CFG)) $fatal(1, "bench and plant disagree on the LSB");
    if (!$value$plusargs("test=%s", test_name)) test_name = "search_exact";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    u_tests.test_name = test_name;
    u_tests.seed = seed;
    $display("tb_top: test %s seed %0d", test_name, seed);
    #15ns;  // 5 ns after the first rising edge (10 ns)
    u_tests.run(test_name, known);
    if (!known) begin
      $display("TEST FAILED: unknown test %s", test_name);
      $fatal(1, "unknown test");
    end
  end

endmodule
