// oxbow_spare_csr: Avalon-MM slave, shadowed timing bank loaded while the
// sequencer is idle, commands, status views, sticky events and level irq.
module oxbow_spare_csr
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Avalon-MM slave
    input  logic         [   CSR_AW-1:0] avs_address_i,
    input  logic                         avs_read_i,
    input  logic                         avs_write_i,
    input  logic         [   DATA_W-1:0] avs_writedata_i,
    input  logic         [     BE_W-1:0] avs_byteenable_i,
    output logic         [   DATA_W-1:0] avs_readdata_o,
    output logic                         avs_readdatavalid_o,
    output logic                         avs_waitrequest_o,
    // block state and events
    input  seq_t                         seq_i,
    input  logic                         sync_missing_i,
    input  logic         [     EV_W-1:0] events_i,             // one-cycle pulses, EV_* positions
    input  cmd_status_t                  cmd_status_i,
    input  ch_state_e    [   NUM_CH-1:0] ch_state_i,
    input  map_entry_t   [   NUM_CH-1:0] map_i,
    input  spare_state_t [NUM_SPARE-1:0] pool_i,
    input  logic         [NUM_SPARE-1:0] retire_queued_i,
    // configuration and commands
    output timing_t                      timing_o,             // active bank, clamped
    output logic                         enable_o,
    output logic                         force_o,
    output logic         [   NUM_CH-1:0] auto_mask_o,
    output logic                         cmd_valid_o,          // one cycle from the write edge
    output cmd_t                         cmd_o,
    output logic         [NUM_SPARE-1:0] fault_clr_o,          // one cycle from the write edge
    output logic                         irq_o
);

  `include "oxbow_assert.svh"

  // body follows the specification section 13
  logic unused_skeleton;
  assign unused_skeleton = ^{
    clk_i,
    rst_ni,
    avs_address_i,
    avs_read_i,
    avs_write_i,
    avs_writedata_i,
    avs_byteenable_i,
    seq_i,
    sync_missing_i,
    events_i,
    cmd_status_i,
    ch_state_i,
    map_i,
    pool_i,
    retire_queued_i
  };
  assign avs_readdata_o = '0;
  assign avs_readdatavalid_o = 1'b0;
  assign avs_waitrequest_o = 1'b0;
  assign timing_o = TIMING_RST;
  assign enable_o = 1'b0;
  assign force_o = 1'b0;
  assign auto_mask_o = '0;
  assign cmd_valid_o = 1'b0;
  assign cmd_o = '0;
  assign fault_clr_o = '0;
  assign irq_o = 1'b0;

endmodule
