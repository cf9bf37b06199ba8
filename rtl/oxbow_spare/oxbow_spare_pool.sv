// oxbow_spare_pool: spare health (synchronized spare_fault_i, RETIRE), the
// channel-to-spare map, allocation of the lowest free healthy spare and the
// move request for a channel served by an unhealthy spare.
module oxbow_spare_pool
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic         [NUM_SPARE-1:0] spare_fault_i,   // asynchronous
    input  logic         [NUM_SPARE-1:0] fault_clr_i,     // FAULT W1C, one cycle
    input  seq_t                         seq_i,
    input  logic                         retire_valid_i,  // RETIRE executed at this edge
    input  logic         [     SP_W-1:0] retire_idx_i,
    output map_entry_t   [   NUM_CH-1:0] map_o,
    output spare_state_t [NUM_SPARE-1:0] pool_o,
    output logic                         alloc_valid_o,   // a spare is free and healthy
    output logic         [     SP_W-1:0] alloc_idx_o,     // lowest such spare
    output logic                         move_valid_o,    // a move can start now
    output logic         [     CH_W-1:0] move_ch_o,
    output logic         [     SP_W-1:0] move_old_o,
    output logic                         fault_ev_o       // one cycle from a fault's rise
);

  `include "oxbow_assert.svh"

  // body follows the specification section 10
  logic unused_skeleton;
  assign unused_skeleton = ^{clk_i, rst_ni, spare_fault_i, fault_clr_i, seq_i, retire_valid_i,
                             retire_idx_i};
  assign map_o = '0;
  assign pool_o = '0;
  assign alloc_valid_o = 1'b0;
  assign alloc_idx_o = '0;
  assign move_valid_o = 1'b0;
  assign move_ch_o = '0;
  assign move_old_o = '0;
  assign fault_ev_o = 1'b0;

endmodule
