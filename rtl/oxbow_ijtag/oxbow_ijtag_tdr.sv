// oxbow_ijtag_tdr: generic test data register. Shift stage of UPD_W + CAP_W
// bits (bit 0 nearest TDO); Capture-DR loads {capture_i, update stage};
// Update-DR loads the low UPD_W bits into the update stage.
module oxbow_ijtag_tdr #(
    parameter int unsigned UPD_W = 1,
    parameter int unsigned CAP_W = 1,
    parameter logic [UPD_W-1:0] UPD_RST = '0
) (
    input  logic             tck_i,
    input  logic             rst_ni,          // trst_ni and rst_ni, synchronized release
    input  logic             scan_reset_i,    // Test-Logic-Reset: update stage to UPD_RST
    input  logic             sel_i,           // TDR in the active path, network selected
    input  logic             capture_en_i,
    input  logic             shift_en_i,
    input  logic             update_en_i,
    input  logic             update_block_i,  // Update-DR leaves the update stage as is
    input  logic             si_i,
    output logic             so_o,
    input  logic [CAP_W-1:0] capture_i,       // status field, sampled at Capture-DR
    output logic [UPD_W-1:0] shift_upd_o,     // update field of the shift stage
    output logic [UPD_W-1:0] update_o,        // update stage
    output logic [UPD_W-1:0] update_d_o,      // update stage after this edge
    output logic             upd_o            // Update-DR loads the update stage at this edge
);

  `include "oxbow_assert.svh"

  // Port-list skeleton: the body is not written yet.
  logic unused_inputs;
  assign unused_inputs = ^{tck_i, rst_ni, scan_reset_i, sel_i, capture_en_i, shift_en_i,
                           update_en_i, update_block_i, si_i, capture_i};

  assign so_o = 1'b0;
  assign shift_upd_o = '0;
  assign update_o = UPD_RST;
  assign update_d_o = UPD_RST;
  assign upd_o = 1'b0;

endmodule
