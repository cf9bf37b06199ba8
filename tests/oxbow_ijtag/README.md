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
  whole new word or the old one; each fall's outcome is printed.
- The network model follows the clk_i ends' reset of section 4 for a pulse
  of any width and with clk_i stopped (`x_pend`, `x_cap`, `x_clk_run`,
  `x_clk_edge`): the fall sets the pending flag at once, the first clk_i
  edge that samples it captures it and the drive words clear at the second;
  the flag falls at the first edge with the ends in reset and trst_ni high,
  and the ends release two edges after that. A word sent (X1, X3, X5) while
  the ends are pending or in reset loads after the release: its settle
  window restarts there.
- The model's xrst_tck_n (`x_rst`, `x_rel`, `x_w1`, `x_w2`) follows section
  4: the reset synchronizer of trst_ni AND rst_ni (released at its second
  TCK edge with both high) ANDed with two TCK flops of the pending flag's
  complement, reset with the synchronizer; the TDRs, mon shadow and the tck_i
  crossing ends run from the later of the two, at any TCK/clk_i ratio and
  with either clock stopped (clk_i stopped through a trst: in reset until
  clk_i has run and TCK has two edges after the flag's fall). The comp and
  finish synchronizers hold 0 through it. In AUTH, oxbow_auth's tck_i end
  (`a_rst`) has the same structure on trst_ni AND rst_ni AND por_ni, held by
  its own pending flag (set by a fall of trst_ni AND rst_ni, its clk_i end
  reset directly by por_ni); the auth TDR and unlock bits follow it. Its
  specification states the hold but not the release edges: the model takes
  the network's rule. A flag falling in a TCK edge's own time step is a
  race the specification leaves open: the model reports it as a bench
  error. A TDR held in reset at a Shift-DR edge clears the bits that pass
  it, so a network scan's path-length marker is then expected where the
  model's own TDO stream has it (or nowhere), not at the path length; every
  other scan must find it at the path length.
- `top/tests_trst_short.svh`, test `trst_short_pulse` (sections 4, 9, 10.4,
  12): xrst_clk_n of both networks is compared with the model after every
  clk_i edge and must not change between edges. (a) Network owning channel
  5, TCK stopped in Shift-DR: trst_ni pulses of 0.2 to 45 ns at phases over
  the clk_i period: the drive words clear at the second edge after the fall,
  the macros open and ownership released one edge later, no other channel
  closed; the same with clk_i stopped through one or four pulses (the clear
  at the second edge after the restart); back-to-back pairs with the second
  fall 0.5 to 90 ns after the first. (b) A bridge WRITE or READ of CH_EN
  with a pulse from a clk_i period before its load edge to after its
  response: every bus transfer is compared with the commands sent, a WRITE
  twice on the bus is a replay, an unsent transfer is torn or spurious;
  right after the pulse the bridge TDR reads pending, done and every
  response field 0; the next response's count is the bus's transfers since
  rst_ni. Also with clk_i stopped (the write in flight or completed), with
  TCK at 3 x clk_i (a completed write, the pulse just after an edge, TCK
  running at once, so TCK has its two release edges after trst_ni before
  the clk_i end clears and the flag alone holds the tck_i end), and in KEY mode a write sent while the clk_i ends are still
  pending (clk_i stopped): the pending flag holds the TDRs in reset, so it
  must not reach the bus; after clk_i has run the bridge TDR reads all 0 and
  the write sent again must reach the bus exactly once.
- `top/tests_trst_upd.svh`, test `trst_upd_inflight` (sections 4, 9.1 to
  9.3, 11 and 12): a trst with an update of the network's drive in its
  crossing, X1 and X3 sending at every TCK edge of Test-Logic-Reset. TCK at
  8.23 ns runs through the trst, clk_i at 20 ns; the network owns and drives
  channel 1 (X1: switches, beta, S, SM; X3: channel 1's delay monitor), then
  one Update-DR moves it to channel 15. (a) trst_ni low for 3 ns, first 0.4
  ns after d2, then falling from 0.2 to 79.8 ns after the
  Update-DR edge at 0.2 ns steps with that edge 10.1 ns before d1, never in
  an edge's time step of either clock: every macro output of both networks
  at every clk_i edge up to the clear edge (the second after the fall) is
  the old drive, or the new word from the edge after its load (not before
  d4, and by d5 when d4 comes before the clear), and open and released from
  the edge after the clear; each fall's outcome and where it fell against
  d1..d3 are printed, and both outcomes (loaded before the clear, not
  loaded) and every region must occur. (b) clk_i stopped 3 ns after d2, the
  trst in the stop, clk_i resumed after 100 or 400 ns: the old drive after
  the first edge, the new word after the second, open from the third. (c)
  The same for X3.
- `unit/rst_join`: `oxbow_rst_join` against the rule of section 4 (a model
  that replays every input change at the next edge), with pulses of 0.1 ns
  to three periods at random phases, back to back, with clk_i stopped and
  with rst_ni; `+same_step` adds trst_ni changes in an edge's own time step
  (both process orders), where the model allows either outcome.
- `unit/tap`, `unit/xfer`: unit benches of the TAP and of the toggle crossing
  (`rtl/common/oxbow_xfer.sv`). `unit/xfer` also resets the source end with
  a toggle in flight while `src_send_i` stays high with new data at every
  source edge, the destination reset at the second destination edge after
  the fall and both released in the order of section 4 (falls from 0.1 ns
  to four destination periods after the launch at 0.25 ns steps, four
  clock ratios, both acknowledge modes): the destination loads only the
  launched word, at d3..d4 and before its clear, or nothing, never a word
  offered in the reset; the next send after the release crosses normally.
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
