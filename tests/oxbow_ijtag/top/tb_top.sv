// tb_top: top-level bench of oxbow_ijtag (TAP top) with the independent network
// model, a JTAG driver, an Avalon-MM slave model, a real oxbow_monitor and its C
// plant model, and a second network (oxbow_ijtag_net) driven through its client
// scan port; in the lock mode AUTH a TRNG model feeds both. The test is chosen
// by +test=<name>; every test ends with TEST PASSED or TEST FAILED.
module tb_top #(
    parameter int NUM_CH = 16,
    parameter int DAC_BITS = 10,
    parameter int TDC_TAPS = 8,
    parameter string LOCK_MODE = "KEY",
    parameter int KEY_W = 64,
    parameter int MAX_FAIL = 3,
    parameter int AUTH_BACKOFF = 256,
    parameter int AUTH_ENTROPY_TO = 1024,
    parameter int IR_W = 4,
    parameter logic [31:0] IDCODE = 32'h1168_7001,
    parameter int BRIDGE_TIMEOUT = 64,
    parameter int CSR_AW = 6
);
  import oxbow_ijtag_tb_pkg::*;
  import oxbow_auth_model_pkg::*;

  localparam bit AUTH = (LOCK_MODE == "AUTH");

  // C plant model of oxbow-monitor (tests/oxbow_monitor/model)
  import "DPI-C" function int oxm_model_configure(
    int num_ch,
    int dac_bits,
    int settle_cyc,
    int sm_settings,
    int tdc_taps,
    int sync_ofs,
    int fifo_depth,
    int regmap_1_0
  );
  import "DPI-C" function void oxm_plant_reset(int seed);
  import "DPI-C" function void oxm_plant_set_offset(
    int  ch,
    real offset_uv
  );
  import "DPI-C" function int oxm_plant_comp(
    int sw,
    int beta,
    int sign,
    int sm
  );
  import "DPI-C" function int oxm_ideal_search(
    real offset_uv,
    int  fault,
    int  floor_code,
    int  sm_table
  );
  import "DPI-C" function void oxm_plant_set_delay(
    int ch,
    int mode,
    int finish_cyc,
    int code
  );
  import "DPI-C" function int oxm_plant_dm_finish(
    int ch,
    int en,
    int cyc
  );
  import "DPI-C" function int oxm_plant_dm_code(
    int ch,
    int finish
  );

  localparam int MON_W = 1 + 16 * NUM_CH;
  localparam logic [255:0] KEY_SEED = {
    64'h3c5a_96f0_0f69_a5c3,
    64'h1234_5678_9abc_def0,
    64'hf00d_cafe_beef_4711,
    64'ha5a5_5a5a_c3c3_0ff0
  };
  localparam logic [KEY_W-1:0] KEY_DEFAULT = KEY_SEED[KEY_W-1:0];

  // ---------------------------------------------------------------- pins ----
  oxbow_ijtag_tb_if jif ();
  logic tck;
  logic trst_n = 1;  // falls at 1 ps: an edge for the asynchronous resets
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;
  logic [KEY_W-1:0] key = KEY_DEFAULT;
  logic clk = 0;
  logic rst_n = 1;
  logic por_n = 1;  // falls at 1 ps with the other resets
  logic entropy_req;
  logic n2_entropy_req;
  logic entropy_valid = 0;
  logic [63:0] entropy_word = '0;

  logic [NUM_CH-1:0] tb_eng_sw = '0;
  logic [DAC_BITS-1:0] tb_eng_beta = '0;
  logic tb_eng_sign = 0;
  logic [2:0] tb_eng_sm = '0;
  logic [NUM_CH-1:0] tb_eng_dm_en = '0;
  logic [NUM_CH-1:0][DAC_BITS:0] tb_trim = '0;
  logic [NUM_CH-1:0] tb_spare = '0;
  logic tb_comp = 0;
  logic [NUM_CH-1:0] tb_finish = '0;
  logic [NUM_CH-1:0][TDC_TAPS-1:0] tb_code = '0;

  logic [NUM_CH-1:0] eng_sw;
  logic [DAC_BITS-1:0] eng_beta;
  logic eng_sign;
  logic [2:0] eng_sm;
  logic [NUM_CH-1:0] eng_dm_en;
  logic [NUM_CH-1:0][DAC_BITS:0] mon_trim;
  logic [NUM_CH-1:0] mon_spare;
  logic [NUM_CH-1:0] sw;
  logic [DAC_BITS-1:0] beta;
  logic sign;
  logic [2:0] sm;
  logic [NUM_CH-1:0] dm_en;
  logic comp;
  logic [NUM_CH-1:0] dm_finish;
  logic [NUM_CH-1:0][TDC_TAPS-1:0] dm_code;
  logic net_owns;
  logic [CSR_AW-1:0] avm_address;
  logic avm_read;
  logic avm_write;
  logic [31:0] avm_writedata;
  logic [3:0] avm_byteenable;
  logic avm_waitrequest;
  logic [31:0] avm_readdata;
  logic avm_readdatavalid;

  // Sources: the bench, or oxbow_monitor and the plant
  bit use_mon = 0;
  bit use_plant = 0;
  bit use_plant_dm = 0;
  int avs_base = 0;  // slave completions before the last rst_ni
  logic plant_comp = 0;
  logic [NUM_CH-1:0] plant_finish = '0;
  logic [NUM_CH-1:0][TDC_TAPS-1:0] plant_code = '0;
  logic mon_sync = 0;

  logic [NUM_CH-1:0] m_sw;
  logic [DAC_BITS-1:0] m_beta;
  logic m_sign;
  logic [2:0] m_sm;
  logic [NUM_CH-1:0] m_dm_en;
  logic [NUM_CH-1:0][DAC_BITS:0] m_trim;
  logic [NUM_CH-1:0] m_spare;
  logic [31:0] m_readdata;
  logic m_readdatavalid;
  logic m_waitrequest;
  logic s_waitrequest;
  logic [31:0] s_readdata;
  logic s_readdatavalid;

  assign eng_sw = use_mon ? m_sw : tb_eng_sw;
  assign eng_beta = use_mon ? m_beta : tb_eng_beta;
  assign eng_sign = use_mon ? m_sign : tb_eng_sign;
  assign eng_sm = use_mon ? m_sm : tb_eng_sm;
  assign eng_dm_en = use_mon ? m_dm_en : tb_eng_dm_en;
  assign mon_trim = use_mon ? m_trim : tb_trim;
  assign mon_spare = use_mon ? m_spare : tb_spare;
  assign comp = use_plant ? plant_comp : tb_comp;
  assign dm_finish = use_plant_dm ? plant_finish : tb_finish;
  assign dm_code = use_plant_dm ? plant_code : tb_code;
  assign avm_waitrequest = use_mon ? m_waitrequest : s_waitrequest;
  assign avm_readdata = use_mon ? m_readdata : s_readdata;
  assign avm_readdatavalid = use_mon ? m_readdatavalid : s_readdatavalid;


  // Driver pins
  assign tck = jif.tck;
  assign tms = jif.tms;
  assign tdi = jif.tdi;
  assign jif.tdo = tdo;
  assign jif.tdo_en = tdo_en;
  assign jif.n2_so = n2_so;
  assign jif.comp = comp;
  assign jif.finish = 16'(dm_finish);
  for (genvar k = 0; k < 16; k++) begin : g_code
    if (k < NUM_CH) begin : g_ch
      assign jif.code[k] = 15'(dm_code[k]);
    end else begin : g_none
      assign jif.code[k] = '0;
    end
  end
  initial begin
    jif.tck = 0;
    jif.tms = 1;
    jif.tdi = 0;
  end

  // ------------------------------------------------------------ the DUT ----
  oxbow_ijtag #(
      .NUM_CH(NUM_CH),
      .DAC_BITS(DAC_BITS),
      .TDC_TAPS(TDC_TAPS),
      .LOCK_MODE(LOCK_MODE),
      .KEY_W(KEY_W),
      .MAX_FAIL(MAX_FAIL),
      .AUTH_BACKOFF(AUTH_BACKOFF),
      .AUTH_ENTROPY_TO(AUTH_ENTROPY_TO),
      .IR_W(IR_W),
      .IDCODE(IDCODE),
      .BRIDGE_TIMEOUT(BRIDGE_TIMEOUT),
      .CSR_AW(CSR_AW)
  ) u_dut (
      .tck_i(tck),
      .trst_ni(trst_n),
      .tms_i(tms),
      .tdi_i(tdi),
      .tdo_o(tdo),
      .tdo_en_o(tdo_en),
      .key_i(key),
      .por_ni(por_n),
      .clk_i(clk),
      .rst_ni(rst_n),
      .entropy_req_o(entropy_req),
      .entropy_valid_i(entropy_valid),
      .entropy_i(entropy_word),
      .eng_sw_i(eng_sw),
      .eng_dac_beta_i(eng_beta),
      .eng_dac_sign_i(eng_sign),
      .eng_sm_i(eng_sm),
      .eng_dm_en_i(eng_dm_en),
      .mon_trim_i(mon_trim),
      .mon_spare_req_i(mon_spare),
      .sw_o(sw),
      .dac_beta_o(beta),
      .dac_sign_o(sign),
      .sm_o(sm),
      .dm_en_o(dm_en),
      .comp_i(comp),
      .dm_finish_i(dm_finish),
      .dm_code_i(dm_code),
      .net_owns_o(net_owns),
      .avm_address_o(avm_address),
      .avm_read_o(avm_read),
      .avm_write_o(avm_write),
      .avm_writedata_o(avm_writedata),
      .avm_byteenable_o(avm_byteenable),
      .avm_waitrequest_i(avm_waitrequest),
      .avm_readdata_i(avm_readdata),
      .avm_readdatavalid_i(avm_readdatavalid)
  );

  oxbow_ijtag_tb_avs #(
      .AW(CSR_AW)
  ) u_avs (
      .clk_i(clk),
      .rst_ni(rst_n),
      .address_i(avm_address),
      .read_i(avm_read && !use_mon),
      .write_i(avm_write && !use_mon),
      .writedata_i(avm_writedata),
      .byteenable_i(avm_byteenable),
      .waitrequest_o(s_waitrequest),
      .readdata_o(s_readdata),
      .readdatavalid_o(s_readdatavalid)
  );

  // oxbow_monitor (fixed at its package's defaults: 16 channels, 10 bits)
  logic mon_rst_n;
  bit   mon_init = 1;  // one falling edge at 1 ps for the monitor's reset too
  assign mon_rst_n = rst_n && (use_mon || mon_init);
  if (NUM_CH == 16 && DAC_BITS == 10 && TDC_TAPS == 8 && CSR_AW == 6) begin : g_mon
    logic [63:0] aso_data;
    logic aso_valid;
    logic slot_strobe;
    logic irq;
    oxbow_monitor u_mon (
        .clk_i(clk),
        .rst_ni(mon_rst_n),
        .sync_i(mon_sync),
        .avs_address_i(avm_address),
        .avs_read_i(avm_read && use_mon),
        .avs_write_i(avm_write && use_mon),
        .avs_writedata_i(avm_writedata),
        .avs_byteenable_i(avm_byteenable),
        .avs_readdata_o(m_readdata),
        .avs_readdatavalid_o(m_readdatavalid),
        .avs_waitrequest_o(m_waitrequest),
        .aso_data_o(aso_data),
        .aso_valid_o(aso_valid),
        .aso_ready_i(1'b1),
        .sw_o(m_sw),
        .dac_beta_o(m_beta),
        .dac_sign_o(m_sign),
        .sm_o(m_sm),
        .comp_i(comp),
        .dm_en_o(m_dm_en),
        .dm_finish_i(dm_finish),
        .dm_code_i(dm_code),
        .trim_o(m_trim),
        .spare_req_o(m_spare),
        .slot_strobe_o(slot_strobe),
        .irq_o(irq)
    );
  end else begin : g_no_mon
    assign m_sw = '0;
    assign m_beta = '0;
    assign m_sign = 0;
    assign m_sm = '0;
    assign m_dm_en = '0;
    assign m_trim = '0;
    assign m_spare = '0;
    assign m_readdata = '0;
    assign m_readdatavalid = 0;
    assign m_waitrequest = 1;
  end

  // Second network, driven through its IEEE 1687 client port from the model's
  // TAP state (the combinational decodes of section 5.3)
  logic n2_so;
  logic [NUM_CH-1:0] n2_sw, n2_dm_en;
  logic [DAC_BITS-1:0] n2_beta;
  logic n2_sign, n2_owns;
  logic [2:0] n2_sm;
  logic [CSR_AW-1:0] n2_address;
  logic n2_read, n2_write;
  logic [31:0] n2_writedata;
  logic [ 3:0] n2_be;
  logic n2_waitrequest, n2_readdatavalid;
  logic [31:0] n2_readdata;

  oxbow_ijtag_net #(
      .NUM_CH(NUM_CH),
      .DAC_BITS(DAC_BITS),
      .TDC_TAPS(TDC_TAPS),
      .LOCK_MODE(LOCK_MODE),
      .KEY_W(KEY_W),
      .MAX_FAIL(MAX_FAIL),
      .AUTH_BACKOFF(AUTH_BACKOFF),
      .AUTH_ENTROPY_TO(AUTH_ENTROPY_TO),
      .BRIDGE_TIMEOUT(BRIDGE_TIMEOUT),
      .CSR_AW(CSR_AW)
  ) u_net2 (
      .tck_i(tck),
      .trst_ni(trst_n),
      .scan_in_i(tdi),
      .scan_out_o(n2_so),
      .select_i(jif.n2_select),
      .capture_en_i(jif.n2_capture),
      .shift_en_i(jif.n2_shift),
      .update_en_i(jif.n2_update),
      .scan_reset_i(jif.n2_reset),
      .key_i(key),
      .por_ni(por_n),
      .clk_i(clk),
      .rst_ni(rst_n),
      .entropy_req_o(n2_entropy_req),
      .entropy_valid_i(entropy_valid),
      .entropy_i(entropy_word),
      .eng_sw_i(tb_eng_sw),
      .eng_dac_beta_i(tb_eng_beta),
      .eng_dac_sign_i(tb_eng_sign),
      .eng_sm_i(tb_eng_sm),
      .eng_dm_en_i(tb_eng_dm_en),
      .mon_trim_i(mon_trim),
      .mon_spare_req_i(mon_spare),
      .sw_o(n2_sw),
      .dac_beta_o(n2_beta),
      .dac_sign_o(n2_sign),
      .sm_o(n2_sm),
      .dm_en_o(n2_dm_en),
      .comp_i(comp),
      .dm_finish_i(dm_finish),
      .dm_code_i(dm_code),
      .net_owns_o(n2_owns),
      .avm_address_o(n2_address),
      .avm_read_o(n2_read),
      .avm_write_o(n2_write),
      .avm_writedata_o(n2_writedata),
      .avm_byteenable_o(n2_be),
      .avm_waitrequest_i(n2_waitrequest),
      .avm_readdata_i(n2_readdata),
      .avm_readdatavalid_i(n2_readdatavalid)
  );

  oxbow_ijtag_tb_avs #(
      .AW(CSR_AW)
  ) u_avs2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .address_i(n2_address),
      .read_i(n2_read),
      .write_i(n2_write),
      .writedata_i(n2_writedata),
      .byteenable_i(n2_be),
      .waitrequest_o(n2_waitrequest),
      .readdata_o(n2_readdata),
      .readdatavalid_o(n2_readdatavalid)
  );


  // ---------------------------------------------------- driver wrappers ----
  tb_drv drv;
  task automatic err(string msg);
    drv.err(msg);
  endtask
  task automatic check_eq(string what, longint got, longint exp);
    drv.check_eq(what, got, exp);
  endtask
  task automatic tck_cycle(input bit tms_v, input bit tdi_v, output bit tdo_s);
    drv.tck_cycle(tms_v, tdi_v, tdo_s);
  endtask
  task automatic tck_rise(input bit tms_v, input bit tdi_v, output bit tdo_s);
    drv.tck_rise(tms_v, tdi_v, tdo_s);
  endtask
  task automatic tck_n_cycles(bit tms_v, int n);
    drv.tck_n_cycles(tms_v, n);
  endtask
  task automatic tlr();
    drv.tlr();
  endtask
  task automatic drive_net2();
    drv.drive_net2();
  endtask
  task automatic ir_scan(input int code, output bit [7:0] cap);
    drv.ir_scan(code, cap);
  endtask
  task automatic ir_set(int code);
    drv.ir_set(code);
  endtask
  task automatic dr_scan(input bit din[$], output bit dout[$], input int idle_after = 1);
    drv.dr_scan(din, dout, idle_after);
  endtask
  task automatic want_from_model();
    drv.want_from_model();
  endtask
  task automatic layout(output int ids[$], output int lens[$]);
    drv.layout(ids, lens);
  endtask
  task automatic net_scan(input int idle_after = 2);
    drv.net_scan(idle_after);
  endtask
  function automatic bit got(int id, int b);
    return drv.got(id, b);
  endfunction
  task automatic enter_ijtag();
    drv.enter_ijtag();
  endtask
  task automatic unlock_and_open(bit mon_o, bit ofs_o, bit dly_o);
    drv.unlock_and_open(mon_o, ofs_o, dly_o);
  endtask
  task automatic idle_tck(int n);
    drv.idle_tck(n);
  endtask

  // -------------------------------------------------------------- clocks ----
  int clk_half_ps = 10000;
  bit clk_run = 1;
  initial begin
    forever begin
      #(clk_half_ps * 1ps);
      if (clk_run) clk = ~clk;
    end
  end


  task automatic set_ratio(real tck_per_clk);
    // TCK frequency = tck_per_clk x clk_i frequency
    int period;
    period = int'(2.0 * clk_half_ps / tck_per_clk);
    drv.tck_lo_ps = period / 2;
    drv.tck_hi_ps = period - drv.tck_lo_ps;
  endtask

  // ----------------------------------------------------------- the model ----
  ijtag_model m;
  string test_name;
  int seed = 1;

  function automatic bit [15:0][12:0] trim_packed();
    bit [15:0][12:0] packed_trim;
    packed_trim = '0;
    for (int k = 0; k < NUM_CH; k++) begin
      packed_trim[k][11:0] = 12'(mon_trim[k][DAC_BITS-1:0]);
      packed_trim[k][12]   = mon_trim[k][DAC_BITS];
    end
    return packed_trim;
  endfunction

  always @(posedge clk) begin
    if (m != null) m.clk_tick(trim_packed(), 16'(mon_spare));
  end

  // xrst_tck_n of both networks against the model (section 4) 1 ps after
  // every TCK rising edge, from the first trst_ni fall on (the pending flag
  // and both synchronizers known from there); it may rise only at a TCK edge.
  // RTL only: the flat gate-level netlist has no u_net hierarchy.
  bit xtck_chk = 0;
  int xtck_err = 0;
  realtime t_tck_rise = -1;
`ifndef OXBOW_GL_NETLIST
  always @(posedge tck) begin
    t_tck_rise = $realtime;
    #(1ps);
    if (xtck_chk && m != null &&
        (u_dut.u_net.xrst_tck_n !== !m.x_rst || u_net2.xrst_tck_n !== !m.x_rst)) begin
      xtck_err++;
      if (xtck_err <= 10)
        err($sformatf(
            "xrst_tck_n %b (network 2: %b) after the TCK edge at %0t, the specification's %b",
            u_dut.u_net.xrst_tck_n,
            u_net2.xrst_tck_n,
            t_tck_rise,
            !m.x_rst
            ));
    end
  end
  always @(posedge u_dut.u_net.xrst_tck_n or posedge u_net2.xrst_tck_n) begin
    if (xtck_chk && $realtime != t_tck_rise)
      err($sformatf("xrst_tck_n rose at %0t, not at a TCK edge", $realtime));
  end
`endif

  // Plant: comparator from the macro drive, delay monitors from dm_en_o
  int dm_cyc[16];
  always @(posedge clk) begin
    if (use_plant) plant_comp <= oxm_plant_comp(int'(sw), int'(beta), int'(sign), int'(sm)) != 0;
    if (use_plant_dm) begin
      for (int k = 0; k < NUM_CH; k++) begin
        int fin;
        dm_cyc[k] = dm_en[k] ? dm_cyc[k] + 1 : 0;
        fin = oxm_plant_dm_finish(k, int'(dm_en[k]), dm_cyc[k]);
        plant_finish[k] <= fin != 0;
        plant_code[k]   <= TDC_TAPS'(oxm_plant_dm_code(k, fin));
      end
    end
  end

  // ------------------------------------------------------- JTAG driver ----

  // Client-port decodes of the TAP state for the second network
  // One TCK cycle: TMS/TDI change after the falling edge, TDO is sampled at
  // the rising edge and compared with the model
  // Low phase and rising edge only: TCK is left high
  // Test-Logic-Reset by TMS (five ones), then Run-Test/Idle
  task automatic set_trst(bit value);
    trst_n = value;
    m.set_trst(value);
    if (!value) xtck_chk = 1;
    if (!value) drive_net2();
  endtask

  task automatic set_rst(bit value);
    rst_n = value;
    m.set_rst(value);
  endtask

  task automatic set_por(bit value);
    por_n = value;
    m.set_por(value);
  endtask

  // TRNG of the lock mode AUTH: a fresh random word one cycle long, 2 to 8
  // cycles after the request rises or after the previous word, while the
  // request is high; the model hears every word the design can sample (one
  // offered at an edge with entropy_req_o high). Both networks see the same
  // scans at the same edges, so their requests must be equal.
  int trng_wait = 0;
  int trng_words = 0;
  always @(posedge clk) begin
    if (AUTH && m != null) begin
      if (entropy_valid && entropy_req) m.auth_entropy(entropy_word);
      if (entropy_req !== n2_entropy_req && rst_n && trst_n)
        err("the two networks' entropy requests differ");
    end
    if (AUTH && entropy_req && !entropy_valid && trng_wait == 0) trng_wait = 2 + $urandom_range(6);
    if (trng_wait > 0) begin
      trng_wait--;
      if (trng_wait == 0 && entropy_req) begin
        entropy_valid <= 1;
        entropy_word  <= {$urandom, $urandom};
        trng_words++;
      end
    end else entropy_valid <= 0;
  end
  // KEY mode: entropy_req_o is the constant 0 (specification section 3.1)
  always @(posedge clk) begin
    if (!AUTH && (entropy_req !== 1'b0 || n2_entropy_req !== 1'b0) && m != null)
      err("entropy_req_o not 0 in the lock mode KEY");
  end

  // Power-on style reset of both domains, then TAP to Run-Test/Idle
  task automatic full_reset();
    set_trst(0);
    set_rst(0);
    set_por(0);
    // TCK edges during reset: the falling-edge TDO flops take the reset even
    // where the synchronizer output started low (random initial state)
    drv.chk_en = 0;
    tck_n_cycles(1, 3);
    drv.chk_en = 1;
    repeat (3) @(posedge clk);
    avs_base = u_avs.n_complete;
    #(3ns);
    set_trst(1);
    set_rst(1);
    set_por(1);
    repeat (4) @(posedge clk);
    tck_n_cycles(1, 3);
    tlr();
  endtask

  // The bus master's count and the slave's memory as the bench's own slave
  // saw them: a command still inside the crossing when TRST_N asserts is
  // dropped whole by the reset of the crossing's clk_i end (at the second
  // clk_i edge after the fall), or runs whole if the master took it before,
  // so after a TRST_N the model takes the bus's own record (slave side, not
  // the design's)
  task automatic br_sync_from_bus();
    wait_clk(20);
    m.br_master_count = 8'(u_avs.n_complete - avs_base);
    m.br_master_rdata = u_avs.last_read_data;
    if (m.trace) $display("bench %0t: bus sync count %0d", $realtime, m.br_master_count);
    m.br_mem.delete();
    foreach (u_avs.mem[a]) m.br_mem[a] = u_avs.mem[a];
  endtask

  task automatic trst_pulse();
    set_trst(0);
    #(50ns);
    tck_n_cycles(1, 2);  // a probe keeps TCK running through TRST_N
    set_trst(1);
    tck_n_cycles(1, 3);
    tlr();
    br_sync_from_bus();
  endtask

  // IR scan from Run-Test/Idle back to Run-Test/Idle; returns the captured IR
  // DR scan from Run-Test/Idle: shifts din (first element first), returns the
  // TDO bits; drv.pause_pct: chance of a Pause-DR after a bit; idle cycles after
  // ------------------------------------------- network-level scan helper ----
  // Wanted contents of the next scan, by element (bit 0 nearest TDO)
  // Captured contents of the last scan and which elements were in its path

  // Current path (from the model's SIB states), TDO end first
  // One IJTAG_ACCESS scan of the wanted contents behind a flush marker; the
  // marker must leave TDO exactly after the model's path length
  // Unlock with the right key and open the given top-level SIBs
  // Wait without TCK edges (TCK stopped low) or with TCK idling
  task automatic wait_clk(int n);
    repeat (n) @(posedge clk);
  endtask

  // Let every crossing settle: TCK idle cycles and clk_i edges
  task automatic settle();
    idle_tck(SETTLE_T + 10);
    wait_clk(SETTLE_C + 10 + m.br_lat_c);
  endtask

  // ------------------------------------------------- clk_i-side checkers ----
  // At most one channel connected at the macros, every edge, whoever owns;
  // ownership changes only with both drives open, break-before-make; while the
  // engine owns, the macros are the engine's values registered.
  logic [NUM_CH-1:0] pre_eng_sw, pre_eng_dm_en;
  logic [DAC_BITS-1:0] pre_eng_beta;
  logic pre_eng_sign;
  logic [2:0] pre_eng_sm;
  logic pre_owns;
  int own_changes = 0;
  int eng_while_net = 0;
  bit bbm_chk = 1;
  always @(posedge clk) begin
    pre_eng_sw = eng_sw;
    pre_eng_dm_en = eng_dm_en;
    pre_eng_beta = eng_beta;
    pre_eng_sign = eng_sign;
    pre_eng_sm = eng_sm;
    pre_owns = net_owns;
    #1;
    if (rst_n && trst_n && m != null) begin
      if (!$onehot0(sw)) err($sformatf("sw_o 0x%0h has more than one channel", sw));
      if (bbm_chk && net_owns !== pre_owns) begin
        own_changes++;
        if (pre_eng_sw != 0 || pre_eng_dm_en != 0)
          err("ownership changed while the engine drive was not open");
        if (sw != 0 || dm_en != 0) err("macros not open after an ownership change");
      end
      if (bbm_chk && !net_owns && !pre_owns) begin
        logic [NUM_CH-1:0] exp_sw;
        exp_sw = $onehot0(pre_eng_sw) ? pre_eng_sw : '0;
        if (sw !== exp_sw || dm_en !== pre_eng_dm_en || beta !== pre_eng_beta ||
            sign !== pre_eng_sign || sm !== pre_eng_sm)
          err("engine owns but the macros are not its registered drive");
      end
      if (net_owns && pre_owns && (pre_eng_sw != 0 || pre_eng_dm_en != 0)) eng_while_net++;
    end
  end

  // Every network word seen at the macros must be one the network sent
  bit torn_chk = 0;
  bit [21:0] sent_ofs[$];
  bit [15:0] sent_den[$];
  int torn_seen = 0;
  function automatic bit [NUM_CH-1:0] net_sw_of(bit [21:0] w);
    if (w[1] && int'(w[5:2]) < NUM_CH) return NUM_CH'(1) << w[5:2];
    return '0;
  endfunction
  always @(posedge clk) begin
    #2;
    if (torn_chk && net_owns && rst_n && trst_n) begin
      bit hit;
      hit = 0;
      foreach (m.ofs_hist[i]) begin
        if (sw == net_sw_of(
                m.ofs_hist[i]
            ) && beta == DAC_BITS'(m.ofs_hist[i][17:6]) && sign == m.ofs_hist[i][18] &&
                sm == m.ofs_hist[i][21:19])
          hit = 1;
      end
      if (!hit && torn_seen < 5) begin
        torn_seen++;
        err($sformatf(
            "macros sw 0x%0h beta 0x%0h S %0d SM %0d match no word sent", sw, beta, sign, sm));
      end
      hit = 0;
      foreach (m.den_hist[i]) if (dm_en == NUM_CH'(m.den_hist[i])) hit = 1;
      if (!hit && torn_seen < 5) begin
        torn_seen++;
        err($sformatf("dm_en_o 0x%0h matches no enable word sent", dm_en));
        if (torn_seen == 1) begin
          foreach (m.den_hist[i]) $display("  sent dm_en word %0d: 0x%0h", i, m.den_hist[i]);
          $display("  model: dly_en 0x%0h ofs 0x%0h, last update %0t", m.dly_en, m.ofs_upd,
                   drv.t_upd_dr);
        end
      end
    end
  end

  task automatic note_sent();
    if (sent_ofs.size() == 0 || sent_ofs[$] != m.ofs_upd) sent_ofs.push_back(m.ofs_upd);
    if (sent_den.size() == 0 || sent_den[$] != m.dly_en) sent_den.push_back(m.dly_en);
    while (sent_ofs.size() > 64) void'(sent_ofs.pop_front());
    while (sent_den.size() > 64) void'(sent_den.pop_front());
  endtask

  // Macros equal the network's latest words (after settling, network owns)
  task automatic check_macros_net(string where);
    bit [21:0] w;
    w = m.ofs_upd;
    check_eq({where, ": net_owns_o"}, net_owns, 1);
    check_eq({where, ": sw_o"}, sw, net_sw_of(w));
    check_eq({where, ": dac_beta_o"}, beta, DAC_BITS'(w[17:6]));
    check_eq({where, ": dac_sign_o"}, sign, w[18]);
    check_eq({where, ": sm_o"}, sm, w[21:19]);
    check_eq({where, ": dm_en_o"}, dm_en, NUM_CH'(m.dly_en));
  endtask

  // Avalon-MM bus monitor: start, accept and completion edges
  int bus_start = 0, bus_done = 0;
  realtime bus_t_start, bus_t_done;
  longint bus_edge = 0;
  longint bus_s_edge, bus_c_edge, bus_f_edge;
  bit bus_req_q = 0;
  bit bus_rd_wait = 0;
  int bus_w = 0;
  always @(posedge clk) begin
    bus_edge++;
    if ((avm_read || avm_write) && !bus_req_q) begin
      bus_start++;
      bus_t_start = $realtime;
      bus_s_edge = bus_edge - 1;
      bus_w = 0;
    end
    if ((avm_read || avm_write) && avm_waitrequest) bus_w++;
    if (avm_write && !avm_waitrequest) begin
      bus_done++;
      bus_t_done = $realtime;
      bus_c_edge = bus_edge;
    end
    if (avm_read && !avm_waitrequest) bus_rd_wait = 1;
    if (!(avm_read || avm_write) && bus_req_q) bus_f_edge = bus_edge - 1;
    if (bus_rd_wait && avm_readdatavalid) begin
      bus_rd_wait = 0;
      bus_done++;
      bus_t_done = $realtime;
      bus_c_edge = bus_edge;
    end
    bus_req_q = avm_read || avm_write;
  end

  // ------------------------------------------------------------ watchdog ----
  longint wd_limit_us = 200000;
  initial begin
    longint last_tck, last_clk;
    int still;
    still = 0;
    void'($value$plusargs("max_us=%d", wd_limit_us));
    forever begin
      #(1us);
      if (m != null) begin
        if (m.tck_n == last_tck && clk_run) still++;
        else still = 0;
        last_tck = m.tck_n;
      end
      if (still > 20000 || $realtime > wd_limit_us * 1.0e6) begin
        $display("ERROR: watchdog: no progress (tck edge %0d) at %0t", m.tck_n, $realtime);
        $display("TEST FAILED: %s (watchdog)", test_name);
        $finish;
      end
    end
  end

  // --------------------------------------------------------------- tests ----
  `include "tests_tap.svh"
  `include "tests_net.svh"
  `include "tests_bridge.svh"
  `include "tests_mon.svh"
  `include "tests_auth.svh"
  `include "tests_trst.svh"
  `include "tests_trst_short.svh"
  `include "tests_trst_upd.svh"

  initial begin
    #(1ps);
    trst_n = 0;
    rst_n  = 0;
    por_n  = 0;
    #(1ps);
    mon_init = 0;
    // +noassert: the design's own assertions off, to show that the bench's
    // checks alone catch a planted fault
    if ($test$plusargs("noassert")) $assertoff;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tap_states";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (oxm_model_configure(16, 10, 16, 4, 8, 256, 32, 0) != 0) $display("ERROR: plant configure");
    oxm_plant_reset(seed);
    m = new(
        NUM_CH,
        KEY_W,
        MAX_FAIL,
        IR_W,
        IDCODE,
        DAC_BITS,
        TDC_TAPS,
        CSR_AW,
        BRIDGE_TIMEOUT,
        256'(key),
        AUTH,
        AUTH_BACKOFF
    );
    // the model starts in the power-on reset, por_ni included
    m.set_por(0);
    if (AUTH && present_model::self_check() != 0) err("PRESENT reference failed its vectors");
    drv = new(jif, m);
    m.trace = $test$plusargs("trace");
    drive_net2();
    $display("test %s seed %0d", test_name, seed);
    case (test_name)
      "tap_states": t_tap_states();
      "idcode_bypass": t_idcode_bypass();
      "sib_random": t_sib_random();
      "net_client": t_net_client();
      "tdr_values": t_tdr_values();
      "key_lock": t_key_lock();
      "locked_scan": t_locked_scan();
      "bridge_slave": t_bridge_slave();
      "update_in_flight": t_update_in_flight();
      "clock_ratio": t_clock_ratio();
      "tck_stop": t_tck_stop();
      "resets": t_resets();
      "reset_tck_stopped": t_reset_tck_stopped();
      "bridge_monitor": t_bridge_monitor();
      "ownership": t_ownership();
      "ofs_search": t_ofs_search();
      "dly_codes": t_dly_codes();
      "engine_conflict": t_engine_conflict();
      "mon_before_snapshot": t_mon_before_snapshot();
      "mon_pause": t_mon_pause();
      "auth_unlock": t_auth_unlock();
      "trst_clk_phase": t_trst_clk_phase();
      "trst_short_pulse": t_trst_short_pulse();
      "trst_tck_first": t_trst_tck_first();
      "trst_upd_inflight": t_trst_upd_inflight();
      default: err({"unknown test ", test_name});
    endcase
    drv.n_err += u_avs.errors + u_avs2.errors + m.model_errors;
    if (drv.n_err == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s (%0d errors)", test_name, drv.n_err);
    $finish;
  end

endmodule
