// tb_frame_sched: self-checking unit testbench of oxbow_frame_sched. A
// reference of the frame states, events and timebase, written from the
// specification, is compared with the unit at every edge while syncs, enable,
// frame period and reset are driven through directed and random frames.
// Frames are spaced by FRAME_SPACING or more (4.3): a sync at t >=
// FRAME_SPACING starts a frame inside the current one's tail, whose frame
// start waits for the last slot's records (c = C_SLOT_DONE). Where SYNC_OFS
// >= FRAME_CYC, FRAME_SPACING = SYNC_OFS + 1: the next frame's reference edge
// comes after the current frame's slot 0 connect, its later slots after it.

module tb_frame_sched #(
    parameter int unsigned NUM_CH = 16,
    parameter int unsigned DAC_BITS = 10,
    parameter int unsigned SETTLE_CYC = 16,
    parameter int unsigned SM_SETTINGS = 4,
    parameter int unsigned SYNC_OFS = 256,
    // Parameters of oxbow_monitor that frame_sched does not take: accepted so
    // that a configuration line of tests/cases/oxbow_monitor/configs.list
    // applies to this bench as it is
    parameter int unsigned TDC_TAPS = 8,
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
  localparam int unsigned FRAME_CYC = spec_frame_cyc(NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned T_FRAME_START = SPEC_T_FRAME_START;
  // FRAME_SPACING = max(FRAME_CYC, SYNC_OFS + 1), the shortest
  // frame spacing (section 2)
  localparam int unsigned FRAME_SPACING = (SYNC_OFS >= FRAME_CYC) ? SYNC_OFS + 1 : FRAME_CYC;
  // C_SLOT_DONE = C_PUSH_DLY + 1 = C_DISCONNECT + 6: a slot's records are pushed
  localparam int unsigned C_SLOT_DONE = spec_c_disconnect(DAC_BITS, SETTLE_CYC, SM_SETTINGS) + 6;
  localparam int unsigned SYNC_LAT = SPEC_SYNC_LAT;
  localparam int unsigned FRAME_NUM_W = 16;  // frame number modulo 2^16
  localparam int unsigned PERIOD_W = SPEC_PERIOD_W;
  localparam logic [PERIOD_W-1:0] FRAME_PERIOD_RST = PERIOD_W'(SPEC_FRAME_PERIOD_RST);

  localparam int unsigned CLK_HALF = 10;
  localparam int unsigned DRIVE_DELAY = 1;
  localparam longint WATCHDOG_CYC = 6_000_000;
  localparam int unsigned DEFAULT_FRAMES = 36;
  localparam int unsigned MAX_ERRORS_SHOWN = 30;
  localparam longint FB = longint'(FRAME_BUSY);
  localparam longint FS = longint'(FRAME_SPACING);
  localparam longint SLOT_TAIL = longint'(SLOT_CYC) - longint'(C_SLOT_DONE);
  localparam longint NO_VARIATION_REF = 64'd1 << 40;
  // Early pulses stay this far from each other and from the busy-window end
  localparam int unsigned PULSE_SPACING = 12;
  localparam int unsigned MAX_PULSE_LEN = 8;
  // Enable changes stay this far from every sync decision and deadline
  localparam int unsigned ENABLE_GUARD = 6;
  // Spans of the ENABLE cleared in a busy window, scaled to short frames: the
  // early pulses after it and the toggle's gap (1,000 at the defaults), the
  // earliest clear (300) and the latest (FRAME_SPACING - 3 spans)
  localparam int STOP_SPAN = (FRAME_SPACING / 8 < 1000) ? int'(FRAME_SPACING / 8) : 1000;
  localparam int STOP_T_LO = (STOP_SPAN < 300) ? STOP_SPAN : 300;
  localparam int STOP_T_HI = int'(FRAME_SPACING) - 3 * STOP_SPAN;
  // Latest sync of a virtual frame's first kind (t = 3 + up to 400)
  localparam int VIRTUAL_SYNC_HI = (FRAME_SPACING / 2 < 400) ? int'(FRAME_SPACING / 2) : 400;

  // Ways a frame ends (what the stimulus does after its early pulses)
  typedef enum int {
    END_SYNC_RANDOM,     // sync at a random t in FRAME_SPACING .. P - 1
    END_SYNC_EARLIEST,   // sync exactly at t = FRAME_SPACING (earliest frame start)
    END_SYNC_IN_TAIL,    // sync at a random t in FRAME_SPACING .. FRAME_BUSY - 1
    END_SYNC_AT_BUSY,    // sync exactly at t = FRAME_BUSY
    END_SYNC_AT_P,       // sync exactly at the deadline edge t = P
    END_MISSING,         // no sync: free-running frame at t = P
    END_MISSING_CLAMP,   // FRAME_PERIOD < FRAME_SPACING, no sync: free run at FRAME_SPACING
    END_MISSING_LATE,    // no sync, then a sync at t = 1 of the free-running frame
    END_STRADDLE,        // long pulse rising at t = FRAME_SPACING - 1 (early), then none
    END_STOP_IN_WAIT,    // ENABLE cleared after the busy window, set again later
    END_STOP_IN_BUSY,    // ENABLE cleared in the busy window; STOPPED at its end
    END_TOGGLE_IN_BUSY,  // ENABLE cleared and set again inside the busy window
    END_RESET,           // reset in operation
    END_KINDS
  } frame_end_e;

  logic                           clk;
  logic                           rst_n;
  logic                           sync;
  logic                           enable;
  logic         [   PERIOD_W-1:0] frame_period;
  timebase_t                      tb_out;
  frame_state_t                   frame_out;
  logic                           sync_early;
  logic                           sync_missing;

  int unsigned                    seed;
  int unsigned                    errors;
  bit                             checking;

  // Reference state, updated for each edge just after it
  longint                         edge_num;  // index of the last rising edge
  bit                             ref_active;  // WAIT or BUSY (else STOPPED or reset)
  bit                             ref_real;  // the current frame has slots
  longint                         ref_start;  // reference edge (t = 0) of the current frame
  longint                         ref_fs_edge;  // its frame-start edge (4.3)
  bit                             ref_tail;  // the previous frame's busy window runs on
  longint                         ref_tail_start;  // its reference edge
  bit                             ref_frame_free;  // current frame started by the deadline
  bit                             ref_stopped;
  bit                             ref_free_run;
  logic         [FRAME_NUM_W-1:0] ref_frame_num;
  bit                             sync_prev;
  bit                             rise_prev;  // rising sync sampled at the previous edge
  bit                             accept_pending;  // that rise was not in a busy window
  int unsigned                    ref_frames;  // frames started since the test began

  // Expected outputs after the last edge
  timebase_t                      exp_tb;
  frame_state_t                   exp_frame;
  bit                             exp_early;
  bit                             exp_missing;

  // Statistics
  longint                         connects_checked;
  longint                         connects_expected;
  longint                         max_variation;
  int unsigned                    count_sync_frames;
  int unsigned                    count_free_frames;
  int unsigned                    count_early;
  int unsigned                    count_sync_at_p;
  int unsigned                    count_stops;
  int unsigned                    count_resets;
  int unsigned                    count_clamped;
  int unsigned                    count_deferred;
  int unsigned                    count_tail_frames;
  int unsigned                    count_early_last;  // syncs at t = FRAME_SPACING - 1, early
  int unsigned                    count_sync_at_spacing;  // syncs accepted at t = FRAME_SPACING
  int unsigned                    count_free_at_spacing;  // clamped free-run at t = FRAME_SPACING
  longint                         slot0_connects;  // slot 0 connects at t = SYNC_OFS of their frame

  // Parameters of the unit, passed once the RTL units take them

  oxbow_frame_sched #(
      .NUM_CH(NUM_CH),
      .DAC_BITS(DAC_BITS),
      .SETTLE_CYC(SETTLE_CYC),
      .SM_SETTINGS(SM_SETTINGS),
      .SYNC_OFS(SYNC_OFS)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .sync_i        (sync),
      .enable_i      (enable),
      .frame_period_i(frame_period),
      .tb_o          (tb_out),
      .frame_o       (frame_out),
      .sync_early_o  (sync_early),
      .sync_missing_o(sync_missing)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  task automatic report_error(input string what);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) begin
      $display("ERROR edge %0d (t = %0d): %s", edge_num, edge_num - ref_start, what);
    end
  endtask

  function automatic longint clamped_period(input logic [PERIOD_W-1:0] period);
    return (longint'(period) < FS) ? FS : longint'(period);
  endfunction

  // ---------------------------------------------------------------------------
  // Timebase of one edge from its frame time (spec 4.2)
  // ---------------------------------------------------------------------------
  // Slot fields from the previous frame's tail, else the current frame (their
  // slots never overlap); frame_start at the current frame's frame-start edge
  function automatic timebase_t frame_timebase(input longint at_edge);
    timebase_t frame_tb;
    longint    frame_t;
    frame_tb = idle_timebase(SCHED, 1'b0);
    frame_t  = -1;
    if (ref_tail && at_edge - ref_tail_start >= longint'(SYNC_OFS) && at_edge - ref_tail_start < FB)
      frame_t = at_edge - ref_tail_start;
    else if (ref_real && at_edge - ref_start >= longint'(SYNC_OFS) && at_edge - ref_start < FB)
      frame_t = at_edge - ref_start;
    if (frame_t >= 0) begin
      frame_tb = slot_timebase(SCHED, int'((frame_t - SYNC_OFS) / SLOT_CYC),
                               int'((frame_t - SYNC_OFS) % SLOT_CYC), 1'b0);
    end
    frame_tb.frame_start = ref_real && (at_edge == ref_fs_edge);
    return frame_tb;
  endfunction

  // LIVE.RUNNING after an edge: the current frame from its frame-start edge,
  // or the previous one's tail, up to t = FRAME_BUSY + 1
  function automatic bit ref_running(input longint at_edge);
    return (ref_real && at_edge >= ref_fs_edge && at_edge - ref_start <= FB + SYNC_LAT - 1) ||
        (ref_tail && at_edge - ref_tail_start <= FB + SYNC_LAT - 1);
  endfunction

  // Slot and step fields are defined only in a slot and in the search phase.
  function automatic bit timebase_matches(input timebase_t got, input timebase_t expected);
    timebase_t got_cmp;
    timebase_t exp_cmp;
    got_cmp = got;
    exp_cmp = expected;
    if (!expected.in_slot) begin
      got_cmp.slot_idx = '0;
      got_cmp.slot_cyc = '0;
      exp_cmp.slot_idx = '0;
      exp_cmp.slot_cyc = '0;
    end
    if (expected.phase != PH_SEARCH) begin
      got_cmp.step_idx  = '0;
      got_cmp.step_cyc  = '0;
      exp_cmp.step_idx  = '0;
      exp_cmp.step_cyc  = '0;
      got_cmp.step_set  = '0;
      got_cmp.step_sign = '0;
      got_cmp.step_bit  = '0;
      exp_cmp.step_set  = '0;
      exp_cmp.step_sign = '0;
      exp_cmp.step_bit  = '0;
    end
    return got_cmp === exp_cmp;
  endfunction

  function automatic string timebase_text(input timebase_t tb_value);
    return $sformatf(
        "start %b in_slot %b phase %0d slot %0d cyc %0d conn %b step_start %b step %0d stcyc %0d disc %b pofs %b pdly %b trim %b",
        tb_value.frame_start,
        tb_value.in_slot,
        tb_value.phase,
        tb_value.slot_idx,
        tb_value.slot_cyc,
        tb_value.connect,
        tb_value.step_start,
        tb_value.step_idx,
        tb_value.step_cyc,
        tb_value.disconnect,
        tb_value.push_ofs,
        tb_value.push_dly,
        tb_value.trim_upd
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of spec 4.1-4.4 and the event edges of 9.3, one edge at a time.
  // Runs at the falling edge: the inputs still hold the values sampled at the
  // rising edge just passed.
  // ---------------------------------------------------------------------------
  task automatic reference_edge();
    bit     rise_now;
    bit     new_frame;
    bit     busy_window;
    bit     sample_busy;
    longint period_now;
    longint t_r;
    longint prev_start;
    bit     prev_real;
    edge_num++;
    if (!rst_n) begin
      ref_active     = 1'b0;
      ref_real       = 1'b0;
      ref_stopped    = 1'b0;
      ref_free_run   = 1'b0;
      ref_frame_num  = '0;
      ref_frame_free = 1'b0;
      ref_tail       = 1'b0;
      sync_prev      = 1'b0;
      rise_prev      = 1'b0;
      accept_pending = 1'b0;
      exp_tb         = idle_timebase(SCHED, 1'b0);
      exp_frame      = '0;
      exp_early      = 1'b0;
      exp_missing    = 1'b0;
      return;
    end
    rise_now   = sync && !sync_prev;
    sync_prev  = sync;
    period_now = clamped_period(frame_period);
    new_frame  = 1'b0;
    // The previous frame's busy window ends at its t = FRAME_BUSY + 2
    if (ref_tail && edge_num - ref_tail_start > FB + SYNC_LAT - 1) ref_tail = 1'b0;
    prev_real  = ref_real;
    prev_start = ref_start;
    // A sync is decided at its t = 2; the sync at the deadline edge wins.
    if (accept_pending && ref_active && enable) begin
      if (ref_real && (edge_num - 2 - ref_start) == period_now) count_sync_at_p++;
      if (ref_real && (edge_num - 2 - ref_start) == FS) count_sync_at_spacing++;
      ref_start      = edge_num - 2;
      ref_real       = 1'b1;
      ref_frame_free = 1'b0;
      new_frame      = 1'b1;
      count_sync_frames++;
    end else if (ref_active && enable && edge_num == ref_start + period_now + 2) begin
      // The clamp: FRAME_PERIOD below FRAME_SPACING, deadline at t = FRAME_SPACING
      if (ref_real && longint'(frame_period) < FS) count_free_at_spacing++;
      ref_start      = ref_start + period_now;
      ref_real       = 1'b1;
      ref_frame_free = 1'b1;
      new_frame      = 1'b1;
      count_free_frames++;
    end
    if (new_frame) begin
      ref_frames++;
      if (longint'(frame_period) < FS) count_clamped++;
      // Frame start at t = max(3, FRAME_BUSY - (SLOT_CYC - C_SLOT_DONE) - t_r),
      // t_r the reference edge in the previous frame's time (4.3)
      ref_fs_edge = ref_start + T_FRAME_START;
      ref_tail = 1'b0;
      if (prev_real) begin
        t_r = ref_start - prev_start;
        if (FB - SLOT_TAIL - t_r > longint'(T_FRAME_START)) begin
          ref_fs_edge = ref_start + FB - SLOT_TAIL - t_r;
          count_deferred++;
        end
        if (edge_num - prev_start <= FB + SYNC_LAT - 1) begin
          ref_tail = 1'b1;
          ref_tail_start = prev_start;
          count_tail_frames++;
        end
      end
    end else if (ref_active) begin
      // Busy as frame_sched sees it (RUNNING), or a frame committed and not
      // yet started: ENABLE = 0 waits for the end of the busy window
      busy_window = ref_running(edge_num) || (ref_real && edge_num < ref_fs_edge);
      if (!busy_window && !enable) begin
        ref_active  = 1'b0;
        ref_stopped = 1'b1;
        count_stops++;
      end
    end else if (enable) begin
      // Leaving reset or STOPPED: this edge is t = 3 of a virtual frame.
      ref_active  = 1'b1;
      ref_real    = 1'b0;
      ref_start   = edge_num - longint'(T_FRAME_START);
      ref_tail    = 1'b0;
      ref_stopped = 1'b0;
    end else begin
      if (!ref_stopped) count_stops++;
      ref_stopped = 1'b1;
    end
    if (ref_real && edge_num == ref_fs_edge) begin
      ref_frame_num++;
      ref_free_run = ref_frame_free;
    end
    // Outputs after this edge
    exp_frame.busy = ref_running(edge_num);
    exp_frame.free_run = ref_free_run;
    exp_frame.stopped = ref_stopped;
    exp_frame.frame_num = ref_frame_num;
    // A sync sampled at the previous edge: early if that edge was at
    // t < FRAME_SPACING of the current frame.
    sample_busy = ref_real && (edge_num - 1 - ref_start) < FS;
    exp_early = rise_prev && sample_busy;
    accept_pending = rise_prev && !sample_busy;
    if (exp_early) count_early++;
    if (exp_early && (edge_num - 1 - ref_start) == FS - 1) count_early_last++;
    rise_prev = rise_now;
    exp_missing = ref_real && ref_frame_free && (edge_num + 1 == ref_start + T_FRAME_START);
    exp_tb = frame_timebase(edge_num + 1);
  endtask

  task automatic check_edge();
    longint variation;
    if (edge_num > WATCHDOG_CYC) begin
      $display("ERROR: watchdog expired after %0d cycles", edge_num);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
    if (!timebase_matches(tb_out, exp_tb)) begin
      report_error($sformatf(
                   "tb_o for edge %0d\n   got      %s\n   expected %s",
                   edge_num + 1,
                   timebase_text(
                       tb_out
                   ),
                   timebase_text(
                       exp_tb
                   )
                   ));
    end
    if (frame_out !== exp_frame) begin
      report_error($sformatf(
                   "frame_o busy %b free_run %b stopped %b num %0d, expected %b %b %b %0d",
                   frame_out.busy,
                   frame_out.free_run,
                   frame_out.stopped,
                   frame_out.frame_num,
                   exp_frame.busy,
                   exp_frame.free_run,
                   exp_frame.stopped,
                   exp_frame.frame_num
                   ));
    end
    if (sync_early !== exp_early) begin
      report_error($sformatf("sync_early_o = %b, expected %b", sync_early, exp_early));
    end
    if (sync_missing !== exp_missing) begin
      report_error($sformatf("sync_missing_o = %b, expected %b", sync_missing, exp_missing));
    end
    if (exp_tb.connect) connects_expected++;
    if (tb_out.connect === 1'b1) begin
      connects_checked++;
      if (ref_real) begin
        // The connect of the previous frame's last slot, or of the current frame
        if (ref_tail && edge_num + 1 - ref_tail_start < FB)
          variation = (edge_num + 1 - ref_tail_start) - longint'(SYNC_OFS + tb_out.slot_idx * SLOT_CYC);
        else
          variation = (edge_num + 1 - ref_start) - longint'(SYNC_OFS + tb_out.slot_idx * SLOT_CYC);
        if (variation < 0) variation = -variation;
        if (variation == 0 && tb_out.slot_idx == '0) slot0_connects++;
      end else begin
        variation = NO_VARIATION_REF;
      end
      if (variation > max_variation) max_variation = variation;
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      reference_edge();
      check_edge();
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus. Inputs change just after the falling edge, so the next rising
  // edge (edge_num + 1) samples them.
  // ---------------------------------------------------------------------------
  task automatic tick();
    @(negedge clk);
    #(DRIVE_DELAY);
  endtask

  task automatic ticks(input longint count);
    repeat (count) tick();
  endtask

  task automatic wait_for_edge(input longint target_edge);
    if (edge_num + 1 > target_edge) begin
      report_error($sformatf("stimulus late for edge %0d", target_edge));
    end
    while (edge_num + 1 < target_edge) tick();
  endtask

  // sync high at edges first_edge .. first_edge + len - 1
  task automatic pulse_at(input longint first_edge, input int unsigned len);
    wait_for_edge(first_edge);
    sync = 1'b1;
    ticks(len);
    sync = 1'b0;
  endtask

  task automatic wait_frame_after(input int unsigned frames_before);
    while (ref_frames == frames_before) tick();
  endtask

  function automatic int unsigned pulse_len();
    return $urandom_range(1) ? 2 : $urandom_range(2, MAX_PULSE_LEN);
  endfunction

  function automatic logic [PERIOD_W-1:0] random_period();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return PERIOD_W'($urandom_range(FRAME_SPACING - 1));
      2: return PERIOD_W'(FRAME_SPACING - 1);
      3: return PERIOD_W'(FRAME_SPACING + ($urandom_range(1) ? 0 : 1));
      4: return PERIOD_W'(FRAME_SPACING + $urandom_range(FRAME_BUSY - FRAME_SPACING + 2));
      5: return FRAME_PERIOD_RST;
      default: return PERIOD_W'(FRAME_BUSY + $urandom_range(60, 5000));
    endcase
  endfunction

  // Early pulses inside the busy window t = first_t .. last_t
  task automatic early_pulses(input longint start_edge, input longint first_t, input longint last_t,
                              input int unsigned count);
    longint pulse_t;
    pulse_t = first_t;
    for (int unsigned pulse_num = 0; pulse_num < count; pulse_num++) begin
      pulse_t = pulse_t + $urandom_range(1, int'((last_t - pulse_t) / (count - pulse_num)));
      if (pulse_t > last_t) break;
      pulse_at(start_edge + pulse_t, pulse_len());
      pulse_t = pulse_t + PULSE_SPACING;
    end
  endtask

  // A virtual frame (after reset or STOPPED) ends with a sync or the deadline.
  task automatic end_virtual_frame();
    longint start_edge;
    longint period_now;
    int unsigned frames_before;
    start_edge = ref_start;
    period_now = clamped_period(frame_period);
    frames_before = ref_frames;
    case ($urandom_range(
        3
    ))
      0: begin
        pulse_at(start_edge + T_FRAME_START + $urandom_range(ENABLE_GUARD, VIRTUAL_SYNC_HI),
                 pulse_len());
      end
      1: pulse_at(start_edge + period_now, pulse_len());
      2: pulse_at(start_edge + $urandom_range(int'(FS), int'(period_now)), pulse_len());
      default: ;
    endcase
    wait_frame_after(frames_before);
  endtask

  // Stay STOPPED for a while: syncs and a period change there, then enable.
  task automatic stay_stopped();
    ticks($urandom_range(ENABLE_GUARD, 40));
    for (int unsigned pulse_num = $urandom_range(2); pulse_num > 0; pulse_num--) begin
      sync = 1'b1;
      ticks(pulse_len());
      sync = 1'b0;
      ticks($urandom_range(ENABLE_GUARD, 60));
    end
    if ($urandom_range(1)) frame_period = random_period();
    ticks($urandom_range(ENABLE_GUARD, 30));
    enable = 1'b1;
    tick();
    end_virtual_frame();
  endtask

  // Reset asserted between edges; the unit's reset comes from the reset
  // synchronizer, so it spans at least one rising edge.
  task automatic reset_in_operation();
    if ($urandom_range(1)) #(CLK_HALF / 2);
    else #(CLK_HALF + CLK_HALF / 2);
    rst_n = 1'b0;
    count_resets++;
    #(DRIVE_DELAY);
    if (tb_out.connect !== 1'b0 || tb_out.in_slot !== 1'b0 || tb_out.frame_start !== 1'b0 ||
        tb_out.phase !== PH_IDLE || tb_out.step_start !== 1'b0 || tb_out.disconnect !== 1'b0 ||
        tb_out.push_ofs !== 1'b0 || tb_out.push_dly !== 1'b0 || tb_out.trim_upd !== 1'b0 ||
        frame_out !== '0 || sync_early !== 1'b0 || sync_missing !== 1'b0) begin
      report_error("outputs not at reset values at once when reset asserts");
    end
    tick();
    // A sync while in reset is not seen.
    if ($urandom_range(1)) begin
      sync = 1'b1;
      ticks(pulse_len());
      sync = 1'b0;
    end
    ticks($urandom_range(2, 5));
    enable = ($urandom_range(3) != 0);
    rst_n  = 1'b1;
    tick();
    if (!enable) begin
      ticks($urandom_range(ENABLE_GUARD, 50));
      enable = 1'b1;
      tick();
    end
    end_virtual_frame();
  endtask

  // One frame: entered at the edge after its acceptance (next edge t = 3),
  // left when the next frame has been accepted.
  task automatic run_frame(input frame_end_e kind_in);
    frame_end_e end_kind;
    longint start_edge;
    longint period_now;
    longint busy_end;
    longint end_t;
    int unsigned frames_before;
    end_kind = kind_in;
    start_edge = ref_start;
    frames_before = ref_frames;
    // The active period changes at the frame-start edge, as the shadow bank does.
    if (($urandom_range(
            2
        ) == 0 || end_kind == END_STOP_IN_WAIT || end_kind == END_MISSING_CLAMP) &&
            edge_num + 1 <= start_edge + T_FRAME_START + 1) begin
      wait_for_edge(start_edge + T_FRAME_START + 1);
      frame_period = random_period();
      if (end_kind == END_STOP_IN_WAIT && clamped_period(frame_period) < FB + 100) begin
        frame_period = PERIOD_W'(FRAME_BUSY + $urandom_range(100, 3000));
      end
      // Below FRAME_SPACING (0 .. FRAME_SPACING - 1): P clamps to FRAME_SPACING
      if (end_kind == END_MISSING_CLAMP && longint'(frame_period) >= FS) begin
        frame_period = $urandom_range(1) ? PERIOD_W'(FRAME_SPACING - 1) :
            PERIOD_W'($urandom_range(FRAME_SPACING - 1));
      end
    end
    period_now = clamped_period(frame_period);
    busy_end   = FS - PULSE_SPACING;
    // Entered late (a long sync pulse): no room to set a period with a WAIT gap
    if (end_kind == END_STOP_IN_WAIT && period_now < FB + 100) end_kind = END_MISSING;
    // A deadline before FRAME_BUSY: the sync at FRAME_BUSY would come in the
    // free-running frame, after its early-pulse window has begun
    if (end_kind == END_SYNC_AT_BUSY && period_now < FB) end_kind = END_SYNC_IN_TAIL;
    case (end_kind)
      END_STOP_IN_BUSY, END_TOGGLE_IN_BUSY: begin
        end_t = $urandom_range(STOP_T_LO, STOP_T_HI);
        early_pulses(start_edge, 8, end_t - PULSE_SPACING, $urandom_range(2));
        wait_for_edge(start_edge + end_t);
        enable = 1'b0;
        tick();
        // Early syncs are flagged whether or not ENABLE is set.
        early_pulses(start_edge, end_t + PULSE_SPACING, end_t + STOP_SPAN, $urandom_range(1, 2));
        if (end_kind == END_TOGGLE_IN_BUSY) begin
          wait_for_edge(start_edge + end_t + STOP_SPAN + $urandom_range(ENABLE_GUARD, STOP_SPAN));
          enable = 1'b1;
          tick();
          pulse_at(start_edge + $urandom_range(int'(FS), int'(period_now)), pulse_len());
        end else begin
          // A sync at t >= FRAME_SPACING with ENABLE = 0 is not accepted and
          // not early; the deadline with ENABLE = 0 starts no frame.
          if ($urandom_range(1))
            pulse_at(start_edge + FS + $urandom_range(int'(FB - FS)), pulse_len());
          wait_for_edge(start_edge + FB + SYNC_LAT + ENABLE_GUARD);
          stay_stopped();
        end
      end
      END_RESET: begin
        end_t = $urandom_range(T_FRAME_START, int'(FB) + 100);
        // Early pulses only (t < FRAME_SPACING), before the reset
        if (end_t > 8 + 2 * PULSE_SPACING && FS > 8 + 2 * PULSE_SPACING) begin
          early_pulses(start_edge, 8, ((end_t < FS) ? end_t : FS) - PULSE_SPACING, $urandom_range(1
                       ));
        end
        wait_for_edge(start_edge + end_t);
        reset_in_operation();
      end
      default: begin
        early_pulses(start_edge, 8, busy_end - MAX_PULSE_LEN, $urandom_range(3));
        case (end_kind)
          END_SYNC_RANDOM: begin
            pulse_at(start_edge + FS + $urandom_range(int'(period_now - FS)), pulse_len());
          end
          END_SYNC_EARLIEST: pulse_at(start_edge + FS, pulse_len());
          END_SYNC_IN_TAIL: begin
            pulse_at(start_edge + FS + $urandom_range(
                     int'(((period_now < FB) ? period_now : FB) - FS)), pulse_len());
          end
          END_SYNC_AT_BUSY: pulse_at(start_edge + FB, pulse_len());
          END_SYNC_AT_P: pulse_at(start_edge + period_now, pulse_len());
          END_MISSING, END_MISSING_CLAMP: ;
          END_MISSING_LATE: pulse_at(start_edge + period_now + 1, 2);
          // The pulse ends before the next frame's t = 3.
          END_STRADDLE:
          pulse_at(
              start_edge + FS - 1, $urandom_range(
              2, (period_now - FS + 3 < MAX_PULSE_LEN) ? int'(period_now - FS + 3) : MAX_PULSE_LEN
              ));
          END_STOP_IN_WAIT: begin
            wait_for_edge(start_edge + FB + SYNC_LAT + ENABLE_GUARD + $urandom_range(
                          int'(period_now - FB) - 2 * ENABLE_GUARD - SYNC_LAT));
            enable = 1'b0;
            tick();
            stay_stopped();
          end
          default: ;
        endcase
      end
    endcase
    wait_frame_after(frames_before);
  endtask

  initial begin
    int unsigned frames;
    frame_end_e  end_kind;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = DEFAULT_FRAMES;
    void'($urandom(seed));
    $display("tb_frame_sched: seed %0d, %0d random frames after the directed ones", seed, frames);
    errors = 0;
    edge_num = 0;
    ref_frames = 0;
    ref_start = 0;
    max_variation = 0;
    checking = 1'b0;
    rst_n = 1'b1;
    sync = 1'b0;
    enable = 1'b1;
    frame_period = FRAME_PERIOD_RST;
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    checking = 1'b1;
    ticks(3);
    rst_n = 1'b1;
    tick();
    // The first frame after reset free-runs from the virtual frame.
    wait_frame_after(0);
    // Directed: every way of ending a frame once, then random ones.
    for (int kind = 0; kind < END_KINDS; kind++) begin
      run_frame(frame_end_e'(kind));
    end
    for (int unsigned frame = 0; frame < frames; frame++) begin
      end_kind = frame_end_e'($urandom_range(END_KINDS - 1));
      run_frame(end_kind);
    end
    ticks(10);
    $display("frames: %0d sync, %0d free-running (%0d sync at t = P, %0d with clamped period)",
             count_sync_frames, count_free_frames, count_sync_at_p, count_clamped);
    $display("early syncs %0d, stops %0d, resets in operation %0d", count_early, count_stops,
             count_resets);
    $display("connect strobes checked: %0d (expected %0d), largest timing variation: %0d cycles",
             connects_checked, connects_expected, max_variation);
    if (connects_checked != connects_expected || max_variation != 0) begin
      report_error("connect strobes missing, extra or off their edge");
    end
    $display("frames started in the previous frame's busy window %0d, frame starts deferred %0d",
             count_tail_frames, count_deferred);
    $display(
        "FRAME_SPACING %0d (FRAME_CYC %0d, SYNC_OFS %0d): syncs at t = FRAME_SPACING - 1 early %0d, at t = FRAME_SPACING accepted %0d, free-running frames clamped to t = FRAME_SPACING %0d; slot 0 connects at t = SYNC_OFS %0d",
        FRAME_SPACING, FRAME_CYC, SYNC_OFS, count_early_last, count_sync_at_spacing,
        count_free_at_spacing, slot0_connects);
    if (count_sync_frames == 0 || count_free_frames == 0 || count_early == 0 ||
        count_sync_at_p == 0 || count_stops == 0 || count_resets == 0 || count_tail_frames == 0 ||
        count_deferred == 0 || count_early_last == 0 || count_sync_at_spacing == 0 ||
        count_free_at_spacing == 0 || slot0_connects == 0) begin
      report_error("stimulus missed a scenario");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1, "tb_frame_sched failed");
    end
  end

endmodule
