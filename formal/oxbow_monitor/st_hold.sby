# Avalon-ST source (spec 8.3): after an edge at which aso_valid_o was high and
# aso_ready_i low, aso_valid_o is still high and aso_data_o unchanged. Proved
# over result_path with free timebase, configuration, results, sink ready and
# reset, by k-induction and, independently, by abc pdr.
# SVA twins in simulation: rtl/oxbow_monitor/oxbow_result_path.sv a_st_hold;
# tests/oxbow_monitor/top/tb_top.sv a_st_valid_held, a_st_data_held.
# properties: a_st_hold
# Paths are relative to the repository root (formal/run_formal.sh runs sby there).

[tasks]
kind
pdr

[options]
mode prove
kind: depth 2

[engines]
kind: smtbmc yices
pdr: abc pdr

[script]
read_slang -D SYNTHESIS -D OXB_PROVE_ST_HOLD --top oxbow_formal_result oxbow_monitor_pkg.sv oxbow_ram_1r1w.sv oxbow_result_path.sv oxbow_formal_result.sv
prep -top oxbow_formal_result

[files]
rtl/oxbow_monitor/oxbow_monitor_pkg.sv
rtl/common/oxbow_assert.svh
rtl/common/oxbow_ram_1r1w.sv
rtl/oxbow_monitor/oxbow_result_path.sv
formal/oxbow_monitor/oxbow_formal_result.sv
