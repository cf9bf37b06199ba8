// oxbow_ijtag_key_lock: key TDR on the top-level path. Update-DR compares the
// shifted key with key_i over all bits; a match unlocks the lockable SIBs, a
// mismatch counts; MAX_FAIL mismatches lock out until trst. Never captures the key.
module oxbow_ijtag_key_lock
  import oxbow_ijtag_pkg::*;
#(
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

  localparam logic [FAIL_W-1:0] FAIL_LIMIT = FAIL_W'(MAX_FAIL);

  logic     [ KEY_W-1:0] key_shift_d;
  logic     [ KEY_W-1:0] key_shift_q;
  logic                  unlocked_d;
  logic                  unlocked_q;
  logic     [FAIL_W-1:0] fail_cnt_d;
  logic     [FAIL_W-1:0] fail_cnt_q;
  logic                  lockout;
  logic                  key_match;
  logic                  compare;
  key_sts_t              status;

  assign lockout   = (fail_cnt_q == FAIL_LIMIT);
  // key_i is static by contract, so the compare is a plain path from the
  // shift stage; every Update-DR with the key TDR active is a compare.
  assign key_match = (key_shift_q == key_i);
  assign compare   = sel_i && update_en_i && !scan_reset_i && !lockout;

  assign status    = '{fail_cnt: fail_cnt_q, lockout: lockout, unlocked: unlocked_q};

  always_comb begin
    key_shift_d = key_shift_q;
    if (!scan_reset_i && sel_i && capture_en_i) begin
      key_shift_d = KEY_W'(status);
    end else if (!scan_reset_i && sel_i && shift_en_i) begin
      key_shift_d = {si_i, key_shift_q[KEY_W-1:1]};
    end
  end

  always_comb begin
    unlocked_d = unlocked_q;
    fail_cnt_d = fail_cnt_q;
    if (scan_reset_i) begin
      unlocked_d = 1'b0;
    end else if (compare && key_match) begin
      unlocked_d = 1'b1;
      fail_cnt_d = '0;
    end else if (compare) begin
      unlocked_d = 1'b0;
      fail_cnt_d = fail_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_shift_q <= '0;
      unlocked_q  <= 1'b0;
      fail_cnt_q  <= '0;
    end else begin
      key_shift_q <= key_shift_d;
      unlocked_q  <= unlocked_d;
      fail_cnt_q  <= fail_cnt_d;
    end
  end

  assign so_o   = key_shift_q[0];
  assign lock_o = ~unlocked_q;

  `OXB_ASSERT(a_fail_cnt_max, int'(fail_cnt_q) <= int'(MAX_FAIL), tck_i, rst_ni)
  `OXB_ASSERT_NEXT(a_unlock_needs_match, !unlocked_q && !(compare && key_match), !unlocked_q,
                   tck_i, rst_ni)
  `OXB_ASSERT_NEXT(a_no_unlock_in_lockout, lockout && !unlocked_q, !unlocked_q, tck_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_lock_known, lock_o, tck_i, rst_ni)

endmodule
