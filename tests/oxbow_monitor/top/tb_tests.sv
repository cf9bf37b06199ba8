// tb_tests: the top-level tests of the test plan (doc section 12) and
// their helpers. Each test task sets up the components, runs, and ends with a
// verdict from its pass criteria, the model comparison and the bench checks.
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

  // ------------------------------------------------ search (5.1 to 5.4) --
  typedef struct {
    real offset_uv;
    int  fault;
    int  status;
    int  beta;
    int  sign;
    int  setting;
  } corner_t;

  // Detector of 5.4 without noise, for an offset in microvolts
  function automatic bit spec_decide(real offset_uv, int fault, int trial, int sign,
                                     logic [2:0] sm);
    real seen;
    real sigma;
    if (fault == FAULT_STUCK_HIGH) return 1'b1;
    if (fault == FAULT_STUCK_LOW) return 1'b0;
    seen = offset_uv / lsb_uv(CFG) / (2.0 ** (real'(sm[0]) + 2.0 * real'(sm[1])));
    if (sm[2] ^ (fault == FAULT_CHOPPER && sm[1])) seen = -seen;
    sigma = sign ? -1.0 : 1.0;
    return (seen - sigma * real'(trial)) > 0.0;
  endfunction

  // The search of 5.1 and the outcome table of 5.3 with the reset floor and
  // SM table: {status, beta, sign, setting} in a corner_t
  function automatic corner_t spec_search(real offset_uv, int fault);
    corner_t result;
    bit every_one;
    bit every_zero;
    bit every_result_zero;
    int last_code;
    int code;
    int trial;
    bit decision;
    every_one = 1'b1;
    every_zero = 1'b1;
    every_result_zero = 1'b1;
    last_code = 0;
    result.offset_uv = offset_uv;
    result.fault = fault;
    for (int setting = 0; setting < int'(SM_SETTINGS); setting++) begin
      for (int sign = 0; sign < 2; sign++) begin
        code = 0;
        for (int bit_idx = int'(DAC_BITS) - 1; bit_idx >= 0; bit_idx--) begin
          trial = code | (1 << bit_idx);
          decision = spec_decide(offset_uv, fault, trial, sign, sm_pattern(SM_TABLE_RST, setting));
          every_one &= decision;
          every_zero &= !decision;
          if (decision != sign) code = trial;
        end
        if (code > 0 && code < int'(DAC_FULL)) begin
          result.status = (setting == 0 && code < int'(CFG.floor_code_rst)) ? OFS_BELOW_FLOOR :
              OFS_OK;
          result.beta = code;
          result.sign = sign;
          result.setting = setting;
          return result;
        end
        if (code != 0) every_result_zero = 1'b0;
        last_code = code;
      end
    end
    result.beta = last_code;
    result.sign = 1;
    result.setting = int'(SM_SETTINGS) - 1;
    if (every_result_zero) begin
      result.status = OFS_BELOW_FLOOR;
      result.beta = 0;
      result.sign = 0;
      result.setting = 0;
    end else if (every_one) result.status = OFS_STUCK_HIGH;
    else if (every_zero) result.status = OFS_STUCK_LOW;
    else result.status = OFS_NO_SOLUTION;
    return result;
  endfunction

  // ------------------------------------------------------------- tests --
  task automatic test_search_exact();
    int frames;
    bit all_hit;
    // At least 2,080 searches (130 frames of 16 channels at the defaults)
    frames = (2080 + int'(NUM_CH) - 1) / int'(NUM_CH);
    init_bench(longint'(frames + 3) * (FRAME_BUSY + 8) + 30_000);
    u_plant.plan_mode   = PLAN_UNIFORM;
    u_sb.ideal_check_on = 1'b1;
    plan_all(1);
    apply_reset(5);
    wait_frame(frames + 1);
    u_plant.plan_mode = PLAN_NONE;
    u_sink.drain(2000);
    all_hit = 1'b1;
    for (int set = 0; set < SM_SETTINGS; set++)
      for (int sgn = 0; sgn < 2; sgn++) begin
        $display("FIGURE found in setting %0d sign %0d: %0d", set, sgn, u_sb.found_count[set][sgn]);
        if (u_sb.found_count[set][sgn] == 0) all_hit = 1'b0;
      end
    $display("FIGURE searches checked against the ideal search: %0d (errors %0d)",
             u_sb.ideal_checked, u_sb.ideal_errors);
    finish_test(all_hit && u_sb.ideal_checked >= 2000 && u_sb.ideal_errors == 0);
  endtask

  task automatic test_search_noise();
    int  frames;
    real fraction;
    int  min_searches;
    min_searches = 10_000;
    frames = min_searches / int'(NUM_CH) + 1;
    // A shortened run (coverage) checks every search it makes instead
    if ($value$plusargs("frames=%d", frames)) min_searches = frames * NUM_CH;
    init_bench(longint'(frames + 3) * (FRAME_BUSY + 8) + 30_000);
    u_plant.plan_mode = PLAN_UNIFORM;
    u_sb.noise_on = 1'b1;
    oxm_plant_set_noise(0.5);
    plan_all(1);
    apply_reset(5);
    u_bus.csr_write(A_CTRL, 32'h0000_0021);  // ENABLE, FILTER = 2 (5 samples) from frame 1
    wait_frame(frames + 1);
    u_plant.plan_mode = PLAN_NONE;
    u_sink.drain(2000);
    fraction = (u_sb.noise_total > 0) ? real'(u_sb.noise_within) / real'(u_sb.noise_total) : 0.0;
    $display("FIGURE noisy searches %0d, within one code %0d, fraction %0.4f (limit 0.99)",
             u_sb.noise_total, u_sb.noise_within, fraction);
    finish_test(u_sb.noise_total >= min_searches && fraction >= 0.99);
  endtask

  task automatic test_timing_soak();
    longint slots_target;
    slots_target = 20_000;
    // A shortened run (+slots=N: coverage, other configurations) keeps every
    // check of the full one
    void'($value$plusargs("slots=%d", slots_target));
    init_bench(longint'(slots_target / NUM_CH + 10) * (FRAME_EST + 4000));
    u_plant.plan_mode = PLAN_UNIFORM;
    u_sync.sync_mode  = SYNC_SOAK;
    u_sink.sink_mode  = SINK_RANDOM;
    u_sink.sink_pct   = 60;
    plan_all(1);
    apply_reset(5);
    u_bus.rand_bus_en  = 1'b1;
    u_bus.rand_bus_pct = 5;
    while (u_strobe.strobes_checked < slots_target) begin
      wait_cycles(50_000);
      u_sink.sink_pct = rnd_range(20, 100);
      u_bus.rand_bus_pct = rnd_range(1, 20);
    end
    u_bus.rand_bus_en = 1'b0;
    wait_cycles(4);
    u_sink.drain(3000);
    $display(
        "FIGURE slots %0d strobes checked, largest variation %0d cycles; bus %0d reads %0d writes",
        u_strobe.strobes_checked, u_strobe.max_variation, u_bus.rand_reads, u_bus.rand_writes);
    finish_test(
        u_strobe.strobes_checked >= slots_target && u_strobe.max_variation == 0 &&
                u_trk.trk_missing > 0 && u_trk.trk_early_syncs > 0 && u_trk.trk_deadline_syncs > 0);
  endtask

  // Offset channel masks observed per frame
  logic [NUM_CH-1:0] frame_ofs_seen[int];

  function automatic void tally_frames();
    foreach (u_sb.rec_q[idx]) begin
      if (u_sb.rec_q[idx].rec.kind == KIND_OFFSET) begin
        if (!frame_ofs_seen.exists(int'(u_sb.rec_q[idx].rec.frame)))
          frame_ofs_seen[int'(u_sb.rec_q[idx].rec.frame)] = '0;
        frame_ofs_seen[int'(u_sb.rec_q[idx].rec.frame)][u_sb.rec_q[idx].rec.channel] = 1'b1;
      end
    end
  endfunction

  // Shadow transfers of 9.2 (written for 16 channels: channels 10 to 14)
  task automatic test_shadow();
    logic [31:0] data;
    logic [NUM_CH-1:0] expected[int];
    longint sync_edge;
    bit ok;
    init_bench(16 * 25_000 + 60_000);
    apply_reset(5);
    // Frame 1: a write in the frame changes only the shadow bank
    wait_frame(1);
    wait_edge(u_trk.trk_ref + MID_FRAME);
    u_bus.csr_write(A_CH_EN, 32'hFFFF_FBFF);  // channel 10 offset off
    u_bus.expect_read(A_CH_EN, 32'hFFFF_FBFF & mask_ch_en(CFG), "CH_EN reads the shadow");
    // Frame 2: HOLD defers the transfer of a new write
    wait_frame(2);
    wait_edge(u_trk.trk_ref + MID_FRAME);
    u_bus.csr_write(A_CTRL, 32'h0000_0003);  // ENABLE, HOLD
    u_bus.csr_write(A_CH_EN, 32'hFFFF_F7FF);  // channel 11 off, 10 back on
    wait_frame(4);
    wait_edge(u_trk.trk_ref + MID_FRAME);
    u_bus.csr_write(A_CTRL, 32'h0000_0001);  // HOLD off: acts at frame 5
    // Frame 6: a write at the transfer edge t = 3 acts one frame later
    wait_frame(5);
    wait_edge(u_trk.trk_ref + FRAME_BUSY - 100);
    if (u_sync.sync_q.size() == 0) tb_error("no sync scheduled for frame 6");
    sync_edge = u_sync.sync_q[0].edge_no;
    u_bus.csr_write_at(A_CH_EN, 32'hFFFF_EFFF, 4'hF, sync_edge + T_FRAME_START);  // channel 12 off
    // Frame 8: a write at t = 2 acts in the frame starting now
    wait_frame(7);
    wait_edge(u_trk.trk_ref + FRAME_BUSY - 100);
    sync_edge = u_sync.sync_q[0].edge_no;
    u_bus.csr_write_at(A_CH_EN, 32'hFFFF_DFFF, 4'hF, sync_edge + SYNC_LAT);  // channel 13 off
    // Frame 9: ENABLE = 0 ends in STOPPED, where writes reach the active bank at once
    wait_frame(9);
    wait_edge(u_trk.trk_ref + MID_FRAME);
    u_bus.csr_write(A_CTRL, 32'h0000_0000);
    wait_edge(u_trk.trk_ref + FRAME_BUSY + 100);
    u_bus.expect_read(A_LIVE, 32'h0000_0004, "LIVE reads STOPPED");
    u_bus.csr_write(A_CH_EN, 32'hFFFF_BFFF);  // channel 14 off
    wait_cycles(50);
    u_bus.csr_write(A_CTRL, 32'h0000_0001);
    wait_frame(10);
    u_bus.expect_read(A_FRAME_NUM, 32'd10, "FRAME_NUM continues after STOPPED");
    wait_frame(11);
    wait_edge(u_trk.trk_ref + FRAME_BUSY);
    u_sink.drain(2000);
    expected[1]  = NUM_CH'(16'hFFFF);
    expected[2]  = NUM_CH'(16'hFBFF);
    expected[3]  = NUM_CH'(16'hFBFF);
    expected[4]  = NUM_CH'(16'hFBFF);
    expected[5]  = NUM_CH'(16'hF7FF);
    expected[6]  = NUM_CH'(16'hF7FF);
    expected[7]  = NUM_CH'(16'hEFFF);
    expected[8]  = NUM_CH'(16'hDFFF);
    expected[9]  = NUM_CH'(16'hDFFF);
    expected[10] = NUM_CH'(16'hBFFF);
    expected[11] = NUM_CH'(16'hBFFF);
    tally_frames();
    ok = 1'b1;
    foreach (expected[frame]) begin
      if (!frame_ofs_seen.exists(frame)) frame_ofs_seen[frame] = '0;
      $display("FIGURE frame %0d offset channels 0x%04h expected 0x%04h", frame,
               frame_ofs_seen[frame], expected[frame]);
      if (frame_ofs_seen[frame] != expected[frame]) ok = 1'b0;
    end
    $display("FIGURE deferred transfers %0d, writes at the transfer edge_no %0d",
             u_trk.transfers_deferred, u_trk.transfer_edge_writes);
    finish_test(ok && u_trk.transfers_deferred >= 2 && u_trk.transfer_edge_writes >= 1);
  endtask

  task automatic test_results_throttled();
    logic [31:0] drop_cnt;
    logic [31:0] status;
    int expected_drops;
    int pushed;
    int fill_frames;
    int shift;
    // Frames with the sink stalled: enough to fill the FIFO and drop
    fill_frames = (int'(FIFO_DEPTH) + 2 * int'(NUM_CH) - 1) / (2 * int'(NUM_CH)) + 1;
    shift = fill_frames - 2;
    init_bench(longint'(12 + shift) * FRAME_EST + 60_000);
    u_plant.plan_mode = PLAN_UNIFORM;
    plan_all(1);
    apply_reset(5);
    wait_frame(1);
    u_sink.sink_mode = SINK_NEVER;  // the FIFO fills, the next pushes drop
    wait_frame(1 + fill_frames);
    u_sink.sink_mode = SINK_ALWAYS;
    // Drain for 3,000 cycles, or less where that would run past the frame
    // waited for next
    wait_cycles((3000 < 2 * FRAME_BUSY) ? 3000 : frame_scaled(3000));
    u_sink.sink_mode = SINK_RANDOM;
    u_sink.sink_pct  = 3;
    wait_frame(5 + shift);
    // About 2.4 windows of sink_on beats per frame: the accepts fall short of
    // the pushes by more than a third of the FIFO, so that three throttled
    // frames overflow it (8 beats at the defaults)
    u_sink.sink_mode = SINK_THROTTLED;
    u_sink.sink_on   = (6 * int'(NUM_CH) - int'(FIFO_DEPTH)) * 5 / 36;
    u_sink.sink_off  = frame_scaled(9000);
    // Fewer pushes than one beat per window: one beat per longer window, the
    // same shortfall of FIFO_DEPTH / 3 records a frame
    if (u_sink.sink_on < 1) begin
      u_sink.sink_on = 1;
      u_sink.sink_off = (6 * int'(NUM_CH) > int'(FIFO_DEPTH)) ?
          int'(FRAME_BUSY) * 3 / (6 * int'(NUM_CH) - int'(FIFO_DEPTH)) - 1 : int'(FRAME_BUSY) * 4;
    end
    wait_frame(8 + shift);
    u_sink.sink_mode = SINK_NEVER;
    wait_frame(9 + shift);
    wait_edge(u_trk.trk_ref + FRAME_BUSY - 50);
    u_sink.sink_mode = SINK_THROTTLED;
    u_sink.sink_on   = 3;
    u_sink.sink_off  = frame_scaled(200);
    wait_frame(10 + shift);
    wait_edge(u_trk.trk_ref + FRAME_BUSY);
    u_plant.plan_mode = PLAN_NONE;
    u_sink.drain(5000);
    // Every push not accepted after the drain was dropped
    pushed = u_sb.records_accepted + u_sb.exp_push_q.size() + u_sb.drops_seen;
    expected_drops = u_sb.drops_seen + u_sb.exp_push_q.size();
    u_bus.csr_read(A_DROP_CNT, drop_cnt);
    u_bus.csr_read(A_STATUS, status);
    $display("FIGURE pushes %0d, accepted %0d, drops %0d, flagged records %0d, DROP_CNT %0d",
             pushed, u_sb.records_accepted, expected_drops, u_sb.flagged_seen, drop_cnt);
    if (drop_cnt != 32'(expected_drops))
      tb_error($sformatf(
               "DROP_CNT %0d, records missing from the stream %0d", drop_cnt, expected_drops));
    if (!status[ST_DROP]) tb_error("STATUS.DROP not set after drops");
    u_bus.csr_write(A_DROP_CNT, 32'h0);
    u_bus.expect_read(A_DROP_CNT, 32'h0, "DROP_CNT cleared by any write");
    finish_test(expected_drops > 0 && u_sb.flagged_seen == u_sb.gaps_seen && u_sb.gaps_seen >= 3);
  endtask

  // Register map of 9.3 (written for at least 6 channels: 0, 3, 4 and 5)
  task automatic test_csr();
    logic [31:0] data;
    longint edge_no;
    longint clear_edge;
    logic [31:0] trim_mask;
    trim_mask = mask_trim_value(CFG);
    init_bench(12 * 25_000 + 100_000);
    u_sync.sync_mode = SYNC_MANUAL;
    apply_reset(5);
    // Reset values of every register
    u_bus.expect_read(A_ID, EXP_ID, "ID");
    u_bus.expect_read(A_PARAM0, exp_param0(CFG), "PARAM0");
    u_bus.expect_read(A_PARAM1, exp_param1(CFG), "PARAM1");
    u_bus.expect_read(A_PARAM2, exp_param2(CFG), "PARAM2");
    u_bus.expect_read(A_PARAM3, exp_param3(CFG), "PARAM3");
    u_bus.expect_read(A_CTRL, EXP_CTRL_RST, "CTRL reset");
    u_bus.expect_read(A_FRAME_PERIOD, FRAME_PERIOD_RST, "FRAME_PERIOD reset");
    u_bus.expect_read(A_CH_EN, exp_ch_en_rst(CFG), "CH_EN reset");
    u_bus.expect_read(A_RECAL_EN, EXP_RECAL_EN_RST, "RECAL_EN reset");
    u_bus.expect_read(A_TRIM_LIMIT, CFG.trim_limit_rst, "TRIM_LIMIT reset");
    u_bus.expect_read(A_DM_TIMEOUT, DM_TIMEOUT_MAX, "DM_TIMEOUT reset");
    u_bus.expect_read(A_FLOOR_CODE, CFG.floor_code_rst, "FLOOR_CODE reset");
    u_bus.expect_read(A_SM_TABLE, exp_sm_table_rst(CFG), "SM_TABLE reset");
    u_bus.expect_read(A_STATUS, 32'h0, "STATUS reset");
    u_bus.expect_read(A_IRQ_EN, 32'h0, "IRQ_EN reset");
    u_bus.expect_read(A_LIVE, 32'h0, "LIVE reset (waiting)");
    u_bus.expect_read(A_FRAME_NUM, 32'h0, "FRAME_NUM reset");
    u_bus.expect_read(A_DROP_CNT, 32'h0, "DROP_CNT reset");
    u_bus.expect_read(A_SPARE, 32'h0, "SPARE reset");
    for (int ch = 0; ch < NUM_CH; ch++)
      u_bus.expect_read(A_TRIM0 + CSR_AW'(ch), 32'h0, "TRIM reset");
    // Unmapped addresses read zero, before and after writes to them
    for (int addr = 0; addr < 64; addr++) begin
      if (addr == A_PARAM3) continue;
      if ((addr > A_SPARE && addr < A_TRIM0) || addr >= A_TRIM0 + NUM_CH) begin
        u_bus.expect_read(CSR_AW'(addr), 32'h0, "unmapped");
        u_bus.csr_write(CSR_AW'(addr), 32'hFFFF_FFFF);
        u_bus.expect_read(CSR_AW'(addr), 32'h0, "unmapped after write");
      end
    end
    // Read-only registers ignore writes
    u_bus.csr_write(A_ID, 32'h0);
    u_bus.csr_write(A_PARAM0, 32'h0);
    u_bus.csr_write(A_PARAM1, 32'h0);
    u_bus.csr_write(A_PARAM2, 32'h0);
    u_bus.csr_write(A_PARAM3, 32'h0);
    u_bus.csr_write(A_LIVE, 32'hFFFF_FFFF);
    u_bus.csr_write(A_FRAME_NUM, 32'hFFFF_FFFF);
    u_bus.expect_read(A_ID, EXP_ID, "ID after write");
    u_bus.expect_read(A_PARAM0, exp_param0(CFG), "PARAM0 after write");
    u_bus.expect_read(A_PARAM1, exp_param1(CFG), "PARAM1 after write");
    u_bus.expect_read(A_PARAM2, exp_param2(CFG), "PARAM2 after write");
    u_bus.expect_read(A_PARAM3, exp_param3(CFG), "PARAM3 after write");
    u_bus.expect_read(A_LIVE, 32'h0, "LIVE after write");
    u_bus.expect_read(A_FRAME_NUM, 32'h0, "FRAME_NUM after write");
    // Field masks: all ones written, only existing bits read back
    u_bus.csr_write(A_RECAL_EN, 32'hFFFF_FFFF);
    u_bus.expect_read(A_RECAL_EN, ch_mask(CFG), "RECAL_EN bits");
    u_bus.csr_write(A_TRIM_LIMIT, 32'hFFFF_FFFF);
    u_bus.expect_read(A_TRIM_LIMIT, DAC_FULL, "TRIM_LIMIT bits");
    u_bus.csr_write(A_FLOOR_CODE, 32'hFFFF_FFFF);
    u_bus.expect_read(A_FLOOR_CODE, DAC_FULL, "FLOOR_CODE bits");
    u_bus.csr_write(A_SM_TABLE, 32'hFFFF_FFFF);
    u_bus.expect_read(A_SM_TABLE, mask_sm_table(CFG), "SM_TABLE bits (4m+3 reads 0)");
    u_bus.csr_write(A_IRQ_EN, 32'hFFFF_FFFF);
    u_bus.expect_read(A_IRQ_EN, MASK_IRQ_EN, "IRQ_EN bits");
    u_bus.csr_write(A_IRQ_EN, 32'h0);
    // Byteenable: each lane written only when enabled
    u_bus.csr_write(A_CH_EN, 32'h1234_5678, 4'b0101);
    u_bus.expect_read(A_CH_EN, 32'hFF34_FF78 & mask_ch_en(CFG), "CH_EN lanes 0 and 2");
    u_bus.csr_write(A_CH_EN, 32'hA5A5_A5A5, 4'b1000);
    u_bus.expect_read(A_CH_EN, 32'hA534_FF78 & mask_ch_en(CFG), "CH_EN lane 3");
    u_bus.csr_write(A_CH_EN, 32'hFFFF_FFFF, 4'b0000);
    u_bus.expect_read(A_CH_EN, 32'hA534_FF78 & mask_ch_en(CFG), "CH_EN no lanes");
    u_bus.csr_write(A_FRAME_PERIOD, 32'h00AB_CDEF, 4'b0010);
    u_bus.expect_read(A_FRAME_PERIOD, (FRAME_PERIOD_RST & 32'hFFFF_00FF) | 32'h0000_CD00,
                      "FRAME_PERIOD lane 1");
    u_bus.csr_write(A_TRIM_LIMIT, 32'h0000_0155, 4'b0001);
    u_bus.expect_read(A_TRIM_LIMIT, ((DAC_FULL & ~32'hFF) | 32'h55) & DAC_FULL,
                      "TRIM_LIMIT lane 0");
    // Restore the measurement registers for the frames that follow
    u_bus.csr_write(A_CH_EN, 32'hFFFF_FFFF);
    u_bus.csr_write(A_FRAME_PERIOD, FRAME_PERIOD_RST);
    u_bus.csr_write(A_TRIM_LIMIT, 32'd1);
    u_bus.csr_write(A_RECAL_EN, 32'h0000_0001);
    u_bus.csr_write(A_FLOOR_CODE, CFG.floor_code_rst);
    u_bus.csr_write(A_SM_TABLE, exp_sm_table_rst(CFG));
    // Trim preload: pending until the next transfer
    u_bus.csr_write(A_TRIM0 + 3, 32'h0000_05A5);
    u_bus.expect_read(A_TRIM0 + 3, 32'h8000_0000, "TRIM[3] pending, trim_o still 0");
    u_bus.csr_write(A_TRIM0 + 4, 32'h0000_07FF, 4'b0001);
    u_bus.expect_read(A_TRIM0 + 4, 32'h8000_0000, "TRIM[4] pending after a lane-0 write");
    u_bus.csr_write(A_CTRL, 32'h0000_0011);  // FILTER = 1 from the next transfer
    u_bus.expect_read(A_CTRL, 32'h0000_0011, "CTRL FILTER");
    // Interrupt and W1C with SYNC_EARLY: first sync at a known edge
    u_bus.csr_write(A_IRQ_EN, 32'h1 << ST_SYNC_EARLY);
    oxm_plant_set_offset(0, 1000.0);  // ch 0: beta 99 >= TRIM_LIMIT 1 raises a spare request
    u_plant.set_fault(5, FAULT_STUCK_HIGH);
    edge_no = cycle + 20;
    u_sync.sync_schedule(edge_no, 2);
    wait_edge(edge_no + T_FRAME_START);
    u_bus.expect_read(A_TRIM0 + 3, 32'h0000_05A5 & trim_mask, "TRIM[3] loaded at frame start");
    u_bus.expect_read(A_TRIM0 + 4, 32'h0000_00FF & trim_mask, "TRIM[4] lane-0 preload loaded");
    u_bus.expect_read(A_FRAME_NUM, 32'd1, "FRAME_NUM frame 1");
    u_bus.expect_read(A_LIVE, 32'h0000_0001, "LIVE RUNNING");
    // An early sync: STATUS bit 0 at t_s + 2 (a read there sees the old
    // value), irq_o one edge later
    edge_no = u_trk.trk_ref + 2000;
    u_sync.sync_schedule(edge_no, 3);
    u_bus.csr_read_at(A_STATUS, data, edge_no + SYNC_LAT);
    if (data[ST_SYNC_EARLY]) tb_error("STATUS read at the event edge_no already shows SYNC_EARLY");
    u_bus.csr_read(A_STATUS, data);
    if (!data[ST_SYNC_EARLY]) tb_error("SYNC_EARLY not set after an early sync");
    if (u_bus.irq_rise_edge != edge_no + SYNC_LAT + 1)
      tb_error(
          $sformatf(
          "irq_o rose at edge_no %0d, expected %0d", u_bus.irq_rise_edge, edge_no + SYNC_LAT + 1));
    u_bus.csr_write(A_STATUS, 32'h0000_0001, 4'b0000);
    u_bus.csr_read(A_STATUS, data);
    if (!data[ST_SYNC_EARLY]) tb_error("W1C with no lanes cleared SYNC_EARLY");
    u_bus.csr_write(A_STATUS, 32'h0000_0001);
    clear_edge = cycle;
    wait_cycles(2);
    if (u_bus.irq_fall_edge != clear_edge + 1)
      tb_error($sformatf(
               "irq_o fell at edge_no %0d, expected %0d", u_bus.irq_fall_edge, clear_edge + 1));
    u_bus.csr_read(A_STATUS, data);
    if (data[ST_SYNC_EARLY]) tb_error("SYNC_EARLY not cleared by W1C");
    u_bus.csr_write(A_IRQ_EN, 32'h0000_001F);
    // ERROR (stuck channel 5) and SPARE (channel 0) within frame 1
    wait_edge(slot_edge(5, C_PUSH_OFS) + 2);
    u_bus.csr_read(A_STATUS, data);
    if (!data[ST_ERROR]) tb_error("STATUS.ERROR not set after a stuck-high record");
    u_bus.csr_read(A_SPARE, data);
    if (data != 32'h1) tb_error($sformatf("SPARE reads 0x%0h, expected channel 0", data));
    if (!data[0] || !dif.spare_req_o[0]) tb_error("spare_req_o[0] not raised");
    u_bus.csr_write(A_SPARE, 32'h0000_0001);
    if (dif.spare_req_o[0]) tb_error("spare_req_o[0] not cleared at the W1C edge_no");
    u_bus.csr_write(A_STATUS, 32'h0000_001F);
    // SYNC_MISSING: no sync, the deadline P starts a free-running frame
    wait_frame(2);
    u_bus.csr_read(A_STATUS, data);
    if (!data[ST_SYNC_MISSING]) tb_error("SYNC_MISSING not set by a free-running frame");
    u_bus.csr_read(A_LIVE, data);
    if (data != 32'h3) tb_error($sformatf("LIVE 0x%0h, expected RUNNING and FREE_RUN", data));
    // DROP with a stalled sink; DROP_CNT cleared by any write
    u_sink.sink_mode = SINK_NEVER;
    wait_frame(3);
    u_sync.sync_schedule(u_trk.trk_ref + u_trk.trk_period - 10, 2);  // frame 4 from a sync
    wait_frame(4);
    u_bus.csr_read(A_DROP_CNT, data);
    if (data == 0) tb_error("DROP_CNT zero after a stalled frame");
    u_bus.csr_read(A_STATUS, data);
    if (!data[ST_DROP]) tb_error("STATUS.DROP not set");
    u_bus.csr_read(A_LIVE, data);
    if (data != 32'h1) tb_error($sformatf("LIVE 0x%0h, expected RUNNING only", data));
    u_bus.csr_write(A_DROP_CNT, 32'h0000_0000, 4'b0001);
    u_bus.expect_read(A_DROP_CNT, 32'h0, "DROP_CNT cleared by a write of zero (WC)");
    u_sink.sink_mode = SINK_ALWAYS;
    u_bus.csr_write(A_STATUS, 32'h0000_001F);
    u_bus.csr_write(A_IRQ_EN, 32'h0);
    wait_cycles(2);
    if (dif.irq_o) tb_error("irq_o high with IRQ_EN clear");
    // STOPPED: clearing ENABLE ends at the busy window
    u_bus.csr_write(A_CTRL, 32'h0000_0000);
    wait_edge(u_trk.trk_ref + FRAME_BUSY + SYNC_LAT + 10);
    u_bus.expect_read(A_LIVE, 32'h0000_0004, "LIVE STOPPED");
    u_bus.csr_write(A_CTRL, 32'h0000_0001);
    // frame_sched samples the new ENABLE at the edge after the write edge,
    // where STOPPED falls; a read sampled there still sees it set.
    u_bus.expect_read(A_LIVE, 32'h0000_0004, "LIVE at the edge that leaves STOPPED");
    u_bus.expect_read(A_LIVE, 32'h0000_0000, "LIVE waiting after STOPPED");
    wait_cycles(10);
    u_sink.drain(3000);
    finish_test(1'b1);
  endtask

  // Corners of 5.3 and 5.4, in setting-0 LSB from the configuration: F is the
  // full code, the last setting sees the offset at 1/2^(SM_SETTINGS-1)
  localparam int NUM_CORNERS = 16;

  function automatic bit same_corner(corner_t left, corner_t right);
    return left.offset_uv == right.offset_uv && left.fault == right.fault &&
        left.status == right.status && left.beta == right.beta && left.sign == right.sign &&
        left.setting == right.setting;
  endfunction

  task automatic test_corner_search();
    corner_t corners[NUM_CORNERS];
    corner_t hand[NUM_CORNERS];
    corner_t spec;
    real x_lsb[NUM_CORNERS];
    int fault[NUM_CORNERS];
    record_t rec;
    int seen[NUM_CORNERS];
    int rounds;
    int idx;
    bit ok;
    real full;
    real full_last;
    real floor_code;
    real lsb;
    full = real'(DAC_FULL);
    full_last = real'(full_max_lsb(CFG));
    floor_code = real'(CFG.floor_code_rst);
    lsb = lsb_uv(CFG);
    x_lsb[0] = 10.0;  // under the floor
    x_lsb[1] = 0.5;  // under one LSB, both signs
    x_lsb[2] = -0.5;
    x_lsb[3] = full + 0.5;  // full code of setting 0: found in setting 1
    x_lsb[4] = -(full + 0.5);
    x_lsb[5] = real'((DAC_FULL + 1) << (SM_SETTINGS - 1)) + 8.0;  // beyond every setting
    x_lsb[6] = -x_lsb[5];
    x_lsb[7] = full_last + 1.0;  // just beyond the last setting's full code
    x_lsb[8] = full_last;  // at the last setting's full code
    x_lsb[9] = 9000.0 * full_last / 8184.0;  // chopper fault: 90 mV at the defaults
    x_lsb[10] = 100.0;  // comparator stuck high
    x_lsb[11] = 100.0;  // comparator stuck low
    x_lsb[12] = -10.0;
    x_lsb[13] = floor_code;  // at the floor: code floor - 1
    x_lsb[14] = floor_code + 0.1;  // a tenth above: code floor
    x_lsb[15] = full;  // full code of setting 0 minus one
    for (int corner = 0; corner < NUM_CORNERS; corner++) fault[corner] = FAULT_NONE;
    fault[9]  = FAULT_CHOPPER;
    fault[10] = FAULT_STUCK_HIGH;
    fault[11] = FAULT_STUCK_LOW;
    // In microvolts, as the plant takes them (corner 14 is 201.0 uV exactly at the defaults)
    for (int corner = 0; corner < NUM_CORNERS; corner++) begin
      corners[corner] = spec_search((corner == 14) ? floor_code * lsb + lsb / 10.0 :
                                    x_lsb[corner] * lsb, fault[corner]);
    end
    // Expected values worked out by hand from 5.1, 5.3 and 5.4 at the default
    // configuration (setting m sees 1/2^m); the spec search must agree
    hand[0]  = '{100.0, FAULT_NONE, OFS_BELOW_FLOOR, 9, 0, 0};
    hand[1]  = '{5.0, FAULT_NONE, OFS_BELOW_FLOOR, 0, 0, 0};
    hand[2]  = '{-5.0, FAULT_NONE, OFS_BELOW_FLOOR, 0, 0, 0};
    hand[3]  = '{10_235.0, FAULT_NONE, OFS_OK, 511, 0, 1};
    hand[4]  = '{-10_235.0, FAULT_NONE, OFS_OK, 511, 1, 1};
    hand[5]  = '{82_000.0, FAULT_NONE, OFS_STUCK_HIGH, 0, 1, 3};
    hand[6]  = '{-82_000.0, FAULT_NONE, OFS_STUCK_LOW, 1023, 1, 3};
    hand[7]  = '{81_850.0, FAULT_NONE, OFS_STUCK_HIGH, 0, 1, 3};
    hand[8]  = '{81_840.0, FAULT_NONE, OFS_OK, 1022, 0, 3};
    hand[9]  = '{90_000.0, FAULT_CHOPPER, OFS_NO_SOLUTION, 1023, 1, 3};
    hand[10] = '{1000.0, FAULT_STUCK_HIGH, OFS_STUCK_HIGH, 0, 1, 3};
    hand[11] = '{1000.0, FAULT_STUCK_LOW, OFS_STUCK_LOW, 1023, 1, 3};
    hand[12] = '{-100.0, FAULT_NONE, OFS_BELOW_FLOOR, 10, 1, 0};
    hand[13] = '{200.0, FAULT_NONE, OFS_BELOW_FLOOR, 19, 0, 0};
    hand[14] = '{201.0, FAULT_NONE, OFS_OK, 20, 0, 0};
    hand[15] = '{10_230.0, FAULT_NONE, OFS_OK, 1022, 0, 0};
    if (CFG == CFG_DEFAULT) begin
      for (int corner = 0; corner < NUM_CORNERS; corner++) begin
        if (!same_corner(corners[corner], hand[corner]))
          tb_error($sformatf("corner %0d: the spec search and the hand-worked values differ", corner
                   ));
      end
    end
    // Channel c of round r holds corner r x NUM_CH + c for two frames
    rounds = (NUM_CORNERS + int'(NUM_CH) - 1) / int'(NUM_CH);
    init_bench(longint'(2 * rounds + 2) * FRAME_EST + 30_000);
    u_sb.ideal_check_on = 1'b1;
    for (int corner = 0; corner < NUM_CORNERS; corner++) begin
      u_plant.corner_uv.push_back(corners[corner].offset_uv);
      u_plant.corner_fault.push_back(corners[corner].fault);
      seen[corner] = 0;
    end
    u_plant.plan_mode = PLAN_CORNERS;
    plan_all(1);
    apply_reset(5);
    wait_frame(2 * rounds);
    wait_edge(u_trk.trk_ref + FRAME_BUSY);
    u_sink.drain(2000);
    ok = 1'b1;
    foreach (u_sb.rec_q[rec_idx]) begin
      rec = u_sb.rec_q[rec_idx].rec;
      if (rec.kind != KIND_OFFSET) continue;
      idx = ((int'(rec.frame) - 1) / 2) * int'(NUM_CH) + int'(rec.channel);
      if (idx >= NUM_CORNERS) continue;
      seen[idx]++;
      if (int'(rec.status) != corners[idx].status || int'(rec.beta) != corners[idx].beta ||
          int'(rec.sign) != corners[idx].sign || int'(rec.setting) != corners[idx].setting) begin
        ok = 1'b0;
        tb_error($sformatf(
                 "corner ch %0d %0.1f uV: %s beta %0d S %0d set %0d, spec gives %s beta %0d S %0d set %0d",
                 idx,
                 corners[idx].offset_uv,
                 ofs_status_name(
                     int'(rec.status)
                 ),
                 rec.beta,
                 rec.sign,
                 rec.setting,
                 ofs_status_name(
                     corners[idx].status
                 ),
                 corners[idx].beta,
                 corners[idx].sign,
                 corners[idx].setting
                 ));
      end
    end
    for (int corner = 0; corner < NUM_CORNERS; corner++) begin
      $display("FIGURE corner ch %0d %0.1f uV fault %0d: %0d records, expected %s", corner,
               corners[corner].offset_uv, corners[corner].fault, seen[corner], ofs_status_name(
               corners[corner].status));
      if (seen[corner] != 2) ok = 1'b0;
    end
    finish_test(
        ok && u_strobe.strobes_checked == 2 * rounds * NUM_CH && u_strobe.max_variation == 0);
  endtask

  task automatic test_reset_mid_search();
    int first_frame  [3];
    int first_channel[3];
    int search_slot;
    int report_slot;
    int search_step;
    bit ok;
    search_slot = (NUM_CH > 5) ? 5 : int'(NUM_CH) - 1;
    report_slot = (NUM_CH > 9) ? 9 : int'(NUM_CH) - 1;
    search_step = (STEPS / 2 > 37) ? 37 : int'(STEPS) / 2;
    init_bench(10 * (FRAME_EST + 3000) + 60_000);
    u_plant.plan_mode = PLAN_UNIFORM;
    plan_all(1);
    apply_reset(5);
    u_bus.csr_write(A_RECAL_EN, 32'h0000_FFFF);  // trims move, and must reset
    wait_frame(2);
    // Reset in the middle of a slot's search
    wait_edge(slot_edge(search_slot, C_FIRST_STEP + search_step * STEP_CYC + 5));
    apply_reset(7);
    u_bus.expect_read(A_FRAME_NUM, 32'h0, "FRAME_NUM after reset");
    wait_frame(2);
    // Reset in a slot's report phase, after the result and before the push
    wait_edge(slot_edge(report_slot, C_PUSH_OFS - 1));
    apply_reset(3);
    wait_frame(2);
    wait_edge(u_trk.trk_ref + FRAME_BUSY);
    u_plant.plan_mode = PLAN_NONE;
    u_sink.drain(2000);
    for (int ep = 0; ep < 3; ep++) first_frame[ep] = -1;
    foreach (u_sb.rec_q[idx]) begin
      int ep;
      ep = u_sb.rec_q[idx].epoch;
      if (ep >= 0 && ep < 3 && first_frame[ep] < 0) begin
        first_frame[ep]   = int'(u_sb.rec_q[idx].rec.frame);
        first_channel[ep] = int'(u_sb.rec_q[idx].rec.channel);
      end
    end
    ok = 1'b1;
    for (int ep = 0; ep < 3; ep++) begin
      $display("FIGURE after reset %0d: first record frame %0d channel %0d", ep + 1,
               first_frame[ep], first_channel[ep]);
      if (first_frame[ep] != 1 || first_channel[ep] != 0) ok = 1'b0;
    end
    $display("FIGURE reset-safe checks %0d, resets in search %0d, in report %0d",
             u_strobe.safe_checks, u_cov.reset_in_search, u_cov.reset_in_report);
    finish_test(
        ok && u_cov.reset_in_search == 1 && u_cov.reset_in_report == 1 && u_strobe.safe_checks > 8);
  endtask

  // All 2^TDC_TAPS codes up to 14 taps, one per channel and frame; at 15
  // taps (32,768 codes) a sample of 2,048 drawn from the seed, plus zero,
  // all ones and every thermometer code. Then the specials: never finishing, finish high
  // at the enable, finish just within and just after a short DM_TIMEOUT, the
  // earliest finish with all taps set, and DM_TIMEOUT above its clamp.
  localparam int FULL_CODE_LIMIT = 1 << 14;
  localparam int CODE_SAMPLE = 2048;

  task automatic test_delay_codes();
    bit code_listed[int];
    bit code_seen[int];
    int codes_total;
    int codes_expected;
    int special_frame;
    int timeout_first;
    int timeout_last;
    int short_timeout;
    int thermo_part;
    int early_next_finish;
    int chk_frame[7];
    int chk_ch[7];
    int chk_status[7];
    string chk_what[7];
    bit ok;
    short_timeout = (200 < int'(DM_TIMEOUT_MAX) / 2) ? 200 : int'(DM_TIMEOUT_MAX) / 2;
    thermo_part = (1 << (TDC_TAPS - 2)) - 1;  // 0x3F at 8 taps: OK, not overrange
    early_next_finish = (500 < int'(DM_TIMEOUT_MAX - SYNC_LAT)) ? 500 :
        int'(DM_TIMEOUT_MAX - SYNC_LAT);
    // The budget follows from the code list, set below before time moves on
    init_bench(FAR_EDGE);
    // The list of codes, in frame and channel order
    if ((1 << TDC_TAPS) <= FULL_CODE_LIMIT) begin
      // 37 is odd, so i x 37 runs through every code once
      for (int code_idx = 0; code_idx < (1 << TDC_TAPS); code_idx++)
      u_plant.dly_codes.push_back((code_idx * 37) & int'(TDC_FULL));
    end else begin
      for (int code_idx = 0; code_idx < CODE_SAMPLE; code_idx++)
      u_plant.dly_codes.push_back(int'(rnd32()) & int'(TDC_FULL));
      for (int taps = 0; taps <= TDC_TAPS; taps++) u_plant.dly_codes.push_back((1 << taps) - 1);
      $display(
          "FIGURE code sample: %0d random codes of %0d (seed %0d), zero, all ones, thermometers",
          CODE_SAMPLE, 1 << TDC_TAPS, seed);
    end
    foreach (u_plant.dly_codes[code_idx]) code_listed[u_plant.dly_codes[code_idx]] = 1'b1;
    codes_expected = code_listed.num();
    u_plant.dly_code_frames = (u_plant.dly_codes.size() + int'(NUM_CH) - 1) / int'(NUM_CH);
    special_frame = u_plant.dly_code_frames + 1;
    // Five specials: the default layout with five channels or more, else one
    // frame each on channel 0 (the two timeout cases in consecutive frames);
    // the two clamp cases (5, 6) follow the timeout frames, set below
    if (NUM_CH >= 5) begin
      chk_frame = '{
          special_frame,
          special_frame,
          special_frame + 1,
          special_frame + 1,
          special_frame + 1,
          0,
          0
      };
      chk_ch = '{0, 1, 2, 3, 4, 0, 0};
    end else begin
      chk_frame = '{
          special_frame,
          special_frame + 1,
          special_frame + 4,
          special_frame + 2,
          special_frame + 3,
          0,
          0
      };
      chk_ch = '{0, 0, 0, 0, 0, 0, 0};
    end
    chk_status = '{
        DLY_INCOMPLETE,
        DLY_EARLY_FINISH,
        DLY_OK,
        DLY_INCOMPLETE,
        DLY_OVERRANGE,
        DLY_OK,
        DLY_INCOMPLETE
    };
    chk_what = '{
        "never-finishing channel not INCOMPLETE",
        "early-finish channel not EARLY_FINISH",
        "finish just within DM_TIMEOUT not captured",
        "finish just after DM_TIMEOUT not INCOMPLETE",
        "earliest finish with all taps not OVERRANGE",
        "finish at DM_TIMEOUT_MAX under a larger DM_TIMEOUT not captured",
        "finish after DM_TIMEOUT_MAX under a larger DM_TIMEOUT not INCOMPLETE"
    };
    timeout_first = chk_frame[2] < chk_frame[3] ? chk_frame[2] : chk_frame[3];
    timeout_last = chk_frame[2] > chk_frame[3] ? chk_frame[2] : chk_frame[3];
    // DM_TIMEOUT written above DM_TIMEOUT_MAX acts from frame timeout_last + 1:
    // the limit is DM_TIMEOUT_MAX all the same (section 6), checked on channel 0
    // just at it and one cycle after it
    chk_frame[5] = timeout_last + 1;
    chk_frame[6] = timeout_last + 2;
    chk_ch[5] = 0;
    chk_ch[6] = 0;
    u_plant.dly_specials.push_back('{chk_frame[0], chk_ch[0], DM_NEVER, 0, 8'h0F & TDC_FULL});
    u_plant.dly_specials.push_back('{chk_frame[1], chk_ch[1], DM_EARLY, 0, 8'h07 & TDC_FULL});
    u_plant.dly_specials.push_back('{chk_frame[1] + 1, chk_ch[1], DM_NORMAL, early_next_finish,
                                   8'h07 & TDC_FULL});
    // Pin high at slot cycle F is seen at F + 2: F = T - 2 just meets T
    u_plant.dly_specials.push_back('{chk_frame[2], chk_ch[2], DM_NORMAL, short_timeout - SYNC_LAT,
                                   thermo_part});
    u_plant.dly_specials.push_back('{chk_frame[3], chk_ch[3], DM_NORMAL,
                                   short_timeout - SYNC_LAT + 1, thermo_part});
    u_plant.dly_specials.push_back('{chk_frame[4], chk_ch[4], DM_NORMAL, 1, TDC_FULL});
    u_plant.dly_specials.push_back('{chk_frame[5], chk_ch[5], DM_NORMAL,
                                   int'(DM_TIMEOUT_MAX) - SYNC_LAT, thermo_part});
    u_plant.dly_specials.push_back('{chk_frame[6], chk_ch[6], DM_NORMAL,
                                   int'(DM_TIMEOUT_MAX) - SYNC_LAT + 1, thermo_part});
    u_seq.cycle_budget = longint'(timeout_last + 4) * FRAME_EST + 30_000;
    u_plant.plan_mode  = PLAN_DELAY_CODES;
    plan_all(1);
    apply_reset(5);
    wait_frame(timeout_first - 1);
    wait_edge(u_trk.trk_ref + 100);
    u_bus.csr_write(A_DM_TIMEOUT, short_timeout);  // acts in the first timeout frame
    wait_frame(timeout_last);
    wait_edge(u_trk.trk_ref + 100);
    u_bus.csr_write(A_DM_TIMEOUT, CFG.timeout_mask);  // above the limit: clamped
    wait_frame(timeout_last + 3);
    wait_edge(u_trk.trk_ref + FRAME_BUSY);
    u_plant.plan_mode = PLAN_NONE;
    u_sink.drain(2000);
    ok = 1'b1;
    codes_total = 0;
    foreach (u_sb.rec_q[idx]) begin
      record_t rec;
      int code;
      rec = u_sb.rec_q[idx].rec;
      if (rec.kind != KIND_DELAY) continue;
      if (rec.frame >= 1 && rec.frame <= u_plant.dly_code_frames) begin
        code = u_plant.dly_code_at(int'(rec.frame), int'(rec.channel));
        code_seen[code] = 1'b1;
        if ({rec.status, rec.taps} != decode_delay_code(code, TDC_TAPS)) ok = 1'b0;
      end
      for (int special = 0; special < 7; special++) begin
        if (rec.frame == chk_frame[special] && rec.channel == chk_ch[special] &&
            rec.status != chk_status[special]) begin
          ok = 1'b0;
          tb_error(chk_what[special]);
        end
      end
    end
    codes_total = code_seen.num();
    $display("FIGURE distinct codes decoded %0d of %0d", codes_total, codes_expected);
    $display(
        "FIGURE delay statuses OK %0d OVERRANGE %0d BUBBLE %0d INCOMPLETE %0d EARLY_FINISH %0d",
        u_sb.dly_status_count[0], u_sb.dly_status_count[1], u_sb.dly_status_count[2],
        u_sb.dly_status_count[3], u_sb.dly_status_count[4]);
    finish_test(
        ok && codes_total == codes_expected && u_sb.dly_checked == u_sb.dly_status_count[0] +
                u_sb.dly_status_count[1] + u_sb.dly_status_count[2] + u_sb.dly_status_count[3] +
                u_sb.dly_status_count[4]);
  endtask

  task automatic test_recal_drift();
    logic [31:0] data;
    bit updates;
    bit ok;
    logic [TRIM_W-1:0] predicted[2];
    logic [TRIM_W-1:0] held[2];
    int frames;
    frames = 30;
    init_bench(longint'(frames + 3) * FRAME_EST + 30_000);
    u_sb.recal_on = 1'b1;
    // Microvolts: the trim limit is about 10 mV in every configuration
    oxm_plant_set_offset(u_sb.recal_ch[0], 9600.0);
    oxm_plant_set_drift(u_sb.recal_ch[0], 23.0);
    oxm_plant_set_offset(u_sb.recal_ch[1], -9500.0);
    oxm_plant_set_drift(u_sb.recal_ch[1], -23.0);
    apply_reset(5);
    u_bus.csr_write(A_RECAL_EN, (32'h1 << u_sb.recal_ch[0]) | (32'h1 << u_sb.recal_ch[1]));
    u_bus.csr_write(A_IRQ_EN, 32'h1 << ST_SPARE);
    held[0] = '0;
    held[1] = '0;
    ok = 1'b1;
    for (int frame = 1; frame <= frames; frame++) begin
      wait_frame(frame);
      for (int idx = 0; idx < 2; idx++) begin
        wait_edge(slot_edge(u_sb.recal_ch[idx], C_CONNECT));
        predicted[idx] = u_sb.predict_trim(oxm_plant_get_offset(u_sb.recal_ch[idx]), updates);
        if (!updates) predicted[idx] = held[idx];
        if (u_sb.recal_pred_spare_frame[idx] == 0 &&
            predicted[idx][DAC_BITS-1:0] >= CFG.trim_limit_rst)
          u_sb.recal_pred_spare_frame[idx] = frame;
        wait_edge(slot_edge(u_sb.recal_ch[idx], C_PUSH_OFS) - 1);
        if (dif.trim_o[u_sb.recal_ch[idx]] !== held[idx]) begin
          ok = 1'b0;
          tb_error($sformatf(
                   "trim_o[%0d] 0x%0h before its update, expected 0x%0h",
                   u_sb.recal_ch[idx],
                   dif.trim_o[u_sb.recal_ch[idx]],
                   held[idx]
                   ));
        end
        wait_cycles(1);
        u_sb.recal_updates_checked++;
        if (dif.trim_o[u_sb.recal_ch[idx]] !== predicted[idx]) begin
          ok = 1'b0;
          tb_error($sformatf(
                   "frame %0d trim_o[%0d] 0x%0h, predicted 0x%0h (offset %0.1f uV)",
                   frame,
                   u_sb.recal_ch[idx],
                   dif.trim_o[u_sb.recal_ch[idx]],
                   predicted[idx],
                   oxm_plant_get_offset(
                       u_sb.recal_ch[idx]
                   )
                   ));
        end
        held[idx] = predicted[idx];
      end
      // Clear the requests once seen, so a later rise is observed again
      if (u_sb.recal_pred_spare_frame[0] != 0 && frame == u_sb.recal_pred_spare_frame[0] + 2) begin
        u_bus.csr_read(A_STATUS, data);
        if (!data[ST_SPARE] || !dif.irq_o)
          tb_error("STATUS.SPARE or irq_o not set after a spare rise");
        u_bus.csr_write(A_SPARE, 32'hFFFF);
        if (dif.spare_req_o != 0) tb_error("spare_req_o not cleared by the W1C write");
        u_bus.csr_write(A_STATUS, 32'h1 << ST_SPARE);
      end
    end
    for (int idx = 0; idx < 2; idx++) begin
      $display("FIGURE channel %0d: spare_req_o rose in frame %0d, predicted frame %0d",
               u_sb.recal_ch[idx], u_sb.recal_spare_frame[idx], u_sb.recal_pred_spare_frame[idx]);
      if (u_sb.recal_spare_frame[idx] != u_sb.recal_pred_spare_frame[idx] ||
          u_sb.recal_pred_spare_frame[idx] == 0)
        ok = 1'b0;
    end
    $display("FIGURE trim updates checked %0d", u_sb.recal_updates_checked);
    u_sink.drain(2000);
    finish_test(ok);
  endtask

  // A push at the edge at which the sink accepts the head of a full FIFO is
  // dropped: the acceptance makes no room (8.2). Frame 1 fills the FIFO with
  // its two records per slot; in frame 2 the sink accepts once, at slot 0's
  // offset push, so that record is dropped and its delay record, stored one
  // edge later, carries the drop flag; the rest of frame 2 is dropped.
  task automatic test_fifo_pop_drop();
    logic [31:0] drop_cnt;
    record_t rec;
    int ofs_f2_ch0;
    int dly_f2_ch0_flagged;
    int first_f3_flagged;
    int expected_drops;
    bit seen_f3;
    bit ok;
    init_bench(4 * FRAME_EST + 30_000);
    u_plant.plan_mode = PLAN_UNIFORM;
    plan_all(1);
    u_sink.sink_mode = SINK_NEVER;
    apply_reset(5);
    if (2 * NUM_CH != FIFO_DEPTH) tb_error("the test needs FIFO_DEPTH = 2 x NUM_CH");
    wait_frame(2);
    wait_edge(slot_edge(0, C_PUSH_OFS) - 1);
    u_sink.sink_mode = SINK_ALWAYS;  // ready for the push edge only
    wait_cycles(1);
    u_sink.sink_mode = SINK_NEVER;
    wait_frame(3);
    u_sink.drain(3000);
    wait_edge(u_trk.trk_ref + FRAME_BUSY);
    u_plant.plan_mode = PLAN_NONE;
    u_sink.drain(2000);
    ofs_f2_ch0 = 0;
    dly_f2_ch0_flagged = 0;
    first_f3_flagged = 0;
    seen_f3 = 1'b0;
    foreach (u_sb.rec_q[idx]) begin
      rec = u_sb.rec_q[idx].rec;
      if (rec.frame == 2 && rec.channel == 0 && rec.kind == KIND_OFFSET) ofs_f2_ch0++;
      if (rec.frame == 2 && rec.channel == 0 && rec.kind == KIND_DELAY && rec.drop)
        dly_f2_ch0_flagged++;
      if (rec.frame == 3 && !seen_f3) begin
        seen_f3 = 1'b1;
        first_f3_flagged = int'(rec.drop);
      end
    end
    // One offset record at the pop edge, then every push of frame 2 after
    // slot 0's delay record
    expected_drops = 1 + 2 * (NUM_CH - 1);
    u_bus.csr_read(A_DROP_CNT, drop_cnt);
    ok = (ofs_f2_ch0 == 0) && (dly_f2_ch0_flagged == 1) && (first_f3_flagged == 1) &&
        (drop_cnt == 32'(expected_drops)) && (u_sb.drops_seen == expected_drops);
    $display(
        "FIGURE frame 2 ch 0: offset records %0d (expected 0), flagged delay records %0d (expected 1); first frame-3 record flagged %0d; DROP_CNT %0d, drops seen %0d, expected %0d",
        ofs_f2_ch0, dly_f2_ch0_flagged, first_f3_flagged, drop_cnt, u_sb.drops_seen,
        expected_drops);
    finish_test(ok);
  endtask

  // Every decision filter setting, the reserved code included, with comparator
  // noise so that 1, 3 and 5 samples decide differently; the cycle reference
  // checks the drive of every step. FILTER written in frame f acts in f + 1.
  task automatic test_filter_settings();
    int frame_filter[5];
    bit ok;
    init_bench(5 * FRAME_EST + 30_000);
    u_plant.plan_mode = PLAN_UNIFORM;
    oxm_plant_set_noise(1.0);
    plan_all(1);
    apply_reset(5);
    for (int frame = 1; frame <= 4; frame++) begin
      wait_frame(frame);
      frame_filter[frame] = int'(u_trk.mir_filter_act);
      if (frame < 4) begin
        wait_edge(u_trk.trk_ref + MID_FRAME);
        u_bus.csr_write(A_CTRL, 32'h0000_0001 | (32'(frame) << 4));
        u_bus.expect_read(A_CTRL, 32'h0000_0001 | (32'(frame) << 4), "CTRL FILTER in the shadow");
      end
    end
    wait_edge(u_trk.trk_ref + FRAME_BUSY);
    u_plant.plan_mode = PLAN_NONE;
    u_sink.drain(2000);
    ok = u_sb.records_accepted == 4 * 2 * NUM_CH;
    for (int frame = 1; frame <= 4; frame++) begin
      $display("FIGURE frame %0d: active FILTER %0d, expected %0d", frame, frame_filter[frame],
               frame - 1);
      if (frame_filter[frame] != frame - 1) ok = 1'b0;
    end
    $display("FIGURE records %0d, expected %0d", u_sb.records_accepted, 4 * 2 * NUM_CH);
    finish_test(ok);
  endtask

  // CTRL written with byte lane 0 off (9.1, 9.3): ENABLE, HOLD and FILTER all
  // lie in lane 0, so such a write changes nothing; a lane-0 write changes
  // all three. Comparator noise makes the active FILTER visible in every
  // decision, which the cycle reference checks at every edge.
  task automatic test_ctrl_lane0_off();
    logic [31:0] data;
    int frame_filter[5];
    int expected_filter[5];
    logic [NUM_CH-1:0] expected_ofs[int];
    bit ok;
    init_bench(6 * FRAME_EST + 30_000);
    u_plant.plan_mode = PLAN_UNIFORM;
    oxm_plant_set_noise(1.0);
    plan_all(1);
    apply_reset(5);
    // Frame 1: lanes 1..3 only, data that would stop the engine, set HOLD
    // and FILTER = 3. A CH_EN write shows that the next transfer still
    // happens (HOLD unchanged).
    wait_frame(1);
    frame_filter[1] = int'(u_trk.mir_filter_act);
    wait_edge(u_trk.trk_ref + MID_FRAME);
    u_bus.csr_write(A_CTRL, 32'hFFFF_FF32, 4'b1110);
    u_bus.expect_read(A_CTRL, EXP_CTRL_RST, "CTRL after a write with lane 0 off");
    u_bus.csr_write(A_CH_EN, 32'hFFFF_FFFE);  // channel 0 offset off from frame 2
    u_bus.expect_read(A_LIVE, 32'h0000_0001, "LIVE RUNNING after the lane-0-off write");
    // Frame 2: lane 0 alone sets FILTER = 2 (bits of other lanes ignored)
    wait_frame(2);
    frame_filter[2] = int'(u_trk.mir_filter_act);
    wait_edge(u_trk.trk_ref + MID_FRAME);
    u_bus.csr_write(A_CTRL, 32'hFFFF_FF21, 4'b0001);
    u_bus.expect_read(A_CTRL, 32'h0000_0021, "CTRL after a lane-0 write");
    // Frame 3: no lanes, then lanes 1..3 with ENABLE = 0, HOLD = 1, FILTER = 1
    wait_frame(3);
    frame_filter[3] = int'(u_trk.mir_filter_act);
    wait_edge(u_trk.trk_ref + MID_FRAME);
    u_bus.csr_write(A_CTRL, 32'h0000_0000, 4'b0000);
    u_bus.csr_write(A_CTRL, 32'h0000_0012, 4'b1110);
    u_bus.expect_read(A_CTRL, 32'h0000_0021, "CTRL after writes without lane 0");
    wait_frame(4);
    frame_filter[4] = int'(u_trk.mir_filter_act);
    u_bus.expect_read(A_LIVE, 32'h0000_0001, "LIVE RUNNING in frame 4");
    wait_edge(u_trk.trk_ref + FRAME_BUSY);
    u_plant.plan_mode = PLAN_NONE;
    u_sink.drain(2000);
    expected_filter = '{0, 0, 0, 2, 2};
    expected_ofs[1] = '1;
    expected_ofs[2] = ~NUM_CH'(1);
    expected_ofs[3] = ~NUM_CH'(1);
    expected_ofs[4] = ~NUM_CH'(1);
    tally_frames();
    ok = u_trk.trk_frames == 4 && u_trk.trk_missing == 0 && u_trk.stopped_syncs == 0;
    for (int frame = 1; frame <= 4; frame++) begin
      if (!frame_ofs_seen.exists(frame)) frame_ofs_seen[frame] = '0;
      $display(
          "FIGURE frame %0d: active FILTER %0d (expected %0d), offset channels 0x%04h (expected 0x%04h)",
          frame, frame_filter[frame], expected_filter[frame], frame_ofs_seen[frame],
          expected_ofs[frame]);
      if (frame_filter[frame] != expected_filter[frame]) ok = 1'b0;
      if (frame_ofs_seen[frame] != expected_ofs[frame]) ok = 1'b0;
    end
    $display("FIGURE records %0d, expected %0d", u_sb.records_accepted, 8 * NUM_CH - 3);
    finish_test(ok && u_sb.records_accepted == 8 * NUM_CH - 3);
  endtask

  // TRIM[k] written while its preload is pending (9.2, 9.3, 7): a write
  // sampled at the transfer edge lands in the preload value at that edge
  // while the transfer loads the value held before it, and pending stays set
  // for the next transfer; a write at t = 2 merges into the pending value
  // and is loaded at t = 3; a write with lanes 2 and 3 only is no preload.
  task automatic check_trim(int ch, logic [31:0] value, bit pending, string what);
    logic [31:0] data;
    if (32'(dif.trim_o[ch]) !== value)
      tb_error($sformatf("%s: trim_o[%0d] 0x%0h, expected 0x%0h", what, ch, dif.trim_o[ch], value));
    u_bus.csr_read(A_TRIM0 + CSR_AW'(ch), data);
    if (data !== (value | (32'(pending) << TRIM_PENDING_BIT)))
      tb_error($sformatf(
               "%s: TRIM[%0d] reads 0x%08h, expected 0x%08h",
               what,
               ch,
               data,
               value | (32'(pending) << TRIM_PENDING_BIT)
               ));
    $display("FIGURE %s: trim_o[%0d] 0x%0h pending %0d", what, ch, dif.trim_o[ch], data[31]);
  endtask

  // Sync edge of the next frame, read from the sync plan near the frame's end
  task automatic next_sync_edge(output longint sync_edge);
    wait_edge(u_trk.trk_ref + FRAME_BUSY - 100);
    sync_edge = 0;
    if (u_sync.sync_q.size() == 0) tb_error("no sync planned for the next frame");
    else sync_edge = u_sync.sync_q[0].edge_no;
  endtask

  task automatic test_trim_pending_transfer();
    logic [31:0] mask;
    logic [31:0] value[8];
    longint sync_edge;
    int ch_a;
    int ch_b;
    int edge_writes;
    mask = mask_trim_value(CFG);
    ch_a = 1 % int'(NUM_CH);
    ch_b = 2 % int'(NUM_CH);
    value = '{
        32'h5A5 & mask,
        32'h2C3 & mask,
        32'h13C & mask,
        32'h6E1 & mask,
        32'h4B7 & mask,
        32'h758 & mask,
        32'h0F0 & mask,
        32'h3FF & mask
    };
    init_bench(9 * FRAME_EST + 30_000);
    u_plant.plan_mode = PLAN_UNIFORM;  // RECAL_EN stays 0: trims move by preload only
    plan_all(1);
    apply_reset(5);
    // Frame 1: value 0 pending; frame 2's transfer edge: value 1 written
    wait_frame(1);
    wait_edge(u_trk.trk_ref + MID_FRAME);
    u_bus.csr_write(A_TRIM0 + CSR_AW'(ch_a), value[0]);
    check_trim(ch_a, 0, 1'b1, "value 0 pending in frame 1");
    next_sync_edge(sync_edge);
    edge_writes = u_trk.transfer_edge_writes;
    u_bus.csr_write_at(A_TRIM0 + CSR_AW'(ch_a), value[1], 4'hF, sync_edge + T_FRAME_START);
    if (32'(dif.trim_o[ch_a]) !== value[0])
      tb_error("the transfer edge did not load the value held before it");
    check_trim(ch_a, value[0], 1'b1, "frame 2: value 0 loaded, value 1 pending");
    // Frame 3: value 1 loaded
    wait_frame(3);
    check_trim(ch_a, value[1], 1'b0, "frame 3: value 1 loaded");
    // Frame 3: value 2 pending, merged at frame 4's t = 2 with value 3 in lane 0
    wait_edge(u_trk.trk_ref + MID_FRAME);
    u_bus.csr_write(A_TRIM0 + CSR_AW'(ch_a), value[2]);
    next_sync_edge(sync_edge);
    u_bus.csr_write_at(A_TRIM0 + CSR_AW'(ch_a), value[3], 4'b0001, sync_edge + SYNC_LAT);
    wait_frame(4);
    check_trim(ch_a, ((value[2] & ~32'hFF) | (value[3] & 32'hFF)) & mask, 1'b0,
               "frame 4: t = 2 write merged and loaded");
    // Frame 4: value 4 pending on channel b; frame 5's transfer edge: lane 1 of value 5
    wait_edge(u_trk.trk_ref + MID_FRAME);
    u_bus.csr_write(A_TRIM0 + CSR_AW'(ch_b), value[4]);
    next_sync_edge(sync_edge);
    u_bus.csr_write_at(A_TRIM0 + CSR_AW'(ch_b), value[5], 4'b0010, sync_edge + T_FRAME_START);
    check_trim(ch_b, value[4], 1'b1, "frame 5: value 4 loaded, lane-1 write pending");
    wait_frame(6);
    check_trim(ch_b, ((value[4] & 32'hFF) | (value[5] & ~32'hFF)) & mask, 1'b0,
               "frame 6: lane 1 merged into value 4 and loaded");
    // Frame 6: value 6 pending; frame 7's transfer edge: lanes 2 and 3 only
    wait_edge(u_trk.trk_ref + MID_FRAME);
    u_bus.csr_write(A_TRIM0 + CSR_AW'(ch_a), value[6]);
    next_sync_edge(sync_edge);
    u_bus.csr_write_at(A_TRIM0 + CSR_AW'(ch_a), value[7], 4'b1100, sync_edge + T_FRAME_START);
    check_trim(ch_a, value[6], 1'b0, "frame 7: value 6 loaded, lanes 2-3 write no preload");
    wait_frame(8);
    check_trim(ch_a, value[6], 1'b0, "frame 8: trim holds");
    wait_edge(u_trk.trk_ref + FRAME_BUSY);
    u_plant.plan_mode = PLAN_NONE;
    u_sink.drain(2000);
    $display("FIGURE writes at the transfer edge %0d (expected 3)",
             u_trk.transfer_edge_writes - edge_writes);
    finish_test(u_trk.transfer_edge_writes - edge_writes == 3);
  endtask

  // The reset bank in the free-running frames after reset (9.3, 4.3): no
  // sync, so frame 1 starts at t = P of the virtual frame and frame 2 at P
  // after it. Frame 1 runs on the reset values alone: FILTER 1 sample (noise
  // on, checked at every edge by the model), CH_EN all (2 records per
  // channel), RECAL_EN none (trims stay 0), DM_TIMEOUT = DM_TIMEOUT_MAX (a
  // finish seen at T is captured, one cycle later is INCOMPLETE), FLOOR_CODE
  // (the status rule of 5.3 on each record), SM_TABLE (the SM pattern of
  // every setting searched), FRAME_PERIOD (the reference edges). RECAL_EN is
  // written in frame 1, so frame 2 shows the reset TRIM_LIMIT.
  task automatic test_reset_bank_free_run();
    logic [31:0] data;
    record_t rec;
    longint first_strobe;
    longint expected_ref;
    int period;
    int ch_floor;
    int ch_ok;
    int ch_sm;
    int ch_in_time;
    int ch_late;
    int sm_checked;
    int frame1_records;
    int spare_expected;
    logic [TRIM_W-1:0] trim_expected[NUM_CH];
    bit ok;
    period = (FRAME_PERIOD_RST > FRAME_BUSY) ? int'(FRAME_PERIOD_RST) : int'(FRAME_BUSY);
    ch_floor = 0;
    ch_ok = 1 % int'(NUM_CH);
    ch_sm = 2 % int'(NUM_CH);
    ch_in_time = 3 % int'(NUM_CH);
    ch_late = 4 % int'(NUM_CH);
    init_bench(longint'(4) * (period + 1000) + 30_000);
    u_sync.sync_mode = SYNC_MANUAL;
    oxm_plant_set_noise(1.0);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      oxm_plant_set_offset(ch, (ch % 2 ? -1.0 : 1.0) * real'(10 + 7 * ch) * lsb_uv(CFG));
    end
    // Just under and just over the floor (codes floor - 2 and floor + 1),
    // and an offset found only in the last setting
    oxm_plant_set_offset(ch_floor, (real'(CFG.floor_code_rst) - 1.0) * lsb_uv(CFG));
    oxm_plant_set_offset(ch_ok, (real'(CFG.floor_code_rst) + 2.0) * lsb_uv(CFG));
    oxm_plant_set_offset(ch_sm, 0.9 * real'(full_max_lsb(CFG)) * lsb_uv(CFG));
    // Finish seen exactly at T = DM_TIMEOUT_MAX, and one edge after it
    oxm_plant_set_delay(ch_in_time, DM_NORMAL, int'(DM_TIMEOUT_MAX - SYNC_LAT),
                        (1 << (TDC_TAPS / 2)) - 1);
    oxm_plant_set_delay(ch_late, DM_NORMAL, int'(DM_TIMEOUT_MAX - SYNC_LAT) + 1,
                        (1 << (TDC_TAPS / 2)) - 1);
    apply_reset(5);
    ok = 1'b1;
    // Frame 1 at t = P of the virtual frame, whose t = 3 is release + 2
    expected_ref = release_edge - 1 + period;
    wait_frame(1);
    if (u_trk.trk_ref != expected_ref || !u_trk.trk_free_run) begin
      ok = 1'b0;
      tb_error($sformatf(
               "frame 1 reference edge %0d free-running %0d, expected %0d",
               u_trk.trk_ref,
               u_trk.trk_free_run,
               expected_ref
               ));
    end
    u_bus.csr_read(A_STATUS, data);
    if (!data[ST_SYNC_MISSING]) tb_error("SYNC_MISSING not set by the first free-running frame");
    u_bus.expect_read(A_LIVE, 32'h0000_0003, "LIVE RUNNING and FREE_RUN in frame 1");
    u_bus.csr_write(A_RECAL_EN, ch_mask(CFG));  // acts in frame 2
    // Slot strobe of slot 0 at SYNC_OFS after the reference edge
    first_strobe = -1;
    while (cycle < expected_ref + SYNC_OFS + 2) begin
      if (dif.slot_strobe_o && first_strobe < 0) first_strobe = cycle;
      wait_cycles(1);
    end
    if (first_strobe != expected_ref + SYNC_OFS)
      tb_error($sformatf(
               "first slot strobe at edge %0d, expected %0d", first_strobe, expected_ref + SYNC_OFS
               ));
    // The reset SM table drives every setting's pattern while it is searched:
    // the offset of ch_sm is found only in the last setting, in its S = 0 search
    sm_checked = 0;
    for (int step = 0; step < int'(STEPS) - int'(DAC_BITS); step++) begin
      wait_edge(slot_edge(ch_sm, C_FIRST_STEP + step * STEP_CYC));
      if (dif.sm_o !== sm_pattern(SM_TABLE_RST, step / (2 * int'(DAC_BITS))))
        tb_error($sformatf(
                 "step %0d: sm_o %0d, reset SM_TABLE gives %0d",
                 step,
                 dif.sm_o,
                 sm_pattern(
                     SM_TABLE_RST, step / (2 * int'(DAC_BITS))
                 )
                 ));
      sm_checked++;
    end
    wait_edge(u_trk.trk_ref + FRAME_BUSY);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (dif.trim_o[ch] !== '0) tb_error($sformatf("trim_o[%0d] moved with RECAL_EN reset", ch));
    end
    if (dif.spare_req_o !== '0) tb_error("spare request in frame 1");
    // Frame 2: around the reset TRIM_LIMIT, and beyond setting 0 (full trim)
    oxm_plant_set_offset(ch_floor, (real'(CFG.trim_limit_rst) + 3.5) * lsb_uv(CFG));
    oxm_plant_set_offset(ch_ok, -(real'(CFG.trim_limit_rst) - 2.5) * lsb_uv(CFG));
    wait_frame(2);
    if (u_trk.trk_ref != expected_ref + period || !u_trk.trk_free_run)
      tb_error($sformatf(
               "frame 2 reference edge %0d, expected %0d", u_trk.trk_ref, expected_ref + period));
    wait_edge(u_trk.trk_ref + FRAME_BUSY);
    u_sink.drain(2000);
    // Records of both frames against the reset bank's rules
    frame1_records = 0;
    spare_expected = 0;
    for (int ch = 0; ch < NUM_CH; ch++) trim_expected[ch] = '0;
    foreach (u_sb.rec_q[idx]) begin
      rec = u_sb.rec_q[idx].rec;
      if (!rec.free_run) tb_error("record of a free-running frame without the free-run flag");
      if (rec.frame == 1) frame1_records++;
      if (rec.kind == KIND_OFFSET && rec.status inside {OFS_OK, OFS_BELOW_FLOOR} &&
          rec.beta != 0) begin
        if ((rec.setting == 0 && rec.beta < CFG.floor_code_rst) != (rec.status == OFS_BELOW_FLOOR))
          tb_error($sformatf(
                   "frame %0d ch %0d: status %s for beta %0d setting %0d, floor %0d",
                   rec.frame,
                   rec.channel,
                   ofs_status_name(
                       int'(rec.status)
                   ),
                   rec.beta,
                   rec.setting,
                   CFG.floor_code_rst
                   ));
        if (rec.frame == 2) begin
          trim_expected[rec.channel] = {
            rec.sign, (rec.setting == 0) ? DAC_BITS'(rec.beta) : DAC_BITS'(DAC_FULL)
          };
          if (trim_expected[rec.channel][DAC_BITS-1:0] >= CFG.trim_limit_rst)
            spare_expected |= 1 << rec.channel;
        end
      end
      if (rec.frame == 1 && rec.kind == KIND_OFFSET && rec.channel == ch_sm &&
          rec.setting != SM_SETTINGS - 1)
        tb_error($sformatf("ch %0d found in setting %0d, not the last", ch_sm, rec.setting));
      if (rec.frame == 1 && rec.kind == KIND_DELAY && rec.channel == ch_in_time &&
          rec.status == DLY_INCOMPLETE)
        tb_error("finish seen at the reset DM_TIMEOUT not captured");
      if (rec.frame == 1 && rec.kind == KIND_DELAY && rec.channel == ch_late &&
          rec.status != DLY_INCOMPLETE)
        tb_error("finish seen after the reset DM_TIMEOUT not INCOMPLETE");
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (dif.trim_o[ch] !== trim_expected[ch])
        tb_error($sformatf(
                 "frame 2 trim_o[%0d] 0x%0h, expected 0x%0h", ch, dif.trim_o[ch], trim_expected[ch]
                 ));
    end
    if (32'(dif.spare_req_o) !== 32'(spare_expected))
      tb_error($sformatf(
               "spare_req_o 0x%0h, reset TRIM_LIMIT %0d gives 0x%0h",
               dif.spare_req_o,
               CFG.trim_limit_rst,
               spare_expected
               ));
    $display("FIGURE frame 1 reference edge %0d (expected %0d), first strobe %0d; frame 2 at +%0d",
             expected_ref, release_edge - 1 + period, first_strobe, period);
    $display("FIGURE frame 1 records %0d (expected %0d), SM patterns checked %0d", frame1_records,
             2 * NUM_CH, sm_checked);
    $display("FIGURE frame 2 spare requests 0x%0h (TRIM_LIMIT %0d)", dif.spare_req_o,
             CFG.trim_limit_rst);
    finish_test(
        ok && frame1_records == 2 * NUM_CH && u_trk.trk_missing == 2 &&
                u_strobe.strobes_checked == 2 * NUM_CH && spare_expected != 0 &&
                spare_expected != ch_mask(
        CFG));
  endtask

  // Test selection by name; false when the name is unknown
  task automatic run(string name, output bit known);
    known = 1'b1;
    case (name)
      "search_exact": test_search_exact();
      "search_noise": test_search_noise();
      "timing_soak": test_timing_soak();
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
