// oxbow_spare_sync_point: synchronizes the servo pulse, gives the handover
// strobe exactly HANDOVER_OFS cycles after each accepted sync, detects a
// missing sync and then runs a free-running reference for forced handovers.
module oxbow_spare_sync_point
  import oxbow_spare_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sync_i,  // asynchronous servo pulse
    input logic [TIME_W-1:0] handover_ofs_i,  // active bank, taken at each reference
    input logic [TIME_W-1:0] sync_timeout_i,  // active bank, taken at each reference
    output logic sync_strobe_o,  // t = H - 2 .. H - 1 of an accepted sync
    output logic free_strobe_o,  // same, of a free-running reference
    output logic sync_missing_o,  // live: references are free-running
    output logic sync_missing_ev_o,  // one cycle from the edge sync missing rises
    output logic sync_early_ev_o  // one cycle from the acting edge of an ignored sync
);

  `include "oxbow_assert.svh"

  // ---------------------------------------------------------------------------
  // Two down-counters are loaded with H and T at a reference's acting edge
  // R + SYNC_LAT and count one per edge. As held before edge n they read
  // H - (n - R) + SYNC_LAT + 1 and T - (n - R) + SYNC_LAT + 1, so every
  // decision is an equality (or a two-bit test) against a small constant.
  // ---------------------------------------------------------------------------
  // strobe flop rises at n = R + H - STROBE_LEAD
  localparam logic [TIME_W-1:0] OFS_AT_STROBE = TIME_W'(STROBE_LEAD + SYNC_LAT + 1);
  // a sync acting at n = s + SYNC_LAT is accepted iff s >= R + H
  localparam logic [TIME_W-1:0] OFS_ACCEPT_MAX = TIME_W'(1);
  // the free-running reference acts at n = R + T + SYNC_LAT
  localparam logic [TIME_W-1:0] TIMEOUT_AT_REF = TIME_W'(1);

  // ---------------------------------------------------------------------------
  // Sync synchronizer and rising-edge detector: a sync sampled at edge s is
  // seen here before edge s + SYNC_LAT, its acting edge
  // ---------------------------------------------------------------------------
  logic sync_level;
  logic sync_prev_q;
  logic sync_rise;

  oxbow_sync_cell u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sync_i),
      .q_o   (sync_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_prev_q <= 1'b0;
    end else begin
      sync_prev_q <= sync_level;
    end
  end

  assign sync_rise = sync_level && !sync_prev_q;

  // ---------------------------------------------------------------------------
  // References
  // ---------------------------------------------------------------------------
  logic first_q;  // the coming edge is the first after reset: the phaseless reference acts
  logic phaseless_d;
  logic phaseless_q;  // no sync accepted since reset and no timeout yet
  logic sync_missing_d;
  logic sync_missing_q;
  logic [TIME_W-1:0] ofs_cnt_d;
  logic [TIME_W-1:0] ofs_cnt_q;
  logic [TIME_W-1:0] timeout_cnt_d;
  logic [TIME_W-1:0] timeout_cnt_q;
  logic sync_strobe_d;
  logic sync_strobe_q;
  logic free_strobe_d;
  logic free_strobe_q;
  logic missing_ev_d;
  logic missing_ev_q;
  logic early_ev_d;
  logic early_ev_q;

  logic in_window;
  logic accept_sync;
  logic timeout;
  logic new_ref;
  logic strobe_due;

  // s >= R + H: the current reference's switchover edge has passed
  assign in_window = (ofs_cnt_q <= OFS_ACCEPT_MAX);
  assign accept_sync = sync_rise && (phaseless_q || sync_missing_q || in_window);
  // A sync acting at the timeout edge wins and is a real reference
  assign timeout = (timeout_cnt_q == TIMEOUT_AT_REF) && !accept_sync;
  assign new_ref = first_q || accept_sync || timeout;
  // A new reference cancels the previous reference's strobe not yet given
  assign strobe_due = !new_ref && (ofs_cnt_q == OFS_AT_STROBE);

  always_comb begin
    if (new_ref) begin
      ofs_cnt_d     = handover_ofs_i;
      timeout_cnt_d = sync_timeout_i;
    end else begin
      // Saturate at zero so a long wait never wraps into a false strobe
      ofs_cnt_d     = (ofs_cnt_q != '0) ? ofs_cnt_q - TIME_W'(1) : '0;
      timeout_cnt_d = (timeout_cnt_q != '0) ? timeout_cnt_q - TIME_W'(1) : '0;
    end
  end

  assign phaseless_d = phaseless_q && !accept_sync && !timeout;

  always_comb begin
    if (timeout) begin
      sync_missing_d = 1'b1;
    end else if (accept_sync) begin
      sync_missing_d = 1'b0;
    end else begin
      sync_missing_d = sync_missing_q;
    end
  end

  // The reference kind holds between references, so a strobe belongs to the
  // reference that timed it
  assign sync_strobe_d = strobe_due && !phaseless_q && !sync_missing_q;
  assign free_strobe_d = strobe_due && sync_missing_q;
  assign missing_ev_d = timeout && !sync_missing_q;
  assign early_ev_d = sync_rise && !accept_sync;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      phaseless_q <= 1'b1;
      sync_missing_q <= 1'b0;
      ofs_cnt_q <= '0;
      timeout_cnt_q <= '0;
      sync_strobe_q <= 1'b0;
      free_strobe_q <= 1'b0;
      missing_ev_q <= 1'b0;
      early_ev_q <= 1'b0;
    end else begin
      first_q <= 1'b0;
      phaseless_q <= phaseless_d;
      sync_missing_q <= sync_missing_d;
      ofs_cnt_q <= ofs_cnt_d;
      timeout_cnt_q <= timeout_cnt_d;
      sync_strobe_q <= sync_strobe_d;
      free_strobe_q <= free_strobe_d;
      missing_ev_q <= missing_ev_d;
      early_ev_q <= early_ev_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign sync_strobe_o = sync_strobe_q;
  assign free_strobe_o = free_strobe_q;
  assign sync_missing_o = sync_missing_q;
  assign sync_missing_ev_o = missing_ev_q;
  assign sync_early_ev_o = early_ev_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `OXB_ASSERT_NEXT(a_sync_strobe_one_cycle, sync_strobe_o, !sync_strobe_o, clk_i, rst_ni)
  `OXB_ASSERT_NEXT(a_free_strobe_one_cycle, free_strobe_o, !free_strobe_o, clk_i, rst_ni)
  `OXB_ASSERT_ONEHOT0(a_strobes_exclusive, {sync_strobe_o, free_strobe_o}, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_sync_strobe_not_missing, sync_strobe_o, !sync_missing_o, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_free_strobe_only_missing, free_strobe_o, sync_missing_o, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_no_strobe_phaseless, phaseless_q, !sync_strobe_o && !free_strobe_o, clk_i,
                   rst_ni)
  `OXB_ASSERT_IMPL(a_missing_not_phaseless, sync_missing_o, !phaseless_q, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_missing_ev_on_rise, sync_missing_ev_o, sync_missing_o && !$past
                   (sync_missing_o), clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_outputs_known, {sync_strobe_o, free_strobe_o, sync_missing_o,
                                      sync_missing_ev_o, sync_early_ev_o}, clk_i, rst_ni)

  `OXB_COVER(c_sync_early, early_ev_d, clk_i, rst_ni)
  `OXB_COVER(c_sync_missing, missing_ev_d, clk_i, rst_ni)
  `OXB_COVER(c_free_strobe, free_strobe_d, clk_i, rst_ni)
  `OXB_COVER(c_sync_at_timeout, sync_rise && sync_missing_q && (timeout_cnt_q == TIMEOUT_AT_REF),
             clk_i, rst_ni)

endmodule
