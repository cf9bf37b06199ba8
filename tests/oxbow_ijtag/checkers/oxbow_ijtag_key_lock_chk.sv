// oxbow_ijtag_key_lock_chk: oxbow_ijtag_key_lock against the key rules of the
// specification (section 7, reference oxbow_ijtag_key_ref from the unit's
// ports): unlocked only after a key match since the last lock event, the lock
// state and the scan output as the rules give them.
module oxbow_ijtag_key_lock_chk
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned KEY_W = 64,
    parameter int unsigned MAX_FAIL = 3
) (
    input logic             tck_i,
    input logic             rst_ni,
    input logic             scan_reset_i,
    input logic             sel_i,
    input logic             capture_en_i,
    input logic             shift_en_i,
    input logic             update_en_i,
    input logic             si_i,
    input logic             so_o,
    input logic [KEY_W-1:0] key_i,
    input logic             lock_o
);

  `include "oxbow_assert.svh"

  logic [ KEY_W-1:0] ref_shift;
  logic [FAIL_W-1:0] ref_fail_cnt;
  logic              ref_lockout;
  logic              match_since_lock;
  logic              ref_unlock_ev;
  logic              ref_fail_ev;

  oxbow_ijtag_key_ref #(
      .KEY_W   (KEY_W),
      .MAX_FAIL(MAX_FAIL)
  ) u_ref (
      .tck_i             (tck_i),
      .rst_ni            (rst_ni),
      .scan_reset_i      (scan_reset_i),
      .sel_i             (sel_i),
      .capture_en_i      (capture_en_i),
      .shift_en_i        (shift_en_i),
      .update_en_i       (update_en_i),
      .si_i              (si_i),
      .key_i             (key_i),
      .shift_o           (ref_shift),
      .fail_cnt_o        (ref_fail_cnt),
      .lockout_o         (ref_lockout),
      .match_since_lock_o(match_since_lock),
      .unlock_ev_o       (ref_unlock_ev),
      .fail_ev_o         (ref_fail_ev)
  );

  // Unlocked before the last edge: a mismatch there relocks
  logic unlocked_prev_q;

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlocked_prev_q <= 1'b0;
    end else begin
      unlocked_prev_q <= !lock_o;
    end
  end

  logic unused_ref;
  assign unused_ref = ^{ref_fail_cnt, ref_shift[KEY_W-1:1]};

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions and covers (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  // Unlocked only after a key match at an Update-DR outside lockout since
  // the last lock event
  `OXB_ASSERT_IMPL(a_unlocked_has_match, !lock_o, match_since_lock, tck_i, rst_ni)
  // Locked exactly when the rules say so; the scan output is the reference's
  // shift stage, so the capture word is {0, fail_cnt, lockout, unlocked}
  `OXB_ASSERT(a_lock_ref, lock_o == !match_since_lock, tck_i, rst_ni)
  `OXB_ASSERT(a_so_ref, so_o == ref_shift[0], tck_i, rst_ni)

  `OXB_COVER(c_unlock_after_key, ref_unlock_ev && !lock_o, tck_i, rst_ni)
  `OXB_COVER(c_relock_on_mismatch, ref_fail_ev && unlocked_prev_q && lock_o, tck_i, rst_ni)
  `OXB_COVER(c_lockout_after_max_fail, ref_fail_ev && ref_lockout, tck_i, rst_ni)
  `OXB_COVER(c_update_in_lockout, ref_lockout && sel_i && update_en_i && !scan_reset_i, tck_i,
             rst_ni)

  // ---------------------------------------------------------------------------
  // Formal: the same properties as immediate assertions, and the covers
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      if (!lock_o) begin
        a_unlocked_has_match : assert (match_since_lock);
      end
      a_lock_ref : assert (lock_o == !match_since_lock);
      a_so_ref : assert (so_o == ref_shift[0]);
      c_unlock_after_key : cover (ref_unlock_ev && !lock_o);
      c_relock_on_mismatch : cover (ref_fail_ev && unlocked_prev_q && lock_o);
      c_lockout_after_max_fail : cover (ref_fail_ev && ref_lockout);
      c_update_in_lockout : cover (ref_lockout && sel_i && update_en_i && !scan_reset_i);
    end
  end
`endif

endmodule
