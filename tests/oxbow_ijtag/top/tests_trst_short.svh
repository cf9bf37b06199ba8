// trst_short_pulse: trst_ni low pulses of 0.2 to 45 ns at swept phases of
// clk_i, pulses while clk_i is stopped and back-to-back pulses (specification
// sections 4, 9, 10.4 and 12). A pulse of any width sets the pending flag at
// once: the first clk_i edge after the fall captures it and the clk_i ends
// clear at the second; the flag falls at the first edge with the ends in
// reset and trst_ni high and the ends release two edges after that. Checked:
// xrst_clk_n at every clk_i edge against the network model and never between
// edges; (a) with the network owning channel 5, the drive words clear at the
// second edge, the macros open and ownership released one edge later, no
// other channel ever closed; (b) a bridge WRITE or READ just completed or in
// flight: every Avalon-MM transfer equals a command sent, none twice (no
// replay), none torn; after the pulse the tck_i response fields are 0 and the
// next response's count is the bus's transfers since rst_ni. The edge-change
// checkers of checkers/oxbow_ijtag_xrst_binds.sv watch the crossed words
// throughout. Included in tb_top.

// xrst_clk_n of both networks against the model (section 4), at every edge
// and between edges
bit ts_chk = 0;
int ts_rst_err = 0;
realtime ts_t_edge = 0;
always @(posedge clk) ts_t_edge = $realtime;
`ifndef OXBOW_GL_NETLIST
always @(posedge clk) begin
  #(200ps);
  if (ts_chk && m != null && rst_n) begin
    if (u_dut.u_net.xrst_clk_n !== m.x_clk_run || u_net2.xrst_clk_n !== m.x_clk_run) begin
      ts_rst_err++;
      if (ts_rst_err <= 10)
        err($sformatf(
            "trst_short_pulse: xrst_clk_n %b (network 2: %b) after the clk_i edge at %0t, the specification's %b",
            u_dut.u_net.xrst_clk_n,
            u_net2.xrst_clk_n,
            ts_t_edge,
            m.x_clk_run
            ));
    end
  end
end
always @(u_dut.u_net.xrst_clk_n or u_net2.xrst_clk_n) begin
  if (ts_chk && rst_n && $realtime != ts_t_edge)
    err($sformatf("trst_short_pulse: xrst_clk_n changed at %0t, between clk_i edges", $realtime));
end
`endif

// One trst_ni low pulse of w_ps; neither edge of it in a clk_i edge's time
// step (a race between simulator processes, not a phase): a rise that would
// land on an edge is taken 1 ps later
task automatic ts_pulse(int w_ps);
  realtime t_rise;
  int tc_ps;
  tc_ps = 2 * clk_half_ps;
  if (longint'($realtime / 1ps) % clk_half_ps == 0) #(1ps);
  t_rise = $realtime + w_ps * 1ps;
  if (longint'(t_rise / 1ps) % clk_half_ps == 0) w_ps++;
  set_trst(0);
  #(w_ps * 1ps);
  set_trst(1);
endtask

// TAP back from the pulse (TCK edges with trst_ni high) and the network open
task automatic ts_tap_back(bit mon_o);
  tck_n_cycles(1, 3);
  tlr();
  enter_ijtag();
  if (mon_o) unlock_and_open(1, 0, 0);
endtask

// (a) one pulse of w_ps starting p_ps after a clk_i edge, TCK stopped in
// Shift-DR (mid-scan); the drive words must clear at the second edge after
// the fall
int ts_a_runs = 0;
task automatic ts_drive_pulse(int iter, int p_ps, int w_ps);
  bit [21:0] w0, w[8];
  bit [15:0] d0, d[8];
  logic [NUM_CH-1:0] s[8], den[8];
  logic o[8];
  int c_ofs, c_den;
  string where;
  where = $sformatf(
      "trst_short_pulse (a) %0d (%0.1f ns pulse %0.1f ns after an edge)",
      iter,
      w_ps / 1000.0,
      p_ps / 1000.0
  );
  tp_own_ch5();
  w0 = tp_arb_ofs();
  d0 = tp_arb_den();
  tck_n_cycles(1, 1);
  tck_n_cycles(0, 2);  // Select-DR, Capture-DR, Shift-DR
  tck_n_cycles(0, 5);  // shifting, then TCK stops low in Shift-DR
  @(posedge clk);
  #(p_ps * 1ps);
  // edges counted from the fall (a long pulse spans some of them); the fall
  // off an edge's time step here, so that the sample 1 ps after it is too
  if (longint'($realtime / 1ps) % clk_half_ps == 0) #(1ps);
  fork
    ts_pulse(w_ps);
    begin
      #(1ps);
      if (tp_arb_ofs() != w0 || tp_arb_den() != d0)
        err({where, ": drive words changed at the fall itself"});
      for (int k = 1; k <= 7; k++) begin
        @(posedge clk);
        #(200ps);
        w[k]   = tp_arb_ofs();
        d[k]   = tp_arb_den();
        s[k]   = sw;
        den[k] = dm_en;
        o[k]   = net_owns;
      end
    end
  join
  c_ofs = 0;
  c_den = 0;
  for (int k = 7; k >= 1; k--) begin
    if (w[k] == 0) c_ofs = k;
    if (d[k] == 0) c_den = k;
  end
  for (int k = 1; k <= 7; k++) begin
    if (w[k] != 0 && w[k] != w0)
      err($sformatf("%s: ofs word 0x%0h at edge %0d is neither 0x%0h nor 0", where, w[k], k, w0));
    if (c_ofs != 0 && k > c_ofs && (w[k] != 0 || d[k] != 0))
      err($sformatf("%s: drive words back to 0x%0h 0x%0h at edge %0d", where, w[k], d[k], k));
  end
  if (c_ofs != 2 || c_den != 2)
    err($sformatf(
        "%s: ofs word cleared at clk_i edge %0d, enables at %0d after the fall (the specification's edge: 2)",
        where,
        c_ofs,
        c_den
        ));
  for (int k = 1; k <= 7; k++) begin
    logic [NUM_CH-1:0] exp_sw;
    exp_sw = (k <= 2) ? NUM_CH'(1) << TP_CH : '0;
    if (s[k] !== exp_sw || den[k] !== exp_sw || o[k] !== (k <= 2))
      err($sformatf(
          "%s: edge %0d after the fall: sw_o 0x%0h dm_en_o 0x%0h net_owns_o %0b, expected 0x%0h 0x%0h %0b",
          where,
          k,
          s[k],
          den[k],
          o[k],
          exp_sw,
          exp_sw,
          k <= 2
          ));
  end
  ts_a_runs++;
  $display("%s: drive words cleared at edge %0d, macros open and ownership released at edge %0d",
           where, c_ofs, c_ofs + 1);
  ts_tap_back(0);
endtask

// Stop clk_i (high, 3 ns after a rising edge) and restart it
task automatic ts_clk_stop();
  @(posedge clk);
  #(3ns);
  clk_run = 0;
  #(1ps);
endtask

// (a') pulses entirely while clk_i is stopped: the clear at the second edge
// after the restart; n pulses of w_ps, gap_ps apart
task automatic ts_drive_stopped(int iter, int w_ps, int n, int gap_ps);
  bit [21:0] w[8];
  bit [15:0] d[8];
  int c_ofs;
  string where;
  where =
      $sformatf("trst_short_pulse (a, clk_i stopped) %0d (%0d x %0.1f ns)", iter, n, w_ps / 1000.0);
  tp_own_ch5();
  ts_clk_stop();
  #(($urandom_range(40) + 1) * 1ns);
  for (int i = 0; i < n; i++) begin
    set_trst(0);
    #(w_ps * 1ps);
    set_trst(1);
    #(gap_ps * 1ps);
  end
  #(($urandom_range(200) + 50) * 1ns);
  if (tp_arb_ofs() == 0 || sw !== (NUM_CH'(1) << TP_CH))
    err({where, ": drive cleared with clk_i stopped"});
  // restart off the generator's time steps
  clk_run = 1;
  c_ofs   = 0;
  for (int k = 1; k <= 7; k++) begin
    @(posedge clk);
    #(200ps);
    w[k] = tp_arb_ofs();
    d[k] = tp_arb_den();
    if (c_ofs == 0 && w[k] == 0 && d[k] == 0) c_ofs = k;
    if (k == 3 && (sw !== '0 || dm_en !== '0 || net_owns))
      err($sformatf("%s: macros not open one edge after the clear", where));
  end
  if (c_ofs != 2)
    err($sformatf("%s: drive cleared at edge %0d after the restart (spec: 2)", where, c_ofs));
  $display("%s: drive words cleared at edge %0d after clk_i restarted", where, c_ofs);
  ts_tap_back(0);
endtask

// (c) back-to-back pulses: a second pulse gap_ps after the first fall,
// w_ps each, the first p_ps after an edge; the ends follow the model
task automatic ts_drive_b2b(int iter, int p_ps, int w_ps, int gap_ps);
  bit [21:0] w[10];
  int c_ofs;
  string where;
  where = $sformatf(
      "trst_short_pulse (c) %0d (2 x %0.1f ns, second %0.1f ns after the first)",
      iter,
      w_ps / 1000.0,
      gap_ps / 1000.0
  );
  tp_own_ch5();
  @(posedge clk);
  #(p_ps * 1ps);
  fork
    ts_pulse(w_ps);
    begin
      #(gap_ps * 1ps);
      ts_pulse(w_ps);
    end
  join_none
  c_ofs = 0;
  for (int k = 1; k <= 9; k++) begin
    @(posedge clk);
    #(200ps);
    w[k] = tp_arb_ofs();
    if (c_ofs == 0 && w[k] == 0) c_ofs = k;
    if (c_ofs != 0 && w[k] != 0) err($sformatf("%s: drive word back at edge %0d", where, k));
    if ($onehot0(sw) !== 1'b1 || (sw !== '0 && sw !== (NUM_CH'(1) << TP_CH)))
      err($sformatf("%s: sw_o 0x%0h", where, sw));
  end
  wait fork;
  if (c_ofs != 2)
    err($sformatf("%s: drive cleared at edge %0d after the first fall (spec: 2)", where, c_ofs));
  $display("%s: drive cleared at edge %0d; the clk_i ends cleared %0d times so far", where, c_ofs,
           m.x_clears);
  wait_clk(8);
  ts_tap_back(0);
endtask

// Replay and tearing: every transfer since n0 in order against the commands;
// a command marked optional may be missing (dropped whole), none may appear
// twice
int ts_replays = 0;
task automatic ts_check_bus(string where, int n0, tp_xfer_t sent[$], bit optional[$]);
  for (int a = n0; a < tp_bus_log.size(); a++)
    for (int b = a + 1; b < tp_bus_log.size(); b++)
      if (tp_bus_log[a] == tp_bus_log[b] && tp_bus_log[a].wr) begin
        // the read back of an address is a command of its own; a write twice is a replay
        ts_replays++;
        err($sformatf(
            "%s: the WRITE addr 0x%0h data 0x%0h reached the bus twice (replayed)",
            where,
            tp_bus_log[a].addr,
            tp_bus_log[a].wdata
            ));
      end
  tp_check_bus(where, n0, sent, optional);
endtask

// Bridge status right after the pulse's release (tck_i side reset: pending,
// done and every response field 0, sections 8.4 and 10.4)
task automatic ts_br_status_clear(string where);
  br_issue(2'b00, 16'($urandom), $urandom, 4'($urandom));
  if (brc[97:54] != 0)
    err($sformatf(
        "%s: bridge status after the pulse: pending %0b overrun %0b done %0b error %0b count %0d rdata 0x%0h (all 0 after a trst)",
        where,
        brc[54],
        brc[55],
        brc[56],
        brc[57],
        brc[65:58],
        brc[97:66]
        ));
endtask

// (b) one command (WRITE of CH_EN = value, or READ of CH_EN) with a pulse of
// w_ps at o_ps from the load edge E (tp_d_cal after Update-DR)
int ts_whole = 0, ts_dropped = 0;
task automatic ts_bridge_pulse(int iter, bit wr, int o_ps, int w_ps, bit [31:0] value,
                               inout bit [31:0] ch_en, input int rst_base);
  tp_xfer_t sent[$];
  bit opt[$];
  int n0;
  realtime t_prev, t_upd, t_fall;
  bit [31:0] rd;
  bit on_bus;
  string where;
  where = $sformatf(
      "trst_short_pulse (b) %0d (%s, %0.1f ns pulse at E%s%0.1f ns)",
      iter,
      wr ? "WRITE" : "READ",
      w_ps / 1000.0,
      o_ps < 0 ? "-" : "+",
      (o_ps < 0 ? -o_ps : o_ps) / 1000.0
  );
  n0 = tp_bus_log.size();
  @(posedge clk);
  #(3ns);
  t_prev = drv.t_upd_dr;
  fork
    br_issue(wr ? 2'b10 : 2'b01, 16'(wr ? A_CH_EN : A_ID), value, 4'hF);
    begin
      while (drv.t_upd_dr == t_prev) begin
        @(posedge tck);
        #(1ps);
      end
      t_upd  = drv.t_upd_dr;
      t_fall = t_upd + tp_d_cal + o_ps;
      if (t_fall <= $realtime) err($sformatf("%s: fall time %0t already past", where, t_fall));
      else #((t_fall - $realtime) * 1ps);
      ts_pulse(w_ps);
    end
  join
  wait_clk(30);
  ts_tap_back(1);
  ts_br_status_clear(where);
  wait_clk(10);
  on_bus = tp_bus_log.size() > n0;
  sent.push_back('{wr, 16'(CSR_AW'(wr ? A_CH_EN : A_ID)), wr ? value : 32'h0, 4'hF});
  opt.push_back(1);
  mon_read(A_CH_EN, rd);
  sent.push_back('{1'b0, 16'(CSR_AW'(A_CH_EN)), 32'h0, 4'hF});
  opt.push_back(0);
  ts_check_bus(where, n0, sent, opt);
  check_eq({where, ": CH_EN after it"}, rd, (wr && on_bus && tp_bus_log[n0].wr) ? value : ch_en);
  check_eq({where, ": bridge count (transfers since rst_ni)"}, brc[65:58],
           8'(tp_bus_log.size() - rst_base));
  ch_en = rd;
  if (on_bus && tp_bus_log[n0] == sent[0]) ts_whole++;
  else ts_dropped++;
  $display(
      "%s: %s", where,
      (on_bus && tp_bus_log[n0] == sent[0]) ? "WHOLE on the bus, once" : "DROPPED whole, no bus transfer");
endtask

// (b') clk_i stopped: with the command in flight (stopped right after its
// Update-DR) or completed (after its bus transfer), a pulse, clk_i restarted
task automatic ts_bridge_stopped(int iter, bit done_first, int w_ps, bit [31:0] value,
                                 inout bit [31:0] ch_en, input int rst_base);
  tp_xfer_t sent[$];
  bit opt[$];
  int n0, nb;
  bit [31:0] rd;
  bit on_bus;
  string where;
  where = $sformatf(
      "trst_short_pulse (b, clk_i stopped) %0d (%s, %0.1f ns pulse)",
      iter,
      done_first ? "write completed" : "write in flight",
      w_ps / 1000.0
  );
  n0 = tp_bus_log.size();
  nb = bus_done;
  br_issue(2'b10, 16'(A_CH_EN), value, 4'hF);
  if (done_first) wait_bus_done(nb, 200);
  ts_clk_stop();
  #(($urandom_range(30) + 1) * 1ns);
  set_trst(0);
  #(w_ps * 1ps);
  set_trst(1);
  #(100ns);
  clk_run = 1;
  wait_clk(30);
  ts_tap_back(1);
  ts_br_status_clear(where);
  on_bus = tp_bus_log.size() > n0;
  sent.push_back('{1'b1, 16'(CSR_AW'(A_CH_EN)), value, 4'hF});
  opt.push_back(!done_first);
  mon_read(A_CH_EN, rd);
  sent.push_back('{1'b0, 16'(CSR_AW'(A_CH_EN)), 32'h0, 4'hF});
  opt.push_back(0);
  ts_check_bus(where, n0, sent, opt);
  check_eq({where, ": CH_EN after it"}, rd, (on_bus && tp_bus_log[n0].wr) ? value : ch_en);
  check_eq({where, ": bridge count (transfers since rst_ni)"}, brc[65:58],
           8'(tp_bus_log.size() - rst_base));
  ch_en = rd;
  $display(
      "%s: %s", where,
      (on_bus && tp_bus_log[n0].wr) ? "WHOLE on the bus, once" : "DROPPED whole, no bus transfer");
endtask

// (b'') KEY mode: the pulse with clk_i stopped, the TAP back and a WRITE
// issued while the clk_i ends are still pending: the pending flag holds the
// TDRs in reset (section 4: with clk_i stopped through a trst they stay in
// reset until clk_i has run), so the write is dropped and never reaches the
// bus. clk_i restarted: the bridge TDR reads pending, done and every response
// field 0 (no response taken from before the pulse), and the same WRITE sent
// again reaches the bus exactly once and its response arrives
task automatic ts_bridge_sent_pending(int iter, int w_ps, bit [31:0] value, inout bit [31:0] ch_en,
                                      input int rst_base);
  tp_xfer_t sent[$];
  bit opt[$];
  int n0, nb, e0;
  bit [31:0] rd;
  string where;
  where = $sformatf("trst_short_pulse (b, sent while pending) %0d (%0.1f ns pulse)", iter,
                    w_ps / 1000.0);
  n0 = tp_bus_log.size();
  e0 = drv.n_err;
  ts_clk_stop();
  set_trst(0);
  #(w_ps * 1ps);
  set_trst(1);
  ts_tap_back(1);
  ts_br_status_clear(where);
  nb = bus_done;
  br_issue(2'b10, 16'(A_CH_EN), value, 4'hF);
  if (!m.x_clk_held()) err({where, ": the clk_i ends not pending at the send"});
  if (!m.x_rst) err({where, ": the model's tck_i ends not in reset at the send"});
  #(100ns);
  clk_run = 1;
  wait_clk(200);
  if (bus_done != nb) err({where, ": the WRITE sent while the TDRs were in reset reached the bus"});
  ts_br_status_clear({where, ", clk_i restarted"});
  nb = bus_done;
  br_issue(2'b10, 16'(A_CH_EN), value, 4'hF);
  wait_bus_done(nb, 200);
  br_poll();
  check_eq({where, ": bridge error"}, brc[57], 0);
  check_eq({where, ": bridge count (transfers since rst_ni)"}, brc[65:58],
           8'(tp_bus_log.size() - rst_base));
  m.br_resync(brc[65:58], brc[57], brc[97:66], 1);
  sent.push_back('{1'b1, 16'(CSR_AW'(A_CH_EN)), value, 4'hF});
  opt.push_back(0);
  mon_read(A_CH_EN, rd);
  sent.push_back('{1'b0, 16'(CSR_AW'(A_CH_EN)), 32'h0, 4'hF});
  opt.push_back(0);
  ts_check_bus(where, n0, sent, opt);
  check_eq({where, ": CH_EN after it"}, rd, value);
  ch_en = rd;
  $display(
      "%s: %s", where,
      drv.n_err == e0 ? "the write sent while the clk_i ends were pending was dropped (TDRs in reset), sent again it reached the bus once, status clean" : "FAILED (errors above)");
endtask

// (b, fast TCK) TCK faster than clk_i: one WRITE completed and its response
// taken (the crossing's toggles both 1), then a pulse p_ps after a clk_i edge
// with TCK running on at once, so TCK has its two release edges after
// trst_ni before the clk_i end clears (section 4: the pending flag holds the
// tck_i end until the clk_i end is in reset): no response may arrive for it
// and the write is not replayed
task automatic ts_bridge_fast_tck(int iter, int p_ps, int w_ps, bit [31:0] value,
                                  inout bit [31:0] ch_en, input int rst_base);
  tp_xfer_t sent[$];
  bit opt[$];
  int n0, e0;
  bit [31:0] rd;
  string where;
  where = $sformatf(
      "trst_short_pulse (b, TCK 3 x clk_i) %0d (%0.1f ns pulse %0.1f ns after an edge)",
      iter,
      w_ps / 1000.0,
      p_ps / 1000.0
  );
  n0 = tp_bus_log.size();
  e0 = drv.n_err;
  mon_write(A_CH_EN, value);
  sent.push_back('{1'b1, 16'(CSR_AW'(A_CH_EN)), value, 4'hF});
  opt.push_back(0);
  wait_clk(10);
  @(posedge clk);
  #(p_ps * 1ps);
  ts_pulse(w_ps);
  ts_tap_back(1);
  ts_br_status_clear(where);
  idle_tck(100);
  ts_br_status_clear(where);
  mon_read(A_CH_EN, rd);
  sent.push_back('{1'b0, 16'(CSR_AW'(A_CH_EN)), 32'h0, 4'hF});
  opt.push_back(0);
  ts_check_bus(where, n0, sent, opt);
  check_eq({where, ": CH_EN after it"}, rd, value);
  check_eq({where, ": bridge count (transfers since rst_ni)"}, brc[65:58],
           8'(tp_bus_log.size() - rst_base));
  ch_en = rd;
  $display("%s: %s", where,
           drv.n_err == e0 ? "no response and no replay after the pulse" : "FAILED (errors above)");
endtask

task automatic t_trst_short_pulse();
  int widths[$];
  int iter, rst_base, tc_ps;
  bit [31:0] ch_en, value;
  int offsets[$];
  int n_b2b;
  tc_ps = 2 * clk_half_ps;
  // 0.2 ns to 45 ns: below one period, around one and two periods, above
  widths = '{
      200,
      500,
      1000,
      3000,
      7000,
      9900,
      10100,
      15000,
      19900,
      20100,
      25000,
      35000,
      39900,
      40100,
      45000
  };
  m.eng_idle = 0;  // granted and conflict are checked here at the pins
  mon_setup();
  rst_base = tp_bus_log.size();
  tp_watch = 1;
  ts_chk   = 1;
  mon_stop_engine();
  // (a) every width at a phase swept over the clk_i period (never on an edge)
  iter = 0;
  foreach (widths[i]) begin
    int p;
    p = 1 + (i * 1373 + 211) % (tc_ps - 2);
    ts_drive_pulse(iter++, p, widths[i]);
  end
  // sub-period pulses just after and just before an edge, and random ones
  ts_drive_pulse(iter++, 1, 200);
  ts_drive_pulse(iter++, tc_ps - 201, 200);
  ts_drive_pulse(iter++, tc_ps - 3, 1000);
  for (int r = 0; r < 6; r++)
    ts_drive_pulse(iter++, 1 + $urandom_range(tc_ps - 3), 200 + $urandom_range(44800));
  // (a') clk_i stopped through the pulse(s)
  ts_drive_stopped(0, 200, 1, 0);
  ts_drive_stopped(1, 5000, 1, 0);
  ts_drive_stopped(2, 45000, 1, 0);
  ts_drive_stopped(3, 300, 4, 700);
  // (c) back-to-back: gaps inside the capture, the clear, the reset and the
  // release windows (the second fall off an edge's time step as well)
  iter = 0;
  offsets = '{500, 3000, 15000, 25000, 35000, 45000, 55000, 65000, 75000, 90000};
  foreach (offsets[i]) ts_drive_b2b(iter++, 4000, 200 + 100 * i, offsets[i] + 1);
  n_b2b = offsets.size();
  check_eq("trst_short_pulse (a): sw_o after the pulses", sw, 0);
  // (b) bridge commands in flight or just completed
  set_ratio(0.5);
  unlock_and_open(1, 0, 0);
  mon_read(A_CH_EN, ch_en);
  value = ch_en ^ 32'h0F0F_1234;
  tp_bridge_fall(0, 1, 0, value, ch_en, rst_base);
  $display("trst_short_pulse (b): the write loads in clk_i %0.1f ns after its Update-DR edge",
           tp_d_cal / 1000.0);
  // from a clk_i period before the load E to after the response is back in
  // tck_i (E + 1 is the bus start, the write completes at E + 2)
  offsets = '{
      -39000,
      -30000,
      -25000,
      -21000,
      -19000,
      -10000,
      -3000,
      1,
      3000,
      10000,
      19500,
      20500,
      30000,
      40500,
      55000,
      70000,
      100000,
      150000,
      250000
  };
  iter = 0;
  foreach (offsets[i]) begin
    int wd;
    wd = widths[(i*7)%widths.size()];
    if (tp_d_cal + offsets[i] < 1000) continue;
    do value = $urandom; while (value == ch_en);
    ts_bridge_pulse(iter++, i % 3 != 2, offsets[i], wd, value, ch_en, rst_base);
    ts_bridge_pulse(iter++, 1, offsets[i] + 713, 200 + $urandom_range(3000), value ^ 32'h1, ch_en,
                    rst_base);
  end
  set_ratio(1.0);
  for (int k = 0; k < 4; k++) begin
    do value = $urandom; while (value == ch_en);
    ts_bridge_stopped(k, k % 2, k < 2 ? 200 : 45000, value, ch_en, rst_base);
  end
  tp_watch = 0;
  ts_chk   = 0;
  if (ts_whole == 0 || ts_dropped == 0)
    err($sformatf(
        "trst_short_pulse (b): %0d whole and %0d dropped commands: the sweep did not reach both sides of the clear",
        ts_whole,
        ts_dropped
        ));
  $display(
      "trst_short_pulse: (a) %0d pulses of 0.2 to 45 ns, 4 with clk_i stopped, (c) %0d back-to-back pairs; the clk_i ends cleared %0d times; %0d xrst_clk_n mismatches, %0d macro errors; (b) %0d whole and %0d dropped commands, %0d replays, %0d torn or spurious transfers",
      ts_a_runs, n_b2b, m.x_clears, ts_rst_err, tp_bad_macro, ts_whole, ts_dropped, ts_replays,
      tp_torn);
endtask

// trst_tck_first: the tck_i end out of reset and clocked before the clk_i
// end has cleared (section 4: "a crossing never sees one end reset and the
// other not"; TCK and clk_i at any ratio, either may stop). (1) KEY mode:
// clk_i stopped, a trst_ni pulse, the TAP back and a WRITE issued while the
// clk_i ends are still pending: the TDRs are still in reset, so the write is
// dropped; clk_i restarted: the bridge TDR must read pending, done and the
// response fields 0, and the write sent again reach the bus exactly once,
// with its own response. (2) TCK at 3 x clk_i, one WRITE
// completed (the crossing's toggles both 1), a pulse just after a clk_i edge
// and TCK running at once: no response may arrive for the old command, no
// replay.
task automatic t_trst_tck_first();
  int rst_base;
  bit [31:0] ch_en, value;
  m.eng_idle = 0;
  mon_setup();
  rst_base = tp_bus_log.size();
  ts_chk   = 1;
  mon_read(A_CH_EN, ch_en);
  if (!AUTH) begin
    for (int k = 0; k < 2; k++) begin
      do value = $urandom; while (value == ch_en);
      ts_bridge_sent_pending(k, k == 0 ? 200 : 30000, value, ch_en, rst_base);
    end
  end
  set_ratio(3.0);
  unlock_and_open(1, 0, 0);
  for (int k = 0; k < 6; k++) begin
    do value = $urandom; while (value == ch_en);
    ts_bridge_fast_tck(k, 1 + 300 * k, 200 + 500 * k, value, ch_en, rst_base);
  end
  ts_chk = 0;
  $display("trst_tck_first: %0d replays, %0d torn or spurious transfers", ts_replays, tp_torn);
endtask
