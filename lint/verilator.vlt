// Lint waivers for the RTL; each waiver names its reason.
`verilator_config

// The package holds every shared constant; each unit uses a subset, so
// constants unused in one elaboration are expected there.
lint_off -rule UNUSEDPARAM -file "*oxbow_monitor_pkg.sv"

// Reset nets are sampled by the assertions' disable-iff clauses, which the
// linter counts as synchronous use; with SYNTHESIS defined (assertions
// removed) no flop samples a reset as data and the warning does not appear.
lint_off -rule SYNCASYNCNET
