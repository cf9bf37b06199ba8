// tb_top: top-level bench of oxbow_spare. Inputs change after the falling
// clock edge; the checker steps the model at every rising edge and compares
// every output. Tests by +test=<name>; expected edges and values come from
// the specification's tables, the model, or the bench's own sync log.
module tb_top #(
    parameter int NUM_CH = 16,
    parameter int NUM_SPARE = 2
);
  import oxbow_spare_pkg::*;
  import oxbow_spare_model_pkg::*;
  import oxbow_spare_tb_pkg::*;

  localparam time CLK_HALF = 10ns;  // 50 MHz
  // oxbow_monitor parameters of its specification's defaults, channels as here
  localparam int MON_CH = NUM_CH;
  localparam int MON_DAC_BITS = 10;
  localparam int MON_SETTLE_CYC = 16;
  localparam int MON_SM_SETTINGS = 4;
  localparam int MON_TDC_TAPS = 8;
  localparam int MON_SYNC_OFS = 256;
  localparam int MON_FIFO_DEPTH = 32;
  // slot cycle of the trim update and spare request: C_DISCONNECT + 4
  localparam int MON_C_PUSH_OFS = 32 + MON_SM_SETTINGS * 2 * MON_DAC_BITS * MON_SETTLE_CYC + 4;

  // Register addresses of section 13.3
  localparam int A_ID_R = 'h00, A_PARAM_R = 'h01, A_CTRL_R = 'h02, A_AUTO_R = 'h03;
  localparam int A_WARMUP_R = 'h04, A_SETTLE_R = 'h05, A_DEAD_R = 'h06, A_HOFS_R = 'h07;
  localparam int A_TOUT_R = 'h08, A_CMD_R = 'h09, A_CMDST_R = 'h0A, A_EVENTS_R = 'h0B;
  localparam int A_IRQEN_R = 'h0C, A_STATUS_R = 'h0D, A_POOL_R = 'h0E, A_FAULT_R = 'h0F;
  localparam int A_MAP0_R = 'h10, A_CHST0_R = 'h12, A_DONECNT_R = 'h14;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                                                  clk_i;
  logic                                                  rst_ni;
  logic                                                  sync_i;
  logic [                  NUM_CH-1:0]                   tb_spare_req;
  logic [                  NUM_CH-1:0]                   spare_req_i;
  logic [               NUM_SPARE-1:0]                   spare_fault_i;
  logic [                         5:0]                   avs_address_i;
  logic                                                  avs_read_i;
  logic                                                  avs_write_i;
  logic [                        31:0]                   avs_writedata_i;
  logic [                         3:0]                   avs_byteenable_i;
  logic [                        31:0]                   avs_readdata_o;
  logic                                                  avs_readdatavalid_o;
  logic                                                  avs_waitrequest_o;
  logic                                                  irq_o;
  logic [                  NUM_CH-1:0]                   pri_in_iso_o;
  logic [                  NUM_CH-1:0]                   pri_out_iso_o;
  logic [                  NUM_CH-1:0]                   pri_pwr_dn_o;
  logic [               NUM_SPARE-1:0]                   sp_pwr_en_o;
  logic [               NUM_SPARE-1:0]                   sp_in_en_o;
  logic [               NUM_SPARE-1:0][      NUM_CH-1:0] sp_in_sel_o;
  logic [               NUM_SPARE-1:0]                   sp_out_en_o;
  logic [               NUM_SPARE-1:0][      NUM_CH-1:0] sp_out_sel_o;

  // oxbow_monitor (with_monitor only; held in reset otherwise)
  logic                                                  mon_rst_n;
  logic                                                  use_monitor;
  logic [                         5:0]                   mon_address;
  logic                                                  mon_read;
  logic                                                  mon_write;
  logic [                        31:0]                   mon_writedata;
  logic [                         3:0]                   mon_byteenable;
  logic [                        31:0]                   mon_readdata;
  logic                                                  mon_readdatavalid;
  logic                                                  mon_waitrequest;
  logic [oxbow_monitor_pkg::REC_W-1:0]                   mon_aso_data;
  logic                                                  mon_aso_valid;
  logic [                  MON_CH-1:0]                   mon_sw;
  logic [            MON_DAC_BITS-1:0]                   mon_beta;
  logic                                                  mon_sign;
  logic [                         2:0]                   mon_sm;
  logic                                                  mon_comp;
  logic [                  MON_CH-1:0]                   mon_dm_en;
  logic [                  MON_CH-1:0][MON_TDC_TAPS-1:0] mon_dm_code;
  logic [                  MON_CH-1:0][  MON_DAC_BITS:0] mon_trim;
  logic [                  MON_CH-1:0]                   mon_spare_req;
  logic                                                  mon_slot_strobe;
  logic                                                  mon_irq;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++)
    spare_req_i[c] = use_monitor ? mon_spare_req[c] : tb_spare_req[c];
  end

  // ---------------------------------------------------------------------------
  // Design, monitor and bench components
  // ---------------------------------------------------------------------------
  oxbow_spare #(
      .NUM_CH   (NUM_CH),
      .NUM_SPARE(NUM_SPARE)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sync_i             (sync_i),
      .spare_req_i        (spare_req_i),
      .spare_fault_i      (spare_fault_i),
      .avs_address_i      (avs_address_i),
      .avs_read_i         (avs_read_i),
      .avs_write_i        (avs_write_i),
      .avs_writedata_i    (avs_writedata_i),
      .avs_byteenable_i   (avs_byteenable_i),
      .avs_readdata_o     (avs_readdata_o),
      .avs_readdatavalid_o(avs_readdatavalid_o),
      .avs_waitrequest_o  (avs_waitrequest_o),
      .irq_o              (irq_o),
      .pri_in_iso_o       (pri_in_iso_o),
      .pri_out_iso_o      (pri_out_iso_o),
      .pri_pwr_dn_o       (pri_pwr_dn_o),
      .sp_pwr_en_o        (sp_pwr_en_o),
      .sp_in_en_o         (sp_in_en_o),
      .sp_in_sel_o        (sp_in_sel_o),
      .sp_out_en_o        (sp_out_en_o),
      .sp_out_sel_o       (sp_out_sel_o)
  );

  oxbow_monitor #(
      .NUM_CH     (MON_CH),
      .DAC_BITS   (MON_DAC_BITS),
      .SETTLE_CYC (MON_SETTLE_CYC),
      .SM_SETTINGS(MON_SM_SETTINGS),
      .TDC_TAPS   (MON_TDC_TAPS),
      .SYNC_OFS   (MON_SYNC_OFS),
      .FIFO_DEPTH (MON_FIFO_DEPTH)
  ) u_mon (
      .clk_i              (clk_i),
      .rst_ni             (mon_rst_n),
      .sync_i             (sync_i),
      .avs_address_i      (mon_address),
      .avs_read_i         (mon_read),
      .avs_write_i        (mon_write),
      .avs_writedata_i    (mon_writedata),
      .avs_byteenable_i   (mon_byteenable),
      .avs_readdata_o     (mon_readdata),
      .avs_readdatavalid_o(mon_readdatavalid),
      .avs_waitrequest_o  (mon_waitrequest),
      .aso_data_o         (mon_aso_data),
      .aso_valid_o        (mon_aso_valid),
      .aso_ready_i        (1'b1),
      .sw_o               (mon_sw),
      .dac_beta_o         (mon_beta),
      .dac_sign_o         (mon_sign),
      .sm_o               (mon_sm),
      .comp_i             (mon_comp),
      .dm_en_o            (mon_dm_en),
      .dm_finish_i        ('0),
      .dm_code_i          (mon_dm_code),
      .trim_o             (mon_trim),
      .spare_req_o        (mon_spare_req),
      .slot_strobe_o      (mon_slot_strobe),
      .irq_o              (mon_irq)
  );

  oxs_tb_bus u_bus (
      .clk_i          (clk_i),
      .address_o      (avs_address_i),
      .read_o         (avs_read_i),
      .write_o        (avs_write_i),
      .writedata_o    (avs_writedata_i),
      .byteenable_o   (avs_byteenable_i),
      .readdata_i     (avs_readdata_o),
      .readdatavalid_i(avs_readdatavalid_o)
  );

  oxs_tb_bus u_mbus (
      .clk_i          (clk_i),
      .address_o      (mon_address),
      .read_o         (mon_read),
      .write_o        (mon_write),
      .writedata_o    (mon_writedata),
      .byteenable_o   (mon_byteenable),
      .readdata_i     (mon_readdata),
      .readdatavalid_i(mon_readdatavalid)
  );

  oxs_tb_sync_gen u_sync (
      .clk_i (clk_i),
      .sync_o(sync_i)
  );

  oxs_tb_checker #(
      .NUM_CH   (NUM_CH),
      .NUM_SPARE(NUM_SPARE)
  ) u_chk (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sync_i             (sync_i),
      .spare_req_i        (spare_req_i),
      .spare_fault_i      (spare_fault_i),
      .avs_address_i      (avs_address_i),
      .avs_read_i         (avs_read_i),
      .avs_write_i        (avs_write_i),
      .avs_writedata_i    (avs_writedata_i),
      .avs_byteenable_i   (avs_byteenable_i),
      .avs_readdata_o     (avs_readdata_o),
      .avs_readdatavalid_o(avs_readdatavalid_o),
      .avs_waitrequest_o  (avs_waitrequest_o),
      .irq_o              (irq_o),
      .pri_in_iso_o       (pri_in_iso_o),
      .pri_out_iso_o      (pri_out_iso_o),
      .pri_pwr_dn_o       (pri_pwr_dn_o),
      .sp_pwr_en_o        (sp_pwr_en_o),
      .sp_in_en_o         (sp_in_en_o),
      .sp_in_sel_o        (sp_in_sel_o),
      .sp_out_en_o        (sp_out_en_o),
      .sp_out_sel_o       (sp_out_sel_o)
  );

  oxs_tb_cov u_cov (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------
  longint watchdog_limit = 2_000_000;
  string  test_name;

  initial begin
    clk_i = 1'b0;
    forever #(CLK_HALF) clk_i = ~clk_i;
  end

  always @(posedge clk_i) begin
    if (edge_now > watchdog_limit) begin
      $display("%%Error-TB watchdog: %0d cycles without the test finishing", watchdog_limit);
      $display("TEST FAILED: %s (watchdog)", test_name);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // DPI-C plant of oxbow_monitor (tests/oxbow_monitor/model)
  // ---------------------------------------------------------------------------
  import "DPI-C" function int oxm_model_configure(
    input int num_ch,
    input int dac_bits,
    input int settle_cyc,
    input int sm_settings,
    input int tdc_taps,
    input int sync_ofs,
    input int fifo_depth,
    input int regmap_1_0
  );
  import "DPI-C" function void oxm_plant_reset(input int seed);
  import "DPI-C" function void oxm_plant_set_offset(
    input int  ch,
    input real offset_uv
  );
  import "DPI-C" function void oxm_plant_set_drift(
    input int  ch,
    input real uv_per_frame
  );
  import "DPI-C" function void oxm_plant_set_noise(input real sigma_lsb);
  import "DPI-C" function void oxm_plant_frame();
  import "DPI-C" function int oxm_plant_comp(
    input int sw,
    input int beta,
    input int sign,
    input int sm
  );
  import "DPI-C" function real oxm_plant_lsb_uv();

  // Comparator answer for the instrument inputs now driven
  always @(negedge clk_i) begin
    if (use_monitor)
      mon_comp = oxm_plant_comp(int'(mon_sw), int'(mon_beta), int'(mon_sign), int'(mon_sm)) != 0;
    else mon_comp = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  int cur_w = 64, cur_s = 32, cur_d = 4, cur_h = 128, cur_t = 30000;
  int cur_p = 400;

  task automatic cycles(int n);
    repeat (n) @(negedge clk_i);
  endtask

  task automatic do_reset(int low_cycles = 4);
    @(negedge clk_i);
    u_cov.note_reset();
    rst_ni = 1'b0;
    tb_spare_req = '0;
    spare_fault_i = '0;
    repeat (low_cycles) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (3) @(negedge clk_i);
    cur_w = 64;
    cur_s = 32;
    cur_d = 4;
    cur_h = 128;
    cur_t = 30000;
  endtask

  task automatic wr(int addr, logic [31:0] data, logic [3:0] be = 4'hF);
    u_bus.write(addr, data, be);
  endtask

  task automatic rd(int addr, output logic [31:0] data);
    u_bus.read(addr, data);
  endtask

  // Read and compare with a value the test derives from the specification
  task automatic expect_rd(int addr, logic [31:0] exp, string what,
                           logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] got;
    u_bus.read(addr, got);
    if ((got & mask) !== (exp & mask))
      tb_error($sformatf(
               "%s: register 0x%02h read 0x%08h, specification gives 0x%08h", what, addr, got, exp
               ));
  endtask

  // Command write; returns the write edge w
  task automatic command(int op, int idx, output longint w);
    u_bus.write(A_CMD_R, 32'((idx << 8) | op), 4'h3);
    w = u_bus.last_write_edge;
  endtask

  task automatic set_timing(int w, int s, int d, int h, int t);
    wr(A_WARMUP_R, 32'(w));
    wr(A_SETTLE_R, 32'(s));
    wr(A_DEAD_R, 32'(d));
    wr(A_HOFS_R, 32'(h));
    wr(A_TOUT_R, 32'(t));
    cur_w = m_clamp(T_WARMUP, w);
    cur_s = m_clamp(T_SETTLE, s);
    cur_d = m_clamp(T_DEADTIME, d);
    cur_h = m_clamp(T_HOFS, h);
    cur_t = m_clamp(T_TIMEOUT, t);
  endtask

  // Sync period P from now; the first pulse a few edges later
  task automatic start_sync(int period, int first_delay = 5);
    cur_p = period;
    u_sync.start(period, first_delay);
  endtask

  // Wait until a sync sampled after now has been acted on (its reference
  // carries the H and T active now)
  task automatic wait_fresh_sync(int limit = 100000);
    longint from = edge_now;
    int n = 0;
    while (!(sync_at_or_after(
        from + 1
    ) > 0 && edge_now >= sync_at_or_after(
        from + 1
    ) + 3)) begin
      @(negedge clk_i);
      if (++n > limit) begin
        tb_error("no sync within the limit");
        return;
      end
    end
  endtask

  task automatic wait_state(int st, int limit = 200000);
    int n = 0;
    while (model.sq.seq.state != st) begin
      @(negedge clk_i);
      if (++n > limit) begin
        tb_error($sformatf("sequencer never reached step %0d", st));
        return;
      end
    end
  endtask

  function automatic bit quiescent();
    return model.sq.seq.state == M_IDLE && !model.q.head_valid && !model.pool.move_valid &&
        !(model.q.wait_valid && model.pool.alloc_valid);
  endfunction

  task automatic wait_quiet(int limit = 400000);
    int n = 0;
    @(negedge clk_i);
    while (!quiescent() || !model.csr.enable) begin
      if (!model.csr.enable) break;
      @(negedge clk_i);
      if (++n > limit) begin
        tb_error("block never became idle");
        return;
      end
    end
    @(negedge clk_i);
  endtask

  // Wait for the next done edge seen by the model; returns it
  function automatic int done_count();
    return model.n_done[1] + model.n_done[2] + model.n_done[3];
  endfunction

  // mark: done_count() taken before the job started (-1: now)
  task automatic wait_done(output longint done_edge, input int limit = 400000, input int mark = -1);
    int n0 = mark >= 0 ? mark : done_count();
    int n = 0;
    while (model.n_done[1] + model.n_done[2] + model.n_done[3] == n0) begin
      @(negedge clk_i);
      if (++n > limit) begin
        tb_error("no job completed within the limit");
        done_edge = -1;
        return;
      end
    end
    done_edge = model.last_done_edge;
  endtask

  // The block's own done edge: irq_o rises two edges after it (EVENTS.DONE
  // cleared before and IRQ_EN.DONE set); waits for the rise, -1 without one
  task automatic dut_done_edge(input longint from, output longint done_edge,
                               input int limit = 100000);
    int n = 0;
    while (u_chk.change_edge(
        "irq", 0, 1, from
    ) < 0 && n < limit) begin
      @(negedge clk_i);
      n++;
    end
    if (u_chk.change_edge("irq", 0, 1, from) < 0) begin
      tb_error("irq_o never rose for the job's DONE event");
      done_edge = -1;
    end else done_edge = u_chk.change_edge("irq", 0, 1, from) - 2;
  endtask

  // Switchover edge of a job dispatched at d0: X = R + H of the first
  // generated sync with R + H - 1 >= d0 + W + S + 1 (every sync accepted)
  function automatic longint expected_switchover(longint d0, int w, int s, int h);
    foreach (sync_samples[k])
    if (sync_samples[k] + h - 1 >= d0 + w + s + 1) return sync_samples[k] + h;
    return -1;
  endfunction

  function automatic void expect_change(string sig, int idx, bit val, longint from, longint exp,
                                        string job);
    longint got = u_chk.change_edge(sig, idx, val, from);
    if (got != exp)
      tb_error(
          $sformatf(
          "%s: %s[%0d] -> %0d at edge %0d, the 7.5 table gives %0d", job, sig, idx, val, got, exp));
  endfunction

  // Every control edge of one job against the table of 7.5 (and its mirror)
  function automatic longint check_job_edges(int kind, int c, int new_sp, int old_sp, longint d0,
                                             int w, int s, int d, int h, string job);
    longint x = expected_switchover(d0, w, s, h);
    if (x < 0) begin
      tb_error({job, ": no sync to hand over at"});
      return -1;
    end
    case (kind)
      K_REPLACE: begin
        expect_change("sp_pwr_en", new_sp, 1, d0, d0 + 1, job);
        expect_change("sp_in_en", new_sp, 1, d0, d0 + w + 1, job);
        expect_change("pri_out_iso", c, 1, d0, x, job);
        expect_change("sp_out_en", new_sp, 1, d0, x + d, job);
        expect_change("pri_in_iso", c, 1, d0, x + d + 1, job);
        expect_change("pri_pwr_dn", c, 1, d0, x + d + 2, job);
      end
      K_RESTORE: begin
        expect_change("pri_pwr_dn", c, 0, d0, d0 + 1, job);
        expect_change("pri_in_iso", c, 0, d0, d0 + w + 1, job);
        expect_change("sp_out_en", old_sp, 0, d0, x, job);
        expect_change("pri_out_iso", c, 0, d0, x + d, job);
        expect_change("sp_in_en", old_sp, 0, d0, x + d + 1, job);
        expect_change("sp_pwr_en", old_sp, 0, d0, x + d + 2, job);
      end
      default: begin
        expect_change("sp_pwr_en", new_sp, 1, d0, d0 + 1, job);
        expect_change("sp_in_en", new_sp, 1, d0, d0 + w + 1, job);
        expect_change("sp_out_en", old_sp, 0, d0, x, job);
        expect_change("sp_out_en", new_sp, 1, d0, x + d, job);
        expect_change("sp_in_en", old_sp, 0, d0, x + d + 1, job);
        expect_change("sp_pwr_en", old_sp, 0, d0, x + d + 2, job);
      end
    endcase
    return x + d + DONE_OFS_C;
  endfunction

  function automatic logic [31:0] nibble_at(int c, int value);
    return 32'(value) << (4 * (c % 8));
  endfunction

  task automatic pulse_fault(int s, int high_cycles, output longint f);
    @(negedge clk_i);
    spare_fault_i[s] = 1'b1;
    f = edge_now + 1;
    repeat (high_cycles) @(negedge clk_i);
    spare_fault_i[s] = 1'b0;
  endtask

  // Auto request of channel c; returns its enqueue edge r: the input
  // register samples the pin at the next edge, r - 1, and the queue takes it
  // at r (section 7.5, "an auto request whose pin the input register sampled
  // at r - 1")
  task automatic raise_req(int c, output longint r);
    @(negedge clk_i);
    tb_spare_req[c] = 1'b1;
    r = edge_now + 2;
  endtask

  task automatic lower_req(int c);
    @(negedge clk_i);
    tb_spare_req[c] = 1'b0;
  endtask

  function automatic bit latency_in_bound(longint lat, int w, int s, int d, int p);
    return lat >= w + s + d + DONE_LAT_MIN_C && lat <= w + s + d + p + DONE_LAT_C;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_csr();
    logic [31:0] data;
    longint w, f;
    int qd = m_queue_depth(NUM_CH, NUM_SPARE);
    logic [31:0] ch_mask = 32'((64'd1 << NUM_CH) - 1);
    // reset values, every address (unmapped ones read 0)
    for (int a = 0; a < 64; a++) begin
      logic [31:0] exp;
      case (a)
        A_ID_R: exp = 32'h4F53_0101;
        A_PARAM_R: exp = 32'(NUM_CH) | (32'(NUM_SPARE) << 8) | (32'(qd) << 16) | (32'd5 << 24);
        A_CTRL_R: exp = 32'd1;
        A_WARMUP_R: exp = 32'd64;
        A_SETTLE_R: exp = 32'd32;
        A_DEAD_R: exp = 32'd4;
        A_HOFS_R: exp = 32'd128;
        A_TOUT_R: exp = 32'd30000;
        default: exp = 32'd0;
      endcase
      expect_rd(a, exp, "reset value");
    end
    // RW registers, byte lanes, RO and unmapped writes ignored
    wr(A_CTRL_R, 32'h3);
    expect_rd(A_CTRL_R, 32'h3, "CTRL");
    wr(A_CTRL_R, 32'h0, 4'h0);
    expect_rd(A_CTRL_R, 32'h3, "CTRL with no lane");
    wr(A_CTRL_R, 32'hFFFF_FF01);
    expect_rd(A_CTRL_R, 32'h1, "CTRL");
    wr(A_AUTO_R, 32'hFFFF_FFFF);
    expect_rd(A_AUTO_R, ch_mask, "AUTO_MASK");
    wr(A_AUTO_R, 32'h0000_0000, 4'h2);
    expect_rd(A_AUTO_R, ch_mask & 32'h0000_00FF, "AUTO_MASK lane 1 written");
    wr(A_AUTO_R, 32'h0);
    wr(A_WARMUP_R, 32'hFFFF_FFFF);
    expect_rd(A_WARMUP_R, 32'h000F_FFFF, "WARMUP 20 bits");
    wr(A_WARMUP_R, 32'h0000_0000, 4'h4);
    expect_rd(A_WARMUP_R, 32'h0000_FFFF, "WARMUP lane 2 written");
    wr(A_WARMUP_R, 32'h0012_3456, 4'h3);
    expect_rd(A_WARMUP_R, 32'h0000_3456, "WARMUP lanes 0 and 1");
    wr(A_DEAD_R, 32'h0);
    expect_rd(A_DEAD_R, 32'h0, "DEADTIME reads back as written under its minimum");
    set_timing(64, 32, 4, 128, 30000);
    wr(A_IRQEN_R, 32'hFFFF_FFFF);
    expect_rd(A_IRQEN_R, 32'h7F, "IRQ_EN");
    wr(A_IRQEN_R, 32'h0);
    for (int a = 0; a < 64; a++) begin
      if (a inside {A_CTRL_R, A_AUTO_R, A_WARMUP_R, A_SETTLE_R, A_DEAD_R, A_HOFS_R, A_TOUT_R, A_CMD_R,
                    A_EVENTS_R, A_IRQEN_R, A_FAULT_R})
        continue;
      wr(a, 32'hFFFF_FFFF);
    end
    for (int a = 0; a < 64; a++) begin
      if (a == A_ID_R) expect_rd(a, 32'h4F53_0101, "ID after write");
      else if (a == A_PARAM_R)
        expect_rd(a, 32'(NUM_CH) | (32'(NUM_SPARE) << 8) | (32'(qd) << 16) | (32'd5 << 24),
                  "PARAM after write");
      else if (a >= 'h0D && a != A_FAULT_R) expect_rd(a, 32'h0, "RO or unmapped after write");
    end
    // CMD lanes: lane 0 alone issues nothing; op 0 issues nothing
    u_bus.write(A_CMD_R, 32'h0000_0F03, 4'h1);
    cycles(2);
    expect_rd(A_CMDST_R, 32'h0, "CMD with lane 1 off is ignored");
    u_bus.write(A_CMD_R, 32'h0000_0F00, 4'h3);
    cycles(2);
    expect_rd(A_CMDST_R, 32'h0, "CMD op 0 is ignored");
    // CMD_ERR event, irq, W1C by lane, event and clear at the same edge
    wr(A_IRQEN_R, 32'(1 << EV_CMD_ERR));
    command(OP_RETIRE, 15, w);
    cycles(3);
    expect_rd(A_CMDST_R, {12'd0, 4'd15, 6'd0, 2'd3, 5'd0, 3'(R_ERR_INDEX)},
              "CMD_STATUS of RETIRE(15)");
    expect_rd(A_EVENTS_R, 32'(1 << EV_CMD_ERR), "EVENTS.CMD_ERR");
    tb_check(irq_o === 1'b1, "irq_o high with CMD_ERR enabled");
    tb_check(u_chk.change_edge("irq", 0, 1, w) == w + 3,
             "irq_o rises one edge after EVENTS.CMD_ERR (w + 3)");
    wr(A_EVENTS_R, 32'hFFFF_FFFF, 4'h2);
    expect_rd(A_EVENTS_R, 32'(1 << EV_CMD_ERR), "W1C in a disabled lane leaves the bit");
    wr(A_EVENTS_R, 32'(1 << EV_CMD_ERR), 4'h1);
    w = u_bus.last_write_edge;
    expect_rd(A_EVENTS_R, 32'h0, "W1C clears");
    tb_check(u_chk.change_edge("irq", 0, 0, w) == w + 1, "irq_o falls one edge after the clear");
    command(OP_RETIRE, 14, w);
    wr(A_EVENTS_R, 32'(1 << EV_CMD_ERR));  // sampled at w + 2, the set edge
    expect_rd(A_EVENTS_R, 32'(1 << EV_CMD_ERR),
              "event and clear at the same edge leave the bit set");
    wr(A_EVENTS_R, 32'h7F);
    // FAULT: sticky, W1C, a clear while the fault is high keeps it
    wr(A_IRQEN_R, 32'(1 << EV_SPARE_FAULT));
    pulse_fault(0, 4, f);
    cycles(4);
    expect_rd(A_FAULT_R, 32'h1, "FAULT after a fault pulse");
    expect_rd(A_EVENTS_R, 32'(1 << EV_SPARE_FAULT), "EVENTS.SPARE_FAULT");
    tb_check(irq_o === 1'b1, "irq_o with SPARE_FAULT enabled");
    expect_rd(A_POOL_R, 32'h2, "POOL faulty bit of spare 0");
    @(negedge clk_i);
    spare_fault_i[0] = 1'b1;
    cycles(4);
    wr(A_FAULT_R, 32'hF);
    expect_rd(A_FAULT_R, 32'h1, "FAULT clear while the fault is high leaves it set");
    @(negedge clk_i);
    spare_fault_i[0] = 1'b0;
    cycles(4);
    wr(A_FAULT_R, 32'hF, 4'h2);
    expect_rd(A_FAULT_R, 32'h1, "FAULT clear in a disabled lane");
    wr(A_FAULT_R, 32'hF);
    expect_rd(A_FAULT_R, 32'h0, "FAULT clear");
    wr(A_EVENTS_R, 32'h7F);
    // SYNC_MISSING: the phaseless reference times out at E_rst + 30,000
    wr(A_IRQEN_R, 32'(1 << EV_SYNC_MISSING));
    cycles(30000);
    expect_rd(A_EVENTS_R, 32'(1 << EV_SYNC_MISSING), "EVENTS.SYNC_MISSING after the reset timeout");
    expect_rd(A_STATUS_R, 32'(1 << 16), "STATUS.SYNC_MISSING");
    tb_check(irq_o === 1'b1, "irq_o with SYNC_MISSING enabled");
    // A sync clears the live bit
    start_sync(500);
    cycles(20);
    expect_rd(A_STATUS_R, 32'h0, "STATUS.SYNC_MISSING cleared by a sync");
    u_sync.stop();
    wr(A_EVENTS_R, 32'h7F);
    wr(A_IRQEN_R, 32'h0);
    cycles(2);
    tb_check(irq_o === 1'b0, "irq_o low with nothing enabled");
  endtask

  task automatic test_replace_basic();
    longint r, done_e, x;
    int c = NUM_CH > 3 ? 3 : NUM_CH - 1;
    logic [31:0] pool_exp;
    start_sync(400);
    wr(A_IRQEN_R, 32'(1 << EV_DONE));
    wr(A_AUTO_R, 32'(1 << c));
    cycles(50);
    raise_req(c, r);
    wait_done(done_e);
    cycles(10);
    x = check_job_edges(K_REPLACE, c, 0, 0, r + 1, cur_w, cur_s, cur_d, cur_h, "replace_basic");
    tb_check(done_e == x, $sformatf("done edge %0d, table gives %0d", done_e, x));
    tb_check(u_chk.change_edge("irq", 0, 1, r) == x + 2, "irq_o rises at X + D + 5");
    tb_check(latency_in_bound(done_e - r, cur_w, cur_s, cur_d, cur_p), $sformatf(
             "done latency %0d outside %0d..%0d",
             done_e - r,
             cur_w + cur_s + cur_d + DONE_LAT_MIN_C,
             cur_w + cur_s + cur_d + cur_p + DONE_LAT_C
             ));
    $display(
        "replace_basic: request edge %0d, switchover %0d, done %0d, latency %0d (bound %0d..%0d)",
        r, x - cur_d - DONE_OFS_C, done_e, done_e - r, cur_w + cur_s + cur_d + DONE_LAT_MIN_C,
        cur_w + cur_s + cur_d + cur_p + DONE_LAT_C);
    expect_rd(A_MAP0_R + c / 8, nibble_at(c, 4'b1000), "MAP: served by spare 0");
    expect_rd(A_CHST0_R + c / 8, nibble_at(c, S_SPARED), "CH_STATE SPARED");
    expect_rd(A_EVENTS_R, 32'(1 << EV_DONE), "EVENTS.DONE");
    expect_rd(A_DONECNT_R, 32'd1, "DONE_CNT");
    pool_exp = 32'h1 | (32'(c) << 4);
    expect_rd(A_POOL_R, pool_exp, "POOL spare 0 serving");
    expect_rd(A_STATUS_R, 32'h0, "STATUS idle");
    tb_check(irq_o === 1'b1, "irq_o high after DONE");
    // the served channel is not queued again while its request stays high
    cycles(200);
    expect_rd(A_CHST0_R + c / 8, nibble_at(c, S_SPARED), "served channel not queued again");
  endtask

  task automatic test_restore_basic();
    longint r, w, done_e, x;
    int c = NUM_CH > 5 ? 5 : NUM_CH - 1;
    start_sync(300);
    wr(A_AUTO_R, 32'(1 << c));
    set_timing(40, 20, 6, 100, 30000);
    wait_fresh_sync();
    raise_req(c, r);
    wait_done(done_e);
    lower_req(c);
    x = check_job_edges(K_REPLACE, c, 0, 0, r + 1, cur_w, cur_s, cur_d, cur_h,
                        "replace before restore");
    tb_check(done_e == x, "replace done edge");
    cycles(30);
    command(OP_RESTORE, c, w);
    wait_done(done_e);
    cycles(10);
    x = check_job_edges(K_RESTORE, c, 0, 0, w + 2, cur_w, cur_s, cur_d, cur_h, "restore_basic");
    tb_check(done_e == x, $sformatf("restore done edge %0d, table gives %0d", done_e, x));
    tb_check(latency_in_bound(done_e - (w + 1), cur_w, cur_s, cur_d, cur_p),
             "restore done latency");
    expect_rd(A_MAP0_R + c / 8, 32'h0, "MAP empty after restore");
    expect_rd(A_CHST0_R + c / 8, 32'h0, "CH_STATE NORMAL after restore");
    expect_rd(A_POOL_R, 32'h0, "POOL empty after restore");
    expect_rd(A_DONECNT_R, 32'd2, "DONE_CNT");
    // with the request still high a restore is followed at once by a new replace
    raise_req(c, r);
    wait_done(done_e);
    command(OP_RESTORE, c, w);
    wait_done(done_e);
    @(negedge clk_i);
    tb_check(model.q.repl_q[c] || model.sq.seq.ch == c && model.sq.seq.state != M_IDLE,
             "channel queued again at once after the restore");
    // the edge after the done edge the request is enqueued (QUEUED or running)
    wait_done(done_e);
    lower_req(c);
    cycles(5);
    expect_rd(A_CHST0_R + c / 8, nibble_at(c, S_SPARED), "re-replaced channel SPARED");
  endtask

  task automatic test_handover_soak();
    int n_jobs = 0;
    int target = 2000;
    longint max_var = 0;
    int dead_min = 1 << 30, dead_max = 0;
    longint lat_max = 0, lat_slack_min = 1 << 30;
    int n_windows_start;
    logic [31:0] data;
    void'($value$plusargs("handovers=%d", target));
    watchdog_limit = 40_000_000;
    wr(A_IRQEN_R, 32'(1 << EV_DONE));
    n_windows_start = rules.n_windows;
    while (n_jobs < target) begin
      longint w, r, done_e, x, make_e, s_ref, var_abs;
      int c, op, n_served, mark;
      int wv, sv, dv, hv, pv;
      bit found;
      if (n_jobs % 40 == 0) begin
        // new timing and sync period while idle; some values under the minimum
        wv = rnd_chance(5) ? 0 : rnd_range(1, 60);
        sv = rnd_chance(5) ? 0 : rnd_range(1, 60);
        dv = rnd_chance(5) ? 0 : rnd_range(1, 16);
        hv = rnd_chance(5) ? rnd_range(0, 7) : rnd_range(8, 200);
        pv = rnd_range(m_clamp(T_HOFS, hv) + 10, 420);
        u_sync.stop();
        cycles(rnd_range(1, 50));
        set_timing(wv, sv, dv, hv, 30000);
        start_sync(pv, rnd_range(0, 20));
        wait_fresh_sync();
        wait_fresh_sync();
      end
      // a job: replace a channel on its primary, or restore a served one
      n_served = 0;
      for (int k = 0; k < NUM_SPARE; k++) if (model.pool.serving[k]) n_served++;
      c = rnd_range(0, NUM_CH - 1);
      if (n_served == NUM_SPARE || (n_served > 0 && rnd_chance(50))) begin
        found = 0;
        for (int k = 0; k < NUM_CH && !found; k++) begin
          if (model.pool.map_served[(c+k)%NUM_CH]) begin
            c = (c + k) % NUM_CH;
            found = 1;
          end
        end
        op = OP_RESTORE;
      end else begin
        while (model.pool.map_served[c]) c = (c + 1) % NUM_CH;
        op = OP_REPLACE;
      end
      mark = done_count();
      command(op, c, w);
      r = w + 1;
      // random Avalon-MM traffic while the job runs
      repeat (rnd_range(
          0, 6
      )) begin
        rd(rnd_range(0, 'h16), data);
        cycles(rnd_range(0, 20));
      end
      wait_done(done_e, 400000, mark);
      cycles(3);
      dut_done_edge(r, done_e);
      wr(A_EVENTS_R, 32'(1 << EV_DONE));
      x = rules.breaks_at.size() > 0 ? rules.breaks_at[$] : -1;
      make_e = rules.makes_at.size() > 0 ? rules.makes_at[$] : -1;
      // variation of the switchover from its sync: X - H against the bench's own sync log
      s_ref = sync_at_or_before(x - cur_h);
      var_abs = s_ref < 0 ? 1 << 30 : (x - cur_h) - s_ref;
      if (var_abs > max_var) max_var = var_abs;
      if (var_abs != 0)
        tb_error($sformatf(
                 "job %0d: switchover at %0d is %0d cycles from sync %0d + H %0d",
                 n_jobs,
                 x,
                 var_abs,
                 s_ref,
                 cur_h
                 ));
      if (make_e - x != cur_d)
        tb_error($sformatf("job %0d: dead time %0d, DEADTIME %0d", n_jobs, make_e - x, cur_d));
      if (make_e - x < dead_min) dead_min = int'(make_e - x);
      if (make_e - x > dead_max) dead_max = int'(make_e - x);
      if (!latency_in_bound(done_e - r, cur_w, cur_s, cur_d, cur_p))
        tb_error($sformatf(
                 "job %0d: done latency %0d outside %0d..%0d",
                 n_jobs,
                 done_e - r,
                 cur_w + cur_s + cur_d + DONE_LAT_MIN_C,
                 cur_w + cur_s + cur_d + cur_p + DONE_LAT_C
                 ));
      if (done_e - r - cur_w - cur_s - cur_d > lat_max)
        lat_max = done_e - r - cur_w - cur_s - cur_d;
      if (cur_w + cur_s + cur_d + cur_p + DONE_LAT_C - (done_e - r) < lat_slack_min)
        lat_slack_min = cur_w + cur_s + cur_d + cur_p + DONE_LAT_C - (done_e - r);
      if (x + cur_d + DONE_OFS_C != done_e)
        tb_error($sformatf("job %0d: done edge not X + D + 3", n_jobs));
      n_jobs++;
    end
    $display(
        "handover_soak: %0d handovers (%0d dead windows), largest variation from sync + H %0d cycles, dead time min %0d max %0d cycles",
        n_jobs, rules.n_windows - n_windows_start, max_var, dead_min, dead_max);
    $display(
        "handover_soak: largest done latency less W + S + D: %0d cycles (bound P + %0d, P up to 420); smallest margin to the bound %0d cycles",
        lat_max, DONE_LAT_C, lat_slack_min);
    tb_check(rules.n_windows - n_windows_start == n_jobs, "one dead window per handover");
  endtask

  task automatic test_no_spare();
    longint r, w, done_e, fall_e, rise_e, f;
    logic [31:0] data;
    int ch_wait = NUM_SPARE;
    int s_free;
    start_sync(300);
    wr(A_IRQEN_R, 32'(1 << EV_NO_SPARE));
    wr(A_AUTO_R, 32'hFFFF);
    @(negedge clk_i);
    for (int c = 0; c <= NUM_SPARE; c++) tb_spare_req[c] = 1'b1;
    r = edge_now + 2;  // enqueue edge of the first (section 7.5)
    for (int k = 0; k < NUM_SPARE; k++) wait_done(done_e);
    cycles(5);
    expect_rd(A_CHST0_R + ch_wait / 8, nibble_at(ch_wait, S_NO_SPARE), "waiting channel NO_SPARE",
              32'hF << (4 * (ch_wait % 8)));
    expect_rd(A_EVENTS_R, 32'(1 << EV_NO_SPARE), "EVENTS.NO_SPARE", 32'(1 << EV_NO_SPARE));
    tb_check(irq_o === 1'b1, "irq_o with NO_SPARE enabled");
    cycles(500);
    expect_rd(A_CHST0_R + ch_wait / 8, nibble_at(ch_wait, S_NO_SPARE), "still waiting",
              32'hF << (4 * (ch_wait % 8)));
    // RESTORE of channel 0 frees spare 0; the waiting channel takes it
    lower_req(0);
    command(OP_RESTORE, 0, w);
    wait_done(done_e);
    cycles(3);
    fall_e = u_chk.change_edge("sp_pwr_en", 0, 0, w);
    rise_e = u_chk.change_edge("sp_pwr_en", 0, 1, fall_e);
    tb_check(fall_e == done_e - 1 && rise_e == done_e + 2, $sformatf(
             "spare 0 off at %0d and on for the waiting channel at %0d; done edge %0d gives %0d and %0d",
             fall_e,
             rise_e,
             done_e,
             done_e - 1,
             done_e + 2
             ));
    wait_done(done_e);
    cycles(3);
    expect_rd(A_CHST0_R + ch_wait / 8, nibble_at(ch_wait, S_SPARED), "waiting channel served",
              32'hF << (4 * (ch_wait % 8)));
    // FAULT clear: the only free spare is faulty, a request waits, the clear serves it
    s_free = model.pool.map_spare[1];
    lower_req(1);
    command(OP_RESTORE, 1, w);
    wait_done(done_e);
    pulse_fault(s_free, 3, f);
    cycles(6);
    wr(A_EVENTS_R, 32'h7F);
    command(OP_REPLACE, NUM_SPARE + 1, w);
    cycles(6);
    expect_rd(A_CHST0_R + (NUM_SPARE + 1) / 8, nibble_at(NUM_SPARE + 1, S_NO_SPARE),
              "request parked while the free spare is faulty",
              32'hF << (4 * ((NUM_SPARE + 1) % 8)));
    expect_rd(A_EVENTS_R, 32'(1 << EV_NO_SPARE), "EVENTS.NO_SPARE again", 32'(1 << EV_NO_SPARE));
    cycles(100);
    wr(A_FAULT_R, 32'(1 << s_free));
    w = u_bus.last_write_edge;
    cycles(5);
    rise_e = u_chk.change_edge("sp_pwr_en", s_free, 1, w);
    tb_check(
        rise_e == w + 3, $sformatf(
        "spare %0d powered at %0d after the FAULT clear at %0d (expected w + 3)", s_free, rise_e, w
        ));
    wait_done(done_e);
    cycles(3);
    expect_rd(A_CHST0_R + (NUM_SPARE + 1) / 8, nibble_at(NUM_SPARE + 1, S_SPARED),
              "served after the clear", 32'hF << (4 * ((NUM_SPARE + 1) % 8)));
  endtask

  task automatic test_spare_fault();
    longint r, w, f, done_e, d0, x;
    logic [31:0] data;
    int c_a = 2 % NUM_CH;
    start_sync(350);
    wr(A_IRQEN_R, 32'(1 << EV_SPARE_FAULT));
    // (a) serving spare faults with another spare free: MOVE at the next handover
    if (NUM_SPARE >= 2) begin
      command(OP_REPLACE, c_a, w);
      wait_done(done_e);
      cycles(20);
      pulse_fault(0, 10, f);
      d0 = f + 3;  // faulty at f + 2, move dispatched at the next idle edge
      wait_done(done_e);
      cycles(5);
      x = check_job_edges(K_MOVE, c_a, 1, 0, d0, cur_w, cur_s, cur_d, cur_h, "spare_fault move");
      tb_check(done_e == x, "move done edge");
      expect_rd(A_EVENTS_R, 32'(1 << EV_SPARE_FAULT), "EVENTS.SPARE_FAULT",
                32'(1 << EV_SPARE_FAULT));
      tb_check(irq_o === 1'b1, "irq_o with SPARE_FAULT enabled");
      expect_rd(A_MAP0_R + c_a / 8, nibble_at(c_a, 4'b1001), "channel on spare 1 after the move");
      expect_rd(A_POOL_R, 32'h2 | ((32'h1 | (32'(c_a) << 4)) << 8),
                "POOL: spare 0 faulty, spare 1 serving", 32'hFFFF);
      wr(A_FAULT_R, 32'hF);
      wr(A_EVENTS_R, 32'h7F);
    end
    // (b) no spare free: fill the pool, fault one serving spare
    for (int c = 0; c < NUM_CH && model.pool.alloc_valid; c++) begin
      if (model.pool.map_served[c]) continue;
      command(OP_REPLACE, c, w);
      wait_done(done_e);
    end
    cycles(20);
    begin
      int s_bad = NUM_SPARE - 1;
      int c_bad = model.pool.ch[s_bad];
      int n_changes;
      pulse_fault(s_bad, 5, f);
      cycles(10);
      expect_rd(A_CHST0_R + c_bad / 8, nibble_at(c_bad, S_SPARED_FAULTY),
                "SPARED_FAULTY with no spare free", 32'hF << (4 * (c_bad % 8)));
      expect_rd(A_MAP0_R + c_bad / 8, nibble_at(c_bad, 4'b1100 | s_bad), "MAP unhealthy",
                32'hF << (4 * (c_bad % 8)));
      n_changes = u_chk.changes.size();
      cycles(3000);
      tb_check(u_chk.changes.size() == n_changes || u_chk.changes[$].sig == "irq",
               "no control change while the faulty spare has no replacement");
      if (NUM_SPARE >= 2) begin
        // a restore frees a healthy spare; the faulty one's channel moves to it
        int c_ok = model.pool.ch[0];
        command(OP_RESTORE, c_ok, w);
        wait_done(done_e);
        wait_done(done_e);
        cycles(5);
        expect_rd(A_MAP0_R + c_bad / 8, nibble_at(c_bad, 4'b1000), "moved to spare 0 once it freed",
                  32'hF << (4 * (c_bad % 8)));
      end else begin
        wr(A_FAULT_R, 32'hF);
        cycles(5);
        expect_rd(A_CHST0_R + c_bad / 8, nibble_at(c_bad, S_SPARED),
                  "SPARED again after the FAULT clear", 32'hF << (4 * (c_bad % 8)));
      end
      wr(A_FAULT_R, 32'hF);
    end
    // (c) the new spare faults in WARMUP, SETTLE and WAIT: abort
    for (int st = M_WARMUP; st <= M_WAIT; st++) begin
      int c_new;
      int s_new;
      longint abort_e, n_ch;
      do_reset();
      set_timing(300, 300, 4, 128, 30000);
      start_sync(350);
      cycles(10);
      c_new = 1 % NUM_CH;
      command(OP_REPLACE, c_new, w);
      wait_state(st);
      if (st == M_WAIT) u_sync.stop();
      cycles(rnd_range(2, 100));
      s_new = model.sq.seq.new_sp;
      n_ch  = u_chk.changes.size();
      pulse_fault(s_new, 4, f);
      abort_e = f + 3;
      cycles(10);
      tb_check(u_chk.change_edge("pri_out_iso", c_new, 1, w) < 0, "abort: no output node changed");
      tb_check(u_chk.change_edge("sp_pwr_en", s_new, 0, w) == abort_e + 1, $sformatf(
               "abort in step %0d: new spare powered off at %0d, expected %0d",
               st,
               u_chk.change_edge(
                   "sp_pwr_en", s_new, 0, w
               ),
               abort_e + 1
               ));
      if (NUM_SPARE >= 2) begin
        tb_check(u_chk.change_edge("sp_pwr_en", 1, 1, abort_e) == abort_e + 2,
                 "aborted request served by the next spare");
        if (st == M_WAIT) start_sync(350);
        wait_done(done_e);
        cycles(3);
        expect_rd(A_MAP0_R + c_new / 8, nibble_at(c_new, 4'b1001),
                  "served by spare 1 after the abort", 32'hF << (4 * (c_new % 8)));
      end else begin
        expect_rd(A_CHST0_R + c_new / 8, nibble_at(c_new, S_NO_SPARE), "parked after the abort",
                  32'hF << (4 * (c_new % 8)));
      end
    end
  endtask

  task automatic test_sync_missing();
    longint w, wf, r_last, x_exp, x, done_e;
    int c = 1 % NUM_CH;
    int k;
    start_sync(400);
    wr(A_IRQEN_R, 32'(1 << EV_FORCED));
    set_timing(1000, 32, 5, 128, 2000);
    wait_fresh_sync();
    command(OP_REPLACE, c, w);
    cycles(50);
    u_sync.stop();
    cycles(5);
    r_last = sync_samples[$];
    wait_state(M_WAIT);
    // sync missing: WAIT holds with FORCE = 0 through several timeouts
    while (edge_now < r_last + 3 * cur_t + 500) @(negedge clk_i);
    tb_check(u_chk.change_edge("pri_out_iso", c, 1, w) < 0,
             "no switchover while sync is missing and FORCE is 0");
    tb_check(model.sq.seq.state == M_WAIT, "job still waiting");
    expect_rd(A_EVENTS_R, 32'(1 << EV_SYNC_MISSING), "EVENTS.SYNC_MISSING",
              32'(1 << EV_SYNC_MISSING));
    expect_rd(A_STATUS_R, 32'(1 << 16), "STATUS.SYNC_MISSING", 32'(1 << 16));
    // FORCE: the handover at the next free-running strobe R' + H, R' = R + k T
    wr(A_CTRL_R, 32'h3);
    wf = u_bus.last_write_edge;
    k  = 1;
    while (r_last + k * cur_t + cur_h - 1 < wf + 1) k++;
    x_exp = r_last + k * cur_t + cur_h;
    wait_done(done_e);
    x = u_chk.change_edge("pri_out_iso", c, 1, w);
    tb_check(x == x_exp, $sformatf(
             "forced switchover at %0d, free-running strobe gives %0d", x, x_exp));
    cycles(5);
    expect_rd(A_EVENTS_R, 32'(1 << EV_FORCED), "EVENTS.FORCED", 32'(1 << EV_FORCED));
    tb_check(irq_o === 1'b1, "irq_o with FORCED enabled");
    $display(
        "sync_missing: last sync %0d, timeout %0d, FORCE at %0d, forced switchover %0d (expected %0d)",
        r_last, cur_t, wf, x, x_exp);
    // sync restarts: live SYNC_MISSING clears; an early sync is flagged
    wr(A_CTRL_R, 32'h1);
    start_sync(400);
    wait_fresh_sync();
    expect_rd(A_STATUS_R, 32'h0, "STATUS.SYNC_MISSING clears with a sync", 32'(1 << 16));
    wr(A_EVENTS_R, 32'h7F);
    wait_fresh_sync();
    while (edge_now < sync_samples[$] + 40) @(negedge clk_i);
    u_sync.pulse();
    cycles(10);
    expect_rd(A_EVENTS_R, 32'(1 << EV_SYNC_EARLY), "EVENTS.SYNC_EARLY for a sync before R + H",
              32'h7F);
    // the early sync changes nothing: the next job hands over at R + H of the regular syncs
    command(OP_RESTORE, c, w);
    wait_done(done_e);
    cycles(5);
  endtask

  task automatic expect_cmd(int op, int idx, int result, string what);
    longint w;
    command(op, idx, w);
    cycles(1);
    expect_rd(A_CMDST_R, {12'd0, 4'(idx), 6'd0, 2'(op), 5'd0, 3'(result)}, what);
    if (result != R_ACCEPTED) begin
      expect_rd(A_EVENTS_R, 32'(1 << EV_CMD_ERR), {what, ": CMD_ERR"}, 32'(1 << EV_CMD_ERR));
      wr(A_EVENTS_R, 32'(1 << EV_CMD_ERR));
    end
  endtask

  task automatic test_cmd_error();
    longint w, done_e;
    logic [31:0] st0;
    int c = 2 % NUM_CH;
    int c2 = 3 % NUM_CH;
    start_sync(300);
    wr(A_CTRL_R, 32'h0);  // no dispatch: commands stay queued
    if (NUM_CH < 16) expect_cmd(OP_REPLACE, NUM_CH, R_ERR_INDEX, "REPLACE(NUM_CH)");
    if (NUM_CH < 16) expect_cmd(OP_RESTORE, 15, R_ERR_INDEX, "RESTORE(15)");
    expect_cmd(OP_RETIRE, NUM_SPARE, R_ERR_INDEX, "RETIRE(NUM_SPARE)");
    expect_cmd(OP_RETIRE, 15, R_ERR_INDEX, "RETIRE(15)");
    expect_cmd(OP_REPLACE, c, R_ACCEPTED, "REPLACE accepted");
    expect_cmd(OP_REPLACE, c, R_ERR_QUEUED, "REPLACE of a queued channel");
    expect_cmd(OP_RESTORE, c, R_ERR_QUEUED, "RESTORE of a queued channel");
    expect_cmd(OP_RESTORE, c2, R_ERR_STATE, "RESTORE of an unserved channel");
    expect_cmd(OP_RETIRE, NUM_SPARE - 1, R_ACCEPTED, "RETIRE accepted");
    expect_cmd(OP_RETIRE, NUM_SPARE - 1, R_ERR_QUEUED, "RETIRE queued twice");
    rd(A_CHST0_R, st0);
    tb_check(st0[4*(c%8)+:4] == S_QUEUED, "rejected commands leave the channel QUEUED");
    expect_rd(A_STATUS_R, 32'(1 << (20 + NUM_SPARE - 1)), "STATUS.RETIRE queued", 32'hF << 20);
    // dispatch: the REPLACE runs; commands for its channel are busy
    wr(A_CTRL_R, 32'h1);
    wait_state(M_SETTLE);
    expect_cmd(OP_REPLACE, c, R_ERR_BUSY, "REPLACE of the running job's channel");
    expect_cmd(OP_RESTORE, c, R_ERR_BUSY, "RESTORE of the running job's channel");
    wait_done(done_e);
    cycles(10);
    expect_cmd(OP_REPLACE, c, R_ERR_STATE, "REPLACE of a served channel");
    expect_cmd(OP_RETIRE, NUM_SPARE - 1, R_ERR_STATE, "RETIRE of a retired spare");
    expect_rd(A_POOL_R, 32'h4 << (8 * (NUM_SPARE - 1)), "retired spare",
              32'h4 << (8 * (NUM_SPARE - 1)));
    // a command and a dispatch at one edge: RESTORE queued, then busy
    expect_cmd(OP_RESTORE, c, R_ACCEPTED, "RESTORE accepted");
    wait_done(done_e);
    cycles(5);
    expect_rd(A_CHST0_R + c / 8, 32'h0, "restored channel NORMAL", 32'hF << (4 * (c % 8)));
  endtask

  // Reset asserted in every step of every job kind
  task automatic test_reset_in_step();
    longint w, r, done_e, f;
    int c = 1 % NUM_CH;
    int n_resets = 0;
    for (int kind = K_REPLACE; kind <= K_MOVE; kind++) begin
      if (kind == K_MOVE && NUM_SPARE < 2) begin
        $display("reset_in_step: MOVE needs two spares; not run with NUM_SPARE = %0d", NUM_SPARE);
        continue;
      end
      for (int st = M_IDLE; st <= M_DONE; st++) begin
        do_reset();
        set_timing(rnd_range(10, 30), rnd_range(5, 20), rnd_range(1, 8), rnd_range(8, 60), 30000);
        start_sync(rnd_range(70, 150));
        wait_fresh_sync();
        if (kind != K_REPLACE) begin
          command(OP_REPLACE, c, w);
          wait_done(done_e);
          cycles(3);
        end
        if (st != M_IDLE) begin
          if (kind == K_REPLACE) command(OP_REPLACE, c, w);
          else if (kind == K_RESTORE) command(OP_RESTORE, c, w);
          else pulse_fault(0, 3, f);
          wait_state(st);
          if (st == M_WARMUP || st == M_SETTLE) cycles(rnd_range(0, 3));
        end
        // asserted at this falling edge: the step held now is the one reset
        tb_check(model.sq.seq.state == st && (st == M_IDLE || model.sq.seq.kind == kind), $sformatf(
                 "reset_in_step: in step %0d of kind %0d at the reset", st, kind));
        u_cov.note_reset();
        rst_ni = 1'b0;
        n_resets++;
        repeat (rnd_range(
            1, 6
        )) begin
          @(negedge clk_i);
          tb_check(u_chk.dut_ctl() == m_ctrl_reset(),
                   "every control at its reset value while rst_ni is low");
        end
        rst_ni = 1'b1;
        spare_fault_i = '0;
        repeat (3) @(negedge clk_i);
        cur_w = 64;
        cur_s = 32;
        cur_d = 4;
        cur_h = 128;
        cur_t = 30000;
        // after release: reset state, and a new request served as the model says
        tb_check(u_chk.dut_ctl() == m_ctrl_reset(), "controls at reset after release");
        expect_rd(A_MAP0_R, 32'h0, "map empty after reset");
        expect_rd(A_POOL_R, 32'h0, "pool empty after reset");
        wait_fresh_sync();
        command(OP_REPLACE, (c + 1) % NUM_CH, w);
        wait_done(done_e);
        tb_check(done_e > 0, "a job completes after the reset");
      end
    end
    $display("reset_in_step: %0d resets asserted", n_resets);
  endtask

  task automatic test_done_latency();
    longint r, done_e, lat, w;
    longint lat_min = 1 << 30, lat_max = 0;
    int c = 0;
    int p = 250;
    set_timing(40, 24, 6, 100, 30000);
    start_sync(p);
    wr(A_AUTO_R, 32'hFFFF);
    wr(A_IRQEN_R, 32'(1 << EV_DONE));
    wait_fresh_sync();
    for (int k = 0; k < 40; k++) begin
      longint target_r;
      longint s_next;
      // k = 0: the request just in time for a strobe (shortest); k = 1: one
      // edge late (longest); then random phases
      s_next = sync_samples[$] + 2 * p;
      if (k == 0) target_r = s_next + cur_h - cur_w - cur_s - 3;
      else if (k == 1) target_r = s_next + cur_h - cur_w - cur_s - 2;
      else target_r = edge_now + rnd_range(1, p);
      // raise_req gives r = the edge after next (section 7.5)
      while (edge_now + 3 < target_r) @(negedge clk_i);
      raise_req(c, r);
      wait_done(done_e);
      cycles(3);
      dut_done_edge(r, done_e);
      wr(A_EVENTS_R, 32'(1 << EV_DONE));
      lat = done_e - r;
      if (!latency_in_bound(lat, cur_w, cur_s, cur_d, p))
        tb_error($sformatf(
                 "done latency %0d outside %0d..%0d",
                 lat,
                 cur_w + cur_s + cur_d + DONE_LAT_MIN_C,
                 cur_w + cur_s + cur_d + p + DONE_LAT_C
                 ));
      if (k == 0)
        tb_check(lat == cur_w + cur_s + cur_d + DONE_LAT_MIN_C, $sformatf(
                 "request in time for the strobe: latency %0d, shortest is %0d",
                 lat,
                 cur_w + cur_s + cur_d + DONE_LAT_MIN_C
                 ));
      if (k == 1)
        tb_check(lat == cur_w + cur_s + cur_d + p + DONE_LAT_C, $sformatf(
                 "request one edge late: latency %0d, bound is %0d",
                 lat,
                 cur_w + cur_s + cur_d + p + DONE_LAT_C
                 ));
      if (lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
      lower_req(c);
      command(OP_RESTORE, c, w);
      wait_done(done_e);
      cycles(3);
      wr(A_EVENTS_R, 32'(1 << EV_DONE));
      cycles(rnd_range(1, 30));
    end
    // the same bound from a command: one more edge
    command(OP_REPLACE, c, w);
    wait_done(done_e);
    cycles(3);
    dut_done_edge(w, done_e);
    tb_check(latency_in_bound(done_e - w - 1, cur_w, cur_s, cur_d, p), "command done latency");
    $display("done_latency: W %0d S %0d D %0d P %0d: latency min %0d max %0d, bound %0d..%0d",
             cur_w, cur_s, cur_d, p, lat_min, lat_max, cur_w + cur_s + cur_d + DONE_LAT_MIN_C,
             cur_w + cur_s + cur_d + p + DONE_LAT_C);
  endtask

  // Random requests, faults, commands, timing, sync gaps and resets
  int fault_left[4];
  always @(negedge clk_i) begin
    for (int s = 0; s < NUM_SPARE; s++) begin
      if (fault_left[s] > 0) begin
        fault_left[s]--;
        if (fault_left[s] == 0) spare_fault_i[s] = 1'b0;
      end
    end
  end

  task automatic test_random_ops();
    int n_cycles = 300000;
    logic [31:0] data;
    longint w;
    void'($value$plusargs("cycles=%d", n_cycles));
    watchdog_limit = n_cycles + 400000;
    for (int s = 0; s < 4; s++) fault_left[s] = 0;
    set_timing(rnd_range(1, 80), rnd_range(1, 60), rnd_range(1, 10), rnd_range(8, 200), rnd_range(
               300, 3000));
    start_sync(rnd_range(150, 600));
    wr(A_AUTO_R, 32'($urandom));
    wr(A_IRQEN_R, 32'($urandom));
    while (edge_now < n_cycles) begin
      int pick = rnd_range(0, 99);
      if (pick < 18) begin
        int c = rnd_range(0, NUM_CH - 1);
        @(negedge clk_i);
        tb_spare_req[c] = ~tb_spare_req[c];
      end else if (pick < 36) begin
        int op = rnd_chance(8) ? OP_RETIRE : rnd_range(OP_REPLACE, OP_RESTORE);
        int idx = op == OP_RETIRE ? (rnd_chance(
            80
        ) ? rnd_range(
            0, NUM_SPARE - 1
        ) : rnd_range(
            0, 15
        )) : (rnd_chance(
            90
        ) ? rnd_range(
            0, NUM_CH - 1
        ) : rnd_range(
            0, 15
        ));
        command(op, idx, w);
      end else if (pick < 40) begin
        int s = rnd_range(0, NUM_SPARE - 1);
        @(negedge clk_i);
        if (fault_left[s] == 0) begin
          spare_fault_i[s] = 1'b1;
          fault_left[s] = rnd_range(1, 60);
        end
      end else if (pick < 48) begin
        wr(A_FAULT_R, 32'($urandom), 4'($urandom));
      end else if (pick < 52) begin
        wr(A_EVENTS_R, 32'($urandom), 4'($urandom));
      end else if (pick < 55) begin
        wr(A_AUTO_R, 32'($urandom), 4'($urandom));
      end else if (pick < 57) begin
        wr(A_IRQEN_R, 32'($urandom));
      end else if (pick < 62) begin
        int idx = rnd_range(0, 4);
        int value;
        case (idx)
          T_HOFS: value = rnd_range(0, 200);
          T_TIMEOUT: value = rnd_range(300, 3000);
          T_DEADTIME: value = rnd_range(0, 12);
          default: value = rnd_chance(10) ? 0 : rnd_range(1, 100);
        endcase
        wr(A_WARMUP_R + idx, 32'(value), rnd_chance(90) ? 4'hF : 4'($urandom));
      end else if (pick < 65) begin
        logic [31:0] ctrl = rnd_chance(85) ? 32'h1 : 32'h0;
        if (rnd_chance(40)) ctrl |= 32'h2;
        wr(A_CTRL_R, ctrl);
      end else if (pick < 68) begin
        // sync: new period, a gap beyond the timeout, or an early pulse
        int what = rnd_range(0, 2);
        if (what == 0) start_sync(rnd_range(150, 600), rnd_range(0, 100));
        else if (what == 1) begin
          u_sync.stop();
          cycles(rnd_range(100, 5000));
          start_sync(rnd_range(150, 600));
        end else if (!sync_i) u_sync.pulse();
      end else if (pick < 69) begin
        if (rnd_chance(30)) begin
          do_reset(rnd_range(1, 5));
          wr(A_AUTO_R, 32'($urandom));
          wr(A_IRQEN_R, 32'($urandom));
        end
      end else if (pick < 80) begin
        rd(rnd_range(0, 'h18), data);
      end else begin
        cycles(rnd_range(1, 200));
      end
    end
    $display(
        "random_ops: %0d cycles; jobs done REPLACE %0d RESTORE %0d MOVE %0d; aborts %0d; ranks %0d %0d %0d %0d %0d %0d; forced %0d",
        edge_now, model.n_done[1], model.n_done[2], model.n_done[3],
        model.n_abort[1] + model.n_abort[3], model.n_rank[1], model.n_rank[2], model.n_rank[3],
        model.n_rank[4], model.n_rank[5], model.n_rank[6], model.n_forced);
    $display(
        "random_ops: command results accepted %0d index %0d busy %0d queued %0d state %0d; early syncs %0d; free references %0d",
        model.n_cmd_result[1], model.n_cmd_result[2], model.n_cmd_result[3], model.n_cmd_result[4],
        model.n_cmd_result[5], model.sp.n_early, model.sp.n_free_refs);
    tb_check(model.n_done[1] > 10 && model.n_done[2] > 2, "random_ops ran jobs");
  endtask

  // A real oxbow_monitor and its C plant: offset drift on channel 0 walks the
  // trim to TRIM_LIMIT; spare_req_o rises; the controller hands channel 0 over
  localparam real MON_OFS0_UV = 155.0;
  localparam real MON_DRIFT_UV = 40.0;
  localparam int MON_TRIM_LIMIT = 40;
  localparam int MON_PERIOD = 22000;
  task automatic test_with_monitor();
    longint rise_e, r, x, x_exp, done_e;
    int frame_exp, frame_got;
    real lsb;
    longint sync_before;
    watchdog_limit = 12 * MON_PERIOD;
    if (oxm_model_configure(
            MON_CH,
            MON_DAC_BITS,
            MON_SETTLE_CYC,
            MON_SM_SETTINGS,
            MON_TDC_TAPS,
            MON_SYNC_OFS,
            MON_FIFO_DEPTH,
            1
        ) != 0)
      tb_error("oxbow_monitor plant model refused the configuration");
    oxm_plant_reset(7);
    oxm_plant_set_noise(0.0);
    oxm_plant_set_offset(0, MON_OFS0_UV);
    oxm_plant_set_drift(0, MON_DRIFT_UV);
    lsb = oxm_plant_lsb_uv();
    // frame n (1 = first sync) sees offset + n drift: code ceil(x) - 1 in setting 0
    frame_exp = 0;
    for (int n = 1; n < 50 && frame_exp == 0; n++)
      if ($ceil((MON_OFS0_UV + n * MON_DRIFT_UV) / lsb) - 1 >= MON_TRIM_LIMIT) frame_exp = n;
    use_monitor = 1'b1;
    @(negedge clk_i);
    mon_rst_n = 1'b1;
    cycles(5);
    u_mbus.write('h06, 32'h0000_0001);  // CH_EN: offset of channel 0 only, no delay
    u_mbus.write('h07, 32'h0000_0001);  // RECAL_EN channel 0
    u_mbus.write('h08, 32'(MON_TRIM_LIMIT));
    wr(A_AUTO_R, 32'h1);
    start_sync(MON_PERIOD, 20);
    // one frame of drift at each sync, before the frame's slot 0
    fork
      forever begin
        @(posedge sync_i);
        oxm_plant_frame();
      end
    join_none
    while (mon_spare_req[0] !== 1'b1 && edge_now < 11 * MON_PERIOD) @(negedge clk_i);
    rise_e = edge_now;  // flop changed at the last rising edge
    frame_got = 0;
    foreach (sync_samples[k]) if (sync_samples[k] <= rise_e) frame_got = k + 1;
    tb_check(frame_got == frame_exp, $sformatf(
             "spare_req_o rose in frame %0d, the plant gives frame %0d", frame_got, frame_exp));
    tb_check(rise_e == sync_samples[frame_got-1] + MON_SYNC_OFS + MON_C_PUSH_OFS, $sformatf(
             "spare_req_o rose at frame time %0d, the monitor spec gives SYNC_OFS + C_PUSH_OFS = %0d",
             rise_e - sync_samples[frame_got-1],
             MON_SYNC_OFS + MON_C_PUSH_OFS
             ));
    // the input register samples the level at the next edge and the queue
    // enqueues it one edge later (section 7.5, r: an auto request whose pin
    // the input register sampled at r - 1)
    r = rise_e + 2;
    wait_done(done_e, 3 * MON_PERIOD);
    cycles(5);
    x = u_chk.change_edge("pri_out_iso", 0, 1, r);
    x_exp = expected_switchover(r + 1, cur_w, cur_s, cur_h);
    tb_check(x == x_exp && x > 0, $sformatf(
             "switchover of channel 0 at %0d, expected R + H = %0d", x, x_exp));
    void'(check_job_edges(
        K_REPLACE, 0, 0, 0, r + 1, cur_w, cur_s, cur_d, cur_h, "with_monitor replace"
    ));
    expect_rd(A_CHST0_R, nibble_at(0, S_SPARED), "channel 0 SPARED", 32'hF);
    $display(
        "with_monitor: spare_req_o rose at edge %0d (frame %0d, expected frame %0d); switchover at %0d = sync %0d + H %0d",
        rise_e, frame_got, frame_exp, x, x - cur_h, cur_h);
    use_monitor = 1'b0;
  endtask

  // Order of service: a command and auto requests at one edge, duplicates
  task automatic test_queue_order();
    longint w, done_e;
    int order_exp[$];
    int order_got[$];
    int chans[4];
    chans = '{7 % NUM_CH, 2 % NUM_CH, 9 % NUM_CH, 5 % NUM_CH};
    start_sync(300);
    wr(A_CTRL_R, 32'h0);  // hold dispatch: everything stays queued
    wr(A_AUTO_R, 32'hFFFF);
    // REPLACE(5) written at w is decided at w + 1; the requests, high before
    // edge w, are seen by the queue from w + 1 too (section 4: "A request high
    // before edge n is seen by the queue from edge n + 1")
    @(negedge clk_i);
    u_bus.address_o = 6'(A_CMD_R);
    u_bus.writedata_o = 32'((chans[3] << 8) | OP_REPLACE);
    u_bus.byteenable_o = 4'h3;
    u_bus.write_o = 1'b1;
    for (int k = 0; k < 3; k++) tb_spare_req[chans[k]] = 1'b1;
    @(negedge clk_i);
    w = edge_now;
    u_bus.write_o = 1'b0;
    u_bus.byteenable_o = 4'h0;
    cycles(8);
    for (int k = 0; k < 4; k++)
      expect_rd(A_CHST0_R + chans[k] / 8, nibble_at(chans[k], S_QUEUED), "queued",
                32'hF << (4 * (chans[k] % 8)));
    expect_cmd(OP_REPLACE, chans[1], R_ERR_QUEUED, "duplicate REPLACE of a queued channel");
    tb_check(model.q.fifo_op.size() == 4, "four entries, no duplicate");
    // expected service order: the command, then channels 2, 7, 9 by index
    order_exp = '{chans[3], chans[1], chans[0], chans[2]};
    wr(A_CTRL_R, 32'h1);
    for (int k = 0; k < 4; k++) begin
      if (k >= NUM_SPARE) begin
        // free the spare of the channel served longest ago
        lower_req(order_exp[k-NUM_SPARE]);
        command(OP_RESTORE, order_exp[k-NUM_SPARE], w);
        wait_done(done_e);
      end
      wait_done(done_e);
    end
    cycles(5);
    foreach (u_chk.changes[k])
      if (u_chk.changes[k].sig == "pri_out_iso" && u_chk.changes[k].val == 1)
        order_got.push_back(u_chk.changes[k].idx);
    tb_check(order_got == order_exp, $sformatf(
             "service order %p, enqueue order gives %p", order_got, order_exp));
    $display("queue_order: service order %p (expected %p)", order_got, order_exp);
  endtask

  // RETIRE of a free spare and of a serving one
  task automatic test_retire();
    longint w, done_e;
    int c0 = 1 % NUM_CH, c1 = 3 % NUM_CH;
    if (NUM_SPARE < 2) begin
      $display("retire: needs two spares; run with NUM_SPARE = %0d", NUM_SPARE);
    end
    start_sync(300);
    // a serving spare retired with another free: the channel moves off it
    command(OP_REPLACE, c0, w);
    wait_done(done_e);
    expect_cmd(OP_RETIRE, 0, R_ACCEPTED, "RETIRE of the serving spare");
    cycles(3);
    expect_rd(A_POOL_R, 32'h4, "spare 0 retired", 32'h4);
    if (NUM_SPARE >= 2) begin
      wait_done(done_e);
      cycles(3);
      expect_rd(A_MAP0_R + c0 / 8, nibble_at(c0, 4'b1001), "moved to spare 1",
                32'hF << (4 * (c0 % 8)));
      expect_rd(A_POOL_R, 32'h4 | ((32'h1 | (32'(c0) << 4)) << 8),
                "spare 0 retired and free, spare 1 serving", 32'hFFFF);
    end else begin
      cycles(3);
      expect_rd(A_CHST0_R + c0 / 8, nibble_at(c0, S_SPARED_FAULTY), "served by a retired spare",
                32'hF << (4 * (c0 % 8)));
    end
    // the retired spare is never allocated again
    command(OP_REPLACE, c1, w);
    cycles(2000);
    expect_rd(A_CHST0_R + c1 / 8, nibble_at(c1, NUM_SPARE > 2 ? S_SPARED : S_NO_SPARE),
              "request with only the retired spare free", 32'hF << (4 * (c1 % 8)));
    tb_check(!model.pool.serving[0] && (u_chk.change_edge("sp_pwr_en", 0, 1, w) < 0),
             "retired spare 0 never powered again");
    expect_cmd(OP_RETIRE, 0, R_ERR_STATE, "RETIRE of a retired spare");
    // FAULT clear does not return a retired spare
    wr(A_FAULT_R, 32'hF);
    cycles(200);
    tb_check(u_chk.change_edge("sp_pwr_en", 0, 1, w) < 0,
             "retired spare stays out after a FAULT clear");
  endtask

  // Timing writes during a job act from the next idle edge only
  task automatic test_shadow_timing();
    longint w, done_e, x;
    int c = 4 % NUM_CH;
    int w_old, s_old, d_old, h_old;
    start_sync(320);
    set_timing(150, 30, 3, 100, 30000);
    wait_fresh_sync();
    w_old = cur_w;
    s_old = cur_s;
    d_old = cur_d;
    h_old = cur_h;
    command(OP_REPLACE, c, w);
    cycles(20);
    // during WARMUP: new values in the shadow, read back at once
    set_timing(20, 12, 9, 60, 30000);
    expect_rd(A_WARMUP_R, 32'd20, "WARMUP shadow written during a job");
    expect_rd(A_HOFS_R, 32'd60, "HANDOVER_OFS shadow written during a job");
    wait_done(done_e);
    cycles(3);
    x = check_job_edges(K_REPLACE, c, 0, 0, w + 2, w_old, s_old, d_old, h_old,
                        "job running while written");
    tb_check(done_e == x, "job keeps the values active at its dispatch");
    // the next job: new W, S, D; the new H for references after the idle edge
    wait_fresh_sync();
    command(OP_RESTORE, c, w);
    wait_done(done_e);
    cycles(3);
    x = check_job_edges(K_RESTORE, c, 0, 0, w + 2, cur_w, cur_s, cur_d, cur_h,
                        "job after the write");
    tb_check(done_e == x, "next job uses the new values");
    $display("shadow_timing: first job W %0d S %0d D %0d H %0d, second W %0d S %0d D %0d H %0d",
             w_old, s_old, d_old, h_old, cur_w, cur_s, cur_d, cur_h);
  endtask

  // ---------------------------------------------------------------------------
  // req_tear: spare_req_i cleared between two clk_i edges, as oxbow_monitor's
  // own asynchronous reset clears its spare_req_o at any point of a cycle
  // (section 4). The queue's spare_req_i port is watched by the bound
  // oxbow_edge_change_chk (oxs_tb_binds.sv); here the queue's per-channel
  // state and candidates are compared with the model at every falling edge,
  // and after every tear the channel must get its spare.
  // ---------------------------------------------------------------------------
  localparam int CLK_PERIOD_PS = 2 * CLK_HALF / 1ps;
  bit tear_cmp_on = 1'b0;
  int tear_cmp_n = 0;

  // Queue unit ports of section 5 (ch_state, head_valid, wait_valid/wait_ch)
  // against the model after every edge; all are logic of flops only. The
  // flat gate-level netlist has no unit instances (OXBOW_GL_NETLIST, set by
  // tests/oxbow_spare/gl/build.args), so there req_tear is not run.
`ifndef OXBOW_GL_NETLIST
  always @(negedge clk_i) begin
    if (tear_cmp_on && rst_ni === 1'b1 && model.internal_rst_n) begin
      tear_cmp_n++;
      for (int c = 0; c < NUM_CH; c++)
      if (int'(u_dut.u_request_queue.ch_state_o[c]) != model.q.ch_state[c])
        tb_error($sformatf(
                 "req_tear: queue ch_state[%0d] = %0d after edge %0d, model %0d",
                 c,
                 int'(u_dut.u_request_queue.ch_state_o[c]),
                 edge_now,
                 model.q.ch_state[c]
                 ));
      if ((u_dut.u_request_queue.head_valid_o === 1'b1) != model.q.head_valid)
        tb_error($sformatf(
                 "req_tear: queue head_valid %0b after edge %0d, model %0b",
                 u_dut.u_request_queue.head_valid_o,
                 edge_now,
                 model.q.head_valid
                 ));
      if ((u_dut.u_request_queue.wait_valid_o === 1'b1) != model.q.wait_valid ||
          (model.q.wait_valid && int'(u_dut.u_request_queue.wait_ch_o) != model.q.wait_ch))
        tb_error($sformatf(
                 "req_tear: queue wait set after edge %0d differs from the model", edge_now));
      // Section 9.1: a channel has at most one entry or wait bit; QUEUED
      // (9.4) means its REPLACE is in the FIFO
      for (int c = 0; c < NUM_CH; c++) begin
        int n_entries;
        n_entries = 0;
        foreach (model.q.fifo_idx[k])
        if (model.q.fifo_op[k] != OP_RETIRE && model.q.fifo_idx[k] == c) n_entries++;
        if (n_entries + int'(model.q.wait_b[c]) > 1 ||
            (model.q.ch_state[c] == S_QUEUED && n_entries != 1))
          tb_error($sformatf(
                   "req_tear: channel %0d has %0d entries and wait bit %0b",
                   c,
                   n_entries,
                   model.q.wait_b[c]
                   ));
      end
    end
  end
`endif

  task automatic wait_ch_state(int c, int st, int limit, string what);
    int n = 0;
    while (model.q.ch_state[c] != st) begin
      @(negedge clk_i);
      if (++n > limit) begin
        tb_error($sformatf(
                 "%s: channel %0d in state %0d, not %0d, after %0d cycles",
                 what,
                 c,
                 model.q.ch_state[c],
                 st,
                 limit
                 ));
        return;
      end
    end
  endtask

  // Every served channel back to its primary, pins low
  task automatic tear_cleanup(int limit, string what);
    longint w;
    for (int c = 0; c < NUM_CH; c++) begin
      if (model.q.ch_state[c] == S_NORMAL) continue;
      wait_ch_state(c, S_SPARED, limit, {what, " (before the restore)"});
      command(OP_RESTORE, c, w);
      wait_ch_state(c, S_NORMAL, limit, {what, " (restore)"});
    end
    expect_rd(A_CHST0_R, 32'h0, {what, ": CH_STATE0 all NORMAL"});
    if (NUM_CH > 8) expect_rd(A_CHST0_R + 1, 32'h0, {what, ": CH_STATE1 all NORMAL"});
  endtask

  // One tear of the bench-driven pin of channel c: rise at an edge e0 (as a
  // flop of oxbow_monitor), fall fall_ps after it; then the request comes
  // back (by_cmd = 0: the pin rises again at an edge and stays high) or the
  // host writes REPLACE(c) (by_cmd = 1).
  task automatic tear_trial(int c, int c2, int fall_ps, bit by_cmd, int limit);
    realtime t0;
    longint e0, w;
    bit seen;
    int lead;
    logic [31:0] st;
    string what = $sformatf(
        "req_tear ch %0d fall %0d ps after the rise%s",
        c,
        fall_ps,
        by_cmd ? ", REPLACE command" : ", request again"
    );
    wr(A_AUTO_R, 32'(1 << c) | (c2 >= 0 ? 32'(1 << c2) : 32'h0));
    cycles(rnd_range(1, 7));
    @(posedge clk_i);
    tb_spare_req[c] <= 1'b1;
    if (c2 >= 0) tb_spare_req[c2] <= 1'b1;
    t0 = $realtime;
    #(fall_ps * 1ps);
    tb_spare_req[c] = 1'b0;
    tb_check($realtime - t0 == real'(fall_ps) * 1ps, $sformatf(
             "%s: pin fell %0t after the rise", what, $realtime - t0));
    // edge_now is stable here: the fall is never at an edge
    e0   = edge_now - fall_ps / CLK_PERIOD_PS;
    // Section 4: the input register samples the pin at e0 + 1; the request
    // counts iff it was still high then, and is enqueued at e0 + 2 (7.5)
    seen = fall_ps > CLK_PERIOD_PS;
    while (edge_now < e0 + 2) @(negedge clk_i);
    if (edge_now == e0 + 2) begin
      // after the enqueue edge, before the dispatch edge r + 1 (7.5)
      lead = c2 >= 0 && c2 < c ? 1 : 0;  // the lower channel is written first (9.1)
      if (lead == 0)
        tb_check(model.q.ch_state[c] == (seen ? S_QUEUED : S_NORMAL), $sformatf(
                 "%s: state %0d after edge e0 + 2, section 4 gives %0s",
                 what,
                 model.q.ch_state[c],
                 seen ? "QUEUED" : "NORMAL"
                 ));
    end else tb_error({what, ": bench missed edge e0 + 2"});
    cycles(rnd_range(1, 3 * cur_p));
    if (by_cmd) begin
      bit had_entry;
      command(OP_REPLACE, c, w);
      // decided at w + 1 with the state held before it (9.2)
      had_entry = model.q.repl_q[c] || model.q.rest_q[c] || model.q.wait_b[c];
      cycles(1);
      rd(A_CMDST_R, st);
      if (st[2:0] == 3'(R_ERR_QUEUED) && !had_entry)
        tb_error({what, ": REPLACE refused with ERR_QUEUED for a channel without an entry"});
      if (!seen)
        tb_check(
            st[2:0] == 3'(R_ACCEPTED), $sformatf(
            "%s: REPLACE of a request never seen: result %0d, 9.2 gives ACCEPTED", what, st[2:0]));
      wr(A_EVENTS_R, 32'h7F);
    end else begin
      @(posedge clk_i);
      tb_spare_req[c] <= 1'b1;
    end
    wait_ch_state(c, S_SPARED, limit, {what, ": channel never got its spare"});
    expect_rd(A_CHST0_R + c / 8, nibble_at(c, S_SPARED), {what, ": CH_STATE SPARED"},
              32'hF << (4 * (c % 8)));
    @(posedge clk_i);
    tb_spare_req <= '0;
    tear_cleanup(limit, what);
    wr(A_EVENTS_R, 32'h7F);
  endtask

  // Returns in the time step in which spare_req_o[c] rises (its flop's
  // edge), or after limit cycles
  task automatic wait_mon_req(int c, int limit);
    longint last_e = edge_now + limit;
    while (mon_spare_req[c] !== 1'b1 && edge_now < last_e) @(mon_spare_req or posedge clk_i);
  endtask

  // One tear by a reset of the real oxbow_monitor alone: spare_req_o[c] rises
  // at a trim update; rst_ni of the monitor falls phase_ps after that edge
  // and rises again at another phase; the monitor is configured again, its
  // request comes back in a later frame and channel c must get its spare.
  task automatic tear_monitor_trial(int c, int phase_ps, int limit);
    realtime t0;
    longint e0;
    int low_ps;
    bit seen;
    string what = $sformatf("req_tear monitor ch %0d reset %0d ps after the rise", c, phase_ps);
    wr(A_AUTO_R, 32'(1 << c));
    u_mbus.write('h06, 32'(1 << c));  // CH_EN: offset measurement of channel c only
    u_mbus.write('h07, 32'(1 << c));  // RECAL_EN channel c
    u_mbus.write('h08, 32'd10);  // TRIM_LIMIT under the plant's offset code
    wait_mon_req(c, 4 * MON_PERIOD);
    if (mon_spare_req[c] !== 1'b1) begin
      tb_error({what, ": spare_req_o never rose"});
      return;
    end
    t0 = $realtime;
    #(phase_ps * 1ps);
    tb_check(mon_spare_req[c] === 1'b1, {what, ": spare_req_o fell before the reset"});
    mon_rst_n = 1'b0;
    tb_check($realtime - t0 == real'(phase_ps) * 1ps, $sformatf(
             "%s: reset fell %0t after the rise", what, $realtime - t0));
    e0   = edge_now - phase_ps / CLK_PERIOD_PS;
    // Section 4: counted iff the input register sampled it high at e0 + 1
    seen = phase_ps > CLK_PERIOD_PS;
    #1ps;
    tb_check(mon_spare_req[c] === 1'b0, {what, ": monitor reset did not clear spare_req_o at once"
             });
    while (edge_now < e0 + 2) @(negedge clk_i);
    if (edge_now == e0 + 2)
      tb_check(model.q.ch_state[c] == (seen ? S_QUEUED : S_NORMAL), $sformatf(
               "%s: state %0d after edge e0 + 2, section 4 gives %0s",
               what,
               model.q.ch_state[c],
               seen ? "QUEUED" : "NORMAL"
               ));
    else tb_error({what, ": bench missed edge e0 + 2"});
    // released at another phase (never at an edge: the falling edge is now)
    low_ps = rnd_range(1, 2 * CLK_PERIOD_PS - 1);
    if (low_ps == CLK_PERIOD_PS / 2 || low_ps == 3 * CLK_PERIOD_PS / 2) low_ps++;
    #(low_ps * 1ps);
    mon_rst_n = 1'b1;
    cycles(5);
    // the monitor's registers are at reset: configure it again (shadowed,
    // taken at its next frame start)
    u_mbus.write('h06, 32'(1 << c));
    u_mbus.write('h07, 32'(1 << c));
    u_mbus.write('h08, 32'd10);
    wait_mon_req(c, 4 * MON_PERIOD);
    if (mon_spare_req[c] !== 1'b1) tb_error({what, ": the request never came back"});
    // no trim update from the next frame on (RECAL_EN is shadowed), so the
    // request stays cleared once the host clears it
    u_mbus.write('h07, 32'h0);
    wait_ch_state(c, S_SPARED, limit, {what, ": channel never got its spare"});
    expect_rd(A_CHST0_R + c / 8, nibble_at(c, S_SPARED), {what, ": CH_STATE SPARED"},
              32'hF << (4 * (c % 8)));
    // request cleared by the host (W1C at the write edge), channel restored
    u_mbus.write('h11, 32'(1 << c));
    cycles(2);
    tb_check(mon_spare_req[c] === 1'b0, {what, ": SPARE clear"});
    tear_cleanup(limit, what);
    $display("%s: request %0s by the input register at edge %0d", what,
             seen ? "sampled high" : "not sampled", e0 + 1);
  endtask

  task automatic test_req_tear();
`ifdef OXBOW_GL_NETLIST
    tb_error(
        "req_tear: reads the request queue unit's ports, which the flat netlist does not have");
`else
    int phases[$];
    int n_mon = 4;
    int n_trials = 0;
    int lim;
    void'($value$plusargs("tear_mon_trials=%d", n_mon));
    watchdog_limit = 200_000 + longint'(n_mon) * 8 * MON_PERIOD;
    // last nanosecond before the input register's edge e0 + 1 and before the
    // enqueue edge e0 + 2, then a sweep over both cycles, then random phases
    phases = '{
        19_000,
        19_500,
        19_900,
        19_990,
        19_999,
        39_000,
        39_500,
        39_900,
        39_999,
        1,
        1_000,
        2_500,
        5_000,
        7_500,
        10_000,
        12_500,
        15_000,
        17_500,
        20_001,
        21_000,
        22_500,
        25_000,
        27_500,
        30_000,
        32_500,
        35_000,
        37_500
    };
    repeat (8) begin
      int p = rnd_range(1, 2 * CLK_PERIOD_PS - 1);
      if (p == CLK_PERIOD_PS) p++;
      phases.push_back(p);
    end
    set_timing(2, 2, 1, 8, 30000);
    start_sync(40);
    wait_fresh_sync();
    lim = 20 * cur_p + 200;
    tear_cmp_on = 1'b1;
    foreach (phases[k]) begin
      int c = rnd_range(0, NUM_CH - 1);
      int c2 = -1;
      // a second request at the same edge, untorn, on some trials (9.1 tie-break)
      if (NUM_CH > 1 && NUM_SPARE > 1 && k % 3 == 2) c2 = (c + rnd_range(1, NUM_CH - 1)) % NUM_CH;
      tear_trial(c, c2, phases[k], k % 2 == 1, lim);
      n_trials++;
    end
    $display("req_tear: %0d tears of the bench-driven pin", n_trials);
    // The same with a real oxbow_monitor reset alone
    if (n_mon > 0) begin
      if (oxm_model_configure(
              MON_CH,
              MON_DAC_BITS,
              MON_SETTLE_CYC,
              MON_SM_SETTINGS,
              MON_TDC_TAPS,
              MON_SYNC_OFS,
              MON_FIFO_DEPTH,
              1
          ) != 0)
        tb_error("oxbow_monitor plant model refused the configuration");
      oxm_plant_reset(11);
      oxm_plant_set_noise(0.0);
      for (int c = 0; c < NUM_CH; c++) oxm_plant_set_offset(c, 300.0);
      u_sync.stop();
      cycles(50);
      set_timing(64, 32, 4, 128, 30000);
      use_monitor = 1'b1;
      @(negedge clk_i);
      mon_rst_n = 1'b1;
      cycles(5);
      start_sync(MON_PERIOD, 20);
      lim = 3 * MON_PERIOD;
      for (int k = 0; k < n_mon; k++) begin
        int c = rnd_range(0, NUM_CH - 1);
        int ph;
        // last ns before the input register's edge, last ns before the
        // enqueue edge, then random phases over both cycles
        if (k == 0) ph = CLK_PERIOD_PS - rnd_range(1, 999);
        else if (k == 1) ph = 2 * CLK_PERIOD_PS - rnd_range(1, 999);
        else begin
          ph = rnd_range(1, 2 * CLK_PERIOD_PS - 1);
          if (ph == CLK_PERIOD_PS) ph++;
        end
        tear_monitor_trial(c, ph, lim);
      end
      use_monitor = 1'b0;
    end
    tear_cmp_on = 1'b0;
    tb_check(tear_cmp_n > 0, "req_tear: queue compared with the model at no edge");
    tb_check(u_dut.u_request_queue.u_req_edge_chk.checked_changes > 0,
             "req_tear: the edge-change check saw no change of the queue's spare_req_i");
    $display(
        "req_tear: queue compared with the model after %0d edges; edge-change check: %0d changes of the queue's spare_req_i, %0d between edges",
        tear_cmp_n, u_dut.u_request_queue.u_req_edge_chk.checked_changes,
        u_dut.u_request_queue.u_req_edge_chk.bad_changes);
`endif
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    rst_ni = 1'b1;
    mon_rst_n = 1'b1;
    use_monitor = 1'b0;
    tb_spare_req = '0;
    spare_fault_i = '0;
    mon_comp = 1'b0;
    mon_dm_code = '0;
    #1;
    rst_ni = 1'b0;
    mon_rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "replace_basic";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_top: test %s, NUM_CH %0d, NUM_SPARE %0d", test_name, NUM_CH, NUM_SPARE);
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (3) @(negedge clk_i);
    case (test_name)
      "csr": test_csr();
      "replace_basic": test_replace_basic();
      "restore_basic": test_restore_basic();
      "handover_soak": test_handover_soak();
      "no_spare": test_no_spare();
      "spare_fault": test_spare_fault();
      "sync_missing": test_sync_missing();
      "cmd_error": test_cmd_error();
      "reset_in_step": test_reset_in_step();
      "random_ops": test_random_ops();
      "done_latency": test_done_latency();
      "with_monitor": test_with_monitor();
      "queue_order": test_queue_order();
      "retire": test_retire();
      "shadow_timing": test_shadow_timing();
      "req_tear": test_req_tear();
      default: tb_error($sformatf("unknown test %s", test_name));
    endcase
    cycles(20);
    u_cov.report();
    foreach (rules.msgs[k]) if (k < ERROR_PRINT_MAX) $display("%%Error-RULE %s", rules.msgs[k]);
    $display("tb_top: %0d edges, %0d bench errors, %0d output mismatches, %0d rule violations",
             edge_now, n_errors - u_chk.n_mismatch, u_chk.n_mismatch, rules.n_errors);
    if (n_errors == 0 && rules.n_errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s", test_name);
    $finish;
  end
endmodule
