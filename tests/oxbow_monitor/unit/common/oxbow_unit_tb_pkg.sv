// oxbow_unit_tb_pkg: the specification's derived constants (section 2 and the
// register reset values of section 9.3) as functions of the parameters, and the
// timebase of the slot schedule (section 4.2) as the unit benches drive it
// into a unit or expect it from frame_sched. Nothing here is read from the RTL.

package oxbow_unit_tb_pkg;
  import oxbow_monitor_pkg::*;

  // Fixed constants of the specification
  localparam int unsigned SPEC_CONNECT_CYC = 32;
  localparam int unsigned SPEC_REPORT_CYC = 32;
  localparam int unsigned SPEC_SYNC_LAT = 2;
  localparam int unsigned SPEC_T_FRAME_START = SPEC_SYNC_LAT + 1;
  localparam int unsigned SPEC_C_CONNECT = 0;
  localparam int unsigned SPEC_C_FIRST_STEP = SPEC_CONNECT_CYC;
  localparam int unsigned SPEC_PUSH_OFS_AFTER = 4;  // C_PUSH_OFS - C_DISCONNECT
  localparam int unsigned SPEC_PUSH_DLY_AFTER = 5;  // C_PUSH_DLY - C_DISCONNECT
  localparam int unsigned SPEC_PERIOD_W = 24;  // FRAME_PERIOD 23:0
  localparam int unsigned SPEC_CH_W = 4;  // record channel field 47:44
  localparam int unsigned SPEC_FRAME_PERIOD_RST = 25_000;
  // DM_TIMEOUT register field: 12:0 in release 1.0 (clamp DM_TIMEOUT_MAX up to
  // 6,174), 10:0 in the RTL before it
  localparam int unsigned SPEC_TIMEOUT_W = 13;
  localparam logic [15:0] SPEC_SM_TABLE_RST = 16'h3210;  // setting m: SM1 = m[0], SM2 = m[1]

  // Derived constants of section 2
  function automatic int unsigned spec_steps(input int unsigned dac_bits,
                                             input int unsigned sm_settings);
    return sm_settings * 2 * dac_bits;
  endfunction

  function automatic int unsigned spec_c_disconnect(
      input int unsigned dac_bits, input int unsigned settle_cyc, input int unsigned sm_settings);
    return SPEC_CONNECT_CYC + spec_steps(dac_bits, sm_settings) * settle_cyc;
  endfunction

  function automatic int unsigned spec_slot_cyc(
      input int unsigned dac_bits, input int unsigned settle_cyc, input int unsigned sm_settings);
    return spec_c_disconnect(dac_bits, settle_cyc, sm_settings) + SPEC_REPORT_CYC;
  endfunction

  function automatic int unsigned spec_frame_cyc(
      input int unsigned num_ch, input int unsigned dac_bits, input int unsigned settle_cyc,
      input int unsigned sm_settings);
    return num_ch * spec_slot_cyc(dac_bits, settle_cyc, sm_settings);
  endfunction

  function automatic int unsigned spec_frame_busy(
      input int unsigned num_ch, input int unsigned dac_bits, input int unsigned settle_cyc,
      input int unsigned sm_settings, input int unsigned sync_ofs);
    return sync_ofs + spec_frame_cyc(num_ch, dac_bits, settle_cyc, sm_settings);
  endfunction

  function automatic int unsigned spec_dm_timeout_max(
      input int unsigned dac_bits, input int unsigned settle_cyc, input int unsigned sm_settings);
    return spec_c_disconnect(dac_bits, settle_cyc, sm_settings) - 2;
  endfunction

  // Reset values of section 9.3 that depend on DAC_BITS
  function automatic int unsigned spec_trim_limit_rst(input int unsigned dac_bits);
    return (1000 * (1 << dac_bits)) / 1024;
  endfunction

  function automatic int unsigned spec_floor_code_rst(input int unsigned dac_bits);
    return ((20 * (1 << dac_bits)) / 1024 > 0) ? (20 * (1 << dac_bits)) / 1024 : 1;
  endfunction

  // Comparator pin edge of the last (or only) sample of a step, from its start
  // c0: the samples reach the decision logic SYNC_LAT edges later and the
  // decision is ready at the next step's start (13 at SETTLE_CYC = 16).
  function automatic int unsigned spec_sample_last(input int unsigned settle_cyc);
    return settle_cyc - 1 - SPEC_SYNC_LAT;
  endfunction

  // The schedule figures a timebase needs, computed once per bench
  typedef struct packed {
    int unsigned num_ch;
    int unsigned dac_bits;
    int unsigned step_cyc;
    int unsigned steps;
    int unsigned slot_cyc;
    int unsigned c_disconnect;
  } unit_sched_t;

  function automatic unit_sched_t unit_sched(input int unsigned num_ch, input int unsigned dac_bits,
                                             input int unsigned settle_cyc,
                                             input int unsigned sm_settings);
    unit_sched_t sched;
    sched.num_ch       = num_ch;
    sched.dac_bits     = dac_bits;
    sched.step_cyc     = settle_cyc;
    sched.steps        = spec_steps(dac_bits, sm_settings);
    sched.slot_cyc     = spec_slot_cyc(dac_bits, settle_cyc, sm_settings);
    sched.c_disconnect = spec_c_disconnect(dac_bits, settle_cyc, sm_settings);
    return sched;
  endfunction

  // An edge outside the slots. frame_sched drives every field to zero there;
  // a consumer must ignore the slot and step fields, so a driving bench may
  // fill them at random to show that it does. Integer values are assigned to
  // the fields as they are, whatever width the package gives them.
  function automatic timebase_t idle_timebase(input unit_sched_t sched,
                                              input bit randomize_dont_care);
    timebase_t idle_tb;
    idle_tb = '0;
    idle_tb.phase = PH_IDLE;
    if (randomize_dont_care) begin
      idle_tb.slot_idx  = $urandom_range(sched.num_ch - 1);
      idle_tb.slot_cyc  = $urandom_range(sched.slot_cyc - 1);
      idle_tb.step_idx  = $urandom_range(sched.steps - 1);
      idle_tb.step_cyc  = $urandom_range(sched.step_cyc - 1);
      idle_tb.step_set  = $urandom_range(3);
      idle_tb.step_sign = $urandom_range(1);
      idle_tb.step_bit  = $urandom_range(sched.dac_bits - 1);
    end
    return idle_tb;
  endfunction

  // Slot cycle 'cyc' of slot 'slot' (spec 4.2); the step fields are the idle
  // edge's outside the search phase. Step j searches setting
  // m = j / (2 DAC_BITS), sign S = (j / DAC_BITS) mod 2 and bit
  // b = DAC_BITS - 1 - (j mod DAC_BITS) (spec 4.2, 5.1).
  function automatic timebase_t slot_timebase(input unit_sched_t sched, input int unsigned slot,
                                              input int unsigned cyc,
                                              input bit randomize_dont_care);
    timebase_t   slot_tb;
    int unsigned step;
    slot_tb          = idle_timebase(sched, randomize_dont_care);
    slot_tb.in_slot  = 1'b1;
    slot_tb.slot_idx = slot;
    slot_tb.slot_cyc = cyc;
    if (cyc < SPEC_C_FIRST_STEP) begin
      slot_tb.phase = PH_CONNECT;
    end else if (cyc < sched.c_disconnect) begin
      step               = (cyc - SPEC_C_FIRST_STEP) / sched.step_cyc;
      slot_tb.phase      = PH_SEARCH;
      slot_tb.step_idx   = step;
      slot_tb.step_cyc   = (cyc - SPEC_C_FIRST_STEP) % sched.step_cyc;
      slot_tb.step_start = ((cyc - SPEC_C_FIRST_STEP) % sched.step_cyc) == 0;
      slot_tb.step_set   = step / (2 * sched.dac_bits);
      slot_tb.step_sign  = (step / sched.dac_bits) % 2;
      slot_tb.step_bit   = sched.dac_bits - 1 - (step % sched.dac_bits);
    end else begin
      slot_tb.phase = PH_REPORT;
    end
    slot_tb.connect    = (cyc == SPEC_C_CONNECT);
    slot_tb.disconnect = (cyc == sched.c_disconnect);
    slot_tb.push_ofs   = (cyc == sched.c_disconnect + SPEC_PUSH_OFS_AFTER);
    slot_tb.push_dly   = (cyc == sched.c_disconnect + SPEC_PUSH_DLY_AFTER);
    slot_tb.trim_upd   = (cyc == sched.c_disconnect + SPEC_PUSH_OFS_AFTER);
    return slot_tb;
  endfunction

endpackage
