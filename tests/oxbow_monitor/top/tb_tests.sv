// tb_tests: the top-level tests of the test plan (doc section 12), one
// include file per area (tests_*.svh), and their shared helpers. Each test
// task sets up the components, runs, and ends with a verdict from its pass
// criteria, the model comparison and the bench checks.
module tb_tests
  import oxbow_tb_pkg::*;
#(
    parameter tb_cfg_t CFG = CFG_DEFAULT
) (
    oxbow_tb_if dif
);
  `include "oxbow_tb_cfg.svh"

  localparam time CLK_PERIOD = 20ns;
  localparam int RESET_SETTLE_EDGES = 4;  // bus idle after release (two-flop sync + margin)
  localparam int DEFAULT_BUSY = 21_760;  // FRAME_BUSY of the default configuration
  // Cycles budgeted per frame: the default figures, longer for longer frames
  localparam longint FRAME_EST = (longint'(FRAME_BUSY) + 240 > 22_000) ?
      longint'(FRAME_BUSY) + 240 : 22_000;
  // A write in the middle of a frame: at t = 5000, or halfway in a short frame
  localparam longint MID_FRAME = (FRAME_BUSY / 2 < 5000) ? FRAME_BUSY / 2 : 5000;

  string test_name;
  int seed;

  // ------------------------------------------------------------ helpers --
  // The test process runs 5 ns after a rising edge
  task automatic wait_cycles(longint count);
    #(count * CLK_PERIOD);
  endtask

  // Resume 5 ns after rising edge 'edge'
  task automatic wait_edge(longint edge_no);
    if (edge_no > cycle) #((edge_no - cycle) * CLK_PERIOD);
  endtask

  task automatic apply_reset(int edges);
    u_seq.rst_req = 1'b1;
    wait_cycles(edges);
    u_seq.rst_req = 1'b0;
    wait_cycles(RESET_SETTLE_EDGES + 1);
  endtask

  // Wait until the tracker has started frame 'number' (epoch-local) and is at t >= 3
  task automatic wait_frame(int number);
    while (!(u_trk.trk_valid && !u_trk.trk_virtual && u_trk.trk_frame_num == number &&
             cycle - u_trk.trk_ref >= T_FRAME_START)) begin
      wait_cycles(1);
    end
  endtask

  function automatic longint slot_edge(int ch, int slot_c);
    return u_trk.slot_edge(ch, slot_c);
  endfunction

  // A cycle count of the default configuration scaled to this frame length
  function automatic int frame_scaled(int cycles);
    int value;
    value = int'(longint'(cycles) * FRAME_BUSY / DEFAULT_BUSY);
    return (value < 1) ? 1 : value;
  endfunction

  task automatic init_bench(longint budget);
    u_seq.cycle_budget = budget;
    u_sync.set_nominal();
    u_sink.sink_mode = SINK_ALWAYS;
    u_sink.sink_pct  = 100;
    u_plant.reset_plan(seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rnd32());
    for (int ch = 0; ch < NUM_CH; ch++) begin
      u_plant.plant_fault[ch] = FAULT_NONE;
      u_plant.random_delay(ch);
    end
  endtask

  task automatic plan_all(int frame);
    for (int ch = 0; ch < NUM_CH; ch++) u_plant.plan_channel(ch, frame);
  endtask

  // ------------------------------------------------- report and verdict --
  function automatic void report_common();
    $display(
        "SUMMARY %s seed %0d: %0d cycles, %0d frames (%0d free-running, %0d early syncs, %0d at deadline)",
        test_name, seed, cycle, u_trk.trk_frames, u_trk.trk_missing, u_trk.trk_early_syncs,
        u_trk.trk_deadline_syncs);
    $display("SUMMARY model mismatches %0d, bench check errors %0d", u_sb.mismatches, check_errors);
    for (int port = 0; port < 14; port++)
    if (u_sb.port_mismatches[port] != 0)
      $display(
          "SUMMARY   %s: %0d mismatching cycles", u_sb.port_names[port], u_sb.port_mismatches[port]
      );
    $display("SUMMARY strobes checked %0d, switch closes checked %0d, largest variation %0d cycles",
             u_strobe.strobes_checked, u_strobe.sw_rises_checked, u_strobe.max_variation);
    $display("SUMMARY records %0d, drops %0d in %0d gaps, flagged records %0d",
             u_sb.records_accepted, u_sb.drops_seen, u_sb.gaps_seen, u_sb.flagged_seen);
    $display(
        "SUMMARY offset statuses OK %0d BELOW_FLOOR %0d NO_SOLUTION %0d STUCK_HIGH %0d STUCK_LOW %0d",
        u_sb.ofs_status_count[0], u_sb.ofs_status_count[1], u_sb.ofs_status_count[2],
        u_sb.ofs_status_count[3], u_sb.ofs_status_count[4]);
    $display(
        "SUMMARY delay statuses OK %0d OVERRANGE %0d BUBBLE %0d INCOMPLETE %0d EARLY_FINISH %0d (%0d decoded by the bench)",
        u_sb.dly_status_count[0], u_sb.dly_status_count[1], u_sb.dly_status_count[2],
        u_sb.dly_status_count[3], u_sb.dly_status_count[4], u_sb.dly_checked);
    $display(
        "COVER fifo_full_edges %0d reset_in_search %0d reset_in_report %0d deferred_transfers %0d transfer_edge_writes %0d spare_rise %0d spare_clear %0d stopped_syncs %0d",
        u_cov.fifo_full_edges, u_cov.reset_in_search, u_cov.reset_in_report,
        u_trk.transfers_deferred, u_trk.transfer_edge_writes, u_sb.spare_rises, u_sb.spare_clears,
        u_trk.stopped_syncs);
  endfunction

  function automatic void finish_test(bit criteria_ok);
    report_common();
    if (criteria_ok && u_sb.mismatches == 0 && check_errors == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED: %s (criteria %0d, mismatches %0d, check errors %0d)", test_name,
               criteria_ok, u_sb.mismatches, check_errors);
      $fatal(1, "test %s failed", test_name);
    end
  endfunction

  // ------------------------------------------------------------- tests --
  // One file per area of the test plan
  `include "tests_search.svh"
  `include "tests_timing.svh"
  `include "tests_registers.svh"
  `include "tests_results.svh"
  `include "tests_delay.svh"
  `include "tests_recal.svh"

  // Test selection by name; false when the name is unknown
  task automatic run(string name, output bit known);
    known = 1'b1;
    case (name)
      "search_exact": test_search_exact();
      "search_noise": test_search_noise();
      "timing_soak": test_timing_soak();
      "sync_spacing": test_sync_spacing();
      "shadow": test_shadow();
      "results_throttled": test_results_throttled();
      "csr": test_csr();
      "corner_search": test_corner_search();
      "reset_mid_search": test_reset_mid_search();
      "delay_codes": test_delay_codes();
      "recal_drift": test_recal_drift();
      "fifo_pop_drop": test_fifo_pop_drop();
      "filter_settings": test_filter_settings();
      "ctrl_lane0_off": test_ctrl_lane0_off();
      "trim_pending_transfer": test_trim_pending_transfer();
      "reset_bank_free_run": test_reset_bank_free_run();
      default: known = 1'b0;
    endcase
  endtask

endmodule
