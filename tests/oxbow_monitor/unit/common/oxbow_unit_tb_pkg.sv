// oxbow_unit_tb_pkg: the timebase of the specification's slot schedule, as
// the unit testbenches drive it into a unit or expect it from frame_sched.
package oxbow_unit_tb_pkg;
  import oxbow_monitor_pkg::*;

  // An edge outside the slots. frame_sched drives every field to zero there;
  // a consumer must ignore the slot and step fields, so a driving bench may
  // fill them at random to show that it does.
  function automatic timebase_t idle_timebase(input bit randomize_dont_care);
    timebase_t idle_tb;
    idle_tb = '0;
    idle_tb.phase = PH_IDLE;
    if (randomize_dont_care) begin
      idle_tb.slot_idx = CH_W'($urandom_range(NUM_CH - 1));
      idle_tb.slot_cyc = SLOT_CYC_W'($urandom_range(SLOT_CYC - 1));
      idle_tb.step_idx = STEP_IDX_W'($urandom_range(STEPS - 1));
      idle_tb.step_cyc = STEP_CYC_W'($urandom_range(STEP_CYC - 1));
    end
    return idle_tb;
  endfunction

  // Slot cycle 'cyc' of slot 'slot' (spec 4.2); the step fields are the
  // idle edge's outside the search phase
  function automatic timebase_t slot_timebase(input int unsigned slot, input int unsigned cyc,
                                              input bit randomize_dont_care);
    timebase_t slot_tb;
    slot_tb          = idle_timebase(randomize_dont_care);
    slot_tb.in_slot  = 1'b1;
    slot_tb.slot_idx = CH_W'(slot);
    slot_tb.slot_cyc = SLOT_CYC_W'(cyc);
    if (cyc < C_FIRST_STEP) begin
      slot_tb.phase = PH_CONNECT;
    end else if (cyc < C_DISCONNECT) begin
      slot_tb.phase      = PH_SEARCH;
      slot_tb.step_idx   = STEP_IDX_W'((cyc - C_FIRST_STEP) / STEP_CYC);
      slot_tb.step_cyc   = STEP_CYC_W'((cyc - C_FIRST_STEP) % STEP_CYC);
      slot_tb.step_start = ((cyc - C_FIRST_STEP) % STEP_CYC) == 0;
    end else begin
      slot_tb.phase = PH_REPORT;
    end
    slot_tb.connect    = (cyc == C_CONNECT);
    slot_tb.disconnect = (cyc == C_DISCONNECT);
    slot_tb.push_ofs   = (cyc == C_PUSH_OFS);
    slot_tb.push_dly   = (cyc == C_PUSH_DLY);
    slot_tb.trim_upd   = (cyc == C_TRIM_UPD);
    return slot_tb;
  endfunction

endpackage
