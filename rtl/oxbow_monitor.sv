// oxbow_monitor: time-shared health-monitor engine for up to NUM_CH analog
// front-end channels (offset-voltage search, SAR-ADC delay readout, trims
// and spare requests), locked to the servo sync pulse.
module oxbow_monitor
  import oxbow_pkg::*;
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
endmodule
