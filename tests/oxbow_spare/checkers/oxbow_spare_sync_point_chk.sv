// oxbow_spare_sync_point_chk: oxbow_spare_sync_point's strobes, sync-missing
// state and events against the reference of the specification (section 6),
// computed by oxbow_spare_sync_ref from the unit's ports alone.
module oxbow_spare_sync_point_chk
  import oxbow_spare_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              sync_i,
    input logic [TIME_W-1:0] handover_ofs_i,
    input logic [TIME_W-1:0] sync_timeout_i,
    input logic              sync_strobe_o,
    input logic              free_strobe_o,
    input logic              sync_missing_o,
    input logic              sync_missing_ev_o,
    input logic              sync_early_ev_o
);

  `include "oxbow_assert.svh"

  localparam int unsigned SINCE_W = TIME_W + 2;

  logic [SINCE_W-1:0] ref_since;
  logic [ TIME_W-1:0] ref_ofs;
  logic [ TIME_W-1:0] ref_timeout;
  logic               ref_phaseless;
  logic               ref_missing;
  logic               ref_new;
  logic               ref_first;
  logic               ref_sync_strobe;
  logic               ref_free_strobe;
  logic               ref_missing_ev;
  logic               ref_early_ev;
  logic [        2:0] ref_sync_hist;
  logic [SINCE_W-1:0] ref_prev_since;
  logic [ TIME_W-1:0] ref_prev_ofs;
  logic               ref_prev_phaseless;
  logic               ref_prev_missing;

  oxbow_spare_sync_ref u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sync_i          (sync_i),
      .handover_ofs_i  (handover_ofs_i),
      .sync_timeout_i  (sync_timeout_i),
      .since_o         (ref_since),
      .ofs_o           (ref_ofs),
      .timeout_o       (ref_timeout),
      .phaseless_o     (ref_phaseless),
      .missing_o       (ref_missing),
      .new_ref_o       (ref_new),
      .first_o         (ref_first),
      .sync_strobe_o   (ref_sync_strobe),
      .free_strobe_o   (ref_free_strobe),
      .missing_ev_o    (ref_missing_ev),
      .early_ev_o      (ref_early_ev),
      .sync_hist_o     (ref_sync_hist),
      .prev_since_o    (ref_prev_since),
      .prev_ofs_o      (ref_prev_ofs),
      .prev_phaseless_o(ref_prev_phaseless),
      .prev_missing_o  (ref_prev_missing)
  );

  logic strobe_at_offset;
  assign strobe_at_offset = (ref_since == SINCE_W'(ref_ofs) - SINCE_W'(STROBE_LEAD));

  logic unused_ref;
  assign unused_ref = ^{
      ref_timeout,
      ref_phaseless,
      ref_sync_hist,
      ref_prev_since,
      ref_prev_ofs,
      ref_prev_phaseless,
      ref_prev_missing
  };

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  // A strobe is high from R + H - 2 of the current reference
  `OXB_ASSERT_IMPL(a_strobe_at_offset, sync_strobe_o || free_strobe_o, strobe_at_offset, clk_i,
                   rst_ni)
  // The csr's clamped bank never gives an H under its minimum at a reference
  `OXB_ASSERT_IMPL(a_ofs_minimum, ref_new && !ref_first, ref_ofs >= HANDOVER_OFS_MIN, clk_i, rst_ni)
  // Every output equal to the reference of section 6
  `OXB_ASSERT(a_sync_strobe_ref, sync_strobe_o == ref_sync_strobe, clk_i, rst_ni)
  `OXB_ASSERT(a_free_strobe_ref, free_strobe_o == ref_free_strobe, clk_i, rst_ni)
  `OXB_ASSERT(a_sync_missing_ref, sync_missing_o == ref_missing, clk_i, rst_ni)
  `OXB_ASSERT(a_missing_ev_ref, sync_missing_ev_o == ref_missing_ev, clk_i, rst_ni)
  `OXB_ASSERT(a_sync_early_ref, sync_early_ev_o == ref_early_ev, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Formal: the same properties as immediate assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      if (sync_strobe_o || free_strobe_o) begin
        a_strobe_at_offset : assert (strobe_at_offset);
      end
      if (ref_new && !ref_first) begin
        a_ofs_minimum : assert (ref_ofs >= HANDOVER_OFS_MIN);
      end
      a_sync_strobe_ref : assert (sync_strobe_o == ref_sync_strobe);
      a_free_strobe_ref : assert (free_strobe_o == ref_free_strobe);
      a_sync_missing_ref : assert (sync_missing_o == ref_missing);
      a_missing_ev_ref : assert (sync_missing_ev_o == ref_missing_ev);
      a_sync_early_ref : assert (sync_early_ev_o == ref_early_ev);
    end
  end
`endif

endmodule
