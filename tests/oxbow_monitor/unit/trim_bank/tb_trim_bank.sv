// tb_trim_bank: self-checking unit test of oxbow_trim_bank against a reference
// of the specification's recalibration, spare request and preload rules,
// first over whole frames of a real slot schedule, then over dense random
// update strobes with resets in operation. +seed=N selects the stimulus.
module tb_trim_bank #(
    parameter int unsigned NUM_CH = 16,
    parameter int unsigned DAC_BITS = 10,
    parameter int unsigned SETTLE_CYC = 16,
    parameter int unsigned SM_SETTINGS = 4,
    parameter int unsigned SYNC_OFS = 256
);
  import oxbow_monitor_pkg::*;
  import oxbow_unit_tb_pkg::*;

  // Derived figures of the specification (section 2, reset values of 9.3)
  localparam unit_sched_t SCHED = unit_sched(NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned SLOT_CYC = spec_slot_cyc(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned FRAME_BUSY = spec_frame_busy(
      NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS, SYNC_OFS
  );
  localparam int unsigned C_DISCONNECT = spec_c_disconnect(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned C_PUSH_OFS = C_DISCONNECT + SPEC_PUSH_OFS_AFTER;
  localparam int unsigned C_TRIM_UPD = C_PUSH_OFS;
  localparam int unsigned DM_TIMEOUT_MAX = spec_dm_timeout_max(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned T_FRAME_START = SPEC_T_FRAME_START;
  localparam int unsigned TRIM_W = DAC_BITS + 1;  // trim {S, magnitude}
  localparam int unsigned SET_W = 2;  // record setting field 37:36
  localparam int unsigned PERIOD_W = SPEC_PERIOD_W;
  localparam int unsigned TIMEOUT_W = SPEC_TIMEOUT_W;
  localparam logic [PERIOD_W-1:0] FRAME_PERIOD_RST = PERIOD_W'(SPEC_FRAME_PERIOD_RST);
  localparam logic [DAC_BITS-1:0] TRIM_LIMIT_RST = DAC_BITS'(spec_trim_limit_rst(DAC_BITS));
  localparam logic [DAC_BITS-1:0] FLOOR_CODE_RST = DAC_BITS'(spec_floor_code_rst(DAC_BITS));
  localparam logic [TIMEOUT_W-1:0] DM_TIMEOUT_RST = TIMEOUT_W'(DM_TIMEOUT_MAX);

  localparam int unsigned CLK_PERIOD = 20;  // default time unit
  localparam int unsigned DRIVE_SETTLE = 5;  // after the falling edge, before the check
  localparam int unsigned SCHED_FRAMES = 4;
  localparam int unsigned GAP_CYCLES = 300;  // stopped gap between scheduled frames
  localparam int unsigned DENSE_CYCLES = 200_000;
  localparam int unsigned MAX_CYCLES = 400_000;  // watchdog
  localparam int unsigned RESULT_VALID_C = C_DISCONNECT + 2;
  localparam logic [DAC_BITS-1:0] MAG_FULL = '1;
  localparam int unsigned PCT = 100;  // percentages of the stimulus mix

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  timebase_t tb;
  cfg_t cfg;
  ofs_result_t ofs_result;
  logic [NUM_CH-1:0][TRIM_W-1:0] preload;
  logic [NUM_CH-1:0] preload_en;
  logic [NUM_CH-1:0] spare_clr;
  logic [NUM_CH-1:0][TRIM_W-1:0] trim;
  logic [NUM_CH-1:0] spare_req;
  logic spare_event;

  // Parameters of the unit, passed once the RTL units take them

  oxbow_trim_bank #(
      .NUM_CH  (NUM_CH),
      .DAC_BITS(DAC_BITS)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tb_i(tb),
      .cfg_i(cfg),
      .ofs_result_i(ofs_result),
      .preload_i(preload),
      .preload_en_i(preload_en),
      .spare_clr_i(spare_clr),
      .trim_o(trim),
      .spare_req_o(spare_req),
      .spare_event_o(spare_event)
  );

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference state and bookkeeping
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][TRIM_W-1:0] ref_trim;
  logic [NUM_CH-1:0] ref_spare;
  int unsigned errors;
  int unsigned cycles;
  int unsigned seed;
  // stimulus reached: each must be nonzero at the end, or the run proved little
  int unsigned n_updates;
  int unsigned n_held_status;
  int unsigned n_held_mask;
  int unsigned n_coarse;
  int unsigned n_at_limit;
  int unsigned n_below_limit;
  int unsigned n_rises;
  int unsigned n_set_and_clear;
  int unsigned n_clears;
  int unsigned n_preloads;
  int unsigned n_preload_over_limit;
  int unsigned n_resets;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Timebase of one edge, every field derived from the slot position as the
  // specification's schedule defines it
  // ---------------------------------------------------------------------------
  function automatic timebase_t make_tb(logic in_slot, int unsigned slot_idx, int unsigned slot_cyc,
                                        logic frame_start);
    timebase_t desc;
    desc = in_slot ? slot_timebase(SCHED, slot_idx, slot_cyc, 1'b0) : idle_timebase(SCHED, 1'b0);
    desc.frame_start = frame_start;
    return desc;
  endfunction

  // ---------------------------------------------------------------------------
  // Random stimulus (all from the one seeded generator of the main process)
  // ---------------------------------------------------------------------------
  function automatic logic chance(int unsigned percent);
    return $urandom_range(PCT - 1, 0) < percent;
  endfunction

  function automatic logic [NUM_CH-1:0] rand_mask(int unsigned percent);
    logic [NUM_CH-1:0] mask;
    for (int ch = 0; ch < NUM_CH; ch++) mask[ch] = chance(percent);
    return mask;
  endfunction

  function automatic logic [DAC_BITS-1:0] rand_limit();
    unique case ($urandom_range(
        5, 0
    ))
      0: return '0;
      1: return DAC_BITS'(1);
      2: return TRIM_LIMIT_RST;
      3: return MAG_FULL;
      4: return MAG_FULL - 1'b1;
      default: return DAC_BITS'($urandom);
    endcase
  endfunction

  function automatic cfg_t rand_cfg();
    cfg_t value;
    value = '0;
    value.filter = filter_e'($urandom_range(3, 0));
    value.frame_period = FRAME_PERIOD_RST;
    value.ofs_mask = rand_mask(80);
    value.dly_mask = rand_mask(50);
    value.recal_mask = rand_mask(80);
    value.trim_limit = rand_limit();
    value.dm_timeout = DM_TIMEOUT_RST;
    value.floor_code = FLOOR_CODE_RST;
    value.sm_table = cfg.sm_table;
    return value;
  endfunction

  // A β at, just under and just over the trim limit, at the ends, or anywhere
  function automatic logic [DAC_BITS-1:0] rand_beta(logic [DAC_BITS-1:0] limit);
    unique case ($urandom_range(
        7, 0
    ))
      0: return limit;
      1: return (limit == 0) ? limit : limit - 1'b1;
      2: return (limit == MAG_FULL) ? limit : limit + 1'b1;
      3: return '0;
      4: return MAG_FULL;
      5: return MAG_FULL - 1'b1;
      default: return DAC_BITS'($urandom);
    endcase
  endfunction

  function automatic ofs_result_t rand_result(logic [DAC_BITS-1:0] limit);
    ofs_result_t result;
    unique case ($urandom_range(
        9, 0
    ))
      0, 1, 2, 3: result.status = OFS_OK;
      4, 5: result.status = OFS_BELOW_FLOOR;
      6: result.status = OFS_NO_SOLUTION;
      7: result.status = OFS_STUCK_HIGH;
      default: result.status = OFS_STUCK_LOW;
    endcase
    result.beta = rand_beta(limit);
    result.sign = chance(50);
    result.setting = chance(50) ? '0 : SET_W'($urandom_range(SM_SETTINGS - 1, 0));
    return result;
  endfunction

  function automatic logic [NUM_CH-1:0][TRIM_W-1:0] rand_preload(logic [DAC_BITS-1:0] limit);
    logic [NUM_CH-1:0][TRIM_W-1:0] value;
    for (int ch = 0; ch < NUM_CH; ch++) value[ch] = {chance(50), rand_beta(limit)};
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference: the specification's rules for the edge that the inputs
  // currently held describe
  // ---------------------------------------------------------------------------
  logic [NUM_CH-1:0][TRIM_W-1:0] next_trim;
  logic [NUM_CH-1:0] next_spare;
  logic [NUM_CH-1:0] spare_set;

  task automatic predict();
    logic [DAC_BITS-1:0] mag;
    logic status_ok;
    int unsigned ch;
    next_trim = ref_trim;
    spare_set = '0;
    for (int k = 0; k < NUM_CH; k++) begin
      if (preload_en[k]) begin
        next_trim[k] = preload[k];
        n_preloads++;
        if (preload[k][DAC_BITS-1:0] >= cfg.trim_limit) n_preload_over_limit++;
      end
    end
    if (tb.trim_upd) begin
      ch = int'(tb.slot_idx);
      status_ok = ofs_result.status inside {OFS_OK, OFS_BELOW_FLOOR};
      if (cfg.ofs_mask[ch] && cfg.recal_mask[ch] && status_ok) begin
        mag = (ofs_result.setting == '0) ? ofs_result.beta : MAG_FULL;
        next_trim[ch] = {ofs_result.sign, mag};
        spare_set[ch] = mag >= cfg.trim_limit;
        n_updates++;
        if (ofs_result.setting != '0) n_coarse++;
        if (mag == cfg.trim_limit) n_at_limit++;
        if (mag < cfg.trim_limit) n_below_limit++;
        if (spare_set[ch] && spare_clr[ch]) n_set_and_clear++;
      end else if (!status_ok) begin
        n_held_status++;
      end else begin
        n_held_mask++;
      end
    end
    // a set and a clear at the same edge leave the request set
    next_spare = spare_set | (ref_spare & ~spare_clr);
    if ((ref_spare & spare_clr) != '0) n_clears++;
    if ((spare_set & ~ref_spare) != '0) n_rises++;
  endtask

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycles, what);
  endtask

  // Registered outputs after the last edge, before new stimulus
  task automatic check_state();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (trim[ch] !== ref_trim[ch]) begin
        fail($sformatf("trim_o[%0d] = %h, expected %h", ch, trim[ch], ref_trim[ch]));
      end
    end
    if (spare_req !== ref_spare) begin
      fail($sformatf("spare_req_o = %h, expected %h", spare_req, ref_spare));
    end
  endtask

  // The event announces, in the cycle before, an edge at which a request rises
  task automatic check_event();
    logic expect_event;
    expect_event = (spare_set & ~ref_spare) != '0;
    if (spare_event !== expect_event) begin
      fail($sformatf("spare_event_o = %b, expected %b", spare_event, expect_event));
    end
  endtask

  // One clock cycle: check, drive (already done by the caller), predict,
  // check the event, take the edge
  task automatic step();
    #(DRIVE_SETTLE);
    predict();
    check_event();
    @(posedge clk);
    ref_trim  = next_trim;
    ref_spare = next_spare;
    @(negedge clk);
    check_state();
  endtask

  task automatic idle_inputs();
    tb = make_tb(1'b0, 0, 0, 1'b0);
    preload_en = '0;
    spare_clr = '0;
  endtask

  // Asynchronous reset in the middle of a cycle: outputs clear at once
  task automatic reset_in_operation(int unsigned hold_cycles);
    #(DRIVE_SETTLE);
    rst_n = 1'b0;
    n_resets++;
    ref_trim  = '0;
    ref_spare = '0;
    #1;
    check_state();
    repeat (hold_cycles) begin
      ofs_result = rand_result(cfg.trim_limit);
      preload = rand_preload(cfg.trim_limit);
      preload_en = rand_mask(50);
      tb = make_tb(1'b1, $urandom_range(NUM_CH - 1, 0), C_TRIM_UPD, 1'b0);
      @(negedge clk);
      check_state();
    end
    idle_inputs();
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Phase 1: frames on the real schedule. Results are valid from
  // C_DISCONNECT + 2 to the next connect and random elsewhere; the
  // configuration and preloads change at the frame-start edge and in the
  // stopped gap, as the shadow transfer delivers them.
  // ---------------------------------------------------------------------------
  task automatic run_scheduled_frames();
    int unsigned frame_time;
    int unsigned slot_time;
    for (int frame = 0; frame < SCHED_FRAMES; frame++) begin
      // stopped gap: a transfer at every edge
      for (int gap = 0; gap < GAP_CYCLES; gap++) begin
        idle_inputs();
        if (chance(10)) cfg = rand_cfg();
        ofs_result = rand_result(cfg.trim_limit);
        preload = rand_preload(cfg.trim_limit);
        if (chance(5)) preload_en = rand_mask(30);
        if (chance(5)) spare_clr = rand_mask(30);
        step();
      end
      for (frame_time = 0; frame_time < FRAME_BUSY; frame_time++) begin
        idle_inputs();
        if (frame_time == T_FRAME_START) begin
          tb.frame_start = 1'b1;
          if (chance(50)) preload_en = rand_mask(30);
        end
        if (frame_time >= SYNC_OFS) begin
          slot_time = frame_time - SYNC_OFS;
          tb = make_tb(1'b1, slot_time / SLOT_CYC, slot_time % SLOT_CYC, tb.frame_start);
          // a new result at the start of its valid window, held through it
          if (slot_time % SLOT_CYC <= RESULT_VALID_C) ofs_result = rand_result(cfg.trim_limit);
        end else begin
          ofs_result = rand_result(cfg.trim_limit);
        end
        preload = rand_preload(cfg.trim_limit);
        // rare clears, some at the update edge itself, so requests also
        // persist from frame to frame
        if (tb.trim_upd ? chance(20) : (chance(1) && chance(5))) spare_clr = rand_mask(20);
        step();
        // the active bank changes at the frame-start edge
        if (frame_time == T_FRAME_START) cfg = rand_cfg();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phase 2: dense random update strobes for any channel, clears at the
  // update edges, preloads between them, and resets in operation
  // ---------------------------------------------------------------------------
  task automatic run_dense();
    logic upd;
    logic in_slot;
    for (int cyc = 0; cyc < DENSE_CYCLES; cyc++) begin
      if (chance(1) && chance(5)) begin
        reset_in_operation($urandom_range(3, 1));
      end
      idle_inputs();
      if (chance(3)) cfg = rand_cfg();
      ofs_result = rand_result(cfg.trim_limit);
      preload = rand_preload(cfg.trim_limit);
      upd = chance(40);
      if (upd) begin
        tb = make_tb(1'b1, $urandom_range(NUM_CH - 1, 0), C_TRIM_UPD, 1'b0);
      end else begin
        // a slot edge other than the update edge, or none
        in_slot = chance(50);
        tb = make_tb(
            in_slot,
            $urandom_range(
                NUM_CH - 1, 0
            ),
            (C_TRIM_UPD + $urandom_range(
                SLOT_CYC - 1, 1
            )) % SLOT_CYC,
            !in_slot && chance(
                5)
        );
        // preloads come from shadow transfers, which never meet an update edge
        if (chance(10)) preload_en = rand_mask(25);
      end
      if (chance(15)) spare_clr = rand_mask(25);
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_trim_bank: seed %0d", seed);
    errors = 0;
    cycles = 0;
    rst_n = 1'b0;
    cfg = '0;
    cfg.sm_table = sm_table_default();
    cfg = rand_cfg();
    ofs_result = rand_result(cfg.trim_limit);
    preload = '0;
    idle_inputs();
    ref_trim  = '0;
    ref_spare = '0;
    repeat (3) @(negedge clk);
    check_state();
    rst_n = 1'b1;
    run_scheduled_frames();
    run_dense();

    if (n_updates == 0) fail("no trim update");
    if (n_held_status == 0) fail("no update held by an error status");
    if (n_held_mask == 0) fail("no update held by a mask");
    if (n_coarse == 0) fail("no update from a coarse setting");
    if (n_at_limit == 0) fail("no update at the limit");
    if (n_below_limit == 0) fail("no update under the limit");
    if (n_rises == 0) fail("no spare request rise");
    if (n_set_and_clear == 0) fail("no set and clear at the same edge");
    if (n_clears == 0) fail("no spare request clear");
    if (n_preloads == 0) fail("no preload");
    if (n_preload_over_limit == 0) fail("no preload at or over the limit");
    if (n_resets == 0) fail("no reset in operation");
    $display("updates %0d (held: status %0d, mask %0d), coarse %0d, at limit %0d, rises %0d,",
             n_updates, n_held_status, n_held_mask, n_coarse, n_at_limit, n_rises);
    $display("set+clear %0d, clears %0d, preloads %0d (over limit %0d), resets %0d, cycles %0d",
             n_set_and_clear, n_clears, n_preloads, n_preload_over_limit, n_resets, cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_trim_bank failed");
    end
  end

  function automatic logic [SM_SETTINGS-1:0][2:0] sm_table_default();
    logic [SM_SETTINGS-1:0][2:0] value;
    for (int setting = 0; setting < SM_SETTINGS; setting++) value[setting] = 3'(setting);
    return value;
  endfunction

endmodule
