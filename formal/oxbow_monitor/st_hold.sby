# Avalon-ST source (spec 8.3): after an edge at which aso_valid_o was high and
# aso_ready_i low, aso_valid_o is still high and aso_data_o unchanged. Proved
# over result_path with free timebase, configuration, results, sink ready and
# reset, by k-induction and, independently, by abc pdr, at the default and
# the small FIFO depth (32 and 4).
# SVA twins in simulation: rtl/oxbow_monitor/oxbow_result_path.sv a_st_hold;
# tests/oxbow_monitor/top/tb_top.sv a_st_valid_held, a_st_data_held.
# properties: a_st_hold
# Paths are relative to the repository root (formal/run_formal.sh runs sby there).

[tasks]
kind_default kind defaults
pdr_default pdr defaults
kind_small kind small
pdr_small pdr small


[options]
kind: mode prove
kind: depth 2
pdr: mode prove


[engines]
kind: smtbmc yices
pdr: abc pdr


[script]
defaults: read_slang -D SYNTHESIS -D FORMAL -D OXB_PROVE_ST_HOLD --top oxbow_formal_result oxbow_monitor_pkg.sv oxbow_ram_1r1w.sv oxbow_result_path.sv oxbow_formal_result.sv
small: read_slang -D SYNTHESIS -D FORMAL -D OXB_PROVE_ST_HOLD -G FIFO_DEPTH=4 --top oxbow_formal_result oxbow_monitor_pkg.sv oxbow_ram_1r1w.sv oxbow_result_path.sv oxbow_formal_result.sv
prep -top oxbow_formal_result

[files]
rtl/oxbow_monitor/oxbow_monitor_pkg.sv
rtl/common/oxbow_assert.svh
rtl/common/oxbow_ram_1r1w.sv
rtl/oxbow_monitor/oxbow_result_path.sv
formal/oxbow_monitor/oxbow_formal_result.sv
