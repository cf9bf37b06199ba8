// tb_result_path: unit test of oxbow_result_path against a reference of the
// specification's record layout, drop rule, drop counter and exact FIFO
// occupancy model, with nominal, throttled and stalled sinks, counter
// clears, a real slot schedule and reset in operation. Seed: +seed=N.
module tb_result_path #(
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
  localparam unit_sched_t SCHED = unit_sched(NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned SLOT_CYC = spec_slot_cyc(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned FRAME_BUSY = spec_frame_busy(
      NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS, SYNC_OFS
  );
  localparam int unsigned C_DISCONNECT = spec_c_disconnect(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned C_PUSH_OFS = C_DISCONNECT + SPEC_PUSH_OFS_AFTER;
  localparam int unsigned C_PUSH_DLY = C_DISCONNECT + SPEC_PUSH_DLY_AFTER;
  localparam int unsigned T_FRAME_START = SPEC_T_FRAME_START;
  localparam int unsigned CH_W = SPEC_CH_W;
  localparam int unsigned SET_W = 2;  // record setting field 37:36
  localparam int unsigned TAPS_W = 4;  // record taps field 19:16
  localparam int unsigned FRAME_NUM_W = 16;  // frame number modulo 2^16
  localparam int unsigned DROP_CNT_W = 16;  // DROP_CNT 15:0
  localparam int unsigned REC_W = 64;  // one record beat

  // ---------------------------------------------------------------------------
  // Clocking and run length
  // ---------------------------------------------------------------------------
  localparam int unsigned HALF_PERIOD = 10;  // time units; only the ratios matter
  localparam int unsigned DRIVE_DELAY = 1;  // inputs change just after an edge
  localparam int unsigned RESET_ASSERT_DELAY = 3;  // asynchronous, between edges
  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned RESET_JITTER = 2_000;  // random spread of a phase's reset cycle

  // Record fields and their bit positions (specification, record layout)
  localparam int unsigned REC_FRAME_LSB = 48;
  localparam int unsigned REC_FRAME_W = 16;
  localparam int unsigned REC_CHANNEL_LSB = 44;
  localparam int unsigned REC_CHANNEL_W = 4;
  localparam int unsigned REC_KIND_BIT = 43;
  localparam int unsigned REC_STATUS_LSB = 40;
  localparam int unsigned REC_STATUS_W = 3;
  localparam int unsigned REC_DROP_BIT = 39;
  localparam int unsigned REC_FREE_RUN_BIT = 38;
  localparam int unsigned REC_SETTING_LSB = 36;
  localparam int unsigned REC_SETTING_W = 2;
  localparam int unsigned REC_SIGN_BIT = 35;
  localparam int unsigned REC_BETA_LSB = 20;
  localparam int unsigned REC_TAPS_LSB = 16;
  localparam int unsigned REC_TAPS_W = 4;

  localparam int unsigned NUM_OFS_STATUS = 5;  // OK .. STUCK_LOW
  localparam int unsigned NUM_DLY_STATUS = 5;  // OK .. EARLY_FINISH
  localparam logic [DROP_CNT_W-1:0] DROP_CNT_SAT = '1;
  localparam int unsigned PERCENT = 100;
  localparam int unsigned FRAME_START_PCT = 2;  // gap cycles that start a new frame
  localparam int unsigned MASK_ALL_PCT = 50;  // frames with every channel enabled
  localparam int unsigned SCHEDULE_TAIL = 64;  // idle cycles after the schedule's last slot

  // Test phases, each with its own sink and push pattern
  typedef enum int unsigned {
    PHASE_NOMINAL,    // sink always ready, sparse pushes
    PHASE_RANDOM,     // sink ready half the time, dense pushes
    PHASE_THROTTLED,  // sink rarely ready, pushes back to back: drops
    PHASE_CLEAR,      // throttled, with frequent DROP_CNT clears
    PHASE_SATURATE,   // sink stalled, a push every cycle: DROP_CNT saturates
    PHASE_SCHEDULE,   // the real slot schedule of one frame, random sink
    PHASE_DRAIN,      // sink ready, no pushes: the FIFO empties
    PHASE_DONE
  } phase_e;

  typedef struct {
    int unsigned cycles;
    int unsigned ready_pct;
    int unsigned gap_max;    // idle cycles between a slot's delay push and the next
    int unsigned clr_pct;    // DROP_CNT clear probability per cycle
    int unsigned reset_at;   // cycle of the phase with a reset in operation, 0 = none
  } phase_cfg_t;

  function automatic phase_cfg_t phase_cfg(phase_e phase);
    case (phase)
      PHASE_NOMINAL:
      return '{cycles: 20_000, ready_pct: 100, gap_max: 40, clr_pct: 0, reset_at: 0};
      PHASE_RANDOM:
      return '{cycles: 30_000, ready_pct: 50, gap_max: 6, clr_pct: 0, reset_at: 17_011};
      PHASE_THROTTLED:
      return '{cycles: 30_000, ready_pct: 8, gap_max: 3, clr_pct: 0, reset_at: 23_003};
      PHASE_CLEAR:
      return '{cycles: 20_000, ready_pct: 10, gap_max: 2, clr_pct: 5, reset_at: 0};
      PHASE_SATURATE:
      return '{cycles: 70_000, ready_pct: 0, gap_max: 0, clr_pct: 0, reset_at: 0};
      PHASE_SCHEDULE:
      return
      '{cycles: FRAME_BUSY + SCHEDULE_TAIL, ready_pct: 70, gap_max: 0, clr_pct: 0, reset_at: 0}
      ;
      PHASE_DRAIN:
      return
      '{cycles: 2 * FIFO_DEPTH + 8, ready_pct: 100, gap_max: 0, clr_pct: 0, reset_at: 0}
      ;
      default: return '{cycles: 0, ready_pct: 100, gap_max: 0, clr_pct: 0, reset_at: 0};
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                          clk_i;
  logic                          rst_ni;
  timebase_t                     tb_i;
  cfg_t                          cfg_i;
  frame_state_t                  frame_i;
  ofs_result_t                   ofs_result_i;
  dly_result_t                   dly_result_i;
  logic         [     REC_W-1:0] st_data_o;
  logic                          st_valid_o;
  logic                          st_ready_i;
  logic         [DROP_CNT_W-1:0] drop_cnt_o;
  logic                          drop_cnt_clr_i;
  logic                          drop_event_o;
  logic                          error_event_o;

  // Parameters of the unit, passed once the RTL units take them

  oxbow_result_path #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tb_i          (tb_i),
      .cfg_i         (cfg_i),
      .frame_i       (frame_i),
      .ofs_result_i  (ofs_result_i),
      .dly_result_i  (dly_result_i),
      .st_data_o     (st_data_o),
      .st_valid_o    (st_valid_o),
      .st_ready_i    (st_ready_i),
      .drop_cnt_o    (drop_cnt_o),
      .drop_cnt_clr_i(drop_cnt_clr_i),
      .drop_event_o  (drop_event_o),
      .error_event_o (error_event_o)
  );

  initial begin
    clk_i = 1'b0;
    forever #(HALF_PERIOD) clk_i = ~clk_i;
  end

  // ---------------------------------------------------------------------------
  // Reference model state (values just before the coming edge)
  // ---------------------------------------------------------------------------
  logic [REC_W-1:0] model_fifo[$];  // every record held, the bus head first
  bit model_head;  // a record is on the bus
  bit model_drop_pending;
  logic [DROP_CNT_W-1:0] model_drop_cnt;

  int unsigned error_count;
  int unsigned cycle_count;

  // Scoreboard statistics; the test requires each to be reached
  int unsigned stat_accepted;
  int unsigned stat_accepted_ofs;
  int unsigned stat_accepted_dly;
  int unsigned stat_flagged;
  int unsigned stat_drops;
  int unsigned stat_drop_at_pop;
  int unsigned stat_sat_drops;
  int unsigned stat_clr_with_drop;
  int unsigned stat_clears;
  int unsigned stat_errors_built;
  int unsigned stat_resets;
  int unsigned stat_masked_push;
  int unsigned stat_next_cycle_bus;

  // Previous edge, for the Avalon-ST hold check
  bit prev_valid_stall;
  logic [REC_W-1:0] prev_data;

  function automatic void fail(string what);
    error_count++;
    if (error_count <= 20) begin
      $display("ERROR cycle %0d: %s", cycle_count, what);
    end
  endfunction

  // The record of the specification, built field by field from the bit table
  function automatic logic [REC_W-1:0] expected_record(bit is_delay, bit drop_flag);
    logic [REC_W-1:0] rec;
    rec = '0;
    rec[REC_FRAME_LSB+:REC_FRAME_W] = frame_i.frame_num;
    rec[REC_CHANNEL_LSB+:REC_CHANNEL_W] = REC_CHANNEL_W'(tb_i.slot_idx);
    rec[REC_KIND_BIT] = is_delay;
    rec[REC_DROP_BIT] = drop_flag;
    rec[REC_FREE_RUN_BIT] = frame_i.free_run;
    if (is_delay) begin
      rec[REC_STATUS_LSB+:REC_STATUS_W] = dly_result_i.status;
      rec[REC_TAPS_LSB+:REC_TAPS_W] = dly_result_i.taps;
    end else begin
      rec[REC_STATUS_LSB+:REC_STATUS_W] = ofs_result_i.status;
      rec[REC_SETTING_LSB+:REC_SETTING_W] = ofs_result_i.setting;
      rec[REC_SIGN_BIT] = ofs_result_i.sign;
      rec[REC_BETA_LSB+:DAC_BITS] = ofs_result_i.beta;
    end
    return rec;
  endfunction

  function automatic bit ofs_status_error(ofs_status_e status);
    return (status == OFS_NO_SOLUTION) || (status == OFS_STUCK_HIGH) || (status == OFS_STUCK_LOW);
  endfunction

  function automatic bit dly_status_error(dly_status_e status);
    return (status == DLY_BUBBLE) || (status == DLY_INCOMPLETE) || (status == DLY_EARLY_FINISH);
  endfunction

  function automatic void model_reset();
    model_fifo.delete();
    model_head = 1'b0;
    model_drop_pending = 1'b0;
    model_drop_cnt = '0;
    prev_valid_stall = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // One edge: compare the DUT with the model (values just before the edge),
  // then advance the model across the edge
  // ---------------------------------------------------------------------------
  function automatic void check_and_step();
    bit push_ofs;
    bit push_dly;
    bit push;
    bit drop;
    bit stored;
    bit pop;
    bit head_kept;
    int unsigned count;
    int unsigned waiting;
    bit error_built;
    logic [REC_W-1:0] rec;

    push_ofs = tb_i.push_ofs && cfg_i.ofs_mask[tb_i.slot_idx];
    push_dly = tb_i.push_dly && cfg_i.dly_mask[tb_i.slot_idx];
    push = push_ofs || push_dly;
    if ((tb_i.push_ofs || tb_i.push_dly) && !push) begin
      stat_masked_push++;
    end
    count = model_fifo.size();
    pop = model_head && st_ready_i;
    drop = push && (count == FIFO_DEPTH);
    stored = push && !drop;
    error_built = (push_ofs && ofs_status_error(ofs_result_i.status)) ||
        (push_dly && dly_status_error(dly_result_i.status));

    // Outputs
    if (st_valid_o !== model_head) begin
      fail($sformatf("st_valid_o %b, expected %b (count %0d)", st_valid_o, model_head, count));
    end else if (model_head && (st_data_o !== model_fifo[0])) begin
      fail($sformatf("st_data_o %h, expected %h", st_data_o, model_fifo[0]));
    end
    if (prev_valid_stall && (!st_valid_o || (st_data_o !== prev_data))) begin
      fail("valid or data changed while not accepted");
    end
    if (drop_cnt_o !== model_drop_cnt) begin
      fail($sformatf("drop_cnt_o %0d, expected %0d", drop_cnt_o, model_drop_cnt));
    end
    if (drop_event_o !== drop) begin
      fail($sformatf("drop_event_o %b, expected %b (count %0d)", drop_event_o, drop, count));
    end
    if (error_event_o !== error_built) begin
      fail($sformatf("error_event_o %b, expected %b", error_event_o, error_built));
    end

    // Statistics
    if (pop) begin
      stat_accepted++;
      if (model_fifo[0][REC_KIND_BIT]) stat_accepted_dly++;
      else stat_accepted_ofs++;
      if (model_fifo[0][REC_DROP_BIT]) stat_flagged++;
    end
    if (drop) begin
      stat_drops++;
      if (pop) stat_drop_at_pop++;
      if (model_drop_cnt == DROP_CNT_SAT) stat_sat_drops++;
      if (drop_cnt_clr_i) stat_clr_with_drop++;
    end
    if (drop_cnt_clr_i) stat_clears++;
    if (error_built) stat_errors_built++;

    // Occupancy model of the specification (flow control)
    waiting   = count - int'(model_head);
    head_kept = model_head && !pop;
    if (pop) begin
      void'(model_fifo.pop_front());
    end
    if (stored) begin
      rec = expected_record(push_dly, model_drop_pending);
      model_fifo.push_back(rec);
    end
    model_head = head_kept || (waiting > 0);
    if (stored && (count == 0)) begin
      stat_next_cycle_bus++;
    end

    // Pending drop flag: set by a drop, carried and cleared by the next store
    if (drop) begin
      model_drop_pending = 1'b1;
    end else if (stored) begin
      model_drop_pending = 1'b0;
    end

    // DROP_CNT: saturating; a clear and a drop at the same edge give one
    if (drop_cnt_clr_i) begin
      model_drop_cnt = DROP_CNT_W'(drop);
    end else if (drop && (model_drop_cnt != DROP_CNT_SAT)) begin
      model_drop_cnt = model_drop_cnt + DROP_CNT_W'(1);
    end

    prev_valid_stall = st_valid_o && !st_ready_i;
    prev_data = st_data_o;
  endfunction

  // During reset every output of the unit is at its reset value
  function automatic void check_in_reset();
    if (st_valid_o !== 1'b0) fail("st_valid_o not 0 in reset");
    if (st_data_o !== '0) fail("st_data_o not 0 in reset");
    if (drop_cnt_o !== '0) fail("drop_cnt_o not 0 in reset");
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    PUSH_GAP,  // between slots' reports
    PUSH_OFS,  // slot cycle C_PUSH_OFS
    PUSH_DLY   // slot cycle C_PUSH_DLY
  } push_state_e;

  push_state_e push_state;
  int unsigned gap_left;
  logic [CH_W-1:0] next_slot;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(PERCENT - 1, 0) < pct;
  endfunction

  function automatic void randomize_results();
    ofs_result_i.status = ofs_status_e'($urandom_range(NUM_OFS_STATUS - 1, 0));
    ofs_result_i.beta = DAC_BITS'($urandom());
    ofs_result_i.sign = 1'($urandom());
    ofs_result_i.setting = SET_W'($urandom_range(SM_SETTINGS - 1, 0));
    dly_result_i.status = dly_status_e'($urandom_range(NUM_DLY_STATUS - 1, 0));
    dly_result_i.taps = TAPS_W'($urandom_range(TDC_TAPS, 0));
  endfunction

  // A new frame: new number and free-run flag; masks mostly all on
  function automatic void new_frame(bit all_enabled);
    frame_i.frame_num = frame_i.frame_num + FRAME_NUM_W'(1);
    frame_i.free_run = 1'($urandom());
    frame_i.busy = 1'b1;
    if (all_enabled || chance(MASK_ALL_PCT)) begin
      cfg_i.ofs_mask = '1;
      cfg_i.dly_mask = '1;
    end else begin
      cfg_i.ofs_mask = NUM_CH'($urandom());
      cfg_i.dly_mask = NUM_CH'($urandom());
    end
  endfunction

  // Compressed schedule: each slot's offset and delay pushes on consecutive
  // cycles as in the slot, with a random gap between slots
  function automatic void drive_compressed(phase_cfg_t pcfg, bit all_enabled);
    tb_i = '0;
    case (push_state)
      PUSH_GAP: begin
        if (gap_left == 0) begin
          tb_i = slot_timebase(SCHED, int'(next_slot), C_PUSH_OFS, 1'b0);
          push_state = PUSH_OFS;
        end else begin
          gap_left--;
          if (chance(FRAME_START_PCT)) begin
            tb_i.frame_start = 1'b1;
            new_frame(all_enabled);
          end
          randomize_results();
        end
      end
      PUSH_OFS: begin
        tb_i = slot_timebase(SCHED, int'(next_slot), C_PUSH_DLY, 1'b0);
        push_state = PUSH_DLY;
      end
      default: begin
        next_slot = (next_slot == CH_W'(NUM_CH - 1)) ? '0 : next_slot + CH_W'(1);
        gap_left  = $urandom_range(pcfg.gap_max, 0);
        randomize_results();
        if (gap_left == 0) begin
          tb_i = slot_timebase(SCHED, int'(next_slot), C_PUSH_OFS, 1'b0);
          push_state = PUSH_OFS;
        end else begin
          gap_left--;
          push_state = PUSH_GAP;
        end
      end
    endcase
  endfunction

  // Real schedule: frame time t of the edge the timebase describes
  function automatic void drive_schedule(int unsigned frame_t);
    int unsigned slot;
    int unsigned cyc;
    tb_i = '0;
    if (frame_t == T_FRAME_START) begin
      tb_i.frame_start = 1'b1;
      new_frame(1'b0);
    end
    if ((frame_t >= SYNC_OFS) && (frame_t < FRAME_BUSY)) begin
      slot = (frame_t - SYNC_OFS) / SLOT_CYC;
      cyc  = (frame_t - SYNC_OFS) % SLOT_CYC;
      tb_i = slot_timebase(SCHED, slot, cyc, 1'b0);
      // results valid from C_DISCONNECT + 2 to the next connect
      if (cyc == C_DISCONNECT + 2) randomize_results();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  int unsigned seed;
  phase_e phase;
  phase_cfg_t pcfg;
  int unsigned phase_cycle;
  int unsigned reset_cycle;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_result_path: seed %0d, FIFO_DEPTH %0d", seed, FIFO_DEPTH);

    error_count = 0;
    cycle_count = 0;
    tb_i = '0;
    cfg_i = '0;
    cfg_i.ofs_mask = '1;
    cfg_i.dly_mask = '1;
    frame_i = '0;
    ofs_result_i = '0;
    dly_result_i = '0;
    st_ready_i = 1'b0;
    drop_cnt_clr_i = 1'b0;
    push_state = PUSH_GAP;
    gap_left = 0;
    next_slot = '0;
    randomize_results();
    model_reset();

    // a real falling edge, so the asynchronous reset acts from random state
    rst_ni = 1'b1;
    #(DRIVE_DELAY) rst_ni = 1'b0;
    #(DRIVE_DELAY);
    check_in_reset();
    repeat (RESET_CYCLES) begin
      @(posedge clk_i);
      check_in_reset();
    end
    #(DRIVE_DELAY) rst_ni = 1'b1;

    for (phase = PHASE_NOMINAL; phase != PHASE_DONE; phase = phase_e'(phase + 1)) begin
      pcfg = phase_cfg(phase);
      reset_cycle = (pcfg.reset_at == 0) ? 0 : pcfg.reset_at + $urandom_range(RESET_JITTER, 0);
      if (phase == PHASE_SATURATE) begin
        // every push counts: more drops than DROP_CNT can hold
        cfg_i.ofs_mask = '1;
        cfg_i.dly_mask = '1;
      end
      $display("phase %s: %0d cycles", phase.name(), pcfg.cycles);
      for (phase_cycle = 0; phase_cycle < pcfg.cycles; phase_cycle++) begin
        @(posedge clk_i);
        cycle_count++;
        check_and_step();
        if ((reset_cycle != 0) && (phase_cycle == reset_cycle)) begin
          // Reset in operation, asserted between edges: outputs clear at once
          #(RESET_ASSERT_DELAY) rst_ni = 1'b0;
          stat_resets++;
          #(DRIVE_DELAY);
          check_in_reset();
          model_reset();
          repeat (RESET_CYCLES) begin
            @(posedge clk_i);
            check_in_reset();
          end
          #(DRIVE_DELAY) rst_ni = 1'b1;
        end else begin
          #(DRIVE_DELAY);
        end
        // inputs for the next edge
        st_ready_i = chance(pcfg.ready_pct);
        drop_cnt_clr_i = chance(pcfg.clr_pct);
        case (phase)
          PHASE_SCHEDULE: drive_schedule(phase_cycle + 1);
          PHASE_DRAIN: tb_i = '0;
          default: drive_compressed(pcfg, phase == PHASE_SATURATE);
        endcase
      end
    end
    @(posedge clk_i);
    check_and_step();
    if (model_fifo.size() != 0) fail("FIFO not empty after the drain");

    $display("accepted %0d (offset %0d, delay %0d), flagged %0d, drops %0d", stat_accepted,
             stat_accepted_ofs, stat_accepted_dly, stat_flagged, stat_drops);
    $display("drops at a pop %0d, drops at saturation %0d, clears %0d (with a drop %0d)",
             stat_drop_at_pop, stat_sat_drops, stat_clears, stat_clr_with_drop);
    $display("error records %0d, masked pushes %0d, resets %0d, empty-FIFO stores %0d",
             stat_errors_built, stat_masked_push, stat_resets, stat_next_cycle_bus);

    // A run that did not reach a case it is meant to check fails
    if (stat_accepted_ofs == 0 || stat_accepted_dly == 0) fail("no record of one kind accepted");
    if (stat_flagged == 0) fail("no flagged record accepted");
    if (stat_drop_at_pop == 0) fail("no drop at the edge of an acceptance");
    if (stat_sat_drops == 0) fail("DROP_CNT never saturated");
    if (stat_clr_with_drop == 0) fail("no DROP_CNT clear at a drop edge");
    if (stat_resets == 0) fail("no reset in operation");
    if (stat_errors_built == 0) fail("no error record");
    if (stat_masked_push == 0) fail("no masked push");
    if (stat_next_cycle_bus == 0) fail("no store into an empty FIFO");

    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
      $fatal(1, "tb_result_path failed");
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk_i);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_result_path hung");
  end

endmodule
