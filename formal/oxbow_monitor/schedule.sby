# Frame schedule and switches (spec 4.2, 4.3, 11), over frame_sched and
# afe_switch with free sync_i, ENABLE, FRAME_PERIOD, masks and reset:
# constant slot length: every frame starts at its frame-start edge, t = 3
# after its reference edge (a sync's sample edge at t >= FRAME_SPACING of the
# frame before, or the free-run deadline P = max(FRAME_PERIOD, FRAME_SPACING)) or
# later, at the previous frame's last slot's C_SLOT_DONE edge, from the
# frame-start reference oxbow_frame_ref_chk; SYNC_EARLY below FRAME_SPACING,
# SYNC_MISSING at t = 3 of a free-running frame, RUNNING over overlapping
# frames, FREE_RUN; slot 0 connects at t = SYNC_OFS, slot k SLOT_CYC after
# slot k-1, NUM_CH slots per frame and none missed, across back-to-back
# frames (the next reference at t = FRAME_SPACING .. FRAME_BUSY and beyond;
# FRAME_SPACING = FRAME_CYC at both configurations);
# every disconnect C_DISCONNECT after its connect; pushes and trim update at
# their slot cycles; the slot's own channel switches only there;
# one channel connected: sw_o and dm_en_o at most one bit, a switch closes
# only after every switch has been open for SLOT_CYC - C_DISCONNECT edges.
# Proved by k-induction with the harness's helper invariants at the default
# and the small configuration. Covers (small; each a design event at the
# edge the model gives for it): slot 0 of a sync frame; the last slot's
# disconnect, a free-running frame from t = P = FRAME_CYC and its frame start
# deferred to the last slot's C_SLOT_DONE; the frame start of a sync sampled
# at t = FRAME_CYC; slot 0 of the next frame connecting at t = FRAME_BUSY of
# the frame before, the edge after its last slot's last cycle.
# The same properties run in simulation as concurrent SVA in
# tests/oxbow_monitor/checkers/oxbow_frame_ref_chk.sv and oxbow_afe_switch_chk.sv
# (bound into every frame_sched and afe_switch by oxbow_monitor_binds.sv).
# properties: a_frame_start_ref a_busy_ref a_stopped_ref a_free_run_ref
# properties: a_sync_missing_ref a_sync_early_ref a_slots_per_frame
# properties: a_slot0_offset a_slot_spacing a_slot_present a_frame_complete
# properties: a_disconnect_offset a_connect_spacing a_disconnect_after_connect
# properties: a_push_ofs_position a_push_dly_position a_trim_upd_position
# properties: a_sw_onehot0 a_dm_en_onehot0 a_sw_close_slot_channel
# properties: a_dm_en_rise_slot_channel a_open_at_disconnect a_sw_held
# properties: a_strobe_at_connect a_sw_break_before_make
# covers cover_slot0_small: c_slot0_after_sync
# covers cover_deep_small: c_last_disconnect c_free_run_start c_frame_start_deferred
# covers cover_next_small: c_sync_at_frame_cyc
# covers cover_edge_small: c_slot0_at_busy_end
# Paths are relative to the repository root (formal/run_formal.sh runs sby there).

[tasks]
prove_default prove defaults
prove_small prove small
cover_slot0_small cover slot0 small
cover_deep_small cover deep small
cover_next_small cover next small
cover_edge_small cover edge small

[options]
prove: mode prove
prove: depth 4
cover: mode cover
# small, a sync sampled at step 2 at the earliest: slot 0 connects at step
# 2 + SYNC_OFS = 42; the last slot disconnects at 2 + 40 + 2 x 544 + 512 =
# 1,642; the next frame has its reference edge at 2 + FRAME_CYC = 1,634 (the
# free-run deadline with P = FRAME_CYC, or in task next a sync there), is
# decided at 1,636, has its frame-start strobe at the last slot's
# C_SLOT_DONE, 2 + FRAME_BUSY - 26 = 1,648 (seen at step 1,647), and connects
# its slot 0 at 2 + FRAME_BUSY = 1,674. Each deep task checks its covers in a
# short window only: a cover step costs several seconds at this depth.
slot0: depth 60
deep: depth 1650
deep: skip 1640
next: depth 1650
next: skip 1640
edge: depth 1678
edge: skip 1670

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
defaults: read_slang -D SYNTHESIS -D FORMAL --top oxbow_formal_top oxbow_monitor_pkg.sv oxbow_sync_cell.sv oxbow_frame_sched.sv oxbow_afe_switch.sv oxbow_frame_ref_chk.sv oxbow_afe_switch_chk.sv oxbow_formal_top.sv
prove_small: read_slang -D SYNTHESIS -D FORMAL -G NUM_CH=3 -G DAC_BITS=6 -G SETTLE_CYC=20 -G SM_SETTINGS=2 -G SYNC_OFS=40 --top oxbow_formal_top oxbow_monitor_pkg.sv oxbow_sync_cell.sv oxbow_frame_sched.sv oxbow_afe_switch.sv oxbow_frame_ref_chk.sv oxbow_afe_switch_chk.sv oxbow_formal_top.sv
slot0: read_slang -D SYNTHESIS -D FORMAL -D OXB_COVER_SLOT0 -G NUM_CH=3 -G DAC_BITS=6 -G SETTLE_CYC=20 -G SM_SETTINGS=2 -G SYNC_OFS=40 --top oxbow_formal_top oxbow_monitor_pkg.sv oxbow_sync_cell.sv oxbow_frame_sched.sv oxbow_afe_switch.sv oxbow_frame_ref_chk.sv oxbow_afe_switch_chk.sv oxbow_formal_top.sv
deep: read_slang -D SYNTHESIS -D FORMAL -D OXB_COVER_DEEP -G NUM_CH=3 -G DAC_BITS=6 -G SETTLE_CYC=20 -G SM_SETTINGS=2 -G SYNC_OFS=40 --top oxbow_formal_top oxbow_monitor_pkg.sv oxbow_sync_cell.sv oxbow_frame_sched.sv oxbow_afe_switch.sv oxbow_frame_ref_chk.sv oxbow_afe_switch_chk.sv oxbow_formal_top.sv
next: read_slang -D SYNTHESIS -D FORMAL -D OXB_COVER_NEXT -G NUM_CH=3 -G DAC_BITS=6 -G SETTLE_CYC=20 -G SM_SETTINGS=2 -G SYNC_OFS=40 --top oxbow_formal_top oxbow_monitor_pkg.sv oxbow_sync_cell.sv oxbow_frame_sched.sv oxbow_afe_switch.sv oxbow_frame_ref_chk.sv oxbow_afe_switch_chk.sv oxbow_formal_top.sv
edge: read_slang -D SYNTHESIS -D FORMAL -D OXB_COVER_EDGE -G NUM_CH=3 -G DAC_BITS=6 -G SETTLE_CYC=20 -G SM_SETTINGS=2 -G SYNC_OFS=40 --top oxbow_formal_top oxbow_monitor_pkg.sv oxbow_sync_cell.sv oxbow_frame_sched.sv oxbow_afe_switch.sv oxbow_frame_ref_chk.sv oxbow_afe_switch_chk.sv oxbow_formal_top.sv
prep -top oxbow_formal_top

[files]
rtl/oxbow_monitor/oxbow_monitor_pkg.sv
rtl/common/oxbow_assert.svh
rtl/common/oxbow_sync_cell.sv
rtl/oxbow_monitor/oxbow_frame_sched.sv
rtl/oxbow_monitor/oxbow_afe_switch.sv
tests/oxbow_monitor/checkers/oxbow_frame_ref_chk.sv
tests/oxbow_monitor/checkers/oxbow_afe_switch_chk.sv
formal/oxbow_monitor/oxbow_formal_top.sv
