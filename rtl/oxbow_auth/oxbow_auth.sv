// oxbow_auth: challenge-response authorization controller for an IEEE 1687
// network (Segment Set Authorization Keys, PRESENT-128): the auth TDR in
// tck_i, the protocol and cipher in clk_i, the open mask back in tck_i.
module oxbow_auth
  import oxbow_auth_pkg::*;
#(
    parameter int unsigned SEG_W           = 8,
    parameter int unsigned MAX_FAIL        = 3,
    parameter int unsigned BACKOFF_BASE    = 256,
    parameter int unsigned ENTROPY_TIMEOUT = 1024,
    parameter bit          RELOCK_ON_TLR   = 1'b1
) (
    // 1687 client scan port
    input  logic              tck_i,
    input  logic              trst_ni,
    input  logic              scan_in_i,
    output logic              scan_out_o,
    input  logic              select_i,
    input  logic              capture_en_i,
    input  logic              shift_en_i,
    input  logic              update_en_i,
    input  logic              scan_reset_i,
    // system
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              por_ni,
    input  logic [ KEY_W-1:0] key_i,
    // entropy source
    output logic              entropy_req_o,
    input  logic              entropy_valid_i,
    input  logic [WORD_W-1:0] entropy_i,
    // towards the lockable SIBs
    output logic [ SEG_W-1:0] unlock_o
);

  `include "oxbow_assert.svh"

  if ((SEG_W < 1) || (SEG_W > SEG_W_MAX)) begin : g_seg_w_check
    $error("oxbow_auth: SEG_W %0d outside 1..%0d", SEG_W, SEG_W_MAX);
  end
  if ((MAX_FAIL < 1) || (MAX_FAIL > MAX_FAIL_MAX)) begin : g_max_fail_check
    $error("oxbow_auth: MAX_FAIL %0d outside 1..%0d", MAX_FAIL, MAX_FAIL_MAX);
  end
  if ((BACKOFF_BASE < 1) || (BACKOFF_BASE > BACKOFF_BASE_MAX)) begin : g_backoff_check
    $error("oxbow_auth: BACKOFF_BASE %0d outside 1..%0d", BACKOFF_BASE, BACKOFF_BASE_MAX);
  end
  if ((ENTROPY_TIMEOUT < ENTROPY_TIMEOUT_MIN) || (ENTROPY_TIMEOUT > ENTROPY_TIMEOUT_MAX))
  begin : g_timeout_check
    $error(
        "oxbow_auth: ENTROPY_TIMEOUT %0d outside %0d..%0d",
        ENTROPY_TIMEOUT,
        ENTROPY_TIMEOUT_MIN,
        ENTROPY_TIMEOUT_MAX
    );
  end

  // ---------------------------------------------------------------------------
  // Resets: both ends of each crossing share trst AND rst AND por; the guard
  // has the power-on reset alone. In clk_i a trst or rst pulse of any width
  // clears only at an edge (oxbow_rst_join), so the guard and the last
  // challenge word, which keep clocking, never sample a verdict or state half
  // cleared.
  // ---------------------------------------------------------------------------
  logic any_rst_n;
  logic sys_rst_n;
  logic xrst_tck_n;
  logic xrst_clk_n;
  logic xrst_clk_pend;
  logic xrst_tck_sync_n;
  logic clk_end_clear;
  logic por_clk_n;

  assign any_rst_n = trst_ni && rst_ni && por_ni;
  assign sys_rst_n = trst_ni && rst_ni;

  oxbow_rst_sync u_xrst_tck (
      .clk_i (tck_i),
      .rst_ni(any_rst_n),
      .rst_no(xrst_tck_sync_n)
  );

  // The tck_i end also waits, through two TCK flops, for a pending trst or
  // rst to have cleared the clk_i end (oxbow_rst_join); both terms are flops
  // cleared by the same asynchronous reset
  oxbow_sync_cell u_clk_end_clear_sync (
      .clk_i (tck_i),
      .rst_ni(any_rst_n),
      .d_i   (!xrst_clk_pend),
      .q_o   (clk_end_clear)
  );

  assign xrst_tck_n = xrst_tck_sync_n && clk_end_clear;

  oxbow_rst_join u_xrst_clk (
      .clk_i      (clk_i),
      .rst_ni     (por_ni),
      .sync_rst_ni(sys_rst_n),
      .rst_no     (xrst_clk_n),
      .pend_o     (xrst_clk_pend)
  );

  oxbow_rst_sync u_por_clk (
      .clk_i (clk_i),
      .rst_ni(por_ni),
      .rst_no(por_clk_n)
  );

  // ---------------------------------------------------------------------------
  // Nets between the units
  // ---------------------------------------------------------------------------
  logic                    tck_send;
  auth_cmd_t               tck_cmd;
  logic                    tck_busy;
  logic                    tck_rsp_valid;
  auth_rsp_t               tck_rsp;
  auth_snap_t              tck_snap;
  logic                    open_set;
  logic       [ SEG_W-1:0] open_mask;
  logic                    open_clear;
  logic                    clk_ready;
  logic                    clk_cmd_valid;
  auth_cmd_t               clk_cmd;
  logic                    clk_done;
  auth_rsp_t               clk_rsp;
  auth_snap_t              clk_snap;
  logic                    cipher_start;
  logic       [WORD_W-1:0] cipher_block;
  logic       [ KEY_W-1:0] cipher_key;
  logic                    cipher_busy;
  logic                    cipher_done;
  logic       [WORD_W-1:0] cipher_result;
  logic                    lockout;
  logic                    backoff;
  logic       [FAIL_W-1:0] fail_cnt;
  logic                    verdict_fail;
  logic                    verdict_match;

  oxbow_auth_tdr #(
      .SEG_W        (SEG_W),
      .RELOCK_ON_TLR(RELOCK_ON_TLR)
  ) u_tdr (
      .tck_i       (tck_i),
      .rst_ni      (xrst_tck_n),
      .scan_in_i   (scan_in_i),
      .scan_out_o  (scan_out_o),
      .select_i    (select_i),
      .capture_en_i(capture_en_i),
      .shift_en_i  (shift_en_i),
      .update_en_i (update_en_i),
      .scan_reset_i(scan_reset_i),
      .cmd_send_o  (tck_send),
      .cmd_o       (tck_cmd),
      .cmd_busy_i  (tck_busy),
      .rsp_valid_i (tck_rsp_valid),
      .rsp_i       (tck_rsp),
      .snap_i      (tck_snap),
      .open_set_o  (open_set),
      .open_mask_o (open_mask),
      .open_clear_o(open_clear),
      .unlock_i    (unlock_o)
  );

  oxbow_auth_xfer u_xfer (
      .tck_i          (tck_i),
      .tck_rst_ni     (xrst_tck_n),
      .clk_i          (clk_i),
      .clk_rst_ni     (xrst_clk_n),
      .tck_send_i     (tck_send),
      .tck_cmd_i      (tck_cmd),
      .tck_busy_o     (tck_busy),
      .tck_rsp_valid_o(tck_rsp_valid),
      .tck_rsp_o      (tck_rsp),
      .tck_snap_o     (tck_snap),
      .clk_ready_i    (clk_ready),
      .clk_cmd_valid_o(clk_cmd_valid),
      .clk_cmd_o      (clk_cmd),
      .clk_done_i     (clk_done),
      .clk_rsp_i      (clk_rsp),
      .clk_snap_i     (clk_snap)
  );

  oxbow_auth_protocol #(
      .SEG_W          (SEG_W),
      .ENTROPY_TIMEOUT(ENTROPY_TIMEOUT)
  ) u_protocol (
      .clk_i          (clk_i),
      .rst_ni         (xrst_clk_n),
      .por_ni         (por_clk_n),
      .key_i          (key_i),
      .cmd_ready_o    (clk_ready),
      .cmd_valid_i    (clk_cmd_valid),
      .cmd_i          (clk_cmd),
      .cmd_done_o     (clk_done),
      .rsp_o          (clk_rsp),
      .cipher_start_o (cipher_start),
      .cipher_block_o (cipher_block),
      .cipher_key_o   (cipher_key),
      .cipher_done_i  (cipher_done),
      .cipher_result_i(cipher_result),
      .entropy_req_o  (entropy_req_o),
      .entropy_valid_i(entropy_valid_i),
      .entropy_i      (entropy_i),
      .lockout_i      (lockout),
      .backoff_i      (backoff),
      .fail_cnt_i     (fail_cnt),
      .verdict_fail_o (verdict_fail),
      .verdict_match_o(verdict_match),
      .snap_o         (clk_snap)
  );

  oxbow_auth_present #(
      .KEY_BITS(KEY_W)
  ) u_present (
      .clk_i   (clk_i),
      .rst_ni  (xrst_clk_n),
      .start_i (cipher_start),
      .block_i (cipher_block),
      .key_i   (cipher_key),
      .busy_o  (cipher_busy),
      .done_o  (cipher_done),
      .result_o(cipher_result)
  );

  oxbow_auth_guard #(
      .MAX_FAIL    (MAX_FAIL),
      .BACKOFF_BASE(BACKOFF_BASE)
  ) u_guard (
      .clk_i     (clk_i),
      .por_ni    (por_clk_n),
      .fail_i    (verdict_fail),
      .match_i   (verdict_match),
      .lockout_o (lockout),
      .backoff_o (backoff),
      .fail_cnt_o(fail_cnt)
  );

  oxbow_auth_unlock #(
      .SEG_W        (SEG_W),
      .RELOCK_ON_TLR(RELOCK_ON_TLR)
  ) u_unlock (
      .tck_i       (tck_i),
      .rst_ni      (xrst_tck_n),
      .scan_reset_i(scan_reset_i),
      .open_set_i  (open_set),
      .open_mask_i (open_mask),
      .open_clear_i(open_clear),
      .unlock_o    (unlock_o)
  );

  // The tck_i side sends one command at a time, so the protocol never sees
  // a command while a cipher block runs
  `OXB_ASSERT_IMPL(a_cmd_only_idle, clk_cmd_valid, clk_ready, clk_i, xrst_clk_n)
  `OXB_ASSERT_IMPL(a_no_start_busy, cipher_start, !cipher_busy, clk_i, xrst_clk_n)
  `OXB_ASSERT_KNOWN(a_unlock_known, unlock_o, tck_i, xrst_tck_n)
  `OXB_ASSERT_IMPL(a_no_match_in_lockout, verdict_match, !lockout, clk_i, xrst_clk_n)

`ifndef SYNTHESIS
  // Formal property (a) in simulation. granted_q: the segments of the matched
  // verdicts since the last LOAD_CONFIG reached the protocol (clk_i history).
  // A LOAD_CONFIG is launched only after the response before it arrived, so
  // granted_q cannot change between a matched response and its opening.
  logic [SEG_W-1:0] granted_q;
  always_ff @(posedge clk_i or negedge xrst_clk_n) begin
    if (!xrst_clk_n) begin
      granted_q <= '0;
    end else if (clk_cmd_valid && (clk_cmd.cmd == CMD_LOAD_CONFIG)) begin
      granted_q <= '0;
    end else if (verdict_match) begin
      granted_q <= granted_q | clk_rsp.word[SEG_W-1:0];
    end
  end
  // No unlock bit rises without a matched response since its configuration
  // was loaded
  `OXB_ASSERT_IMPL(a_open_needs_match, |(unlock_o & ~$past(unlock_o)), (unlock_o & ~$past(unlock_o)
                   & ~granted_q) == '0, tck_i, xrst_tck_n)
`endif

endmodule
