// oxbow_spare_pool_chk: allocation of oxbow_spare_pool (section 10.1): the
// lowest free spare, from the pool state at the unit's ports, and the test
// plan's pool exhausted and recovered.
module oxbow_spare_pool_chk
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_SPARE = 2
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input spare_state_t [NUM_SPARE-1:0] pool_o,
    input logic                         alloc_valid_o,
    input logic         [     SP_W-1:0] alloc_idx_o
);

  `include "oxbow_assert.svh"

  // Lowest spare not serving, not faulty, not retired and not in the job
  logic            exp_valid;
  logic [SP_W-1:0] exp_idx;

  always_comb begin
    exp_valid = 1'b0;
    exp_idx   = '0;
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      if (!exp_valid && !pool_o[sp].serving && !pool_o[sp].faulty && !pool_o[sp].retired &&
          !pool_o[sp].in_seq) begin
        exp_valid = 1'b1;
        exp_idx   = SP_W'(sp);
      end
    end
  end

  logic alloc_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b1;
    end else begin
      alloc_valid_q <= alloc_valid_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions and the test plan's pool points
  // ---------------------------------------------------------------------------
  `OXB_ASSERT(a_alloc_lowest,
              (alloc_valid_o == exp_valid) && (!exp_valid || (alloc_idx_o == exp_idx)), clk_i,
              rst_ni)
  `OXB_COVER(c_pool_recovered, alloc_valid_o && !alloc_valid_q, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Formal: the same property as an immediate assertion
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_alloc_lowest :
      assert ((alloc_valid_o == exp_valid) && (!exp_valid || (alloc_idx_o == exp_idx)));
    end
  end
`endif

endmodule
