// oxbow_xfer: multi-bit toggle request/acknowledge crossing between two
// asynchronous clocks, shared by the blocks (oxbow_ijtag's TDR, bridge and
// snapshot crossings). The word is held stable from launch to load; a send
// while one is in flight is held and launched after the acknowledge.
module oxbow_xfer #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned RSP_W = 1,
    parameter logic [WIDTH-1:0] RST_VAL = '0,
    // 0: acknowledge at load; 1: acknowledge at dst_done_i with dst_rsp_i
    parameter bit ACK_ON_DONE = 1'b0
) (
    // source domain
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_send_i,
    input  logic [WIDTH-1:0] src_data_i,
    output logic             src_busy_o,
    output logic             src_held_o,
    output logic             src_done_o,
    output logic [RSP_W-1:0] src_rsp_o,
    // destination domain
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    input  logic             dst_ready_i,
    output logic             dst_valid_o,
    output logic [WIDTH-1:0] dst_data_o,
    input  logic             dst_done_i,
    input  logic [RSP_W-1:0] dst_rsp_i
);

  `include "oxbow_assert.svh"

  // ---------------------------------------------------------------------------
  // Source side
  // ---------------------------------------------------------------------------
  logic             req_q;
  logic [WIDTH-1:0] hold_q;
  logic             held_q;
  logic             ack_sync;
  logic             ack_seen_q;
  logic             src_done_q;
  logic [RSP_W-1:0] src_rsp_q;
  logic             busy;
  logic             launch;
  logic             ack_changed;

  // Destination side
  logic             ack_q;
  logic             req_sync;
  logic             seen_q;
  logic             outstanding_q;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;
  logic [RSP_W-1:0] dst_rsp_q;
  logic             load;

  oxbow_sync_cell u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (ack_q),
      .q_o   (ack_sync)
  );

  assign busy        = (req_q != ack_sync);
  // No launch while the source end is in reset: its request toggle is held
  // at 0 there, so a word taken then would be one that no toggle carries, and
  // would overwrite the word of a toggle still on its way, which the
  // destination may yet load before its own reset clears it (a source that
  // sends at every edge of its reset, as a TDR in Test-Logic-Reset does).
  // src_rst_ni is a synchronized reset: its release is timed to this clock.
  assign launch      = src_rst_ni && !busy && (src_send_i || held_q);
  assign ack_changed = (ack_sync != ack_seen_q);

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      req_q      <= 1'b0;
      held_q     <= 1'b0;
      ack_seen_q <= 1'b0;
      src_done_q <= 1'b0;
      src_rsp_q  <= '0;
    end else begin
      ack_seen_q <= ack_sync;
      src_done_q <= ack_changed;
      if (launch) begin
        req_q  <= !req_q;
        held_q <= 1'b0;
      end else if (src_send_i) begin
        // Busy: one deep; the data is taken at the launch, so the newest wins
        held_q <= 1'b1;
      end
      // The destination's response register is stable from the acknowledge
      // toggle until the next request, which cannot start before this edge.
      if (ack_changed) begin
        src_rsp_q <= dst_rsp_q;
      end
    end
  end

  // The word has no reset and loads only at a launch, which toggles the
  // request: a source reset (asynchronous, in the source's clock) must not
  // change it under a load in progress, which the destination's own reset
  // may clear only at a later edge. No load takes it before a launch has
  // written it (both toggles reset to 0).
  always_ff @(posedge src_clk_i) begin
    hold_q <= launch ? src_data_i : hold_q;
  end

  assign src_busy_o = busy;
  assign src_held_o = held_q;
  assign src_done_o = src_done_q;
  assign src_rsp_o  = src_rsp_q;

  // ---------------------------------------------------------------------------
  // Destination side
  // ---------------------------------------------------------------------------
  oxbow_sync_cell u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (req_q),
      .q_o   (req_sync)
  );

  assign load = (req_sync != seen_q) && dst_ready_i && !outstanding_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      seen_q      <= 1'b0;
      dst_valid_q <= 1'b0;
      dst_data_q  <= RST_VAL;
    end else begin
      dst_valid_q <= load;
      if (load) begin
        seen_q <= req_sync;
        // hold_q has been stable since before its toggle left the source
        dst_data_q <= hold_q;
      end
    end
  end

  // Acknowledge: at the load, or after the destination's own completion. The
  // two forms are separate flops so that neither carries a register that the
  // other never writes.
  if (ACK_ON_DONE) begin : g_ack_on_done
    always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
      if (!dst_rst_ni) begin
        ack_q         <= 1'b0;
        outstanding_q <= 1'b0;
        dst_rsp_q     <= '0;
      end else if (load) begin
        outstanding_q <= 1'b1;
      end else if (dst_done_i && outstanding_q) begin
        dst_rsp_q     <= dst_rsp_i;
        ack_q         <= seen_q;
        outstanding_q <= 1'b0;
      end
    end

    `OXB_ASSERT_IMPL(a_done_while_outstanding, dst_done_i, outstanding_q, dst_clk_i, dst_rst_ni)
  end else begin : g_ack_on_load
    assign outstanding_q = 1'b0;

    always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
      if (!dst_rst_ni) begin
        ack_q     <= 1'b0;
        dst_rsp_q <= '0;
      end else if (load) begin
        ack_q     <= req_sync;
        dst_rsp_q <= dst_rsp_i;
      end
    end

    logic unused_done;
    assign unused_done = dst_done_i;
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

  `OXB_ASSERT_STABLE(a_src_hold_while_busy, busy, hold_q, src_clk_i, src_rst_ni)
  // Checked in reset too: the word of the last toggle is frozen there
  `OXB_ASSERT_NEXT(a_src_hold_in_reset, !src_rst_ni, $stable(hold_q), src_clk_i, 1'b1)
  // A held send never outlives an edge with busy low: it launches there
  `OXB_ASSERT_NEXT(a_held_only_busy, !busy, !held_q, src_clk_i, src_rst_ni)
  `OXB_ASSERT_NEXT(a_dst_load_on_toggle, !((req_sync != seen_q) && dst_ready_i), $stable
                   (dst_data_q) && !dst_valid_q, dst_clk_i, dst_rst_ni)
  `OXB_ASSERT_IMPL(a_no_load_outstanding, outstanding_q, !load, dst_clk_i, dst_rst_ni)
  `OXB_ASSERT_KNOWN(a_req_known, req_q, src_clk_i, src_rst_ni)
  `OXB_ASSERT_KNOWN(a_ack_known, ack_q, dst_clk_i, dst_rst_ni)

endmodule
