// oxbow_auth_formal_miter: proof harness of property (c): two oxbow_auth
// copies that differ only in key_i (both programmed) see the same clocks,
// resets, scans and entropy; while their verdicts have been equal, their scan
// outputs are equal bit for bit. Both clocks free (multiclock).
module oxbow_auth_formal_miter
  import oxbow_auth_pkg::*;
#(
    parameter int unsigned SEG_W = 8,
    parameter int unsigned MAX_FAIL = 3,
    parameter int unsigned BACKOFF_BASE = 256,
    parameter int unsigned ENTROPY_TIMEOUT = 1024,
    parameter bit RELOCK_ON_TLR = 1'b1
) (
    (* gclk *) input logic              gclk_i,
               input logic              tck_i,
               input logic              clk_i,
               input logic              trst_ni,
               input logic              rst_ni,
               input logic              por_ni,
               input logic              scan_in_i,
               input logic              select_i,
               input logic              capture_en_i,
               input logic              shift_en_i,
               input logic              update_en_i,
               input logic              scan_reset_i,
               input logic              entropy_valid_i,
               input logic [WORD_W-1:0] entropy_i,
               input logic [ KEY_W-1:0] key_a_i,
               input logic [ KEY_W-1:0] key_b_i
);


  logic             scan_out_a;
  logic             scan_out_b;
  logic             entropy_req_a;
  logic             entropy_req_b;
  logic [SEG_W-1:0] unlock_a;
  logic [SEG_W-1:0] unlock_b;

  oxbow_auth #(
      .SEG_W(SEG_W),
      .MAX_FAIL(MAX_FAIL),
      .BACKOFF_BASE(BACKOFF_BASE),
      .ENTROPY_TIMEOUT(ENTROPY_TIMEOUT),
      .RELOCK_ON_TLR(RELOCK_ON_TLR)
  ) u_a (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .scan_in_i      (scan_in_i),
      .scan_out_o     (scan_out_a),
      .select_i       (select_i),
      .capture_en_i   (capture_en_i),
      .shift_en_i     (shift_en_i),
      .update_en_i    (update_en_i),
      .scan_reset_i   (scan_reset_i),
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .por_ni         (por_ni),
      .key_i          (key_a_i),
      .entropy_req_o  (entropy_req_a),
      .entropy_valid_i(entropy_valid_i),
      .entropy_i      (entropy_i),
      .unlock_o       (unlock_a)
  );

  oxbow_auth #(
      .SEG_W(SEG_W),
      .MAX_FAIL(MAX_FAIL),
      .BACKOFF_BASE(BACKOFF_BASE),
      .ENTROPY_TIMEOUT(ENTROPY_TIMEOUT),
      .RELOCK_ON_TLR(RELOCK_ON_TLR)
  ) u_b (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .scan_in_i      (scan_in_i),
      .scan_out_o     (scan_out_b),
      .select_i       (select_i),
      .capture_en_i   (capture_en_i),
      .shift_en_i     (shift_en_i),
      .update_en_i    (update_en_i),
      .scan_reset_i   (scan_reset_i),
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .por_ni         (por_ni),
      .key_i          (key_b_i),
      .entropy_req_o  (entropy_req_b),
      .entropy_valid_i(entropy_valid_i),
      .entropy_i      (entropy_i),
      .unlock_o       (unlock_b)
  );

`ifdef FORMAL
  logic init_q = 1'b1;
  always @(posedge gclk_i) init_q <= 1'b0;

  logic [KEY_W-1:0] key_a_first_q;
  always @(posedge gclk_i) key_a_first_q <= key_a_i;
  logic [KEY_W-1:0] key_b_first_q;
  always @(posedge gclk_i) key_b_first_q <= key_b_i;

  logic [3:0] enables;
  assign enables = {scan_reset_i, capture_en_i, shift_en_i, update_en_i};

  // Every reset in the first step, free afterwards; at most one enable; two
  // programmed keys (NO_KEY clear in both)
  always @(*) begin
    if (init_q) assume (!trst_ni && !rst_ni && !por_ni);
    // The crossings' data words have no reset (oxbow_xfer) and are read only
    // after a launch writes them: the copies start with the same ones
    if (init_q) assume (u_a.u_xfer.u_cmd_xfer.hold_q == u_b.u_xfer.u_cmd_xfer.hold_q);
    if (init_q) assume (u_a.u_xfer.u_snap_xfer.hold_q == u_b.u_xfer.u_snap_xfer.hold_q);
    assume ((enables & (enables - 4'd1)) == '0);
    if (!init_q) assume (key_a_i == key_a_first_q);
    if (!init_q) assume (key_b_i == key_b_first_q);
    assume (!key_unprogrammed(key_a_i));
    assume (!key_unprogrammed(key_b_i));
  end

  // The verdict of each copy: the protocol's verdict_match / verdict_fail
  // pulses. diverged_q rises at the clk_i edge that loads the two copies'
  // pulse registers with different values, so it is high in the first cycle
  // in which the pulses differ, and from then on the copies may part
  logic [1:0] verdict_next_a;
  logic [1:0] verdict_next_b;
  logic       diverged_q = 1'b0;
  logic       same_verdicts;

  assign verdict_next_a = ((u_a.u_protocol.state_q == ST_VERIFY) && u_a.cipher_done) ?
      {u_a.u_protocol.match_now, !u_a.u_protocol.match_now} : 2'b00;
  assign verdict_next_b = ((u_b.u_protocol.state_q == ST_VERIFY) && u_b.cipher_done) ?
      {u_b.u_protocol.match_now, !u_b.u_protocol.match_now} : 2'b00;

  always @(posedge clk_i) begin
    diverged_q <= diverged_q || (verdict_next_a != verdict_next_b);
  end

  assign same_verdicts = !diverged_q;

  always @(*) begin
    if (!init_q && same_verdicts) begin
      // (c) the key reaches the scan output through nothing but the verdict
      a_scan_out_equal : assert (scan_out_a == scan_out_b);
      a_unlock_equal : assert (unlock_a == unlock_b);
      a_entropy_req_equal : assert (entropy_req_a == entropy_req_b);
      h_verdicts_equal :
      assert ((u_a.verdict_match == u_b.verdict_match) && (u_a.verdict_fail == u_b.verdict_fail));

      // Helper invariants: every register outside the key path (SSAK, the
      // cipher's state, key and result registers) is equal in both copies
      h_eq_xrst_tck_release_meta_q :
      assert (u_a.u_xrst_tck.release_meta_q == u_b.u_xrst_tck.release_meta_q);
      h_eq_xrst_tck_release_q : assert (u_a.u_xrst_tck.release_q == u_b.u_xrst_tck.release_q);
      h_eq_xrst_clk_pend_q : assert (u_a.u_xrst_clk.pend_q == u_b.u_xrst_clk.pend_q);
      h_eq_clk_end_clear_meta_q :
      assert (u_a.u_clk_end_clear_sync.meta_q == u_b.u_clk_end_clear_sync.meta_q);
      h_eq_clk_end_clear_sync_q :
      assert (u_a.u_clk_end_clear_sync.sync_q == u_b.u_clk_end_clear_sync.sync_q);
      h_eq_xrst_clk_meta_q : assert (u_a.u_xrst_clk.u_sync.meta_q == u_b.u_xrst_clk.u_sync.meta_q);
      h_eq_xrst_clk_sync_q : assert (u_a.u_xrst_clk.u_sync.sync_q == u_b.u_xrst_clk.u_sync.sync_q);
      h_eq_por_clk_release_meta_q :
      assert (u_a.u_por_clk.release_meta_q == u_b.u_por_clk.release_meta_q);
      h_eq_por_clk_release_q : assert (u_a.u_por_clk.release_q == u_b.u_por_clk.release_q);
      h_eq_tdr_shift_q : assert (u_a.u_tdr.shift_q == u_b.u_tdr.shift_q);
      h_eq_tdr_busy_q : assert (u_a.u_tdr.busy_q == u_b.u_tdr.busy_q);
      h_eq_tdr_cancel_q : assert (u_a.u_tdr.cancel_q == u_b.u_tdr.cancel_q);
      h_eq_tdr_lock_held_q : assert (u_a.u_tdr.lock_held_q == u_b.u_tdr.lock_held_q);
      h_eq_tdr_show_chal_q : assert (u_a.u_tdr.show_chal_q == u_b.u_tdr.show_chal_q);
      h_eq_tdr_chal_read_q : assert (u_a.u_tdr.chal_read_q == u_b.u_tdr.chal_read_q);
      h_eq_tdr_chal_q : assert (u_a.u_tdr.chal_q == u_b.u_tdr.chal_q);
      h_eq_tdr_refused_q : assert (u_a.u_tdr.refused_q == u_b.u_tdr.refused_q);
      h_eq_tdr_bad_cmd_q : assert (u_a.u_tdr.bad_cmd_q == u_b.u_tdr.bad_cmd_q);
      h_eq_unlock_open_q : assert (u_a.u_unlock.open_q == u_b.u_unlock.open_q);
      h_eq_xfer_snap_last_q : assert (u_a.u_xfer.snap_last_q == u_b.u_xfer.snap_last_q);
      h_eq_protocol_state_q : assert (u_a.u_protocol.state_q == u_b.u_protocol.state_q);
      h_eq_protocol_done_q : assert (u_a.u_protocol.done_q == u_b.u_protocol.done_q);
      h_eq_protocol_rsp_q : assert (u_a.u_protocol.rsp_q == u_b.u_protocol.rsp_q);
      h_eq_protocol_config_q : assert (u_a.u_protocol.config_q == u_b.u_protocol.config_q);
      h_eq_protocol_challenge_q : assert (u_a.u_protocol.challenge_q == u_b.u_protocol.challenge_q);
      h_eq_protocol_last_entropy_q :
      assert (u_a.u_protocol.last_entropy_q == u_b.u_protocol.last_entropy_q);
      h_eq_protocol_last_entropy_valid_q :
      assert (u_a.u_protocol.last_entropy_valid_q == u_b.u_protocol.last_entropy_valid_q);
      h_eq_protocol_response_q : assert (u_a.u_protocol.response_q == u_b.u_protocol.response_q);
      h_eq_protocol_armed_q : assert (u_a.u_protocol.armed_q == u_b.u_protocol.armed_q);
      h_eq_protocol_config_loaded_q :
      assert (u_a.u_protocol.config_loaded_q == u_b.u_protocol.config_loaded_q);
      h_eq_protocol_challenge_valid_q :
      assert (u_a.u_protocol.challenge_valid_q == u_b.u_protocol.challenge_valid_q);
      h_eq_protocol_last_match_q :
      assert (u_a.u_protocol.last_match_q == u_b.u_protocol.last_match_q);
      h_eq_protocol_no_entropy_q :
      assert (u_a.u_protocol.no_entropy_q == u_b.u_protocol.no_entropy_q);
      h_eq_protocol_repeat_cnt_q :
      assert (u_a.u_protocol.repeat_cnt_q == u_b.u_protocol.repeat_cnt_q);
      h_eq_protocol_fetch_cnt_q : assert (u_a.u_protocol.fetch_cnt_q == u_b.u_protocol.fetch_cnt_q);
      h_eq_protocol_entropy_req_q :
      assert (u_a.u_protocol.entropy_req_q == u_b.u_protocol.entropy_req_q);
      h_eq_present_round_q : assert (u_a.u_present.round_q == u_b.u_present.round_q);
      h_eq_present_busy_q : assert (u_a.u_present.busy_q == u_b.u_present.busy_q);
      h_eq_present_done_q : assert (u_a.u_present.done_q == u_b.u_present.done_q);
      h_eq_guard_fail_cnt_q : assert (u_a.u_guard.fail_cnt_q == u_b.u_guard.fail_cnt_q);
      h_eq_guard_lockout_q : assert (u_a.u_guard.lockout_q == u_b.u_guard.lockout_q);
      h_eq_guard_backoff_cnt_q : assert (u_a.u_guard.backoff_cnt_q == u_b.u_guard.backoff_cnt_q);
      h_eq_cmd_xfer_req_q : assert (u_a.u_xfer.u_cmd_xfer.req_q == u_b.u_xfer.u_cmd_xfer.req_q);
      h_eq_cmd_xfer_hold_q : assert (u_a.u_xfer.u_cmd_xfer.hold_q == u_b.u_xfer.u_cmd_xfer.hold_q);
      h_eq_cmd_xfer_held_q : assert (u_a.u_xfer.u_cmd_xfer.held_q == u_b.u_xfer.u_cmd_xfer.held_q);
      h_eq_cmd_xfer_ack_seen_q :
      assert (u_a.u_xfer.u_cmd_xfer.ack_seen_q == u_b.u_xfer.u_cmd_xfer.ack_seen_q);
      h_eq_cmd_xfer_src_done_q :
      assert (u_a.u_xfer.u_cmd_xfer.src_done_q == u_b.u_xfer.u_cmd_xfer.src_done_q);
      h_eq_cmd_xfer_src_rsp_q :
      assert (u_a.u_xfer.u_cmd_xfer.src_rsp_q == u_b.u_xfer.u_cmd_xfer.src_rsp_q);
      h_eq_cmd_xfer_seen_q : assert (u_a.u_xfer.u_cmd_xfer.seen_q == u_b.u_xfer.u_cmd_xfer.seen_q);
      h_eq_cmd_xfer_dst_valid_q :
      assert (u_a.u_xfer.u_cmd_xfer.dst_valid_q == u_b.u_xfer.u_cmd_xfer.dst_valid_q);
      h_eq_cmd_xfer_dst_data_q :
      assert (u_a.u_xfer.u_cmd_xfer.dst_data_q == u_b.u_xfer.u_cmd_xfer.dst_data_q);
      h_eq_cmd_xfer_ack_q : assert (u_a.u_xfer.u_cmd_xfer.ack_q == u_b.u_xfer.u_cmd_xfer.ack_q);
      h_eq_cmd_xfer_dst_rsp_q :
      assert (u_a.u_xfer.u_cmd_xfer.dst_rsp_q == u_b.u_xfer.u_cmd_xfer.dst_rsp_q);
      h_eq_cmd_xfer_ack_sync_meta_q :
      assert (u_a.u_xfer.u_cmd_xfer.u_ack_sync.meta_q == u_b.u_xfer.u_cmd_xfer.u_ack_sync.meta_q);
      h_eq_cmd_xfer_ack_sync_sync_q :
      assert (u_a.u_xfer.u_cmd_xfer.u_ack_sync.sync_q == u_b.u_xfer.u_cmd_xfer.u_ack_sync.sync_q);
      h_eq_cmd_xfer_req_sync_meta_q :
      assert (u_a.u_xfer.u_cmd_xfer.u_req_sync.meta_q == u_b.u_xfer.u_cmd_xfer.u_req_sync.meta_q);
      h_eq_cmd_xfer_req_sync_sync_q :
      assert (u_a.u_xfer.u_cmd_xfer.u_req_sync.sync_q == u_b.u_xfer.u_cmd_xfer.u_req_sync.sync_q);
      h_eq_cmd_xfer_outstanding_q :
      assert (u_a.u_xfer.u_cmd_xfer.outstanding_q == u_b.u_xfer.u_cmd_xfer.outstanding_q);
      h_eq_snap_xfer_req_q : assert (u_a.u_xfer.u_snap_xfer.req_q == u_b.u_xfer.u_snap_xfer.req_q);
      h_eq_snap_xfer_hold_q :
      assert (u_a.u_xfer.u_snap_xfer.hold_q == u_b.u_xfer.u_snap_xfer.hold_q);
      h_eq_snap_xfer_held_q :
      assert (u_a.u_xfer.u_snap_xfer.held_q == u_b.u_xfer.u_snap_xfer.held_q);
      h_eq_snap_xfer_ack_seen_q :
      assert (u_a.u_xfer.u_snap_xfer.ack_seen_q == u_b.u_xfer.u_snap_xfer.ack_seen_q);
      h_eq_snap_xfer_src_done_q :
      assert (u_a.u_xfer.u_snap_xfer.src_done_q == u_b.u_xfer.u_snap_xfer.src_done_q);
      h_eq_snap_xfer_src_rsp_q :
      assert (u_a.u_xfer.u_snap_xfer.src_rsp_q == u_b.u_xfer.u_snap_xfer.src_rsp_q);
      h_eq_snap_xfer_seen_q :
      assert (u_a.u_xfer.u_snap_xfer.seen_q == u_b.u_xfer.u_snap_xfer.seen_q);
      h_eq_snap_xfer_dst_valid_q :
      assert (u_a.u_xfer.u_snap_xfer.dst_valid_q == u_b.u_xfer.u_snap_xfer.dst_valid_q);
      h_eq_snap_xfer_dst_data_q :
      assert (u_a.u_xfer.u_snap_xfer.dst_data_q == u_b.u_xfer.u_snap_xfer.dst_data_q);
      h_eq_snap_xfer_ack_q : assert (u_a.u_xfer.u_snap_xfer.ack_q == u_b.u_xfer.u_snap_xfer.ack_q);
      h_eq_snap_xfer_dst_rsp_q :
      assert (u_a.u_xfer.u_snap_xfer.dst_rsp_q == u_b.u_xfer.u_snap_xfer.dst_rsp_q);
      h_eq_snap_xfer_ack_sync_meta_q :
      assert (u_a.u_xfer.u_snap_xfer.u_ack_sync.meta_q == u_b.u_xfer.u_snap_xfer.u_ack_sync.meta_q);
      h_eq_snap_xfer_ack_sync_sync_q :
      assert (u_a.u_xfer.u_snap_xfer.u_ack_sync.sync_q == u_b.u_xfer.u_snap_xfer.u_ack_sync.sync_q);
      h_eq_snap_xfer_req_sync_meta_q :
      assert (u_a.u_xfer.u_snap_xfer.u_req_sync.meta_q == u_b.u_xfer.u_snap_xfer.u_req_sync.meta_q);
      h_eq_snap_xfer_req_sync_sync_q :
      assert (u_a.u_xfer.u_snap_xfer.u_req_sync.sync_q == u_b.u_xfer.u_snap_xfer.u_req_sync.sync_q);
    end
  end

  // Covers (single clock in the cover task): both copies compute a verdict,
  // the same one, and the scan output shows a status after it
  always @(posedge gclk_i) begin
    if (!init_q) begin
      c_same_fail : cover (same_verdicts && u_a.verdict_fail);
      c_capture_after_verdict :
      cover (same_verdicts && (u_a.u_guard.fail_cnt_q != '0) && u_a.u_tdr.capture);
    end
  end
`endif

endmodule
