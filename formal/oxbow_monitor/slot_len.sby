# Constant slot length (spec 4.2, 4.3): every frame starts T_FRAME_START after
# its reference edge (a sync's sample edge or the free-run deadline, from a
# model of 4.3); slot 0 connects at t = SYNC_OFS, slot k SLOT_CYC after slot
# k-1, NUM_CH slots per frame and none missed; every disconnect C_DISCONNECT
# after its connect; the slot's own channel switches only there. Proved over
# frame_sched and afe_switch with free sync_i, ENABLE, FRAME_PERIOD, masks and
# reset, by k-induction with the harness's helper invariants.
# SVA twins in simulation: rtl/oxbow_monitor/oxbow_frame_sched.sv a_frame_start_ref,
# a_busy_ref, a_stopped_ref, a_free_run_ref, a_sync_missing_ref,
# a_sync_early_ref, a_slots_per_frame, a_slot0_offset, a_slot_spacing,
# a_connect_spacing, a_slot_present, a_frame_complete, a_disconnect_offset,
# a_disconnect_after_connect; rtl/oxbow_monitor/oxbow_afe_switch.sv a_sw_close_slot_channel,
# a_dm_en_rise_slot_channel, a_open_at_disconnect, a_sw_rise_at_connect,
# a_sw_fall_at_disconnect, a_dm_en_rise_at_connect, a_dm_en_fall_at_disconnect
# (a_sw_held), a_strobe_at_connect, a_strobe_one_cycle.
# properties: a_frame_start_ref a_busy_ref a_stopped_ref a_free_run_ref
# properties: a_sync_missing_ref a_sync_early_ref a_slots_per_frame
# properties: a_slot0_offset a_slot_spacing a_slot_present a_frame_complete
# properties: a_disconnect_offset a_sw_close_slot_channel
# properties: a_dm_en_rise_slot_channel a_sw_held a_open_at_disconnect
# Paths are relative to the repository root (formal/run_formal.sh runs sby there).

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D OXB_PROVE_SLOT_LEN --top oxbow_formal_top oxbow_monitor_pkg.sv oxbow_sync_cell.sv oxbow_frame_sched.sv oxbow_afe_switch.sv oxbow_formal_top.sv
prep -top oxbow_formal_top

[files]
rtl/oxbow_monitor/oxbow_monitor_pkg.sv
rtl/common/oxbow_assert.svh
rtl/common/oxbow_sync_cell.sv
rtl/oxbow_monitor/oxbow_frame_sched.sv
rtl/oxbow_monitor/oxbow_afe_switch.sv
formal/oxbow_monitor/oxbow_formal_top.sv
