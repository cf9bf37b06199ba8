// trst_upd_inflight: a trst with an update of the network's drive still in
// its crossing (specification sections 4, 9.1 to 9.3, 11 and 12). X1
// (ofs_tdr) and X3 (the delay enables) send at every TCK edge of
// Test-Logic-Reset, which a trst forces at once, while the clk_i ends clear
// only at the second clk_i edge after the fall. Section 9.1: a crossing's
// word changes only at a launch, so an update whose toggle left before the
// trst loads in clk_i with the word that toggle carried, if its load edge
// (d3..d4 after the Update-DR edge) comes before the clear, and otherwise
// nothing loads. TCK at 8.23 ns and running through the trst, clk_i at 20 ns,
// the network owning and driving channel 1, an update to channel 15.
// (a) trst_ni low for 3 ns from 0.2 to 79.8 ns after the Update-DR edge at
// 0.2 ns steps, the edge 10.1 ns before d1 (first, 0.4 ns after d2 at the
// phase the scan has from a clk_i edge + 3 ns), never in
// an edge's time step of either clock: at every clk_i edge
// from the update to the clear edge the macros show the old drive, then the
// new word from the edge after its load, and from the edge after the clear
// they are open and ownership released; both outcomes must occur. (b) clk_i
// stopped between d2 and d3, the trst while it is stopped, clk_i resumed:
// the old drive after the first edge, the new word after the second, open
// from the third. (c) both for X3 (dm_en_o, channel 1's monitor to channel
// 15's). Both networks are checked. Included in tb_top.

localparam int TU_TCK_PS = 8230;  // TCK period
localparam int TU_PULSE_PS = 3000;  // trst_ni low time
localparam int TU_CH_OLD = 1;
localparam int TU_SWEEP_STEP_PS = 200;
localparam int TU_SWEEP_END_PS = 80000;  // four clk_i periods after the Update-DR edge
localparam int TU_IDLE = 40;  // TCK cycles after the Update-DR edge (TCK runs on)
localparam int TU_IDLE_STOP = 70;  // the same with clk_i stopped
// The Update-DR edge of the sweep 10.1 ns before d1 (mid-period, and off
// the sweep's 0.2 ns grid against clk_i's edges)
localparam int TU_D1_PS = 10100;
int tu_align_ps[2] = '{3000, 3000};  // from a clk_i edge to the scan, per crossing

// The macro outputs of one network after a clk_i edge, at their widest
typedef struct packed {
  logic [15:0] sw;
  logic [11:0] beta;
  logic sign;
  logic [2:0] sm;
  logic [15:0] den;
  logic owns;
} tu_drive_t;

function automatic tu_drive_t tu_pack(logic [NUM_CH-1:0] sw_v, logic [DAC_BITS-1:0] beta_v,
                                      logic sign_v, logic [2:0] sm_v, logic [NUM_CH-1:0] den_v,
                                      logic owns_v);
  tu_drive_t d;
  d.sw   = 16'(sw_v);
  d.beta = 12'(beta_v);
  d.sign = sign_v;
  d.sm   = sm_v;
  d.den  = 16'(den_v);
  d.owns = owns_v;
  return d;
endfunction

// The network's drive for its words (section 11, owner OWN_NET)
function automatic tu_drive_t tu_net_drive(bit [21:0] w, bit [15:0] den);
  return tu_pack(net_sw_of(w), DAC_BITS'(w[17:6]), w[18], w[21:19], NUM_CH'(den), 1'b1);
endfunction

// Owner OWN_ENGINE with the bench's idle engine (every input 0): all open
function automatic tu_drive_t tu_open_drive();
  return tu_pack(NUM_CH'(0), tb_eng_beta, tb_eng_sign, tb_eng_sm, NUM_CH'(0), 1'b0);
endfunction

function automatic string tu_show(tu_drive_t d);
  return $sformatf(
      "sw_o 0x%04h beta 0x%03h S %0d SM %0d dm_en_o 0x%04h net_owns_o %0d",
      d.sw,
      d.beta,
      d.sign,
      d.sm,
      d.den,
      d.owns
  );
endfunction

// Both networks' macro outputs 200 ps after every clk_i edge while recording
bit tu_rec = 0;
realtime tu_t[$];
tu_drive_t tu_drv[2][$];
always @(posedge clk) begin
  realtime t_edge;
  t_edge = $realtime;
  #(200ps);
  if (tu_rec) begin
    tu_t.push_back(t_edge);
    tu_drv[0].push_back(tu_pack(sw, beta, sign, sm, dm_en, net_owns));
    tu_drv[1].push_back(tu_pack(n2_sw, n2_beta, n2_sign, n2_sm, n2_dm_en, n2_owns));
  end
end

// A TCK edge in a clk_i edge's time step would be a race between simulator
// processes, not a phase: counted while recording, a bench error
realtime tu_t_clk = -1, tu_t_tck = -1;
int tu_coincide = 0;
always @(posedge clk) begin
  tu_t_clk = $realtime;
  if (tu_rec && tu_t_tck == $realtime) tu_coincide++;
end
always @(tck) begin
  tu_t_tck = $realtime;
  if (tu_rec && tu_t_clk == $realtime) tu_coincide++;
end

// Times off every edge of both clocks: clk_i toggles on its 10 ns grid, TCK
// every half period from the Update-DR edge t_u
function automatic longint tu_off_edges(longint t_ps, longint u_ps);
  while (t_ps % clk_half_ps == 0 || (t_ps - u_ps) % (TU_TCK_PS / 2) == 0) t_ps++;
  return t_ps;
endfunction

// The words of the test: 0x07 (own, connect, channel 1) and
// 0x3f (own, connect, channel 15), with beta, S and SM set apart so that a
// mixed or a reset word shows at every output; X3: the network owning with
// the switches open, channel 1's delay monitor, then channel 15's
function automatic bit [21:0] tu_ofs_old(bit x3);
  return x3 ? ofs_word(1, 0, 0, 'h1C3, 1, 3) : ofs_word(1, 1, TU_CH_OLD, 'h155, 1, 5);
endfunction
function automatic bit [21:0] tu_ofs_new();
  return ofs_word(1, 1, NUM_CH - 1, 'h2AA, 0, 2);
endfunction
function automatic bit [15:0] tu_den_old();
  return 16'(1) << TU_CH_OLD;
endfunction
function automatic bit [15:0] tu_den_new();
  return 16'(1) << (NUM_CH - 1);
endfunction

// Every delay enable of the channels whose SIB is open, in one scan
task automatic tu_dly_write(bit [15:0] en, int idle_after);
  want_from_model();
  for (int k = 0; k < NUM_CH; k++)
    if (m.sib_u[EL_SIB_CH0+k]) drv.want_dly[k] = 18'({$urandom} & ~32'h1) | 18'(en[k]);
  net_scan(idle_after);
  note_sent();
endtask

// The TAP back after a trst, the network opened and owned, the old drive set:
// X1: SIB_ofs open and SIB_dly closed, channel 1 closed; X3: the enables of
// channel 1, SIB_ofs closed again so that only X3 sends at the update
task automatic tu_setup(bit x3, string where);
  tck_n_cycles(1, 3);
  tlr();
  enter_ijtag();
  unlock_and_open(0, 1, x3);
  if (x3) begin
    want_from_model();
    drv.want_sib[EL_SIB_CH0+TU_CH_OLD] = 1;
    drv.want_sib[EL_SIB_CH0+NUM_CH-1]  = 1;
    net_scan();
  end
  take_ownership();
  ofs_write(tu_ofs_old(x3));
  if (x3) begin
    tu_dly_write(tu_den_old(), 2);
    want_from_model();
    drv.want_sib[EL_SIB_OFS] = 0;
    net_scan();
  end
  settle();
  check_macros_net({where, ": before the update"});
endtask

// Outcome of one run: the edge of the recording at which the new word first
// shows (-1: never, i.e. not loaded), per network
int tu_first_new[2];
// Bench facts of the run: the Update-DR edge and the fall
realtime tu_t_u, tu_t_f, tu_t_stop, tu_t_resume;

// One update with a trst in flight. stop_clk = 0: trst_ni falls o_ps after
// the Update-DR edge (anchor 0) or after d2 (anchor 2). stop_clk = 1: clk_i
// stops 3 ns after d2, trst_ni falls 2 ns later, clk_i resumes stop_ns after
// the stop. TCK runs throughout.
task automatic tu_update(bit x3, bit stop_clk, int anchor, int o_ps, int stop_ns);
  realtime t_prev;
  tu_t.delete();
  tu_drv[0].delete();
  tu_drv[1].delete();
  tu_coincide = 0;
  // the same phase of TCK against clk_i at every update
  @(posedge clk);
  #(tu_align_ps[x3] * 1ps);
  t_prev = drv.t_upd_dr;
  tu_rec = 1;
  fork
    begin
      if (x3) tu_dly_write(tu_den_new(), stop_clk ? TU_IDLE_STOP : TU_IDLE);
      else ofs_write(tu_ofs_new(), stop_clk ? TU_IDLE_STOP : TU_IDLE);
    end
    begin
      longint u_ps, f_ps, r_ps, now_ps;
      while (drv.t_upd_dr == t_prev) begin
        @(posedge tck);
        #(1ps);
      end
      tu_t_u = drv.t_upd_dr;
      u_ps   = longint'(tu_t_u / 1ps);
      if (stop_clk) begin
        repeat (2) @(posedge clk);
        #(3ns);
        clk_run   = 0;
        tu_t_stop = $realtime;
        #(2ns);
        f_ps = tu_off_edges(longint'($realtime / 1ps), u_ps);
      end else begin
        if (anchor == 2) begin
          repeat (2) @(posedge clk);
          f_ps = longint'($realtime / 1ps) + longint'(o_ps);
        end else f_ps = u_ps + longint'(o_ps);
        f_ps = tu_off_edges(f_ps, u_ps);
      end
      now_ps = longint'($realtime / 1ps);
      if (f_ps > now_ps) #((f_ps - now_ps) * 1ps);
      set_trst(0);
      tu_t_f = $realtime;
      r_ps   = tu_off_edges(f_ps + TU_PULSE_PS, u_ps) - f_ps;
      #(r_ps * 1ps);
      set_trst(1);
      if (stop_clk) begin
        // off the clk_i generator's time steps (the stop is 3 ns after d2)
        #((tu_t_stop + stop_ns * 1000.0 - $realtime) * 1ps);
        clk_run = 1;
        tu_t_resume = $realtime;
      end
    end
  join
  wait_clk(4);
  tu_rec = 0;
  if (tu_coincide != 0)
    err($sformatf("trst_upd_inflight: bench: %0d TCK edges in a clk_i edge's time step", tu_coincide
        ));
endtask

// Index of the k-th recorded edge after t (k = 1: the first), or a bench error
function automatic int tu_edge_after(realtime t, int k);
  foreach (tu_t[i]) begin
    if (tu_t[i] > t) begin
      if (i + k - 1 < tu_t.size()) return i + k - 1;
      break;
    end
  end
  drv.err($sformatf("trst_upd_inflight: bench: no edge %0d after %0t recorded", k, t));
  return -1;
endfunction

// The first error of the last check of each network, for the run's line
string tu_first_err[2];
function automatic void tu_fail(int n, string msg);
  if (tu_first_err[n] == "") tu_first_err[n] = msg;
  drv.err(msg);
endfunction

// The rule of sections 4, 9.1 and 11 over the recording of network n: up to
// the clear edge C2 (the second clk_i edge after the fall) the old drive, then
// possibly the new word from the edge after its load (d3 at the earliest,
// d4 at the latest when that is before the clear), never back, nothing else;
// from C3 on open and released. Returns the first edge of the new word.
function automatic int tu_check(string where, int n, tu_drive_t d_old, tu_drive_t d_new);
  int d4, d5, c1, c2, c3, first_new;
  tu_drive_t d_open;
  string at_s;
  tu_first_err[n] = "";
  d_open = tu_open_drive();
  d4 = tu_edge_after(tu_t_u, 4);
  d5 = tu_edge_after(tu_t_u, 5);
  c1 = tu_edge_after(tu_t_f, 1);
  c2 = tu_edge_after(tu_t_f, 2);
  c3 = tu_edge_after(tu_t_f, 3);
  first_new = -1;
  if (d5 < 0 || c3 < 0) return -1;
  for (int i = 0; i <= c2; i++) begin
    if (i == c2) at_s = "at";
    else at_s = "before";
    if (tu_drv[n][i] == d_new) begin
      if (first_new < 0) first_new = i;
    end else if (tu_drv[n][i] == d_old) begin
      if (first_new >= 0)
        tu_fail(n, $sformatf(
                "%s, network %0d: the old drive again at the clk_i edge at %0t after the new word",
                where,
                n + 1,
                tu_t[i]
                ));
    end else begin
      tu_fail(n, $sformatf(
              "%s, network %0d: at the clk_i edge at %0t (%s the clear edge at %0t): %s, neither the old drive (%s) nor the word the toggle carried (%s)",
              where,
              n + 1,
              tu_t[i],
              at_s,
              tu_t[c2],
              tu_show(
                  tu_drv[n][i]
              ),
              tu_show(
                  d_old
              ),
              tu_show(
                  d_new
              )
              ));
    end
  end
  if (first_new >= 0 && first_new < d4)
    tu_fail(n, $sformatf(
            "%s, network %0d: the new word at the macros from %0t, before d4 at %0t (a load before d3)",
            where,
            n + 1,
            tu_t[first_new],
            tu_t[d4]
            ));
  // d4 before the clear: the word has loaded by d4 and shows by d5
  if (d4 <= c1 && (first_new < 0 || first_new > d5))
    tu_fail(n, $sformatf(
            "%s, network %0d: the new word not at the macros by d5 at %0t, though d4 came before the clear at %0t",
            where,
            n + 1,
            tu_t[d5],
            tu_t[c2]
            ));
  for (int i = c3; i < tu_t.size(); i++) begin
    if (tu_drv[n][i] != d_open)
      tu_fail(n, $sformatf(
              "%s, network %0d: at the clk_i edge at %0t, after the clear edge at %0t: %s, not open and released (%s)",
              where,
              n + 1,
              tu_t[i],
              tu_t[c2],
              tu_show(
                  tu_drv[n][i]
              ),
              tu_show(
                  d_open
              )
              ));
  end
  return first_new;
endfunction

// Where the fall is against the edges after the Update-DR edge
int tu_regions[2][4];
function automatic int tu_region();
  for (int k = 1; k <= 3; k++) if (tu_t_f < tu_t[tu_edge_after(tu_t_u, k)]) return k - 1;
  return 3;
endfunction
function automatic string tu_region_name(int r);
  case (r)
    0: return "before d1 (the toggle not yet in the synchronizer)";
    1: return "between d1 and d2 (the toggle in its first flop)";
    2: return "between d2 and d3 (in both flops, before the load edge)";
    default: return "after d3 (after the load edge)";
  endcase
endfunction

// One run of (a): its outcome per network printed and counted; a run whose
// check found an error is WRONG, neither of the specification's outcomes
int tu_loaded[2][2], tu_unloaded[2][2], tu_wrong[2][2];  // [crossing X1/X3][network]
task automatic tu_sweep_point(bit x3, int iter, int anchor, int o_ps);
  string where, xs, outs[2], short_s[2];
  tu_drive_t d_old, d_new;
  int region, d1, c0;
  xs = x3 ? "X3" : "X1";
  where = $sformatf("trst_upd_inflight (%s) %s %0d", x3 ? "c" : "a", xs, iter);
  tu_setup(x3, where);
  d_old = tu_net_drive(tu_ofs_old(x3), x3 ? tu_den_old() : 16'h0);
  d_new = x3 ? tu_net_drive(tu_ofs_old(1), tu_den_new()) : tu_net_drive(tu_ofs_new(), 16'h0);
  tu_update(x3, 0, anchor, o_ps, 0);
  for (int n = 0; n < 2; n++) begin
    tu_first_new[n] = tu_check(where, n, d_old, d_new);
    if (tu_first_err[n] != "") begin
      tu_wrong[x3][n]++;
      outs[n] = {"WRONG: ", tu_first_err[n].substr(where.len() + 2, tu_first_err[n].len() - 1)};
      short_s[n] = "WRONG";
    end else if (tu_first_new[n] >= 0) begin
      tu_loaded[x3][n]++;
      short_s[n] = "LOADED";
      outs[n] = $sformatf(
          "LOADED before the clear, the new word at the macros from the edge at %0t",
          tu_t[tu_first_new[n]]
      );
    end else begin
      tu_unloaded[x3][n]++;
      short_s[n] = "NOT LOADED";
      outs[n] = "NOT LOADED, the old drive up to the clear";
    end
  end
  region = tu_region();
  tu_regions[x3][region]++;
  // d0: the last clk_i edge before the Update-DR edge
  d1 = tu_edge_after(tu_t_u, 1);
  c0 = tu_edge_after(tu_t_f, 1) - 1;
  $display(
      "%s: trst_ni fell at U+%0.3f ns, %0.3f ns after d%0d, %s; clear edge %0t (d%0d): %s; network 2: %s",
      where, (tu_t_f - tu_t_u) / 1000.0, (tu_t_f - tu_t[c0]) / 1000.0, c0 - d1 + 1, tu_region_name(
      region), tu_t[c0+2], c0 - d1 + 3, outs[0], short_s[1]);
endtask

// (b) the clk_i-stopped case: the first edge after the resume is d3 and the
// first that samples the pending flag; the load there, the clear at the
// second: the old drive after R1, the new word after R2, open from R3
int tu_stop_fail[2];
task automatic tu_stopped(bit x3, int iter, int stop_ns);
  string where, res_s;
  tu_drive_t d_old, d_new;
  int r1, e0, d1;
  where = $sformatf("trst_upd_inflight (%s, clk_i stopped) %s %0d", x3 ? "c" : "b",
                    x3 ? "X3" : "X1", iter);
  tu_setup(x3, where);
  e0 = drv.n_err;
  d_old = tu_net_drive(tu_ofs_old(x3), x3 ? tu_den_old() : 16'h0);
  d_new = x3 ? tu_net_drive(tu_ofs_old(1), tu_den_new()) : tu_net_drive(tu_ofs_new(), 16'h0);
  tu_update(x3, 1, 0, 0, stop_ns);
  d1 = tu_edge_after(tu_t_u, 1);
  r1 = tu_edge_after(tu_t_resume, 1);
  // bench facts: d1 not too close to the toggle (section 9.1's early case),
  // the stop between d2 and d3, the fall in it
  if (tu_t[d1] - tu_t_u < 1000)
    err({where, ": bench: d1 within 1 ns of the Update-DR edge (the late case)"});
  if (r1 != tu_edge_after(tu_t_u, 3) || r1 != tu_edge_after(tu_t_f, 1) || tu_t_f < tu_t_stop)
    err({where, ": bench: the stop is not between d2 and d3 with the fall in it"});
  for (int n = 0; n < 2; n++) begin
    tu_first_new[n] = tu_check(where, n, d_old, d_new);
    if (r1 >= 0 && (tu_drv[n][r1] != d_old || tu_drv[n][r1+1] != d_new))
      tu_fail(n, $sformatf(
              "%s, network %0d: after the resume: %s at the first edge, %s at the second; section 4: the old drive (%s), then the word the toggle carried (%s)",
              where,
              n + 1,
              tu_show(
                  tu_drv[n][r1]
              ),
              tu_show(
                  tu_drv[n][r1+1]
              ),
              tu_show(
                  d_old
              ),
              tu_show(
                  d_new
              )
              ));
  end
  if (drv.n_err == e0)
    res_s = "the old drive after the first edge, the new word after the second, open from the third";
  else if (tu_first_err[0] != "")
    res_s = {"FAILED: ", tu_first_err[0].substr(where.len() + 2, tu_first_err[0].len() - 1)};
  else res_s = "FAILED (errors above)";
  if (drv.n_err != e0) tu_stop_fail[x3]++;
  $display(
      "%s: Update-DR %0.1f ns before d1, clk_i stopped %0.1f ns after d2 for %0d ns, trst_ni fell %0.1f ns into the stop: %s",
      where, (tu_t[d1] - tu_t_u) / 1000.0, (tu_t_stop - tu_t[tu_edge_after(tu_t_u, 2)]) / 1000.0,
      stop_ns, (tu_t_f - tu_t_stop) / 1000.0, res_s);
endtask

task automatic t_trst_upd_inflight();
  int iter, shift_ps;
  full_reset();
  drv.tck_lo_ps = TU_TCK_PS / 2;
  drv.tck_hi_ps = TU_TCK_PS - TU_TCK_PS / 2;
  enter_ijtag();
  for (int x = 0; x < 2; x++) begin
    bit x3;
    x3   = 1'(x);
    // (a)/(c) the fall 0.4 ns after d2 first, then the sweep
    iter = 0;
    tu_sweep_point(x3, iter++, 2, 400);
    // from here the Update-DR edge TU_D1_PS before d1: the scan moves by the
    // difference (its TCK cycles are the same at every run)
    shift_ps = int'(tu_t[tu_edge_after(tu_t_u, 1)] - tu_t_u) - TU_D1_PS;
    tu_align_ps[x3] = ((tu_align_ps[x3] + shift_ps) % (2 * clk_half_ps) + 2 * clk_half_ps) %
        (2 * clk_half_ps);
    if (tu_align_ps[x3] < 1000) tu_align_ps[x3] += 2 * clk_half_ps;
    for (int o = TU_SWEEP_STEP_PS; o < TU_SWEEP_END_PS; o += TU_SWEEP_STEP_PS) begin
      real lead_ps;
      tu_sweep_point(x3, iter++, 0, o);
      lead_ps = tu_t[tu_edge_after(tu_t_u, 1)] - tu_t_u;
      if (lead_ps != TU_D1_PS)
        err($sformatf(
            "trst_upd_inflight: bench: the Update-DR edge %0.3f ns before d1, not %0.3f",
            lead_ps / 1000.0,
            TU_D1_PS / 1000.0
            ));
    end
    // (b)/(c) clk_i stopped
    tu_stopped(x3, 0, 100);
    tu_stopped(x3, 1, 400);
    for (int r = 0; r < 4; r++) begin
      if (tu_regions[x3][r] == 0)
        err($sformatf("trst_upd_inflight %s: no fall %s", x3 ? "X3" : "X1", tu_region_name(r)));
    end
    if (tu_loaded[x3][0] == 0 || tu_unloaded[x3][0] == 0)
      err($sformatf(
          "trst_upd_inflight %s: %0d falls with the word loaded before the clear, %0d without: the sweep did not reach both outcomes",
          x3 ? "X3" : "X1",
          tu_loaded[x3][0],
          tu_unloaded[x3][0]
          ));
    $display(
        "trst_upd_inflight %s: %0d falls (%0d/%0d/%0d/%0d before d1/d1..d2/d2..d3/after d3): %0d loaded before the clear, %0d not loaded, %0d wrong (network 2: %0d, %0d, %0d); 2 with clk_i stopped, %0d wrong",
        x3 ? "X3" : "X1", iter, tu_regions[x3][0], tu_regions[x3][1], tu_regions[x3][2],
        tu_regions[x3][3], tu_loaded[x3][0], tu_unloaded[x3][0], tu_wrong[x3][0], tu_loaded[x3][1],
        tu_unloaded[x3][1], tu_wrong[x3][1], tu_stop_fail[x3]);
  end
endtask
