// oxbow_ijtag_sib: segment insertion bit. One shift bit and one update bit;
// when open, the hosted segment lies between the shift bit and the SIB's
// scan output. Reset and Test-Logic-Reset close it.
module oxbow_ijtag_sib (
    input  logic tck_i,
    input  logic rst_ni,        // trst_ni, synchronized release
    input  logic scan_reset_i,  // Test-Logic-Reset, synchronous
    input  logic sel_i,         // SIB in the active path, network selected
    input  logic capture_en_i,
    input  logic shift_en_i,
    input  logic update_en_i,
    input  logic si_i,
    output logic so_o,
    output logic seg_si_o,      // to the hosted segment
    input  logic seg_so_i,      // from the hosted segment
    output logic open_o         // hosted segment in the path
);

  `include "oxbow_assert.svh"

  // Port-list skeleton: the body is not written yet.
  logic unused_inputs;
  assign unused_inputs = ^{tck_i, rst_ni, scan_reset_i, sel_i, capture_en_i, shift_en_i,
                           update_en_i, si_i, seg_so_i};

  assign so_o = 1'b0;
  assign seg_si_o = 1'b0;
  assign open_o = 1'b0;

endmodule
