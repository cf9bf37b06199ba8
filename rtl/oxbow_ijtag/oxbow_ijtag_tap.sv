// oxbow_ijtag_tap: IEEE 1149.1 TAP controller with BYPASS, IDCODE and
// IJTAG_ACCESS; drives the network's IEEE 1687 client scan port. TDO and its
// enable change on the falling edge of tck_i.
module oxbow_ijtag_tap
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned IR_W = 4,
    parameter logic [IDCODE_W-1:0] IDCODE = IDCODE_DEFAULT
) (
    input  logic tck_i,
    input  logic rst_ni,        // trst_ni, synchronized release
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_en_o,
    // IEEE 1687 client scan port of the network (scan in is tdi_i)
    input  logic net_so_i,
    output logic select_o,      // IR holds IJTAG_ACCESS
    output logic capture_en_o,  // state is Capture-DR
    output logic shift_en_o,    // state is Shift-DR
    output logic update_en_o,   // state is Update-DR
    output logic scan_reset_o   // state is Test-Logic-Reset
);

  `include "oxbow_assert.svh"

  // Port-list skeleton: the body is not written yet.
  logic unused_inputs;
  assign unused_inputs = ^{tck_i, rst_ni, tms_i, tdi_i, net_so_i, IR_W, IDCODE};

  assign tdo_o         = 1'b0;
  assign tdo_en_o      = 1'b0;
  assign select_o      = 1'b0;
  assign capture_en_o  = 1'b0;
  assign shift_en_o    = 1'b0;
  assign update_en_o   = 1'b0;
  assign scan_reset_o  = 1'b0;

endmodule
