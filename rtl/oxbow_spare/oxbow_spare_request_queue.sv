// oxbow_spare_request_queue: auto-replace requests and host commands in one
// FIFO, oldest first, one enqueue per edge (command before requests, lower
// channel first), no duplicates; the set of requests waiting for a spare.
module oxbow_spare_request_queue
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic         [   NUM_CH-1:0] spare_req_i,      // level, synchronous
    input  logic         [   NUM_CH-1:0] auto_mask_i,
    input  logic                         cmd_valid_i,      // one cycle per command write
    input  cmd_t                         cmd_i,
    input  seq_t                         seq_i,
    input  map_entry_t   [   NUM_CH-1:0] map_i,
    input  spare_state_t [NUM_SPARE-1:0] pool_i,
    // dispatch decisions of the sequencer, acting at the same edge
    input  logic                         head_pop_i,
    input  logic                         park_valid_i,
    input  logic         [     CH_W-1:0] park_ch_i,
    input  logic                         wait_take_i,
    // candidates offered to the sequencer
    output logic                         head_valid_o,
    output cmd_t                         head_o,
    output logic                         wait_valid_o,
    output logic         [     CH_W-1:0] wait_ch_o,        // lowest waiting channel
    // status
    output ch_state_e    [   NUM_CH-1:0] ch_state_o,
    output logic         [NUM_SPARE-1:0] retire_queued_o,
    output cmd_status_t                  cmd_status_o,
    output logic                         cmd_err_ev_o
);

  `include "oxbow_assert.svh"

  // body follows the specification section 9
  logic unused_skeleton;
  assign unused_skeleton = ^{
    clk_i,
    rst_ni,
    spare_req_i,
    auto_mask_i,
    cmd_valid_i,
    cmd_i,
    seq_i,
    map_i,
    pool_i,
    head_pop_i,
    park_valid_i,
    park_ch_i,
    wait_take_i
  };
  assign head_valid_o = 1'b0;
  assign head_o = '0;
  assign wait_valid_o = 1'b0;
  assign wait_ch_o = '0;
  assign ch_state_o = '0;
  assign retire_queued_o = '0;
  assign cmd_status_o = '0;
  assign cmd_err_ev_o = 1'b0;

endmodule
