// oxbow_rst_join: reset of a sub-domain of clk_i. Asserts asynchronously with
// rst_ni, at a clk_i edge with a second reset synchronized in two flops, and
// releases two edges after both are high.
module oxbow_rst_join (
    input  logic clk_i,
    input  logic rst_ni,       // asynchronous assert (the parent domain's reset)
    input  logic sync_rst_ni,  // asynchronous level, taken through two flops
    output logic rst_no
);

  `include "oxbow_assert.svh"

  // The second reset reaches the sub-domain only from a clk_i flop, so its
  // clear lands at an edge, like a synchronous clear, and no flop of the
  // parent domain samples a sub-domain word half cleared.
  oxbow_sync_cell u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sync_rst_ni),
      .q_o   (rst_no)
  );

  // A low sample of the second reset at one edge clears the output at the next
  `OXB_ASSERT_IMPL(a_clear_two_edges, !$past(sync_rst_ni, 2), !rst_no, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_rst_known, rst_no, clk_i, rst_ni)

endmodule
