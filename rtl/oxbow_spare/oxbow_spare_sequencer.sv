// oxbow_spare_sequencer: dispatches one job at a time (move, waiting request,
// queue head) and walks it through warm-up, settle, strobe wait, dead time
// and isolation, each step timed in cycles by the active timing bank.
module oxbow_spare_sequencer
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  timing_t                      timing_i,        // active bank, frozen while busy
    input  logic                         enable_i,        // CTRL.ENABLE: dispatch allowed
    input  logic                         force_i,         // CTRL.FORCE
    input  logic                         sync_strobe_i,
    input  logic                         free_strobe_i,
    // request queue
    input  logic                         head_valid_i,
    input  cmd_t                         head_i,
    input  logic                         wait_valid_i,
    input  logic         [     CH_W-1:0] wait_ch_i,
    // spare pool
    input  map_entry_t   [   NUM_CH-1:0] map_i,
    input  spare_state_t [NUM_SPARE-1:0] pool_i,
    input  logic                         alloc_valid_i,
    input  logic         [     SP_W-1:0] alloc_idx_i,
    input  logic                         move_valid_i,
    input  logic         [     CH_W-1:0] move_ch_i,
    input  logic         [     SP_W-1:0] move_old_i,
    // state and job (registered)
    output seq_t                         seq_o,
    // dispatch decisions, combinational, acting at the coming edge
    output logic                         head_pop_o,
    output logic                         park_valid_o,
    output logic         [     CH_W-1:0] park_ch_o,
    output logic                         wait_take_o,
    output logic                         retire_valid_o,
    output logic         [     SP_W-1:0] retire_idx_o,
    // events, one cycle from the event edge
    output logic                         done_ev_o,
    output logic                         no_spare_ev_o,
    output logic                         forced_ev_o
);

  `include "oxbow_assert.svh"

  // body follows the specification section 7
  logic unused_skeleton;
  assign unused_skeleton = ^{
    clk_i,
    rst_ni,
    timing_i,
    enable_i,
    force_i,
    sync_strobe_i,
    free_strobe_i,
    head_valid_i,
    head_i,
    wait_valid_i,
    wait_ch_i,
    map_i,
    pool_i,
    alloc_valid_i,
    alloc_idx_i,
    move_valid_i,
    move_ch_i,
    move_old_i
  };
  assign seq_o = SEQ_RST;
  assign head_pop_o = 1'b0;
  assign park_valid_o = 1'b0;
  assign park_ch_o = '0;
  assign wait_take_o = 1'b0;
  assign retire_valid_o = 1'b0;
  assign retire_idx_o = '0;
  assign done_ev_o = 1'b0;
  assign no_spare_ev_o = 1'b0;
  assign forced_ev_o = 1'b0;

endmodule
