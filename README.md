# oxbow

Digital blocks for the analog front-ends of a robot arm's joint electronics,
in synthesizable SystemVerilog for IHP SG13G2 at 50 MHz. Each block is usable
alone, with its own file list, package, specification, tests and flow
settings; the shared wrappers are in `rtl/common/`.

| block | what it does | state |
|---|---|---|
| `oxbow_monitor` | time-shared health-monitor engine for up to 16 AFE channels: offset-voltage binary search (β, S, SM setting) and SAR-ADC delay readout in a fixed 1,344-cycle slot per channel locked to the servo sync, trims and spare requests, Avalon-MM configuration in shadow registers, one Avalon-ST record per measurement. Specification [doc/oxbow_monitor.rst](doc/oxbow_monitor.rst) | **release 1.1** |
| `oxbow_spare` | spare-AFE isolation and bypass controller: on a spare request (oxbow_monitor's `spare_req_o`) or a host command it powers a spare, settles it on the channel's input and hands the channel's output over at a fixed phase of the servo cycle with an exact dead time, then isolates and powers down the aged front-end; restore, spare faults, pool exhaustion, sync loss. Specification [doc/oxbow_spare.rst](doc/oxbow_spare.rst) | **release 1.1** |
| `oxbow_ijtag` | IEEE 1687 access network for the oxbow instruments: SIB network with TDR wrappers (offset instrument, delay monitors, monitor trims), lockable segments opened by a static key (LOCK_MODE "KEY", default) or by the challenge-response controller oxbow_auth with one unlock bit per segment (LOCK_MODE "AUTH"), an Avalon-MM bridge into oxbow_monitor's registers, an instrument arbiter, and an IEEE 1149.1 TAP around it; two asynchronous clocks. Specification [doc/oxbow_ijtag.rst](doc/oxbow_ijtag.rst) | **release 1.3** |
| `oxbow_slack` | slack-delay monitor controller for the critical-path instruments of a digital core in its own clock: parallel successive-approximation sweeps of every monitor's guard band (and a linear mode) in observation windows handed over by a toggle handshake, guard watch with debounce and `slack_warn_o`, a history ring in a single-port SRAM with minima, least-squares trend and the sweeps left to an alarm code. Specification [doc/oxbow_slack.rst](doc/oxbow_slack.rst) | 0.1: all units in; lint, elab and test in CI; not released |
| `oxbow_adc_bist` | reduced-code static linearity BIST of a SAR ADC with an incremental sigma-delta converter, for binary, split-capacitor and Vcm-based DACs: the measurement list of major carrier transitions, three-level switch drive through open, non-overlapping IADC phases with chopping, endpoint LSB and DNL through one divider, a one-code-a-cycle sweep of INL with limits, an Avalon-ST record per code and a direct code query. Specification [doc/oxbow_adc_bist.rst](doc/oxbow_adc_bist.rst) | 0.1: all units in; lint, elab and test in CI; not released |
| `oxbow_tvmon` | temperature and supply monitor sampler: ring-oscillator counting in each oscillator's own domain with Gray counters sampled over an exact gate, a round-robin supply multiplexer broken before made, calibration polynomials on one pipelined multiplier, moving average, minima and maxima, limits with hysteresis and debounce driving `temp_crit_o` and `supply_fault_o`, a triggered log in a single-port SRAM, an Avalon-ST sample stream. Specification [doc/oxbow_tvmon.rst](doc/oxbow_tvmon.rst) | 0.1: all units in; lint, elab and test in CI; not released |
| `oxbow_auth` | challenge-response authorization for an IEEE 1687 network (Segment Set Authorization Keys with PRESENT-128): the auth TDR on a 1687 client port, a protocol engine in clk_i with a one-round-a-cycle PRESENT, a single-use challenge from a TRNG, a constant-time verdict, exponential back-off and a lockout held until power-on reset, one unlock bit per segment; oxbow_ijtag's second lock mode. Specification [doc/oxbow_auth.rst](doc/oxbow_auth.rst) | 0.1: all units in; lint, elab and test in CI; not released |

## Layout

| path | contents |
|---|---|
| `rtl/<block>.f`, `rtl/<block>/` | a block's file list, package and units |
| `rtl/common/` | shared wrappers (two-flop synchronizer, reset synchronizer, toggle-handshake crossing, flop RAM, single-port RAM, Avalon-MM slave front end with its package) and the assertion macros `oxbow_assert.svh` |
| `doc/<block>.rst` | a block's specification |
| `lint/verilator.vlt`, `lint/<block>.vlt` | every lint waiver, each with its reason (no new block needed one) |
| `flow/<block>/` | OpenROAD flow settings and constraints for IHP SG13G2; `flow/pnr_check.sh` and `flow/gl_test.sh` the release checks |
| `formal/<block>/` | SymbiYosys harnesses and tasks, `faults.tsv` (one deliberate test bug per task); `formal/run_formal.sh` runs the tasks, `formal/check_faults.sh` shows each task failing on its fault |
| `tests/<block>/unit/<unit>/` | unit testbenches |
| `tests/<block>/top/`, `tests/<block>/model/` | top-level testbench and its reference model (C over DPI-C for oxbow_monitor and oxbow_adc_bist, SystemVerilog classes for the other blocks) |
| `tests/<block>/checkers/` | checkers with reference models or history, bound to the unit instances from the benches and the formal harnesses |
| `tests/cases/<block>/` | test lists with named seeds, configurations, coverage list, cover points, waivers, mutant table, known failures |
| `tests/run_tests.sh`, `tests/coverage/`, `tests/mutants/` | test runner, coverage runner and report, the deliberate-test-bug (mutant) runner and its one-time draw |
| `tests/<block>/gl/` | gate-level reset testbench of a block's synthesized netlist (oxbow_monitor, oxbow_spare, oxbow_ijtag, oxbow_adc_bist, oxbow_auth), and a `build.args` for checkers bound to the netlist's ports |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys with
yices, bitwuzla and abc, GNU make, g++, python3. For the release flow: the
OpenROAD flow scripts in `$FLOW_HOME` with the ihp-sg13g2 platform, and
Icarus Verilog.

Every target runs all blocks of the Makefile's `ALL_BLOCKS`; `BLOCK=<block>`
picks one. CI runs `bash .ci/run`, which checks the tools, then runs `make
lint`, `make elab` and `make test` for every block and the closure checks
`make coverage`, `make formal` and `make mutants` of oxbow_monitor,
oxbow_spare and oxbow_ijtag, side by side with the machine's cores shared
between them (three checks at a time on six cores or more, two below). The
new blocks' closure checks were run once outside CI (their sections say so);
they have not joined CI yet (known issues, CI time).

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall --lint-only` and slang on each block at its defaults and at every configuration of `tests/cases/<block>/configs.list`, Verible format check of every SystemVerilog file |
| `make elab` | Yosys (read_slang) reads each block at the same configurations; fails on a latch, a combinational loop, an undriven or multiply driven net |
| `make test` | every unit and top-level test of `tests/cases/<block>/unit.list` and `top.list` of every block in one job pool (`bash tests/run_tests.sh <block>,<block>,...`: top benches build first, a test starts as soon as its bench is built, Verilator's runtime objects are compiled once); each block prints `<block>: N passed, N failed`, the last line is the total; seconds per test in `build/<block>/logs/durations.txt` |
| `make coverage` | line and branch coverage of the block's RTL and the test plan's cover points; fails under 90 % or on an unhit point |
| `make formal` | SymbiYosys proofs and covers; fails on anything but a proof or a reached cover |
| `make mutants` | 30 deliberate one-line RTL faults, each applied to a copy and run against its test; fails on a survivor beyond the waived ones |
| `make formal-faults` | every formal task run on a copy with its one deliberate fault of `formal/<block>/faults.tsv`; fails unless every task fails (outside CI) |

One test: `make run-test BLOCK=<block> T=<name>` (every line of that name,
at every configuration). Release flow, outside CI, one block at a time: `make
pnr BLOCK=<block>` (stock OpenROAD flow into `build/<block>/flow`, then
`flow/pnr_check.sh`: every clock of the SDC at its period, routing, DRC, and
setup and hold at both corners on the extracted parasitics, the hold of the
port paths (inputs to flops, flops to outputs) reported on its own, and every
port delay of the SDC with its minimum apart from its maximum; `make pnr-check`
runs the check alone) and `make gl-test BLOCK=<block>` (`flow/gl_test.sh`:
the reset check from X in Icarus on the PDK's cell models, then top tests on
the netlist flattened over the Liberty cells in Verilator; `GL_NETLIST=`
picks another netlist, e.g. the routed `6_final.v`, `FLOW_WORK=` another
flow folder).

All top tests start from random initial state (`+verilator+rand+reset+2`)
with assertions on, and a cycle watchdog fails any test that stops making
progress.

## oxbow_monitor release 1.1

Release 1.1 has every feature of the specification, configurable by module
parameters (NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS, TDC_TAPS, SYNC_OFS,
FIFO_DEPTH; two instances with different configurations can sit in one
design). The ID register reads `0x4F58_0101` (block "OX", version 1.1). It
repairs release 1.0, which ignored a sync 21,504 to 21,759 cycles after the
previous frame's reference and free-ran at 21,760 cycles at the least: frames
are now spaced by FRAME_SPACING, the 21,504-cycle frame of the requirements
(FRAME_CYC; longer only where SYNC_OFS is as long as the slots, specification
section 4.3), and a frame that starts in the previous frame's last slot
defers its frame-start edge (shadow transfer, frame number, FREE_RUN) until
that slot has pushed its records, so the slot keeps its own bank and its
records their frame's number and flag. All figures were measured on this
repository's tests with the seeds of `tests/cases/oxbow_monitor/`; each names
the make target that printed it. The targets are the requirements' figures.

| requirement | target | measured (make target) |
|---|---|---|
| offset search: β, S and SM setting bit for bit with the model, 200 µV to 70 mV, both signs, all four settings | every record equal | `make test`, search_exact: 2,080 searches, found in setting 0/1/2/3 with S = 0: 125/146/296/425, with S = 1: 156/156/349/427; 0 model mismatches, 0 errors against the ideal search. Also at the small, max, min and odd configurations: 2,082 / 2,080 / 2,080 / 2,080 searches, 0 errors |
| search with comparator noise (σ = 0.5 LSB rms, 5-sample filter) | ≥ 99 % of 10,000 within one code, misses printed | `make test`, search_noise: 10,016 searches, 10,015 within one code (0.9999); the one miss is printed (channel 7, 54.656 mV, β 681 against 683 in setting 3) |
| jitter-free timing over 20,000 slots, random Avalon-MM traffic, random Avalon-ST backpressure, early and missing syncs | 0 cycles of variation | `make test`, timing_soak: 20,011 slot strobes checked against their frames' reference edges, largest variation 0 cycles; 1,251 frames of which 495 free-running, 403 early syncs ignored, 100 syncs at the deadline edge, syncs also from t = FRAME_SPACING into the previous frame's tail; about 1.40 million random reads and 1.40 million random writes. Shortened runs at small/max/min/odd: 600/1,604/612/615 strobes, variation 0 |
| frames start on every sync 21,504 cycles or more apart; free run at the programmed period | every sync a frame, free-running frames every P | `make test`, sync_spacing: syncs 21,504, 21,505, 21,522, 21,704, 21,730, 21,731 (the last deferred and the first undeferred frame start), 21,748 and 21,759 cycles apart each start a frame with every slot strobe at its reference + SYNC_OFS + k x 1,344, no SYNC_EARLY, every record with its own frame's number and no free-running flag, a register written between two close frames acting in the frame section 4.3 gives; FRAME_PERIOD of those values and one 100 below FRAME_SPACING (clamped): free-running frames exactly every P cycles, flagged, SYNC_MISSING set; a sync at t = FRAME_SPACING - 1 flagged early (8 spacings, 9 periods, 0 errors; also at small and min) |
| delay readout: all 256 codes agree with the model | 256 of 256 | `make test`, delay_codes: 256 of 256 distinct codes decoded, statuses and taps equal to the model, with INCOMPLETE (timeout, also with DM_TIMEOUT above its limit) and EARLY_FINISH cases. At small/min/odd all 16/4/128 codes; at max (15 taps) 2,002 distinct codes of a 2,048-code random sample of seed 3909 plus zero, all ones and every thermometer code |
| recalibration: drift walks the trim to its limit, spare_req_o in the predicted frame | same frame | `make test`, recal_drift: channel 2 rose in frame 18 (predicted 18), channel 9 in frame 22 (predicted 22); 60 trim updates equal to the model |
| results from a throttled sink match the model in order, drop flag after every drop | every record | `make test`, results_throttled: 320 pushes, 218 accepted, 102 dropped, 4 flagged records, DROP_CNT 102, 0 mismatches (small: 60 pushes, 27 drops; max: 384 pushes, 122 drops; min: 26 pushes, 7 drops; odd: 100 pushes, 32 drops); fifo_pop_drop: a push into a full FIFO at the edge of an acceptance is dropped, DROP_CNT 31 as predicted |
| corner cases | statuses of the specification, slot length unchanged | `make test`, corner_search: under the floor (100, 5, −5 µV), full code of setting 0 (±10.235 mV), beyond the last setting (±82 mV: STUCK_HIGH/LOW), no solution in any setting (NO_SOLUTION), comparator stuck high and stuck low; reset_mid_search: reset in a search and in the report phase, outputs safe during reset, numbering restarts at frame 1 |
| shadow registers, CSR | rules of the specification | `make test`, shadow, csr, ctrl_lane0_off (CTRL with byte lane 0 off), trim_pending_transfer (TRIM[k] written at a transfer edge while pending), reset_bank_free_run (the active bank's reset values in the first free-running frames) |
| coverage | ≥ 90 % of RTL lines and branches, every cover point hit | `make coverage`: 100.0 % lines (122 of 122 points), 100.0 % branches (110 of 110 points), no exclusion, all 37 test-plan cover points hit (over 53 coverage points) |
| formal | slot length constant, no two channels connected | `make formal`: 15 tasks pass: schedule (constant slot length and frame schedule with frames spaced by FRAME_SPACING and the deferred frame start, one channel connected with a 32-edge gap, 25 properties), FIFO bounds and Avalon-ST hold, each proved unbounded at the default and the small configuration; reachability covers at the small configuration: slot 0 connect after a sync, the last slot's disconnect, a free-running frame from t = FRAME_CYC and its deferred frame start, the frame start of a sync sampled at t = FRAME_CYC, the next frame's slot 0 at the previous frame's t = FRAME_BUSY, a FIFO drop; `make formal-faults`: 15 of 15 caught |
| mutants | 30 one-line faults, every one caught | `make mutants`: 29 killed, 1 waived (M29, see known issues), 0 survived; every fault drawn across the seven units (15 control, 15 datapath) and caught by a top-level test |

`make test` runs 9 unit tests and 16 top tests at the defaults, 7 top tests
at each of the small and min configurations and 6 at max and odd of
`tests/cases/oxbow_monitor/configs.list`, and one frame_sched unit test at
long_ofs; it printed `oxbow_monitor: 52 passed, 0 failed` (`bash .ci/run` on a
clean clone of bd2a037).

Release flow (outside CI), run with the stock OpenROAD flow on IHP SG13G2 at
the defaults on a copy of commit b6e263d (the 1.1 RTL: the netlist
synthesized from commit f5dc2b5, after the last change to the block's RTL, is
byte-identical), eight cores, constraints `flow/oxbow_monitor/constraint.sdc`
(20 ns clock; port delays of 6 ns at the most and 0.09 ns at the least on
inputs, outputs held 0.09 ns after the edge: a neighbouring flop's fastest
clock-to-output, the SDC says why):

| check | target | measured (`make pnr`, then `flow/pnr_check.sh`) |
|---|---|---|
| every net routed, no router DRC violation | 0 unrouted, 0 violations | 11,545 signal nets routed, 0 unrouted, 0 DRC errors, 0 antenna violations |
| setup, slow and fast corners | no negative slack | worst slack +9.771 ns (slow), +12.196 ns (fast); TNS 0 |
| hold, slow and fast corners, ports included | no negative slack | worst slack +0.295 ns (slow), +0.064 ns (fast); inputs to flops +0.629 / +0.223 ns, flops to outputs +0.944 / +0.306 ns; TNS 0; 198 hold buffers |
| size | | 9,103 cells after synthesis (2,376 flops, 208,667 µm²); 11,466 instances after routing without fill cells, 50.1 % utilization |

`make gl-test` on that run's synthesized netlist and on its routed netlist:
`gl-test: PASSED` each time (the reset check from X in Icarus — every flop and
input starts at X, every control output is known and 0 during reset, 2,494
edges, 0 errors — and the top tests shadow, corner_search and
reset_mid_search on the netlist in Verilator).

The max configuration (16, 12, 64, 4, 15, 4095, 64) was synthesized once and
timed by OpenSTA at the slow corner before placement: 15,459 cells, worst
data path +11.61 ns (register read data). Its reset recovery paths fail there
(−8.33 ns) because the reset net is not yet buffered; placement and routing
were not run at that configuration.

## oxbow_spare release 1.1

Release 1.1 has every feature of the specification, configurable by module
parameters (NUM_CH, NUM_SPARE). The ID register reads `0x4F53_0101` (block
"OS", version 1.1; checked by the csr test against the specification's value
and by the gate-level reset bench on the netlist). It repairs release 1.0,
whose request queue used `spare_req_i` unregistered in several flops, so a
reset of oxbow_monitor alone could leave a channel QUEUED for ever: the pin
now passes one register (`spare_req_q`) before the queue, and a request is
enqueued one edge later (DONE_LAT_C unchanged; from `spare_req_o`'s rise add
2, specification section 7). Its csr sits on the shared
Avalon-MM slave front end `rtl/common/oxbow_avmm_slave.sv` (no wait states).
Measured on the tests of `tests/cases/oxbow_spare/` (four configurations: the
defaults NUM_CH 16 / NUM_SPARE 2, NUM_SPARE 1, NUM_SPARE 4, NUM_CH 4), all
rerun on the release RTL; the targets are the requirements' and the
specification's:

| requirement | target | measured (make target) |
|---|---|---|
| every output switchover HANDOVER_OFS cycles after its sync | 0 cycles of variation over ≥ 2,000 handovers | `make test`, handover_soak: 2,000 handovers with random timing registers, largest variation 0 cycles; 500 at NUM_SPARE 4, variation 0 |
| output dead time exactly DEADTIME | every time | `make test`, handover_soak: every one of 2,000 dead windows equal to its DEADTIME (1 to 16 cycles) |
| request with a free spare to done | ≤ WARMUP + SETTLE + one sync period + DEADTIME + 5 | `make test`, done_latency: W 40, S 24, D 6, P 250: 76 to 325 cycles, the specification's bound 76..325 |
| electrical rules at every cycle | no contention, no floating node beyond the dead time, no unpowered or unsettled spare connected, power-down after isolation | every top test: the model's rule checker, 0 violations |
| error cases | specification section 12 | `make test`: no_spare, spare_fault, sync_missing (forced switchover at the predicted edge), cmd_error, reset_in_step (every step), random_ops (every job kind and dispatch rank); req_tear (release 1.1): `spare_req_i` cleared between edges at swept phases and by a reset of oxbow_monitor alone, the queue's input changes only at clk_i edges (the edge-change checker fired on the 1.0 RTL), queue and wait set as the model, the channel served afterwards |
| with oxbow_monitor | handover at the predicted strobe | `make test`, with_monitor: a drifting offset raised `spare_req_o` in frame 7 (predicted 7), switchover at sync + HANDOVER_OFS |
| coverage | ≥ 90 % lines and branches | `make coverage`: 100.0 % lines (149 of 149), 98.9 % branches (93 of 94), 71 test-plan cover points hit (the front end's lines and branches counted with the block's) |
| formal | the four rules | `make formal`: 2 tasks pass: the four rules and the queue and map properties (41) proved unbounded by k-induction at NUM_CH 4, NUM_SPARE 2; 4 reachability covers reached (a replace, a restore, a move after a spare fault, a forced handover) |
| mutants | 30 faults caught | `make mutants`: 30 killed, 0 survived, 0 waived (15 control, 15 datapath, drawn across the six units; the eight csr rows whose lines went with the move to the front end redrawn on the new lines, as the table's header says) |

`make test` printed `oxbow_spare: 39 passed, 0 failed` (req_tear at the
defaults and ch4 added; `bash .ci/run` on a clean clone of bd2a037).

Layout (outside CI), run with the stock OpenROAD flow on IHP SG13G2 at the
defaults on a copy of commit 6b29f54 (the 1.1 RTL of the block), eight cores,
constraints `flow/oxbow_spare/constraint.sdc` (20 ns clock; port delays of
6 ns at the most and 0.09 ns at the least, outputs held 0.09 ns after the
edge):

| check | target | measured (`make pnr BLOCK=oxbow_spare`, then `flow/pnr_check.sh`) |
|---|---|---|
| every net routed, no router DRC violation | 0 unrouted, 0 violations | 4,779 signal nets routed, 0 unrouted, 0 DRC errors, 0 antenna violations |
| setup, slow and fast corners | no negative slack | worst slack +9.470 ns (slow), +12.077 ns (fast); TNS 0 |
| hold, slow and fast corners, ports included | no negative slack | worst slack +0.309 ns (slow), +0.063 ns (fast); inputs to flops +0.381 / +0.133 ns, flops to outputs +0.737 / +0.207 ns; TNS 0; 78 hold buffers |
| size | | 4,410 cells after synthesis (839 flops, 80,028 µm²); 4,772 instances after routing without fill cells, 48.2 % utilization |

`make gl-test BLOCK=oxbow_spare` on that run's synthesized netlist and on its
routed netlist: `gl-test: PASSED` each time. The reset check from X in Icarus
(`tests/oxbow_spare/gl/tb_gl_reset.sv`: every flop and input starts at X;
at the reset assertion, before any clock edge, every primary is connected and
powered and every spare off and disconnected; every output known from then
on) also reads ID, PARAM and an unmapped address, runs a REPLACE command with
syncs every 400 cycles and checks its control edges against the
specification's replace table (break at the sync + HANDOVER_OFS, make
DEADTIME later, then isolation and power-down, the map, DONE_CNT and irq),
and asserts reset again with the spare serving: every control back to its
reset state at once (1,799 edges, 5 syncs, break at edge 556 and make at
560, 0 errors). The top tests csr, replace_basic, reset_in_step and
random_ops ran on the netlist in Verilator with the model checking every
output at every edge (req_tear reads a unit inside the block and is left out
of the netlist's build).

## oxbow_ijtag release 1.3

Release 1.3 repairs release 1.2 (no new feature; IDCODE unchanged, its
version field carries the major release): a crossing's source end
(`rtl/common/oxbow_xfer.sv`) launches nothing while it is in reset, so its
word changes only with a request toggle: an update whose toggle left before
a trst loads in clk_i with that word at an edge before the clear, or not at
all, though X1 and X3 send at every TCK edge of Test-Logic-Reset.
oxbow_auth's two crossings use the same file. The figures below were
measured on the 1.3 RTL (`bash .ci/run` on a clean clone of e78eaf8, and the
layout of 17f3de4, whose RTL is the same).

Release 1.2 repaired release 1.1. In 1.1 a trst cleared the clk_i
ends of the crossings asynchronously while the arbiter and the Avalon-MM
master (rst_ni alone) kept clocking, so they could sample a half-cleared
drive word or bridge command. Now `rtl/common/oxbow_rst_join.sv` takes a
trst_ni pulse of any width into a pending flag and clears the clk_i ends at
the second clk_i edge after it (rst_ni still clears them at once); the flag
also holds the tck_i ends in reset until the clk_i ends have cleared, so
neither end of a crossing sees the other's toggles from before a reset; a
crossing's source word (`oxbow_xfer`'s `hold_q`) has no reset, so a source
reset never changes it under a load. oxbow_auth (LOCK_MODE "AUTH") takes the
same wrapper for its clk_i end. The SDC now times the flops' asynchronous
clear and preset arcs (`sta_preset_clear_arcs_enabled`), so the clear's path
to the readers is a timed path. The lock mode is release 1.1's, unchanged.

Release 1.1 adds the lock mode (parameter `LOCK_MODE` of both tops,
specification section 7): `"KEY"` (default) is release 1.0's key_lock,
logic unchanged; `"AUTH"` hosts oxbow_auth behind SIB_key (the 68-bit auth
TDR in place of the key TDR, `KEY_W` = 128, unlock bit k locking SIB_mon,
SIB_ofs, SIB_dly). New ports `por_ni`, `entropy_req_o`, `entropy_valid_i`,
`entropy_i` (unused in KEY mode, `entropy_req_o` 0 there).
`rtl/oxbow_ijtag.f` lists oxbow_auth's package and units, so both modes build
from it. IDCODE is unchanged (`0x1168_7001`, version field 1 = major release).
Release 1.0 (LOCK_MODE "KEY" alone, the same logic) was declared on the KEY
rows below and on a layout of commit cc2fd8b (specification section 17). The
tests run the full TAP top, a second network through its client scan port,
and a real oxbow_monitor with its C plant model; an independent network model
predicts every TDO bit of every scan. Measured on the tests of
`tests/cases/oxbow_ijtag/` (KEY: default and small configurations; AUTH:
configuration `auth`, the `cfg=auth` lines):

| requirement | target | measured (make target) |
|---|---|---|
| IJTAG_ACCESS path with every SIB closed | 4 bits | `make test`, sib_random: 4 by marker flush in both modes; all open 753 (KEY), 757 (AUTH) |
| random SIB open/close scans, path lengths by flush patterns | ≥ 1,000 | `make test`, sib_random: 1,000 scans per run; KEY 1,012 and 1,030 lengths checked (81 and 79 distinct), small 1,033 (48 distinct), AUTH 1,132 (91 distinct) |
| AUTH: exactly the configured segments open | specification section 7.2 | `make test`, auth_unlock: 8 of 8 masks of the three segments opened exactly, the others captured 0; relock by LOCK (4) and Test-Logic-Reset (5); a wrong response and a response for another configuration opened nothing; credentials from the PRESENT-128 reference of `tests/oxbow_auth/model` |
| bridge transaction after its Update-DR | ≤ 12 clk_i cycles + the slave's latency | `make test`, bridge_slave: worst 4.12 cycles + the slave's waitrequest and read latency over 270 transactions, in KEY and AUTH; bridge_monitor (KEY): 107 accesses, worst 5.69 cycles |
| no lost or torn update at clock ratios 1/10 to 3 | 0 | `make test`, clock_ratio: 12 ratios, 0 torn words, in KEY and AUTH |
| offset search run through ofs_tdr scans | ≥ 50 offsets equal to the plant model | `make test`, ofs_search: 60 of 60 in KEY and in AUTH (after an AUTH unlock) |
| delay codes through dly_tdr | 256 codes | `make test`, dly_codes: 256 of 256 in KEY and AUTH |
| key, lockout, locked segments, ownership, resets | specification sections 7, 11 and the error table | `make test`, key_lock, locked_scan, ownership, tck_stop, resets, reset_tck_stopped, tap_states (32 of 32 TAP transitions), idcode_bypass, tdr_values (KEY), auth_unlock (AUTH) |
| a trst with an update in its crossing loads the word its toggle carried or nothing (release 1.3) | the old drive, the carried word, then open; never a word no toggle carried | `make test`, trst_upd_inflight: TCK 8.23 ns running through a 3 ns trst, falls at 0.2 ns steps over four clk_i periods after the Update-DR edge: X1 and X3 400 falls each, 250 loaded before the clear and 150 not, 0 wrong on both networks; clk_i stopped before the load edge, twice each: the carried word from the second edge after the resume, open from the third; unit xfer: the source end reset with a toggle in flight and new data offered at every source edge, at four clock ratios, 1,280 trials per seed (817 and 832 loaded before the clear, 463 and 448 not), never a word offered in reset; each fails on the 1.2 RTL (404 errors at the top, 752 and 824 in the unit runs); in KEY and AUTH |
| a trst at any phase of clk_i leaves the bus and the macro drive whole (release 1.2) | before or reset values only; no replay; no crossing end reset alone | `make test`, trst_clk_phase: trst_ni at 0.5 ns steps over clk_i and around a bridge WRITE's load edge, the drive words clear at the second clk_i edge, every bus transfer a whole command or none, the crossed words change only at clk_i edges (`tests/common/oxbow_edge_change_chk.sv`; it fired on the 1.1 RTL); trst_short_pulse: pulses of 0.2 to 45 ns, with clk_i stopped, back to back, no command replayed or torn; trst_tck_first: the tck_i ends wait for the clk_i ends, no stale response; in KEY and AUTH |
| coverage | ≥ 90 % lines and branches | `make coverage`: 100.0 % lines (88 of 88), 100.0 % branches (140 of 140), 57 test-plan cover points hit; AUTH runs (auth_unlock, sib_random through `tests/oxbow_ijtag/unit/top_auth`) merged in, their 5 checker covers hit |
| formal | as 1.0 | `make formal`: 9 tasks pass on the 1.3 RTL (KEY mode; no task for AUTH, see known issues; the harnesses cover the arbiter and key lock, not the network's resets or crossings, and read no file that 1.3 changed); `make formal-faults`: 9 of 9 caught (run at 204d747, whose arbiter and key lock are those of 1.3) |
| mutants | 30 faults caught | `make mutants`: 30 killed, 0 survived, 0 waived (1,167 s on 2 jobs, on the 1.3 RTL) |

`make test` printed `oxbow_ijtag: 45 passed, 0 failed` (`bash .ci/run` on a
clean clone of e78eaf8, the 1.3 RTL: 40 top runs, 11 of them in AUTH, with
trst_clk_phase, trst_short_pulse, trst_tck_first and trst_upd_inflight in
both modes; 5 unit runs, the rst_join bench among them).

Layout (outside CI), run with the stock OpenROAD flow on IHP SG13G2 at the
defaults (LOCK_MODE "KEY") on the flow inputs of commit 17f3de4 (the 1.3
RTL), eight cores, constraints `flow/oxbow_ijtag/constraint.sdc` (tck_i and
clk_i at 20 ns each; port delays of 30 % of the period at the most and
0.09 ns at the least against each port's own clock, TMS and TDI between 0 ns
and 30 % of the period after the falling TCK edge, at which the tester drives
them, outputs held 0.09 ns after the edge; every crossing bounded with its
reason; asynchronous clear and preset arcs timed). Hold is repaired to 80 ps
on the estimated parasitics (`flow/oxbow_ijtag/config.mk`). One run (825 s
by the flow's stage times); `flow/pnr_check.sh` of 4fae3a4, which also fails
a port whose maximum and minimum delays name different clock edges:

| check | target | measured (`make pnr BLOCK=oxbow_ijtag`, then `flow/pnr_check.sh`) |
|---|---|---|
| both clocks at 50 MHz | 20 ns each | tck_i 20 ns, clk_i 20 ns |
| every net routed, no router DRC violation | 0 unrouted, 0 violations | 9,690 signal nets routed, 0 unrouted, 0 DRC errors, 0 antenna violations (2 diodes inserted) |
| setup, slow and fast corners | no negative slack | worst slack +0.892 ns (slow: trst_ni's assertion through the clear arcs to the TDO flop at the falling TCK edge), +2.641 ns (fast); TNS 0; from TMS and TDI +3.204 ns (slow) and +3.573 ns (fast), into the TAP state flops |
| hold, slow and fast corners, ports included | no negative slack | worst slack +0.325 ns (slow), +0.067 ns (fast); inputs to flops +0.438 / +0.164 ns, flops to outputs +0.730 / +0.206 ns; TNS 0; 853 hold buffers |
| size | | 7,047 cells after synthesis (1,795 flops, 141,703 µm²; the 1.2 RTL synthesized by the same flow: 6,835 cells, 142,429 µm², the same flops and a different combinational mapping by ABC); 9,312 instances after routing without fill cells, 55.1 % utilization |

`make gl-test BLOCK=oxbow_ijtag` on that run's synthesized netlist and on its
routed netlist (`GL_NETLIST=.../6_final.v`), with the benches of commit
f06dfc8 (those of 17f3de4): `gl-test: PASSED` each time (456 s and 441 s). The
reset check from X in Icarus (`tests/oxbow_ijtag/gl/tb_gl_reset.sv`: every
flop and input starts at X; 233 clk_i and 239 TCK edges, 0 errors) runs TCK
at two ratios to clk_i, 0.77 and 2.86: at the reset assertion, before any
clock edge, TDO is disabled and low, the macros' drive is open (`sw_o`,
`dac_*`, `sm_o`, `dm_en_o` and `net_owns_o` 0), `entropy_req_o` is 0 and the
Avalon-MM master idle with a zero command; every output stays known; after
release IDCODE reads `0x1168_7001`, Capture-IR loads `0001`, the
IJTAG_ACCESS path is 4 bits with every SIB capturing closed, the engine's
drive reaches the macros, and a second trst and rst_ni in Shift-DR clears
every output at once. The top tests clock_ratio (12 TCK/clk_i ratios from
0.1 to 3, 0 torn words), update_in_flight (ratios 3 and 1/1.13), resets,
bridge_slave and trst_upd_inflight (X1 and X3: 400 trst falls each, 250
loaded before the clear and 150 not, 0 wrong, on both networks; clk_i
stopped twice each) ran on the netlist in Verilator, the network model
checking every TDO bit.

## oxbow_slack 0.1 (not released)

All seven units of the specification (core_count, dly_drive, sweep, guard,
history, trend, csr) are in and wired into `oxbow_slack`, configurable by
NUM_MON (1..32), DLY_BITS (2..6) and HIST_DEPTH (16..256); the ID register
reads `0x4F4C_0001`. Two clocks (clk_i, core_clk_i) with their own reset
synchronizers; the window handshake is a toggle pair through
`oxbow_sync_cell`, the count word a quasi-static word read after done
(specification section 5 says why and the SDC bounds it). The history is
`rtl/common/oxbow_ram_1p.sv`, 1,024 x 16 at the defaults (the SG13G2 macro in
the flow). The csr sits on `rtl/common/oxbow_avmm_slave.sv` with waitrequest
for history reads. Measured on the tests of `tests/cases/oxbow_slack/`
(defaults and the min, max and odd configurations), an SV-class model
predicting every result, status, history entry, minimum and trend figure:

| requirement | target | measured (make target) |
|---|---|---|
| parallel sweeps at core_clk_i/clk_i 0.25 to 2, every status | ≥ 1,000 results equal to the model | `make test`, sweep_ratio: 1,061 monitor results over 71 sweeps at ratios 0.25, 0.5, 1, 1.5 and 2 (OK 525, NOT_EXERCISED 392, NO_SLACK 77, BEYOND_RANGE 67), every one equal to the model |
| window cost | ≤ OBS_CYC core cycles + SETTLE_CYC + 16 clk_i cycles at every ratio | `make test`, sweep_ratio: worst OBS_CYC x Tc + SETTLE_CYC + 9.99 clk_i cycles, at ratio 0.25 (4.94 to 6.98 at 0.5 to 2) |
| no lost or double-counted core cycle | 0 | `make test`, count_exact: 354 windows, 32,009 core edges counted, 0 lost or double-counted; 150 CNT_LAST reads equal |
| slack_warn_o after the DEBOUNCE-th violating window | ≤ 8 clk_i cycles | `make test`, guard_warn: worst 2.78 clk_i cycles over 4 warning rises; cleared by WARN_CLEAR clean windows and by the host |
| trend walks to its alarm at the predicted sweep | same sweep | `make test`, trend_alarm: every monitor alarms at the sweep the model predicts (10, 22 and 39; none for the rising ones); 64 trend updates of 1,024 edges each, as specified; unit test trend (three seeds): every slope and remaining-sweeps figure equal to the model |
| history wrap, reads racing the writer | no torn entry | `make test`, hist_wrap (72 sweeps into 64 slots, every entry, minimum and sweep number equal), hist_race: 8,278 reads racing 24 records and trend updates, worst wait 33 cycles (specification bound 34), none torn |
| error cases | specification section 12 | `make test`: core_clock_stop and core_reset_window (time-out at exactly WIN_TIMEOUT edges, sweep aborted, CORE_CLOCK, no history write), timeout_lowered (WIN_TIMEOUT written in 20 windows, 16 of them sweep windows: lowered to or below the running timer + 1, the time-out at the edge after the write's accepting edge, the sweep aborted with the section 12 effects; above it, at the new bound; beyond the done, completed; every top test checks each window's time-out edge against the bound in force in each cycle), cnt_saturation, shadow_write (codes and masks written in a window take effect at the next boundary), abort_sweep, reset_in_sweep, linear_mode, sweep_timer, bus_random |
| formal | codes only outside a window and a window only after the settle time; one RAM access per cycle; no lost or duplicated window | `make formal BLOCK=oxbow_slack` (outside CI): 7 tasks pass (k-induction and abc pdr at small configurations, 7 reachability covers); `make formal-faults`: 7 of 7 planted faults caught |
| coverage | ≥ 90 % lines and branches | `make coverage BLOCK=oxbow_slack` (outside CI, on 20b048b): 100.0 % lines (159 of 159), 100.0 % branches (206 of 206), one exclusion with its reason, 72 test-plan cover points hit |
| mutants | 30 faults caught | `make mutants BLOCK=oxbow_slack` (outside CI): 30 killed, 0 survived, 0 waived (15 control, 15 datapath; 14 caught by the unit benches); after dly_drive's time-out assertions were restated, its four rows (M04, M05, M06, M27) were run again alone (`MUTANT_TABLE` of those rows): 4 killed |

`make test` printed `oxbow_slack: 39 passed, 0 failed` (`bash .ci/run` on a
clean clone of 20b048b: 29 top runs over the four configurations, 10 unit
runs, dly_drive's tmo_lower among them).

Synthesis (`make synth BLOCK=oxbow_slack`, once): 20,851 cells, 2,923 flops,
411,742 µm² with the SRAM macro; OpenSTA before placement, data paths:
+4.674 ns worst setup (core counters at 10 ns), +6.568 ns on clk_i; reset
recovery not yet buffered. Not done for a release: the layout (a run of the
stock flow reached global routing with setup +2.97 ns and hold +0.079 ns,
but detailed routing did not converge: 11,233 violations after three passes,
stopped), `make gl-test`, and the closure checks in CI.

## oxbow_adc_bist 0.1 (not released)

All units of the specification (seq, sw_drive, iadc_ctrl, dsp with its shared
restoring divider, stream, csr) are in and wired into `oxbow_adc_bist`,
ADC_BITS 6..12 (default 10, fewer at run time); the ID register reads
`0x4F41_0001`. Binary-weighted, split-capacitor (SPLIT_POS) and Vcm-based DAC
families, each with its measurement list (specification section 2.2), a
first-order incremental converter of M = 2^OSR_LOG2 cycles with optional
chopping, DNL of every width index through one divider, and a code sweep of
one code a cycle into an Avalon-ST record stream. Measured on the tests of
`tests/cases/oxbow_adc_bist/` (defaults and ADC_BITS 6 and 12, FIFO depths 2
and 16) against a C model over DPI-C (a SAR ADC with seeded capacitor
mismatch and a 3-sigma worst case, exact transitions by search, the IADC loop
driven by the block's own pins):

| requirement | target | measured (make target) |
|---|---|---|
| every register result and per-code record equal to the model | ≥ 200 mismatch instances, three families, ADC_BITS 6, 10 and 12 | `make test`, exact_binary, exact_split, exact_vcm: 200 instances per family at each of ADC_BITS 6, 10 and 12, plus 150 per family at BITS 12 under ADC_BITS 12; every register and record equal to the model, 0 mismatches |
| INL error against the true characteristic, default settings | ≤ 0.25 LSB rms, ≤ 0.6 LSB worst, misses printed | `make test`, inl_accuracy (200 instances per family, the first the 3-sigma case): rms 0.0090 / 0.0087 / 0.0158 LSB, worst 0.043 / 0.044 / 0.067 LSB (binary / split / Vcm-based), no miss; the stream is on to collect the records |
| 10-bit test without the stream | ≤ 23,040 cycles (460.8 µs) | `make test`, test_time: 18,716 / 20,289 / 17,109 cycles = 374.3 / 405.8 / 342.2 µs (binary / split / Vcm-based); 26,577 cycles at 12 bits (split) |
| electrical rules every cycle | no overlapping phases, no plate on two references, test mode released | every top test: the bound checker, 0 violations |
| error cases | specification section 11 | `make test`: overrange, gain_error, cmp_stuck_high, cmp_stuck_low, abort_every_state, reset_every_state, cfg_write_busy, stream_throttle, missing_codes, saturation, query_codes, chop, random_bus |
| formal | phases never overlap and are GAP_CYC apart; plates through open for SW_GAP cycles; test mode only in MEASURE | `make formal BLOCK=oxbow_adc_bist` (outside CI): 2 tasks, 35 properties proved by k-induction over seq, sw_drive and iadc_ctrl at a small configuration, 4 covers reached |
| coverage | ≥ 90 % lines and branches | `make coverage BLOCK=oxbow_adc_bist` (outside CI): 97.5 % lines (119 of 122), 94.7 % branches (214 of 226), 16 of 16 test-plan cover points hit; `make formal-faults`: 2 of 2 caught |
| mutants | 30 faults caught, at most two waived | `make mutants BLOCK=oxbow_adc_bist` (outside CI) **fails**: 26 killed, 2 waived (M05, M14), 2 survivors (M23, M28); all four change a value that is always overwritten before it is read, and none was proved equivalent |

`make test` printed `oxbow_adc_bist: 51 passed, 0 failed` in the CI run of
commit 43a90ee (before the sharper saturation test of the mutant table).

Synthesis and a layout (outside CI) with the stock OpenROAD flow on IHP SG13G2
at the defaults (`make pnr BLOCK=oxbow_adc_bist` on a copy of commit 37e6fd1,
four cores): 18,520 cells after synthesis (2,025 flops, 261,428 µm²); after
global routing, on estimated parasitics, worst setup +3.735 ns and hold
+0.080 ns, no overflow; detailed routing went from 18,796 violations to
11,301 over its first three passes and was stopped in the fourth, so `make
pnr-check` has not run and the layout is not signed off (lower utilization
or density is the next step, not tried).
`make gl-test BLOCK=oxbow_adc_bist` on the synthesized netlist: PASSED (the
reset check from X in Icarus with every output of specification section 4
at its reset value at each reset assertion, an overrange test ending at its
predicted edge, an abort and a reset inside a conversion; then top tests on
the netlist in Verilator); on a routed netlist: not run (none yet).

## oxbow_tvmon 0.1 (not released)

All units of the specification (ro_count per oscillator, sampler, sched,
convert, filter, limits, log, stream, csr) are in and wired into
`oxbow_tvmon`, NUM_TS 1..8, NUM_VS 1..8, LOG_DEPTH 64..2,048; the ID register
reads `0x4F54_0001`. Each oscillator domain has its own reset synchronizer
(and a reset input of its own, `ts_rst_ni`/`vs_rst_ni`), a prescaler as a
clock enable and a 16-bit Gray counter sampled bit by bit through
`oxbow_sync_cell`. The log is `rtl/common/oxbow_ram_1p.sv`, 1,024 x 64 at the
defaults (the SG13G2 macro in the flow). Measured on the tests of
`tests/cases/oxbow_tvmon/` (defaults and the min, max and odd
configurations) against an SV-class model with oscillator drivers that
follow temperature and supply profiles with jitter:

| requirement | target | measured (make target) |
|---|---|---|
| every count one of the two the gate allows | ≥ 10,000 samples per oscillator, clk_i/8 to 4 x clk_i | `make test`, counts_range: 10,201 to 10,205 samples per oscillator (four sensors and the supply oscillator), 5.2 to 203 MHz, prescalers 1 to 128, 0 counts outside the allowed pair |
| every converted value, average, minimum, maximum, record and log entry | bit for bit | every top test compares every output with the model after every clk_i edge; convert_signs: 24 settings for each of the 8 sign combinations of A, B and C with saturation both ways, 475 records equal |
| temp_crit_o after the DEBOUNCE-th sample beyond the critical threshold | ≤ 4 clk_i cycles, at the predicted sample | `make test`, temp_crit_time: 4 rises at the 4 predicted samples, worst 3 cycles after the conversion, following and latched modes |
| error cases | specification section 13 | `make test`: osc_stopped (stopped and out-of-range oscillators, SENSOR_FAULT, the other channels go on), shadow_writes, stream_drops, log_race, reset_clk, reset_osc; also filter_avg, limits_edges, supply_rr, log_trigger, sync_overrun, random_bus |
| coverage | ≥ 90 % lines and branches | `make coverage BLOCK=oxbow_tvmon` (outside CI): 100.0 % lines (160 of 160), 100.0 % branches (218 of 218), one exclusion with its reason, 103 test-plan cover points hit |
| formal | multiplexer broken before made and settled before a window; one RAM access per cycle; the alarm state machines | `make formal BLOCK=oxbow_tvmon` (outside CI): 8 tasks pass (sched at NUM_VS 4, 1 and 8, log, limits, by k-induction; covers reached); `make formal-faults`: 8 of 8 caught |
| mutants | 30 faults caught | `make mutants BLOCK=oxbow_tvmon` (outside CI): 30 killed, 0 survived, 0 waived |

`make test` printed `oxbow_tvmon: 33 passed, 0 failed`.

Synthesis (`make synth BLOCK=oxbow_tvmon`, once): 36,356 cells, 5,103 flops,
850,551 µm² with the 1024x64 SRAM macro. A run of the stock flow through
clock-tree synthesis (not `make pnr`) met setup and hold at both corners
(oscillator domain +1.96 ns at 5 ns, slow). Not done for a release: routing,
`make pnr`, `make gl-test`, the closure checks in CI.

## oxbow_auth 0.1 (not released)

All units of the specification (auth_tdr, xfer on the shared
`rtl/common/oxbow_xfer.sv`, PRESENT with 80- and 128-bit key schedules,
protocol, guard, unlock) are in and wired into `oxbow_auth`, usable with any
IEEE 1687 network and hosted by oxbow_ijtag 1.1 (LOCK_MODE "AUTH"). SSAK =
{E_K(config), E_K(~config)} with PRESENT-128, a single-use challenge from the
entropy source, a full-width compare with a verdict 33 clk_i cycles after the
command whatever the values, back-off of BACKOFF_BASE x 2^fails, lockout held
until por_ni. Measured on the tests of `tests/cases/oxbow_auth/` (defaults and
the min, max and short configurations) against an SV-class model of
PRESENT-80 and PRESENT-128, a security provider and a prediction of every
captured bit:

| requirement | target | measured (make target) |
|---|---|---|
| PRESENT through the RTL | known answers at both key sizes, 10,000 random blocks | `make test`, unit present (KEY_BITS 128) and present80: 10,005 blocks each (known answers and 10,000 random blocks), 0 mismatches |
| a full unlock at TCK = clk_i = 50 MHz | computations within 200 clk_i cycles after the last Update-DR | `make test`, unlock_figure: worst 42 clk_i cycles from the last Update-DR to the rise of unlock_o (the crossing back to tck_i included); all three commands together worst 135 |
| verdict time independent of the response and the key | constant | `make test`, verdict_time: 6 keys, 36 responses: BUSY high at the predicted arrival edge and low one edge later in every probe; Update-DR to unlock_o 41 TCK edges in all 12 matches |
| exactly the named segments open | every segment checked | `make test`, flow_open: 12 of 12 unlocks opened exactly their mask (5 of 5 at SEG_W 1, 12 of 12 at SEG_W 32); through oxbow_ijtag's TAP: oxbow_ijtag's auth_unlock |
| error cases | specification section 12 | `make test`: no_challenge, replay, other_config, brute_force (back-off of exactly 512 and 1,024 cycles, lockout after 3), lockout_resets (held through trst, rst_ni and Test-Logic-Reset, cleared by por_ni only), no_key_zeros, no_key_ones, no_entropy, repeat_entropy, repeat_after_reset, busy_cmds, illegal_cmds, reset_in_comp (trst, Test-Logic-Reset and rst_ni in every computation), tck_stop, tck_stop_fetch, tlr_relock, random_ops |
| coverage | ≥ 90 % lines and branches | `make coverage BLOCK=oxbow_auth` (outside CI): 100.0 % lines (62 of 62), 98.9 % branches (93 of 94; the missed arm is in the shared crossing, unreachable from this block), 67 test-plan cover points hit |
| formal | no unlock without a matched response since its configuration was loaded; lockout until por_ni; key miter | `make formal BLOCK=oxbow_auth` (outside CI): 8 tasks pass, unbounded k-induction with helper invariants at the default, min and max parameters, covers reached; `make formal-faults`: 8 of 8 caught |
| mutants | 30 faults caught | `make mutants BLOCK=oxbow_auth` (outside CI): 29 killed, 1 waived (M23, see known issues), 0 survived |

`make test` printed `oxbow_auth: 37 passed, 0 failed` on that RTL; on the
current RTL (the clk_i end through `rtl/common/oxbow_rst_join.sv`, the tck_i
end waiting for it, `oxbow_xfer`'s source word without a reset and no launch
while a source end is in reset) the list has 39 tests (short_reset_pulse
added) and ran 39 passed, 0 failed (`make test`), and `make formal
BLOCK=oxbow_auth` on commit d4eb26b passed 8 of 8 tasks (miter_cover in
407 s of its 540 s limit); coverage, mutants and formal-faults were not
rerun.

Layout (outside CI) with the stock OpenROAD flow on IHP SG13G2 at the
defaults on a copy of commit 37e6fd1 (an earlier RTL, before the reset
changes above and before the minimum port delays of the SDC), four
cores, constraints `flow/oxbow_auth/constraint.sdc` (tck_i and clk_i at 20 ns
each, 30 % port delays, every crossing bounded by `set_max_delay` with its
reason), hold repaired to 80 ps:

| check | target | measured (`make pnr BLOCK=oxbow_auth`, then `flow/pnr_check.sh`) |
|---|---|---|
| both clocks at 50 MHz | 20 ns each | tck_i 20 ns, clk_i 20 ns |
| every net routed, no router DRC violation | 0 unrouted, 0 violations | 6,647 signal nets routed, 0 unrouted, 0 DRC errors, 0 antenna violations |
| setup, slow and fast corners | no negative slack | worst slack +7.567 ns (slow), +11.370 ns (fast); TNS 0 |
| hold, slow and fast corners | no negative slack | worst slack +0.324 ns (slow), +0.077 ns (fast); TNS 0 |
| size | | 6,100 cells after synthesis (1,294 flops, 113,802 µm²); 6,506 instances after routing, 47.8 % utilization |

`make gl-test BLOCK=oxbow_auth` on the synthesized and on the routed netlist:
`gl-test: PASSED` each time (the reset check from X in Icarus at TCK/clk_i
0.77 and 2.86: `unlock_o` and `entropy_req_o` 0 at every reset assertion,
the first status capture the reset state, LOAD_CONFIG, GET_CHALLENGE and a
wrong RESPONSE with its back-off, resets inside a computation; then
flow_open, reset_in_comp and tlr_relock on the netlist in Verilator).
These layout and gate-level figures are of commit 37e6fd1 and were not rerun
on the current RTL; the gate-level reset bench still expects `entropy_req_o`
to fall at once with trst_ni and rst_ni, which now happens at the second
clk_i edge (specification section 4). The block is not declared released:
its closure checks have not joined CI (known issues) and its layout and
gate-level runs predate its current RTL.

## Known issues

Work may land with these; each is a line and its reason.

oxbow_monitor (`tests/cases/oxbow_monitor/known_fail.list` is empty):

- **Mutant M29 is waived as equivalent, not proved.** It changes the reset
  value of `end_set_q` in `oxbow_offset_search`, which is only read after a
  connect that loads it; eqy (sby strategy, abc pdr) did not prove the
  equivalence, because its partitions start the two copies from different
  states, and mcy was not tried.
- **Formal: the schedule proofs rest on k-induction only** (with helper
  invariants asserted and proved alongside); the FIFO and Avalon-ST hold
  properties are also proved by abc pdr.
- **Formal: the deep covers follow one fixed input path per task** (ENABLE
  set, a sync after reset, no later reset; then FRAME_PERIOD 0 or a second
  sync at t = FRAME_CYC) and check a window of a few steps: with free inputs
  the search does not reach the roughly 1,640 steps at the small
  configuration, and `schedule_cover_deep_small` takes about 310 s of the
  540 s task limit, so a loaded machine may time it out. The proofs keep
  every input free.
- **FRAME_SPACING beyond FRAME_CYC** (SYNC_OFS >= FRAME_CYC) runs in the
  frame_sched unit test at the configuration long_ofs (FRAME_SPACING 401) and
  in lint and elab there; no top test and no proof configuration has it.
- **Formal: not proved** are record contents and order, and the delay
  checker's formal form (it elaborates; a bounded run reached 278 steps
  without a failure before the first result update). Those are checked in
  simulation. The harnesses read unit-internal register names, so renaming
  one makes `make formal` fail.
- **Coverage: the branch figure is Verilator 5.052's.** With
  `--coverage-line` case items and else-if arms are line points, so the
  branch figure counts two-way ifs and `?:` arms only. Expression, toggle and
  FSM coverage were not measured.
- **In-RTL assertions that restated their line were replaced**:
  `a_drop_full`, `a_strobe_one_cycle` and `a_strobe_at_connect` by
  `a_drop_while_offered`, `a_strobe_pulse`, `a_sw_close_with_strobe` and
  `a_dm_en_rise_with_strobe`; `a_two_stage_delay` (`oxbow_sync_cell`) and the
  `!sample_busy` half of `a_start_when_idle` were removed. The formal
  `a_drop_full` is checked against an occupancy the harness counts from the
  port events. The checker's `a_strobe_at_connect`
  (`oxbow_afe_switch_chk`) still mirrors the design's one-line strobe
  register.
- **Configurations beyond the defaults are tested in part.** shadow, csr,
  recal_drift, fifo_pop_drop, filter_settings, search_noise, sync_spacing at
  max and odd, and the three register-path tests run at the defaults only.
  At max the reset FRAME_PERIOD (25,000) is below FRAME_SPACING, so its
  nominal syncs all land at the deadline edge and every frame start there is
  deferred; at small (two settings) NO_SOLUTION cannot be reached.
- **Integration rule: the Avalon-MM master and the Avalon-ST sink share
  rst_ni** with the block (specification section 10): `avs_*` and
  `aso_ready_i` are used unregistered by several flops, and a transfer torn
  by the master's or the sink's own reset could not be made whole by a
  register. oxbow_ijtag's bus master shares it; another master must too.
- **Timing at other configurations:** only the defaults were laid out; the
  max configuration was synthesized and timed before placement only.
- **Hold margin at the fast corner is thin (+0.064 ns)** with a hold
  uncertainty of 0.10 ns where setup uses 0.25 ns (`flow/oxbow_monitor/constraint.sdc`
  says why: jitter does not act on a same-edge hold check). `flow/oxbow_monitor/config.mk`
  sets a hold repair margin of 50 ps.
- **Clock-tree fanout.** The routed layout reports a largest fanout of 144
  against the flow's limit of 8, on the clock tree; slew and capacitance have
  no violation.
- **Sync sampling in silicon.** All timing figures are exact from the edge
  that first samples `sync_i`; an asynchronous sync carries the usual
  one-cycle sampling uncertainty (specification, section 4.1).
- **Result FIFO area.** The bus head register sits in front of a storage
  array of FIFO_DEPTH words, of which at most FIFO_DEPTH − 1 are used: one
  word of flops more than needed (25 % of the storage at FIFO_DEPTH = 4).

oxbow_spare (`tests/cases/oxbow_spare/known_fail.list` is empty):

- **Gate-level runs are zero-delay, at the defaults only.** `make gl-test`
  simulates the netlists without cell delays or timing checks (Icarus with
  `-gno-specify`, Verilator over the Liberty functions) and without the bound
  checkers, which attach to unit instances; only the default configuration
  was laid out and simulated at gate level.
- **Formal at 4 channels and 2 spares only.** The proof at the defaults did
  not finish in 1,500 s and has no task.
- **One branch is not hit:** the zero arm of the sync-point timeout counter's
  saturation (`oxbow_spare_sync_point.sv`), which formal shows unreachable; it
  shares its line with the hit arm, so it cannot be waived.
- **random_ops completes 17 to 147 jobs a run**: with two spares for sixteen
  channels most requests wait for a spare.
- **Unit benches exist for the sync point and the request queue only**; the
  pool, sequencer, switch drive and csr are tested at the top level.
- **The csr test reads back only DEADTIME written under its minimum.** A
  read of the active bank instead of the shadow at SETTLE (mutant M25) passes
  csr and shadow_timing; random_ops catches it.
- **The top checker reads the nets between the units** (sequencer state,
  strobes, FORCE), not only the block's ports, since the strobe rule is
  defined against the sync point's reference.
- **req_tear shows the tear, not the hang.** Zero-delay RTL gives every flop
  one value at an edge, so a channel QUEUED for ever cannot show even on the
  release 1.0 RTL; the edge-change checker on the request queue's input
  (`tests/common/oxbow_edge_change_chk.sv`) is what fails there (it fired at
  the first tear on the 1.0 RTL). req_tear reads the queue unit through the
  hierarchy (`u_dut.u_request_queue`) and is left out of the gate-level
  build.
- **The input register can go metastable** when oxbow_monitor's reset falls
  at its sampling edge; it has the rest of the cycle to resolve before the
  queue reads it (specification section 4). The Avalon-MM master shares
  rst_ni with the block (integration rule, section 4).

oxbow_ijtag:

- **Gate-level runs are zero-delay, at the defaults only.** `make gl-test`
  simulates the netlists without cell delays or timing checks (Icarus with
  `-gno-specify`, Verilator over the Liberty functions) and without the bound
  checkers, which attach to unit instances; only the default configuration
  was laid out and simulated at gate level.
- **The SDC bounds every tck_i to clk_i path with set_max_delay instead of
  declaring the clocks asynchronous**: in OpenSTA a clock group takes
  precedence over set_max_delay, so the two cannot be had together
  (`flow/oxbow_ijtag/constraint.sdc` and specification section 9.4 say why).
- **The model's clk_i-dependent capture fields are don't-care inside their
  settle windows** (pending, granted, conflict, the monitor snapshot): the
  specification's "old or new value" there is not checked. Granted and
  conflict are predicted only while the engine is idle; the ownership test
  checks them explicitly with the engine running.
- **After a trst with clk_i stopped the TDRs stay in reset until clk_i has
  run** (the tck_i ends wait for the clk_i ends, specification section 4);
  the TAP, the SIBs and key_lock do not wait. A trst pulse needs no minimum
  width.
- **The flops' asynchronous clear arcs are timed by `flow/pnr_check.sh` and
  OpenSTA, not by the flow's own repair stages**: the SDC sets
  `sta_preset_clear_arcs_enabled`, which the flow's written SDC between
  stages does not carry. With the arcs timed, the tightest setup path at the
  slow corner runs from trst_ni's assertion through the asynchronous clears
  of the TDRs to the TDO flop at the falling edge of TCK.
- **Integration rule: oxbow_monitor's rst_ni is this block's rst_ni**
  (specification section 4), so `eng_*`, `mon_*` and the Avalon-MM link are
  one reset domain and are used unregistered; a monitor snapshot (`mon_*`)
  taken at a reset of both may mix values before and after it bit by bit.
- **The network model reports, not predicts, a pending flag that falls in a
  TCK edge's time step** (a race between the bench's clocks); no test hit it.
- **A trst while a bridge command is in its crossing drops it, or runs it
  whole if it loads in clk_i before the clear** (specification section 4);
  its response is dropped either way. The bus master's count and read data
  survive the trst (section 10). A Test-Logic-Reset from Shift-DR with SIB_key open passes
  Update-DR and counts a key mismatch, as specified.
- **Unit benches exist for the TAP, the crossing and oxbow_rst_join only**;
  the SIBs, key lock, bridge and arbiter are tested at the top level.
- **trst_upd_inflight sweeps one clock ratio at one phase** (TCK 8.23 ns,
  clk_i 20 ns, the Update-DR edge 10.1 ns before the next clk_i edge), so its
  two runs (KEY, AUTH) sweep the same falls; other ratios of a source reset
  with a toggle in flight are run only in the crossing's unit bench, whose
  destination reset the bench drives in section 4's order rather than
  through oxbow_rst_join. The snapshot crossings X2, X4 and oxbow_auth's A2
  send from clk_i while their clk_i end is in reset, and a TDR's crossing
  (X1, X3, X5, A1) can see an Update-DR while its tck_i end still waits for
  the clk_i end (section 4); the crossing launches none of these, and no
  test aims at them.
- **Formal ownership reference.** The arbiter proofs compare the owner with
  `f_owner_ref`, a reference the harness derives from the drive ports and the
  request in a flag of its own. The checker's `a_owner_ref` is a real check
  in simulation; in the formal model it is the same one-bit equality as
  `a_granted_ref`, and Yosys keeps it under that name (the earlier note that
  the two owner flops merge was wrong: they stay separate). The crossing
  checker has cover points only.
- **AUTH mode is not laid out and has no gate-level run**: `make pnr` and
  `make gl-test` ran at the default KEY mode only; oxbow_auth's own
  implementation figures are in its specification.
- **No formal task over the network in AUTH mode**: the 9 tasks prove the
  KEY mode; the unlock bits are oxbow_auth's own proofs, and that bit k locks
  segment k is checked only in simulation (the network model's TDO prediction;
  three planted wiring faults caught by auth_unlock and sib_random).
- **The model's AUTH capture fields are don't-care inside a command's
  window** (from its Update-DR until acceptance, the command's clk_i cycles,
  the response's return and the status snapshot have passed, with margin;
  for a failed response the back-off too): the status word's clk_i fields
  and BUSY, REFUSED, OPEN and a challenge's tag and word; auth_unlock checks
  FAIL_CNT, LAST_MATCH and BACKOFF explicitly inside a back-off. The tests
  issue commands only outside a window, so refusals while busy or in
  back-off through the TAP are left to oxbow_auth's own tests.
- **In AUTH mode rst_ni alone relocks every segment** (oxbow_auth resets its
  unlock bits on trst_ni, rst_ni or por_ni), unlike KEY mode; specified in
  section 4.
- **`rtl/oxbow_ijtag.f` lists oxbow_auth's files**: a build that reads both
  `rtl/oxbow_ijtag.f` and `rtl/oxbow_auth.f` gets the oxbow_auth modules twice.
- **Coverage of the AUTH lines**: the AUTH branch of oxbow_ijtag_net is
  instances and continuous assignments, on which Verilator records no line or
  branch point; the rtl/oxbow_auth files count in oxbow_auth's own coverage,
  not in oxbow_ijtag's.

All three released blocks:

- **Every formal task fails on one planted fault** (`make formal-faults`,
  `formal/<block>/faults.tsv`, run outside CI): oxbow_monitor 15 of 15 (on
  the 1.1 frame scheduler), oxbow_spare 2 of 2 (release 1.0, not rerun),
  oxbow_ijtag 9 of 9 (at 204d747) caught (the table names each fault
  and the assertion that failed).
- **k-induction base cases are shallow**: the depth-2 tasks check only the
  reset state in their base case (depth 4 for the schedule and spare), so a
  fault past the first edge shows there as UNKNOWN, not as a counterexample;
  those rows use faults visible from reset and the abc pdr tasks carry the
  next-state faults. Several k-induction counterexamples name only helper
  invariants.

New blocks (0.1, not released; the `tests/cases/<block>/known_fail.list` of
the four are empty):

- **Not released: closure checks outside CI, layout and gate-level tests
  incomplete.** The four blocks have every unit at their top, but their
  coverage, formal and mutant runs were made once outside CI (their sections
  give the figures); with them `.ci/run` would exceed its two-core budget
  (CI time, below). oxbow_slack's layout did not route and oxbow_tvmon's was
  not routed; neither has a gate-level test. oxbow_auth passed `make pnr` and `make gl-test` once; oxbow_adc_bist's detailed routing had not finished.
- **The new blocks' SDCs carry the minimum port delays too** (0.09 ns in,
  -0.09 ns out, as the released blocks'), added after their synthesis and
  layout runs: their timing figures in the sections above were measured with
  the earlier SDC, whose minimum equalled the maximum, and `flow/pnr_check.sh`
  now also requires port hold figures; none of them was laid out again.
- **Coverage is measured at the defaults only** for the new blocks: the
  coverage runner builds the default configuration.
- **oxbow_slack**: unit benches of core_count, dly_drive and trend run in `make test`;
  formal at small configurations (handshake window below 4), abc pdr did not
  finish the handshake proof in 540 s; `flow/pnr_check.sh` loads only the
  standard-cell libraries, so paths through the SRAM macro are not timed by
  it; a core reset also resets the clk_i half of the crossing
  asynchronously; a short core reset costs the window in flight a full
  time-out; a MON_EN write in a sweep acts after the sweep; the linear mode
  writes into the history ring (an abort leaves a partial table; more codes
  than HIST_DEPTH overwrite the first ones; a masked monitor's trend reads
  "insufficient" for the next TREND_N sweeps); the register read multiplexer
  is a large part of the area.
- **oxbow_adc_bist**: `make mutants BLOCK=oxbow_adc_bist` fails with two
  survivors beyond the two waived rows (M23, M28: values always overwritten
  before they are read, not proved equivalent by eqy); five kills come from
  the RTL's own assertions; the mapping from MCT widths to code widths (and so the
  accuracy figure) holds while every width is positive; the IADC range is
  ±4 ideal LSB per width; GAP_CYC acts in 1..7 only (the gap after an abort
  followed at once by a start); with the stream enabled and a sink that never
  accepts, processing waits until an abort, as specified; the formal harness
  covers seq, sw_drive and iadc_ctrl with csr and dsp as free inputs, at
  small settings; inl_accuracy runs with the stream enabled to collect the
  records; the split family's extra measurement (the split MCT with its
  phases swapped) is this block's reading of the architecture; area is large
  (wide accumulators and a separate query datapath).
- **oxbow_tvmon**: the prescaler word crosses into the oscillator domains
  without a synchronizer (it changes only at a sample start, whose count is
  not used; the SDC bounds it); a domain reset shorter than two clk_i cycles
  may not void its window; a stopped sync input is not detected in sync mode;
  a sensor fault does not raise `temp_crit_o`; a latched alarm cannot be
  cleared while its condition holds; the first sample after a channel's
  enable rises or its prescaler changes is not used; the proofs cover sched,
  log (at LOG_DEPTH 64 with the flop array) and limits only; four mutants
  were stopped first by the RTL's own assertions; counts with P > 1 are
  checked only in counts_range, where the sink never stalls; the oscillator
  domain has the tightest margin (+1.96 ns of 5 ns before routing).
- **oxbow_auth**: PRESENT-128 has no published test vector in the PRESENT
  specification; the bench checks its model against the paper's four
  PRESENT-80 vectors and against four 128-bit rows from a public question
  and answer page, marked there as an unofficial cross-check; FAIL_CNT counts
  failures in a row (a match clears it), as key_lock does; a RESPONSE
  cancelled in tck_i by LOCK or Test-Logic-Reset still counts in clk_i;
  trst or rst_ni during a RESPONSE drops the attempt without a failure (no
  verdict reaches the scan port); the status word's clk_i fields are a few
  edges old and the bench checks them within a window, not edge-exact;
  back-off and the entropy timeout elapse only while clk_i runs; the formal
  key miter requires the registers outside the key path equal by helper
  invariants, so it never evaluates PRESENT, and no formal cover reaches a
  full unlock; mutant M23 (the shift register's reset value) is waived
  because no test checks that value: the specification gives the shift stage
  the reset value 0 (section 5.1), which a scan shows only when it goes on
  through an rst_ni or por_ni pulse without a new Capture-DR, and no bench
  makes such a scan (the model takes the shift stage as unknown after a
  reset).

- **CI time: the eight-core target of 30 minutes is not met, and the
  two-core target of 90 minutes not shown.** `bash .ci/run` on a clean clone
  of 20b048b with an empty HOME and CI=true, on eight cores (`make coverage
  BLOCK=oxbow_slack` beside it for its first 15 minutes), exited 0 after
  2,920 s (49 minutes): lint and elab about half a minute, `make test` (298
  passed, 0 failed, across the seven blocks) about 30 minutes, then the
  closure checks of oxbow_monitor, oxbow_spare and oxbow_ijtag three at a
  time, about 19 minutes (oxbow_ijtag's mutants 709 s on two jobs). Earlier, a two-core run (`taskset -c 0,1`) of ad8ff2a beside other
  work was stopped after 60.5 minutes still in `make test`. The largest costs
  are the oxbow_slack top bench, whose test tasks Verilator inlines into one
  110,000-line coroutine (about eight minutes of compile per configuration,
  four configurations), the new blocks' configuration builds and the
  released blocks' mutant runs; the new blocks' closure checks (about 10
  minutes each on two cores) are therefore not in CI.
- **Disk.** A CI run left 8.0 GB under `build/` (seven blocks; each mutant's
  copy is removed after its verdict; a bench build with its precompiled
  headers is about 180 MB).
