# oxbow_ijtag tests

Written from `doc/oxbow_ijtag.rst` (and, for the monitor tests,
`doc/oxbow_monitor.rst`); no expected value is read from the design.

- `top/oxbow_ijtag_tb_pkg.sv`: the network model (`ijtag_model`) and the JTAG
  driver (`tb_drv`). The model is stepped at every TCK rising edge with TMS,
  TDI and the instrument pins; it tracks the TAP state and IR, every SIB,
  the lock, fail count and lockout, every TDR update stage, the crossings'
  settle windows, the arbiter (while the engine is idle) and the bridge (with
  its own memory of the bench's slave), and predicts TDO and TDO_EN with a
  care bit for every edge. Capture fields that depend on clk_i timing are
  predicted exactly once the bounds of section 9.3 have passed, and are
  don't-care before (section 16).
- `top/tb_top.sv`: `oxbow_ijtag` (TAP top), a second network
  (`oxbow_ijtag_net`) driven through its client scan port from the model's TAP
  state, the Avalon-MM slave model `top/oxbow_ijtag_tb_avs.sv`, a real
  `oxbow_monitor` and the C plant model of `tests/oxbow_monitor/model`
  (through `top/build.args`), clk_i-side checkers (one channel at most,
  break-before-make, engine drive registered while the engine owns, no torn
  word at the macros, bus transaction log) and a watchdog. Tests are in
  `top/tests_*.svh`, chosen by `+test=<name>`; `+noassert` turns the
  design's own assertions off (used to show that the bench's checks alone
  catch a planted fault).
- `checkers/oxbow_ijtag_xrst_binds.sv`: `tests/common/oxbow_edge_change_chk.sv`
  bound by module name on the words that the rst_ni-only flops of clk_i
  sample from the crossings (the X1 ofs word and X3 delay enables entering
  `oxbow_ijtag_arbiter`, X5's valid and command word as the bus master of
  `oxbow_ijtag_avmm_bridge` reads them, each with its reader's reset; in
  AUTH the verdict pulses that oxbow_auth's guard samples, with por_ni), and
  `oxbow_ijtag_xfer_hold_chk` on every `oxbow_xfer`: a destination loads
  only a word stable for two destination cycles before the load (section
  9.4), so a source reset that clears a word in flight is flagged.
- `top/tests_trst.svh`, test `trst_clk_phase` (sections 4, 10.4, 11, 12):
  (a) with the network owning channel 5 (switches and delay monitor),
  trst_ni falls mid-scan at 0.5 ns steps over the clk_i period and at random
  phases (never in an edge's own time step, a race between simulator
  processes: phase 0 is 1 ps after the edge, and so are the offsets of (b)
  that fall on an edge); the drive words at the arbiter must clear at the
  second clk_i edge after the fall,
  the macros open and ownership released one edge later, no other channel
  ever closed. (b) a bridge WRITE of oxbow_monitor's CH_EN, trst_ni falling
  from 40 ns before to 39.5 ns after the edge E at which the command loads
  in clk_i (every 100 ps of the last nanosecond before E+1): every bus
  transfer is compared with the commands sent, CH_EN read back must hold the
  whole new word or the old one; each fall's outcome is printed. The
  network model clears the clk_i drive words at the second clk_i edge after
  a trst_ni fall (`x_clr_edges`).
- `unit/tap`, `unit/xfer`: unit benches of the TAP and of the toggle crossing
  (`rtl/common/oxbow_xfer.sv`).
- Lock mode AUTH (configuration `auth`, `cfg=auth` lines of `top.list`): the
  model predicts the 68-bit auth TDR from `doc/oxbow_auth.rst` (tag,
  challenge, every status field; the response's match from the PRESENT-128
  reference `tests/oxbow_auth/model/oxbow_auth_model_pkg.sv`, through
  `top/build.args`); the clk_i status fields and the tck_i fields a response
  sets (BUSY, REFUSED, OPEN, a challenge) are don't-care from a command's
  Update-DR until its bound has passed. The bench's TRNG feeds both
  networks; `tests_auth.svh` holds auth_unlock, and the other AUTH runs use
  the full unlock in place of the key. `unit/top_auth` is tb_top in AUTH as a
  bench of its own, for `make coverage` only (its list has no
  configurations).

Lists: `tests/cases/oxbow_ijtag/{top,unit,configs,known_fail}.list`.
Run: `bash tests/run_tests.sh oxbow_ijtag`.
