// oxbow_frame_sched: sync detection, frame start (accept, ignore early,
// free-run), frame counter and the timebase of slots and steps. The only
// counter of time in the block.
module oxbow_frame_sched
  import oxbow_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        sync_i,          // asynchronous servo sync pulse
    input  logic                        enable_i,        // CTRL.ENABLE, acts at once
    input  logic         [PERIOD_W-1:0] frame_period_i,  // active FRAME_PERIOD
    output timebase_t                   tb_o,
    output frame_state_t                frame_o,
    output logic                        sync_early_o,    // one-cycle event
    output logic                        sync_missing_o   // one-cycle event
);
endmodule
