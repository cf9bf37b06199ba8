# Result FIFO occupancy (spec 8.2): the count, which includes the record on
# the bus, never exceeds FIFO_DEPTH; the sink never pops an empty FIFO; a
# record is dropped only when the FIFO is full. Proved over result_path with
# free timebase, configuration, results, sink ready and reset, by k-induction
# and, independently, by abc pdr.
# SVA twins in simulation: rtl/oxbow_monitor/oxbow_result_path.sv a_count_max,
# a_no_pop_empty, a_drop_full.
# properties: a_count_max a_no_pop_empty a_drop_full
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
read_slang -D SYNTHESIS -D OXB_PROVE_FIFO --top oxbow_formal_result oxbow_monitor_pkg.sv oxbow_ram_1r1w.sv oxbow_result_path.sv oxbow_formal_result.sv
prep -top oxbow_formal_result

[files]
rtl/oxbow_monitor/oxbow_monitor_pkg.sv
rtl/common/oxbow_assert.svh
rtl/common/oxbow_ram_1r1w.sv
rtl/oxbow_monitor/oxbow_result_path.sv
formal/oxbow_monitor/oxbow_formal_result.sv
