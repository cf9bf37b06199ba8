// oxbow_ijtag_ofs_tdr: TDR of the shared offset-voltage instrument. The update
// word crosses to clk_i as the network's drive; captures the comparator
// (synchronized in tck_i), the arbiter's grant and conflict, and pending.
module oxbow_ijtag_ofs_tdr
  import oxbow_ijtag_pkg::*;
(
    // tck_i side
    input  logic     tck_i,
    input  logic     rst_ni,        // trst_ni and rst_ni, synchronized in tck_i
    input  logic     scan_reset_i,  // Test-Logic-Reset
    input  logic     sel_i,         // TDR in the active path, network selected
    input  logic     capture_en_i,
    input  logic     shift_en_i,
    input  logic     update_en_i,
    input  logic     si_i,
    output logic     so_o,
    input  logic     comp_i,        // asynchronous comparator level
    // clk_i side
    input  logic     clk_i,
    input  logic     clk_rst_ni,    // trst_ni and rst_ni, synchronized in clk_i
    input  arb_sts_t arb_sts_i,     // from the arbiter
    output ofs_upd_t ofs_o          // network's offset drive word
);

  `include "oxbow_assert.svh"

  // Port-list skeleton: the body is not written yet.
  logic unused_inputs;
  assign unused_inputs = ^{tck_i, rst_ni, scan_reset_i, sel_i, capture_en_i, shift_en_i,
                           update_en_i, si_i, comp_i, clk_i, clk_rst_ni, arb_sts_i};

  assign so_o = 1'b0;
  assign ofs_o = '0;

endmodule
