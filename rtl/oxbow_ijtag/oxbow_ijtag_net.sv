// oxbow_ijtag_net: IEEE 1687 network of the oxbow instruments behind an IEEE
// 1687 client scan port: SIB_key{key_lock or oxbow_auth by LOCK_MODE},
// SIB_mon{avmm_bridge, mon_tdr}, SIB_ofs{ofs_tdr}, SIB_dly{SIB_dly[k]{dly_tdr[k]}},
// and the clk_i arbiter.
module oxbow_ijtag_net
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned NUM_CH = 16,
    parameter int unsigned DAC_BITS = 10,
    parameter int unsigned TDC_TAPS = 8,
    parameter string LOCK_MODE = LOCK_MODE_KEY,
    parameter int unsigned KEY_W = 64,
    parameter int unsigned MAX_FAIL = 3,
    parameter int unsigned AUTH_BACKOFF = 256,
    parameter int unsigned AUTH_ENTROPY_TO = 1024,
    parameter int unsigned BRIDGE_TIMEOUT = 64,
    parameter int unsigned CSR_AW = 6
) (
    // IEEE 1687 client scan port (tck_i domain)
    input  logic                                 tck_i,
    input  logic                                 trst_ni,             // TRST_N and power-on, async
    input  logic                                 scan_in_i,
    output logic                                 scan_out_o,
    input  logic                                 select_i,
    input  logic                                 capture_en_i,
    input  logic                                 shift_en_i,
    input  logic                                 update_en_i,
    input  logic                                 scan_reset_i,        // Test-Logic-Reset
    input  logic [      KEY_W-1:0]               key_i,               // static, from fuses
    input  logic                                 por_ni,              // AUTH: power-on reset
    // clk_i domain
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // AUTH: entropy source of the challenges
    output logic                                 entropy_req_o,
    input  logic                                 entropy_valid_i,
    input  logic [AUTH_WORD_W-1:0]               entropy_i,
    // engine drive from oxbow_monitor
    input  logic [     NUM_CH-1:0]               eng_sw_i,
    input  logic [   DAC_BITS-1:0]               eng_dac_beta_i,
    input  logic                                 eng_dac_sign_i,
    input  logic [       SM_W-1:0]               eng_sm_i,
    input  logic [     NUM_CH-1:0]               eng_dm_en_i,
    input  logic [     NUM_CH-1:0][  DAC_BITS:0] mon_trim_i,
    input  logic [     NUM_CH-1:0]               mon_spare_req_i,
    // macros
    output logic [     NUM_CH-1:0]               sw_o,
    output logic [   DAC_BITS-1:0]               dac_beta_o,
    output logic                                 dac_sign_o,
    output logic [       SM_W-1:0]               sm_o,
    output logic [     NUM_CH-1:0]               dm_en_o,
    input  logic                                 comp_i,              // asynchronous
    input  logic [     NUM_CH-1:0]               dm_finish_i,         // asynchronous
    input  logic [     NUM_CH-1:0][TDC_TAPS-1:0] dm_code_i,
    output logic                                 net_owns_o,
    // Avalon-MM master to oxbow_monitor's slave
    output logic [     CSR_AW-1:0]               avm_address_o,
    output logic                                 avm_read_o,
    output logic                                 avm_write_o,
    output logic [     DATA_W-1:0]               avm_writedata_o,
    output logic [       BE_W-1:0]               avm_byteenable_o,
    input  logic                                 avm_waitrequest_i,
    input  logic [     DATA_W-1:0]               avm_readdata_i,
    input  logic                                 avm_readdatavalid_i
);

  `include "oxbow_assert.svh"

  // Elaboration-time range checks of the parameters
  if (NUM_CH < NUM_CH_MIN || NUM_CH > NUM_CH_MAX) begin : g_bad_num_ch
    $error("NUM_CH %0d outside %0d..%0d", NUM_CH, NUM_CH_MIN, NUM_CH_MAX);
  end
  if (DAC_BITS < DAC_BITS_MIN || DAC_BITS > DAC_BITS_MAX) begin : g_bad_dac_bits
    $error("DAC_BITS %0d outside %0d..%0d", DAC_BITS, DAC_BITS_MIN, DAC_BITS_MAX);
  end
  if (TDC_TAPS < TDC_TAPS_MIN || TDC_TAPS > TDC_TAPS_MAX) begin : g_bad_taps
    $error("TDC_TAPS %0d outside %0d..%0d", TDC_TAPS, TDC_TAPS_MIN, TDC_TAPS_MAX);
  end
  if (KEY_W < KEY_W_MIN || KEY_W > KEY_W_MAX) begin : g_bad_key_w
    $error("KEY_W %0d outside %0d..%0d", KEY_W, KEY_W_MIN, KEY_W_MAX);
  end
  if (MAX_FAIL < MAX_FAIL_MIN || MAX_FAIL > MAX_FAIL_MAX) begin : g_bad_max_fail
    $error("MAX_FAIL %0d outside %0d..%0d", MAX_FAIL, MAX_FAIL_MIN, MAX_FAIL_MAX);
  end
  if (BRIDGE_TIMEOUT < BRIDGE_TIMEOUT_MIN || BRIDGE_TIMEOUT > BRIDGE_TIMEOUT_MAX)
  begin : g_bad_timeout
    $error(
        "BRIDGE_TIMEOUT %0d outside %0d..%0d",
        BRIDGE_TIMEOUT,
        BRIDGE_TIMEOUT_MIN,
        BRIDGE_TIMEOUT_MAX
    );
  end
  if (CSR_AW < CSR_AW_MIN || CSR_AW > CSR_AW_MAX) begin : g_bad_csr_aw
    $error("CSR_AW %0d outside %0d..%0d", CSR_AW, CSR_AW_MIN, CSR_AW_MAX);
  end
  if (LOCK_MODE != LOCK_MODE_KEY && LOCK_MODE != LOCK_MODE_AUTH) begin : g_bad_lock_mode
    $error(
        "LOCK_MODE \"%s\" is neither \"%s\" nor \"%s\"", LOCK_MODE, LOCK_MODE_KEY, LOCK_MODE_AUTH
    );
  end
  if (LOCK_MODE == LOCK_MODE_AUTH && KEY_W != AUTH_KEY_W) begin : g_bad_auth_key_w
    $error("LOCK_MODE \"%s\" takes a %0d-bit key_i, KEY_W is %0d", LOCK_MODE, AUTH_KEY_W, KEY_W);
  end

  // ---------------------------------------------------------------------------
  // Resets: trst alone for the TAP-side network state; trst or rst_ni for the
  // TDRs and both ends of every crossing, so no crossing ever sees one end
  // reset without the other; rst_ni alone for the arbiter and the bus master.
  // In clk_i a trst pulse of any width clears the crossing ends only at an edge
  // (oxbow_rst_join), so the arbiter and bus master, which keep clocking, never
  // sample a word half cleared; the tck_i ends stay in reset until the clk_i
  // ends have cleared, so neither end sees the other's toggles from before.
  // ---------------------------------------------------------------------------
  logic trst_n;
  logic xrst_in_n;
  logic xrst_tck_n;
  logic xrst_clk_n;
  logic xrst_clk_pend;
  logic xrst_tck_sync_n;
  logic clk_ends_clear;
  logic rst_clk_n;

  assign xrst_in_n = trst_ni & rst_ni;

  oxbow_rst_sync u_trst_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .rst_no(trst_n)
  );

  oxbow_rst_sync u_xrst_tck_sync (
      .clk_i (tck_i),
      .rst_ni(xrst_in_n),
      .rst_no(xrst_tck_sync_n)
  );

  // The tck_i ends also wait, through two TCK flops, for a pending trst to
  // have cleared the clk_i ends; both terms are flops cleared by the same
  // asynchronous reset, so their AND asserts at once and releases on TCK
  oxbow_sync_cell u_clk_ends_clear_sync (
      .clk_i (tck_i),
      .rst_ni(xrst_in_n),
      .d_i   (!xrst_clk_pend),
      .q_o   (clk_ends_clear)
  );

  assign xrst_tck_n = xrst_tck_sync_n & clk_ends_clear;

  oxbow_rst_join u_xrst_clk_join (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sync_rst_ni(trst_ni),
      .rst_no     (xrst_clk_n),
      .pend_o     (xrst_clk_pend)
  );

  oxbow_rst_sync u_rst_clk_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_clk_n)
  );

  // ---------------------------------------------------------------------------
  // Scan path, TDI to TDO
  // ---------------------------------------------------------------------------
  logic     [AUTH_SEGS-1:0] seg_lock;  // lock of SIB_mon, SIB_ofs, SIB_dly (bits 0..2)
  logic                     key_open;
  logic                     mon_open;
  logic                     ofs_open;
  logic                     dly_open;
  logic                     key_sel;
  logic                     mon_sel;
  logic                     ofs_sel;
  logic                     dly_sel;
  logic                     key_si;
  logic                     key_so;
  logic                     sib_key_so;
  logic                     br_si;
  logic                     br_so;
  logic                     mon_so;
  logic                     sib_mon_so;
  logic                     ofs_si;
  logic                     ofs_so;
  logic                     sib_ofs_so;
  logic                     dly_seg_si;
  logic     [     NUM_CH:0] dly_chain;  // dly_chain[k]: scan input of SIB_dly[k]
  logic     [   NUM_CH-1:0] dly_ch_open;
  logic     [   NUM_CH-1:0] dly_ch_sel;
  logic     [   NUM_CH-1:0] dly_tdr_si;
  logic     [   NUM_CH-1:0] dly_tdr_so;
  logic     [   NUM_CH-1:0] dly_en_d;
  logic     [   NUM_CH-1:0] dly_upd;
  logic                     dly_pending;
  logic                     dly_busy;
  logic                     dly_held;
  logic                     unused_dly_done;
  logic                     unused_dly_rsp;
  logic                     unused_dly_valid;
  logic     [   NUM_CH-1:0] net_dm_en;
  ofs_upd_t                 net_ofs;
  arb_sts_t                 arb_sts;
  own_e                     owner;

  assign key_sel = select_i & key_open;
  assign mon_sel = select_i & mon_open;
  assign ofs_sel = select_i & ofs_open;
  assign dly_sel = select_i & dly_open;

  oxbow_ijtag_sib u_sib_key (
      .tck_i       (tck_i),
      .rst_ni      (trst_n),
      .scan_reset_i(scan_reset_i),
      .sel_i       (select_i),
      .capture_en_i(capture_en_i),
      .shift_en_i  (shift_en_i),
      .update_en_i (update_en_i),
      .si_i        (scan_in_i),
      .so_o        (sib_key_so),
      .seg_si_o    (key_si),
      .seg_so_i    (key_so),
      .open_o      (key_open)
  );

  // The lock source behind SIB_key. AUTH: oxbow_auth with its own reset
  // synchronizers from the pins, so its lockout survives trst_ni and rst_ni;
  // its unlock bits are registered in tck_i like key_lock's lock state.
  if (LOCK_MODE == LOCK_MODE_AUTH) begin : g_auth
    logic [AUTH_SEGS-1:0] unlock;

    oxbow_auth #(
        .SEG_W          (AUTH_SEGS),
        .MAX_FAIL       (MAX_FAIL),
        .BACKOFF_BASE   (AUTH_BACKOFF),
        .ENTROPY_TIMEOUT(AUTH_ENTROPY_TO),
        .RELOCK_ON_TLR  (1'b1)
    ) u_auth (
        .tck_i          (tck_i),
        .trst_ni        (trst_ni),
        .scan_in_i      (key_si),
        .scan_out_o     (key_so),
        .select_i       (key_sel),
        .capture_en_i   (capture_en_i),
        .shift_en_i     (shift_en_i),
        .update_en_i    (update_en_i),
        .scan_reset_i   (scan_reset_i),
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .por_ni         (por_ni),
        .key_i          (key_i),
        .entropy_req_o  (entropy_req_o),
        .entropy_valid_i(entropy_valid_i),
        .entropy_i      (entropy_i),
        .unlock_o       (unlock)
    );

    assign seg_lock = ~unlock;
  end else begin : g_key
    logic lock;
    logic unused_auth_inputs;

    oxbow_ijtag_key_lock #(
        .KEY_W   (KEY_W),
        .MAX_FAIL(MAX_FAIL)
    ) u_key_lock (
        .tck_i       (tck_i),
        .rst_ni      (trst_n),
        .scan_reset_i(scan_reset_i),
        .sel_i       (key_sel),
        .capture_en_i(capture_en_i),
        .shift_en_i  (shift_en_i),
        .update_en_i (update_en_i),
        .si_i        (key_si),
        .so_o        (key_so),
        .key_i       (key_i),
        .lock_o      (lock)
    );

    // One key opens every lockable SIB; the entropy source is not used
    assign seg_lock           = {AUTH_SEGS{lock}};
    assign entropy_req_o      = 1'b0;
    assign unused_auth_inputs = ^{por_ni, entropy_valid_i, entropy_i};
  end

  oxbow_ijtag_sib_lock u_sib_mon (
      .tck_i       (tck_i),
      .rst_ni      (trst_n),
      .scan_reset_i(scan_reset_i),
      .sel_i       (select_i),
      .capture_en_i(capture_en_i),
      .shift_en_i  (shift_en_i),
      .update_en_i (update_en_i),
      .lock_i      (seg_lock[AUTH_SEG_MON]),
      .si_i        (sib_key_so),
      .so_o        (sib_mon_so),
      .seg_si_o    (br_si),
      .seg_so_i    (mon_so),
      .open_o      (mon_open)
  );

  oxbow_ijtag_avmm_bridge #(
      .CSR_AW        (CSR_AW),
      .BRIDGE_TIMEOUT(BRIDGE_TIMEOUT)
  ) u_avmm_bridge (
      .tck_i              (tck_i),
      .rst_ni             (xrst_tck_n),
      .scan_reset_i       (scan_reset_i),
      .sel_i              (mon_sel),
      .capture_en_i       (capture_en_i),
      .shift_en_i         (shift_en_i),
      .update_en_i        (update_en_i),
      .si_i               (br_si),
      .so_o               (br_so),
      .clk_i              (clk_i),
      .clk_rst_ni         (xrst_clk_n),
      .bus_rst_ni         (rst_clk_n),
      .avm_address_o      (avm_address_o),
      .avm_read_o         (avm_read_o),
      .avm_write_o        (avm_write_o),
      .avm_writedata_o    (avm_writedata_o),
      .avm_byteenable_o   (avm_byteenable_o),
      .avm_waitrequest_i  (avm_waitrequest_i),
      .avm_readdata_i     (avm_readdata_i),
      .avm_readdatavalid_i(avm_readdatavalid_i)
  );

  oxbow_ijtag_mon_tdr #(
      .NUM_CH  (NUM_CH),
      .DAC_BITS(DAC_BITS)
  ) u_mon_tdr (
      .tck_i       (tck_i),
      .rst_ni      (xrst_tck_n),
      .sel_i       (mon_sel),
      .capture_en_i(capture_en_i),
      .shift_en_i  (shift_en_i),
      .si_i        (br_so),
      .so_o        (mon_so),
      .clk_i       (clk_i),
      .clk_rst_ni  (xrst_clk_n),
      .trim_i      (mon_trim_i),
      .spare_req_i (mon_spare_req_i)
  );

  oxbow_ijtag_sib_lock u_sib_ofs (
      .tck_i       (tck_i),
      .rst_ni      (trst_n),
      .scan_reset_i(scan_reset_i),
      .sel_i       (select_i),
      .capture_en_i(capture_en_i),
      .shift_en_i  (shift_en_i),
      .update_en_i (update_en_i),
      .lock_i      (seg_lock[AUTH_SEG_OFS]),
      .si_i        (sib_mon_so),
      .so_o        (sib_ofs_so),
      .seg_si_o    (ofs_si),
      .seg_so_i    (ofs_so),
      .open_o      (ofs_open)
  );

  oxbow_ijtag_ofs_tdr u_ofs_tdr (
      .tck_i       (tck_i),
      .rst_ni      (xrst_tck_n),
      .scan_reset_i(scan_reset_i),
      .sel_i       (ofs_sel),
      .capture_en_i(capture_en_i),
      .shift_en_i  (shift_en_i),
      .update_en_i (update_en_i),
      .si_i        (ofs_si),
      .so_o        (ofs_so),
      .comp_i      (comp_i),
      .clk_i       (clk_i),
      .clk_rst_ni  (xrst_clk_n),
      .arb_sts_i   (arb_sts),
      .ofs_o       (net_ofs)
  );

  oxbow_ijtag_sib_lock u_sib_dly (
      .tck_i       (tck_i),
      .rst_ni      (trst_n),
      .scan_reset_i(scan_reset_i),
      .sel_i       (select_i),
      .capture_en_i(capture_en_i),
      .shift_en_i  (shift_en_i),
      .update_en_i (update_en_i),
      .lock_i      (seg_lock[AUTH_SEG_DLY]),
      .si_i        (sib_ofs_so),
      .so_o        (scan_out_o),
      .seg_si_o    (dly_seg_si),
      .seg_so_i    (dly_chain[NUM_CH]),
      .open_o      (dly_open)
  );

  assign dly_chain[0] = dly_seg_si;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_dly
    assign dly_ch_sel[ch] = dly_sel & dly_ch_open[ch];

    oxbow_ijtag_sib u_sib_dly_ch (
        .tck_i       (tck_i),
        .rst_ni      (trst_n),
        .scan_reset_i(scan_reset_i),
        .sel_i       (dly_sel),
        .capture_en_i(capture_en_i),
        .shift_en_i  (shift_en_i),
        .update_en_i (update_en_i),
        .si_i        (dly_chain[ch]),
        .so_o        (dly_chain[ch+1]),
        .seg_si_o    (dly_tdr_si[ch]),
        .seg_so_i    (dly_tdr_so[ch]),
        .open_o      (dly_ch_open[ch])
    );

    oxbow_ijtag_dly_tdr #(
        .TDC_TAPS(TDC_TAPS)
    ) u_dly_tdr (
        .tck_i       (tck_i),
        .rst_ni      (xrst_tck_n),
        .scan_reset_i(scan_reset_i),
        .sel_i       (dly_ch_sel[ch]),
        .capture_en_i(capture_en_i),
        .shift_en_i  (shift_en_i),
        .update_en_i (update_en_i),
        .si_i        (dly_tdr_si[ch]),
        .so_o        (dly_tdr_so[ch]),
        .dm_finish_i (dm_finish_i[ch]),
        .dm_code_i   (dm_code_i[ch]),
        .pending_i   (dly_pending),
        .en_d_o      (dly_en_d[ch]),
        .upd_o       (dly_upd[ch])
    );
  end

  // ---------------------------------------------------------------------------
  // Delay-monitor enables of every channel cross to clk_i as one word
  // ---------------------------------------------------------------------------
  assign dly_pending = dly_busy | dly_held;

  oxbow_xfer #(
      .WIDTH      (NUM_CH),
      .RSP_W      (1),
      .RST_VAL    ('0),
      .ACK_ON_DONE(1'b0)
  ) u_dly_xfer (
      .src_clk_i  (tck_i),
      .src_rst_ni (xrst_tck_n),
      .src_send_i (|dly_upd),
      .src_data_i (dly_en_d),
      .src_busy_o (dly_busy),
      .src_held_o (dly_held),
      .src_done_o (unused_dly_done),
      .src_rsp_o  (unused_dly_rsp),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (xrst_clk_n),
      .dst_ready_i(1'b1),
      .dst_valid_o(unused_dly_valid),
      .dst_data_o (net_dm_en),
      .dst_done_i (1'b0),
      .dst_rsp_i  (1'b0)
  );

  // ---------------------------------------------------------------------------
  // Instrument ownership in clk_i
  // ---------------------------------------------------------------------------
  oxbow_ijtag_arbiter #(
      .NUM_CH  (NUM_CH),
      .DAC_BITS(DAC_BITS)
  ) u_arbiter (
      .clk_i         (clk_i),
      .rst_ni        (rst_clk_n),
      .eng_sw_i      (eng_sw_i),
      .eng_dac_beta_i(eng_dac_beta_i),
      .eng_dac_sign_i(eng_dac_sign_i),
      .eng_sm_i      (eng_sm_i),
      .eng_dm_en_i   (eng_dm_en_i),
      .net_ofs_i     (net_ofs),
      .net_dm_en_i   (net_dm_en),
      .sw_o          (sw_o),
      .dac_beta_o    (dac_beta_o),
      .dac_sign_o    (dac_sign_o),
      .sm_o          (sm_o),
      .dm_en_o       (dm_en_o),
      .owner_o       (owner),
      .sts_o         (arb_sts)
  );

  assign net_owns_o = (owner == OWN_NET);

  `OXB_ASSERT_KNOWN(a_scan_out_known, scan_out_o, tck_i, trst_n)

endmodule
