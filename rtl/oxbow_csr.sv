// oxbow_csr: Avalon-MM slave, shadow and active configuration banks, sticky
// status with interrupt, live values and trim preload.
module oxbow_csr
  import oxbow_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Avalon-MM slave
    input  logic         [    CSR_AW-1:0]             avs_address_i,
    input  logic                                      avs_read_i,
    input  logic                                      avs_write_i,
    input  logic         [          31:0]             avs_writedata_i,
    input  logic         [           3:0]             avs_byteenable_i,
    output logic         [          31:0]             avs_readdata_o,
    output logic                                      avs_readdatavalid_o,
    output logic                                      avs_waitrequest_o,
    // engine state and events
    input  timebase_t                                 tb_i,
    input  frame_state_t                              frame_i,
    input  logic                                      sync_early_i,
    input  logic                                      sync_missing_i,
    input  logic                                      drop_event_i,
    input  logic                                      error_event_i,
    input  logic                                      spare_event_i,
    input  logic         [DROP_CNT_W-1:0]             drop_cnt_i,
    input  logic         [    NUM_CH-1:0]             spare_req_i,
    input  logic         [    NUM_CH-1:0][TRIM_W-1:0] trim_i,
    // configuration and controls
    output cfg_t                                      cfg_o,
    output logic                                      enable_o,
    output logic                                      drop_cnt_clr_o,
    output logic         [    NUM_CH-1:0]             spare_clr_o,
    output logic         [    NUM_CH-1:0][TRIM_W-1:0] preload_o,
    output logic         [    NUM_CH-1:0]             preload_en_o,
    output logic                                      irq_o
);
endmodule
