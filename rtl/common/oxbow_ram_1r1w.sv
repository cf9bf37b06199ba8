// oxbow_ram_1r1w: one-write, one-read storage wrapper (flop array, below the
// PDK macro threshold). Synchronous write; read data is combinational from
// the read address. No reset: datapath storage.
module oxbow_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [   AW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic [   AW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o
);

  `include "oxbow_assert.svh"

  // Every address of AW bits must name a word, so the array needs no range
  // check on either port.
  if ((DEPTH < 2) || (DEPTH != (1 << AW))) begin : g_depth_check
    $error("oxbow_ram_1r1w: DEPTH %0d is not a power of two of at least 2", DEPTH);
  end

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  assign rd_data_o = mem_q[rd_addr_i];

  // The wrapper has no reset, so its checks run at every edge; the write
  // controls come from reset flops and are never unknown.
  `OXB_ASSERT_KNOWN(a_wr_en_known, wr_en_i, clk_i, 1'b1)
  `OXB_ASSERT_IMPL(a_wr_addr_known, wr_en_i, !$isunknown(wr_addr_i), clk_i, 1'b1)

endmodule
