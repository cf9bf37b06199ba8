// oxbow_rst_join: reset of a sub-domain of clk_i. Asserts asynchronously with
// rst_ni, and at a clk_i edge after any low pulse of a second reset, however
// short and whether clk_i runs or not; releases two edges after the pulse has
// been taken and both resets are high. pend_o holds the other end of a
// crossing in reset until this end has been cleared.
module oxbow_rst_join (
    input  logic clk_i,
    input  logic rst_ni,       // asynchronous assert (the parent domain's reset)
    input  logic sync_rst_ni,  // asynchronous low pulse, acted on at a clk_i edge
    output logic rst_no,
    output logic pend_o        // pulse taken, sub-domain not yet in reset: a flop
);

  `include "oxbow_assert.svh"

  // The second reset sets pend_q at once and keeps it set until the
  // sub-domain is in reset, so a pulse shorter than two clk_i periods, or one
  // that falls while clk_i is stopped, still reaches the sub-domain: its
  // other end (reset by the pulse directly) and this end are always reset
  // together. pend_q reaches the sub-domain only through the two-flop
  // synchronizer, so the clear lands at an edge, like a synchronous clear, and
  // no flop of the parent domain samples a sub-domain word half cleared.
  logic pend_q;
  logic idle_sync;

  always_ff @(posedge clk_i or negedge sync_rst_ni) begin
    if (!sync_rst_ni) begin
      pend_q <= 1'b1;
    end else if (!rst_no) begin
      pend_q <= 1'b0;
    end
  end

  oxbow_sync_cell u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (!pend_q),
      .q_o   (idle_sync)
  );

  assign rst_no = idle_sync;
  // The crossing's other end, reset by the pulse directly, is also held in
  // reset by this flag, so it cannot leave reset and see this end's old
  // toggles before this end has cleared them
  assign pend_o = pend_q;

  // A pulse taken at one edge clears the output at the next; the pending flag
  // falls only once the sub-domain is in reset
  `OXB_ASSERT_IMPL(a_clear_two_edges, $past(pend_q, 2), !rst_no, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_pend_held_until_reset, $fell(pend_q), !$past(rst_no), clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_rst_known, rst_no, clk_i, rst_ni)

endmodule
