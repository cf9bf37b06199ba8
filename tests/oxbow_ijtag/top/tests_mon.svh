// Tests with a real oxbow_monitor (its registers, doc/oxbow_monitor.rst
// section 9) and its C plant model (offset search 5.1, delay readout 6):
// the bridge, ownership, an offset SAR search run through ofs_tdr scans and
// the 256 delay codes through dly_tdr; and the engine_conflict case with the
// engine's drive from the bench. Included in tb_top.

localparam int A_ID = 'h00, A_PARAM0 = 'h01, A_PARAM1 = 'h02, A_PARAM2 = 'h03, A_CTRL = 'h04;
localparam int A_FRAME_PERIOD = 'h05, A_CH_EN = 'h06, A_RECAL_EN = 'h07, A_TRIM_LIMIT = 'h08;
localparam int A_DM_TIMEOUT = 'h09, A_FLOOR_CODE = 'h0A, A_SM_TABLE = 'h0B, A_STATUS = 'h0C;
localparam int A_IRQ_EN = 'h0D, A_LIVE = 'h0E, A_FRAME_NUM = 'h0F, A_DROP_CNT = 'h10;
localparam int A_SPARE = 'h11, A_PARAM3 = 'h12, A_TRIM0 = 'h20;

real mon_worst_cyc = 0;
int  mon_n_tx = 0;

// One register access through the bridge, with the completion measured
task automatic mon_access(bit wr, int addr, bit [31:0] wdata, bit [3:0] be,
                          output bit [31:0] rdata);
  int  nb;
  real cyc;
  nb = bus_done;
  br_issue(wr ? 2'b10 : 2'b01, 16'(addr), wdata, be);
  wait_bus_done(nb, 200);
  cyc = (bus_t_done - drv.t_upd_dr) / 1000.0 / (2.0 * clk_half_ps / 1000.0);
  if (cyc > mon_worst_cyc) mon_worst_cyc = cyc;
  // oxbow_monitor: W = 0, R = 1, so 12 + 1 (requirement) and 6 + 1 (10.2)
  if (cyc > 13.0) err($sformatf("oxbow_monitor access took %0.2f T_c (> 12 + 1)", cyc));
  if (cyc > 7.0) err($sformatf("oxbow_monitor access took %0.2f T_c (> 7, spec 10.2)", cyc));
  br_poll();
  check_eq($sformatf("bridge error on address 0x%0h", addr), brc[57], 0);
  rdata = brc[97:66];
  mon_n_tx++;
  m.br_resync(brc[65:58], brc[57], brc[97:66], 1);
endtask

task automatic mon_write(int addr, bit [31:0] wdata, bit [3:0] be = 4'hF);
  bit [31:0] dummy;
  mon_access(1, addr, wdata, be, dummy);
endtask

task automatic mon_read(int addr, output bit [31:0] rdata);
  mon_access(0, addr, 32'h0, 4'hF, rdata);
endtask

task automatic mon_expect(string name, int addr, bit [31:0] expv, bit [31:0] mask = '1);
  bit [31:0] value;
  mon_read(addr, value);
  check_eq($sformatf("%s (0x%02h)", name, addr), value & mask, expv & mask);
endtask

function automatic bit [31:0] lanes(bit [31:0] old, bit [31:0] wdata, bit [3:0] be);
  for (int lane = 0; lane < 4; lane++) if (be[lane]) old[lane*8+:8] = wdata[lane*8+:8];
  return old;
endfunction

task automatic mon_setup();
  use_mon = 1;
  m.br_oracle = 0;
  m.br_lat_c = 4;
  full_reset();
  enter_ijtag();
  unlock_and_open(1, 0, 0);
endtask

// Engine stopped (CTRL.ENABLE = 0, LIVE.STOPPED read back)
task automatic mon_stop_engine();
  bit [31:0] live;
  mon_write(A_CTRL, 32'h0);
  for (int i = 0; i < 100; i++) begin
    mon_read(A_LIVE, live);
    if (live[2]) break;
    wait_clk(500);
  end
  check_eq("LIVE.STOPPED after CTRL.ENABLE = 0", live[2], 1);
endtask

task automatic t_bridge_monitor();
  bit [31:0] value, shadow;
  mon_setup();
  // identification and parameters
  mon_expect("ID", A_ID, 32'h4F58_0101);
  mon_expect("PARAM0", A_PARAM0, {8'd4, 8'd16, 8'd10, 8'd16});
  mon_expect("PARAM1", A_PARAM1, {16'd256, 8'd32, 8'd8});
  mon_expect("PARAM2", A_PARAM2, 32'd1344);
  mon_expect("PARAM3", A_PARAM3, 32'd21504);
  // reset values
  mon_expect("CTRL", A_CTRL, 32'h1);
  mon_expect("FRAME_PERIOD", A_FRAME_PERIOD, 32'd25000);
  mon_expect("CH_EN", A_CH_EN, 32'hFFFF_FFFF);
  mon_expect("RECAL_EN", A_RECAL_EN, 32'h0);
  mon_expect("TRIM_LIMIT", A_TRIM_LIMIT, 32'd1000);
  mon_expect("DM_TIMEOUT", A_DM_TIMEOUT, 32'd1310);
  mon_expect("FLOOR_CODE", A_FLOOR_CODE, 32'd20);
  mon_expect("SM_TABLE", A_SM_TABLE, 32'h0000_3210);
  mon_expect("IRQ_EN", A_IRQ_EN, 32'h0);
  mon_expect("STATUS reserved bits", A_STATUS, 32'h0, 32'hFFFF_FFE0);
  mon_expect("LIVE reserved bits", A_LIVE, 32'h0, 32'hFFFF_FFF8);
  mon_expect("DROP_CNT", A_DROP_CNT, 32'h0);
  mon_expect("SPARE", A_SPARE, 32'h0);
  for (int k = 0; k < 16; k += 5) mon_expect($sformatf("TRIM[%0d]", k), A_TRIM0 + k, 32'h0);
  mon_expect("unmapped", 'h13, 32'h0);
  mon_expect("unmapped", 'h1F, 32'h0);
  mon_expect("unmapped", 'h30, 32'h0);
  mon_expect("unmapped", 'h3F, 32'h0);
  // writes read back as the register map says
  for (int r = 0; r < 4; r++) begin
    value = 21760 + $urandom_range(24'hFF_FFFF - 21760);
    mon_write(A_FRAME_PERIOD, value);
    mon_expect("FRAME_PERIOD written", A_FRAME_PERIOD, value & 32'hFF_FFFF);
    value = $urandom;
    mon_write(A_CH_EN, value);
    mon_expect("CH_EN written", A_CH_EN, value);
    shadow = value;
    value  = $urandom;
    mon_write(A_CH_EN, value, 4'b0101);
    mon_expect("CH_EN byte lanes 0 and 2", A_CH_EN, lanes(shadow, value, 4'b0101));
    value = $urandom;
    mon_write(A_RECAL_EN, value);
    mon_expect("RECAL_EN written", A_RECAL_EN, value & 32'hFFFF);
    value = $urandom;
    mon_write(A_TRIM_LIMIT, value);
    mon_expect("TRIM_LIMIT written", A_TRIM_LIMIT, value & 32'h3FF);
    value = $urandom_range(1310);
    mon_write(A_DM_TIMEOUT, value);
    mon_expect("DM_TIMEOUT written", A_DM_TIMEOUT, value);
    value = $urandom;
    mon_write(A_FLOOR_CODE, value);
    mon_expect("FLOOR_CODE written", A_FLOOR_CODE, value & 32'h3FF);
    value = $urandom;
    mon_write(A_SM_TABLE, value);
    mon_expect("SM_TABLE written", A_SM_TABLE, value & 32'h0000_7777);
    value = $urandom;
    mon_write(A_IRQ_EN, value);
    mon_expect("IRQ_EN written", A_IRQ_EN, value & 32'h1F);
    value = $urandom;
    mon_write(A_ID, value);
    mon_expect("ID after a write (read-only)", A_ID, 32'h4F58_0101);
  end
  mon_write(A_IRQ_EN, 32'h0);
  $display("bridge_monitor: %0d oxbow_monitor accesses, worst completion %0.2f T_c after Update-DR",
           mon_n_tx, mon_worst_cyc);
endtask

// ------------------------------------------------------------ ownership ----
task automatic read_ofs_status(output bit granted, output bit conflict);
  want_from_model();
  net_scan();
  granted  = drv.got_el[EL_OFS][24];
  conflict = drv.got_el[EL_OFS][25];
endtask

task automatic t_ownership();
  bit granted, conflict;
  int waited;
  use_plant = 1;
  use_plant_dm = 1;
  m.eng_idle = 0;
  mon_setup();
  unlock_and_open(1, 1, 0);
  // start frames with the servo pulse
  mon_sync = 1;
  wait_clk(4);
  mon_sync = 0;
  for (waited = 0; waited < 2000 && eng_sw == 0; waited++) wait_clk(1);
  check_eq("engine connected a channel", eng_sw != 0, 1);
  // request while the engine has a switch closed: granted only in a gap
  ofs_write(ofs_word(1, 0, 0, 0, 0, 0));
  for (int i = 0; i < 200 && !net_owns; i++) wait_clk(20);
  check_eq("network granted", net_owns, 1);
  check_eq("one ownership change", own_changes, 1);
  settle();
  read_ofs_status(granted, conflict);
  check_eq("ofs_tdr granted", granted, 1);
  // the engine runs on and tries to connect: blocked, sticky conflict
  for (waited = 0; waited < 3000 && eng_sw == 0; waited++) wait_clk(1);
  check_eq("engine tried to drive while the network owns", eng_sw != 0, 1);
  wait_clk(2);
  check_eq("macros keep the network's open drive", sw, 0);
  settle();
  read_ofs_status(granted, conflict);
  check_eq("conflict flag", conflict, 1);
  // the network drives a channel of its own
  ofs_write(ofs_word(1, 1, 9, 321, 1, 2));
  settle();
  check_macros_net("network drive while the engine runs");
  // stop the engine through the bridge, then release
  mon_stop_engine();
  ofs_write(ofs_word(1, 0, 0, 0, 0, 0));
  settle();
  read_ofs_status(granted, conflict);
  check_eq("conflict still set before the next grant", conflict, 1);
  ofs_write(ofs_word(0, 0, 0, 0, 0, 0));
  for (int i = 0; i < 50 && net_owns; i++) wait_clk(10);
  check_eq("network released", net_owns, 0);
  settle();
  read_ofs_status(granted, conflict);
  check_eq("ofs_tdr granted after release", granted, 0);
  // a new grant clears the conflict flag
  ofs_write(ofs_word(1, 0, 0, 0, 0, 0));
  settle();
  read_ofs_status(granted, conflict);
  check_eq("granted again", granted, 1);
  settle();
  read_ofs_status(granted, conflict);
  check_eq("conflict cleared by the new grant", conflict, 0);
  // release and let the engine run again; the clk_i checker compares the
  // macros with the engine's registered drive from here on
  ofs_write(ofs_word(0, 0, 0, 0, 0, 0));
  for (int i = 0; i < 50 && net_owns; i++) wait_clk(10);
  mon_write(A_CTRL, 32'h1);
  mon_sync = 1;
  wait_clk(4);
  mon_sync = 0;
  for (waited = 0; waited < 2000 && sw == 0; waited++) wait_clk(1);
  check_eq("engine drives the macros again", sw != 0, 1);
  wait_clk(3000);
  $display("ownership: %0d ownership changes, %0d engine edges blocked while the network owned",
           own_changes, eng_while_net);
endtask

// ------------------------------------------------------ engine_conflict ----
// The engine's delay-monitor enables alone (switches open) close the engine's
// drive (section 11: eng_open needs eng_sw_i = 0 and eng_dm_en_i = 0). The
// engine-side inputs come from the bench, so every edge of them is known: no
// grant while the engine's enables are on, no release while they are on, and
// an enable under network ownership sets the sticky conflict while the macros
// keep the network's values. Both networks (TAP top and client port) see the
// same engine inputs and scans.
bit ec_watch = 0;
int ec_owned_edges = 0;
always @(posedge clk) begin
  #1;
  if (ec_watch && (net_owns || n2_owns)) ec_owned_edges++;
end

function automatic bit [NUM_CH-1:0] rand_dm_en();
  bit [NUM_CH-1:0] value;
  value = NUM_CH'($urandom);
  if (value == '0) value[$urandom_range(NUM_CH-1)] = 1'b1;
  return value;
endfunction

// Engine inputs change after a falling edge of clk_i
task automatic engine_drive(bit [NUM_CH-1:0] dm_en_v, bit random_dac);
  @(negedge clk);
  tb_eng_sw = '0;
  tb_eng_dm_en = dm_en_v;
  if (random_dac) begin
    tb_eng_beta = DAC_BITS'($urandom);
    tb_eng_sign = 1'($urandom);
    tb_eng_sm   = 3'($urandom);
  end
endtask

task automatic dly_write(int k, bit en);
  want_from_model();
  drv.want_dly[k] = 18'({$urandom} & ~32'h1) | 18'(en);
  net_scan();
  note_sent();
endtask

task automatic check_owns(string where, bit exp);
  check_eq({where, ": net_owns_o"}, net_owns, exp);
  check_eq({where, ": client-port network net_owns_o"}, n2_owns, exp);
endtask

task automatic t_engine_conflict();
  bit granted, conflict, conflict_exp;
  int k_net, n_rounds;
  m.eng_idle = 0;  // granted and conflict are checked here, not by the model
  full_reset();
  torn_chk = 1;
  drv.net2_chk = 1;
  enter_ijtag();
  unlock_and_open(0, 1, 1);
  k_net = $urandom_range(NUM_CH - 1);
  want_from_model();
  drv.want_sib[EL_SIB_CH0+k_net] = 1;
  net_scan();
  conflict_exp = 0;
  n_rounds = 4;
  for (int round = 0; round < n_rounds; round++) begin
    string r;
    r = $sformatf("round %0d", round);
    // 1. the engine drives delay enables only; the network requests with its
    // own drive open: never granted while the engine's enables are on
    engine_drive(rand_dm_en(), 1);
    wait_clk(2);
    check_owns({r, ": engine owns"}, 0);
    check_eq({r, ": dm_en_o is the engine's"}, dm_en, tb_eng_dm_en);
    ec_owned_edges = 0;
    ec_watch = 1;
    ofs_write(ofs_word(1, 0, 0, 0, 0, 0));
    settle();
    for (int i = 0; i < 100; i++) engine_drive(rand_dm_en(), 1);
    settle();
    read_ofs_status(granted, conflict);
    ec_watch = 0;
    check_eq({r, ": clk_i edges owned by a network while the engine's enables were on"},
             ec_owned_edges, 0);
    check_eq({r, ": ofs_tdr granted while the engine's enables are on"}, granted, 0);
    check_eq({r, ": ofs_tdr conflict while the engine owns"}, conflict, conflict_exp);
    // 2. the engine's enables fall: the grant is taken at that edge
    engine_drive('0, 0);
    @(posedge clk);
    #1;
    check_owns({r, ": granted at the first edge with both drives open"}, 1);
    check_eq({r, ": macros open after the grant: sw_o"}, sw, 0);
    check_eq({r, ": macros open after the grant: dm_en_o"}, dm_en, 0);
    settle();
    read_ofs_status(granted, conflict);
    check_eq({r, ": ofs_tdr granted"}, granted, 1);
    check_eq({r, ": conflict cleared by the grant"}, conflict, 0);
    // 3. the network enables its channel's monitor; the engine starts a delay
    // enable: blocked at the macros, conflict set
    dly_write(k_net, 1);
    settle();
    check_macros_net({r, ": network's delay enable"});
    engine_drive(rand_dm_en(), 1);
    wait_clk(3);
    check_macros_net({r, ": engine enable while the network owns"});
    for (int i = 0; i < 50; i++) engine_drive(rand_dm_en(), 1);
    settle();
    read_ofs_status(granted, conflict);
    check_eq({r, ": ofs_tdr granted with the engine blocked"}, granted, 1);
    check_eq({r, ": conflict set by the engine's delay enable"}, conflict, 1);
    // 4. release requested while the engine's enables are on: not taken
    dly_write(k_net, 0);
    ofs_write(ofs_word(0, 0, 0, 0, 0, 0));
    settle();
    wait_clk(50);
    check_owns({r, ": no release while the engine's enables are on"}, 1);
    check_macros_net({r, ": network's open drive, engine still blocked"});
    // 5. the engine's enables fall: released at that edge; conflict sticky
    engine_drive('0, 0);
    @(posedge clk);
    #1;
    check_owns({r, ": released at the first edge with both drives open"}, 0);
    settle();
    read_ofs_status(granted, conflict);
    check_eq({r, ": ofs_tdr granted after the release"}, granted, 0);
    check_eq({r, ": conflict kept until the next grant"}, conflict, 1);
    conflict_exp = 1;
  end
  // a grant with the engine open clears the conflict; then release
  ofs_write(ofs_word(1, 0, 0, 0, 0, 0));
  settle();
  check_owns("final grant", 1);
  read_ofs_status(granted, conflict);
  check_eq("final grant: granted", granted, 1);
  check_eq("final grant: conflict cleared", conflict, 0);
  ofs_write(ofs_word(0, 0, 0, 0, 0, 0));
  settle();
  check_owns("final release", 0);
  $display(
      "engine_conflict: %0d rounds of delay-enable-only engine drive: no grant, no release while on, conflict set under network ownership",
      n_rounds);
endtask

// ---------------------------------------------------- SAR through scans ----
task automatic ofs_step(int ch, int trial, bit s, int setting, output bit decision);
  ofs_write(ofs_word(1, 1, ch, trial, s, setting), 12);
  ofs_write(ofs_word(1, 1, ch, trial, s, setting), 1);
  decision = drv.got_el[EL_OFS][23];
endtask

task automatic t_ofs_search();
  int n_offsets, n_match, n_scans0;
  use_plant = 1;
  use_plant_dm = 1;
  mon_setup();
  mon_stop_engine();
  unlock_and_open(0, 1, 0);
  take_ownership();
  n_offsets = 60;
  n_match   = 0;
  for (int n = 0; n < n_offsets; n++) begin
    real mag, offset;
    int ch, expect_packed, found_setting, found_sign, found_code;
    bit found;
    // log-uniform over 210 uV .. 70 mV, both signs (oxbow_monitor 5.4)
    mag = $exp($ln(210.0) +
               ($ln(70000.0) - $ln(210.0)) * (n + ($urandom_range(999) / 1000.0)) / n_offsets);
    offset = $urandom_range(1) ? mag : -mag;
    ch = $urandom_range(NUM_CH - 1);
    oxm_plant_set_offset(ch, offset);
    found = 0;
    found_setting = 3;
    found_sign = 1;
    found_code = 0;
    for (int setting = 0; setting < 4 && !found; setting++) begin
      for (int s = 0; s < 2 && !found; s++) begin
        int code;
        code = 0;
        for (int b = DAC_BITS - 1; b >= 0; b--) begin
          int trial;
          bit d;
          trial = code | (1 << b);
          ofs_step(ch, trial, 1'(s), setting, d);
          if (d != 1'(s)) code = trial;
        end
        if (code > 0 && code < (1 << DAC_BITS) - 1) begin
          found = 1;
          found_setting = setting;
          found_sign = s;
          found_code = code;
        end else begin
          found_code = code;
        end
      end
    end
    expect_packed = oxm_ideal_search(offset, 0, 20, 'h3210);
    if (found && (expect_packed >> 20) <= 1 && ((expect_packed >> 16) & 7) == found_setting &&
        ((expect_packed >> 15) & 1) == found_sign && (expect_packed & 'h3FF) == found_code)
      n_match++;
    else
      err($sformatf(
          "offset %0.1f uV ch %0d: scans found=%0d setting %0d S %0d beta %0d, plant model 0x%0h",
          offset,
          ch,
          found,
          found_setting,
          found_sign,
          found_code,
          expect_packed
          ));
    ofs_write(ofs_word(1, 0, 0, 0, 0, 0));
  end
  $display("ofs_search: %0d of %0d offsets (210 uV .. 70 mV, both signs) match the plant model",
           n_match, n_offsets);
  if (n_match < 50) err("fewer than 50 offsets matched");
endtask

// ------------------------------------------------------- delay codes ----
task automatic t_dly_codes();
  int n_ok;
  use_plant_dm = 1;
  mon_setup();
  mon_stop_engine();
  unlock_and_open(0, 1, 1);
  take_ownership();
  n_ok = 0;
  for (int code = 0; code < (1 << TDC_TAPS); code++) begin
    int k;
    bit [17:0] cap;
    k = code % NUM_CH;
    oxm_plant_set_delay(k, 0, 3 + $urandom_range(30), code);
    // only SIB_dly[k] open, every enable off
    want_from_model();
    for (int j = 0; j < NUM_CH; j++) drv.want_sib[EL_SIB_CH0+j] = (j == k);
    for (int j = 0; j < 16; j++) drv.want_dly[j] = '0;
    net_scan();
    want_from_model();
    drv.want_dly[k] = 18'h1;
    net_scan(80);
    check_eq($sformatf("dm_en_o[%0d] from the network", k), dm_en[k], 1);
    want_from_model();
    drv.want_dly[k] = 18'h0;
    net_scan(20);
    cap = drv.got_el[EL_DLY0+k][17:0];
    check_eq($sformatf("code %0d: finish", code), cap[2], 1);
    check_eq($sformatf("code %0d: thermometer code", code), cap[17:3], 15'(code));
    if (cap[2] && cap[17:3] == 15'(code)) n_ok++;
    // finish gone after the enable fell: the code field reads 0
    want_from_model();
    net_scan();
    check_eq($sformatf("code %0d: code field 0 without finish", code), drv.got_el[EL_DLY0+k][17:3],
             0);
  end
  $display("dly_codes: %0d of %0d codes read through dly_tdr", n_ok, 1 << TDC_TAPS);
endtask
