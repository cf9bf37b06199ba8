// TAP tests: the 16-state controller with TRST_N, IDCODE, BYPASS and the IR
// capture pattern (specification section 5). Included in tb_top.

// TMS path from Run-Test/Idle to each state (first element first)
function automatic void path_to(int target, output bit seq[$]);
  seq.delete();
  case (target)
    ST_IDLE: ;
    ST_SELECT_DR: seq = '{1};
    ST_CAPTURE_DR: seq = '{1, 0};
    ST_SHIFT_DR: seq = '{1, 0, 0};
    ST_EXIT1_DR: seq = '{1, 0, 1};
    ST_PAUSE_DR: seq = '{1, 0, 1, 0};
    ST_EXIT2_DR: seq = '{1, 0, 1, 0, 1};
    ST_UPDATE_DR: seq = '{1, 0, 1, 1};
    ST_SELECT_IR: seq = '{1, 1};
    ST_CAPTURE_IR: seq = '{1, 1, 0};
    ST_SHIFT_IR: seq = '{1, 1, 0, 0};
    ST_EXIT1_IR: seq = '{1, 1, 0, 1};
    ST_PAUSE_IR: seq = '{1, 1, 0, 1, 0};
    ST_EXIT2_IR: seq = '{1, 1, 0, 1, 0, 1};
    ST_UPDATE_IR: seq = '{1, 1, 0, 1, 1};
    ST_TLR: seq = '{1, 1, 1};
    default: ;
  endcase
endfunction

// Reads 32 bits of the selected DR and compares them with IDCODE
task automatic expect_idcode(string where);
  bit din[$];
  bit dout[$];
  bit [31:0] word;
  for (int i = 0; i < 40; i++) din.push_back(1'($urandom));
  dr_scan(din, dout);
  for (int i = 0; i < 32; i++) word[i] = dout[i];
  check_eq({where, ": IDCODE read"}, word, IDCODE);
endtask

task automatic t_tap_states();
  bit seq[$];
  int missing;
  full_reset();
  // 1. From every state, five TMS = 1 reach Test-Logic-Reset (IR back to IDCODE)
  for (int s = 0; s < 16; s++) begin
    ir_set(4'hF);  // BYPASS, so that an IDCODE read proves the reset
    path_to(s, seq);
    foreach (seq[i]) tck_n_cycles(seq[i], 1);
    if (m.state != s) err($sformatf("bench path to state %0h ends in %0h", s, m.state));
    tck_n_cycles(1, 5);
    if (m.state != ST_TLR) err("model not in Test-Logic-Reset after five TMS = 1");
    tck_n_cycles(0, 1);
    expect_idcode($sformatf("TLR from %s", tap_name(s)));
  end
  // 2. Random TMS walk: every edge's TDO and TDO_EN are predicted
  for (int i = 0; i < 6000; i++) begin
    bit dummy;
    tck_cycle(1'($urandom_range(99) < 45), 1'($urandom), dummy);
  end
  tck_n_cycles(1, 5);
  tck_n_cycles(0, 1);
  // 3. TRST_N at random points, including mid-shift with TCK high or low
  for (int r = 0; r < 40; r++) begin
    int steps;
    bit dummy;
    steps = 1 + int'($urandom_range(40));
    for (int i = 0; i < steps; i++) tck_cycle(1'($urandom), 1'($urandom), dummy);
    if (r % 2 == 0) begin
      tck_rise(1'($urandom), 1'($urandom), dummy);  // stop with TCK high
      #(5ns);
    end
    set_trst(0);
    #(1ns);
    if (tdo !== 1'b0 || tdo_en !== 1'b0) err("TDO/TDO_EN not cleared at once by TRST_N");
    #(30ns);
    jif.tck = 0;
    #(5ns);
    tck_n_cycles(1'($urandom), 2);
    set_trst(1);
    tck_n_cycles(0, 3);  // stays in Test-Logic-Reset through the release edges
    // IR was reset to IDCODE whatever the state
    tck_n_cycles(0, 1);
    expect_idcode("after TRST_N");
  end
  // every state left with both TMS values
  missing = 0;
  for (int s = 0; s < 16; s++)
    for (int b = 0; b < 2; b++)
      if (drv.cov_trans[s][b] == 0) begin
        missing++;
        err($sformatf("transition from %s with TMS=%0d never taken", tap_name(s), b));
      end
  $display("tap_states: 32 of 32 transitions taken (%0d missing), %0d TCK edges", missing, m.tck_n);
endtask

task automatic t_idcode_bypass();
  bit [7:0] cap;
  bit din[$];
  bit dout[$];
  full_reset();
  // IDCODE is the default after Test-Logic-Reset and after TRST_N
  expect_idcode("after power-on");
  tlr();
  expect_idcode("after TMS reset");
  // every IR code: capture pattern 0...01, then the data register it selects
  for (int code = 0; code < (1 << IR_W); code++) begin
    ir_scan(code, cap);
    check_eq($sformatf("IR capture before code 0x%0h", code), cap, 8'h01);
    din.delete();
    for (int i = 0; i < 48; i++) din.push_back(1'($urandom));
    dr_scan(din, dout);
    if (code == 1) begin
      bit [31:0] word;
      for (int i = 0; i < 32; i++) word[i] = dout[i];
      check_eq("IDCODE", word, IDCODE);
    end else if (code == 2) begin
      // network: four closed SIBs capture 0, then the TDI bits
      for (int i = 0; i < 4; i++) check_eq("closed SIB capture", dout[i], 0);
      for (int i = 4; i < 48; i++) check_eq("network delay 4", dout[i], din[i-4]);
    end else begin
      check_eq($sformatf("BYPASS (code 0x%0h) captures 0", code), dout[0], 0);
      for (int i = 1; i < 48; i++)
      check_eq($sformatf("BYPASS (code 0x%0h) one-bit delay", code), dout[i], din[i-1]);
    end
  end
  // IR shifted with Pause-IR in the middle and read back in the next IR scan
  begin
    bit bit_out;
    bit [7:0] shifted;
    tck_n_cycles(1, 2);
    tck_n_cycles(0, 2);
    for (int i = 0; i < IR_W; i++) begin
      tck_cycle(1'(i == IR_W - 1 || i == 0), 1'(5 >> i), bit_out);
      if (i == 0 && IR_W > 1) begin
        tck_n_cycles(0, 3);  // Pause-IR
        tck_n_cycles(1, 1);  // Exit2-IR
        tck_n_cycles(0, 1);  // Shift-IR
      end
    end
    tck_n_cycles(1, 1);
    tck_n_cycles(0, 1);
    ir_scan(2, shifted);
    check_eq("IR capture", shifted, 8'h01);
  end
  $display("idcode_bypass: %0d IR codes scanned", 1 << IR_W);
endtask
