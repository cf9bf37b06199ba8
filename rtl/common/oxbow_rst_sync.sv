// oxbow_rst_sync: reset synchronizer, asynchronous assert, synchronous release.
module oxbow_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "oxbow_assert.svh"

  // A one shifts in behind the release; the asserting edge bypasses the
  // clock through the asynchronous clears, so reset is never late.
  logic release_meta_q;
  logic release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_meta_q <= 1'b0;
      release_q      <= 1'b0;
    end else begin
      release_meta_q <= 1'b1;
      release_q      <= release_meta_q;
    end
  end

  assign rst_no = release_q;

  `OXB_ASSERT_KNOWN(a_rst_known, rst_no, clk_i, rst_ni)

endmodule
