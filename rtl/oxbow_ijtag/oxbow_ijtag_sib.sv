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

  logic shift_d;
  logic shift_q;
  logic update_d;
  logic update_q;

  // The scan reset has priority and leaves the shift bit as it is
  always_comb begin
    shift_d  = shift_q;
    update_d = update_q;
    if (scan_reset_i) begin
      update_d = 1'b0;
    end else if (sel_i && capture_en_i) begin
      shift_d = update_q;
    end else if (sel_i && shift_en_i) begin
      shift_d = si_i;
    end else if (sel_i && update_en_i) begin
      update_d = shift_q;
    end
  end

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q  <= 1'b0;
      update_q <= 1'b0;
    end else begin
      shift_q  <= shift_d;
      update_q <= update_d;
    end
  end

  assign open_o   = update_q;
  assign seg_si_o = shift_q;
  // One mux of flop outputs: the scan-out path to the falling-edge TDO flop
  // never runs through another SIB's mux inside the same segment.
  assign so_o     = update_q ? seg_so_i : shift_q;

  `OXB_ASSERT_NEXT(a_open_only_at_update, !(sel_i && update_en_i) && !scan_reset_i,
                   $stable(open_o), tck_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_open_known, open_o, tck_i, rst_ni)

endmodule
