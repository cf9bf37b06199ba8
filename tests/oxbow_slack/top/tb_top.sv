// tb_top: top-level bench of oxbow_slack. Two asynchronous clocks, the
// monitored paths of oxbow_slack_path_pkg on viol_i/act_i, an Avalon-MM
// master, and a window observer that hands every completed window (the
// inputs at the core edges the window counted) to the reference model of
// oxbow_slack_model_pkg. Tests by +test=<name>; each prints its figures and
// ends with TEST PASSED or TEST FAILED.
module tb_top #(
    parameter int NUM_MON    = 16,
    parameter int DLY_BITS   = 5,
    parameter int HIST_DEPTH = 64
);
  import oxbow_slack_model_pkg::*;
  import oxbow_slack_path_pkg::*;
  import oxbow_slack_tb_pkg::*;

  localparam int CODE_MAX = (1 << DLY_BITS) - 1;
  localparam real TCLK_PS = 20000.0;
  localparam int WIN_TIMEOUT_RESET = 16384;  // section 13.2
  localparam int TIMEOUT_MIN = 16;  // WIN_TIMEOUT below 16 acts as 16 (13.2)

  // ---------------------------------------------------------------------------
  // Signals, design and bench components
  // ---------------------------------------------------------------------------
  logic                             clk_i;
  logic                             core_clk_i;
  logic                             rst_ni;
  logic                             core_rst_ni;
  logic [NUM_MON-1:0]               viol_i;
  logic [NUM_MON-1:0]               act_i;
  logic [NUM_MON-1:0][DLY_BITS-1:0] dly_code_o;
  logic [NUM_MON-1:0]               mon_en_o;
  logic [       13:0]               avs_address_i;
  logic                             avs_read_i;
  logic                             avs_write_i;
  logic [       31:0]               avs_writedata_i;
  logic [        3:0]               avs_byteenable_i;
  logic [       31:0]               avs_readdata_o;
  logic                             avs_readdatavalid_o;
  logic                             avs_waitrequest_o;
  logic                             irq_o;
  logic                             slack_warn_o;
  logic                             count_edge_probe;

  oxbow_slack #(
      .NUM_MON   (NUM_MON),
      .DLY_BITS  (DLY_BITS),
      .HIST_DEPTH(HIST_DEPTH)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .core_clk_i         (core_clk_i),
      .core_rst_ni        (core_rst_ni),
      .viol_i             (viol_i),
      .act_i              (act_i),
      .dly_code_o         (dly_code_o),
      .mon_en_o           (mon_en_o),
      .avs_address_i      (avs_address_i),
      .avs_read_i         (avs_read_i),
      .avs_write_i        (avs_write_i),
      .avs_writedata_i    (avs_writedata_i),
      .avs_byteenable_i   (avs_byteenable_i),
      .avs_readdata_o     (avs_readdata_o),
      .avs_readdatavalid_o(avs_readdatavalid_o),
      .avs_waitrequest_o  (avs_waitrequest_o),
      .irq_o              (irq_o),
      .slack_warn_o       (slack_warn_o)
  );

  oxl_tb_clocks u_clk (
      .clk_o     (clk_i),
      .core_clk_o(core_clk_i)
  );

  oxl_tb_bus #(
      .AW(14)
  ) u_bus (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .address_o      (avs_address_i),
      .read_o         (avs_read_i),
      .write_o        (avs_write_i),
      .writedata_o    (avs_writedata_i),
      .byteenable_o   (avs_byteenable_i),
      .readdata_i     (avs_readdata_o),
      .readdatavalid_i(avs_readdatavalid_o),
      .waitrequest_i  (avs_waitrequest_o)
  );

  // The specification names u_core_count.count_edge as the probe of the
  // counted core edges (section 6.1)
  assign count_edge_probe = u_dut.u_core_count.count_edge;

  oxl_tb_paths #(
      .NUM_MON (NUM_MON),
      .DLY_BITS(DLY_BITS)
  ) u_paths (
      .core_clk_i   (core_clk_i),
      .window_open_i(count_edge_probe),
      .dly_code_i   (dly_code_o),
      .mon_en_i     (mon_en_o),
      .viol_o       (viol_i),
      .act_o        (act_i)
  );

  slack_model model;
  string test_name;
  longint watchdog_limit = 3_000_000;

  always @(posedge clk_i) begin
    if (edge_now > watchdog_limit) begin
      $display("%%Error-TB watchdog: %0d clk_i cycles without the test finishing", watchdog_limit);
      $display("TEST FAILED: %s (watchdog)", test_name);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Window observer. Core side: runs of counted edges with the inputs the
  // bench drove at them. Clk side: opening edges (dly_drive opened_o), the
  // decision edge (dly_drive done_o) and time-outs, each given to the model.
  // ---------------------------------------------------------------------------
  typedef struct {
    realtime t_start;
    realtime t_last;
    int n_edges;
    longint viol[32];
    longint act[32];
    int version[32];  // path versions at the start edge
  } run_t;
  run_t runs[$];
  bit prev_ce = 0;

  always @(posedge core_clk_i) begin
    bit ce;
    ce = (count_edge_probe === 1'b1);
    if (ce) begin
      if (!prev_ce) begin
        run_t r;
        r.t_start = $realtime;
        r.n_edges = 0;
        for (int m = 0; m < NUM_MON; m++) r.version[m] = u_paths.path[m].version;
        for (int m = 0; m < 32; m++) begin
          r.viol[m] = 0;
          r.act[m]  = 0;
        end
        runs.push_back(r);
        if (runs.size() > 8) void'(runs.pop_front());
      end
      runs[$].n_edges++;
      runs[$].t_last = $realtime;
      for (int m = 0; m < NUM_MON; m++) begin
        runs[$].viol[m] += longint'(viol_i[m] === 1'b1);
        runs[$].act[m] += longint'(act_i[m] === 1'b1);
      end
    end
    prev_ce = ce;
  end

  // Window figures
  bit win_open_seen = 0;
  longint open_edge = 0;
  realtime open_time = 0;
  int open_obs = 0;
  bit open_owner_sweep = 0;
  int open_guard_code[32];
  bit open_guard_en[32];
  longint n_windows_seen = 0, n_counted_edges = 0, n_count_mismatch = 0, n_len_mismatch = 0;
  longint n_pattern_checked = 0, n_pattern_mismatch = 0;
  longint n_timeouts = 0, n_orphan_runs = 0;
  bit check_guard_codes = 1;
  bit pattern_check = 1;
  // Sweep timing
  realtime last_decision_time = 0;
  realtime sweep_start_time = 0;
  longint sweep_start_edge = 0;
  real worst_overhead = -1.0e9;  // window cost less OBS_CYC Tc and SETTLE_CYC Tclk, in Tclk
  int n_cost_windows = 0;
  bit prev_active = 0;
  longint n_sweep_starts = 0;
  longint last_start_edge = -1;
  longint start_edges[$];
  // Warning latency
  realtime pending_warn_close = -1;
  real worst_warn_latency = -1.0;
  int n_warn_latency = 0;
  realtime last_window_close = 0;
  bit prev_warn_out = 0;
  longint last_done_edge = -1;
  // Window time-out (sections 7 and 13.1): WIN_TIMEOUT as the bus wrote it,
  // taken at each write's accepting edge, so wt_reg is the bound in force in
  // the cycle after that edge; win_timer is the window timer of the cycle
  // that ends at the next edge (0 after the opening edge, one more at each
  // edge the window stays open), counted from the bench's own view of the
  // opening edge
  int wt_reg = WIN_TIMEOUT_RESET;
  longint win_timer = 0;
  bit tmo_late_seen = 0;  // this window's late time-out already reported
  longint n_timer_cycles = 0;  // window cycles checked against the bound in force
  longint n_tmo_past_bound = 0;  // time-outs with timer + 1 above the bound in force
  longint n_tmo_at_bound = 0;  // time-outs with timer + 1 equal to it
  longint n_wt_writes = 0, n_wt_writes_in_window = 0;
  longint wt_write_edge = -1;  // accepting edge of the last WIN_TIMEOUT write
  longint wt_write_timer = -1;  // window timer in the cycle after it (-1: no window)
  longint last_tout_edge = -1;  // edge of the last window time-out
  longint last_tout_open_edge = -1;  // opening edge of that window
  m_window last_window;
  // OBS_CYC reaches the crossing (obs_q) at the first idle edge after the
  // accepting edge: a toggle one edge after the write still counts the old value
  int obs_before = 256;
  realtime obs_write_time = -1.0e12;


  // A WIN_TIMEOUT write accepted at this edge (values before it)
  function automatic bit wt_accepting();
    return avs_write_i === 1'b1 && avs_waitrequest_o !== 1'b1 &&
        int'(avs_address_i) == R_WIN_TIMEOUT;
  endfunction

  // A CMD.ABORT or an ENABLE-0 write accepted at this edge (values before it)
  function automatic bit abort_accepting();
    if (avs_write_i !== 1'b1 || avs_waitrequest_o === 1'b1) return 0;
    if (int'(avs_address_i) == R_CMD && avs_byteenable_i[0] && avs_writedata_i[1]) return 1;
    if (int'(avs_address_i) == R_CTRL && avs_byteenable_i[0] && !avs_writedata_i[0]) return 1;
    return 0;
  endfunction

  function automatic real core_period_ps();
    return real'(u_clk.core_half_ps + u_clk.core_half_lo_ps);
  endfunction

  always @(posedge clk_i) begin
    bit opened, done, tout, active, abandon;
    abandon = (u_dut.u_dly_drive.abandon_o === 1'b1);
    opened = (u_dut.u_dly_drive.opened_o === 1'b1);
    done = (u_dut.u_dly_drive.done_o === 1'b1);
    tout = (u_dut.u_dly_drive.timeout_o === 1'b1);
    active = (u_dut.u_sweep.active_o === 1'b1);
    if (rst_ni !== 1'b1) begin
      win_open_seen = 0;
      prev_active   = 0;
      wt_reg        = WIN_TIMEOUT_RESET;
    end else begin
      // Time-out of an open window (section 7): due in the cycle with
      // timer + 1 >= max(WIN_TIMEOUT, 16) and no done, WIN_TIMEOUT being the
      // value in force in that cycle (13.1: a write acts at once, so it may
      // lower the bound to or below the running timer); never earlier
      if (win_open_seen) begin
        longint bound;
        bit due;
        bound = m_max(wt_reg, TIMEOUT_MIN);
        due   = (win_timer + 1 >= bound) && !done;
        n_timer_cycles++;
        if (tout && !due)
          tb_error($sformatf(
                   "window time-out %0d edges after opening, timer %0d: early, the bound in force is %0d (WIN_TIMEOUT %0d)",
                   edge_now - open_edge,
                   win_timer,
                   bound,
                   wt_reg
                   ));
        else if (due && !tout && !tmo_late_seen) begin
          tmo_late_seen = 1;
          tb_error($sformatf(
                   "no window time-out %0d edges after opening, timer %0d: late, the bound in force is %0d (WIN_TIMEOUT %0d)",
                   edge_now - open_edge,
                   win_timer,
                   bound,
                   wt_reg
                   ));
        end
        if (tout && due) begin
          if (win_timer + 1 > bound) n_tmo_past_bound++;
          else n_tmo_at_bound++;
        end
      end
      // Sweep start edge S: the sweep leaves IDLE
      if (active && !prev_active) begin
        // 8.1: a sweep starts only with the guard without a window in flight,
        // and opens its own window only after a settle time
        if (u_dut.u_dly_drive.win_open_o === 1'b1)
          tb_error("a sweep started with a window open (section 8.1)");
        if (model.sweep_period != 0 && !model.pending) model.pending = 1;  // the timer's request
        model.sweep_start();
        sweep_start_time   = $realtime;
        sweep_start_edge   = edge_now;
        last_decision_time = $realtime;
        n_sweep_starts++;
        start_edges.push_back(edge_now);
      end
      if (done && win_open_seen) begin
        // Decision edge D of the open window
        m_window w;
        int idx;
        w   = new();
        idx = -1;
        for (int r = runs.size() - 1; r >= 0; r--)
        if (runs[r].t_start > open_time) begin
          if (idx >= 0) n_orphan_runs++;
          idx = r;
        end
        w.sweep_owner = open_owner_sweep;
        for (int m = 0; m < 32; m++) begin
          w.code[m] = (m < NUM_MON) ? int'(dly_code_o[m]) : 0;
          w.en[m]   = (m < NUM_MON) ? mon_en_o[m] : 0;
          w.viol[m] = 0;
          w.act[m]  = 0;
        end
        if (idx < 0) tb_error("decision edge without a counted window since the opening edge");
        else begin
          w.n_edges = runs[idx].n_edges;
          for (int m = 0; m < NUM_MON; m++) begin
            w.viol[m] = runs[idx].viol[m];
            w.act[m]  = runs[idx].act[m];
          end
          last_window_close = runs[idx].t_last;
          n_windows_seen++;
          n_counted_edges += w.n_edges;
          if (w.n_edges != m_max(open_obs, 1)) begin
            n_len_mismatch++;
            tb_error($sformatf(
                     "window counted %0d core edges, OBS_CYC at its toggle gives %0d",
                     w.n_edges,
                     m_max(
                         open_obs, 1
                     )
                     ));
          end
          // The design's count word at done against the inputs at the counted edges
          for (int m = 0; m < NUM_MON; m++) begin
            longint ev, ea;
            ev = m_min(w.viol[m], M_CNT_MAX);
            ea = m_min(w.act[m], M_CNT_MAX);
            if (u_dut.u_core_count.viol_cnt_o[m] !== 12'(ev) ||
                u_dut.u_core_count.act_cnt_o[m] !== 12'(ea)) begin
              n_count_mismatch++;
              tb_error($sformatf(
                       "window %0d monitor %0d: counts viol %0d act %0d, bench counted %0d %0d",
                       n_windows_seen,
                       m,
                       u_dut.u_core_count.viol_cnt_o[m],
                       u_dut.u_core_count.act_cnt_o[m],
                       ev,
                       ea
                       ));
            end
            // Periodic patterns: the counts follow from the pattern alone
            if (pattern_check && u_paths.path[m].periodic && !u_paths.path[m].pending &&
                u_paths.path[m].version == runs[idx].version[m] && w.n_edges % PAT_LEN == 0) begin
              longint pv, pa;
              if (w.en[m]) u_paths.path[m].window_counts(w.code[m], w.n_edges, pv, pa);
              else begin
                pv = 0;
                pa = 0;
              end
              n_pattern_checked++;
              if (pv != w.viol[m] || pa != w.act[m]) begin
                n_pattern_mismatch++;
                tb_error($sformatf(
                         "window %0d monitor %0d: %0d violations and %0d active edges counted, the path pattern gives %0d and %0d",
                         n_windows_seen,
                         m,
                         w.viol[m],
                         w.act[m],
                         pv,
                         pa
                         ));
              end
            end
          end
        end
        if (open_owner_sweep) begin
          real cost, overhead, settle_eff;
          settle_eff = real'(m_max(model.settle_cyc, 1));
          cost = ($realtime - last_decision_time) / 1ps;
          overhead = (cost - real'(m_max(open_obs, 1)) * core_period_ps() - settle_eff * TCLK_PS) /
              TCLK_PS;
          if (overhead > worst_overhead) worst_overhead = overhead;
          n_cost_windows++;
          last_decision_time = $realtime;
          if (abort_accepting()) begin
            // A done in the abort's cycle: counted, ignored by the aborting sweep
            model.window_common(w);
            if (model.in_sweep) model.sweep_abort(0);
          end else if (model.in_sweep) void'(model.sweep_window(w));
          else if (model.n_aborts == 0)
            tb_error("sweep window decided while the model has no sweep");
          else model.window_common(w);
        end else begin
          if (check_guard_codes)
            for (int m = 0; m < NUM_MON; m++)
            if (w.en[m] != open_guard_en[m] || (w.en[m] && w.code[m] != open_guard_code[m]))
              tb_error($sformatf(
                       "guard window monitor %0d: code %0d en %0d, specification gives %0d en %0d",
                       m,
                       w.code[m],
                       w.en[m],
                       open_guard_code[m],
                       open_guard_en[m]
                       ));
          begin
            int warn_before;
            warn_before = int'(model.warn_bits() != 0);
            model.guard_window(w, 0);
            if (!warn_before && model.warn_bits() != 0) pending_warn_close = last_window_close;
          end
        end
        last_window = w;
        last_done_edge = edge_now;
        win_open_seen = 0;
      end else if (tout && win_open_seen) begin
        n_timeouts++;
        last_tout_edge = edge_now;
        last_tout_open_edge = open_edge;
        if (open_owner_sweep) begin
          if (model.in_sweep) model.sweep_abort(1);
        end else model.guard_timeout();
        win_open_seen = 0;
      end else if (abandon && !tout && win_open_seen) begin
        // CMD.ABORT or ENABLE 0: the model took the abort at the write
        win_open_seen = 0;
      end else if (tout && !win_open_seen) begin
        // A request held by the crossing still busy with an abandoned window
        n_timeouts++;
        if (active && model.in_sweep) model.sweep_abort(1);
        else model.guard_timeout();
      end
      if (opened) begin
        if (win_open_seen) tb_error("a window opened while the previous one is still open");
        win_open_seen = 1;
        win_timer = 0;
        tmo_late_seen = 0;
        open_edge = edge_now;
        open_time = $realtime;
        open_obs = ($realtime - obs_write_time < 2 * 20ns - 1ns) ? obs_before : model.obs_cyc;
        open_owner_sweep = active;
        for (int m = 0; m < 32; m++) begin
          open_guard_en[m]   = (m < NUM_MON) && model.mon_en[m];
          open_guard_code[m] = (m < NUM_MON) ? model.guard_code(m) : 0;
        end
      end else if (win_open_seen) win_timer++;
      // A WIN_TIMEOUT write accepted at this edge is the bound from the next cycle on
      if (wt_accepting()) begin
        logic [31:0] img;
        img = m_merge(32'(wt_reg), avs_writedata_i, avs_byteenable_i);
        wt_reg = int'(img[19:0]);
        n_wt_writes++;
        wt_write_edge  = edge_now;
        wt_write_timer = win_open_seen ? win_timer : -1;
        if (win_open_seen) n_wt_writes_in_window++;
      end
      prev_active = active;
    end
  end

  // Warning latency: slack_warn_o rise after the close of the window that raised it
  always @(posedge clk_i) begin
    #(2ps);
    if (slack_warn_o === 1'b1 && !prev_warn_out) begin
      if (pending_warn_close >= 0) begin
        real lat;
        lat = ($realtime - pending_warn_close) / 1ps / TCLK_PS;
        if (lat > worst_warn_latency) worst_warn_latency = lat;
        n_warn_latency++;
        pending_warn_close = -1;
      end else tb_error("slack_warn_o rose without a warning of the model");
    end
    prev_warn_out = (slack_warn_o === 1'b1);
  end

  // ---------------------------------------------------------------------------
  // Bus helpers
  // ---------------------------------------------------------------------------
  task automatic cycles(int n);
    repeat (n) @(negedge clk_i);
  endtask

  task automatic wr(int addr, logic [31:0] data, logic [3:0] be = 4'hF);
    int cmd;
    if (addr == R_OBS_CYC) obs_before = model.obs_cyc;
    u_bus.write(addr, data, be);
    if (addr == R_OBS_CYC) obs_write_time = u_bus.last_write_time;
    cmd = model.write(addr, data, be);
    if (addr == R_CMD && cmd[1] && model.in_sweep) model.sweep_abort(0);
    if (addr == R_CTRL && !model.enable && model.in_sweep) model.sweep_abort(0);
  endtask

  task automatic rd(int addr, output logic [31:0] data);
    u_bus.read(addr, data);
  endtask

  task automatic expect_rd(int addr, string what);
    logic [31:0] got, exp;
    bit known;
    exp = model.expect_read(addr, known);
    u_bus.read(addr, got);
    n_checks++;
    if (known && got !== exp)
      tb_error($sformatf("%s: 0x%04h read 0x%08h, model gives 0x%08h", what, addr, got, exp));
  endtask

  // Every register of the block's state against the model
  task automatic check_state(string what);
    expect_rd(R_SWEEP_CNT, {what, " SWEEP_CNT"});
    expect_rd(R_HIST_PTR, {what, " HIST_PTR"});
    expect_rd(R_ALARM, {what, " ALARM"});
    for (int m = 0; m < NUM_MON; m++) begin
      expect_rd(R_RESULT + m, $sformatf("%s RESULT[%0d]", what, m));
      expect_rd(R_MIN + m, $sformatf("%s MIN[%0d]", what, m));
      expect_rd(R_TREND + m, $sformatf("%s TREND[%0d]", what, m));
      expect_rd(R_REMAIN + m, $sformatf("%s REMAIN[%0d]", what, m));
    end
  endtask

  // The ring slot written last, every monitor
  task automatic check_last_slot(string what);
    int slot = (model.hist_ptr - 1 + HIST_DEPTH) % HIST_DEPTH;
    for (int m = 0; m < NUM_MON; m++)
      expect_rd(R_HIST + m * HIST_DEPTH + slot, $sformatf("%s HIST[%0d][%0d]", what, m, slot));
  endtask

  task automatic check_all_hist(string what);
    for (int m = 0; m < NUM_MON; m++)
      for (int s = 0; s < HIST_DEPTH; s++)
        expect_rd(R_HIST + m * HIST_DEPTH + s, $sformatf("%s HIST[%0d][%0d]", what, m, s));
  endtask

  // Sticky events: compare the bits the model decides, then clear them all
  task automatic check_events(string what, logic [6:0] mask = 7'h7F);
    logic [31:0] got;
    rd(R_EVENTS, got);
    n_checks++;
    if ((got[6:0] & mask) !== (model.events & mask))
      tb_error(
          $sformatf(
          "%s: EVENTS 0x%02h, model gives 0x%02h (mask 0x%02h)", what, got[6:0], model.events, mask
          ));
    wr(R_EVENTS, 32'h7F);
  endtask

  // ---------------------------------------------------------------------------
  // Resets, configuration, sweeps
  // ---------------------------------------------------------------------------
  task automatic do_reset();
    rst_ni = 1'b1;
    core_rst_ni = 1'b1;
    #(1ns);
    rst_ni = 1'b0;
    core_rst_ni = 1'b0;
    cycles(5);
    model.reset();
    rst_ni = 1'b1;
    core_rst_ni = 1'b1;
    cycles(6);
  endtask

  task automatic configure(int obs, int settle, int min_act, int timeout = 16384);
    wr(R_OBS_CYC, 32'(obs));
    wr(R_SETTLE_CYC, 32'(settle));
    wr(R_MIN_ACT, 32'(min_act));
    wr(R_WIN_TIMEOUT, 32'(timeout));
  endtask

  function automatic bit block_quiet();
    return !model.in_sweep && u_dut.u_sweep.active_o !== 1'b1 &&
        u_dut.u_trend.busy_o !== 1'b1 && u_dut.u_history.writer_busy_o !== 1'b1;
  endfunction

  // Wait until the model's sweep has ended and the block's record and trend are done
  task automatic wait_sweep_end(int limit = 400000);
    int n = 0;
    cycles(2);
    while (model.in_sweep || model.pending || u_dut.u_sweep.active_o === 1'b1 ||
           u_dut.u_trend.busy_o === 1'b1 || u_dut.u_history.writer_busy_o === 1'b1) begin
      @(negedge clk_i);
      if (++n > limit) begin
        tb_error("sweep did not end within the limit");
        return;
      end
    end
    cycles(3);
  endtask

  // One commanded sweep with every result checked
  task automatic sweep_and_check(string what, bit full = 1);
    wr(R_CMD, 32'h1);
    wait_sweep_end();
    if (full) check_state(what);
    else begin
      expect_rd(R_SWEEP_CNT, {what, " SWEEP_CNT"});
      expect_rd(R_HIST_PTR, {what, " HIST_PTR"});
      for (int m = 0; m < NUM_MON; m++)
      expect_rd(R_RESULT + m, $sformatf("%s RESULT[%0d]", what, m));
    end
    check_last_slot(what);
  endtask

  // Random paths: a spread of slacks so every status occurs
  task automatic randomize_paths(int pct_idle = 8, int pct_low = 8, real drift_max = 0.0);
    for (int m = 0; m < NUM_MON; m++) begin
      int kind = rnd_range(0, 99);
      slack_path p = u_paths.path[m];
      p.periodic   = 1;
      p.stuck_viol = 0;
      p.idle_after = -1;
      p.set_activity(rnd_range(2, PAT_LEN));
      p.set_jitter(0.0);
      if (kind < 12) p.set_slack(0.2 + real'(rnd_range(0, 60)) / 100.0);  // NO_SLACK
      else if (kind < 24) p.set_slack(real'(CODE_MAX) + real'(rnd_range(5, 300)) / 100.0);
      else p.set_slack(real'(rnd_range(100, CODE_MAX * 100)) / 100.0 + 0.05);
      // A quarter of the paths toggle at random, so a window's counts take any value
      if (rnd_range(0, 99) < 25) begin
        p.periodic = 0;
        p.act_pct  = rnd_range(2, 60);
        p.set_jitter(1.0);
      end
      if (rnd_range(0, 99) < pct_idle) begin
        p.periodic = 1;
        p.set_activity(0);
      end else if (rnd_range(0, 99) < pct_low) p.idle_after = rnd_range(1, DLY_BITS - 1);
      p.drift = drift_max * (2.0 * real'(rnd_range(0, 1000)) / 1000.0 - 1.0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random bus traffic: reads of every kind of register compared with the
  // model where the value is quiet, harmless writes
  // ---------------------------------------------------------------------------
  bit traffic_on = 0;
  int n_traffic_reads = 0, n_traffic_writes = 0;

  task automatic traffic();
    logic [31:0] got, exp;
    bit known;
    int addr;
    while (traffic_on) begin
      cycles(rnd_range(3, 40));
      if (!traffic_on || rst_ni !== 1'b1) continue;
      case (rnd_range(
          0, 9
      ))
        0, 1: addr = rnd_range(R_ID, R_ALARM_SWEEPS);
        2: addr = R_ID;
        3: addr = rnd_range('h01C, 'h03F);  // unmapped
        4: addr = R_WARN_CODE + rnd_range(0, 31);
        5: addr = R_IRQ_EN;
        6: addr = rnd_range('h0E0, 'h1FFF);  // unmapped
        7: addr = R_HIST + rnd_range(0, 32 * HIST_DEPTH - 1);
        8: addr = R_RESULT + rnd_range(0, 31);
        default: addr = R_CNT_SEL;
      endcase
      if (addr == R_CMD || addr == R_STATUS) addr = R_ID;
      if (rnd_chance(
              15
          ) && addr != R_CTRL && addr != R_MON_EN && !(addr >= R_WARN_AUTO && addr <= R_ALARM_SWEEPS
              ) && !(addr >= R_WARN_CODE && addr < R_WARN_CODE + 32) && addr != R_CNT_SEL && addr !=
              R_SWEEP_PERIOD && addr != R_OBS_CYC && addr != R_SETTLE_CYC && addr != R_MIN_ACT &&
              addr != R_WIN_TIMEOUT && addr != R_EVENTS && addr != R_WARN && addr < 'h2000) begin
        // Writes to RO or unmapped addresses are ignored; IRQ_EN is rewritten as it is
        if (addr == R_IRQ_EN) wr(addr, 32'(model.irq_en));
        else wr(addr, $urandom);
        n_traffic_writes++;
        continue;
      end
      u_bus.read(addr, got);
      exp = model.expect_read(addr, known);
      n_traffic_reads++;
      // Registers that a sweep or the guard may change at any edge are compared
      // in the tests' quiet checks; here only those that stay
      if (addr >= R_RESULT && addr < R_RESULT + 32 && !block_quiet()) continue;
      if (addr >= R_HIST && (!block_quiet() || !known)) continue;
      if (addr == R_CTRL || addr == R_EVENTS || addr == R_WARN || addr == R_ALARM ||
          addr == R_SWEEP_CNT || addr == R_HIST_PTR || addr == R_LIN_BASE || addr == R_CNT_LAST ||
          addr == R_WINDOWS || addr == R_STATUS)
        continue;
      n_checks++;
      if (got !== exp)
        tb_error($sformatf("traffic read 0x%04h: 0x%08h, model gives 0x%08h", addr, got, exp));
      if (addr < 'h2000 && u_bus.last_wait != 0)
        tb_error($sformatf("register read 0x%04h waited %0d cycles", addr, u_bus.last_wait));
    end
  endtask

  task automatic start_traffic();
    traffic_on = 1;
    fork
      traffic();
    join_none
  endtask

  task automatic stop_traffic();
    traffic_on = 0;
    cycles(60);
  endtask

  // irq_o = OR(EVENTS & IRQ_EN), registered: checked in quiet moments
  task automatic check_irq(string what);
    cycles(3);
    n_checks++;
    if (irq_o !== |(model.events & model.irq_en))
      tb_error($sformatf(
               "%s: irq_o %b, EVENTS 0x%02h IRQ_EN 0x%02h", what, irq_o, model.events, model.irq_en
               ));
  endtask

  task automatic report_windows();
    $display(
        "windows: %0d decided, %0d core edges counted, %0d count mismatches (lost or double-counted edges), %0d length mismatches, %0d pattern checks with %0d mismatches",
        n_windows_seen, n_counted_edges, n_count_mismatch, n_len_mismatch, n_pattern_checked,
        n_pattern_mismatch);
    $display(
        "time-outs: %0d (windows and held requests); of the windows, %0d with timer + 1 above the bound in force and %0d equal to it; %0d window cycles checked against max(WIN_TIMEOUT, 16) as written; %0d WIN_TIMEOUT writes, %0d in a window",
        n_timeouts, n_tmo_past_bound, n_tmo_at_bound, n_timer_cycles, n_wt_writes,
        n_wt_writes_in_window);
  endtask

  `include "tests_slack.svh"
  `include "covers_slack.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    rst_ni = 1'b1;
    core_rst_ni = 1'b1;
    model = new(NUM_MON, DLY_BITS, HIST_DEPTH);
    if (!$value$plusargs("test=%s", test_name)) test_name = "sweep_ratio";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    $display("tb_top: test %s, NUM_MON %0d, DLY_BITS %0d, HIST_DEPTH %0d", test_name, NUM_MON,
             DLY_BITS, HIST_DEPTH);
    do_reset();
    case (test_name)
      "sweep_ratio": test_sweep_ratio();
      "sweep_timer": test_sweep_timer();
      "linear_mode": test_linear_mode();
      "count_exact": test_count_exact();
      "guard_warn": test_guard_warn();
      "trend_alarm": test_trend_alarm();
      "hist_wrap": test_hist_wrap();
      "hist_race": test_hist_race();
      "core_clock_stop": test_core_clock_stop();
      "core_reset_window": test_core_reset_window();
      "reset_in_sweep": test_reset_in_sweep();
      "abort_sweep": test_abort_sweep();
      "cnt_saturation": test_cnt_saturation();
      "shadow_write": test_shadow_write();
      "bus_random": test_bus_random();
      "timeout_lowered": test_timeout_lowered();
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    traffic_on = 0;
    cycles(20);
    report_windows();
    $display(
        "bus: %0d reads, %0d writes, %0d commands saw waitrequest, worst wait %0d cycles; traffic %0d reads %0d writes",
        u_bus.n_reads, u_bus.n_writes, u_bus.n_waits, u_bus.worst_wait, n_traffic_reads,
        n_traffic_writes);
    foreach (model.msgs[k]) if (k < ERROR_PRINT_MAX) $display("%%Error-MODEL %s", model.msgs[k]);
    $display(
        "tb_top: %0d clk_i edges, %0d core edges, %0d checks, %0d bench errors, %0d model errors",
        edge_now, core_edge_now, n_checks, n_errors, model.n_errors);
    if (n_errors == 0 && model.n_errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s", test_name);
    $finish;
  end
endmodule
