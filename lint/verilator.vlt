// Lint waivers for the RTL; each waiver names its reason.
`verilator_config

// Reset nets are sampled by the assertions' disable-iff clauses, which the
// linter counts as synchronous use; with SYNTHESIS defined (assertions
// removed) no flop samples a reset as data and the warning does not appear.
lint_off -rule SYNCASYNCNET
