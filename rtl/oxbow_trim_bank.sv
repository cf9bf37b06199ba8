// oxbow_trim_bank: per-channel recalibration trims and spare requests.
module oxbow_trim_bank
  import oxbow_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  timebase_t                            tb_i,
    input  cfg_t                                 cfg_i,
    input  ofs_result_t                          ofs_result_i,
    input  logic        [NUM_CH-1:0][TRIM_W-1:0] preload_i,     // host trims
    input  logic        [NUM_CH-1:0]             preload_en_i,  // one-cycle load mask
    input  logic        [NUM_CH-1:0]             spare_clr_i,   // one-cycle clear mask
    output logic        [NUM_CH-1:0][TRIM_W-1:0] trim_o,        // {sign, magnitude}
    output logic        [NUM_CH-1:0]             spare_req_o,
    output logic                                 spare_event_o  // a request rose
);
endmodule
