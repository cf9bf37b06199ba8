// tb_offset_search: self-checking unit testbench of oxbow_offset_search. A
// detector plant and a cycle-free reference search, both written from the
// specification, check the β/S/SM drive of every step and the slot outcome.

module tb_offset_search #(
    parameter int unsigned NUM_CH = 16,
    parameter int unsigned DAC_BITS = 10,
    parameter int unsigned SETTLE_CYC = 16,
    parameter int unsigned SM_SETTINGS = 4
);
  import oxbow_monitor_pkg::*;
  import oxbow_unit_tb_pkg::*;

  // Derived figures of the specification (section 2, reset values of 9.3)
  localparam unit_sched_t SCHED = unit_sched(NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned STEP_CYC = SETTLE_CYC;
  localparam int unsigned STEPS = spec_steps(DAC_BITS, SM_SETTINGS);
  localparam int unsigned SLOT_CYC = spec_slot_cyc(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned C_CONNECT = SPEC_C_CONNECT;
  localparam int unsigned C_FIRST_STEP = SPEC_C_FIRST_STEP;
  localparam int unsigned C_DISCONNECT = spec_c_disconnect(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned SET_W = 2;  // record setting field 37:36
  localparam int unsigned PERIOD_W = SPEC_PERIOD_W;
  localparam int unsigned TIMEOUT_W = SPEC_TIMEOUT_W;
  localparam logic [DAC_BITS-1:0] FLOOR_CODE_RST = DAC_BITS'(spec_floor_code_rst(DAC_BITS));
  localparam logic [15:0] SM_TABLE_RST = SPEC_SM_TABLE_RST;

  localparam int unsigned CLK_HALF = 10;
  localparam int unsigned DRIVE_DELAY = 1;
  localparam longint WATCHDOG_CYC = 4_000_000;
  localparam int unsigned DEFAULT_RANDOM_SLOTS = 400;
  localparam int unsigned MAX_ERRORS_SHOWN = 30;
  localparam int unsigned MAX_GAP_CYC = 30;
  localparam int unsigned SELF_CHECK_OFFSETS = 4000;
  // The instrument contract: nine cycles after a change of β, S or SM before
  // the first possible sample; the pin is garbage at the eight edges before.
  localparam int unsigned SETTLE_GARBAGE_EDGES = 8;
  // Sample positions in the step (spec 4.2): c0+9 .. c0+13 at SETTLE_CYC = 16
  localparam int unsigned SAMPLE_ONLY_1 = spec_sample_last(SETTLE_CYC);
  localparam int unsigned SAMPLE_FIRST_3 = SAMPLE_ONLY_1 - 2;
  localparam int unsigned SAMPLE_FIRST_5 = SAMPLE_ONLY_1 - 4;
  localparam logic [DAC_BITS-1:0] CODE_FULL = '1;
  localparam int CODE_FULL_INT = (1 << DAC_BITS) - 1;
  // Full code of the last setting, in setting-0 codes (8,184 by default)
  localparam int FULL_LAST_INT = CODE_FULL_INT * (1 << (SM_SETTINGS - 1));
  // Plant units: offsets in 1/8 LSB (1.25 uV), so every gain of 2^-a with
  // a <= 3 keeps the residual exact
  localparam int OFS_PER_LSB = 8;
  localparam int OFS_MIN_Q = 168;  // 0.21 mV
  localparam int OFS_MAX_Q = 56000;  // 70 mV
  localparam int OFS_CHOPPER_Q = 72000;  // 90 mV
  localparam real NOISE_SIGMA_LSB = 0.5;

  typedef enum int {
    PLANT_NORMAL,
    PLANT_STUCK_HIGH,
    PLANT_STUCK_LOW,
    PLANT_CHOPPER  // SM2 = 1 also inverts the seen offset
  } plant_mode_e;

  typedef enum int {
    DRIVE_PLANT,        // comp_i from the plant on the unit's β/S/SM, garbage after changes
    DRIVE_PLANT_NOISE,  // as DRIVE_PLANT with Gaussian noise on every sampled cycle
    DRIVE_FORCED        // decisions chosen by the test, on exactly the sample edges
  } drive_mode_e;

  typedef struct packed {
    logic [DAC_BITS-1:0] beta;
    logic                sign;
    logic [2:0]          sm;
  } dac_drive_t;

  typedef struct {
    plant_mode_e plant;
    drive_mode_e drive;
    int          ofs_q;
  } slot_case_t;

  logic clk;
  logic rst_n;
  timebase_t tb_drive;
  cfg_t cfg_drive;
  logic comp;
  logic [DAC_BITS-1:0] dac_beta;
  logic dac_sign;
  logic [2:0] sm_out;
  ofs_result_t result;

  int unsigned seed;
  int unsigned errors;
  bit checking;
  bit dont_care_zero;
  longint cycles;

  // Current slot
  slot_case_t cur_case;
  bit slot_enabled;  // an enabled slot is in progress
  bit pins[SLOT_CYC];  // comp_i sampled at slot cycle c
  bit forced_pattern[SLOT_CYC];
  bit decisions[STEPS];
  dac_drive_t exp_drive[STEPS];
  ofs_result_t exp_result;
  bit result_window;  // result_o must hold window_result
  ofs_result_t window_result;
  dac_drive_t last_drive;
  int unsigned garbage_left;

  // Statistics
  int unsigned slots_checked;
  int unsigned status_count[8];
  int unsigned found_count[SM_SETTINGS][2];
  int unsigned filter_count[4];
  int unsigned forced_slots;
  int unsigned noise_slots;
  int unsigned disabled_slots;
  int unsigned resets;
  longint steps_checked;

  // Parameters of the unit, passed once the RTL units take them

  oxbow_offset_search #(
      .DAC_BITS(DAC_BITS),
      .SETTLE_CYC(SETTLE_CYC),
      .SM_SETTINGS(SM_SETTINGS)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .tb_i      (tb_drive),
      .cfg_i     (cfg_drive),
      .comp_i    (comp),
      .dac_beta_o(dac_beta),
      .dac_sign_o(dac_sign),
      .sm_o      (sm_out),
      .result_o  (result)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  task automatic report_error(input string what);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) begin
      $display("ERROR cycle %0d slot %0d c %0d: %s", cycles, tb_drive.slot_idx, tb_drive.slot_cyc,
               what);
    end
  endtask

  // The timebase (spec 4.2) comes from oxbow_unit_tb_pkg; its undefined
  // fields are random unless +tb_dc_zero.

  // The SM_TABLE register keeps 4 bits per setting; the active bank 3.
  function automatic logic [SM_SETTINGS-1:0][2:0] default_sm_table();
    logic [SM_SETTINGS-1:0][2:0] table_value;
    for (int unsigned setting = 0; setting < SM_SETTINGS; setting++) begin
      table_value[setting] = SM_TABLE_RST[4*setting+:3];
    end
    return table_value;
  endfunction

  // ---------------------------------------------------------------------------
  // Plant (spec 5.4): LSB 10 uV, gain 2^-(SM1 + 2 SM2), SM3 inverts,
  // comp = residual > 0 with sigma = +1 for S = 0 and -1 for S = 1.
  // ---------------------------------------------------------------------------
  function automatic real gaussian();
    real uniform_a;
    real uniform_b;
    uniform_a = (real'($urandom()) + 1.0) / 4294967297.0;
    uniform_b = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(uniform_a)) * $cos(2.0 * 3.14159265358979 * uniform_b);
  endfunction

  function automatic bit plant_comp(input plant_mode_e plant, input int ofs_q,
                                    input logic [DAC_BITS-1:0] beta, input logic sign,
                                    input logic [2:0] sm, input real noise_lsb);
    int  atten;
    bit  invert;
    real seen_lsb;
    real residual;
    if (plant == PLANT_STUCK_HIGH) return 1'b1;
    if (plant == PLANT_STUCK_LOW) return 1'b0;
    atten = int'(sm[0]) + 2 * int'(sm[1]);
    invert = sm[2] ^ ((plant == PLANT_CHOPPER) && sm[1]);
    seen_lsb = real'(ofs_q) / real'(OFS_PER_LSB) / real'(1 << atten);
    if (invert) seen_lsb = -seen_lsb;
    residual = sign ? (seen_lsb + real'(beta)) : (seen_lsb - real'(beta));
    return (residual + noise_lsb) > 0.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference search (spec 5.1, 5.3), cycle-free: the trial of every step and
  // the outcome, from the plant or from a given decision per step.
  // ---------------------------------------------------------------------------
  function automatic void reference_search(input bit from_plant, input slot_case_t slot_case,
                                           input cfg_t cfg);
    int unsigned                step;
    bit                         found;
    bit                         all_ones;
    bit                         all_zeros;
    bit                         all_codes_zero;
    bit                         decision;
    logic        [DAC_BITS-1:0] code;
    logic        [DAC_BITS-1:0] trial;
    logic        [DAC_BITS-1:0] found_code;
    logic                       found_sign;
    int unsigned                found_setting;
    step = 0;
    found = 1'b0;
    all_ones = 1'b1;
    all_zeros = 1'b1;
    all_codes_zero = 1'b1;
    found_code = '0;
    found_sign = 1'b0;
    found_setting = 0;
    code = '0;
    for (int unsigned setting = 0; setting < SM_SETTINGS; setting++) begin
      for (int unsigned sign = 0; sign < 2; sign++) begin
        code = '0;
        for (int bit_num = DAC_BITS - 1; bit_num >= 0; bit_num--) begin
          if (found) begin
            exp_drive[step] = '{found_code, found_sign, cfg.sm_table[found_setting]};
          end else begin
            trial = code | (DAC_BITS'(1) << bit_num);
            exp_drive[step] = '{trial, sign[0], cfg.sm_table[setting]};
            decision = from_plant ? plant_comp(slot_case.plant, slot_case.ofs_q, trial, sign[0],
                                               cfg.sm_table[setting], 0.0) : decisions[step];
            all_ones = all_ones && decision;
            all_zeros = all_zeros && !decision;
            if (decision != sign[0]) code = trial;
          end
          step++;
        end
        if (!found) begin
          if (code != '0) all_codes_zero = 1'b0;
          if (code != '0 && code != CODE_FULL) begin
            found = 1'b1;
            found_code = code;
            found_sign = sign[0];
            found_setting = setting;
          end
        end
      end
    end
    if (found && found_setting == 0 && found_code < cfg.floor_code) begin
      exp_result = '{OFS_BELOW_FLOOR, found_code, found_sign, SET_W'(found_setting)};
    end else if (found) begin
      exp_result = '{OFS_OK, found_code, found_sign, SET_W'(found_setting)};
    end else if (all_codes_zero) begin
      exp_result = '{OFS_BELOW_FLOOR, '0, 1'b0, '0};
    end else if (all_ones) begin
      exp_result = '{OFS_STUCK_HIGH, code, 1'b1, SET_W'(SM_SETTINGS - 1)};
    end else if (all_zeros) begin
      exp_result = '{OFS_STUCK_LOW, code, 1'b1, SET_W'(SM_SETTINGS - 1)};
    end else begin
      exp_result = '{OFS_NO_SOLUTION, code, 1'b1, SET_W'(SM_SETTINGS - 1)};
    end
  endfunction

  // The reference must give the closed form of spec 5.4 for the plain plant
  // and the default table: code ceil(x) - 1 (S = 0) or floor(-x) (S = 1) in the
  // first setting where that code is strictly inside the range.
  task automatic reference_self_check();
    slot_case_t  check_case;
    cfg_t        check_cfg;
    int unsigned setting;
    int          code_q;
    int          scaled_q;
    int          mismatches;
    mismatches = 0;
    check_cfg = '0;
    check_cfg.sm_table = default_sm_table();
    check_cfg.floor_code = FLOOR_CODE_RST;
    check_case.plant = PLANT_NORMAL;
    check_case.drive = DRIVE_PLANT;
    for (int unsigned offset_num = 0; offset_num < SELF_CHECK_OFFSETS; offset_num++) begin
      check_case.ofs_q = $urandom_range(OFS_MAX_Q + 10000);
      if ($urandom_range(1)) check_case.ofs_q = -check_case.ofs_q;
      reference_search(1'b1, check_case, check_cfg);
      code_q = -1;
      for (setting = 0; setting < SM_SETTINGS; setting++) begin
        // x * 8 / 2^m, in eighths of an LSB
        scaled_q = (check_case.ofs_q >= 0 ? check_case.ofs_q : -check_case.ofs_q);
        if (check_case.ofs_q > 0) begin
          // ceil(x) - 1 for x = scaled_q / (8 * 2^m)
          code_q = (scaled_q + OFS_PER_LSB * (1 << setting) - 1) / (OFS_PER_LSB * (1 << setting)) - 1;
        end else begin
          code_q = scaled_q / (OFS_PER_LSB * (1 << setting));
        end
        if (code_q > int'(CODE_FULL)) code_q = int'(CODE_FULL);
        if (code_q > 0 && code_q < int'(CODE_FULL)) break;
      end
      if (setting < SM_SETTINGS) begin
        if (!(exp_result.status inside {OFS_OK, OFS_BELOW_FLOOR}) ||
            int'(exp_result.beta) != code_q || exp_result.sign != (check_case.ofs_q < 0) ||
            int'(exp_result.setting) != int'(setting)) begin
          mismatches++;
        end
      end else if (exp_result.status inside {OFS_OK}) begin
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      report_error($sformatf("reference search disagrees with the closed form %0d times", mismatches
                   ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Decision filter (spec 4.2, 5.2): majority of the pin values captured at
  // the sample edges of the step.
  // ---------------------------------------------------------------------------
  function automatic int unsigned first_sample(input filter_e filter);
    case (filter)
      FILT_1:  return SAMPLE_ONLY_1;
      FILT_3:  return SAMPLE_FIRST_3;
      default: return SAMPLE_FIRST_5;
    endcase
  endfunction

  function automatic bit decision_from_pins(input int unsigned step, input filter_e filter);
    int unsigned step_c0;
    int unsigned ones;
    int unsigned samples;
    step_c0 = C_FIRST_STEP + step * STEP_CYC;
    ones = 0;
    samples = SAMPLE_ONLY_1 - first_sample(filter) + 1;
    for (int unsigned pos = first_sample(filter); pos <= SAMPLE_ONLY_1; pos++) begin
      ones += int'(pins[step_c0+pos]);
    end
    return (2 * ones > samples);
  endfunction

  // Forced decisions: the sample edges carry a majority for the decision
  // (often the narrowest), every other edge of the step the opposite value.
  function automatic void build_forced_pattern(input filter_e filter);
    int unsigned step_c0;
    int unsigned samples;
    int unsigned agreeing;
    int unsigned placed;
    int unsigned pos;
    samples = SAMPLE_ONLY_1 - first_sample(filter) + 1;
    for (int unsigned cyc = 0; cyc < SLOT_CYC; cyc++) forced_pattern[cyc] = $urandom_range(1);
    for (int unsigned step = 0; step < STEPS; step++) begin
      step_c0 = C_FIRST_STEP + step * STEP_CYC;
      for (int unsigned step_cyc = 0; step_cyc < STEP_CYC; step_cyc++) begin
        forced_pattern[step_c0+step_cyc] = !decisions[step];
      end
      agreeing = samples / 2 + 1;
      if ($urandom_range(3) == 0) agreeing = $urandom_range(samples / 2 + 1, samples);
      placed = 0;
      while (placed < agreeing) begin
        pos = step_c0 + first_sample(filter) + $urandom_range(samples - 1);
        if (forced_pattern[pos] != decisions[step]) begin
          forced_pattern[pos] = decisions[step];
          placed++;
        end
      end
    end
  endfunction

  // Decisions that make searches end at 0, at full code or anywhere, so that
  // finds land in every setting and sign and some slots find nothing.
  function automatic void random_decisions();
    int unsigned search_kind;
    for (int unsigned search = 0; search < 2 * SM_SETTINGS; search++) begin
      search_kind = $urandom_range(5);
      for (int unsigned bit_step = 0; bit_step < DAC_BITS; bit_step++) begin
        case (search_kind)
          0, 1: decisions[search*DAC_BITS+bit_step] = search[0];  // clears every bit: code 0
          2: decisions[search*DAC_BITS+bit_step] = !search[0];  // keeps every bit: full code
          default: decisions[search*DAC_BITS+bit_step] = $urandom_range(1);
        endcase
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at the falling edge: the timebase still holds the edge just passed.
  // ---------------------------------------------------------------------------
  task automatic check_edge();
    dac_drive_t  expected;
    dac_drive_t  got;
    int unsigned cyc;
    int unsigned step;
    cycles++;
    if (cycles > WATCHDOG_CYC) begin
      $display("ERROR: watchdog expired after %0d cycles", cycles);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
    expected = '0;
    got = '{dac_beta, dac_sign, sm_out};
    if (!rst_n) begin
      slot_enabled  = 1'b0;
      result_window = 1'b0;
    end else if (tb_drive.in_slot) begin
      cyc = tb_drive.slot_cyc;
      if (tb_drive.connect) result_window = 1'b0;
      // Noisy plant: at each step start and at the disconnect, the decision
      // of the step just ended comes from the pins at its sample edges; the
      // decisions so far fix the trial of this step and the outcome.
      if (slot_enabled && cur_case.drive == DRIVE_PLANT_NOISE && cyc > C_FIRST_STEP &&
          cyc <= C_DISCONNECT && (cyc - C_FIRST_STEP) % STEP_CYC == 0) begin
        step = (cyc - C_FIRST_STEP) / STEP_CYC;
        decisions[step-1] = decision_from_pins(step - 1, cfg_drive.filter);
        reference_search(1'b0, cur_case, cfg_drive);
      end
      if (slot_enabled && cyc >= C_FIRST_STEP && cyc < C_DISCONNECT) begin
        step = (cyc - C_FIRST_STEP) / STEP_CYC;
        expected = exp_drive[step];
        if ((cyc - C_FIRST_STEP) % STEP_CYC == 0) steps_checked++;
      end
      if (slot_enabled && cyc == C_DISCONNECT + 2) begin
        result_window = 1'b1;
        window_result = exp_result;
        slots_checked++;
        status_count[exp_result.status]++;
        if (exp_result.status inside {OFS_OK, OFS_BELOW_FLOOR} && exp_result.beta != '0) begin
          found_count[exp_result.setting][exp_result.sign]++;
        end
      end
    end
    if (got !== expected) begin
      report_error($sformatf(
                   "beta/sign/sm = %0d/%0d/%b, expected %0d/%0d/%b",
                   got.beta,
                   got.sign,
                   got.sm,
                   expected.beta,
                   expected.sign,
                   expected.sm
                   ));
    end
    if (result_window && result !== window_result) begin
      report_error($sformatf(
                   "result status %0d beta %0d sign %0d setting %0d, expected %0d %0d %0d %0d",
                   result.status,
                   result.beta,
                   result.sign,
                   result.setting,
                   window_result.status,
                   window_result.beta,
                   window_result.sign,
                   window_result.setting
                   ));
    end
  endtask

  always @(negedge clk) begin
    if (checking) check_edge();
  end

  function automatic cfg_t random_cfg(input bit default_table);
    cfg_t cfg;
    cfg.filter       = filter_e'($urandom_range(3));
    cfg.frame_period = PERIOD_W'($urandom());
    cfg.ofs_mask     = NUM_CH'($urandom()) | NUM_CH'($urandom()) | NUM_CH'($urandom());
    cfg.dly_mask     = NUM_CH'($urandom());
    cfg.recal_mask   = NUM_CH'($urandom());
    cfg.trim_limit   = DAC_BITS'($urandom());
    cfg.dm_timeout   = TIMEOUT_W'($urandom());
    case ($urandom_range(
        7
    ))
      0: cfg.floor_code = '0;
      1: cfg.floor_code = DAC_BITS'($urandom());
      2: cfg.floor_code = CODE_FULL;
      default: cfg.floor_code = FLOOR_CODE_RST;
    endcase
    cfg.sm_table = default_table ? default_sm_table() : (SM_SETTINGS * 3)'($urandom());
    return cfg;
  endfunction

  // Offset (in 1/8 LSB) found in setting m with the default table
  function automatic int offset_in_setting(input int unsigned setting, input bit negative);
    int low_q;
    int high_q;
    low_q = (setting == 0) ? 2 * OFS_PER_LSB :
        OFS_PER_LSB * CODE_FULL_INT * (1 << (setting - 1)) + OFS_PER_LSB;
    high_q = OFS_PER_LSB * (CODE_FULL_INT - 1) * (1 << setting);
    if (high_q > OFS_MAX_Q && low_q <= OFS_MAX_Q) high_q = OFS_MAX_Q;
    return negative ? -int'($urandom_range(low_q, high_q)) : int'($urandom_range(low_q, high_q));
  endfunction

  function automatic int random_offset();
    real log_span;
    int  magnitude;
    log_span  = $ln(real'(OFS_MAX_Q) / real'(OFS_MIN_Q));
    magnitude = int'(real'(OFS_MIN_Q) * $exp(log_span * real'($urandom()) / 4294967296.0));
    return $urandom_range(1) ? -magnitude : magnitude;
  endfunction

  function automatic slot_case_t make_case(input plant_mode_e plant, input drive_mode_e drive,
                                           input int ofs_q);
    slot_case_t slot_case;
    slot_case.plant = plant;
    slot_case.drive = drive;
    slot_case.ofs_q = ofs_q;
    return slot_case;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus plan: the directed and random parts only queue jobs (no time
  // passes); one driver process below plays the queue cycle by cycle.
  // ---------------------------------------------------------------------------
  typedef enum int {
    JOB_IDLE,  // cycles outside the slots; rst_n rises after them if release_reset
    JOB_CFG,   // a new active bank, between frames
    JOB_SLOT   // one slot; a reset at slot cycle abort_cyc (-1: none) abandons it
  } job_kind_e;

  typedef struct {
    job_kind_e   kind;
    int unsigned count;
    bit          release_reset;
    cfg_t        cfg;
    int unsigned slot;
    slot_case_t  slot_case;
    int          abort_cyc;
  } job_t;

  job_t jobs[$];

  function automatic void plan_idle(input int unsigned count, input bit release_reset);
    job_t job;
    job = '{
        kind: JOB_IDLE,
        count: count,
        release_reset: release_reset,
        cfg: '0,
        slot: 0,
        slot_case: make_case(PLANT_NORMAL, DRIVE_PLANT, 0),
        abort_cyc: -1
    };
    jobs.push_back(job);
  endfunction

  function automatic void plan_cfg(input cfg_t cfg);
    job_t job;
    job = '{
        kind: JOB_CFG,
        count: 0,
        release_reset: 1'b0,
        cfg: cfg,
        slot: 0,
        slot_case: make_case(PLANT_NORMAL, DRIVE_PLANT, 0),
        abort_cyc: -1
    };
    jobs.push_back(job);
  endfunction

  function automatic void plan_slot(input int unsigned slot, input slot_case_t slot_case,
                                    input int abort_cyc);
    job_t job;
    job = '{
        kind: JOB_SLOT,
        count: 0,
        release_reset: 1'b0,
        cfg: '0,
        slot: slot,
        slot_case: slot_case,
        abort_cyc: abort_cyc
    };
    jobs.push_back(job);
  endfunction

  // A frame of consecutive slots; the configuration changes only between
  // frames, as the active bank does at the frame start.
  function automatic void plan_frame(input cfg_t cfg, input slot_case_t cases[$],
                                     input int abort_slot);
    int unsigned first_slot;
    plan_idle($urandom_range(1, MAX_GAP_CYC), 1'b0);
    plan_cfg(cfg);
    plan_idle($urandom_range(1, MAX_GAP_CYC), 1'b0);
    first_slot = $urandom_range(NUM_CH - cases.size());
    foreach (cases[case_num]) begin
      if (case_num == abort_slot) begin
        plan_slot(first_slot + case_num, cases[case_num], $urandom_range(
                  C_FIRST_STEP, C_DISCONNECT - 1));
        return;
      end
      plan_slot(first_slot + case_num, cases[case_num], -1);
    end
  endfunction

  function automatic void plan_single_slot(input cfg_t cfg, input slot_case_t slot_case);
    slot_case_t cases[$];
    cases.push_back(slot_case);
    cfg.ofs_mask = '1;
    plan_frame(cfg, cases, -1);
  endfunction

  // Directed cases of spec 5.3 and 5.4 with the default SM table
  function automatic void plan_directed();
    cfg_t       cfg;
    slot_case_t cases     [$];
    int         corner_q  [$];
    int         floor_int;
    floor_int = int'(FLOOR_CODE_RST);
    cfg = random_cfg(1'b1);
    cfg.floor_code = FLOOR_CODE_RST;
    // Found in every setting with both signs
    for (int unsigned setting = 0; setting < SM_SETTINGS; setting++) begin
      for (int negative = 0; negative < 2; negative++) begin
        plan_single_slot(cfg, make_case(
                         PLANT_NORMAL, DRIVE_PLANT, offset_in_setting(setting, negative[0])));
      end
    end
    // Floor (200 uV), under one LSB, full code of setting 0 and of the last setting
    corner_q = '{
        150 * OFS_PER_LSB / 10,
        -150 * OFS_PER_LSB / 10,
        floor_int * OFS_PER_LSB,
        floor_int * OFS_PER_LSB + 1,
        -(floor_int - 1) * OFS_PER_LSB,
        -floor_int * OFS_PER_LSB,
        4,
        -4,
        0,
        OFS_PER_LSB,
        -OFS_PER_LSB,
        CODE_FULL_INT * OFS_PER_LSB,
        CODE_FULL_INT * OFS_PER_LSB + 1,
        (CODE_FULL_INT + 1) * OFS_PER_LSB,
        -CODE_FULL_INT * OFS_PER_LSB,
        -(CODE_FULL_INT - 1) * OFS_PER_LSB,
        FULL_LAST_INT * OFS_PER_LSB,
        FULL_LAST_INT * OFS_PER_LSB + 1,
        (FULL_LAST_INT + 316) * OFS_PER_LSB,
        -(FULL_LAST_INT + 316) * OFS_PER_LSB,
        -FULL_LAST_INT * OFS_PER_LSB,
        OFS_MIN_Q,
        -OFS_MIN_Q,
        OFS_MAX_Q,
        -OFS_MAX_Q
    };
    foreach (corner_q[corner_num]) begin
      plan_single_slot(cfg, make_case(PLANT_NORMAL, DRIVE_PLANT, corner_q[corner_num]));
    end
    // Comparator faults and the chopper fault (no solution at 90 mV)
    plan_single_slot(cfg, make_case(PLANT_STUCK_HIGH, DRIVE_PLANT, 0));
    plan_single_slot(cfg, make_case(PLANT_STUCK_LOW, DRIVE_PLANT, 0));
    plan_single_slot(cfg, make_case(PLANT_CHOPPER, DRIVE_PLANT, OFS_CHOPPER_Q));
    plan_single_slot(cfg, make_case(PLANT_CHOPPER, DRIVE_PLANT, -OFS_CHOPPER_Q));
    plan_single_slot(cfg, make_case(PLANT_CHOPPER, DRIVE_PLANT, 3000 * OFS_PER_LSB));
    // Every filter setting with decisions on exactly the sample edges
    for (int filter = 0; filter < 4; filter++) begin
      cfg.filter = filter_e'(filter);
      for (int unsigned rep = 0; rep < 6; rep++) begin
        plan_single_slot(cfg, make_case(PLANT_NORMAL, DRIVE_FORCED, 0));
      end
    end
    // Floor code extremes (1,000 LSB at 10 bits: under the full floor code)
    cfg.floor_code = '0;
    plan_single_slot(cfg, make_case(PLANT_NORMAL, DRIVE_PLANT, 5 * OFS_PER_LSB));
    cfg.floor_code = CODE_FULL;
    plan_single_slot(cfg, make_case(
                     PLANT_NORMAL, DRIVE_PLANT, (CODE_FULL_INT * 1000 / 1023) * OFS_PER_LSB));
    // A disabled channel between enabled ones: its slot leaves the drive at 0
    cfg = random_cfg(1'b1);
    cases.delete();
    for (int unsigned slot_num = 0; slot_num < 3; slot_num++) begin
      cases.push_back(make_case(PLANT_NORMAL, DRIVE_PLANT, random_offset()));
    end
    cfg.ofs_mask = '1;
    cfg.ofs_mask[NUM_CH-2] = 1'b0;
    plan_idle(5, 1'b0);
    plan_cfg(cfg);
    plan_idle(5, 1'b0);
    for (int unsigned slot_num = 0; slot_num < 3; slot_num++) begin
      plan_slot(NUM_CH - 3 + slot_num, cases[slot_num], -1);
    end
    // Reset in the middle of a search, then a clean slot
    cases.delete();
    cases.push_back(make_case(PLANT_NORMAL, DRIVE_PLANT, random_offset()));
    cfg.ofs_mask = '1;
    plan_frame(cfg, cases, 0);
    plan_single_slot(cfg, make_case(PLANT_NORMAL, DRIVE_PLANT, random_offset()));
  endfunction

  function automatic void plan_random(input int unsigned total);
    cfg_t        cfg;
    slot_case_t  cases      [$];
    slot_case_t  slot_case;
    int unsigned done_slots;
    int          abort_slot;
    done_slots = 0;
    while (done_slots < total) begin
      cfg = random_cfg($urandom_range(3) != 0);
      cases.delete();
      for (int unsigned slot_num = $urandom_range(1, 4); slot_num > 0; slot_num--) begin
        case ($urandom_range(
            19
        ))
          0: slot_case = make_case(PLANT_STUCK_HIGH, DRIVE_PLANT, 0);
          1: slot_case = make_case(PLANT_STUCK_LOW, DRIVE_PLANT, 0);
          2: slot_case = make_case(PLANT_CHOPPER, DRIVE_PLANT, random_offset());
          3, 4, 5: slot_case = make_case(PLANT_NORMAL, DRIVE_FORCED, 0);
          6, 7: slot_case = make_case(PLANT_NORMAL, DRIVE_PLANT_NOISE, random_offset());
          8: slot_case = make_case(PLANT_NORMAL, DRIVE_PLANT, $urandom_range(40) - 20);
          default: slot_case = make_case(PLANT_NORMAL, DRIVE_PLANT, random_offset());
        endcase
        cases.push_back(slot_case);
      end
      abort_slot = ($urandom_range(15) == 0) ? int'($urandom_range(cases.size() - 1)) : -1;
      plan_frame(cfg, cases, abort_slot);
      done_slots += cases.size();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver: inputs change just after the falling edge, one cycle per pass.
  // ---------------------------------------------------------------------------

  // comp_i for the coming edge at slot cycle cyc
  function automatic bit comp_value(input int unsigned cyc);
    dac_drive_t now_drive;
    real        noise;
    now_drive = '{dac_beta, dac_sign, sm_out};
    if (now_drive != last_drive) garbage_left = SETTLE_GARBAGE_EDGES;
    last_drive = now_drive;
    if (cur_case.drive == DRIVE_FORCED) return forced_pattern[cyc];
    if (garbage_left > 0) begin
      garbage_left--;
      return $urandom_range(1);
    end
    noise = (cur_case.drive == DRIVE_PLANT_NOISE) ? NOISE_SIGMA_LSB * gaussian() : 0.0;
    return plant_comp(
        cur_case.plant, cur_case.ofs_q, now_drive.beta, now_drive.sign, now_drive.sm, noise
    );
  endfunction

  // The reference of a slot, before its first cycle
  function automatic void start_slot(input int unsigned slot, input slot_case_t slot_case);
    cur_case = slot_case;
    if (slot_case.drive == DRIVE_FORCED) begin
      random_decisions();
      build_forced_pattern(cfg_drive.filter);
      forced_slots++;
    end else if (slot_case.drive == DRIVE_PLANT_NOISE) begin
      noise_slots++;
    end
    reference_search(slot_case.drive != DRIVE_FORCED, slot_case, cfg_drive);
    if (cfg_drive.ofs_mask[slot]) filter_count[cfg_drive.filter]++;
    else disabled_slots++;
  endfunction

  // The queue, played in order. An idle pass drives an idle edge; a slot pass
  // drives slot cycle cyc of the job at the head of the queue.
  task automatic drive_jobs();
    job_t        job;
    int unsigned cyc;
    bit          have_job;
    have_job = 1'b0;
    cyc = 0;
    while (have_job || jobs.size() != 0) begin
      if (!have_job) begin
        job = jobs.pop_front();
        have_job = 1'b1;
        cyc = 0;
        if (job.kind == JOB_CFG) begin
          cfg_drive = job.cfg;
          have_job  = 1'b0;
          continue;
        end
        if (job.kind == JOB_SLOT) start_slot(job.slot, job.slot_case);
      end
      if (job.kind == JOB_IDLE && cyc == job.count) begin
        if (job.release_reset) rst_n = 1'b1;
        have_job = 1'b0;
        continue;
      end
      @(negedge clk);
      #(DRIVE_DELAY);
      if (job.kind == JOB_IDLE) begin
        tb_drive   = idle_timebase(SCHED, !dont_care_zero);
        comp       = $urandom_range(1);
        last_drive = '{dac_beta, dac_sign, sm_out};
      end else begin
        tb_drive = slot_timebase(SCHED, job.slot, cyc, !dont_care_zero);
        if (cyc == C_CONNECT) slot_enabled = cfg_drive.ofs_mask[job.slot];
        comp = comp_value(cyc);
        pins[cyc] = comp;
        if (int'(cyc) == job.abort_cyc) begin
          // An arbitrary point between two edges
          if ($urandom_range(1)) #(CLK_HALF / 2);
          else #(CLK_HALF + CLK_HALF / 2);
          rst_n = 1'b0;
          resets++;
          #(DRIVE_DELAY);
          if (dac_beta !== '0 || dac_sign !== 1'b0 || sm_out !== '0) begin
            report_error("beta/sign/sm not 0 at once when reset asserts");
          end
          // The timebase is reset with the unit; the reset spans rising edges.
          job = '{
              kind: JOB_IDLE,
              count: $urandom_range(2, 6),
              release_reset: 1'b1,
              cfg: '0,
              slot: 0,
              slot_case: cur_case,
              abort_cyc: -1
          };
          cyc = 0;
          continue;
        end
      end
      cyc++;
      if (job.kind == JOB_SLOT && cyc == SLOT_CYC) have_job = 1'b0;
    end
  endtask

  initial begin
    int unsigned random_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", random_count)) random_count = DEFAULT_RANDOM_SLOTS;
    dont_care_zero = $test$plusargs("tb_dc_zero");
    void'($urandom(seed));
    $display("tb_offset_search: seed %0d, %0d random slots after the directed ones", seed,
             random_count);
    errors = 0;
    cycles = 0;
    garbage_left = 0;
    slot_enabled = 1'b0;
    result_window = 1'b0;
    checking = 1'b0;
    reference_self_check();
    rst_n = 1'b1;
    comp = 1'b0;
    tb_drive = idle_timebase(SCHED, !dont_care_zero);
    cfg_drive = random_cfg(1'b1);
    last_drive = '0;
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    checking = 1'b1;
    plan_idle(3, 1'b1);
    plan_directed();
    plan_random(random_count);
    plan_idle(10, 1'b0);
    $display("%0d jobs queued", jobs.size());
    drive_jobs();
    $display("slots checked %0d (%0d forced, %0d noisy), disabled %0d, resets %0d, steps %0d",
             slots_checked, forced_slots, noise_slots, disabled_slots, resets, steps_checked);
    $display("status OK %0d BELOW_FLOOR %0d NO_SOLUTION %0d STUCK_HIGH %0d STUCK_LOW %0d",
             status_count[OFS_OK], status_count[OFS_BELOW_FLOOR], status_count[OFS_NO_SOLUTION],
             status_count[OFS_STUCK_HIGH], status_count[OFS_STUCK_LOW]);
    for (int unsigned setting = 0; setting < SM_SETTINGS; setting++) begin
      $display("found in setting %0d: S=0 %0d, S=1 %0d", setting, found_count[setting][0],
               found_count[setting][1]);
      if (found_count[setting][0] == 0 || found_count[setting][1] == 0) begin
        report_error("a setting and sign was never found");
      end
    end
    $display("slots per filter setting: %0d %0d %0d %0d", filter_count[0], filter_count[1],
             filter_count[2], filter_count[3]);
    for (int status = 0; status <= int'(OFS_STUCK_LOW); status++) begin
      if (status_count[status] == 0) report_error("an outcome status was never produced");
    end
    if (resets == 0 || disabled_slots == 0) report_error("no reset or disabled slot");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1, "tb_offset_search failed");
    end
  end

endmodule
