# oxbow-monitor

A time-shared health-monitor engine for up to 16 analog front-end channels, in
synthesizable SystemVerilog for one 50 MHz clock on IHP SG13G2. Locked to the
servo sync pulse, it gives every channel a fixed 1,344-cycle slot in which it
runs the shared offset-voltage instrument's binary search over β, S and the
SM1..SM3 setting, reads the channel's SAR-ADC delay monitor (8-tap thermometer
code), updates the channel's trim and spare request, and sends one 64-bit
Avalon-ST record per measurement. Configuration arrives over Avalon-MM into
shadow registers that act at the next frame.

The specification is [doc/oxbow_monitor.rst](doc/oxbow_monitor.rst): ports, timing to the cycle,
search and outcome rules, delay decode, record layout, register map, reset,
assertions and the test plan.

## Layout

The repository holds a family of blocks for one user; each block is usable
alone, with its own file list, package, specification, tests and flow
settings. `make <target>` runs every block, `make <target> BLOCK=<block>` one.

| path | contents |
|---|---|
| `rtl/<block>.f`, `rtl/<block>/` | a block's file list, package and units |
| `rtl/common/` | shared wrappers (synchronizer, reset synchronizer, flop RAM) and the assertion macros `oxbow_assert.svh` |
| `doc/<block>.rst` | a block's specification |
| `lint/verilator.vlt` | every lint waiver, each with its reason |
| `flow/<block>/` | OpenROAD flow settings and constraints for IHP SG13G2; `flow/*.sh` the release checks |
| `formal/<block>/` | SymbiYosys proof harnesses |
| `tests/<block>/unit/<unit>/` | one self-checking testbench per unit |
| `tests/<block>/top/`, `tests/<block>/model/` | top-level testbench and the C reference model over DPI-C |
| `tests/cases/<block>/` | test lists with named seeds, configurations, coverage list, cover points, mutant table, known failures |
| `tests/run_tests.sh`, `tests/coverage/`, `tests/mutants/` | test runner, coverage report and the deliberate-test-bug (mutant) runner |
| `tests/oxbow_monitor/gl/` | gate-level reset testbench for the synthesized netlist |

Units: `oxbow_frame_sched` (sync, frames, the only time base), `oxbow_afe_switch`
(one-hot SW1/SW2 drive, monitor enables, slot strobe), `oxbow_offset_search`
(SAR sequencer, decision filter, outcome classes), `oxbow_delay_readout`
(finish synchronizers, timeout, capture, decode), `oxbow_trim_bank` (trims,
spare requests, host preload), `oxbow_result_path` (record assembly, FIFO, drop
flag, Avalon-ST source), `oxbow_csr` (Avalon-MM register map, shadow and active
banks, status and interrupt), and the wrappers `oxbow_sync_cell`,
`oxbow_rst_sync` and `oxbow_ram_1r1w`. All are wired into `oxbow_monitor`; no
output is tied off.

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys with
yices and abc, GNU make, g++, python3. For the release flow: the OpenROAD flow
scripts in `$FLOW_HOME` with the ihp-sg13g2 platform, and Icarus Verilog.

CI runs `bash .ci/run`, which checks the tools and runs, in order:

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall --lint-only` and slang on the whole design, Verible format check of every SystemVerilog file |
| `make test` | every unit and top-level test of `tests/cases/oxbow_monitor/unit.list` and `tests/cases/oxbow_monitor/top.list` (`bash tests/run_tests.sh`); ends with `N passed, N failed` |
| `make elab` | Yosys (read_slang) reads the design; fails on a latch, a combinational loop, an undriven or multiply driven net |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points; fails under 90 % or on an unhit point |
| `make formal` | SymbiYosys proofs; fails on anything but a proof |
| `make mutants` | 30 deliberate one-line RTL faults, each applied to a copy and run against its test; fails on a survivor |

One test: `make run-test T=<unit or top test name>`. Release flow, outside
CI: `make pnr` (stock OpenROAD flow, results in `build/flow`, then
`flow/pnr_check.sh`: routing, DRC and slack at both corners on the extracted
parasitics; `make pnr-check` runs the check alone) and `make gl-test`
(gate-level checks of the synthesized netlist; `GL_NETLIST=` picks another).

Every top test runs the block against the C model, which answers the block's
β, S, SM and switch outputs on `comp_i` every cycle and predicts every output
at every edge; a second, independent set of checks in the bench (strobe
monitor against the reference edge, scoreboard, register rules) runs beside
it. All tests start from random initial state (`+verilator+rand+reset+2`) with
assertions on, and a cycle watchdog fails any test that stops progressing.

## What works, and the figures

All figures below were measured on this repository's tests with the seeds of
`tests/cases/`; each names the make target that printed it. The targets are
the requirements' figures.

| requirement | target | measured (make target) |
|---|---|---|
| offset search: β, S and SM setting bit for bit with the model, 200 µV to 70 mV, both signs, all four settings | every record equal | `make test`, search_exact: 2,080 searches, found in setting 0/1/2/3 with S = 0: 125/146/296/425, with S = 1: 156/156/349/427; 0 model mismatches, 0 errors against the ideal search |
| search with comparator noise (σ = 0.5 LSB rms, 5-sample filter) | ≥ 99 % of 10,000 within one code, misses printed | `make test`, search_noise: 10,016 searches, 10,015 within one code (0.9999); the one miss is printed (channel 7, 54.656 mV, β 681 against 683 in setting 3) |
| jitter-free timing over 20,000 slots, random Avalon-MM traffic, random Avalon-ST backpressure, early and missing syncs | 0 cycles of variation | `make test`, timing_soak: 20,033 slot strobes checked against their frames' reference edges, largest variation 0 cycles; 1,253 frames of which 450 free-running, 536 early syncs ignored, 104 syncs at the deadline edge; about 1.45 million random reads and 1.45 million random writes |
| delay readout: all 256 codes agree with the model | 256 of 256 | `make test`, delay_codes: 256 of 256 distinct codes decoded, statuses and taps equal to the model, with INCOMPLETE (timeout) and EARLY_FINISH cases |
| recalibration: drift walks the trim to its limit, spare_req_o in the predicted frame | same frame | `make test`, recal_drift: channel 2 rose in frame 18 (predicted 18), channel 9 in frame 22 (predicted 22); 60 trim updates equal to the model |
| results from a throttled sink match the model in order, drop flag after every drop | every record | `make test`, results_throttled: 320 pushes, 218 accepted, 102 dropped in 4 gaps, 4 flagged records, DROP_CNT 102, 0 mismatches; fifo_pop_drop: a push into a full FIFO at the edge of an acceptance is dropped, DROP_CNT 31 as predicted |
| corner cases | statuses of the specification, slot length unchanged | `make test`, corner_search: under the floor (100, 5, −5, −100, 200 µV), full code of setting 0 (±10.235 mV), beyond the last setting (±82 mV: STUCK_HIGH/LOW), no solution in any setting (NO_SOLUTION), comparator stuck high and stuck low; reset_mid_search: reset in a search and in the report phase, outputs safe during reset, numbering restarts at frame 1 |
| shadow registers, CSR | rules of the specification | `make test`, shadow (writes act at the next frame, HOLD defers, a write at the transfer edge), csr (reset values, unmapped addresses read zero, byteenable, W1C, WC, interrupt) |
| coverage | ≥ 90 % of RTL lines and branches, every cover point hit | `make coverage`: 100.0 % lines (135 of 135 points), 100.0 % branches (136 of 136 points), no exclusion, all 16 test-plan cover points hit |
| formal | slot length constant, no two channels connected | `make formal`: 6 proofs, all pass (k-induction, default parameters): constant slot length and frame schedule, one channel connected with a 32-edge gap, FIFO bounds, Avalon-ST hold |
| mutants | 30 one-line faults, every one caught | `make mutants`: 30 killed (15 control, 15 datapath), 0 survived, 0 waived |

`make test` runs 9 unit tests (7 units, two seeds for frame_sched and
offset_search) and 12 top tests; it printed `21 passed, 0 failed`. The delay
readout records of the search tests come from a plant that drives random
codes, so most of them are BUBBLE by design.

Release flow (outside CI), run once on a copy of this tree with the stock
OpenROAD flow on IHP SG13G2, constraints `flow/oxbow_monitor/constraint.sdc` (20 ns clock,
input and output delays of 6 ns on every port):

| check | target | measured (the `make pnr` flow, then `flow/pnr_check.sh`) |
|---|---|---|
| every net routed, no router DRC violation | 0 unrouted, 0 violations | 12,205 nets routed, 0 unrouted, 0 DRC errors, 0 antenna violations |
| setup, slow and fast corners | no negative slack | worst slack +10.802 ns (slow), +12.659 ns (fast); TNS 0 |
| hold, slow and fast corners | no negative slack | worst slack +0.220 ns (slow), +0.039 ns (fast); TNS 0 |
| size | | 9,902 cells after synthesis (2,365 flops, 205,409 µm²); 12,122 instances after routing, 49.6 % utilization |

The worst setup path runs from `avs_address_i` (6 ns input delay) through the
register decode to the read-data flops. `make gl-test` on that run's
synthesized netlist and on its routed netlist: `4 passed, 0 failed` each time.
It runs the reset check from X in Icarus (every flop and input starts at X;
every control output is known, and 0 during reset) and the top tests shadow,
corner_search and reset_mid_search on the netlist, flattened over the Liberty
cells, in Verilator.

## Known issues

Work may land with these; each is a line and its reason. None is a failing
test: `tests/cases/oxbow_monitor/known_fail.list` is empty.

- **Formal: slot length and one-connected proofs rest on k-induction only.**
  abc pdr did not converge on them (slot length: 5 minutes on an earlier
  harness; one connected: 2 minutes); the
  k-induction proofs hold with helper invariants (`h_*`) that are asserted and
  proved with them. The FIFO and Avalon-ST hold properties are proved by both.
- **Formal: no reachability (cover) run.** Slot 0 is 259 edges from reset; a
  cover run to that depth did not finish in 10 minutes. That the proofs are
  not vacuous rests on the helper invariant tying "in a slot" to the frame
  time and on the simulation twins of every property, which fire on planted
  faults.
- **Formal: not proved** are the step strobes, the push positions, and record
  contents and order; those are checked in simulation only. The harnesses read
  unit-internal register names, so renaming one makes `make formal` fail.
- **Coverage: the branch figure is Verilator 5.052's.** With `--coverage-line`
  case items and else-if arms are line points, so the branch figure counts
  two-way ifs and `?:` arms only. Expression, toggle and FSM coverage were not
  measured.
- **Coverage: thin cover points.** In the coverage run, reset during a search
  is hit once (reset_mid_search), an EARLY_FINISH record once, and a HOLD
  deferral twice.
- **Mutants: four CSR faults are caught by the csr unit test only** (M23, M27,
  M28, M29): no top test writes CTRL with byte lane 0 off, writes TRIM[k] at a
  transfer edge while TRIM[k] is pending, or checks the active bank's reset
  value in the first free-running frame after reset.
- **Mutants: the draw is uneven.** The periodic random source of the one-time
  draw put 10 of the 15 datapath faults in `oxbow_csr.sv` and one in
  `oxbow_offset_search.sv`. The table is tied to line numbers: an RTL edit that
  moves a drawn line makes `make mutants` fail as stale until the row is
  updated.
- **CI time.** `bash .ci/run` took 23 min 12 s restricted to 2 cores of this
  machine (`taskset -c 4,5`), with other work running on the remaining cores;
  a real 2-core CI machine was not measured.
- **Sync sampling in silicon.** All timing figures are exact from the edge
  that first samples `sync_i`; an asynchronous sync carries the usual one-cycle
  sampling uncertainty (specification, section 4.1).
- **Hold margin at the fast corner is thin (+0.039 ns)** and needs a hold
  uncertainty of 0.10 ns where setup uses 0.25 ns (`flow/oxbow_monitor/constraint.sdc` says
  why). With 0.25 ns on hold the routed layout missed fast-corner hold by
  22 ps (56 endpoints) after the flow's hold repair, which works on estimated
  wiring; repairing to a larger margin ran into the flow's buffer limit.
  `flow/oxbow_monitor/config.mk` sets a hold repair margin of 50 ps.
- **Clock-tree fanout.** The routed layout has 141 max-fanout warnings (limit
  8), all on clock-tree leaf buffers driving up to 21 sinks; slew and
  capacitance have none.
- **`tests/oxbow_monitor/gl/tb_gl_reset.sv` restates a few default figures** (slot length,
  SYNC_OFS, register values) because Icarus cannot read `oxbow_monitor_pkg`; they must
  follow a parameter change by hand.
