// oxbow_spare_sync_ref: the handover reference of the specification (section
// 6) computed from sync_i and the active H and T alone: acceptance, the
// free-running reference, the phaseless start and the strobe edges. Used by
// the sync point and top checkers and read by the formal harness.
module oxbow_spare_sync_ref
  import oxbow_spare_pkg::*;
#(
    // Edge count since the reference edge: two bits over TIME_W, saturating
    localparam int unsigned SINCE_W = TIME_W + 2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               sync_i,
    input  logic [ TIME_W-1:0] handover_ofs_i,    // H, taken at each reference
    input  logic [ TIME_W-1:0] sync_timeout_i,    // T, taken at each reference
    // Model state after the last edge
    output logic [SINCE_W-1:0] since_o,           // last edge minus the reference edge R
    output logic [ TIME_W-1:0] ofs_o,             // H of the current reference
    output logic [ TIME_W-1:0] timeout_o,         // T of the current reference
    output logic               phaseless_o,       // no sync accepted and no timeout yet
    output logic               missing_o,         // the current reference is free-running
    output logic               new_ref_o,         // the last edge was a reference's acting edge
    output logic               first_o,           // the last edge was the first after reset
    output logic               sync_strobe_o,     // expected sync_strobe after the last edge
    output logic               free_strobe_o,     // expected free_strobe after the last edge
    output logic               missing_ev_o,      // expected sync-missing event pulse
    output logic               early_ev_o,        // expected sync-early event pulse
    output logic [        2:0] sync_hist_o,       // sync_i sampled at the last three edges
    // The reference the last new one replaced, still counted: a sync accepted
    // while sync is missing may act between a free-running strobe and its
    // switchover edge, which still belongs to the replaced reference
    output logic [SINCE_W-1:0] prev_since_o,
    output logic [ TIME_W-1:0] prev_ofs_o,
    output logic               prev_phaseless_o,
    output logic               prev_missing_o
);

  localparam int unsigned SYNC_LAT_SPEC = 2;  // sample edge to acting edge (section 4)
  localparam int unsigned STROBE_LEAD_SPEC = 2;  // strobe rises at R + H - 2 (section 6.3)
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;
  localparam logic [SINCE_W-1:0] SINCE_ONE = SINCE_W'(1);
  localparam logic [SINCE_W-1:0] SINCE_ACT = SINCE_W'(SYNC_LAT_SPEC);

  logic [        2:0] sync_hist_q;
  logic               first_q;
  logic [SINCE_W-1:0] since_q;
  logic [ TIME_W-1:0] ofs_q;
  logic [ TIME_W-1:0] timeout_q;
  logic               phaseless_q;
  logic               missing_q;
  logic               new_ref_q;
  logic               first_edge_q;
  logic               sync_strobe_q;
  logic               free_strobe_q;
  logic               missing_ev_q;
  logic               early_ev_q;
  logic [SINCE_W-1:0] prev_since_q;
  logic [ TIME_W-1:0] prev_ofs_q;
  logic               prev_phaseless_q;
  logic               prev_missing_q;

  // Decisions at the coming edge n, from the state after edge n - 1. A sync
  // sampled at s acts at s + 2: its sample is sync_hist_q[1] before n = s + 2.
  logic               sync_rise;
  logic [SINCE_W-1:0] since_next;
  logic               accept;
  logic               timeout;
  logic               new_ref;
  logic               strobe_next;

  assign sync_rise = sync_hist_q[1] && !sync_hist_q[2];
  assign since_next = (since_q == SINCE_MAX) ? since_q : since_q + SINCE_ONE;
  // Before edge n, since_q = n - 1 - R; the sync's sample edge is s = n - 2,
  // so s >= R + H reads since_q >= H + 1
  assign accept = sync_rise && (phaseless_q || missing_q || (since_q > SINCE_W'(ofs_q)));
  // The free-running reference R + T acts at R + T + 2, unless a sync acts there
  assign timeout = !first_q && (since_q == SINCE_W'(timeout_q) + SINCE_ONE) && !accept;
  assign new_ref = first_q || accept || timeout;
  // The strobe is high from R + H - 2 for one cycle, unless a new reference
  // acts at that edge
  assign strobe_next = !new_ref && (since_next + SINCE_W'(STROBE_LEAD_SPEC) == SINCE_W'(ofs_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_hist_q      <= '0;
      first_q          <= 1'b1;
      since_q          <= '0;
      ofs_q            <= '0;
      timeout_q        <= '0;
      phaseless_q      <= 1'b1;
      missing_q        <= 1'b0;
      new_ref_q        <= 1'b0;
      first_edge_q     <= 1'b0;
      sync_strobe_q    <= 1'b0;
      free_strobe_q    <= 1'b0;
      missing_ev_q     <= 1'b0;
      early_ev_q       <= 1'b0;
      prev_since_q     <= '0;
      prev_ofs_q       <= '0;
      prev_phaseless_q <= 1'b1;
      prev_missing_q   <= 1'b0;
    end else begin
      sync_hist_q <= {sync_hist_q[1:0], sync_i};
      first_q     <= 1'b0;
      since_q     <= new_ref ? SINCE_ACT : since_next;
      if (new_ref) begin
        ofs_q     <= handover_ofs_i;
        timeout_q <= sync_timeout_i;
      end
      phaseless_q   <= phaseless_q && !accept && !timeout;
      missing_q     <= timeout || (missing_q && !accept);
      new_ref_q     <= new_ref;
      first_edge_q  <= first_q;
      // The kind of the reference that timed the strobe holds until the next one
      sync_strobe_q <= strobe_next && !phaseless_q && !missing_q;
      free_strobe_q <= strobe_next && missing_q;
      missing_ev_q  <= timeout && !missing_q;
      early_ev_q    <= sync_rise && !accept;
      if (new_ref) begin
        prev_since_q     <= since_next;
        prev_ofs_q       <= ofs_q;
        prev_phaseless_q <= phaseless_q;
        prev_missing_q   <= missing_q;
      end else if (prev_since_q != SINCE_MAX) begin
        prev_since_q <= prev_since_q + SINCE_ONE;
      end
    end
  end

  assign since_o          = since_q;
  assign ofs_o            = ofs_q;
  assign timeout_o        = timeout_q;
  assign phaseless_o      = phaseless_q;
  assign missing_o        = missing_q;
  assign new_ref_o        = new_ref_q;
  assign first_o          = first_edge_q;
  assign sync_strobe_o    = sync_strobe_q;
  assign free_strobe_o    = free_strobe_q;
  assign missing_ev_o     = missing_ev_q;
  assign early_ev_o       = early_ev_q;
  assign sync_hist_o      = sync_hist_q;
  assign prev_since_o     = prev_since_q;
  assign prev_ofs_o       = prev_ofs_q;
  assign prev_phaseless_o = prev_phaseless_q;
  assign prev_missing_o   = prev_missing_q;

endmodule
