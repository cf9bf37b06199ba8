// oxbow_offset_search: SAR sequencer of the shared offset-voltage instrument
// over settings x signs x bits, decision filter and outcome classification.
module oxbow_offset_search
  import oxbow_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  timebase_t                  tb_i,
    input  cfg_t                       cfg_i,
    input  logic                       comp_i,      // asynchronous detector output
    output logic        [DAC_BITS-1:0] dac_beta_o,
    output logic                       dac_sign_o,
    output logic        [         2:0] sm_o,        // {SM3, SM2, SM1}
    output ofs_result_t                result_o
);
endmodule
