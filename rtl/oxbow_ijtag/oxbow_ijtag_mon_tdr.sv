// oxbow_ijtag_mon_tdr: read-only TDR with a snapshot of oxbow_monitor's trims
// and spare requests, crossed from clk_i into a tck_i shadow that Capture-DR
// reads in its single cycle.
module oxbow_ijtag_mon_tdr
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned NUM_CH   = 16,
    parameter int unsigned DAC_BITS = 10
) (
    // tck_i side
    input  logic                          tck_i,
    input  logic                          rst_ni,        // trst_ni and rst_ni, in tck_i
    input  logic                          sel_i,         // TDR in the active path
    input  logic                          capture_en_i,
    input  logic                          shift_en_i,
    input  logic                          si_i,
    output logic                          so_o,
    // clk_i side
    input  logic                          clk_i,
    input  logic                          clk_rst_ni,    // trst_ni and rst_ni, in clk_i
    input  logic [NUM_CH-1:0][DAC_BITS:0] trim_i,        // {S, magnitude} per channel
    input  logic [NUM_CH-1:0]             spare_req_i
);

  `include "oxbow_assert.svh"

  // Port-list skeleton: the body is not written yet.
  logic unused_inputs;
  assign unused_inputs = ^{tck_i, rst_ni, sel_i, capture_en_i, shift_en_i, si_i, clk_i, clk_rst_ni,
                           trim_i, spare_req_i};

  assign so_o = 1'b0;

endmodule
