// tests_slack.svh: the top-level tests of oxbow_slack (included in tb_top).
// Expected values come from the model; the figures of the task are printed.

// Wait for the next decision edge, then read a register before another one
// comes; returns 0 when a decision edge fell inside the read
task automatic read_after_done(int addr, output logic [31:0] got, output bit clean_read);
  longint mark = last_done_edge;
  int n = 0;
  while (last_done_edge == mark && n < 200000) begin
    @(negedge clk_i);
    n++;
  end
  mark = last_done_edge;
  u_bus.read(addr, got);
  clean_read = (last_done_edge == mark) && (u_bus.last_read_edge > mark);
endtask

task automatic wait_windows(int n_win, int limit = 2000000);
  longint target = n_windows_seen + n_win;
  int n = 0;
  while (n_windows_seen < target) begin
    @(negedge clk_i);
    if (++n > limit) begin
      tb_error($sformatf(
               "only %0d of %0d windows within the limit", n_windows_seen - target + n_win, n_win));
      return;
    end
  end
endtask

task automatic wait_sweep_window_open(int k, int limit = 400000);
  int n = 0;
  while (!(win_open_seen && open_owner_sweep && model.sw_windows == k)) begin
    @(negedge clk_i);
    if (++n > limit) begin
      tb_error($sformatf("sweep window %0d never opened", k));
      return;
    end
  end
endtask

task automatic wait_active(int limit = 100000);
  int n = 0;
  while (u_dut.u_sweep.active_o !== 1'b1) begin
    @(negedge clk_i);
    if (++n > limit) begin
      tb_error("sweep never started");
      return;
    end
  end
endtask

task automatic expect_codes_zero(string what);
  n_checks++;
  if (dly_code_o !== '0 || mon_en_o !== '0)
    tb_error($sformatf(
             "%s: codes 0x%0h enables 0x%0h, specification gives 0", what, dly_code_o, mon_en_o));
endtask

// ---------------------------------------------------------------------------
// sweep_ratio: parallel SAR sweeps at ratios 0.25 .. 2, every status, sweep time
// ---------------------------------------------------------------------------
task automatic test_sweep_ratio();
  real ratios[5] = '{0.25, 0.5, 1.0, 1.5, 2.0};
  int per_ratio;
  int total_needed = 1000;
  real worst_all = -1.0e9;
  per_ratio = (total_needed + 5 * NUM_MON - 1) / (5 * NUM_MON) + 1;
  void'($value$plusargs("sweeps=%d", per_ratio));
  start_traffic();
  configure(64, 8, 16);
  wr(R_IRQ_EN, 32'h41);
  wr(R_CTRL, 32'h1);
  foreach (ratios[ri]) begin
    u_clk.set_ratio(ratios[ri], 3 + 4 * ri);
    worst_overhead = -1.0e9;
    n_cost_windows = 0;
    wr(R_TREND_N, 32'(rnd_range(0, 3)));
    for (int s = 0; s < per_ratio || model.n_results < (ri + 1) * (total_needed / 5) + 5; s++) begin
      if (s % 3 == 0) randomize_paths(8, 10, 0.6);
      else for (int m = 0; m < NUM_MON; m++) u_paths.path[m].drift_step();
      if (rnd_chance(20)) wr(R_MON_EN, $urandom);
      else wr(R_MON_EN, 32'hFFFF_FFFF);
      sweep_and_check($sformatf("ratio %0.2f sweep %0d", ratios[ri], s));
      check_irq("after a sweep");
      check_events("after a sweep", 7'h7F);
    end
    $display(
        "ratio %0.2f: %0d sweep windows, worst window cost OBS_CYC x Tc + SETTLE_CYC + %0.2f clk_i cycles (target 16)",
        ratios[ri], n_cost_windows, worst_overhead);
    if (worst_overhead > 16.0)
      tb_error(
          $sformatf(
          "ratio %0.2f: window overhead %0.2f clk_i cycles above 16", ratios[ri], worst_overhead));
    if (worst_overhead > worst_all) worst_all = worst_overhead;
  end
  check_state("after the last ratio");
  stop_traffic();
  $display(
      "sweep_ratio: %0d monitor results, OK %0d, NOT_EXERCISED %0d, NO_SLACK %0d, BEYOND_RANGE %0d; %0d sweeps; worst window overhead %0.2f clk_i cycles (target 16)",
      model.n_results, model.n_status[M_OK], model.n_status[M_NOT_EXERCISED],
      model.n_status[M_NO_SLACK], model.n_status[M_BEYOND_RANGE], model.n_sweeps_done, worst_all);
  tb_check(model.n_results >= 1000, "fewer than 1,000 monitor results");
  foreach (model.n_status[st])
    tb_check(model.n_status[st] > 0, $sformatf("status %0d never seen", st));
endtask

// ---------------------------------------------------------------------------
// sweep_timer: sweeps started by SWEEP_PERIOD (section 8.1)
// ---------------------------------------------------------------------------
task automatic test_sweep_timer();
  start_traffic();
  u_clk.set_ratio(2.0, 3);
  configure(32, 4, 8);
  wr(R_TREND_N, 32'd0);
  wr(R_CTRL, 32'h1);
  randomize_paths(0, 0, 0.3);
  sweep_and_check("commanded sweep before the timer");
  // The sweep timer: SWEEP_PERIOD = 2 sets a request every 2,048 edges,
  // counted from the edge after the write (8.1); each start is the edge after
  wr(R_MON_EN, 32'hFFFF_FFFF);
  start_edges.delete();
  wr(R_SWEEP_PERIOD, 32'd2);
  begin
    longint w_edge = u_bus.last_write_edge;
    int n = 0;
    while (start_edges.size() < 4 && n < 12000) begin
      @(negedge clk_i);
      n++;
    end
    wr(R_SWEEP_PERIOD, 32'd0);
    wait_sweep_end();
    foreach (start_edges[k])
    $display(
        "timer sweep start %0d edges after the SWEEP_PERIOD write (specification %0d)",
        start_edges[k] - w_edge,
        2048 * (k + 1) + 1
    );
    // Within 3 edges: the bench sees a start one edge late, and its write edge
    // and the observer's edge count may differ by one
    foreach (start_edges[k]) begin
      longint after = start_edges[k] - w_edge;
      tb_check(after >= 2048 * (k + 1) && after <= 2048 * (k + 1) + 3, $sformatf(
               "timer sweep %0d started %0d edges after the write, specification gives %0d",
               k,
               after,
               2048 * (k + 1) + 1
               ));
    end
  end
  tb_check(start_edges.size() >= 4, "fewer than 4 timer sweeps");
  for (int k = 1; k < start_edges.size(); k++)
    tb_check(start_edges[k] - start_edges[k-1] == 2048, "timer starts not 2,048 edges apart");
  check_state("after the timer sweeps");
  check_last_slot("after the timer sweeps");
  stop_traffic();
  $display("sweep_timer: %0d timer starts, %0d sweeps in all", start_edges.size(),
           model.n_sweeps_done);
endtask

// ---------------------------------------------------------------------------
// linear_mode: every code of every monitor, each count recorded
// ---------------------------------------------------------------------------
task automatic test_linear_mode();
  real ratios[2] = '{1.0, 0.5};
  start_traffic();
  configure(64, 4, 16);
  wr(R_CTRL, 32'h1);
  // A SAR sweep first so RESULT has values a linear run must leave alone
  randomize_paths(0, 0, 0.0);
  sweep_and_check("SAR before linear");
  check_events("SAR before linear");
  foreach (ratios[ri]) begin
    u_clk.set_ratio(ratios[ri], 5);
    for (int m = 0; m < NUM_MON; m++) begin
      slack_path p = u_paths.path[m];
      p.set_activity(rnd_range(4, PAT_LEN));
      p.set_jitter(1.5);
      p.set_slack(real'(rnd_range(50, CODE_MAX * 100)) / 100.0);
    end
    if (ri == 1) wr(R_MON_EN, $urandom | 1);
    wr(R_CTRL, 32'h3);
    wr(R_CMD, 32'h1);
    wait_sweep_end();
    expect_rd(R_LIN_BASE, "LIN_BASE");
    check_state($sformatf("linear run %0d", ri));
    for (int c = 0; c < (1 << DLY_BITS) && c < HIST_DEPTH; c++) begin
      int slot = (model.lin_base + c) % HIST_DEPTH;
      if ((1 << DLY_BITS) > HIST_DEPTH && c < (1 << DLY_BITS) - HIST_DEPTH) continue;
      for (int m = 0; m < NUM_MON; m++)
      expect_rd(R_HIST + m * HIST_DEPTH + slot, $sformatf(
                "linear run %0d code %0d HIST[%0d]", ri, c, m));
    end
    check_events($sformatf("linear run %0d", ri));
    wr(R_CTRL, 32'h1);
  end
  // The ring now holds linear entries: a SAR sweep's trend is INSUFFICIENT
  wr(R_MON_EN, 32'hFFFF_FFFF);
  sweep_and_check("SAR after linear");
  for (int m = 0; m < NUM_MON; m++)
    tb_check(model.tstat[m] == M_TR_INSUFFICIENT, "trend after linear entries not INSUFFICIENT");
  stop_traffic();
  $display("linear_mode: %0d linear runs of %0d codes, %0d monitor counts recorded and compared",
           model.n_linear_runs, 1 << DLY_BITS, model.n_linear_runs * (1 << DLY_BITS) * NUM_MON);
  tb_check(model.n_linear_runs == 2, "not every linear run finished");
endtask

// ---------------------------------------------------------------------------
// count_exact: windows of random activity at every ratio and several lengths
// ---------------------------------------------------------------------------
task automatic test_count_exact();
  real ratios [5] = '{0.25, 0.5, 1.0, 1.5, 2.0};
  int  lengths[5] = '{1, 7, 100, 333, 16};
  int n_cnt_reads = 0, n_cnt_bad = 0;
  start_traffic();
  pattern_check = 0;
  configure(16, 2, 1);
  for (int m = 0; m < NUM_MON; m++) begin
    slack_path p = u_paths.path[m];
    p.periodic = 0;
    p.act_pct  = rnd_range(5, 95);
    p.set_jitter(2.0);
    p.set_slack(real'(rnd_range(100, CODE_MAX * 100)) / 100.0);
    wr(R_WARN_CODE + m, 32'(rnd_range(1, CODE_MAX)));
  end
  wr(R_WARN_CLEAR, 32'd0);
  wr(R_CTRL, 32'h5);
  foreach (ratios[ri]) begin
    u_clk.set_ratio(ratios[ri], 11 + ri);
    foreach (lengths[li]) begin
      wr(R_OBS_CYC, 32'(lengths[li]));
      wait_windows(2);
      for (int k = 0; k < 6; k++) begin
        logic [31:0] got;
        bit clean;
        wr(R_CNT_SEL, 32'(rnd_range(0, NUM_MON - 1)));
        read_after_done(R_CNT_LAST, got, clean);
        if (clean) begin
          bit known;
          logic [31:0] exp = model.expect_read(R_CNT_LAST, known);
          n_cnt_reads++;
          n_checks++;
          if (got !== exp) begin
            n_cnt_bad++;
            tb_error($sformatf("CNT_LAST 0x%08h, model gives 0x%08h", got, exp));
          end
        end
        read_after_done(R_WINDOWS, got, clean);
        if (clean) begin
          n_checks++;
          if (got[15:0] !== 16'(model.windows))
            tb_error($sformatf("WINDOWS %0d, model gives %0d", got[15:0], model.windows & 16'hFFFF
                     ));
        end
      end
    end
    $display("ratio %0.2f: %0d windows so far, %0d lost or double-counted core edges so far",
             ratios[ri], n_windows_seen, n_count_mismatch + n_len_mismatch);
  end
  wr(R_CTRL, 32'h1);
  stop_traffic();
  $display(
      "count_exact: %0d windows, %0d core edges counted, lost or double-counted: %0d (target 0); CNT_LAST reads %0d with %0d mismatches",
      n_windows_seen, n_counted_edges, n_count_mismatch + n_len_mismatch, n_cnt_reads, n_cnt_bad);
  tb_check(n_windows_seen >= 100, "fewer than 100 windows");
endtask

// ---------------------------------------------------------------------------
// guard_warn: warnings after DEBOUNCE violating windows, latency, clearing
// ---------------------------------------------------------------------------
task automatic check_warn_state(string what);
  logic [31:0] got;
  bit clean;
  read_after_done(R_WARN, got, clean);
  if (clean) begin
    n_checks++;
    if (got !== model.warn_bits())
      tb_error($sformatf("%s: WARN 0x%08h, model gives 0x%08h", what, got, model.warn_bits()));
    if (slack_warn_o !== (model.warn_bits() != 0))
      tb_error($sformatf(
               "%s: slack_warn_o %b, model WARN 0x%08h", what, slack_warn_o, model.warn_bits()));
  end
endtask

task automatic test_guard_warn();
  int n_viol = (NUM_MON + 1) / 2;
  start_traffic();
  u_clk.set_ratio(1.0, 9);
  configure(64, 4, 16);
  wr(R_DEBOUNCE, 32'd3);
  wr(R_VIOL_LIMIT, 32'd2);
  wr(R_WARN_CLEAR, 32'd4);
  for (int m = 0; m < NUM_MON; m++) begin
    slack_path p = u_paths.path[m];
    p.set_activity(PAT_LEN / 2);
    p.set_slack(real'(CODE_MAX) / 2.0 + 0.3);
    // Monitors below n_viol watch above their slack and violate
    wr(R_WARN_CODE + m, 32'(m < n_viol ? CODE_MAX : 1));
  end
  wr(R_CTRL, 32'h5);
  wait_windows(5);
  check_warn_state("violating");
  tb_check(model.warn_bits() != 0, "no warning raised");
  // Paths recover: WARN_CLEAR clean windows clear the flags
  for (int m = 0; m < NUM_MON; m++) u_paths.path[m].set_slack(real'(CODE_MAX) + 1.0);
  wait_windows(6);
  check_warn_state("recovered");
  tb_check(model.warn_bits() == 0, "warnings not cleared after WARN_CLEAR clean windows");
  // Violate again; the host clears while the paths still violate
  for (int m = 0; m < NUM_MON; m++) u_paths.path[m].set_slack(real'(CODE_MAX) / 2.0 + 0.3);
  wait_windows(5);
  check_warn_state("violating again");
  wr(R_WARN, 32'h1);
  check_warn_state("after a host clear of monitor 0");
  wait_windows(2);
  check_warn_state("still violating");
  // Host clear with WARN_CLEAR 0: only the host clears
  wr(R_WARN_CLEAR, 32'd0);
  for (int m = 0; m < NUM_MON; m++) u_paths.path[m].set_slack(real'(CODE_MAX) + 1.0);
  wait_windows(8);
  check_warn_state("WARN_CLEAR 0");
  tb_check(model.warn_bits() != 0, "warnings cleared with WARN_CLEAR 0");
  wr(R_WARN, 32'hFFFF_FFFF);
  check_warn_state("host clear of all");
  check_events("guard", 7'h7F);
  // Automatic codes: RESULT less GUARD_MARGIN after a sweep
  wr(R_WARN_CLEAR, 32'd4);
  for (int m = 0; m < NUM_MON; m++)
    u_paths.path[m].set_slack(real'(rnd_range(150, CODE_MAX * 100)) / 100.0);
  wr(R_WARN_AUTO, 32'hFFFF_FFFF);
  wr(R_GUARD_MARGIN, 32'd2);
  sweep_and_check("sweep for automatic codes");
  wait_windows(4);
  for (int m = 0; m < NUM_MON; m++) u_paths.path[m].set_slack(1.2);
  wait_windows(6);
  check_warn_state("automatic codes violating");
  wr(R_CTRL, 32'h1);
  stop_traffic();
  $display(
      "guard_warn: %0d guard windows, %0d warning rises, worst latency %0.2f clk_i cycles from the close of the DEBOUNCE-th violating window (target 8, specification 3) over %0d rises",
      model.n_guard_windows, model.n_warn_rises, worst_warn_latency, n_warn_latency);
  tb_check(n_warn_latency >= 2, "fewer than 2 warning rises measured");
  tb_check(worst_warn_latency <= 8.0, "warning latency above 8 clk_i cycles");
endtask

// ---------------------------------------------------------------------------
// trend_alarm: a drift that walks the trend to its alarm
// ---------------------------------------------------------------------------
longint trend_start_edge = -1;
int trend_len_seen[$];
always @(posedge clk_i) begin
  if (u_dut.u_history.trend_start_o === 1'b1) trend_start_edge = edge_now;
  if (u_dut.u_trend.ev_done_o === 1'b1 && trend_start_edge >= 0) begin
    trend_len_seen.push_back(int'(edge_now - trend_start_edge));
    trend_start_edge = -1;
  end
end

task automatic test_trend_alarm();
  int first_alarm_dut[32], first_alarm_model[32];
  int n_sweeps = 64;
  int alarm_a = (CODE_MAX >= 7) ? 3 : 1;
  void'($value$plusargs("sweeps=%d", n_sweeps));
  start_traffic();
  u_clk.set_ratio(1.5, 13);
  configure(32, 2, 4);
  wr(R_ALARM_CODE, 32'(alarm_a));
  wr(R_ALARM_SWEEPS, 32'd12);
  wr(R_TREND_N, 32'(NUM_MON > 8 ? 0 : 1));
  wr(R_CTRL, 32'h1);
  for (int m = 0; m < NUM_MON; m++) begin
    slack_path p = u_paths.path[m];
    p.set_activity(PAT_LEN);
    p.set_jitter(0.0);
    p.set_slack(real'(CODE_MAX) - 0.5);
    case (m % 4)
      0: p.drift = -real'(CODE_MAX) / 40.0;
      1: p.drift = -real'(CODE_MAX) / 25.0;
      2: p.drift = real'(CODE_MAX) / 200.0;  // no degradation
      default: p.drift = -real'(CODE_MAX) / 60.0;
    endcase
    if (m % 4 == 2) p.set_slack(real'(CODE_MAX) / 3.0);
    first_alarm_dut[m]   = -1;
    first_alarm_model[m] = -1;
  end
  for (int s = 0; s < n_sweeps; s++) begin
    logic [31:0] alarm_reg;
    for (int m = 0; m < NUM_MON; m++) u_paths.path[m].drift_step();
    sweep_and_check($sformatf("trend sweep %0d", s));
    rd(R_ALARM, alarm_reg);
    for (int m = 0; m < NUM_MON; m++) begin
      if (alarm_reg[m] && first_alarm_dut[m] < 0) first_alarm_dut[m] = s;
      if (model.alarm[m] && first_alarm_model[m] < 0) first_alarm_model[m] = s;
    end
    check_events($sformatf("trend sweep %0d", s));
  end
  for (int m = 0; m < NUM_MON; m++) begin
    $display("monitor %0d: alarm at sweep %0d, model predicts %0d", m, first_alarm_dut[m],
             first_alarm_model[m]);
    tb_check(first_alarm_dut[m] == first_alarm_model[m], "alarm sweep differs from the model");
  end
  begin
    int n_exp = model.trend_cycles(), n_bad = 0;
    foreach (trend_len_seen[k]) if (trend_len_seen[k] != n_exp) n_bad++;
    $display(
        "trend updates: %0d, each %0d edges from the start to TREND_DONE (specification %0d); %0d differ",
        trend_len_seen.size(), trend_len_seen.size() > 0 ? trend_len_seen[0] : -1, n_exp, n_bad);
    tb_check(n_bad == 0 && trend_len_seen.size() == n_sweeps, "trend cycle count");
  end
  stop_traffic();
  tb_check(first_alarm_model[0] >= 0, "the drift never reached the alarm");
endtask

// ---------------------------------------------------------------------------
// hist_wrap: more sweeps than the ring holds
// ---------------------------------------------------------------------------
task automatic test_hist_wrap();
  int n_sweeps = HIST_DEPTH + 8;
  start_traffic();
  u_clk.set_ratio(2.0, 3);
  configure(16, 1, 1);
  wr(R_TREND_N, 32'd1);
  wr(R_CTRL, 32'h1);
  randomize_paths(5, 5, 1.0);
  for (int s = 0; s < n_sweeps; s++) begin
    if (s % 16 == 5) randomize_paths(5, 5, 1.0);
    else for (int m = 0; m < NUM_MON; m++) u_paths.path[m].drift_step();
    if (rnd_chance(10)) wr(R_MON_EN, $urandom);
    else wr(R_MON_EN, 32'hFFFF_FFFF);
    sweep_and_check($sformatf("wrap sweep %0d", s), s % 8 == 0 || s >= n_sweeps - 2);
  end
  check_all_hist("after the wrap");
  for (int m = 0; m < NUM_MON; m++) expect_rd(R_MIN + m, $sformatf("MIN[%0d]", m));
  stop_traffic();
  $display(
      "hist_wrap: %0d sweeps into a ring of %0d, HIST_PTR %0d, HIST_FILL %0d, %0d entries compared",
      model.n_sweeps_done, HIST_DEPTH, model.hist_ptr, model.hist_fill, NUM_MON * HIST_DEPTH);
endtask

// ---------------------------------------------------------------------------
// hist_race: history reads racing the writer and the trend reads
// ---------------------------------------------------------------------------
bit race_on = 0;
logic [15:0] ram_before[int];
int n_race_reads = 0, n_race_waited = 0, n_race_bad = 0, worst_race_wait = 0;

task automatic race_reader();
  while (race_on) begin
    logic [31:0] got;
    int rel;
    int slot = (model.hist_ptr + rnd_range(-2, 1) + HIST_DEPTH) % HIST_DEPTH;
    rel = rnd_range(0, NUM_MON - 1) * HIST_DEPTH + slot;
    u_bus.read(R_HIST + rel, got);
    n_race_reads++;
    if (u_bus.last_wait > 1) n_race_waited++;
    if (u_bus.last_wait > worst_race_wait) worst_race_wait = u_bus.last_wait;
    // An address whose old content is unknown (never written since power-up)
    // is left to the RAM checker, which compares every RAM read with its shadow
    if (model.ram.exists(rel) && ram_before.exists(rel)) begin
      bit ok = 0;
      if (model.ram.exists(rel) && got[15:0] === model.ram[rel]) ok = 1;
      if (ram_before.exists(rel) && got[15:0] === ram_before[rel]) ok = 1;
      n_checks++;
      if (!ok) begin
        n_race_bad++;
        tb_error($sformatf(
                 "history read of %0d: 0x%04h is neither the old nor the new entry", rel, got[15:0]
                 ));
      end
    end
  end
endtask

task automatic test_hist_race();
  int n_sweeps = 24;
  start_traffic();
  u_clk.set_ratio(2.0, 3);
  configure(16, 1, 1);
  wr(R_TREND_N, 32'd2);
  wr(R_CTRL, 32'h1);
  randomize_paths(0, 0, 1.0);
  race_on = 1;
  fork
    race_reader();
  join_none
  for (int s = 0; s < n_sweeps; s++) begin
    ram_before = model.ram;
    for (int m = 0; m < NUM_MON; m++) u_paths.path[m].drift_step();
    sweep_and_check($sformatf("race sweep %0d", s), s % 4 == 0);
  end
  race_on = 0;
  cycles(100);
  check_all_hist("after the race");
  stop_traffic();
  $display(
      "hist_race: %0d history reads racing %0d records and trend updates, %0d held more than one cycle, worst wait %0d cycles (bound %0d), %0d neither old nor new",
      n_race_reads, n_sweeps, n_race_waited, worst_race_wait,
      (NUM_MON > model.trend_samples() ? NUM_MON : model.trend_samples()) + 2, n_race_bad);
  tb_check(n_race_waited > 0, "no read was held by the writer or the trend");
  tb_check(
      worst_race_wait <= (NUM_MON > model.trend_samples() ? NUM_MON : model.trend_samples()) + 2,
      "a history read waited longer than the specification's bound");
endtask

// ---------------------------------------------------------------------------
// core_clock_stop: core clock stopped in a sweep window and in a guard window
// ---------------------------------------------------------------------------
task automatic test_core_clock_stop();
  int timeouts_before;
  int sweeps_before;
  start_traffic();
  u_clk.set_ratio(1.0, 7);
  configure(64, 4, 16, 3000);
  wr(R_CTRL, 32'h1);
  randomize_paths(0, 0, 0.0);
  sweep_and_check("before the stop");
  check_events("before the stop");
  sweeps_before = model.n_sweeps_done;
  // Stop in the second window of a sweep
  wr(R_CMD, 32'h1);
  wait_sweep_window_open(1);
  cycles(20);
  u_clk.stop_core();
  cycles(3100);
  tb_check(model.n_aborts == 1, "sweep not aborted by the time-out");
  expect_codes_zero("after the time-out");
  check_state("after the time-out");
  check_events("after the time-out");
  u_clk.start_core();
  cycles(200);
  sweep_and_check("after the restart");
  check_events("after the restart");
  tb_check(model.n_sweeps_done == sweeps_before + 1, "no sweep after the restart");
  // Guard window with the clock stopped: CORE_CLOCK, repeated time-outs, recovery
  for (int m = 0; m < NUM_MON; m++) wr(R_WARN_CODE + m, 32'd1);
  wr(R_CTRL, 32'h5);
  wait_windows(3);
  timeouts_before = int'(n_timeouts);
  u_clk.stop_core();
  cycles(7000);
  tb_check(n_timeouts >= timeouts_before + 2, "guard windows did not time out");
  check_events("guard with the clock stopped", 7'h04);
  u_clk.start_core();
  wait_windows(4);
  wr(R_CTRL, 32'h1);
  wait_sweep_end();
  sweep_and_check("guard recovered, sweep");
  stop_traffic();
  $display(
      "core_clock_stop: %0d time-outs, %0d sweeps aborted, sweeps before and after the stops complete (%0d)",
      n_timeouts, model.n_aborts, model.n_sweeps_done);
endtask

// ---------------------------------------------------------------------------
// core_reset_window: core reset in a sweep window and in a guard window
// ---------------------------------------------------------------------------
task automatic test_core_reset_window();
  start_traffic();
  u_clk.set_ratio(0.5, 7);
  configure(64, 4, 16, 2000);
  wr(R_CTRL, 32'h1);
  randomize_paths(0, 0, 0.0);
  sweep_and_check("before the core reset");
  check_events("before the core reset");
  wr(R_CMD, 32'h1);
  wait_sweep_window_open(2);
  cycles(30);
  core_rst_ni = 1'b0;
  cycles(40);
  core_rst_ni = 1'b1;
  cycles(2100);
  tb_check(model.n_aborts == 1, "sweep not aborted after the core reset");
  expect_codes_zero("after the core reset");
  check_state("after the core reset");
  check_events("after the core reset");
  sweep_and_check("after the core reset");
  // Core reset in a guard window, and while idle
  for (int m = 0; m < NUM_MON; m++) wr(R_WARN_CODE + m, 32'(CODE_MAX));
  wr(R_CTRL, 32'h5);
  wait_windows(2);
  cycles(10);
  core_rst_ni = 1'b0;
  cycles(15);
  core_rst_ni = 1'b1;
  cycles(2200);
  wait_windows(3);
  wr(R_CTRL, 32'h1);
  wait_sweep_end();
  cycles(100);
  core_rst_ni = 1'b0;
  cycles(15);
  core_rst_ni = 1'b1;
  cycles(20);
  sweep_and_check("core reset while idle");
  check_events("end", 7'h7B);
  stop_traffic();
  $display("core_reset_window: %0d time-outs, %0d sweeps aborted, %0d sweeps complete", n_timeouts,
           model.n_aborts, model.n_sweeps_done);
endtask

// ---------------------------------------------------------------------------
// reset_in_sweep: block reset in a window and in a record
// ---------------------------------------------------------------------------
task automatic test_reset_in_sweep();
  start_traffic();
  u_clk.set_ratio(1.0, 5);
  configure(32, 2, 4);
  wr(R_CTRL, 32'h1);
  randomize_paths(0, 0, 0.5);
  sweep_and_check("first");
  sweep_and_check("second");
  // Reset in the third window; the bus is held idle (its lock) around the reset
  wr(R_CMD, 32'h1);
  wait_sweep_window_open(2);
  cycles(10);
  u_bus.lock.get(1);
  rst_ni = 1'b0;
  cycles(2);
  expect_codes_zero("in reset");
  cycles(3);
  model.reset();
  rst_ni = 1'b1;
  cycles(6);
  u_bus.lock.put(1);
  expect_codes_zero("after reset");
  check_state("after a reset in a window");
  check_events("after a reset in a window");
  configure(32, 2, 4);
  wr(R_CTRL, 32'h1);
  sweep_and_check("after the reset");
  // Reset in the record: a few edges after the last decision
  for (int k = 0; k < 3; k++) begin
    int done_before = model.n_sweeps_done;
    int slot = model.hist_ptr;
    int delay = rnd_range(0, NUM_MON > 1 ? NUM_MON - 1 : 0);
    wr(R_CMD, 32'h1);
    wait_sweep_window_open(DLY_BITS - 1);
    u_bus.lock.get(1);
    while (model.n_sweeps_done == done_before) @(negedge clk_i);
    cycles(delay);
    rst_ni = 1'b0;
    cycles(4);
    model.reset();
    // The slot being written holds a partial record, which no register shows
    for (int m = 0; m < NUM_MON; m++) model.ram.delete(model.hist_addr(m, slot));
    rst_ni = 1'b1;
    cycles(6);
    u_bus.lock.put(1);
    check_state($sformatf("after a reset %0d edges into record %0d", delay, k));
    configure(32, 2, 4);
    wr(R_CTRL, 32'h1);
    sweep_and_check($sformatf("after record reset %0d", k));
  end
  stop_traffic();
  $display("reset_in_sweep: resets in a window and in 3 records; %0d sweeps complete after them",
           model.n_sweeps_done);
endtask

// ---------------------------------------------------------------------------
// abort_sweep: CMD.ABORT and ENABLE 0 in each state
// ---------------------------------------------------------------------------
task automatic test_abort_sweep();
  start_traffic();
  u_clk.set_ratio(1.0, 5);
  configure(64, 12, 4);
  wr(R_CTRL, 32'h1);
  randomize_paths(0, 0, 0.0);
  sweep_and_check("before the aborts");
  check_events("before the aborts");
  // SWEEP_NOW again while the first request is pending (the guard holds the
  // start until its window closes, 8.1): one sweep
  wr(R_CTRL, 32'h5);
  while (u_dut.u_guard.busy_o !== 1'b1) @(negedge clk_i);
  wr(R_CMD, 32'h1);
  wr(R_CMD, 32'h1);
  wr(R_CTRL, 32'h1);
  wait_sweep_end();
  check_state("SWEEP_NOW while pending");
  check_events("SWEEP_NOW while pending");
  // In OPEN (settling)
  wr(R_CMD, 32'h1);
  wait_active();
  wr(R_CMD, 32'h2);
  cycles(4);
  expect_codes_zero("abort in OPEN");
  check_state("abort in OPEN");
  check_events("abort in OPEN");
  // In WAIT (window open), at several windows
  for (int k = 0; k < DLY_BITS; k++) begin
    wr(R_CMD, 32'h1);
    wait_sweep_window_open(k);
    cycles(rnd_range(2, 40));
    wr(R_CMD, 32'h2);
    cycles(4);
    expect_codes_zero($sformatf("abort in window %0d", k));
    check_state($sformatf("abort in window %0d", k));
    check_events($sformatf("abort in window %0d", k));
  end
  // ENABLE written 0 in a window
  wr(R_CMD, 32'h1);
  wait_sweep_window_open(1);
  cycles(10);
  wr(R_CTRL, 32'h0);
  cycles(4);
  expect_codes_zero("ENABLE 0");
  check_state("ENABLE 0");
  check_events("ENABLE 0");
  wr(R_CTRL, 32'h1);
  sweep_and_check("after the aborts");
  // Linear run aborted part way: the codes recorded stay
  wr(R_CTRL, 32'h3);
  wr(R_CMD, 32'h1);
  wait_sweep_window_open(3);
  cycles(5);
  wr(R_CMD, 32'h2);
  cycles(40);
  expect_codes_zero("linear abort");
  expect_rd(R_LIN_BASE, "LIN_BASE after a linear abort");
  check_state("linear abort");
  for (int c = 0; c < 3; c++)
    for (int m = 0; m < NUM_MON; m++)
      expect_rd(R_HIST + m * HIST_DEPTH + (model.lin_base + c) % HIST_DEPTH, $sformatf(
                "linear abort code %0d HIST[%0d]", c, m));
  check_events("linear abort");
  wr(R_CTRL, 32'h1);
  sweep_and_check("after the linear abort");
  // Linear run aborted while it waits for a record's acknowledge (REC):
  // that code's record completes, the codes recorded stay
  stop_traffic();
  wr(R_CTRL, 32'h3);
  wr(R_CMD, 32'h1);
  wait_sweep_window_open(2);
  while (u_dut.u_sweep.rec_linear_o !== 1'b1) @(negedge clk_i);
  wr(R_CMD, 32'h2);
  cycles(40);
  expect_codes_zero("linear abort in REC");
  expect_rd(R_LIN_BASE, "LIN_BASE after a linear abort in REC");
  check_state("linear abort in REC");
  for (int c = 0; c < 3; c++)
    for (int m = 0; m < NUM_MON; m++)
      expect_rd(R_HIST + m * HIST_DEPTH + (model.lin_base + c) % HIST_DEPTH, $sformatf(
                "linear abort in REC code %0d HIST[%0d]", c, m));
  check_events("linear abort in REC");
  wr(R_CTRL, 32'h1);
  sweep_and_check("after the linear abort in REC");
  $display(
      "abort_sweep: %0d aborts (OPEN, every window, ENABLE 0, linear, linear in REC), %0d sweeps complete",
      model.n_aborts, model.n_sweeps_done);
  tb_check(model.n_aborts == DLY_BITS + 4, "abort count");
endtask

// ---------------------------------------------------------------------------
// cnt_saturation: OBS_CYC above CNT_MAX
// ---------------------------------------------------------------------------
task automatic test_cnt_saturation();
  logic [31:0] got;
  bit clean;
  int n_stuck = (NUM_MON + 1) / 2;
  start_traffic();
  u_clk.set_ratio(2.0, 3);
  configure(5000, 2, 4095, 20000);
  wr(R_CTRL, 32'h1);
  for (int m = 0; m < NUM_MON; m++) begin
    slack_path p = u_paths.path[m];
    p.set_activity(PAT_LEN);
    p.set_slack(real'(CODE_MAX) + 1.0);
    p.stuck_viol = (m < n_stuck);
  end
  sweep_and_check("saturated sweep");
  for (int m = 0; m < NUM_MON; m++)
    tb_check(model.res_status[m] == (m < n_stuck ? M_NO_SLACK : M_BEYOND_RANGE),
             "saturated monitor status");
  check_events("saturated sweep");
  // Guard: a saturated count violates even at VIOL_LIMIT = CNT_MAX
  wr(R_VIOL_LIMIT, 32'd4095);
  wr(R_DEBOUNCE, 32'd1);
  for (int m = 0; m < NUM_MON; m++) wr(R_WARN_CODE + m, 32'd1);
  wr(R_CTRL, 32'h5);
  wait_windows(2);
  check_warn_state("saturated guard");
  wr(R_CNT_SEL, 32'd0);
  read_after_done(R_CNT_LAST, got, clean);
  if (clean) begin
    n_checks++;
    if (got !== {4'd0, 12'd4095, 4'd0, 12'd4095})
      tb_error($sformatf("CNT_LAST 0x%08h in saturation, expected 4095 and 4095", got));
  end
  wr(R_CTRL, 32'h1);
  wait_sweep_end();
  check_events("saturated guard");
  stop_traffic();
  $display(
      "cnt_saturation: OBS_CYC 5000, %0d stuck monitors NO_SLACK, %0d BEYOND_RANGE at MIN_ACT 4095, warnings 0x%0h",
      n_stuck, NUM_MON - n_stuck, model.warn_bits());
  tb_check(model.warn_bits() != 0, "no warning from saturated counts");
endtask

// ---------------------------------------------------------------------------
// shadow_write: codes, mask and window length written during windows
// ---------------------------------------------------------------------------
task automatic wait_guard_window_open(int limit = 200000);
  int n = 0;
  while (!(win_open_seen && !open_owner_sweep && edge_now > open_edge + 5)) begin
    @(negedge clk_i);
    if (++n > limit) begin
      tb_error("no guard window opened");
      return;
    end
  end
endtask

task automatic test_shadow_write();
  int n_writes = 0;
  start_traffic();
  u_clk.set_ratio(1.0, 5);
  configure(128, 4, 16);
  wr(R_CTRL, 32'h1);
  randomize_paths(0, 0, 0.0);
  sweep_and_check("first");
  wr(R_CTRL, 32'h5);
  for (int k = 0; k < 24; k++) begin
    wait_guard_window_open();
    case (k % 5)
      0: wr(R_WARN_CODE + rnd_range(0, NUM_MON - 1), 32'(rnd_range(0, CODE_MAX)));
      1: wr(R_MON_EN, $urandom);
      2: wr(R_WARN_AUTO, $urandom);
      3: wr(R_GUARD_MARGIN, 32'(rnd_range(0, 3)));
      default: wr(R_OBS_CYC, 32'(rnd_range(40, 200)));
    endcase
    n_writes++;
    wait_windows(1);
  end
  // MON_EN written in a sweep: the sweep keeps the mask latched at its start
  wr(R_MON_EN, 32'hFFFF_FFFF);
  wr(R_CTRL, 32'h1);
  wait_sweep_end();
  wr(R_CMD, 32'h1);
  wait_sweep_window_open(1);
  wr(R_MON_EN, 32'h1);
  wait_sweep_end();
  check_state("mask written in a sweep");
  check_last_slot("mask written in a sweep");
  stop_traffic();
  $display(
      "shadow_write: %0d writes during guard windows, each window's codes as at its opening, lengths as at its toggle; %0d windows",
      n_writes, n_windows_seen);
endtask

// ---------------------------------------------------------------------------
// bus_random: random register traffic with sweeps and guard, lanes and readback
// ---------------------------------------------------------------------------
task automatic test_bus_random();
  int rw_regs[] = '{
      R_SWEEP_PERIOD,
      R_OBS_CYC,
      R_MIN_ACT,
      R_SETTLE_CYC,
      R_WIN_TIMEOUT,
      R_MON_EN,
      R_WARN_AUTO,
      R_VIOL_LIMIT,
      R_DEBOUNCE,
      R_WARN_CLEAR,
      R_GUARD_MARGIN,
      R_ALARM_CODE,
      R_TREND_N,
      R_ALARM_SWEEPS,
      R_IRQ_EN,
      R_CNT_SEL
  };
  start_traffic();
  expect_rd(R_ID, "ID");
  expect_rd(R_CMD, "CMD (write-only) reads 0");
  // Reset values
  foreach (rw_regs[k]) expect_rd(rw_regs[k], "reset value");
  check_state("reset");
  // Lane writes and readback (configuration left sane afterwards)
  for (int k = 0; k < 200; k++) begin
    int addr = rw_regs[rnd_range(0, rw_regs.size()-1)];
    if (rnd_chance(30)) addr = R_WARN_CODE + rnd_range(0, NUM_MON - 1);
    wr(addr, $urandom, 4'($urandom));
    expect_rd(addr, "lane write readback");
  end
  for (int k = 0; k < 100; k++) begin
    int addr = rnd_range(0, 'h3FFF);
    if (addr == R_CMD || addr == R_CTRL || addr == R_EVENTS || addr == R_WARN || addr == R_STATUS ||
        addr == R_CNT_LAST || addr == R_WINDOWS)
      addr = R_ID;
    if (addr >= R_HIST) continue;
    wr(addr, $urandom);
    expect_rd(addr, "random write readback");
  end
  configure(48, 3, 8);
  wr(R_SWEEP_PERIOD, 0);
  wr(R_MON_EN, 32'hFFFF_FFFF);
  wr(R_WARN_AUTO, 0);
  wr(R_TREND_N, 0);
  wr(R_ALARM_CODE, 1);
  wr(R_ALARM_SWEEPS, 16);
  wr(R_VIOL_LIMIT, 0);
  wr(R_DEBOUNCE, 0);  // acts as 1 (section 13.2)
  wr(R_WARN_CLEAR, 4);
  wr(R_CNT_SEL, 0);
  for (int m = 0; m < NUM_MON; m++) wr(R_WARN_CODE + m, 32'(rnd_range(1, CODE_MAX)));
  u_clk.set_ratio(0.75, 9);
  randomize_paths(5, 5, 0.5);
  for (int s = 0; s < 10; s++) begin
    wr(R_CTRL, s % 3 == 2 ? 32'h7 : 32'h5);
    wait_windows(rnd_range(1, 4));
    sweep_and_check($sformatf("random sweep %0d", s));
    check_events($sformatf("random sweep %0d", s), 7'h67);
  end
  // CNT_SEL beyond the monitors: CNT_LAST taken as 0 at each done (13.2),
  // with the guard off so that the sweep's last window is the last done
  wr(R_CTRL, 32'h1);
  wr(R_CNT_SEL, 32'(31));
  sweep_and_check("CNT_SEL 31");
  expect_rd(R_CNT_LAST, "CNT_LAST with CNT_SEL 31");
  wr(R_CNT_SEL, 0);
  sweep_and_check("CNT_SEL 0");
  expect_rd(R_CNT_LAST, "CNT_LAST with CNT_SEL 0");
  stop_traffic();
  $display(
      "bus_random: %0d reads and %0d writes in the background, %0d reads and %0d writes in all",
      n_traffic_reads, n_traffic_writes, u_bus.n_reads, u_bus.n_writes);
endtask

// ---------------------------------------------------------------------------
// timeout_lowered: WIN_TIMEOUT written during a window, which acts at once
// (section 13.1): to or below the running timer, the window times out at the
// edge after the write's accepting edge; above it, at the new bound
// (section 7); a sweep so closed aborts (section 12), a guard window is
// discarded
// ---------------------------------------------------------------------------
localparam int TL_OBS = 200;  // window length, core cycles
localparam int TL_TIMEOUT = 5000;  // the bound outside the lowered windows
int tl_n_below = 0, tl_n_equal = 0, tl_n_above = 0, tl_n_done = 0, tl_n_guard = 0;
int tl_n_busy_checked = 0;
// The cases, run from one loop: sweep window (-1: a guard window), timer in
// the cycle after the write's accepting edge, value written
string tl_what[$];
int tl_window[$], tl_timer[$], tl_value[$];

function automatic void tl_plan(string what, int window, int t_force, int value);
  tl_what.push_back(what);
  tl_window.push_back(window);
  tl_timer.push_back(t_force);
  tl_value.push_back(value);
endfunction

// A write while the test holds the bus lock, just after a falling edge:
// accepted at the next rising edge
task automatic wr_locked(int addr, logic [31:0] data);
  u_bus.write_now(addr, data);
  void'(model.write(addr, data, 4'hF));
endtask

// STATUS with no sweep, no guard window, no record and trend idle (13.2):
// only CROSS_BUSY (the abandoned window still out) and SLACK_WARN may be set
task automatic tl_expect_status(string what, bit cross_busy, bit locked);
  logic [31:0] got, exp;
  exp = (32'(cross_busy) << 6) | (32'(model.warn_bits() != 0) << 7);
  if (locked) u_bus.read_now(R_STATUS, got);
  else rd(R_STATUS, got);
  n_checks++;
  if (got !== exp)
    tb_error($sformatf("%s: STATUS 0x%02h, specification gives 0x%02h", what, got, exp));
endtask

// After a time-out: the abandoned window returns (CROSS_BUSY falls), and
// its done is discarded (WINDOWS unchanged)
task automatic tl_wait_cross_idle(string what);
  logic [31:0] got;
  int n = 0;
  do begin
    cycles(4);
    rd(R_STATUS, got);
    n++;
  end while (got[6] === 1'b1 && n < 200);
  if (got[6] !== 1'b0) tb_error($sformatf("%s: the crossing stayed busy", what));
  tl_expect_status({what, ", crossing idle"}, 0, 0);
  expect_rd(R_WINDOWS, {what, " WINDOWS"});
endtask

// The edge at which the window opened at o_edge closes by its time-out when
// WIN_TIMEOUT = value is accepted at w_edge with the timer at t_force in the
// next cycle (section 7: the first cycle with timer + 1 >= max(value, 16))
function automatic longint tl_expected_close(longint w_edge, int t_force, int value);
  int bound = int'(m_max(value, TIMEOUT_MIN));
  return (t_force + 1 >= bound) ? w_edge + 1 : w_edge + (bound - t_force);
endfunction

// Window closed where the specification says; counts the kind of write
task automatic tl_check_close(string what, longint o_edge, longint w_edge, int t_force, int value,
                              longint tmo_before);
  longint exp_edge = tl_expected_close(w_edge, t_force, value);
  int bound = int'(m_max(value, TIMEOUT_MIN));
  tb_check(n_timeouts == tmo_before + 1 && last_tout_open_edge == o_edge, $sformatf(
           "%s: the window did not close by a time-out", what));
  tb_check(last_tout_edge == exp_edge, $sformatf(
           "%s: time-out %0d edges after the accepting edge of WIN_TIMEOUT = %0d (timer %0d), the specification gives %0d",
           what,
           last_tout_edge - w_edge,
           value,
           t_force,
           exp_edge - w_edge
           ));
  if (t_force + 1 > bound) tl_n_below++;
  else if (t_force + 1 == bound) tl_n_equal++;
  else tl_n_above++;
endtask

// With the bus lock held and the window that opened at o_edge at timer
// t_force - 1: WIN_TIMEOUT = value accepted at the next edge (the timer
// t_force in the cycle after it), then the wait for that window to close
task automatic tl_write_and_wait(string what, longint o_edge, int t_force, int value,
                                 output longint w_edge);
  int n = 0;
  wr_locked(R_WIN_TIMEOUT, 32'(value));
  w_edge = wt_write_edge;
  tb_check(wt_write_timer == t_force, $sformatf(
           "%s: the write landed with the timer at %0d, planned %0d", what, wt_write_timer, t_force
           ));
  while (win_open_seen && open_edge == o_edge && n < 100000) begin
    @(negedge clk_i);
    n++;
  end
endtask

// Sweep window k of a commanded sweep: WIN_TIMEOUT = value accepted at the
// edge after which the timer is t_force. The bus lock is held from the
// command on, so the write lands at that edge and no other command comes
// between.
task automatic tl_sweep_case(string what, int k, int t_force, int value);
  longint o_edge, w_edge, tmo_before, exp_edge;
  int aborts_before, done_before, windows_before;
  int done_by;
  bit by_done;
  int n = 0;
  k = k % DLY_BITS;
  // A done comes by O + (OBS_CYC + 2) Tc + 3 Tclk (section 8.5)
  done_by = int'(real'(TL_OBS + 2) * core_period_ps() / TCLK_PS) + 4;
  aborts_before = model.n_aborts;
  done_before = model.n_sweeps_done;
  u_bus.lock.get(1);
  @(negedge clk_i);
  wr_locked(R_CMD, 32'h1);
  while (!(win_open_seen && open_owner_sweep && model.sw_windows == k && win_timer == t_force - 1))
  begin
    @(negedge clk_i);
    if (++n > 200000) begin
      tb_error($sformatf("%s: sweep window %0d never reached timer %0d", what, k, t_force - 1));
      u_bus.lock.put(1);
      return;
    end
  end
  o_edge = open_edge;
  tmo_before = n_timeouts;
  windows_before = model.windows;
  tl_write_and_wait(what, o_edge, t_force, value, w_edge);
  exp_edge = tl_expected_close(w_edge, t_force, value);
  by_done  = exp_edge - o_edge > done_by;
  if (by_done) begin
    // The new bound lies beyond the window's done: the window completes and
    // the sweep goes on
    tb_check(n_timeouts == tmo_before && model.windows == windows_before + 1, $sformatf(
             "%s: the window did not complete by its done before the bound %0d", what, value));
    tl_n_done++;
    wr_locked(R_WIN_TIMEOUT, 32'(TL_TIMEOUT));
    u_bus.lock.put(1);
    wait_sweep_end();
  end else begin
    if (exp_edge - o_edge > done_by - 30)
      tb_error($sformatf("%s: planned time-out too close to the window's done", what));
    tl_check_close(what, o_edge, w_edge, t_force, value, tmo_before);
    tb_check(model.n_aborts == aborts_before + 1 && !model.in_sweep, $sformatf(
             "%s: the time-out did not abort the sweep", what));
    // The bound back before anything asks for a window; the sweep requests
    // codes and enables 0 in ABORT (section 8.2), and the idle guard 0 as well
    wr_locked(R_WIN_TIMEOUT, 32'(TL_TIMEOUT));
    @(negedge clk_i);
    expect_codes_zero(what);
    // The abandoned window counts until at least O + (OBS_CYC - 1) Tc
    if (edge_now + 2 - o_edge < TL_OBS - 10) begin
      tl_expect_status({what, ", window abandoned"}, 1, 1);
      tl_n_busy_checked++;
    end
    u_bus.lock.put(1);
    n_checks++;
    if (!model.events[E_SWEEP_ABORT] || !model.events[E_CORE_CLOCK] || model.events[E_SWEEP_DONE])
      tb_error(
          $sformatf(
          "%s: model events 0x%02h, section 12 gives SWEEP_ABORT and CORE_CLOCK", what, model.events
          ));
  end
  // RESULT, minima, trend and history as the model has them: after an
  // abort unchanged (section 12)
  check_events(what);
  check_state(what);
  check_last_slot(what);
  if (!by_done) begin
    tl_wait_cross_idle(what);
    expect_codes_zero({what, ", crossing idle"});
    sweep_and_check({what, ", the next sweep"});
    check_events({what, ", the next sweep"});
  end
  tb_check(model.n_sweeps_done == done_before + 1, $sformatf(
           "%s: no complete sweep in the case", what));
endtask

// A guard window (CTRL has GUARD_EN): the same write; the time-out discards
// the window (CORE_CLOCK only, WINDOWS and the guard's verdicts unchanged)
task automatic tl_guard_case(string what, int t_force, int value);
  longint o_edge, w_edge, tmo_before;
  int windows_before, guard_before;
  int n = 0;
  wr(R_CTRL, 32'h5);
  u_bus.lock.get(1);
  @(negedge clk_i);
  wr_locked(R_EVENTS, 32'h7F);
  while (!(win_open_seen && !open_owner_sweep && win_timer == t_force - 1)) begin
    @(negedge clk_i);
    if (++n > 200000) begin
      tb_error($sformatf("%s: no guard window reached timer %0d", what, t_force - 1));
      u_bus.lock.put(1);
      return;
    end
  end
  o_edge = open_edge;
  tmo_before = n_timeouts;
  windows_before = model.windows;
  guard_before = model.n_guard_windows;
  tl_write_and_wait(what, o_edge, t_force, value, w_edge);
  tl_check_close(what, o_edge, w_edge, t_force, value, tmo_before);
  tl_n_guard++;
  // The bound back and the guard stopped before its next request, held by
  // the busy crossing, could time out
  wr_locked(R_WIN_TIMEOUT, 32'(TL_TIMEOUT));
  wr_locked(R_CTRL, 32'h1);
  // Without run the guard requests codes and enables 0 (section 9)
  cycles(4);
  expect_codes_zero(what);
  if (edge_now + 2 - o_edge < TL_OBS - 10) begin
    tl_expect_status({what, ", window abandoned"}, 1, 1);
    tl_n_busy_checked++;
  end
  u_bus.lock.put(1);
  tb_check(model.windows == windows_before && model.n_guard_windows == guard_before, $sformatf(
           "%s: the timed-out guard window was evaluated", what));
  n_checks++;
  if (!model.events[E_CORE_CLOCK] || model.events[E_SWEEP_ABORT])
    tb_error($sformatf("%s: model events 0x%02h, section 12 gives CORE_CLOCK", what, model.events));
  check_events(what);
  tl_wait_cross_idle(what);
  expect_rd(R_WARN, {what, " WARN"});
  expect_rd(R_CNT_LAST, {what, " CNT_LAST"});
  check_state(what);
endtask

task automatic test_timeout_lowered();
  int n_random = 6;
  void'($value$plusargs("cases=%d", n_random));
  start_traffic();
  u_clk.set_ratio(1.0, 7);
  // The known input: OBS_CYC 200, SETTLE_CYC 1, WIN_TIMEOUT 5,000, SAR
  configure(TL_OBS, 1, 16, TL_TIMEOUT);
  wr(R_CTRL, 32'h1);
  randomize_paths(0, 0, 0.3);
  sweep_and_check("before the writes");
  check_events("before the writes");
  // To or below the timer: the time-out at the edge after the accepting edge
  tl_plan("20 under timer 64, window 0", 0, 64, 20);
  tl_plan("0 (acts as 16) under timer 37, window 1", 1, 37, 0);
  tl_plan("timer + 1 = 102 at timer 101, window 2", 2, 101, 102);
  tl_plan("15 (acts as 16) under timer 150, window 3", 3, 150, 15);
  tl_plan("5 (acts as 16) at timer 15, window 4", 4, 15, 5);
  tl_plan("16 at timer 16, window 0", 0, 16, 16);
  // Above the timer: at the new bound, not the old one
  tl_plan("timer + 2 = 42 at timer 40, window 1", 1, 40, 42);
  tl_plan("120 above timer 50, window 2", 2, 50, 120);
  tl_plan("3 (acts as 16) at timer 8, window 0", 0, 8, 3);
  // Above the window's done: it completes, the sweep goes on
  tl_plan("1,000 above timer 30, window 3", 3, 30, 1000);
  for (int c = 0; c < n_random; c++) begin
    int k = rnd_range(0, DLY_BITS - 1);
    int t = rnd_range(16, 160);
    int v;
    case (c % 3)
      0: v = rnd_range(0, t);
      1: v = t + 1;
      default: v = rnd_range(t + 2, 170);
    endcase
    tl_plan($sformatf("random %0d: %0d at timer %0d, window %0d", c, v, t, k), k, t, v);
  end
  // Guard windows between sweeps (window -1)
  tl_plan("guard: 40 under timer 70", -1, 70, 40);
  tl_plan("guard: 7 (acts as 16) under timer 45", -1, 45, 7);
  tl_plan("guard: timer + 1 = 61 at timer 60", -1, 60, 61);
  tl_plan("guard: 90 above timer 30", -1, 30, 90);
  for (int m = 0; m < NUM_MON; m++) wr(R_WARN_CODE + m, 32'(rnd_range(1, CODE_MAX)));
  foreach (tl_what[c]) begin
    if (tl_window[c] >= 0) tl_sweep_case(tl_what[c], tl_window[c], tl_timer[c], tl_value[c]);
    else tl_guard_case(tl_what[c], tl_timer[c], tl_value[c]);
  end
  // Guard windows run whole again, then a last sweep
  wr(R_CTRL, 32'h5);
  wait_windows(3);
  wr(R_CTRL, 32'h1);
  wait_sweep_end();
  cycles(300);
  sweep_and_check("after the guard cases");
  check_events("after the guard cases");
  check_all_hist("end");
  stop_traffic();
  $display(
      "timeout_lowered: WIN_TIMEOUT written in %0d windows: %0d at or below the timer, %0d to timer + 1, %0d above it (time-out at the new bound), %0d beyond the done (completed); %0d of them guard windows; %0d sweeps aborted, %0d complete; %0d STATUS reads with the abandoned window out",
      tl_n_below + tl_n_equal + tl_n_above + tl_n_done, tl_n_below, tl_n_equal, tl_n_above,
      tl_n_done, tl_n_guard, model.n_aborts, model.n_sweeps_done, tl_n_busy_checked);
  tb_check(
      tl_n_below >= 4 && tl_n_equal >= 2 && tl_n_above >= 2 && tl_n_done >= 1 &&
               tl_n_guard >= 2 && tl_n_busy_checked >= 4,
      "a case of the plan was not reached");
  tb_check(n_tmo_past_bound >= 4, "fewer than 4 time-outs with the timer past a lowered bound");
endtask
