// oxbow_tb_if: the pins of oxbow_monitor as the top bench sees them, sized by
// the bench's configuration, plus the bench's own "checks on" qualifier.
interface oxbow_tb_if #(
    parameter int unsigned NUM_CH   = 16,
    parameter int unsigned DAC_BITS = 10,
    parameter int unsigned TDC_TAPS = 8
);
  logic                              clk_i = 1'b0;  // no edge at time 0
  logic                              rst_ni = 1'b1;  // falls at time 0: the reset is an event
  logic                              sync_i;
  logic [         5:0]               avs_address_i;
  logic                              avs_read_i;
  logic                              avs_write_i;
  logic [        31:0]               avs_writedata_i;
  logic [         3:0]               avs_byteenable_i;
  logic [        31:0]               avs_readdata_o;
  logic                              avs_readdatavalid_o;
  logic                              avs_waitrequest_o;
  logic [        63:0]               aso_data_o;
  logic                              aso_valid_o;
  logic                              aso_ready_i;
  logic [  NUM_CH-1:0]               sw_o;
  logic [DAC_BITS-1:0]               dac_beta_o;
  logic                              dac_sign_o;
  logic [         2:0]               sm_o;
  logic                              comp_i;
  logic [  NUM_CH-1:0]               dm_en_o;
  logic [  NUM_CH-1:0]               dm_finish_i;
  logic [  NUM_CH-1:0][TDC_TAPS-1:0] dm_code_i;
  logic [  NUM_CH-1:0][  DAC_BITS:0] trim_o;
  logic [  NUM_CH-1:0]               spare_req_o;
  logic                              slot_strobe_o;
  logic                              irq_o;
  // Reset released and settled: the protocol assertions look from here on
  logic                              checks_on;
endinterface
