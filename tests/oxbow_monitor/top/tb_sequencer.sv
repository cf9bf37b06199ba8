// tb_sequencer: the order in which the components act at each edge,
// fixed in one place because they share one random sequence; the reset
// driver and the cycle watchdog. Inputs change after the falling edge.
module tb_sequencer
  import oxbow_tb_pkg::*;
#(
    parameter tb_cfg_t CFG = CFG_DEFAULT
) (
    oxbow_tb_if dif
);
  `include "oxbow_tb_cfg.svh"

  localparam int RESET_SETTLE_EDGES = 4;  // protocol checks on after release (two flops + margin)

  bit rst_req;  // asks the falling-edge driver for reset
  longint cycle_budget;

  assign dif.checks_on = dif.rst_ni && (cycle >= release_edge + RESET_SETTLE_EDGES) &&
      !u_trk.rst_seen_low;

  // Rising edge: the model steps with the sampled inputs, then the tracker
  always @(posedge dif.clk_i) begin
    cycle++;
    u_sb.model_edge();
    u_trk.track_edge();
    u_cov.count_fifo_full();
    u_cov.sample_bench_events();
    if (cycle >= cycle_budget) begin
      $display("WATCHDOG: test %s exceeded its budget of %0d cycles", u_tests.test_name,
               cycle_budget);
      u_tests.finish_test(1'b0);
    end
  end

  // Falling edge: compare and check what the last edge produced, then drive
  // the inputs of the next edge
  always @(negedge dif.clk_i) begin
    if (u_sb.compare_on) u_sb.compare_outputs();
    if (cycle > 0) u_sb.compare_on = 1'b1;
    if (!dif.rst_ni) begin
      if (cycle > 0) u_strobe.check_safe();
    end else begin
      u_strobe.monitor_timing();
    end
    u_bus.watch_irq();
    u_bus.collect_reads();
    u_sb.recal_monitor();
    u_sink.drive_ready(rst_req);
    u_plant.drive_plant();
    u_bus.drive_bus();
    u_sync.drive_sync();
    if (rst_req && dif.rst_ni) begin
      epoch++;
      u_sb.flush();
      if (u_trk.trk_valid && !u_trk.trk_virtual && u_trk.exp_in_slot &&
          u_trk.exp_cyc >= C_FIRST_STEP && u_trk.exp_cyc < C_DISCONNECT)
        u_cov.reset_in_search++;
      if (u_trk.trk_valid && !u_trk.trk_virtual && u_trk.exp_in_slot &&
          u_trk.exp_cyc >= C_DISCONNECT)
        u_cov.reset_in_report++;
    end
    dif.rst_ni = !rst_req;
    if (!dif.rst_ni) u_bus.flush();
    u_cov.sample_bench_events();
  end

  initial begin
    rst_req = 1'b1;
    dif.rst_ni = 1'b0;
    cycle = 0;
    epoch = 0;
    release_edge = FAR_EDGE;
    cycle_budget = FAR_EDGE;
  end

endmodule
