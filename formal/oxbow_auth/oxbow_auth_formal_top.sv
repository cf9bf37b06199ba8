// oxbow_auth_formal_top: proof harness of properties (a) and (b) over the
// whole oxbow_auth with both clocks free (multiclock): free scan port, resets,
// entropy and a constant key; every reset low in the first step.
module oxbow_auth_formal_top
  import oxbow_auth_pkg::*;
#(
    parameter int unsigned SEG_W           = 8,
    parameter int unsigned MAX_FAIL        = 3,
    parameter int unsigned BACKOFF_BASE    = 256,
    parameter int unsigned ENTROPY_TIMEOUT = 1024,
    parameter bit          RELOCK_ON_TLR   = 1'b1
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
               input logic [ KEY_W-1:0] key_i
);


  logic             scan_out;
  logic             entropy_req;
  logic [SEG_W-1:0] unlock;

  oxbow_auth #(
      .SEG_W          (SEG_W),
      .MAX_FAIL       (MAX_FAIL),
      .BACKOFF_BASE   (BACKOFF_BASE),
      .ENTROPY_TIMEOUT(ENTROPY_TIMEOUT),
      .RELOCK_ON_TLR  (RELOCK_ON_TLR)
  ) u_dut (
      .tck_i          (tck_i),
      .trst_ni        (trst_ni),
      .scan_in_i      (scan_in_i),
      .scan_out_o     (scan_out),
      .select_i       (select_i),
      .capture_en_i   (capture_en_i),
      .shift_en_i     (shift_en_i),
      .update_en_i    (update_en_i),
      .scan_reset_i   (scan_reset_i),
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .por_ni         (por_ni),
      .key_i          (key_i),
      .entropy_req_o  (entropy_req),
      .entropy_valid_i(entropy_valid_i),
      .entropy_i      (entropy_i),
      .unlock_o       (unlock)
  );

  logic unused_outputs;
  assign unused_outputs = ^{scan_out, entropy_req};

`ifdef FORMAL
  logic init_q = 1'b1;
  always @(posedge gclk_i) init_q <= 1'b0;

  logic [KEY_W-1:0] key_first_q;
  always @(posedge gclk_i) key_first_q <= key_i;

  logic [3:0] enables;
  assign enables = {scan_reset_i, capture_en_i, shift_en_i, update_en_i};

  // trst_ni AND rst_ni reach the clk_i end only at a clk_i edge; an
  // integrator keeps them low until that end is cleared (specification,
  // section 4), so the tck_i end never leaves reset before it. bad_rise:
  // they rose with the clk_i end out of reset (excluded below)
  logic sys_rst_n;
  logic bad_rise;
  logic join_meta;
  logic join_sync;
  assign sys_rst_n = trst_ni && rst_ni;
  assign join_meta = u_dut.u_xrst_clk.u_sync.meta_q;
  assign join_sync = u_dut.u_xrst_clk.u_sync.sync_q;
`ifdef OXB_FORMAL_ONE_CLOCK
  // One clock (cover task): every flop steps at once, so a rise is seen
  // against the step before
  logic sys_rst_prev_q = 1'b0;
  always_ff @(posedge clk_i) begin
    sys_rst_prev_q <= sys_rst_n;
  end
  assign bad_rise = !sys_rst_prev_q && sys_rst_n && u_dut.xrst_clk_n;
`else
  logic bad_rise_q = 1'b0;
  always_ff @(posedge sys_rst_n) begin
    bad_rise_q <= u_dut.xrst_clk_n;
  end
  assign bad_rise = bad_rise_q;
`endif

  // Every reset in the first step, free afterwards; the 1687 port raises at
  // most one of the four enables (specification, section 3)
  always @(*) begin
    if (init_q) assume (!trst_ni && !rst_ni && !por_ni);
    assume ((enables & (enables - 4'd1)) == '0);
    if (!init_q) assume (key_i == key_first_q);
    assume (!bad_rise);
    assume (!(join_sync && !join_meta && sys_rst_n));
  end

  // ---------------------------------------------------------------------------
  // Reference history. granted_q: the segments of the matched verdicts since
  // the last LOAD_CONFIG reached the protocol (refused or not) or a reset
  // ---------------------------------------------------------------------------
  logic             xrst_clk_n;
  logic             xrst_tck_n;
  logic             load_arrives;
  logic             match_verdict;
  logic [SEG_W-1:0] granted_q;
  logic [SEG_W-1:0] prev_unlock_q;
  logic             locked_seen_q;

  assign xrst_clk_n = u_dut.xrst_clk_n;
  assign xrst_tck_n = u_dut.xrst_tck_n;
  assign load_arrives = u_dut.u_protocol.accept && (u_dut.clk_cmd.cmd == CMD_LOAD_CONFIG);
  assign match_verdict = (u_dut.u_protocol.state_q == ST_VERIFY) && u_dut.cipher_done &&
      u_dut.u_protocol.match_now;

  always_ff @(posedge clk_i or negedge xrst_clk_n) begin
    if (!xrst_clk_n) begin
      granted_q <= '0;
    end else if (load_arrives) begin
      granted_q <= '0;
    end else if (match_verdict) begin
      granted_q <= granted_q | u_dut.u_protocol.config_q.seg_mask[SEG_W-1:0];
    end
  end

  always_ff @(posedge tck_i or negedge xrst_tck_n) begin
    if (!xrst_tck_n) begin
      prev_unlock_q <= '0;
    end else begin
      prev_unlock_q <= unlock;
    end
  end

  always_ff @(posedge clk_i or negedge por_ni) begin
    if (!por_ni) begin
      locked_seen_q <= 1'b0;
    end else if (u_dut.lockout) begin
      locked_seen_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Command crossing: its toggle chain holds at most one wavefront
  // ---------------------------------------------------------------------------
  logic [7:0] chain;
  logic [2:0] steps;
  assign chain = {
    u_dut.u_xfer.u_cmd_xfer.req_q,
    u_dut.u_xfer.u_cmd_xfer.u_req_sync.meta_q,
    u_dut.u_xfer.u_cmd_xfer.u_req_sync.sync_q,
    u_dut.u_xfer.u_cmd_xfer.seen_q,
    u_dut.u_xfer.u_cmd_xfer.ack_q,
    u_dut.u_xfer.u_cmd_xfer.u_ack_sync.meta_q,
    u_dut.u_xfer.u_cmd_xfer.u_ack_sync.sync_q,
    u_dut.u_xfer.u_cmd_xfer.ack_seen_q
  };
  always_comb begin
    steps = '0;
    for (int idx = 0; idx < 7; idx++) steps = steps + 3'(chain[idx] ^ chain[idx+1]);
  end

  logic req_pending;  // the request toggle has not been loaded yet
  logic ack_pending;  // the acknowledge toggle has not been taken yet
  logic all_quiet;
  assign req_pending = chain[7] != chain[4];
  assign ack_pending = chain[3] != chain[0];
  assign all_quiet   = (steps == '0);

  auth_rsp_t proto_rsp;
  auth_rsp_t dst_rsp;
  auth_rsp_t src_rsp;
  auth_cmd_t hold_cmd;
  auth_cmd_t dst_cmd;
  assign proto_rsp = u_dut.u_protocol.rsp_q;
  assign dst_rsp   = auth_rsp_t'(u_dut.u_xfer.u_cmd_xfer.dst_rsp_q);
  assign src_rsp   = auth_rsp_t'(u_dut.u_xfer.u_cmd_xfer.src_rsp_q);
  assign hold_cmd  = auth_cmd_t'(u_dut.u_xfer.u_cmd_xfer.hold_q);
  assign dst_cmd   = auth_cmd_t'(u_dut.u_xfer.u_cmd_xfer.dst_data_q);

  logic outstanding;
  logic dst_valid;
  logic src_done;
  logic proto_done;
  auth_state_e proto_state;
  assign outstanding = u_dut.u_xfer.u_cmd_xfer.outstanding_q;
  assign dst_valid = u_dut.u_xfer.u_cmd_xfer.dst_valid_q;
  assign src_done = u_dut.u_xfer.u_cmd_xfer.src_done_q;
  assign proto_done = u_dut.u_protocol.done_q;
  assign proto_state = u_dut.u_protocol.state_q;

  // The tck_i end is in reset and the clk_i end not yet cleared: the
  // invariants that relate the two ends' toggles wait for the clear
  logic rst_window;
  assign rst_window = !sys_rst_n && xrst_clk_n;

  logic load_in_flight;
  assign load_in_flight = (req_pending && (hold_cmd.cmd == CMD_LOAD_CONFIG)) ||
      (dst_valid && (dst_cmd.cmd == CMD_LOAD_CONFIG));

  always @(*) begin
    if (!init_q) begin
      // (a) no unlock bit rises without a matched verdict for its segment
      // since its configuration reached the protocol
      a_open_needs_match : assert ((unlock & ~prev_unlock_q & ~granted_q) == '0);
      // (b) lockout holds until por_ni, whatever trst, rst_ni and the scans
      // do, and no verdict matches in it
      a_lockout_holds : assert (!locked_seen_q || u_dut.lockout);
      a_lockout_no_match : assert (!u_dut.lockout || !u_dut.verdict_match);

      // Helper invariants: the handshake's phases and the owners of each phase
      h_chain : assert (rst_window || (steps <= 3'd1));
      h_no_held : assert (!u_dut.u_xfer.u_cmd_xfer.held_q);
      h_state_legal : assert (proto_state <= ST_VERDICT);
      h_done_state :
      assert (!proto_done || (proto_state == ST_IDLE) || (proto_state == ST_VERDICT));
      h_tdr_busy : assert (rst_window || (u_dut.u_tdr.busy_q == (!all_quiet || src_done)));
      h_done_quiet : assert (rst_window || !src_done || all_quiet);
      h_outstanding : assert (outstanding == (chain[4] != chain[3]));
      h_dst_valid : assert (!dst_valid || (outstanding && (proto_state == ST_IDLE) && !proto_done));
      h_running : assert ((proto_state == ST_IDLE) || (outstanding && !dst_valid));
      h_proto_done : assert (!proto_done || (outstanding && !dst_valid));
      h_idle_outstanding :
      assert (!((proto_state == ST_IDLE) && outstanding) || dst_valid || proto_done);
      h_verdict_state :
      assert (!(u_dut.verdict_match || u_dut.verdict_fail) || (proto_state == ST_VERDICT));
      h_verdict_done : assert (!(proto_state == ST_VERDICT) || proto_done);
      h_lock_idle : assert (!u_dut.lockout || (proto_state != ST_VERIFY));
      h_lock_no_verdict : assert (!u_dut.lockout || (proto_state != ST_VERDICT));
      // A matched response on its way holds only granted segments
      h_rsp_granted :
      assert (!(proto_done && proto_rsp.match) || ((proto_rsp.word[SEG_W-1:0] & ~granted_q) == '0));
      h_ack_rsp_granted :
      assert (rst_window || !(ack_pending && dst_rsp.match) ||
              ((dst_rsp.word[SEG_W-1:0] & ~granted_q) == '0));
      h_src_rsp_granted :
      assert (!(src_done && src_rsp.match) || ((src_rsp.word[SEG_W-1:0] & ~granted_q) == '0));
      h_open_granted : assert ((unlock & ~granted_q) == '0);
      h_load_closed : assert (!load_in_flight || (unlock == '0));
      // A released reset synchronizer only falls again with its reset
      h_rst_tck : assert (!u_dut.u_xrst_tck.release_q || u_dut.u_xrst_tck.release_meta_q);
      // The tck_i end's wait for the clk_i end: held while the flag is up,
      // its second flop only behind its first
      h_clk_end_clear :
      assert (!u_dut.u_clk_end_clear_sync.sync_q || u_dut.u_clk_end_clear_sync.meta_q);
      h_clk_end_pending :
      assert (!u_dut.u_xrst_clk.pend_q ||
              (!u_dut.u_clk_end_clear_sync.meta_q && !u_dut.u_clk_end_clear_sync.sync_q));
      h_rst_por : assert (!u_dut.u_por_clk.release_q || u_dut.u_por_clk.release_meta_q);
      h_por_seen : assert (!locked_seen_q || u_dut.u_por_clk.release_q);
    end
  end

  // Covers (single clock in the cover task: tck_i and clk_i share the edges)
  always @(posedge gclk_i) begin
`ifdef OXB_COVER_OPEN
    // A full unlock: LOAD_CONFIG, GET_CHALLENGE and the right RESPONSE
    if (!init_q) c_unlock : cover (unlock != '0);
`else
    if (!init_q) begin
      c_refused_busy : cover (u_dut.u_tdr.work_refuse);
      c_challenge_shown : cover (u_dut.u_tdr.show_chal_q);
      c_verdict_fail : cover (u_dut.verdict_fail);
      c_lockout : cover (u_dut.lockout);
      c_lock_held : cover (u_dut.u_tdr.lock_held_q);
    end
`endif
  end
`endif

endmodule
