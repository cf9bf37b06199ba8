// oxbow_ijtag_dly_tdr: TDR of one channel's SAR-ADC delay monitor. Update:
// monitor enable; capture: pending, finish (synchronized in tck_i) and the
// thermometer code, taken only while the synchronized finish is high.
module oxbow_ijtag_dly_tdr
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned TDC_TAPS = 8
) (
    input  logic                tck_i,
    input  logic                rst_ni,        // trst_ni and rst_ni, synchronized in tck_i
    input  logic                scan_reset_i,  // Test-Logic-Reset
    input  logic                sel_i,         // TDR in the active path, network selected
    input  logic                capture_en_i,
    input  logic                shift_en_i,
    input  logic                update_en_i,
    input  logic                si_i,
    output logic                so_o,
    input  logic                dm_finish_i,   // asynchronous
    input  logic [TDC_TAPS-1:0] dm_code_i,     // stable while finish is high
    input  logic                pending_i,     // enable crossing busy or held
    output logic                en_d_o,        // enable after this edge (crossing data)
    output logic                upd_o          // enable loaded or reset at this edge
);

  `include "oxbow_assert.svh"

  // Port-list skeleton: the body is not written yet.
  logic unused_inputs;
  assign unused_inputs = ^{tck_i, rst_ni, scan_reset_i, sel_i, capture_en_i, shift_en_i,
                           update_en_i, si_i, dm_finish_i, dm_code_i, pending_i};

  assign so_o = 1'b0;
  assign en_d_o = 1'b0;
  assign upd_o = 1'b0;

endmodule
