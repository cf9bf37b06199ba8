// oxbow_spare_sync_point: synchronizes the servo pulse, gives the handover
// strobe exactly HANDOVER_OFS cycles after each accepted sync, detects a
// missing sync and then runs a free-running reference for forced handovers.
module oxbow_spare_sync_point
  import oxbow_spare_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic sync_i,  // asynchronous servo pulse
    input logic [TIME_W-1:0] handover_ofs_i,  // active bank, taken at each reference
    input logic [TIME_W-1:0] sync_timeout_i,  // active bank, taken at each reference
    output logic sync_strobe_o,  // t = H - 2 .. H - 1 of an accepted sync
    output logic free_strobe_o,  // same, of a free-running reference
    output logic sync_missing_o,  // live: references are free-running
    output logic sync_missing_ev_o,  // one cycle from the edge sync missing rises
    output logic sync_early_ev_o  // one cycle from the acting edge of an ignored sync
);

  `include "oxbow_assert.svh"

  // body follows the specification section 6
  logic unused_skeleton;
  assign unused_skeleton = ^{clk_i, rst_ni, sync_i, handover_ofs_i, sync_timeout_i};
  assign sync_strobe_o = 1'b0;
  assign free_strobe_o = 1'b0;
  assign sync_missing_o = 1'b0;
  assign sync_missing_ev_o = 1'b0;
  assign sync_early_ev_o = 1'b0;

endmodule
