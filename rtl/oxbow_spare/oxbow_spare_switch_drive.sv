// oxbow_spare_switch_drive: the only driver of the analog controls; registers
// them from the map and the sequencer step, so every control is a flop.
module oxbow_spare_switch_drive
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  seq_t                                     seq_i,
    input  spare_state_t [NUM_SPARE-1:0]             pool_i,
    output logic         [   NUM_CH-1:0]             pri_in_iso_o,
    output logic         [   NUM_CH-1:0]             pri_out_iso_o,
    output logic         [   NUM_CH-1:0]             pri_pwr_dn_o,
    output logic         [NUM_SPARE-1:0]             sp_pwr_en_o,
    output logic         [NUM_SPARE-1:0]             sp_in_en_o,
    output logic         [NUM_SPARE-1:0][NUM_CH-1:0] sp_in_sel_o,
    output logic         [NUM_SPARE-1:0]             sp_out_en_o,
    output logic         [NUM_SPARE-1:0][NUM_CH-1:0] sp_out_sel_o
);

  `include "oxbow_assert.svh"

  // body follows the specification section 8
  logic unused_skeleton;
  assign unused_skeleton = ^{clk_i, rst_ni, seq_i, pool_i};
  assign pri_in_iso_o = '0;
  assign pri_out_iso_o = '0;
  assign pri_pwr_dn_o = '0;
  assign sp_pwr_en_o = '0;
  assign sp_in_en_o = '0;
  assign sp_in_sel_o = '0;
  assign sp_out_en_o = '0;
  assign sp_out_sel_o = '0;

endmodule
