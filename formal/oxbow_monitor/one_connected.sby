# No two channels connected (spec 4.2): sw_o and dm_en_o have at most one bit
# set after every edge, and a switch closes only after every switch has been
# open for SLOT_CYC - C_DISCONNECT edges (break before make). Proved over
# frame_sched and afe_switch with free sync_i, ENABLE, FRAME_PERIOD, masks and
# reset, by k-induction with the harness's helper invariants.
# SVA twins in simulation: rtl/oxbow_monitor/oxbow_afe_switch.sv a_sw_onehot0,
# a_dm_en_onehot0, a_sw_break_before_make; tests/oxbow_monitor/top/tb_top.sv a_sw_onehot0,
# a_dm_en_onehot0.
# properties: a_sw_onehot0 a_dm_en_onehot0 a_sw_break_before_make
# Paths are relative to the repository root (formal/run_formal.sh runs sby there).

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D OXB_PROVE_ONE_CONNECTED --top oxbow_formal_top oxbow_monitor_pkg.sv oxbow_sync_cell.sv oxbow_frame_sched.sv oxbow_afe_switch.sv oxbow_formal_top.sv
prep -top oxbow_formal_top

[files]
rtl/oxbow_monitor/oxbow_monitor_pkg.sv
rtl/common/oxbow_assert.svh
rtl/common/oxbow_sync_cell.sv
rtl/oxbow_monitor/oxbow_frame_sched.sv
rtl/oxbow_monitor/oxbow_afe_switch.sv
formal/oxbow_monitor/oxbow_formal_top.sv
