// trst_ni at swept phases of clk_i (specification sections 4, 10.4, 11 and
// 12). trst_ni reaches the clk_i ends of the crossings through a two-flop
// synchronizer: the first clk_i edge that samples it low captures it and the
// network's drive words, delay enables and the bridge command endpoint clear
// at the second edge; the arbiter and the bus master (rst_ni only) clock on.
// (a) With the network owning, channel 5's switches closed and its delay
// monitor enabled, each fall clears both drive words at that edge, the
// arbiter releases one edge later break-before-make, and no other channel is
// ever closed. (b) A bridge WRITE of oxbow_monitor's CH_EN with trst_ni
// falling around the edge E at which it loads in clk_i, and in the last
// nanosecond before E+1: every bus transfer equals a command that was sent
// and CH_EN takes the write whole or not at all. The edge-change checkers of
// checkers/oxbow_ijtag_xrst_binds.sv watch the crossed words throughout.
// Included in tb_top.

localparam int TP_CH = 5;

// Avalon-MM transfers as the bus carries them, at their accept edges
typedef struct packed {
  bit wr;
  bit [15:0] addr;
  bit [31:0] wdata;
  bit [3:0] be;
} tp_xfer_t;
tp_xfer_t tp_bus_log[$];
always @(posedge clk) begin
  if (rst_n && (avm_read || avm_write) && !avm_waitrequest)
    tp_bus_log.push_back('{avm_write, 16'(avm_address), avm_write ? avm_writedata : 32'h0,
                         avm_byteenable});
end

// Edges at which the bridge's clk_i end presents a command to the bus master
// (its valid rises), by time of the edge
bit tp_cmd_valid_q = 0;
realtime tp_load_t[$];
always @(posedge clk) begin
  realtime t_edge;
  t_edge = $realtime;
  #(100ps);
`ifndef OXBOW_GL_NETLIST
  if (u_dut.u_net.u_avmm_bridge.cmd_valid === 1'b1 && !tp_cmd_valid_q) tp_load_t.push_back(t_edge);
  tp_cmd_valid_q = u_dut.u_net.u_avmm_bridge.cmd_valid === 1'b1;
`endif
end

// Macro drive during the whole test, trst_ni low or high: only channel 5 may
// close, a close follows at least one all-open edge, and an ownership change
// leaves the macros open for the cycle after it
bit tp_watch = 0;
logic [NUM_CH-1:0] tp_sw_q = '0;
logic [NUM_CH-1:0] tp_den_q = '0;
bit tp_owns_q = 0;
int tp_bad_macro = 0;
always @(posedge clk) begin
  #(200ps);
  if (tp_watch && rst_n) begin
    if (sw !== '0 && sw !== (NUM_CH'(1) << TP_CH)) begin
      tp_bad_macro++;
      err($sformatf("trst_clk_phase: sw_o 0x%0h closes a channel other than %0d", sw, TP_CH));
    end
    if (dm_en !== '0 && dm_en !== (NUM_CH'(1) << TP_CH)) begin
      tp_bad_macro++;
      err($sformatf("trst_clk_phase: dm_en_o 0x%0h enables a channel other than %0d", dm_en, TP_CH
          ));
    end
    if (sw !== '0 && tp_sw_q !== '0 && sw !== tp_sw_q) begin
      tp_bad_macro++;
      err($sformatf("trst_clk_phase: sw_o 0x%0h -> 0x%0h with no all-open cycle", tp_sw_q, sw));
    end
    if (net_owns !== tp_owns_q && (sw !== '0 || dm_en !== '0)) begin
      tp_bad_macro++;
      err("trst_clk_phase: ownership changed with the macros not open after the edge");
    end
  end
  tp_sw_q   = sw;
  tp_den_q  = dm_en;
  tp_owns_q = net_owns;
end

// The drive words as they enter the arbiter (X1's ofs word, X3's enables)
`ifndef OXBOW_GL_NETLIST
function automatic bit [21:0] tp_arb_ofs();
  return 22'(u_dut.u_net.u_arbiter.net_ofs_i);
endfunction
function automatic bit [15:0] tp_arb_den();
  return 16'(u_dut.u_net.u_arbiter.net_dm_en_i);
endfunction
`else
// The netlist has no arbiter instance: the test is not run at gate level
function automatic bit [21:0] tp_arb_ofs();
  $fatal(1, "trst_clk_phase probes the RTL hierarchy; not a gate-level test");
  return '0;
endfunction
function automatic bit [15:0] tp_arb_den();
  $fatal(1, "trst_clk_phase probes the RTL hierarchy; not a gate-level test");
  return '0;
endfunction
`endif

task automatic tp_trst_release();
  tck_n_cycles(1, 2);
  // off any clk_i edge's time step, like the falls (TCK at 2 T_c would put
  // the release on an edge)
  @(posedge clk);
  #(5ns);
  set_trst(1);
  tck_n_cycles(1, 3);
  tlr();
  enter_ijtag();
endtask

// The tester sequence of section 11 (engine stopped beforehand): own_req
// with the drive open, granted, then channel 5 closed and its delay monitor on
task automatic tp_own_ch5();
  bit [21:0] w;
  unlock_and_open(1, 1, 1);
  want_from_model();
  drv.want_sib[EL_SIB_CH0+TP_CH] = 1;
  net_scan();
  take_ownership();
  w = ofs_word(1, 1, TP_CH, $urandom_range(1023), $urandom_range(1), $urandom_range(7));
  ofs_write(w);
  dly_write(TP_CH, 1);
  settle();
  check_macros_net("trst_clk_phase (a): network owns, channel 5 closed");
  check_eq("trst_clk_phase (a): sw_o before the fall", sw, NUM_CH'(1) << TP_CH);
endtask

// (a) one fall of trst_ni p_ps after a clk_i edge, mid-scan (TCK shifting)
task automatic tp_drive_fall(int iter, int p_ps);
  bit [21:0] w0, w[7];
  bit [15:0] d0, d[7];
  logic [NUM_CH-1:0] s[7], den[7];
  logic o[7];
  realtime t_edge0, t_fall;
  int c_min, c_max, c_ofs, c_den;
  w0 = tp_arb_ofs();
  d0 = tp_arb_den();
  tck_n_cycles(1, 1);
  tck_n_cycles(0, 2);  // Select-DR, Capture-DR, Shift-DR
  fork
    tck_n_cycles(0, 12);  // the probe shifts on while TRST_N falls
    begin
      @(posedge clk);
      t_edge0 = $realtime;
      if (p_ps > 0) #(p_ps * 1ps);
      set_trst(0);
      t_fall = $realtime;
      #(1ps);
      w[0] = tp_arb_ofs();
      d[0] = tp_arb_den();
      for (int k = 1; k <= 6; k++) begin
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
  // the spec's edge: the second after the fall; a fall at an edge's own time
  // step may be sampled by that edge, so the first after it is allowed too
  c_max = 2;
  c_min = (t_fall == t_edge0) ? 1 : 2;
  if (w[0] != w0 || d[0] != d0)
    err($sformatf(
        "trst_clk_phase (a) %0d: drive words changed at the fall itself (%0t, %0d ps after an edge): ofs 0x%0h -> 0x%0h, enables 0x%0h -> 0x%0h",
        iter,
        t_fall,
        p_ps,
        w0,
        w[0],
        d0,
        d[0]
        ));
  c_ofs = 0;
  c_den = 0;
  for (int k = 6; k >= 1; k--) begin
    if (w[k] == 0) c_ofs = k;
    if (d[k] == 0) c_den = k;
  end
  for (int k = 1; k <= 6; k++) begin
    if (w[k] != 0 && w[k] != w0)
      err($sformatf(
          "trst_clk_phase (a) %0d: ofs word 0x%0h at edge %0d is neither 0x%0h nor 0",
          iter,
          w[k],
          k,
          w0
          ));
    if (c_ofs != 0 && k > c_ofs && w[k] != 0)
      err($sformatf("trst_clk_phase (a) %0d: ofs word back to 0x%0h at edge %0d", iter, w[k], k));
  end
  if (c_ofs < c_min || c_ofs > c_max || c_den != c_ofs)
    err($sformatf(
        "trst_clk_phase (a) %0d: ofs word cleared at clk_i edge %0d, enables at %0d after the fall %0d ps after an edge (the specification's edge: %0d)",
        iter,
        c_ofs,
        c_den,
        p_ps,
        c_max
        ));
  else begin
    // the arbiter sees the open words at the edge after the clear
    for (int k = 1; k <= 6; k++) begin
      logic [NUM_CH-1:0] exp_sw;
      exp_sw = (k <= c_ofs) ? NUM_CH'(1) << TP_CH : '0;
      if (s[k] !== exp_sw || den[k] !== exp_sw || o[k] !== (k <= c_ofs))
        err($sformatf(
            "trst_clk_phase (a) %0d: edge %0d after the fall: sw_o 0x%0h dm_en_o 0x%0h net_owns_o %0b, expected 0x%0h 0x%0h %0b (words cleared at edge %0d)",
            iter,
            k,
            s[k],
            den[k],
            o[k],
            exp_sw,
            exp_sw,
            k <= c_ofs,
            c_ofs
            ));
    end
  end
  if (w[0] != w0 || d[0] != d0)
    $display(
        "trst_clk_phase (a) %0d: trst_ni fell %0.3f ns after a clk_i edge: drive words cleared at the fall, between edges",
        iter,
        p_ps / 1000.0
    );
  else
    $display(
        "trst_clk_phase (a) %0d: trst_ni fell %0.3f ns after a clk_i edge: drive words cleared at edge %0d, macros open and ownership released at edge %0d",
        iter,
        p_ps / 1000.0,
        c_ofs,
        c_ofs + 1
    );
  wait_clk(4);
  tp_trst_release();
endtask

// Bus transfers since index n0 against the commands sent since then, in
// order; a command marked optional may be missing (dropped whole)
int tp_torn = 0;
task automatic tp_check_bus(string where, int n0, tp_xfer_t sent[$], bit optional[$]);
  int j;
  j = n0;
  foreach (sent[i]) begin
    if (j < tp_bus_log.size() && tp_bus_log[j] == sent[i]) j++;
    else if (!optional[i])
      err($sformatf(
          "%s: command %0d (wr %0b addr 0x%0h data 0x%0h be 0x%0h) missing on the bus",
          where,
          i,
          sent[i].wr,
          sent[i].addr,
          sent[i].wdata,
          sent[i].be
          ));
  end
  for (; j < tp_bus_log.size(); j++) begin
    tp_torn++;
    err($sformatf(
        "%s: torn or spurious transfer wr %0b addr 0x%0h data 0x%0h be 0x%0h (no command sent)",
        where,
        tp_bus_log[j].wr,
        tp_bus_log[j].addr,
        tp_bus_log[j].wdata,
        tp_bus_log[j].be
        ));
  end
endtask

// (b) one WRITE of CH_EN = value; trst_ni falls at o_ps from the load edge E
// (E from the calibration run: d_cal after the Update-DR edge), or not at
// all (calibration). Returns whether the write reached the bus.
real tp_d_cal = 0;
int tp_whole = 0, tp_dropped = 0, tp_last_ns = 0;
task automatic tp_bridge_fall(int iter, bit cal, int o_ps, bit [31:0] value, inout bit [31:0] ch_en,
                              input int rst_base);
  tp_xfer_t sent[$];
  bit opt[$];
  int n0, l0;
  realtime t_prev, t_upd, t_fall, t_e;
  bit [31:0] rd;
  bit wrote, loaded;
  string where;
  where = cal ? "trst_clk_phase (b) calibration" : $sformatf("trst_clk_phase (b) %0d", iter);
  n0 = tp_bus_log.size();
  l0 = tp_load_t.size();
  t_fall = 0;
  // the same phase of TCK against clk_i at every write (TCK period 2 T_c)
  @(posedge clk);
  #(3ns);
  t_prev = drv.t_upd_dr;
  fork
    br_issue(2'b10, 16'(A_CH_EN), value, 4'hF);
    if (!cal) begin
      while (drv.t_upd_dr == t_prev) begin
        @(posedge tck);
        #(1ps);
      end
      t_upd  = drv.t_upd_dr;
      t_fall = t_upd + tp_d_cal + o_ps;
      if (t_fall <= $realtime) err($sformatf("%s: fall time %0t already past", where, t_fall));
      else begin
        real wait_ps;
        wait_ps = t_fall - $realtime;
        #(wait_ps * 1ps);
      end
      set_trst(0);
      t_fall = $realtime;
    end
  join
  if (cal) begin
    t_upd = drv.t_upd_dr;
    wait_clk(12);
  end else begin
    wait_clk(12);
    tp_trst_release();
    unlock_and_open(1, 0, 0);
  end
  wait_clk(10);
  wrote  = tp_bus_log.size() > n0 && tp_bus_log[n0].wr;
  // the write's own load edge, before the read back adds one
  loaded = tp_load_t.size() > l0;
  if (loaded) t_e = tp_load_t[l0];
  sent.push_back('{1'b1, 16'(CSR_AW'(A_CH_EN)), value, 4'hF});
  opt.push_back(!cal);
  // read back: CH_EN holds the whole new word or the old one
  mon_read(A_CH_EN, rd);
  sent.push_back('{1'b0, 16'(CSR_AW'(A_CH_EN)), 32'h0, 4'hF});
  opt.push_back(0);
  tp_check_bus(where, n0, sent, opt);
  check_eq({where, ": CH_EN after it"}, rd, wrote ? value : ch_en);
  check_eq({where, ": bridge count (transfers since rst_ni)"}, brc[65:58],
           8'(tp_bus_log.size() - rst_base));
  ch_en = rd;
  if (cal) begin
    if (!loaded) err("trst_clk_phase (b): the calibration write never loaded");
    else tp_d_cal = t_e - t_upd;
  end else begin
    string load_s, outcome_s, window_s;
    // a load after the fall is at the calibrated edge or not at all
    if (loaded && t_e - t_upd != tp_d_cal)
      err($sformatf(
          "%s: load edge %0t is not the calibrated one (%0.1f ns after Update-DR)",
          where,
          t_e,
          tp_d_cal / 1000.0
          ));
    if (wrote) tp_whole++;
    else tp_dropped++;
    window_s = "";
    if (o_ps > 19000 && o_ps < 20000) begin
      tp_last_ns++;
      window_s = ", in the last ns before E+1";
    end
    load_s = loaded ? "the command loaded at E" : "the command never loaded";
    outcome_s = wrote ? "WHOLE write of CH_EN on the bus" : "DROPPED whole, no bus transfer";
    $display("trst_clk_phase (b) %0d: trst_ni fell at E%s%0.3f ns%s; %s: %s", iter,
             o_ps < 0 ? "-" : "+", (o_ps < 0 ? -o_ps : o_ps) / 1000.0, window_s, load_s, outcome_s);
  end
endtask

task automatic t_trst_clk_phase();
  int phases[$];
  int offsets[$];
  int iter;
  int rst_base;
  bit [31:0] ch_en, value;
  int tc_ps;
  tc_ps = 2 * clk_half_ps;
  m.eng_idle = 0;  // granted and conflict are checked here at the pins
  mon_setup();
  rst_base = tp_bus_log.size();
  tp_watch = 1;
  mon_stop_engine();
  // (a) 0.5 ns steps over the clk_i period, then random phases. A fall in
  // the very time step of an edge is a race between two simulator
  // processes, not a phase: phase 0 is taken 1 ps after the edge.
  for (int p = 0; p < tc_ps; p += 500) phases.push_back(p == 0 ? 1 : p);
  // (at most 2 ps before the next edge, so the sample 1 ps after the fall
  // stays off that edge's time step)
  for (int r = 0; r < 8; r++) phases.push_back(1 + $urandom_range(tc_ps - 3));
  iter = 0;
  foreach (phases[i]) begin
    tp_own_ch5();
    tp_drive_fall(iter++, phases[i]);
  end
  // the tester's release after the last fall: nothing stays closed
  check_eq("trst_clk_phase (a): sw_o after the falls", sw, 0);
  check_eq("trst_clk_phase (a): net_owns_o after the falls", net_owns, 0);
  // (b) TCK at half the clk_i rate, so every write meets clk_i at one phase
  set_ratio(0.5);
  unlock_and_open(1, 0, 0);
  mon_read(A_CH_EN, ch_en);
  value = ch_en ^ 32'h0F0F_1234;
  tp_bridge_fall(0, 1, 0, value, ch_en, rst_base);
  $display("trst_clk_phase (b): the write loads in clk_i %0.1f ns after its Update-DR edge",
           tp_d_cal / 1000.0);
  // around E, then every 100 ps of the last nanosecond before E+1, then random
  // (a fall on an edge is taken 1 ps after it, as in (a))
  offsets = '{
      -39999,
      -30000,
      -21000,
      -19999,
      -19000,
      -15000,
      -10000,
      -5000,
      -1000,
      -500,
      1,
      500,
      1000,
      5000,
      10000,
      15000,
      18000,
      20001,
      20500,
      25000,
      30000,
      39500
  };
  for (int o = 19000; o < 20000; o += 100) offsets.push_back(o);
  offsets.push_back(19950);
  offsets.push_back(19990);
  for (int r = 0; r < 6; r++) offsets.push_back((int'($urandom_range(79998)) - 39999) | 1);
  iter = 0;
  foreach (offsets[i]) begin
    // a fall before the Update-DR edge is no command in flight: not this case
    if (tp_d_cal + offsets[i] < 1000) begin
      $display("trst_clk_phase (b): offset %0d ps skipped, before the Update-DR edge", offsets[i]);
      // the sweep must reach one clk_i period before the load edge at least
      if (offsets[i] >= -20000) err("trst_clk_phase (b): the load edge is too close to Update-DR");
      continue;
    end
    do value = $urandom; while (value == ch_en);
    tp_bridge_fall(iter++, 0, offsets[i], value, ch_en, rst_base);
  end
  tp_watch = 0;
  if (tp_whole == 0 || tp_dropped == 0)
    err($sformatf(
        "trst_clk_phase (b): %0d whole and %0d dropped writes: the sweep did not reach both sides of the clear",
        tp_whole,
        tp_dropped
        ));
  $display(
      "trst_clk_phase: (a) %0d falls over the clk_i period, %0d macro errors; (b) %0d falls around the load edge (%0d in the last ns before E+1): %0d whole writes, %0d dropped whole, %0d torn or spurious transfers",
      phases.size(), tp_bad_macro, iter, tp_last_ns, tp_whole, tp_dropped, tp_torn);
endtask
