// oxbow_ijtag_key_ref: the key_lock rules of the specification (section 7)
// computed from key_lock's ports alone: the key TDR's shift stage, the fail
// count, lockout, and the history of a key match at an Update-DR outside
// lockout since the last lock event (trst, Test-Logic-Reset, mismatch).
// Used by the key_lock and network checkers and read by the formal harness.
module oxbow_ijtag_key_ref
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned KEY_W = 64,
    parameter int unsigned MAX_FAIL = 3
) (
    input  logic              tck_i,
    input  logic              rst_ni,              // key_lock's reset (trst, synchronized)
    input  logic              scan_reset_i,
    input  logic              sel_i,               // key TDR active
    input  logic              capture_en_i,
    input  logic              shift_en_i,
    input  logic              update_en_i,
    input  logic              si_i,
    input  logic [ KEY_W-1:0] key_i,
    output logic [ KEY_W-1:0] shift_o,             // expected shift stage after the last edge
    output logic [FAIL_W-1:0] fail_cnt_o,          // expected mismatches since trst or a match
    output logic              lockout_o,           // fail count at MAX_FAIL
    output logic              match_since_lock_o,  // key match since the last lock event
    output logic              unlock_ev_o,         // the last edge was a compare with a match
    output logic              fail_ev_o            // the last edge was a compare with a mismatch
);

  localparam logic [FAIL_W-1:0] SPEC_MAX_FAIL = FAIL_W'(MAX_FAIL);

  logic     [ KEY_W-1:0] shift_q;
  logic     [FAIL_W-1:0] fail_q;
  logic                  match_q;
  logic                  unlock_ev_q;
  logic                  fail_ev_q;
  logic                  lockout;
  logic                  compare;
  logic                  key_equal;
  key_sts_t              status;

  assign lockout   = (fail_q == SPEC_MAX_FAIL);
  // Every Update-DR with the key TDR active is a compare, except in lockout
  assign compare   = sel_i && update_en_i && !scan_reset_i && !lockout;
  assign key_equal = (shift_q == key_i);
  // Capture-DR reads {0, fail_cnt, lockout, unlocked}, never the key
  assign status    = '{fail_cnt: fail_q, lockout: lockout, unlocked: match_q};

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q     <= '0;
      fail_q      <= '0;
      match_q     <= 1'b0;
      unlock_ev_q <= 1'b0;
      fail_ev_q   <= 1'b0;
    end else begin
      unlock_ev_q <= compare && key_equal;
      fail_ev_q   <= compare && !key_equal;
      if (sel_i && capture_en_i && !scan_reset_i) begin
        shift_q <= KEY_W'(status);
      end else if (sel_i && shift_en_i && !scan_reset_i) begin
        shift_q <= {si_i, shift_q[KEY_W-1:1]};
      end
      if (scan_reset_i) begin
        match_q <= 1'b0;
      end else if (compare) begin
        match_q <= key_equal;
        fail_q  <= key_equal ? '0 : fail_q + FAIL_W'(1);
      end
    end
  end

  assign shift_o            = shift_q;
  assign fail_cnt_o         = fail_q;
  assign lockout_o          = lockout;
  assign match_since_lock_o = match_q;
  assign unlock_ev_o        = unlock_ev_q;
  assign fail_ev_o          = fail_ev_q;

endmodule
