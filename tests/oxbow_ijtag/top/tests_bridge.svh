// Bridge, crossing, clock and reset tests (specification sections 4, 9, 10 and
// 12). Included in tb_top.

bit [97:0] brc;  // bridge TDR as captured by the last scan

// One bridge command in one scan (SIB_mon must be open)
task automatic br_issue(bit [1:0] cmd, bit [15:0] addr, bit [31:0] wdata, bit [3:0] be);
  want_from_model();
  drv.want_br = {$urandom, $urandom, $urandom, $urandom};
  drv.want_br[53:38] = addr;
  drv.want_br[37:6] = wdata;
  drv.want_br[5:2] = be;
  drv.want_br[1:0] = cmd;
  net_scan();
  brc = drv.got_el[EL_BR][97:0];
endtask

// NOP scans until the response is in (pending 0, done 1)
task automatic br_poll(int max_polls = 200);
  for (int i = 0; i < max_polls; i++) begin
    br_issue(2'b00, 16'($urandom), $urandom, 4'($urandom));
    if (!brc[54] && brc[56]) return;
    idle_tck(8);
  end
  err("bridge response never arrived (pending stayed high)");
endtask

// Waits for the bus to complete a transaction (clk_i side)
task automatic wait_bus_done(int n_before, int max_clk);
  for (int i = 0; i < max_clk && bus_done == n_before; i++) @(posedge clk);
  if (bus_done == n_before) err("bus transaction never completed");
endtask

real worst_margin_req = -1e9, worst_margin_spec = -1e9;
real worst_cycles = 0;

task automatic t_bridge_slave();
  int n_tx, n_to;
  bit [7:0] count;
  real tc;
  n_tx = 0;
  n_to = 0;
  full_reset();
  enter_ijtag();
  unlock_and_open(1, 0, 0);
  count = 0;
  tc = 2.0 * clk_half_ps / 1000.0;
  for (int i = 0; i < 270; i++) begin
    bit [ 1:0] cmd;
    bit [15:0] addr;
    bit [31:0] wdata, exp_rdata;
    bit [3:0] be;
    int nb;
    bit timeout_case;
    realtime t_issue;
    real cyc;
    int kind;
    kind = (i % 9 == 8) ? 1 + (i / 9) % 3 : 0;  // every ninth: a timeout case
    timeout_case = kind != 0;
    u_avs.stuck_wait = kind == 1;
    u_avs.no_rdv = kind == 2;
    u_avs.wait_min = 0;
    u_avs.wait_max = int'($urandom_range(12));
    u_avs.lat_min = 1;
    u_avs.lat_max = (kind == 3) ? BRIDGE_TIMEOUT + 10 : 1 + int'($urandom_range(12));
    if (kind == 3) u_avs.lat_min = BRIDGE_TIMEOUT + 10;
    u_avs.rearm();
    wait_clk(2);
    m.br_answer = !timeout_case;
    m.br_lat_c = u_avs.wait_max + u_avs.lat_max + 4;
    cmd = (kind >= 2 || $urandom_range(1)) ? 2'b01 : 2'b10;
    addr = 16'($urandom);
    wdata = $urandom;
    be = 4'($urandom);
    nb = bus_done;
    br_issue(cmd, addr, wdata, be);
    t_issue = drv.t_upd_dr;
    count++;
    if (!timeout_case) begin
      wait_bus_done(nb, 200);
      cyc = (bus_t_done - t_issue) / 1000.0 / tc;
      // requirement: 12 T_c plus the slave's latency; specification 10.2: 6 T_c
      if (cyc > 12 + u_avs.last_wait + u_avs.last_lat)
        err($sformatf(
            "completion %0.2f T_c after Update-DR > 12 + W %0d + R %0d",
            cyc,
            u_avs.last_wait,
            u_avs.last_lat
            ));
      if (cyc > 6 + u_avs.last_wait + u_avs.last_lat)
        err($sformatf(
            "completion %0.2f T_c after Update-DR > 6 + W %0d + R %0d (spec 10.2)",
            cyc,
            u_avs.last_wait,
            u_avs.last_lat
            ));
      if (cyc - u_avs.last_wait - u_avs.last_lat > worst_cycles)
        worst_cycles = cyc - u_avs.last_wait - u_avs.last_lat;
      check_eq("slave saw the address", u_avs.last_addr, CSR_AW'(addr));
      check_eq("slave saw read/write", u_avs.last_was_read, cmd == 2'b01);
      check_eq("slave saw the byte enables", u_avs.last_be, be);
      if (cmd == 2'b10) check_eq("slave saw the write data", u_avs.last_wdata, wdata);
    end else begin
      n_to++;
      wait_clk(BRIDGE_TIMEOUT + 20);
      if (kind == 1)
        check_eq("timeout edge S + BRIDGE_TIMEOUT", bus_f_edge - bus_s_edge, BRIDGE_TIMEOUT);
      check_eq("bus idle after the timeout", avm_read || avm_write, 0);
    end
    n_tx++;
    br_poll();
    // explicit result checks (the model checks every bit as well)
    check_eq("bridge count", brc[65:58], count);
    check_eq("bridge error", brc[57], timeout_case);
    check_eq("bridge overrun", brc[55], 0);
    if (cmd == 2'b01) begin
      exp_rdata = timeout_case ? 32'h0 : u_avs.peek(int'(CSR_AW'(addr)));
      check_eq("bridge read data", brc[97:66], exp_rdata);
    end
    if (kind == 3) wait_clk(40);  // the late readdatavalid comes while idle
  end
  u_avs.stuck_wait = 0;
  u_avs.no_rdv = 0;
  $display(
      "bridge_slave: %0d transactions (%0d timeouts), count wrapped, worst completion %0.2f T_c + W + R after Update-DR",
      n_tx, n_to, worst_cycles);
endtask

// ------------------------------------------------------ update in flight ----
task automatic ofs_write(bit [21:0] word, int idle_after = 2);
  want_from_model();
  drv.want_ofs = 26'({$urandom, $urandom});
  drv.want_ofs[21:0] = word;
  net_scan(idle_after);
  note_sent();
endtask

function automatic bit [21:0] ofs_word(bit own, bit conn, int ch, int b, bit s, int smv);
  bit [21:0] w;
  w = 0;
  w[0] = own;
  w[1] = conn;
  w[5:2] = 4'(ch);
  w[17:6] = 12'(b);
  w[18] = s;
  w[21:19] = 3'(smv);
  return w;
endfunction

task automatic take_ownership();
  ofs_write(ofs_word(1, 0, 0, 0, 0, 0));
  settle();
  for (int i = 0; i < 50 && !net_owns; i++) wait_clk(10);
  check_eq("network granted", net_owns, 1);
endtask

task automatic t_update_in_flight();
  bit [21:0] wa, wb, wc;
  full_reset();
  enter_ijtag();
  torn_chk = 1;
  unlock_and_open(1, 1, 1);
  want_from_model();
  for (int k = 0; k < NUM_CH; k++) drv.want_sib[EL_SIB_CH0+k] = (k < 2);
  net_scan();
  take_ownership();
  // 1. X1 with clk_i stopped: A in flight, B held, C supersedes B
  clk_run = 0;
  wa = ofs_word(1, 1, 2, $urandom, $urandom, $urandom);
  wb = ofs_word(1, 1, 5, $urandom, $urandom, $urandom);
  wc = ofs_word(1, 1, 7 % NUM_CH, $urandom, $urandom, $urandom);
  ofs_write(wa);
  ofs_write(wb);
  check_eq("pending captured while A is in flight", drv.got_el[EL_OFS][22], 1);
  ofs_write(wc);
  check_eq("pending captured while B is held", drv.got_el[EL_OFS][22], 1);
  idle_tck(50);
  ofs_write(wc);
  check_eq("pending while clk_i is stopped", drv.got_el[EL_OFS][22], 1);
  clk_run = 1;
  settle();
  settle();
  check_macros_net("X1 after the clock restart");
  ofs_write(wc);
  check_eq("pending after the crossing drained", drv.got_el[EL_OFS][22], 0);
  // 2. X3: delay enables held the same way
  ofs_write(ofs_word(1, 0, 0, 0, 0, 0));
  settle();
  clk_run = 0;
  for (int i = 0; i < 3; i++) begin
    want_from_model();
    drv.want_dly[0] = 18'($urandom);
    drv.want_dly[1] = 18'($urandom);
    net_scan();
    note_sent();
    if (i > 0) check_eq("dly pending while X3 is busy", got(EL_DLY0 + 0, 1), 1);
  end
  clk_run = 1;
  settle();
  settle();
  check_macros_net("X3 after the clock restart");
  // 3. back-to-back updates at TCK = 3 x clk_i, the latest must arrive
  set_ratio(3.0);
  want_from_model();
  for (int k = 0; k < NUM_CH; k++) drv.want_dly[k] = '0;
  net_scan();
  note_sent();
  unlock_and_open(0, 1, 0);
  for (int i = 0; i < 40; i++)
    ofs_write(ofs_word(1, 1, $urandom_range(NUM_CH - 1), $urandom, $urandom, $urandom), 0);
  settle();
  settle();
  check_macros_net("after 40 back-to-back updates");
  set_ratio(1.0 / 1.13);
  // 4. X5: one command in flight, one held, a third dropped (overrun)
  ofs_write(ofs_word(0, 0, 0, 0, 0, 0));
  unlock_and_open(1, 0, 0);
  u_avs.wait_max = 0;
  u_avs.lat_max = 2;
  m.br_lat_c = 6;
  begin
    int n0;
    bit [31:0] d2;
    bit [15:0] a2;
    n0 = u_avs.n_accept;
    clk_run = 0;
    br_issue(2'b01, 16'h0003, 32'h0, 4'hF);
    a2 = 16'h0005;
    d2 = $urandom;
    br_issue(2'b10, a2, d2, 4'hF);
    check_eq("bridge pending with a command in flight", brc[54], 1);
    br_issue(2'b01, 16'h0009, 32'h0, 4'hF);
    check_eq("bridge pending with a command held", brc[54], 1);
    check_eq("held command in the update stage", brc[53:0], {a2, d2, 4'hF, 2'b10});
    br_issue(2'b00, 16'h0, 32'h0, 4'h0);
    check_eq("overrun after the third command", brc[55], 1);
    check_eq("held command kept by the drop", brc[53:0], {a2, d2, 4'hF, 2'b10});
    clk_run = 1;
    // the held command launches at a TCK edge once the acknowledge is back
    wait_clk(20);
    idle_tck(20);
    wait_clk(40);
    idle_tck(20);
    wait_clk(40);
    check_eq("exactly two transactions after the restart", u_avs.n_accept - n0, 2);
    check_eq("second transaction was the held write", u_avs.last_addr, CSR_AW'(a2));
    check_eq("held write data", u_avs.last_wdata, d2);
    m.br_mem_write(int'(a2), d2, 4'hF);
    m.br_resync(m.br_master_count + 1, 0, brc[97:66], 1);
    m.br_overrun = 1;
    m.br_rdata = u_avs.peek(3);
    m.br_upd = {a2, d2, 4'hF, 2'b10};
    br_poll();
    check_eq("count after the two", brc[65:58], 8'(m.br_master_count));
    check_eq("overrun stays until the next accepted command", brc[55], 1);
    br_issue(2'b01, 16'h0005, 32'h0, 4'hF);
    br_poll();
    check_eq("overrun cleared by an accepted command", brc[55], 0);
    check_eq("read of the held write", brc[97:66], d2);
  end
  $display("update_in_flight: X1, X3 held and superseded, X5 held and overrun, %0d torn words",
           torn_seen);
endtask

// ------------------------------------------------------------ clock ratio ----
task automatic t_clock_ratio();
  real ratios[$];
  int n_upd, n_br;
  n_upd  = 0;
  n_br   = 0;
  ratios = '{0.1, 3.0, 1.0, 0.25, 2.5, 0.5, 1.7};
  for (int i = 0; i < 5; i++) ratios.push_back(0.1 + 2.9 * ($urandom_range(1000) / 1000.0));
  u_avs.wait_max = 3;
  u_avs.lat_max = 3;
  m.br_lat_c = 10;
  full_reset();
  torn_chk = 1;
  enter_ijtag();
  unlock_and_open(1, 1, 1);
  want_from_model();
  for (int k = 0; k < NUM_CH; k++) drv.want_sib[EL_SIB_CH0+k] = (k % 5 == 1);
  net_scan();
  take_ownership();
  foreach (ratios[r]) begin
    set_ratio(ratios[r]);
    $display("clock_ratio: TCK/clk_i = %0.3f", ratios[r]);
    for (int i = 0; i < 6; i++) begin
      want_from_model();
      drv.want_ofs[21:0] =
          ofs_word(1, $urandom, $urandom_range(NUM_CH - 1), $urandom, $urandom, $urandom);
      for (int k = 0; k < NUM_CH; k++) drv.want_dly[k] = 18'($urandom);
      if (m.br_settled()) begin
        drv.want_br = {$urandom, $urandom, $urandom, $urandom};
        drv.want_br[1:0] = $urandom_range(1) ? 2'b01 : 2'b10;
        n_br++;
      end
      net_scan(int'($urandom_range(2)));
      note_sent();
      n_upd++;
    end
    settle();
    settle();
    if (m.arb_set == 2'b10) check_macros_net($sformatf("ratio %0.3f", ratios[r]));
    else err("network lost ownership");
    want_from_model();
    net_scan();
  end
  $display("clock_ratio: %0d ratios, %0d updates, %0d bridge commands, %0d torn words",
           ratios.size(), n_upd, n_br, torn_seen);
endtask

// -------------------------------------------------------------- TCK stop ----
task automatic t_tck_stop();
  bit dummy;
  u_avs.wait_max = 4;
  u_avs.lat_max = 4;
  m.br_lat_c = 12;
  full_reset();
  torn_chk = 1;
  enter_ijtag();
  unlock_and_open(1, 1, 0);
  // 1. a bridge transaction completes while TCK is stopped (low, then high)
  for (int lvl = 0; lvl < 2; lvl++) begin
    int nb;
    nb = bus_done;
    want_from_model();
    drv.want_br[53:0] = {16'h0007, $urandom, 4'hF, 2'b10};
    // stop right after Update-DR
    net_scan(0);
    if (lvl == 1) tck_rise(0, 0, dummy);
    wait_bus_done(nb, 400);
    wait_clk(300);
    check_eq("bus idle while TCK is stopped", avm_read || avm_write, 0);
    if (lvl == 1) begin
      #(drv.tck_hi_ps * 1ps);
      jif.tck = 0;
    end
    br_poll();
  end
  // 2. the engine keeps driving the macros while TCK is stopped
  for (int i = 0; i < 200; i++) begin
    @(negedge clk);
    tb_eng_sw   = NUM_CH'(1) << $urandom_range(NUM_CH - 1);
    tb_eng_beta = DAC_BITS'($urandom);
    tb_eng_sm   = 3'($urandom);
  end
  tb_eng_sw = '0;
  wait_clk(4);
  // 3. TCK stopped in the middle of Shift-DR for a long time, both levels,
  // while an ofs update and a bridge write cross
  want_from_model();
  drv.want_ofs[21:0] = ofs_word(1, 0, 0, 0, 0, 0);
  drv.want_br[53:0]  = {16'h0009, $urandom, 4'hF, 2'b10};
  net_scan(0);
  drv.stop_lo_bit = m.path_len() / 3;
  drv.stop_hi_bit = m.path_len() / 2;
  drv.stop_ps = 20_000_000;
  want_from_model();
  drv.want_ofs[21:0] = ofs_word(1, 0, 0, 5, 1, 2);
  net_scan();
  drv.stop_lo_bit = -1;
  drv.stop_hi_bit = -1;
  check_eq("bridge write done while TCK was stopped", u_avs.last_addr, 4'h9);
  note_sent();
  // 4. the reverse: clk_i stopped; scans never wait on it
  clk_run = 0;
  for (int i = 0; i < 20; i++) begin
    want_from_model();
    drv.want_ofs[21:0] = ofs_word(1, 0, 0, $urandom, $urandom, 0);
    net_scan();
    note_sent();
  end
  check_eq("ofs pending while clk_i is stopped", drv.got_el[EL_OFS][22], 1);
  clk_run = 1;
  settle();
  settle();
  want_from_model();
  net_scan();
  check_eq("ofs pending after clk_i restarted", drv.got_el[EL_OFS][22], 0);
  for (int i = 0; i < 50 && !net_owns; i++) wait_clk(10);
  check_macros_net("after clk_i restart");
  $display(
      "tck_stop: TCK stopped low and high during bus traffic and mid-scan; clk_i stopped during 20 scans");
endtask

// ---------------------------------------------------------------- resets ----
task automatic t_resets();
  bit dummy;
  int len_before;
  u_avs.wait_max = 2;
  u_avs.lat_max = 2;
  m.br_lat_c = 8;
  full_reset();
  torn_chk = 1;
  enter_ijtag();
  // 1. TRST_N mid-scan with the network owning
  unlock_and_open(1, 1, 1);
  take_ownership();
  ofs_write(ofs_word(1, 1, 3, 100, 0, 1));
  settle();
  check_macros_net("before TRST_N");
  tck_n_cycles(1, 1);
  tck_n_cycles(0, 2);
  tck_n_cycles(0, 40);  // Shift-DR
  set_trst(0);
  #(1ns);
  check_eq("TDO_EN cleared by TRST_N", tdo_en, 0);
  wait_clk(6);
  check_eq("ownership released after TRST_N", net_owns, 0);
  check_eq("switches open after TRST_N", sw, 0);
  tck_n_cycles(1, 2);
  set_trst(1);
  tck_n_cycles(1, 3);
  tlr();
  enter_ijtag();
  want_from_model();
  net_scan();
  check_eq("path after TRST_N", drv.last_len, 4);
  // 2. TRST_N mid-transaction: the bus master finishes the transaction
  unlock_and_open(1, 0, 0);
  u_avs.wait_max = 10;
  u_avs.wait_min = 10;
  u_avs.rearm();
  wait_clk(2);
  m.br_lat_c = 20;
  begin
    int nb;
    nb = bus_done;
    br_issue(2'b10, 16'h0011, 32'hA5A5_0F0F, 4'hF);
    wait_clk(3);
    set_trst(0);
    wait_clk(40);
    check_eq("transaction completed through TRST_N", bus_done - nb, 1);
    check_eq("bus idle after it", avm_read || avm_write, 0);
    tck_n_cycles(1, 2);
    set_trst(1);
    tck_n_cycles(1, 3);
    tlr();
    enter_ijtag();
    unlock_and_open(1, 0, 0);
    want_from_model();
    net_scan();
    check_eq("bridge pending after TRST_N", drv.got_el[EL_BR][54], 0);
    check_eq("bridge done after TRST_N", drv.got_el[EL_BR][56], 0);
    check_eq("bridge count after TRST_N", drv.got_el[EL_BR][65:58], 0);
    br_issue(2'b01, 16'h0011, 0, 4'hF);
    br_poll();
    check_eq("read after TRST_N", brc[97:66], 32'hA5A5_0F0F);
  end
  u_avs.wait_min = 0;
  u_avs.wait_max = 2;
  u_avs.rearm();
  m.br_lat_c = 8;
  // 3. Test-Logic-Reset by TMS from Shift-DR: fail count kept
  want_from_model();
  drv.want_sib[EL_SIB_KEY] = 1;
  net_scan();
  want_from_model();
  drv.want_key = wrong_key(2);
  drv.want_sib[EL_SIB_OFS] = 1;
  net_scan();
  tck_n_cycles(1, 1);
  tck_n_cycles(0, 2);
  tck_n_cycles(0, 10);  // Shift-DR
  tck_n_cycles(1, 5);  // Exit1, Update-DR, Select-DR, Select-IR, TLR
  tck_n_cycles(0, 1);
  enter_ijtag();
  want_from_model();
  net_scan();
  check_eq("path after Test-Logic-Reset", drv.last_len, 4);
  open_key_sib();
  key_scan(256'(key), 1);
  // the exit from Shift-DR passed Update-DR with SIB_key open: a second compare
  expect_status("fail count kept by Test-Logic-Reset", 0, 0, 2);
  // 4. rst_ni mid-transaction: bus outputs fall at once, no replay
  unlock_and_open(1, 1, 0);
  ofs_write(ofs_word(0, 0, 9, 33, 1, 2));
  u_avs.wait_min = 30;
  u_avs.wait_max = 30;
  u_avs.rearm();
  wait_clk(2);
  begin
    int ns;
    br_issue(2'b10, 16'h0021, 32'h1234_5678, 4'hF);
    for (int i = 0; i < 40 && !avm_write; i++) wait_clk(1);
    check_eq("write on the bus", avm_write, 1);
    wait_clk(5);
    len_before = m.path_len();
    set_rst(0);
    #(1ns);
    check_eq("avm_write low at once under rst_ni", avm_write, 0);
    check_eq("avm_read low at once under rst_ni", avm_read, 0);
    check_eq("avm_address 0 under rst_ni", avm_address, 0);
    check_eq("avm_writedata 0 under rst_ni", avm_writedata, 0);
    check_eq("avm_byteenable 0 under rst_ni", avm_byteenable, 0);
    u_avs.wait_min = 0;
    u_avs.wait_max = 0;
    wait_clk(10);
    tck_n_cycles(0, 3);
    set_rst(1);
    ns = bus_start;
    wait_clk(20);
    tck_n_cycles(0, 4);
    wait_clk(300);
    check_eq("no replay after rst_ni", bus_start - ns, 0);
    want_from_model();
    net_scan();
    check_eq("SIBs and key kept by rst_ni", drv.last_len, len_before);
    check_eq("ofs update stage reset by rst_ni", drv.got_el[EL_OFS][21:0], 0);
    check_eq("bridge pending after rst_ni", drv.got_el[EL_BR][54], 0);
    check_eq("bridge count after rst_ni", drv.got_el[EL_BR][65:58], 0);
    check_eq("bridge update stage after rst_ni", drv.got_el[EL_BR][53:0], 0);
  end
  $display("resets: TRST_N mid-scan and mid-transaction, TLR mid-scan, rst_ni mid-transaction");
endtask

// TRST_N and rst_ni pulses between two TCK edges (TCK stopped): the network
// must come out in Test-Logic-Reset with every SIB closed and the TDR update
// stages at their reset values (sections 4 and 12)
task automatic t_reset_tck_stopped();
  full_reset();
  enter_ijtag();
  unlock_and_open(1, 1, 1);
  ofs_write(ofs_word(0, 1, 2, 77, 1, 3));
  for (int r = 0; r < 4; r++) begin
    #(200ns);
    if (r % 2 == 0) set_trst(0);
    else set_rst(0);
    #(60ns);
    if (r % 2 == 0) set_trst(1);
    else set_rst(1);
    #(200ns);
    tck_n_cycles(1, 3);
    tlr();
    enter_ijtag();
    want_from_model();
    net_scan();
    if (r % 2 == 0) check_eq("path after TRST_N with TCK stopped", drv.last_len, 4);
    unlock_and_open(1, 1, 1);
    want_from_model();
    net_scan();
    check_eq("ofs update stage after the reset", got_el_ofs(), 0);
    ofs_write(ofs_word(0, 1, 2, 77, 1, 3));
  end
  $display("reset_tck_stopped: TRST_N and rst_ni pulses with TCK stopped");
endtask

function automatic bit [21:0] got_el_ofs();
  return drv.got_el[EL_OFS][21:0];
endfunction
