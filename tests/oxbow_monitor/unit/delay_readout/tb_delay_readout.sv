// tb_delay_readout: self-checking unit test of oxbow_delay_readout against a
// reference of the finish timing, timeout and thermometer decode, written from
// the specification. Drives the timebase, asynchronous finish pins and codes
// for every channel, and checks each enabled slot's result in its valid window.
module tb_delay_readout #(
    parameter int unsigned NUM_CH = 16,
    parameter int unsigned DAC_BITS = 10,
    parameter int unsigned SETTLE_CYC = 16,
    parameter int unsigned SM_SETTINGS = 4,
    parameter int unsigned TDC_TAPS = 8
);
  import oxbow_monitor_pkg::*;
  import oxbow_unit_tb_pkg::*;

  // Derived figures of the specification (section 2, reset values of 9.3)
  localparam unit_sched_t SCHED = unit_sched(NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned STEPS = spec_steps(DAC_BITS, SM_SETTINGS);
  localparam int unsigned SLOT_CYC = spec_slot_cyc(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned C_CONNECT = SPEC_C_CONNECT;
  localparam int unsigned C_DISCONNECT = spec_c_disconnect(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned SYNC_LAT = SPEC_SYNC_LAT;
  localparam int unsigned T_FRAME_START = SPEC_T_FRAME_START;
  localparam int unsigned TAPS_W = 4;  // record taps field 19:16
  localparam int unsigned TIMEOUT_W = SPEC_TIMEOUT_W;

  // ---------------------------------------------------------------------------
  // Test constants
  // ---------------------------------------------------------------------------
  localparam int unsigned CLK_HALF = 10;  // time units; one cycle is 20
  localparam int unsigned TB_SETUP = 1;  // timebase changes just after an edge
  localparam int unsigned PIN_SPAN = 14;  // pins change somewhere in the cycle
  localparam int unsigned CHECK_AT = 18;  // result sampled just before the next edge
  localparam int unsigned WATCHDOG_CYC = 3_000_000;
  localparam int unsigned MIN_FRAMES = 14;
  localparam int unsigned MAX_FRAMES = 60;
  localparam int unsigned MAX_PRINTED = 20;

  localparam int unsigned CODE_COUNT = 1 << TDC_TAPS;
  localparam logic [TDC_TAPS-1:0] CODE_ALL_ONES = '1;

  // Specification figures of the readout (section 6.2), in slot cycles
  localparam int unsigned FINISH_LAT = SYNC_LAT;  // finish seen at c is the pin at c - 2
  localparam int unsigned EARLY_CHECK_C = 2;
  localparam int unsigned FIRST_CAPTURE_C = EARLY_CHECK_C + 1;
  localparam int unsigned CAPTURE_DELAY = 1;  // capture one edge after the finish is seen
  localparam int unsigned TIMEOUT_LIMIT = C_DISCONNECT - 2;  // 1310
  localparam int unsigned TIMEOUT_REG_MAX = (1 << TIMEOUT_W) - 1;
  localparam int unsigned RESULT_VALID_C = C_DISCONNECT + 2;  // 1314
  // Frame gap between the last slot and slot 0 of the next frame
  localparam int unsigned GAP_MIN = 8;
  localparam int unsigned GAP_MAX = 300;
  localparam int unsigned FRAME_START_EDGE = T_FRAME_START;
  // Reset in operation
  localparam int unsigned RESET_MIN_CYC = 2;
  localparam int unsigned RESET_MAX_CYC = 9;
  localparam int unsigned RESET_FRAMES = 3;  // frames interrupted by a reset

  typedef enum int {
    SC_CODE,    // finish at a random edge, code from the all-codes sweep
    SC_MET,     // finish first seen exactly at the timeout edge
    SC_MISSED,  // finish first seen one edge after the timeout edge
    SC_EARLY,   // finish high at the edge at which the enable rose
    SC_NEVER,   // finish never rises
    SC_FIRST,   // finish rises at the first edge after the enable rose
    SC_GLITCH,  // finish high just before the slot, low at its first edge
    SC_PROBE,   // code valid only at the specified capture edge
    SC_COUNT
  } scenario_e;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                   clk;
  logic                                   rst_n;
  timebase_t                              timebase;
  cfg_t                                   cfg;
  logic        [NUM_CH-1:0]               dm_finish;
  logic        [NUM_CH-1:0][TDC_TAPS-1:0] dm_code;
  dly_result_t                            result;

  // Parameters of the unit, passed once the RTL units take them

  oxbow_delay_readout #(
      .NUM_CH(NUM_CH),
      .DAC_BITS(DAC_BITS),
      .SETTLE_CYC(SETTLE_CYC),
      .SM_SETTINGS(SM_SETTINGS),
      .TDC_TAPS(TDC_TAPS)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tb_i       (timebase),
      .cfg_i      (cfg),
      .dm_finish_i(dm_finish),
      .dm_code_i  (dm_code),
      .result_o   (result)
  );

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Seeded generator (xorshift32), so a seed names one stimulus exactly
  // ---------------------------------------------------------------------------
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  // Uniform in lo .. hi
  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    return lo + (rand32() % (hi - lo + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Reference from the specification (6.2 timing, 6.3 decode)
  // ---------------------------------------------------------------------------
  function automatic int unsigned timeout_edge(logic [TIMEOUT_W-1:0] dm_timeout);
    return (dm_timeout > TIMEOUT_LIMIT) ? TIMEOUT_LIMIT : int'(dm_timeout);
  endfunction

  function automatic dly_result_t decode_ref(logic [TDC_TAPS-1:0] code);
    dly_result_t expect_result;
    int unsigned ones;
    ones = 0;
    for (int i = 0; i < TDC_TAPS; i++) begin
      if (code[i]) ones++;
    end
    for (int n = 0; n < TDC_TAPS; n++) begin
      if (code == TDC_TAPS'((1 << n) - 1)) begin
        expect_result.status = DLY_OK;
        expect_result.taps   = TAPS_W'(n);
        return expect_result;
      end
    end
    if (code == CODE_ALL_ONES) begin
      expect_result.status = DLY_OVERRANGE;
      expect_result.taps   = TAPS_W'(TDC_TAPS);
    end else begin
      expect_result.status = DLY_BUBBLE;
      expect_result.taps   = TAPS_W'(ones);
    end
    return expect_result;
  endfunction

  // Pin traces of the slot's channel, indexed by the slot cycle of the
  // sampling edge
  logic [SLOT_CYC-1:0] finish_trace;
  logic [TDC_TAPS-1:0] code_trace[SLOT_CYC];

  function automatic dly_result_t slot_ref(int unsigned timeout_c, output logic captured,
                                           output logic [TDC_TAPS-1:0] captured_code);
    dly_result_t expect_result;
    captured      = 1'b0;
    captured_code = '0;
    if (finish_trace[EARLY_CHECK_C-FINISH_LAT]) begin
      expect_result.status = DLY_EARLY_FINISH;
      expect_result.taps   = '0;
      return expect_result;
    end
    for (int unsigned seen_c = FIRST_CAPTURE_C; seen_c <= timeout_c; seen_c++) begin
      if (finish_trace[seen_c-FINISH_LAT]) begin
        captured      = 1'b1;
        captured_code = code_trace[seen_c+CAPTURE_DELAY];
        return decode_ref(captured_code);
      end
    end
    expect_result.status = DLY_INCOMPLETE;
    expect_result.taps   = '0;
    return expect_result;
  endfunction

  // ---------------------------------------------------------------------------
  // Timebase of one edge (the registered timebase leads by one: the value
  // set after edge n describes edge n + 1)
  // ---------------------------------------------------------------------------
  function automatic timebase_t slot_edge(int unsigned slot, int unsigned cyc);
    timebase_t edge_tb;
    edge_tb = slot_timebase(SCHED, slot, cyc, 1'b0);
    // Outside the search the step index is a don't-care; this bench drives
    // it past the last step to show that the unit ignores it
    if (edge_tb.phase == PH_REPORT) edge_tb.step_idx = STEPS;
    return edge_tb;
  endfunction

  function automatic timebase_t idle_edge(logic frame_start);
    timebase_t edge_tb;
    edge_tb             = '0;
    edge_tb.phase       = PH_IDLE;
    edge_tb.frame_start = frame_start;
    return edge_tb;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  int unsigned errors;
  int unsigned checks;
  int unsigned cycles;
  int unsigned printed;
  int unsigned status_seen[8];
  int unsigned scenario_seen[SC_COUNT];
  logic [CODE_COUNT-1:0] code_checked;  // codes captured and checked
  logic [TDC_TAPS-1:0] sweep_codes[$];
  int unsigned clamp_checks;  // slots checked with DM_TIMEOUT above the limit
  int unsigned small_timeout_checks;  // slots checked with T < 3
  int unsigned reset_count;

  // Plan of a measured slot: how its channel's finish and code behave
  typedef struct {
    scenario_e           scenario;
    int                  rise_edge;         // pin edge of the finish rise, -1 for never
    int                  fall_edge;         // pin edge at which the finish is low again
    logic [TDC_TAPS-1:0] slot_code;
    logic                pre_connect_high;  // finish level at the edge before the connect
  } slot_plan_t;

  slot_plan_t plan;  // slot in progress
  slot_plan_t next_plan;  // next slot, fixed before its pre-connect edge
  logic measured;  // the slot in progress has its delay measurement enabled
  // Other channels: a held random level for the finish, a fresh code per edge
  logic [NUM_CH-1:0] garbage_finish;
  // Active bank load at the frame-start edge
  cfg_t next_cfg;
  logic cfg_load;

  // Expectation held from the valid edge to the next connect
  logic expect_valid;
  dly_result_t expected;
  int unsigned expect_slot;
  scenario_e expect_scenario;
  logic [TDC_TAPS-1:0] expect_code;
  logic expect_captured;

  // ---------------------------------------------------------------------------
  // One edge: set the timebase for it, drive the pins sampled at it at a
  // random point of the cycle, check the result that it samples, then let it
  // happen
  // ---------------------------------------------------------------------------
  task automatic drive_garbage(int unsigned channel);
    if (rand_range(0, 7) == 0) garbage_finish[channel] = ~garbage_finish[channel];
    dm_finish[channel] = garbage_finish[channel];
    dm_code[channel]   = TDC_TAPS'(rand32());
  endtask

  task automatic check_result();
    checks++;
    if (result !== expected) begin
      errors++;
      if (printed < MAX_PRINTED) begin
        printed++;
        $display("ERROR slot %0d (%s): result status %0d taps %0d, expected status %0d taps %0d",
                 expect_slot, expect_scenario.name(), result.status, result.taps, expected.status,
                 expected.taps);
      end
    end
  endtask

  // measured_ch: channel whose pins follow the plan (-1 none); pre_connect_ch:
  // channel whose next slot starts at the following edge (-1 none)
  task automatic run_edge(timebase_t edge_tb, int measured_ch, int unsigned cyc,
                          int pre_connect_ch);
    logic [TDC_TAPS-1:0] code_now;
    logic finish_now;
    int unsigned pin_delay;
    #(TB_SETUP);
    timebase = edge_tb;
    if (cfg_load) begin
      cfg = next_cfg;
      cfg_load = 1'b0;
    end
    pin_delay = rand_range(1, PIN_SPAN);
    #(pin_delay);
    for (int unsigned channel = 0; channel < NUM_CH; channel++) begin
      drive_garbage(channel);
    end
    if (pre_connect_ch >= 0) begin
      dm_finish[pre_connect_ch] = next_plan.pre_connect_high;
      garbage_finish[pre_connect_ch] = next_plan.pre_connect_high;
    end
    if (measured_ch >= 0) begin
      // Contract shape: the code is stable from the finish rise to the
      // disconnect, random before and after
      finish_now = (plan.rise_edge >= 0) && (int'(cyc) >= plan.rise_edge) &&
          (int'(cyc) < plan.fall_edge);
      if (plan.scenario == SC_PROBE) begin
        code_now = (int'(cyc) == plan.rise_edge + int'(FINISH_LAT + CAPTURE_DELAY)) ?
            plan.slot_code : (plan.slot_code ^ TDC_TAPS'(rand_range(1, CODE_COUNT - 1)));
      end else if ((plan.rise_edge >= 0) && (int'(cyc) >= plan.rise_edge) &&
                   (cyc <= C_DISCONNECT)) begin
        code_now = plan.slot_code;
      end else begin
        code_now = TDC_TAPS'(rand32());
      end
      dm_finish[measured_ch] = finish_now;
      dm_code[measured_ch] = code_now;
      garbage_finish[measured_ch] = finish_now;
      finish_trace[cyc] = finish_now;
      code_trace[cyc] = code_now;
    end
    #(CHECK_AT - TB_SETUP - pin_delay);
    if (expect_valid) check_result();
    @(posedge clk);
    cycles++;
  endtask

  // ---------------------------------------------------------------------------
  // Slot plan for a measured channel
  // ---------------------------------------------------------------------------
  function automatic slot_plan_t plan_slot(int unsigned timeout_c);
    slot_plan_t  new_plan;
    int unsigned pick;
    int unsigned first_rise;  // earliest pin edge that is not an early finish
    first_rise = EARLY_CHECK_C - FINISH_LAT + 1;
    pick = rand_range(0, 99);
    if (pick < 60) new_plan.scenario = SC_CODE;
    else if (pick < 67) new_plan.scenario = SC_MET;
    else if (pick < 74) new_plan.scenario = SC_MISSED;
    else if (pick < 80) new_plan.scenario = SC_EARLY;
    else if (pick < 85) new_plan.scenario = SC_NEVER;
    else if (pick < 89) new_plan.scenario = SC_FIRST;
    else if (pick < 94) new_plan.scenario = SC_GLITCH;
    else new_plan.scenario = SC_PROBE;
    // Without an edge in 3 .. T only a missed or early finish, or none, is possible
    if ((timeout_c < FIRST_CAPTURE_C) && !(new_plan.scenario inside {SC_EARLY, SC_NEVER})) begin
      new_plan.scenario = SC_MISSED;
    end

    // Half the codes outside the sweep are thermometer codes, so the timing
    // scenarios also see OK and OVERRANGE results
    if (rand32() % 2 == 1) begin
      new_plan.slot_code = TDC_TAPS'((1 << rand_range(0, TDC_TAPS)) - 1);
    end else begin
      new_plan.slot_code = TDC_TAPS'(rand32());
    end
    new_plan.pre_connect_high = rand32() % 2 == 1;
    new_plan.fall_edge = int'(C_DISCONNECT + rand_range(1, 2));
    unique case (new_plan.scenario)
      SC_CODE: begin
        if (sweep_codes.size() > 0) new_plan.slot_code = sweep_codes.pop_front();
        new_plan.rise_edge = rand_range(first_rise, timeout_c - FINISH_LAT);
      end
      SC_MET:   new_plan.rise_edge = int'(timeout_c - FINISH_LAT);
      SC_MISSED: begin
        if (timeout_c < FIRST_CAPTURE_C) begin
          new_plan.rise_edge = rand_range(first_rise, TIMEOUT_LIMIT);
        end else begin
          new_plan.rise_edge = int'(timeout_c - FINISH_LAT + 1);
        end
      end
      SC_EARLY: new_plan.rise_edge = 0;
      SC_NEVER: new_plan.rise_edge = -1;
      SC_FIRST: new_plan.rise_edge = first_rise;
      SC_GLITCH: begin
        new_plan.pre_connect_high = 1'b1;
        new_plan.rise_edge = rand_range(first_rise, timeout_c - FINISH_LAT);
      end
      default: begin  // SC_PROBE
        new_plan.rise_edge = rand_range(first_rise, timeout_c - FINISH_LAT);
      end
    endcase
    return new_plan;
  endfunction

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  task automatic apply_reset();
    int unsigned hold_cyc;
    hold_cyc = rand_range(RESET_MIN_CYC, RESET_MAX_CYC);
    // Asynchronous assertion inside a cycle; the timebase source resets too
    #(rand_range(2, 2 * CLK_HALF - 2));
    rst_n = 1'b0;
    timebase = '0;
    expect_valid = 1'b0;
    reset_count++;
    #1;
    if ($isunknown(result)) begin
      errors++;
      $display("ERROR result unknown in reset");
    end
    repeat (hold_cyc) begin
      @(posedge clk);
      cycles++;
      #(TB_SETUP);
      for (int unsigned channel = 0; channel < NUM_CH; channel++) drive_garbage(channel);
    end
    #(rand_range(2, 2 * CLK_HALF - 4));
    rst_n = 1'b1;
    @(posedge clk);
    cycles++;
  endtask

  // Runs one frame; with reset_at_slot >= 0 a reset cuts it at that slot and
  // cycle and the rest of the frame is abandoned
  task automatic run_frame(logic [TIMEOUT_W-1:0] dm_timeout, logic [NUM_CH-1:0] dly_mask,
                           int reset_at_slot, int unsigned reset_at_cyc);
    int unsigned gap;
    int unsigned timeout_c;
    int measured_ch;
    int pre_ch;
    timeout_c = timeout_edge(dm_timeout);
    gap = rand_range(GAP_MIN, GAP_MAX);

    // Garbage in the active bank fields that the readout must ignore
    next_cfg = cfg_t'({rand32(), rand32(), rand32(), rand32(), rand32()});
    next_cfg.dm_timeout = dm_timeout;
    next_cfg.dly_mask = dly_mask;

    for (int unsigned gap_edge = 0; gap_edge < gap; gap_edge++) begin
      // The active bank changes at the frame-start edge
      if (gap_edge == FRAME_START_EDGE + 1) cfg_load = 1'b1;
      pre_ch = -1;
      if ((gap_edge == gap - 1) && dly_mask[0]) begin
        next_plan = plan_slot(timeout_c);
        pre_ch = 0;
      end
      run_edge(idle_edge(gap_edge == FRAME_START_EDGE), -1, 0, pre_ch);
    end

    for (int unsigned slot = 0; slot < NUM_CH; slot++) begin
      measured = dly_mask[slot];
      if (measured) plan = next_plan;
      measured_ch  = measured ? int'(slot) : -1;
      finish_trace = '0;
      for (int unsigned cyc = 0; cyc < SLOT_CYC; cyc++) begin
        if ((int'(slot) == reset_at_slot) && (cyc == reset_at_cyc)) begin
          // The slot is abandoned: its sweep code goes back to the queue
          if (measured && (plan.scenario == SC_CODE) && (cyc <= RESULT_VALID_C)) begin
            sweep_codes.push_back(plan.slot_code);
          end
          apply_reset();
          return;
        end
        if ((cyc == RESULT_VALID_C) && measured) begin
          expected = slot_ref(timeout_c, expect_captured, expect_code);
          expect_valid = 1'b1;
          expect_slot = slot;
          expect_scenario = plan.scenario;
        end
        pre_ch = -1;
        if ((cyc == SLOT_CYC - 1) && (slot + 1 < NUM_CH) && dly_mask[slot+1]) begin
          next_plan = plan_slot(timeout_c);
          pre_ch = int'(slot) + 1;
        end
        run_edge(slot_edge(slot, cyc), measured_ch, cyc, pre_ch);
        // Tally what the first check of the window covered
        if ((cyc == RESULT_VALID_C) && measured) begin
          scenario_seen[plan.scenario]++;
          status_seen[expected.status]++;
          if (dm_timeout > TIMEOUT_LIMIT) clamp_checks++;
          if (timeout_c < FIRST_CAPTURE_C) small_timeout_checks++;
          if (expect_captured) code_checked[expect_code] = 1'b1;
        end
        // The expectation holds up to and including the next connect edge
        if (cyc == C_CONNECT) expect_valid = 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    cycles = 0;
    wait (cycles >= WATCHDOG_CYC);
    $display("ERROR watchdog: %0d cycles without finishing", cycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int unsigned frame;
    int unsigned reset_frames[RESET_FRAMES];
    logic [TIMEOUT_W-1:0] directed_timeouts[$];
    logic [TIMEOUT_W-1:0] dm_timeout;
    logic [NUM_CH-1:0] dly_mask;
    logic [TDC_TAPS-1:0] swap;
    int unsigned swap_idx;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed == 0) ? 32'h1234_5678 : seed;
    $display("tb_delay_readout: seed %0d", seed);

    errors = 0;
    checks = 0;
    printed = 0;
    reset_count = 0;
    clamp_checks = 0;
    small_timeout_checks = 0;
    code_checked = '0;
    expect_valid = 1'b0;
    garbage_finish = '0;
    foreach (status_seen[i]) status_seen[i] = 0;
    foreach (scenario_seen[i]) scenario_seen[i] = 0;

    // Every code once, in a seeded order
    for (int unsigned code_val = 0; code_val < CODE_COUNT; code_val++) begin
      sweep_codes.push_back(TDC_TAPS'(code_val));
    end
    for (int unsigned i = CODE_COUNT - 1; i > 0; i--) begin
      swap_idx = rand_range(0, i);
      swap = sweep_codes[i];
      sweep_codes[i] = sweep_codes[swap_idx];
      sweep_codes[swap_idx] = swap;
    end

    // Timeouts: reset value, above the limit (clamped), at the small end
    directed_timeouts = '{
        TIMEOUT_W'(TIMEOUT_LIMIT),
        TIMEOUT_W'(TIMEOUT_REG_MAX),
        TIMEOUT_W'(TIMEOUT_LIMIT + 1),
        TIMEOUT_W'(FIRST_CAPTURE_C),
        TIMEOUT_W'(EARLY_CHECK_C),
        TIMEOUT_W'(0),
        TIMEOUT_W'(TIMEOUT_LIMIT - 1)
    };
    for (int unsigned i = 0; i < RESET_FRAMES; i++) begin
      reset_frames[i] = rand_range(directed_timeouts.size(), MIN_FRAMES - 1);
    end

    rst_n = 1'b0;
    timebase = '0;
    cfg = '0;
    dm_finish = '0;
    dm_code = '0;
    repeat (3) @(posedge clk);
    #(CLK_HALF);
    rst_n = 1'b1;
    @(posedge clk);

    frame = 0;
    while ((frame < MIN_FRAMES || sweep_codes.size() > 0) && frame < MAX_FRAMES) begin
      int reset_slot;
      int unsigned reset_cyc;
      if (frame < directed_timeouts.size()) begin
        dm_timeout = directed_timeouts[frame];
      end else begin
        unique case (rand_range(
            0, 9
        ))
          0, 1, 2, 3: dm_timeout = TIMEOUT_W'(TIMEOUT_LIMIT);
          4, 5, 6: dm_timeout = TIMEOUT_W'(rand_range(FIRST_CAPTURE_C, TIMEOUT_LIMIT));
          7, 8: dm_timeout = TIMEOUT_W'(rand_range(TIMEOUT_LIMIT + 1, TIMEOUT_REG_MAX));
          default: dm_timeout = TIMEOUT_W'(rand_range(0, FIRST_CAPTURE_C));
        endcase
      end
      // Most channels measured; the others only carry garbage
      dly_mask   = NUM_CH'(rand32() | rand32() | rand32());
      reset_slot = -1;
      reset_cyc  = 0;
      foreach (reset_frames[i]) begin
        if (reset_frames[i] == frame) begin
          reset_slot = rand_range(0, NUM_CH - 1);
          reset_cyc  = rand_range(0, SLOT_CYC - 1);
        end
      end
      run_frame(dm_timeout, dly_mask, reset_slot, reset_cyc);
      frame++;
    end

    // Completeness of the stimulus: a check that did not run is a failure
    for (int unsigned code_val = 0; code_val < CODE_COUNT; code_val++) begin
      if (!code_checked[code_val]) begin
        errors++;
        $display("ERROR code 0x%02h never captured and checked", code_val);
      end
    end
    for (int i = 0; i < SC_COUNT; i++) begin
      if (scenario_seen[i] == 0) begin
        errors++;
        $display("ERROR scenario %s never checked", scenario_e'(i));
      end
    end
    foreach (status_seen[i]) begin
      if (i <= DLY_EARLY_FINISH && status_seen[i] == 0) begin
        errors++;
        $display("ERROR status %0d never expected", i);
      end
    end
    if (clamp_checks == 0 || small_timeout_checks == 0 || reset_count == 0) begin
      errors++;
      $display("ERROR clamp %0d, small timeout %0d, resets %0d: a class was not exercised",
               clamp_checks, small_timeout_checks, reset_count);
    end

    $display("frames %0d, cycles %0d, result checks %0d, resets %0d", frame, cycles, checks,
             reset_count);
    $display("expected status counts: OK %0d OVERRANGE %0d BUBBLE %0d INCOMPLETE %0d EARLY %0d",
             status_seen[DLY_OK], status_seen[DLY_OVERRANGE], status_seen[DLY_BUBBLE],
             status_seen[DLY_INCOMPLETE], status_seen[DLY_EARLY_FINISH]);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("errors %0d", errors);
      $display("TEST FAILED");
      $fatal(1, "tb_delay_readout failed");
    end
  end

endmodule
