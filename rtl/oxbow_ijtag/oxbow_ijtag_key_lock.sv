// oxbow_ijtag_key_lock: key TDR on the top-level path. Update-DR compares the
// shifted key with key_i over all bits; a match unlocks the lockable SIBs, a
// mismatch counts; MAX_FAIL mismatches lock out until trst. Never captures the key.
module oxbow_ijtag_key_lock #(
    parameter int unsigned KEY_W = 64,
    parameter int unsigned MAX_FAIL = 3
) (
    input  logic             tck_i,
    input  logic             rst_ni,        // trst_ni, synchronized release
    input  logic             scan_reset_i,  // Test-Logic-Reset: lock again
    input  logic             sel_i,         // key TDR in the active path, network selected
    input  logic             capture_en_i,
    input  logic             shift_en_i,
    input  logic             update_en_i,
    input  logic             si_i,
    output logic             so_o,
    input  logic [KEY_W-1:0] key_i,         // static, from fuses
    output logic             lock_o         // 1: lockable SIBs locked
);

  `include "oxbow_assert.svh"

  // Port-list skeleton: the body is not written yet.
  logic unused_inputs;
  assign unused_inputs = ^{tck_i, rst_ni, scan_reset_i, sel_i, capture_en_i, shift_en_i,
                           update_en_i, si_i, key_i, MAX_FAIL};

  assign so_o = 1'b0;
  assign lock_o = 1'b0;

endmodule
