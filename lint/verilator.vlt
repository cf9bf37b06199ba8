// Verilator lint waivers for the RTL. Each waiver names its reason.
`verilator_config

// The package holds every shared constant; each unit uses a subset, so
// constants unused in one elaboration are expected there.
lint_off -rule UNUSEDPARAM -file "*/rtl/oxbow_pkg.sv"
