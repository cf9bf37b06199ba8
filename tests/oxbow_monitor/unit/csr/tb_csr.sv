// tb_csr: unit testbench of oxbow_csr. An Avalon-MM driver, a register model
// written from the register map, shadow transfers, events, interrupt and trim
// preload, checked every cycle; directed sequences then seeded random traffic
// with a reset in operation. Prints TEST PASSED only with zero errors.
module tb_csr #(
    parameter int unsigned NUM_CH = 16,
    parameter int unsigned DAC_BITS = 10,
    parameter int unsigned SETTLE_CYC = 16,
    parameter int unsigned SM_SETTINGS = 4,
    parameter int unsigned TDC_TAPS = 8,
    parameter int unsigned SYNC_OFS = 256,
    parameter int unsigned FIFO_DEPTH = 32
);
  import oxbow_monitor_pkg::*;
  import oxbow_unit_tb_pkg::*;

  // Derived figures of the specification (section 2, reset values of 9.3)
  localparam int unsigned SLOT_CYC = spec_slot_cyc(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned FRAME_CYC = spec_frame_cyc(NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned DM_TIMEOUT_MAX = spec_dm_timeout_max(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned TRIM_W = DAC_BITS + 1;  // trim {S, magnitude}
  localparam int unsigned PERIOD_W = SPEC_PERIOD_W;
  localparam int unsigned TIMEOUT_W = SPEC_TIMEOUT_W;
  localparam int unsigned DROP_CNT_W = 16;  // DROP_CNT 15:0

  // Register map of the specification (section 9.3): word addresses, STATUS bits
  localparam int unsigned CSR_AW = 6;
  localparam logic [CSR_AW-1:0] A_ID = 6'h00;
  localparam logic [CSR_AW-1:0] A_PARAM0 = 6'h01;
  localparam logic [CSR_AW-1:0] A_PARAM1 = 6'h02;
  localparam logic [CSR_AW-1:0] A_PARAM2 = 6'h03;
  localparam logic [CSR_AW-1:0] A_CTRL = 6'h04;
  localparam logic [CSR_AW-1:0] A_FRAME_PERIOD = 6'h05;
  localparam logic [CSR_AW-1:0] A_CH_EN = 6'h06;
  localparam logic [CSR_AW-1:0] A_RECAL_EN = 6'h07;
  localparam logic [CSR_AW-1:0] A_TRIM_LIMIT = 6'h08;
  localparam logic [CSR_AW-1:0] A_DM_TIMEOUT = 6'h09;
  localparam logic [CSR_AW-1:0] A_FLOOR_CODE = 6'h0A;
  localparam logic [CSR_AW-1:0] A_SM_TABLE = 6'h0B;
  localparam logic [CSR_AW-1:0] A_STATUS = 6'h0C;
  localparam logic [CSR_AW-1:0] A_IRQ_EN = 6'h0D;
  localparam logic [CSR_AW-1:0] A_LIVE = 6'h0E;
  localparam logic [CSR_AW-1:0] A_FRAME_NUM = 6'h0F;
  localparam logic [CSR_AW-1:0] A_DROP_CNT = 6'h10;
  localparam logic [CSR_AW-1:0] A_SPARE = 6'h11;
  localparam logic [CSR_AW-1:0] A_PARAM3 = 6'h12;  // release 1.0: FRAME_CYC 23:0
  localparam logic [CSR_AW-1:0] A_TRIM0 = 6'h20;  // TRIM[k] at A_TRIM0 + k
  localparam int unsigned ST_SYNC_EARLY = 0;
  localparam int unsigned ST_SYNC_MISSING = 1;
  localparam int unsigned ST_DROP = 2;
  localparam int unsigned ST_ERROR = 3;
  localparam int unsigned ST_SPARE = 4;
  localparam int unsigned ST_W = 5;
  // PARAM2 and PARAM3: FRAME_CYC moved from PARAM2 31:16 (modulo 2^16) to
  // PARAM3 23:0 in release 1.0
  localparam logic [31:0] PARAM2_VALUE = {16'd0, 16'(SLOT_CYC)};
  localparam logic [31:0] PARAM3_VALUE = {8'd0, 24'(FRAME_CYC)};

  localparam int unsigned RANDOM_CYCLES = 200_000;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned MAX_PRINTS = 20;
  localparam int unsigned NUM_COVER = 14;
  localparam time CLK_HALF = 10ns;
  localparam time SETTLE = 1ns;  // inputs settle before the checks
  localparam logic [31:0] ID_VALUE = 32'h4F58_0101;  // ID register of the specification

  // Writable bits of the shadowed and read-write registers
  localparam logic [31:0] MASK_CH = 32'((64'(1) << NUM_CH) - 1);
  localparam logic [31:0] MASK_CH_EN = (MASK_CH << 16) | MASK_CH;
  localparam logic [31:0] MASK_PERIOD = 32'((64'(1) << PERIOD_W) - 1);
  localparam logic [31:0] MASK_DAC = 32'((64'(1) << DAC_BITS) - 1);
  localparam logic [31:0] MASK_TIMEOUT = 32'((64'(1) << TIMEOUT_W) - 1);
  localparam logic [31:0] MASK_STATUS = 32'((64'(1) << ST_W) - 1);
  localparam logic [31:0] MASK_TRIM = 32'((64'(1) << TRIM_W) - 1);
  localparam int unsigned TRIM_PENDING_BIT = 31;
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_HOLD_BIT = 1;
  localparam int unsigned CTRL_FILTER_LSB = 4;
  localparam int unsigned LIVE_RUNNING_BIT = 0;
  localparam int unsigned LIVE_FREE_RUN_BIT = 1;
  localparam int unsigned LIVE_STOPPED_BIT = 2;
  localparam int unsigned SM_FIELD_PITCH = 4;

  function automatic logic [31:0] sm_table_mask();
    logic [31:0] mask = '0;
    for (int m = 0; m < SM_SETTINGS; m++) mask[m*SM_FIELD_PITCH+:3] = 3'b111;
    return mask;
  endfunction
  localparam logic [31:0] MASK_SM = sm_table_mask();

  // Reset values typed from the register map
  localparam logic [31:0] RST_FRAME_PERIOD = 32'(SPEC_FRAME_PERIOD_RST);
  localparam logic [31:0] RST_CH_EN = MASK_CH_EN;
  localparam logic [31:0] RST_RECAL_EN = 32'd0;
  localparam logic [31:0] RST_TRIM_LIMIT = 32'(spec_trim_limit_rst(DAC_BITS));
  localparam logic [31:0] RST_DM_TIMEOUT = 32'(DM_TIMEOUT_MAX);
  localparam logic [31:0] RST_FLOOR_CODE = 32'(spec_floor_code_rst(DAC_BITS));
  localparam logic [31:0] RST_SM_TABLE = 32'(SPEC_SM_TABLE_RST) & MASK_SM;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at the first reset, so the asynchronous reset fires
  always #(CLK_HALF) clk = ~clk;

  logic [CSR_AW-1:0] avs_address;
  logic avs_read;
  logic avs_write;
  logic [31:0] avs_writedata;
  logic [3:0] avs_byteenable;
  logic [31:0] avs_readdata;
  logic avs_readdatavalid;
  logic avs_waitrequest;
  timebase_t tb_drive;
  frame_state_t frame_drive;
  logic sync_early;
  logic sync_missing;
  logic drop_event;
  logic error_event;
  logic spare_event;
  logic [DROP_CNT_W-1:0] drop_cnt_drive;
  logic [NUM_CH-1:0] spare_req_drive;
  logic [NUM_CH-1:0][TRIM_W-1:0] trim_drive;
  cfg_t cfg;
  logic enable;
  logic drop_cnt_clr;
  logic [NUM_CH-1:0] spare_clr;
  logic [NUM_CH-1:0][TRIM_W-1:0] preload;
  logic [NUM_CH-1:0] preload_en;
  logic irq;

  // Parameters of the unit, passed once the RTL units take them

  oxbow_csr #(
      .NUM_CH(NUM_CH),
      .DAC_BITS(DAC_BITS),
      .SETTLE_CYC(SETTLE_CYC),
      .SM_SETTINGS(SM_SETTINGS),
      .TDC_TAPS(TDC_TAPS),
      .SYNC_OFS(SYNC_OFS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .avs_address_i      (avs_address),
      .avs_read_i         (avs_read),
      .avs_write_i        (avs_write),
      .avs_writedata_i    (avs_writedata),
      .avs_byteenable_i   (avs_byteenable),
      .avs_readdata_o     (avs_readdata),
      .avs_readdatavalid_o(avs_readdatavalid),
      .avs_waitrequest_o  (avs_waitrequest),
      .tb_i               (tb_drive),
      .frame_i            (frame_drive),
      .sync_early_i       (sync_early),
      .sync_missing_i     (sync_missing),
      .drop_event_i       (drop_event),
      .error_event_i      (error_event),
      .spare_event_i      (spare_event),
      .drop_cnt_i         (drop_cnt_drive),
      .spare_req_i        (spare_req_drive),
      .trim_i             (trim_drive),
      .cfg_o              (cfg),
      .enable_o           (enable),
      .drop_cnt_clr_o     (drop_cnt_clr),
      .spare_clr_o        (spare_clr),
      .preload_o          (preload),
      .preload_en_o       (preload_en),
      .irq_o              (irq)
  );

  // ---------------------------------------------------------------------------
  // Error accounting and coverage
  // ---------------------------------------------------------------------------
  int unsigned error_count = 0;
  int unsigned cycle_count = 0;
  int unsigned read_count = 0;
  int unsigned write_count = 0;

  typedef enum int unsigned {
    COV_TRANSFER_FRAME_START,
    COV_TRANSFER_STOPPED,
    COV_HOLD_DEFERS,
    COV_WRITE_AT_TRANSFER,
    COV_EVENT_AND_CLEAR,
    COV_IRQ_RISE,
    COV_IRQ_FALL,
    COV_PRELOAD_APPLIED,
    COV_PRELOAD_WRITE_AT_TRANSFER,
    COV_UNMAPPED_READ,
    COV_PARTIAL_LANES,
    COV_DROP_CNT_CLEAR,
    COV_SPARE_CLEAR,
    COV_RESET_IN_OPERATION
  } cover_e;
  int unsigned cover_hits[NUM_COVER];

  function automatic void fail(string what);
    error_count++;
    if (error_count <= MAX_PRINTS) $display("ERROR cycle %0d: %s", cycle_count, what);
  endfunction

  function automatic void hit(cover_e point);
    cover_hits[point]++;
  endfunction

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle_count);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Register model (state as held between edges)
  // ---------------------------------------------------------------------------
  logic model_enable;
  logic model_hold;
  logic [1:0] model_filter_shadow;
  logic [1:0] model_filter_active;
  logic [31:0] model_shadow[A_FRAME_PERIOD:A_SM_TABLE];
  logic [31:0] model_active[A_FRAME_PERIOD:A_SM_TABLE];
  logic [ST_W-1:0] model_status;
  logic [ST_W-1:0] model_irq_en;
  logic model_irq;
  logic [NUM_CH-1:0][TRIM_W-1:0] model_preload;
  logic [NUM_CH-1:0] model_pending;
  logic model_readdatavalid;
  logic [31:0] model_readdata;

  function automatic logic [31:0] shadow_mask(logic [CSR_AW-1:0] addr);
    case (addr)
      A_FRAME_PERIOD: return MASK_PERIOD;
      A_CH_EN: return MASK_CH_EN;
      A_RECAL_EN: return MASK_CH;
      A_TRIM_LIMIT: return MASK_DAC;
      A_DM_TIMEOUT: return MASK_TIMEOUT;
      A_FLOOR_CODE: return MASK_DAC;
      A_SM_TABLE: return MASK_SM;
      default: return '0;
    endcase
  endfunction

  function automatic void model_reset();
    model_enable = 1'b1;
    model_hold = 1'b0;
    model_filter_shadow = 2'(FILT_1);
    model_filter_active = 2'(FILT_1);
    model_shadow[A_FRAME_PERIOD] = RST_FRAME_PERIOD;
    model_shadow[A_CH_EN] = RST_CH_EN;
    model_shadow[A_RECAL_EN] = RST_RECAL_EN;
    model_shadow[A_TRIM_LIMIT] = RST_TRIM_LIMIT;
    model_shadow[A_DM_TIMEOUT] = RST_DM_TIMEOUT;
    model_shadow[A_FLOOR_CODE] = RST_FLOOR_CODE;
    model_shadow[A_SM_TABLE] = RST_SM_TABLE;
    for (int addr = A_FRAME_PERIOD; addr <= A_SM_TABLE; addr++) begin
      model_active[addr] = model_shadow[addr];
    end
    model_status = '0;
    model_irq_en = '0;
    model_irq = 1'b0;
    model_preload = '0;
    model_pending = '0;
    model_readdatavalid = 1'b0;
    model_readdata = '0;
  endfunction

  function automatic cfg_t model_cfg();
    cfg_t expected;
    expected.filter = filter_e'(model_filter_active);
    expected.frame_period = model_active[A_FRAME_PERIOD][PERIOD_W-1:0];
    expected.ofs_mask = model_active[A_CH_EN][NUM_CH-1:0];
    expected.dly_mask = model_active[A_CH_EN][16+:NUM_CH];
    expected.recal_mask = model_active[A_RECAL_EN][NUM_CH-1:0];
    expected.trim_limit = model_active[A_TRIM_LIMIT][DAC_BITS-1:0];
    expected.dm_timeout = model_active[A_DM_TIMEOUT][TIMEOUT_W-1:0];
    expected.floor_code = model_active[A_FLOOR_CODE][DAC_BITS-1:0];
    for (int m = 0; m < SM_SETTINGS; m++) begin
      expected.sm_table[m] = model_active[A_SM_TABLE][m*SM_FIELD_PITCH+:3];
    end
    return expected;
  endfunction

  function automatic bit is_trim_addr(logic [CSR_AW-1:0] addr);
    return (addr >= A_TRIM0) && (addr < A_TRIM0 + CSR_AW'(NUM_CH));
  endfunction

  // Read value of a register from the state and inputs just before the edge
  function automatic logic [31:0] model_read(logic [CSR_AW-1:0] addr);
    logic [31:0] value = '0;
    case (addr)
      A_ID: value = ID_VALUE;
      A_PARAM0: value = {8'(SM_SETTINGS), 8'(SETTLE_CYC), 8'(DAC_BITS), 8'(NUM_CH)};
      A_PARAM1: value = {16'(SYNC_OFS), 8'(FIFO_DEPTH), 8'(TDC_TAPS)};
      A_PARAM2: value = PARAM2_VALUE;
      A_PARAM3: value = PARAM3_VALUE;
      A_CTRL: begin
        value[CTRL_ENABLE_BIT] = model_enable;
        value[CTRL_HOLD_BIT] = model_hold;
        value[CTRL_FILTER_LSB+:2] = model_filter_shadow;
      end
      A_FRAME_PERIOD, A_CH_EN, A_RECAL_EN, A_TRIM_LIMIT, A_DM_TIMEOUT, A_FLOOR_CODE, A_SM_TABLE:
      value = model_shadow[addr];
      A_STATUS: value = 32'(model_status);
      A_IRQ_EN: value = 32'(model_irq_en);
      A_LIVE: begin
        value[LIVE_RUNNING_BIT]  = frame_drive.busy;
        value[LIVE_FREE_RUN_BIT] = frame_drive.free_run;
        value[LIVE_STOPPED_BIT]  = frame_drive.stopped;
      end
      A_FRAME_NUM: value = 32'(frame_drive.frame_num);
      A_DROP_CNT: value = 32'(drop_cnt_drive);
      A_SPARE: value = 32'(spare_req_drive);
      default: begin
        if (is_trim_addr(addr)) begin
          value = 32'(trim_drive[addr-A_TRIM0]);
          value[TRIM_PENDING_BIT] = model_pending[addr-A_TRIM0];
        end
      end
    endcase
    return value;
  endfunction

  function automatic logic [31:0] lane_bits(logic [3:0] byteenable);
    return {{8{byteenable[3]}}, {8{byteenable[2]}}, {8{byteenable[1]}}, {8{byteenable[0]}}};
  endfunction

  function automatic bit transfer_now();
    return (tb_drive.frame_start || frame_drive.stopped) && !model_hold;
  endfunction

  // Combinational outputs expected in the cycle before the edge
  function automatic logic exp_drop_cnt_clr();
    return avs_write && (avs_address == A_DROP_CNT);
  endfunction

  function automatic logic [NUM_CH-1:0] exp_spare_clr();
    if (avs_write && (avs_address == A_SPARE)) begin
      return NUM_CH'(avs_writedata & lane_bits(avs_byteenable));
    end
    return '0;
  endfunction

  function automatic logic [NUM_CH-1:0] exp_preload_en();
    return transfer_now() ? model_pending : '0;
  endfunction

  // One rising edge of the model, from the state and inputs just before it
  function automatic void model_edge();
    logic [31:0] lanes = lane_bits(avs_byteenable);
    logic [31:0] wdata = avs_writedata;
    logic [ST_W-1:0] events;
    logic [ST_W-1:0] status_clear = '0;
    logic [NUM_CH-1:0] pending_set = '0;
    logic [NUM_CH-1:0] preload_used;
    logic [NUM_CH-1:0][TRIM_W-1:0] preload_next = model_preload;
    logic transfer = transfer_now();

    events[ST_SYNC_EARLY] = sync_early;
    events[ST_SYNC_MISSING] = sync_missing;
    events[ST_DROP] = drop_event;
    events[ST_ERROR] = error_event;
    events[ST_SPARE] = spare_event;

    // read data of the values before the edge
    model_readdatavalid = avs_read;
    model_readdata = avs_read ? model_read(avs_address) : '0;

    // transfer from the shadow bank as held before the edge
    preload_used = exp_preload_en();
    if (transfer) begin
      model_filter_active = model_filter_shadow;
      for (int addr = A_FRAME_PERIOD; addr <= A_SM_TABLE; addr++) begin
        model_active[addr] = model_shadow[addr];
      end
    end

    model_irq = |(model_status & model_irq_en);

    if (avs_write) begin
      case (avs_address)
        A_CTRL: begin
          if (lanes[CTRL_ENABLE_BIT]) model_enable = wdata[CTRL_ENABLE_BIT];
          if (lanes[CTRL_HOLD_BIT]) model_hold = wdata[CTRL_HOLD_BIT];
          if (lanes[CTRL_FILTER_LSB]) model_filter_shadow = wdata[CTRL_FILTER_LSB+:2];
        end
        A_FRAME_PERIOD, A_CH_EN, A_RECAL_EN, A_TRIM_LIMIT, A_DM_TIMEOUT, A_FLOOR_CODE, A_SM_TABLE:
        begin
          model_shadow[avs_address] = ((model_shadow[avs_address] & ~lanes) | (wdata & lanes))
              & shadow_mask(avs_address);
        end
        A_STATUS: status_clear = ST_W'(wdata & lanes);
        A_IRQ_EN: model_irq_en = ST_W'((32'(model_irq_en) & ~lanes) | (wdata & lanes));
        default: begin
          if (is_trim_addr(avs_address) && (avs_byteenable[0] || avs_byteenable[1])) begin
            preload_next[avs_address-A_TRIM0] = TRIM_W'(
                (32'(model_preload[avs_address-A_TRIM0]) & ~lanes) | (wdata & lanes));
            pending_set[avs_address-A_TRIM0] = 1'b1;
          end
        end
      endcase
    end
    // a status event wins over a clear of the same bit at the same edge
    model_status  = (model_status & ~status_clear) | events;
    model_pending = (model_pending & ~preload_used) | pending_set;
    model_preload = preload_next;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void check_combinational();
    logic [NUM_CH-1:0] expected_load = exp_preload_en();
    if (drop_cnt_clr !== exp_drop_cnt_clr()) begin
      fail($sformatf("drop_cnt_clr_o %b, expected %b", drop_cnt_clr, exp_drop_cnt_clr()));
    end
    if (spare_clr !== exp_spare_clr()) begin
      fail($sformatf("spare_clr_o %h, expected %h", spare_clr, exp_spare_clr()));
    end
    if (preload_en !== expected_load) begin
      fail($sformatf("preload_en_o %h, expected %h", preload_en, expected_load));
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (expected_load[ch] && (preload[ch] !== model_preload[ch])) begin
        fail($sformatf("preload_o[%0d] %h, expected %h", ch, preload[ch], model_preload[ch]));
      end
    end
    if (avs_waitrequest !== 1'b0) fail("avs_waitrequest_o not low");
  endfunction

  function automatic void check_registered();
    cfg_t expected_cfg = model_cfg();
    if (avs_readdatavalid !== model_readdatavalid) begin
      fail($sformatf("readdatavalid %b, expected %b", avs_readdatavalid, model_readdatavalid));
    end
    if (avs_readdata !== model_readdata) begin
      fail($sformatf("readdata %h, expected %h", avs_readdata, model_readdata));
    end
    if (cfg !== expected_cfg) begin
      fail($sformatf("cfg_o %h, expected %h", cfg, expected_cfg));
    end
    if (enable !== model_enable) fail($sformatf("enable_o %b, expected %b", enable, model_enable));
    if (irq !== model_irq) fail($sformatf("irq_o %b, expected %b", irq, model_irq));
  endfunction

  function automatic void check_reset_outputs();
    cfg_t saved_cfg;
    model_reset();
    saved_cfg = model_cfg();
    if (avs_readdatavalid !== 1'b0) fail("readdatavalid not low in reset");
    if (avs_readdata !== '0) fail("readdata not zero in reset");
    if (irq !== 1'b0) fail("irq_o not low in reset");
    if (enable !== 1'b1) fail("enable_o not at its reset value in reset");
    if (cfg !== saved_cfg) fail($sformatf("cfg_o %h in reset, expected %h", cfg, saved_cfg));
    if (preload_en !== '0) fail("preload_en_o not low in reset");
    if (avs_waitrequest !== 1'b0) fail("avs_waitrequest_o not low in reset");
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus: inputs change after the falling edge and hold to the rising edge
  // ---------------------------------------------------------------------------
  function automatic void bus_idle();
    avs_read = 1'b0;
    avs_write = 1'b0;
    avs_address = CSR_AW'($urandom);
    avs_writedata = $urandom;
    avs_byteenable = 4'($urandom);
  endfunction

  function automatic void pulses_idle();
    tb_drive = timebase_t'($bits(timebase_t)'({$urandom, $urandom}));
    tb_drive.frame_start = 1'b0;
    {sync_early, sync_missing, drop_event, error_event, spare_event} = '0;
  endfunction

  function automatic void note_coverage();
    logic [31:0] lanes = lane_bits(avs_byteenable);
    logic [ST_W-1:0] events = {spare_event, error_event, drop_event, sync_missing, sync_early};
    bit shadow_write = avs_write && ((avs_address == A_CTRL) || (shadow_mask(avs_address) != '0));
    if ((tb_drive.frame_start || frame_drive.stopped) && model_hold) hit(COV_HOLD_DEFERS);
    if (transfer_now() && tb_drive.frame_start) hit(COV_TRANSFER_FRAME_START);
    if (transfer_now() && frame_drive.stopped) hit(COV_TRANSFER_STOPPED);
    if (transfer_now() && shadow_write) hit(COV_WRITE_AT_TRANSFER);
    if (avs_write && (avs_address == A_STATUS) && ((events & ST_W'(avs_writedata & lanes)) != '0))
      hit(COV_EVENT_AND_CLEAR);
    if (transfer_now() && (model_pending != '0)) hit(COV_PRELOAD_APPLIED);
    if (transfer_now() && avs_write && is_trim_addr(avs_address))
      hit(COV_PRELOAD_WRITE_AT_TRANSFER);
    if (avs_read && !(avs_address inside {[A_ID : A_SPARE]}) && !is_trim_addr(avs_address))
      hit(COV_UNMAPPED_READ);
    if (avs_write && (avs_byteenable != 4'hF) && (avs_byteenable != 4'h0)) hit(COV_PARTIAL_LANES);
    if (exp_drop_cnt_clr()) hit(COV_DROP_CNT_CLEAR);
    if (exp_spare_clr() != '0) hit(COV_SPARE_CLEAR);
  endfunction

  // One clock cycle with the inputs as driven now
  task automatic step();
    logic irq_before;
    #(SETTLE);
    check_combinational();
    note_coverage();
    if (avs_read && avs_write) fail("driver issued a read and a write together");
    read_count += int'(avs_read);
    write_count += int'(avs_write);
    irq_before = model_irq;
    @(posedge clk);
    model_edge();
    if (!irq_before && model_irq) hit(COV_IRQ_RISE);
    if (irq_before && !model_irq) hit(COV_IRQ_FALL);
    #(SETTLE);
    check_registered();
    @(negedge clk);
    bus_idle();
    pulses_idle();
  endtask

  task automatic bus_write(logic [CSR_AW-1:0] addr, logic [31:0] data, logic [3:0] byteenable);
    avs_write = 1'b1;
    avs_address = addr;
    avs_writedata = data;
    avs_byteenable = byteenable;
    step();
  endtask

  task automatic bus_read(logic [CSR_AW-1:0] addr);
    avs_read = 1'b1;
    avs_address = addr;
    step();
  endtask

  // Read with a value typed from the register map, independent of the model
  task automatic expect_read(logic [CSR_AW-1:0] addr, logic [31:0] expected);
    bus_read(addr);
    if (avs_readdata !== expected) begin
      fail($sformatf("read 0x%02h gave %h, register map says %h", addr, avs_readdata, expected));
    end
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) step();
  endtask

  task automatic frame_start_pulse();
    tb_drive.frame_start = 1'b1;
    step();
  endtask

  task automatic apply_reset(bit mid_cycle);
    if (mid_cycle) #(CLK_HALF / 2);
    rst_n = 1'b0;
    #(SETTLE);
    check_reset_outputs();
    repeat (3) begin
      @(posedge clk);
      #(SETTLE);
      check_reset_outputs();
    end
    @(negedge clk);
    bus_idle();
    pulses_idle();
    rst_n = 1'b1;
    model_reset();
  endtask

  // ---------------------------------------------------------------------------
  // Directed sequences
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    expect_read(A_ID, ID_VALUE);
    expect_read(A_PARAM0, {8'(SM_SETTINGS), 8'(SETTLE_CYC), 8'(DAC_BITS), 8'(NUM_CH)});
    expect_read(A_PARAM1, {16'(SYNC_OFS), 8'(FIFO_DEPTH), 8'(TDC_TAPS)});
    expect_read(A_PARAM2, PARAM2_VALUE);
    expect_read(A_PARAM3, PARAM3_VALUE);
    expect_read(A_CTRL, 32'h0000_0001);
    expect_read(A_FRAME_PERIOD, RST_FRAME_PERIOD);
    expect_read(A_CH_EN, 32'hFFFF_FFFF);
    expect_read(A_RECAL_EN, 32'h0);
    expect_read(A_TRIM_LIMIT, RST_TRIM_LIMIT);
    expect_read(A_DM_TIMEOUT, RST_DM_TIMEOUT);
    expect_read(A_FLOOR_CODE, RST_FLOOR_CODE);
    expect_read(A_SM_TABLE, 32'h0000_3210);
    expect_read(A_STATUS, 32'h0);
    expect_read(A_IRQ_EN, 32'h0);
    for (int addr = 0; addr < (1 << CSR_AW); addr++) bus_read(CSR_AW'(addr));
  endtask

  task automatic test_lanes_and_readonly();
    for (int addr = 0; addr < (1 << CSR_AW); addr++) begin
      if (addr == int'(A_CTRL)) continue;  // keeps ENABLE and HOLD for later sequences
      for (int lane = 0; lane < 4; lane++) begin
        bus_write(CSR_AW'(addr), $urandom, 4'(1 << lane));
        bus_read(CSR_AW'(addr));
      end
      bus_write(CSR_AW'(addr), 32'hFFFF_FFFF, 4'h0);
      bus_read(CSR_AW'(addr));
      bus_write(CSR_AW'(addr), 32'hFFFF_FFFF, 4'hF);
      bus_read(CSR_AW'(addr));
      bus_write(CSR_AW'(addr), 32'h0, 4'hF);
      bus_read(CSR_AW'(addr));
    end
    // the identification registers never change
    expect_read(A_ID, ID_VALUE);
    expect_read(A_PARAM2, PARAM2_VALUE);
  endtask

  task automatic test_status_and_irq();
    bus_write(A_IRQ_EN, 32'h1F, 4'h1);
    sync_early = 1'b1;
    drop_event = 1'b1;
    bus_read(A_STATUS);  // the read at the event edge returns the old value
    expect_read(A_STATUS, 32'h5);
    idle_cycles(2);
    // a clear in a disabled lane does nothing
    bus_write(A_STATUS, 32'h1F, 4'hE);
    expect_read(A_STATUS, 32'h5);
    // an event wins over a clear of the same bit at the same edge
    drop_event = 1'b1;
    bus_write(A_STATUS, 32'h4, 4'h1);
    expect_read(A_STATUS, 32'h5);
    bus_write(A_STATUS, 32'h1F, 4'h1);
    idle_cycles(2);
    expect_read(A_STATUS, 32'h0);
    // each source alone, with and without its enable
    for (int bit_idx = 0; bit_idx < ST_W; bit_idx++) begin
      bus_write(A_IRQ_EN, 32'(1 << bit_idx), 4'h1);
      {spare_event, error_event, drop_event, sync_missing, sync_early} = ST_W'(1 << bit_idx);
      idle_cycles(3);
      bus_write(A_IRQ_EN, 32'h0, 4'h1);
      idle_cycles(2);
      bus_write(A_IRQ_EN, 32'h1F, 4'h1);
      idle_cycles(2);
      bus_write(A_STATUS, 32'(1 << bit_idx), 4'h1);
      idle_cycles(2);
    end
    bus_write(A_IRQ_EN, 32'h0, 4'hF);
  endtask

  task automatic test_clear_strobes();
    bus_write(A_DROP_CNT, $urandom, 4'h0);
    bus_write(A_DROP_CNT, $urandom, 4'hF);
    bus_read(A_DROP_CNT);
    for (int lane = 0; lane < 4; lane++) bus_write(A_SPARE, 32'hFFFF_FFFF, 4'(1 << lane));
    bus_write(A_SPARE, 32'h0000_A5A5, 4'h3);
  endtask

  task automatic test_shadow_transfer();
    frame_drive.stopped = 1'b0;
    bus_write(A_CH_EN, 32'h1234_5678, 4'hF);
    bus_write(A_CTRL, 32'h0000_0021, 4'h1);  // FILTER = 2
    idle_cycles(5);  // nothing reaches the active bank without a transfer
    frame_start_pulse();
    idle_cycles(2);
    // HOLD defers the transfer, also at edges while stopped
    bus_write(A_CTRL, 32'h0000_0003, 4'h1);
    bus_write(A_FLOOR_CODE, 32'h155, 4'h3);
    frame_start_pulse();
    frame_drive.stopped = 1'b1;
    idle_cycles(4);
    frame_drive.stopped = 1'b0;
    bus_write(A_CTRL, 32'h0000_0001, 4'h1);
    idle_cycles(2);
    frame_start_pulse();
    // a write at the transfer edge reaches the next transfer only
    tb_drive.frame_start = 1'b1;
    bus_write(A_TRIM_LIMIT, 32'h0AB, 4'h3);
    idle_cycles(3);
    frame_start_pulse();
    // while stopped every edge transfers
    frame_drive.stopped = 1'b1;
    bus_write(A_RECAL_EN, 32'hBEEF, 4'h3);
    bus_write(A_SM_TABLE, 32'h7777, 4'h3);
    idle_cycles(2);
    frame_drive.stopped = 1'b0;
    idle_cycles(2);
  endtask

  task automatic test_preload();
    frame_drive.stopped = 1'b0;
    bus_write(A_TRIM0 + CSR_AW'(3), 32'h0000_07FF, 4'h1);
    bus_read(A_TRIM0 + CSR_AW'(3));
    bus_write(A_TRIM0 + CSR_AW'(3), 32'h0000_0500, 4'h2);
    bus_write(A_TRIM0 + CSR_AW'(5), 32'hFFFF_FFFF, 4'hC);  // no preload lane: no effect
    bus_read(A_TRIM0 + CSR_AW'(5));
    frame_start_pulse();
    bus_read(A_TRIM0 + CSR_AW'(3));
    // HOLD defers a pending preload
    bus_write(A_CTRL, 32'h0000_0003, 4'h1);
    bus_write(A_TRIM0 + CSR_AW'(NUM_CH - 1), 32'h0000_0123, 4'h3);
    frame_start_pulse();
    bus_read(A_TRIM0 + CSR_AW'(NUM_CH - 1));
    bus_write(A_CTRL, 32'h0000_0001, 4'h1);
    // a preload write at the transfer edge waits for the next transfer
    tb_drive.frame_start = 1'b1;
    bus_write(A_TRIM0, 32'h0000_0456, 4'h3);
    bus_read(A_TRIM0);
    frame_start_pulse();
    bus_read(A_TRIM0);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  function automatic logic [CSR_AW-1:0] random_address();
    case ($urandom_range(
        9
    ))
      0, 1: return CSR_AW'($urandom_range(int'(A_SPARE) + 1, 8'h1F));  // unmapped
      2: return CSR_AW'($urandom_range(8'h30, 8'h3F));  // unmapped above the trims
      3, 4: return A_TRIM0 + CSR_AW'($urandom_range(NUM_CH - 1));
      5: return A_STATUS;
      default: return CSR_AW'($urandom_range(int'(A_SPARE)));
    endcase
  endfunction

  function automatic logic [31:0] random_data(logic [CSR_AW-1:0] addr);
    logic [31:0] data = $urandom;
    // keep HOLD set for a fraction of the time only, so transfers keep happening
    if (addr == A_CTRL) begin
      data[CTRL_ENABLE_BIT] = ($urandom_range(3) != 0);
      data[CTRL_HOLD_BIT]   = ($urandom_range(2) == 0);
    end
    return data;
  endfunction

  task automatic random_cycle();
    int unsigned choice = $urandom_range(99);
    if (choice < 30) begin
      avs_read = 1'b1;
      avs_address = random_address();
    end else if (choice < 55) begin
      avs_write = 1'b1;
      avs_address = random_address();
      avs_writedata = random_data(avs_address);
      avs_byteenable = ($urandom_range(3) == 0) ? 4'hF : 4'($urandom);
    end
    // frame starts at random spacing, and long stretches of STOPPED
    tb_drive.frame_start = ($urandom_range(39) == 0);
    if ($urandom_range(999) == 0) frame_drive.stopped = !frame_drive.stopped;
    if ($urandom_range(299) == 0) begin
      frame_drive.busy = 1'($urandom);
      frame_drive.free_run = 1'($urandom);
      frame_drive.frame_num = frame_drive.frame_num + 16'd1;
    end
    if ($urandom_range(49) == 0) drop_cnt_drive = DROP_CNT_W'($urandom);
    if ($urandom_range(49) == 0) spare_req_drive = NUM_CH'($urandom);
    if ($urandom_range(49) == 0) trim_drive[$urandom_range(NUM_CH-1)] = TRIM_W'($urandom);
    sync_early   = ($urandom_range(199) == 0);
    sync_missing = ($urandom_range(199) == 0);
    drop_event   = ($urandom_range(99) == 0);
    error_event  = ($urandom_range(99) == 0);
    spare_event  = ($urandom_range(199) == 0);
    step();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_csr: seed %0d", seed);
    foreach (cover_hits[point]) cover_hits[point] = 0;

    bus_idle();
    pulses_idle();
    frame_drive = '0;
    frame_drive.stopped = 1'b0;
    drop_cnt_drive = '0;
    spare_req_drive = '0;
    trim_drive = '0;
    #(SETTLE);
    apply_reset(1'b0);

    test_reset_values();
    test_lanes_and_readonly();
    test_status_and_irq();
    test_clear_strobes();
    test_shadow_transfer();
    test_preload();

    for (int unsigned cyc = 0; cyc < RANDOM_CYCLES; cyc++) begin
      if (cyc == RANDOM_CYCLES / 2) begin
        apply_reset(1'b1);
        hit(COV_RESET_IN_OPERATION);
        test_reset_values();
      end
      random_cycle();
    end

    $display("tb_csr: %0d cycles, %0d reads, %0d writes", cycle_count, read_count, write_count);
    for (int point = 0; point < NUM_COVER; point++) begin
      cover_e point_name;
      point_name = cover_e'(point);
      $display("  cover %-32s %0d", point_name.name(), cover_hits[point]);
      if (cover_hits[point] == 0) fail($sformatf("cover point %s never hit", point_name.name()));
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
      $fatal(1, "tb_csr failed");
    end
    $finish;
  end

endmodule
