// oxbow_delay_readout: per-channel finish synchronizers, slot-channel select,
// timeout, thermometer-code capture and decode.
module oxbow_delay_readout
  import oxbow_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  timebase_t                              tb_i,
    input  cfg_t                                   cfg_i,
    input  logic        [NUM_CH-1:0]               dm_finish_i,  // asynchronous
    input  logic        [NUM_CH-1:0][TDC_TAPS-1:0] dm_code_i,    // stable while finish high
    output dly_result_t                            result_o
);
endmodule
