=====================================
oxbow-slack block specification
=====================================

:Block: ``oxbow_slack``
:Clocks: ``clk_i`` 50 MHz (20 ns) and ``core_clk_i`` up to 100 MHz (10 ns),
         asynchronous, IHP SG13G2
:Version: 0.1, not released (ID register ``0x4F4C_0001``)

.. contents::
   :depth: 2

1. Overview
===========

oxbow-slack is the digital controller of the slack-delay embedded
instruments that sit at the critical-path endpoints of a monitored digital
core, a companion of oxbow-monitor that is usable alone. "Applying
IJTAG-Compatible Embedded Instruments for Lifetime Enhancement of Analog
Front-Ends of Cyber-Physical Systems", section I (Introduction), observes the
ageing of a core's clock frequency with slack-delay instruments in its
critical paths and predicts the remaining lifetime from the degradation trend
of their readings (prognostics). This block runs those instruments: it
measures each path's slack as a delay code, keeps a history, watches the
paths between measurements and estimates the sweeps left before a path
reaches an alarm level.

Each of ``NUM_MON`` instruments has a programmable guard band (delay code,
``DLY_BITS`` bits) and reports per core clock cycle ``viol`` (the endpoint
changed inside the guard band) and ``act`` (the endpoint toggled). Code 0 is
the empty guard band (the shadow flop samples with the endpoint and never
disagrees); code 1 is the smallest guard band, ``CODE_MAX`` the largest. A
larger code flags more late transitions, so a path's slack is the largest
code at which it shows no violation.

::

   clk_i domain                                        | core_clk_i domain
                                                       |
  Avalon-MM  +-----+  cfg, cmds  +--------+ trial codes |
  ---------->| csr |------------>| sweep  |---+         |
  irq_o <----|     |<--results---| SAR,   |   |         |
             |     |             | linear,|   v         |
             |     |  warn clr   | timer  | +-----------+    +----------------+
             |     |------------>+--------+ | dly_drive |    | core_count     |
             |     |             | guard  |>| codes,    |--->| clk half | core|
             |     |<--flags-----| watch  | | settle,   |open| req/done | half|
 slack_warn_o<-----+-------------+--------+ | timeout   |<---| toggles  | cnt |<- viol_i
             |     |                 ^      +-----+-----+done+----------+-----+<- act_i
             |     |   hist window   |            |               ^ quasi-static
             |     |<---+            |            +--> dly_code_o,| count word
             |     |    |   +--------+--+              mon_en_o   |
             |     |    +---| history   |<--- records (sweep) ----+
             |     |        | ring, min |<--> RAM (oxbow_ram_1p)
             |     |<-------| trend     |
             +-----+        +-----------+

=================== ===========================================================
unit                role
=================== ===========================================================
oxbow_slack_pkg     limits, derived constants, enums, structs, register map,
                    trend constants
core_count          core domain: per-monitor saturating violation and activity
                    counters over a window of OBS_CYC core cycles; clk_i half
                    of the window toggle handshake (section 6)
dly_drive           registered delay codes and enables, settle counter,
                    window gate and window time-out (section 7)
sweep               sweep timer and commands, NUM_MON parallel
                    successive-approximation searches, linear mode, results
                    (section 8)
guard               watch between sweeps at warning codes, debounce,
                    ``slack_warn_o``, clearing (section 9)
history             ring buffer in the single-port RAM, port arbitration,
                    bus reads with waitrequest, per-monitor minima (section 10)
trend               least-squares slope and remaining sweeps per monitor, one
                    16x16 multiplier, one restoring divider (section 11)
csr                 register map on ``oxbow_avmm_slave`` (USE_WAIT = 1),
                    sticky events, ``irq_o`` (section 13)
oxbow_sync_cell     two-flop synchronizer (wrapper, ``rtl/common``)
oxbow_rst_sync      reset synchronizer (wrapper, ``rtl/common``)
oxbow_ram_1p        history RAM (wrapper; SRAM macro at 1024 x 16)
=================== ===========================================================

Only ``dly_drive`` drives ``dly_code_o`` and ``mon_en_o``; only
``core_count`` has flops on ``core_clk_i``; only ``history`` drives the RAM.

2. Parameters and derived constants
===================================

``NUM_MON``, ``DLY_BITS`` and ``HIST_DEPTH`` are parameters of the top
``oxbow_slack`` and of every unit that needs them; the top stops elaboration
when one is out of range.

=========== ======= ==================== ======================================
parameter   default legal range          meaning
=========== ======= ==================== ======================================
NUM_MON     16      1..32                slack monitors
DLY_BITS    5       2..6                 delay-code width
HIST_DEPTH  64      power of two 16..256 history entries per monitor
=========== ======= ==================== ======================================

================ ========================================== ===================
constant         definition                                 value (defaults)
================ ========================================== ===================
CODE_MAX         2^DLY_BITS - 1                             31
MON_W            monitor index width at the maximum         5
CNT_W            width of each window counter               12
CNT_MAX          2^CNT_W - 1, a counter's saturation value  4,095
SLOT_W           log2(HIST_DEPTH)                           6
MON_SEL_W        ceil(log2(NUM_MON)) (0 for NUM_MON = 1)    4
HIST_AW          MON_SEL_W + SLOT_W, RAM address width      10
RAM_DEPTH        2^HIST_AW                                  1,024
TREND_N_MAX      min(32, HIST_DEPTH)                        32
DIV_W            dividend and quotient width of the divider 25
SLOPE_FRAC       fractional bits of the slope               10
================ ========================================== ===================

The RAM holds entry (m, s) of monitor m and ring slot s at address
m x HIST_DEPTH + s. At the defaults it is 1,024 x 16 bits, which the RAM
wrapper maps to the SG13G2 macro ``RM_IHPSG13_1P_1024x16`` when the flow
defines ``OXBOW_SRAM_MACRO``. A RAM_DEPTH above 1,024 is built of
RAM_DEPTH / 1,024 banks of 1,024 x 16 (each a macro under the same define;
bank = address bits HIST_AW-1:10, read data from the bank read last); a
RAM_DEPTH below 1,024 is the wrapper's behavioural array (flops in
synthesis). At NUM_MON values that are not powers of two the
addresses of monitors NUM_MON .. 2^MON_SEL_W - 1 exist and are never used.

3. Ports
========

Every output is driven by a flop. "clk" is the ``clk_i`` domain, "core" the
``core_clk_i`` domain.

===================== ===== ================== ====== ======= =================
port                  dir   width              domain reset   meaning
===================== ===== ================== ====== ======= =================
clk_i                 in    1                                 50 MHz clock
rst_ni                in    1                  async          block reset, low
core_clk_i            in    1                                 monitored core's
                                                              clock, up to
                                                              100 MHz
core_rst_ni           in    1                  async          core reset, low
viol_i                in    NUM_MON            core           violation of
                                                              monitor m this
                                                              core cycle
act_i                 in    NUM_MON            core           activity of
                                                              monitor m this
                                                              core cycle
dly_code_o            out   NUM_MON x DLY_BITS clk    0       delay codes,
                                                              packed ``[m]``,
                                                              quasi-static
mon_en_o              out   NUM_MON            clk    0       instrument
                                                              enables
avs_address_i         in    14                 clk            word address
avs_read_i            in    1                  clk            read strobe
avs_write_i           in    1                  clk            write strobe
avs_writedata_i       in    32                 clk            write data
avs_byteenable_i      in    4                  clk            byte lanes
avs_readdata_o        out   32                 clk    0       read data
avs_readdatavalid_o   out   1                  clk    0       read data valid,
                                                              one cycle after
                                                              acceptance
avs_waitrequest_o     out   1                  clk    0       access held
                                                              (history reads)
irq_o                 out   1                  clk    0       level interrupt
slack_warn_o          out   1                  clk    0       guard warning
                                                              for a clock or
                                                              voltage governor
===================== ===== ================== ====== ======= =================

``avs_waitrequest_o`` is combinational from the address and read strobe (the
Avalon-MM slave front end of ``rtl/common``); it is the only output that is
not a flop, and while ``rst_ni`` is low it is high for a presented history
read.

4. Clocking and reset
=====================

Time in the clk domain is counted in rising edges of ``clk_i`` ("edge n");
Tclk = 20 ns. Tc is the core clock period; the clock ratio r =
f(core_clk_i) / f(clk_i) runs from 0.25 to 2 in the tests.

Three reset synchronizers (``oxbow_rst_sync``, asynchronous assert,
release after two edges of their clock):

================ =========== ======================= ========================
synchronizer     clock       input                   resets
================ =========== ======================= ========================
u_rst_sync       clk_i       rst_ni                  every clk-domain flop
                                                     except the clk half of
                                                     the crossing
u_core_rst_sync  core_clk_i  core_rst_ni and rst_ni  the core half of
                                                     core_count
u_xrst_sync      clk_i       rst_ni and core_rst_ni  the clk half of
                                                     core_count (the crossing
                                                     reset)
================ =========== ======================= ========================

A reset of either domain therefore resets both halves of the window
handshake, so their toggles restart in step at 0; a window in flight is lost
on both sides at once and the requester sees a time-out (section 12). A
block reset resets the core half too, so a block reset alone leaves no
window running. The count registers (section 6) are datapath without reset:
they are cleared by the first counted edge of each window and read only after
a done, so their random initial value is never seen. The history RAM has no
reset (section 10).

5. Crossings
============

=========================== ============== =================================== =======================
signal                      direction      synchronizer / rule                 SDC bound (section 15)
=========================== ============== =================================== =======================
``req_q`` window toggle     clk to core    ``oxbow_sync_cell`` (core_clk_i)    max delay Tc = 10 ns
``done_q`` done toggle      core to clk    ``oxbow_sync_cell`` (clk_i)         max delay Tclk = 20 ns
``obs_q`` active OBS_CYC    clk to core    quasi-static: loaded only while no  max delay 10 ns
                                           window is outstanding and not at
                                           the opening edge; stable from one
                                           edge before the toggle until done
count word (viol/act x      core to clk    quasi-static: final at the core     max delay 20 ns
NUM_MON)                                   edge that toggles ``done_q``;
                                           read only in and after the done
                                           cycle until the next window opens
rst_ni and core_rst_ni      both           ``oxbow_rst_sync`` per clock        max delay of the
                                           (section 4)                         destination period
=========================== ============== =================================== =======================

Why the count word is safe without a per-bit synchronizer: the core half
stops changing the counters at the last counted edge L and toggles
``done_q`` at the same edge. The clk half sees the toggle through two flops:
the first clk edge after L (c1) samples it, the second (c2) presents it, and
the word is used in the cycle that ends at c3 > L + 2 Tclk. The counters do
not change again until the core half takes the next window's toggle, which
the clk half only sends after every consumer has finished with the word
(section 8). With the path from a count flop to any clk flop bounded to 20
ns (at most the clk period, clock latency ignored), the word is settled at
least one period before it is sampled. ``obs_q`` is used by the core half
from the first counted edge, at least two core edges after the toggle
arrives, and was loaded at least one clk edge before the toggle; its bound of
one core period keeps it settled a core period before use.

6. core_count: window counters and the toggle handshake
=======================================================

6.1 Core half (core_clk_i)
--------------------------

``req_sync`` is ``req_q`` through ``oxbow_sync_cell``. Registers: ``seen_q``
(last taken request parity), ``done_q`` (done toggle), ``counting_q``,
``cyc_q`` (counted edges, 16 bits), ``viol_cnt_q[m]``, ``act_cnt_q[m]``
(CNT_W bits each). ``obs_eff`` = max(``obs_q``, 1).

* **Start edge**: an edge with ``req_sync != seen_q`` and ``counting_q = 0``.
  At it ``seen_q`` takes ``req_sync``, ``viol_cnt_q[m] <= viol_i[m]``,
  ``act_cnt_q[m] <= act_i[m]`` (the start edge is the first counted edge),
  ``cyc_q <= 1``, and ``counting_q <= 1`` unless ``obs_eff = 1``.
* **Counting edge**: an edge with ``counting_q = 1``. Each counter adds its
  input, saturating at CNT_MAX; ``cyc_q`` increments.
* **Last counted edge** (window close, L): the start edge when ``obs_eff =
  1``, otherwise the counting edge with ``cyc_q + 1 = obs_eff``. At L
  ``counting_q <= 0`` and ``done_q`` takes the window's request parity.

So every window counts exactly ``obs_eff`` consecutive core edges: the
inputs sampled at those edges, each once. The combinational
``count_edge`` = start edge or ``counting_q`` marks them (a testbench may
probe ``u_core_count.count_edge``). After L the counters hold until the next
start edge.

6.2 Clk half (clk_i, crossing reset)
------------------------------------

Registers: ``req_q`` (request toggle), ``obs_q`` (active OBS_CYC),
``done_seen_q``, ``stale_q``; ``done_sync`` is ``done_q`` through
``oxbow_sync_cell``.

* ``outstanding`` = ``req_q != done_sync``; ``idle_o`` = not outstanding.
* ``open_i`` (from dly_drive, only while idle): ``req_q`` toggles.
* ``obs_q`` loads OBS_CYC from the csr at every edge with ``idle_o`` and no
  ``open_i`` (it holds from the cycle before a toggle until the done).
* ``abandon_i`` (time-out or abort) while outstanding sets ``stale_q``: the
  window's done will be discarded.
* ``done_edge`` = ``done_sync != done_seen_q``; ``done_seen_q`` follows
  ``done_sync``. ``done_o`` = ``done_edge`` and not ``stale_q``; ``stale_q``
  clears at ``done_edge``. A done in the same cycle as an abort is a
  completed window (WINDOWS counts it) that the aborting sweep ignores; a
  done in the same cycle as a time-out wins over the time-out.
* ``sat_o``: with ``done_o``, some counter equals CNT_MAX.

A request toggles only while no window is outstanding, so toggles on each
side alternate and no window is lost or doubled: every toggle of ``req_q``
is followed by exactly one start edge and exactly one ``done_edge``, unless
a reset of either domain intervenes (both halves reset, section 4).

Done cycle: ``done_sync`` changes at c2, the second clk edge after L;
``done_o`` is high from c2 to c3. Consumers act at c3, the **decision edge**
D; D <= L + 3 Tclk.

7. dly_drive: codes, settle and window gate
===========================================

Inputs: the requested codes and enables of the current owner (``sweep``
while a sweep runs, else ``guard``; the top multiplexes), ``open_req``,
SETTLE_CYC, WIN_TIMEOUT, the crossing's ``idle`` and ``done``, the owner's
``abort``.

Registers: ``code_q[m]`` (``dly_code_o``), ``en_q[m]`` (``mon_en_o``),
``win_q`` (a window is open), ``since_q`` (edges since the last change, 8
bits, saturating), ``timer_q`` (window timer, 20 bits).

* Requested code of a disabled monitor is 0: ``code_d[m]`` = ``en_req[m] ?
  code_req[m] : 0``. ``pending`` = ``code_d != code_q`` or ``en_req !=
  en_q``.
* **Codes change only with no window open**: at every edge with ``win_q =
  0``, ``code_q <= code_d`` and ``en_q <= en_req``. An edge at which any bit
  changes is a change edge X; ``since_q <= 0`` at X, otherwise it counts up.
* **A window opens only after the settle time**: ``open`` (to
  ``core_count.open_i``, and to the owner as ``opened``) is high in a cycle
  with ``open_req``, ``win_q = 0``, no ``pending``, ``since_q + 1 >=
  SETTLE_CYC``, crossing idle and no ``abort``. ``win_q`` sets at that
  edge, the opening edge O. Hence O - X >= max(SETTLE_CYC, 1).
* ``win_q`` clears at the edge that ends a cycle with ``done`` (the decision
  edge), a time-out or ``abort``.
* **Time-out**: ``timer_q`` is 0 at the opening edge and counts while
  ``win_q``; it also counts while the owner's request is held only by a busy
  crossing (``open_req``, no pending change, settled, crossing not idle; the
  crossing is then still busy with an abandoned window). ``timeout`` is high
  in the cycle where ``timer_q + 1 >= max(WIN_TIMEOUT, 16)`` and no ``done``:
  the window closes WIN_TIMEOUT edges after O (or after the first held
  cycle). ``abandon`` = ``timeout`` or ``abort`` goes to ``core_count``.

Host writes of a warning code, WARN_AUTO, GUARD_MARGIN or MON_EN during a
window change the request, not ``code_q``: they take effect at the first
edge after the window closes (the next window boundary), and the following
window opens a settle time later. During a sweep the sweep's mask is the one
latched at its start (section 8), so a MON_EN write in a sweep takes effect
at the first boundary after the sweep.

8. sweep: successive approximation, linear mode, timer
======================================================

8.1 Start
---------

``pending_q`` sets on the sweep timer, or on CMD.SWEEP_NOW with
CTRL.ENABLE; it clears at the start edge (a request in the start cycle keeps
it set, so one more sweep follows) or when ENABLE is 0. The timer runs
while ENABLE and SWEEP_PERIOD != 0: a 10-bit prescaler counts every edge and
at each wrap (1,024 edges) a period counter advances; at the wrap with
period counter + 1 >= SWEEP_PERIOD the period counter returns to 0 and
``pending_q`` sets. Counting the first edge with ENABLE and SWEEP_PERIOD != 0
held before it as edge 1, ``pending_q`` sets at edges 1,024 x SWEEP_PERIOD x
k. With ENABLE 0 or SWEEP_PERIOD 0 both counters are 0; a SWEEP_PERIOD
write while the timer runs acts at the next wrap.

The start edge S is an edge in IDLE with ``pending_q``, ENABLE, the guard
without a window in flight and history and trend idle. At S the sweep
latches MON_EN (its mask) and CTRL.MODE, and goes to OPEN.

8.2 States
----------

========= ===================================================================
state     what happens
========= ===================================================================
IDLE      codes and enables follow the guard; waits for a start
OPEN      requests the window with its trial codes and mask; to WAIT at
          ``opened``; a time-out or an abort goes to ABORT
WAIT      window open; ``done`` is a decision edge D (SAR: next bit or DONE;
          linear: to REC); a time-out or an abort goes to ABORT (the abort
          abandons the window)
REC       linear only: waits for history's acknowledge of the record of the
          NUM_MON counts, then OPEN with the next code or DONE after
          CODE_MAX
DONE      one cycle: results registered (SAR), the record to history, the
          SWEEP_DONE event; requests codes 0 and enables 0
ABORT     one cycle: requests codes 0 and enables 0 (no window is open, so
          dly_drive takes them at this edge); SWEEP_ABORT event, and
          CORE_CLOCK when it came from a time-out
========= ===================================================================

Abort sources: CMD.ABORT (in its accepting cycle), CTRL.ENABLE 0 (from the
edge after the write), a window time-out. An abort leaves RESULT, minima,
trend and history as before the sweep: a sweep writes history only from DONE.

8.3 Successive approximation (CTRL.MODE = 0)
--------------------------------------------

Per monitor m of the mask: ``res[m]`` (starts 0), ``frozen[m]`` (0); a shared
one-hot ``bit`` starting at 2^(DLY_BITS-1). The trial code of an unfrozen
monitor is ``res | bit``; a frozen monitor is held at ``res``. Monitors
outside the mask request code 0 and enable 0. At each decision edge, for
every unfrozen monitor of the mask, with the window's counts:

========================================= =====================================
condition (in order)                      action
========================================= =====================================
``act_cnt < MIN_ACT``                     ``frozen <= 1`` (NOT_EXERCISED): the
                                          code found so far is kept, ``bit``
                                          not added
``viol_cnt = 0``                          pass: ``res <= res | bit``
otherwise (any violation, including a     fail: ``bit`` not added
saturated counter)
========================================= =====================================

A saturated activity counter (CNT_MAX) meets any MIN_ACT. ``bit`` then
shifts right; after the LSB's window the sweep goes to DONE. A sweep is
always DLY_BITS windows. Status at DONE for a monitor of the mask:

============== ==== =========================================================
status         code condition
============== ==== =========================================================
NOT_EXERCISED  1    ``frozen``; code = ``res`` (the bits decided before)
BEYOND_RANGE   3    ``res = CODE_MAX``: every trial passed, no violation at
                    the largest guard band
NO_SLACK       2    ``res = 0``: every trial failed, the path violates at
                    code 1, the smallest guard band
OK             0    otherwise; code = ``res``
============== ==== =========================================================

The sweep enters DONE at the last decision edge D; at the edge ending the
DONE cycle (D + 1), for each monitor of the mask, RESULT[m] takes {code,
status, sweep number, VALID}; monitors outside the mask keep their RESULT.
The SWEEP_DONE event sets at D + 1, and the sweep is IDLE from D + 1. The sweep
number is SWEEP_CNT before DONE (the first sweep after reset is number 0);
SWEEP_CNT increments at DONE (16 bits, wraps).

8.4 Linear mode (CTRL.MODE = 1)
-------------------------------

Every monitor of the mask steps the codes 0, 1, .., CODE_MAX, one window
each (2^DLY_BITS windows). After each window (decision edge D) the sweep
asks history to record the window's NUM_MON violation counts in the next
ring slot (section 10) and requests the next code at once, so the settle time
runs during the record; the next window opens only after the acknowledge.
After CODE_MAX's window REC requests code 0 with the mask's enables, then
DONE.
The first code's slot is LIN_BASE. A linear run changes no RESULT, minimum,
trend or SWEEP_CNT; it ends with SWEEP_DONE. An abort in a linear run leaves
the slots of the codes already recorded (LIN_BASE is set at code 0 only).

8.5 Sweep time
--------------

For one window, from the decision edge D(k-1) of the previous window (for
the first window, from S) to its own decision edge D(k):

* D(k-1) + 1: ``dly_drive`` takes the new trial codes (change edge X);
* O = X + max(SETTLE_CYC, 1) (the crossing is idle: the previous window's
  done has returned);
* the first core edge after O samples the toggle, at most Tc later; the
  second presents it; the third is the start edge: start <= O + 3 Tc;
* L = start + (OBS_CYC - 1) Tc <= O + (OBS_CYC + 2) Tc;
* D(k) = c3 <= L + 3 Tclk.

Window cost D(k) - D(k-1) <= OBS_CYC x Tc + SETTLE_CYC x Tclk + (4 + 2 / r)
Tclk. At r = 0.25 the overhead is 12 Tclk, at r = 1 it is 6, at r = 2 it is
5: within the target of OBS_CYC core cycles + SETTLE_CYC + 16 clk_i cycles at
every tested ratio, for SETTLE_CYC >= 1 and OBS_CYC >= 1. A SAR sweep, S to
the DONE edge, takes at most DLY_BITS such windows plus one edge. The
linear window adds the record: D to the next O is at least NUM_MON + 1 edges
(section 10.2) and at least SETTLE_CYC + 1.

9. guard: the watch between sweeps
==================================

The guard runs while CTRL.ENABLE, CTRL.GUARD_EN, no sweep is active and none
is pending (``run``). Its request: every monitor of MON_EN at its warning
code ``w[m]`` = WARN_AUTO[m] ? ``auto[m]`` : WARN_CODE[m], where ``auto[m]``
= RESULT[m].code - GUARD_MARGIN when that is at least 1, else 1 (the last
measured slack less the margin; RESULT resets to code 0, so before the first
sweep an automatic monitor watches at code 1). Without ``run`` it requests
codes 0 and enables 0.

States: G_IDLE, G_OPEN (request, to G_WAIT at ``opened``, back to G_IDLE
when ``run`` drops; a time-out of a request held by a busy crossing (section
7) raises CORE_CLOCK and goes to G_IDLE), G_WAIT (window open; at ``done``
the window is evaluated if ENABLE and GUARD_EN still hold, then G_OPEN when
``run`` holds, else G_IDLE; a time-out raises CORE_CLOCK and goes to
G_IDLE). Guard windows follow back to back; when codes do not change, no
settle is waited (``since_q`` is saturated).

Evaluation at the decision edge D, for each monitor enabled in the window
(``mon_en_o``):

* violating = ``viol_cnt > VIOL_LIMIT`` or ``viol_cnt = CNT_MAX``;
* violating: ``consec <= min(consec + 1, 15)``, ``clean <= 0``; when
  ``consec + 1 >= max(DEBOUNCE, 1)`` the warning flag WARN[m] sets;
* not violating: ``consec <= 0``, ``clean <= min(clean + 1, 255)``; when
  WARN[m] is set, WARN_CLEAR != 0 and ``clean + 1 >= WARN_CLEAR``, WARN[m]
  clears and ``clean <= 0``.

Monitors not enabled in the window have ``consec`` and ``clean`` set to 0
and keep WARN[m]. ``consec`` and ``clean`` hold while the guard is paused
(a sweep). A host write of 1 to WARN[m] clears it and sets ``clean`` to 0,
after the window's verdict of the same edge; a set at the same edge wins
(WARN[m] stays 1, ``clean`` is 0 anyway). ``slack_warn_o`` = OR of WARN, registered at the same
edge as the flags. The WARN event sets at every edge at which some WARN bit
rises.

Warning latency: the DEBOUNCE-th violating window closes at its core edge
L; the decision edge D <= L + 3 Tclk sets WARN[m] and ``slack_warn_o``. So
``slack_warn_o`` rises within 3 clk_i cycles of the close (target 8).

10. history: ring, arbitration, minima
======================================

10.1 Entry format (16 bits)
---------------------------

======= ===================== ================================================
bits    sweep entry           meaning
======= ===================== ================================================
15      VALID                 1: the monitor was in the sweep's mask
14:8    SWEEP                 sweep number, low 7 bits
7:6     STATUS                status (0 OK, 1 NOT_EXERCISED, 2 NO_SLACK,
                              3 BEYOND_RANGE); 0 when VALID is 0
5:0     CODE                  result code, zero-extended; 0 when VALID is 0
======= ===================== ================================================

A monitor outside the sweep's mask gets ``{1'b0, SWEEP, 2'b00, 6'b0}`` (the
sweep number is written whatever VALID). A linear entry is ``{4'b0000,
viol_cnt[11:0]}``.

10.2 Writer
-----------

``HIST_PTR`` (SLOT_W bits, reset 0) is the next slot, ``HIST_FILL`` (9 bits,
reset 0) the slots written since reset, saturating at HIST_DEPTH. A record
request is a one-cycle pulse: a sweep record in the sweep's DONE cycle, a
linear record in the done cycle of each linear window (the cycle that ends
at its decision edge D). Cycle by cycle, with the pulse in cycle R (the
cycle that ends at edge R + 1):

========================= =====================================================
cycle                     writer
========================= =====================================================
R                         request; kind, mask, sweep number and code latched
                          at edge R + 1
R + 1 + m, m < NUM_MON    write of monitor m at m x HIST_DEPTH + HIST_PTR (the
                          RAM takes it at edge R + 2 + m)
R + NUM_MON               last write; the acknowledge is high in this cycle;
                          at edge R + NUM_MON + 1 HIST_PTR advances (mod
                          HIST_DEPTH) and HIST_FILL increments
R + NUM_MON + 1           after a sweep record: trend start pulse (trend latches
                          HIST_PTR and HIST_FILL, already advanced, at edge
                          R + NUM_MON + 2)
========================= =====================================================

STATUS.HIST_BUSY is high from edge R + 1 through the trend start cycle (for
a linear record, through its acknowledge cycle R + NUM_MON). The
counts of a linear record are read from the quasi-static word in the write
cycles (no window opens before the acknowledge: the sweep leaves REC at edge
R + NUM_MON + 1, and the next window opens at R + NUM_MON + 2 at the
earliest).

Minima: with a sweep record (at its first write edge), each monitor of the mask
whose status is not NOT_EXERCISED and whose code is below MIN[m].code (or
MIN[m] not yet valid) takes MIN[m] = {code, VALID, sweep number}; equal codes
keep the earlier sweep.

10.3 One port, three users
--------------------------

Priority: the writer, then ``trend``, then the bus. The writer and trend never
overlap (a sweep starts only when both are idle and trend starts after the
writer). A bus read of the history window (section 13) in cycle n:

* if the port is free in cycle n, the RAM reads that address in cycle n,
  ``avs_waitrequest_o`` is 1 in cycle n and 0 in cycle n + 1 (the read is
  accepted with the RAM's registered data), ``avs_readdatavalid_o`` in cycle
  n + 2;
* while the writer or trend owns the port, waitrequest stays 1.

A bus read waits at most NUM_MON + 1 cycles behind a record and TREND_N + 1
behind a trend monitor's reads. Every entry is read by one RAM access: no
torn entry.

11. trend: least-squares slope and remaining sweeps
===================================================

11.1 Arithmetic
---------------

N = TREND_N (field 0: 8, 1: 16, 2 or 3: 32, then limited to HIST_DEPTH),
A = ALARM_CODE. For monitor m the samples are the codes y(i) of its last N
entries, oldest first, i = 0 .. N - 1, slots (HIST_PTR - N + i) mod
HIST_DEPTH (HIST_PTR after the record). Let Sy = sum y(i), Sxy = sum i y(i)
and, with x = i,

  P = 2 Sxy - (N - 1) Sy (signed),   Q = N (N^2 - 1) / 6

(Q = 84, 680, 5,456 for N = 8, 16, 32). The least-squares slope is P / Q
codes per sweep.

* **SLOPE** (16-bit two's complement, 10 fractional bits, units of 1/1024
  code per sweep): sign(P) x floor((1024 abs(P) + Q / 2) / Q), rounded half
  away from zero, saturated to -32,768 .. 32,767 (at DLY_BITS <= 6 abs(SLOPE)
  <= 12,288, so it never saturates).
* **REMAIN**, sweeps until the fitted line reaches A, counted from the newest
  sample: with the fitted newest value Sy / N + (P / Q)(N - 1) / 2,

    k = [2 (Sy - N A) Q - N (N - 1) abs(P)] / (2 N abs(P))   for P < 0

  REMAIN = 0 when the numerator is <= 0, else min(floor(k), 65,534).
  P >= 0: "no degradation", REMAIN = 65,535.
* **Trend status**: INSUFFICIENT (0) when HIST_FILL < N or one of the N
  entries has VALID = 0 or STATUS = NOT_EXERCISED (SLOPE 0, REMAIN 65,535);
  VALID (1); NO_DEGRADATION (2) when P >= 0.
* **Alarm**: ALARM[m] = (status VALID and REMAIN < ALARM_SWEEPS), rewritten
  at each update of m; the ALARM event sets at each update with ALARM[m] = 1.

Operand bounds at DLY_BITS <= 6: abs(P) <= 16,128, abs(Sy - N A) <= 2,016,
N (N - 1) <= 992, Q <= 5,456: every product fits the 16 x 16 multiplier;
dividends < 2^25 (DIV_W), divisor 2 N abs(P) < 2^20.

11.2 Sequence and cycle count
-----------------------------

One 16 x 16 unsigned multiplier (one product a cycle) and one restoring
divider (one quotient bit a cycle, DIV_W = 25 cycles per division) serve all
monitors in turn, m = 0 .. NUM_MON - 1. Per monitor:

========== ======== ===========================================================
step       cycles   work
========== ======== ===========================================================
READ       N        RAM read of sample i in cycle i; the sample of the
                    previous cycle accumulates: Sy += y, Sxy += i y (multiplier)
LAST       1        the last sample accumulates
PREP       1        P, abs(P), validity; divider loaded with 1024 abs(P) + Q / 2 and Q
DIV1       25       slope quotient
MUL1       1        abs(Sy - N A) x Q (multiplier)
MUL2       1        N (N - 1) x abs(P) (multiplier)
NUM        1        numerator; divider loaded with max(numerator, 0) and 2 N abs(P)
DIV2       25       remaining-sweeps quotient
STORE      1        SLOPE, REMAIN, status, ALARM of m
========== ======== ===========================================================

Every monitor takes N + 56 cycles whatever its data. With the start pulse
in cycle T (section 10.2), STATUS.TREND_BUSY is high in cycles T + 1 ..
T + NUM_MON x (N + 56); monitor m's STORE is cycle T + (m + 1)(N + 56),
whose ending edge writes TREND[m], REMAIN[m] and ALARM[m]; the TREND_DONE
event sets at the last STORE's edge. At the defaults a trend update is 1,024
cycles with N = 8, 1,152 with N = 16 and 1,408 with N = 32. The values
written are the arithmetic of 11.1 bit for bit; INSUFFICIENT and
NO_DEGRADATION leave ALARM[m] 0.

12. Errors
==========

=============================== =============================================
event                           behaviour
=============================== =============================================
core clock stopped, or core     the window closes on the time-out,
reset, during a window          WIN_TIMEOUT edges after it opened; a sweep
                                aborts (ABORT state: codes and enables 0,
                                SWEEP_ABORT and CORE_CLOCK events, RESULT,
                                minima, trend and history unchanged); a guard
                                window is discarded (CORE_CLOCK). The
                                crossing stays busy with the abandoned
                                window until it returns or a reset clears
                                both halves; a request meanwhile times out
                                the same way. Neither domain waits on the
                                other without a time-out.
counter saturates               the count stays at CNT_MAX; the CNT_SAT event
                                sets; a saturated violation count is a failing
                                step (sweep) or a violating window (guard,
                                even at VIOL_LIMIT = CNT_MAX)
host writes a code, mask or     lands in the register; the codes follow at
enable during a window          the next window boundary (section 7)
abort or reset in a sweep       the window is abandoned, codes and enables
                                return to 0, no history write, RESULT,
                                minima and trend unchanged (reset: all
                                cleared)
history read while the writer   waitrequest until the record (or trend read
or trend owns the RAM           burst) is done; one RAM read per entry
block reset                     everything to reset; history RAM content
                                kept but HIST_FILL 0
=============================== =============================================

13. Configuration and status (csr)
==================================

13.1 Avalon-MM
--------------

``oxbow_avmm_slave`` with ADDR_W = 14 and USE_WAIT = 1. Transfers are taken
from the third edge after ``rst_ni`` rises (section 4). Writes honour the
byte lanes (W1C clears only bits in enabled lanes). A register read is
accepted in its first cycle; readdata is valid one cycle later and shows
the registers as held just before the accepting edge. A CMD or WARN write
acts in its accepting cycle (the sweep and the guard see the pulse there);
EVENTS bits set at the edge of their source pulse (an event and a W1C of
its bit at the same edge leave it set), and ``irq_o`` follows OR(EVENTS &
IRQ_EN) one edge later. Unmapped addresses
(including per-monitor addresses of m >= NUM_MON and history addresses of m
>= NUM_MON) read 0 without wait; writes to them and to RO fields are ignored.
Only history reads wait (10.3).

Configuration fields take effect as follows: OBS_CYC at the next window's
toggle (``obs_q``); MIN_ACT, VIOL_LIMIT, DEBOUNCE, WARN_CLEAR at the next
decision edge; SETTLE_CYC and WIN_TIMEOUT at once; MON_EN, WARN_CODE,
WARN_AUTO, GUARD_MARGIN at the next window boundary (section 7); CTRL.MODE
at the next sweep start; TREND_N, ALARM_CODE and ALARM_SWEEPS at the next
trend start.

13.2 Register map
-----------------

Access: RO read-only, RW read-write, W write-only (reads 0), W1C write one
to clear. Per-monitor registers at base + m, m < NUM_MON.

====== ============== ======= ====== =========== ==================================
addr   name           bits    access reset       meaning
====== ============== ======= ====== =========== ==================================
0x000  ID             31:0    RO     0x4F4C_0001 'O', 'L', version 0.1
0x001  CTRL           0       RW     0           ENABLE
                      1       RW     0           MODE: 0 SAR sweep, 1 linear
                      2       RW     0           GUARD_EN
0x002  CMD            0       W      0           SWEEP_NOW (with ENABLE)
                      1       W      0           ABORT the running sweep
0x003  STATUS         0       RO     0           SWEEP_BUSY (sweep not IDLE)
                      1       RO     0           SWEEP_PENDING
                      2       RO     0           GUARD_WINDOW (guard in G_WAIT)
                      3       RO     0           HIST_BUSY (record, 10.2)
                      4       RO     0           TREND_BUSY
                      5       RO     0           WINDOW_OPEN (``win_q``)
                      6       RO     0           CROSS_BUSY (window outstanding)
                      7       RO     0           SLACK_WARN (``slack_warn_o``)
0x004  SWEEP_PERIOD   15:0    RW     0           sweep period, 1,024 clk_i
                                                 cycles per unit; 0 timer off
0x005  OBS_CYC        15:0    RW     256         window length, core cycles;
                                                 0 acts as 1
0x006  MIN_ACT        11:0    RW     16          activity needed per window
0x007  SETTLE_CYC     7:0     RW     16          settle after a code change,
                                                 clk_i cycles; 0 acts as 1
0x008  WIN_TIMEOUT    19:0    RW     16,384      window time-out, clk_i
                                                 cycles; below 16 acts as 16
0x009  MON_EN         N-1:0   RW     all ones    monitors measured and watched
0x00A  WARN_AUTO      N-1:0   RW     0           1: warning code from RESULT
0x00B  VIOL_LIMIT     11:0    RW     0           guard: violating above this
0x00C  DEBOUNCE       3:0     RW     2           violating windows to warn;
                                                 0 acts as 1
0x00D  WARN_CLEAR     7:0     RW     4           clean windows that clear a
                                                 warning; 0 never
0x00E  GUARD_MARGIN   5:0     RW     1           automatic code margin
                                                 (DLY_BITS bits used)
0x00F  ALARM_CODE     5:0     RW     1           trend alarm level A
                                                 (DLY_BITS bits used)
0x010  TREND_N        1:0     RW     0           0: 8, 1: 16, 2 and 3: 32
0x011  ALARM_SWEEPS   15:0    RW     16          alarm below this REMAIN
0x012  EVENTS         0       W1C    0           SWEEP_DONE (SAR and linear)
                      1       W1C    0           SWEEP_ABORT
                      2       W1C    0           CORE_CLOCK (window time-out)
                      3       W1C    0           WARN (a WARN bit rose)
                      4       W1C    0           ALARM
                      5       W1C    0           CNT_SAT
                      6       W1C    0           TREND_DONE
0x013  IRQ_EN         6:0     RW     0           ``irq_o`` = OR(EVENTS & IRQ_EN),
                                                 registered
0x014  WARN           N-1:0   W1C    0           per-monitor warning flags
0x015  ALARM          N-1:0   RO     0           per-monitor trend alarms
0x016  SWEEP_CNT      15:0    RO     0           completed SAR sweeps
0x017  HIST_PTR       7:0     RO     0           next ring slot
                      24:16   RO     0           HIST_FILL
0x018  LIN_BASE       7:0     RO     0           slot of code 0 of the last
                                                 linear run
0x019  CNT_SEL        4:0     RW     0           monitor of CNT_LAST
0x01A  CNT_LAST       11:0    RO     0           viol count of CNT_SEL, last
                                                 completed window
                      27:16   RO     0           act count of the same
0x01B  WINDOWS        15:0    RO     0           completed windows (``done``),
                                                 wraps
0x040  WARN_CODE[m]   5:0     RW     0           warning code (DLY_BITS used)
0x060  RESULT[m]      5:0     RO     0           code
                      9:8     RO     0           status
                      15      RO     0           VALID (written by a sweep)
                      31:16   RO     0           sweep number
0x080  MIN[m]         5:0     RO     0           minimum code
                      8       RO     0           VALID
                      31:16   RO     0           sweep number where seen
0x0A0  TREND[m]       15:0    RO     0           SLOPE (signed, 1/1024 code
                                                 per sweep)
                      17:16   RO     0           trend status
0x0C0  REMAIN[m]      15:0    RO     65,535      remaining sweeps
0x2000 HIST           15:0    RO     (RAM)       entry (m, s) at 0x2000 +
                                                 m x HIST_DEPTH + s
====== ============== ======= ====== =========== ==================================

N in the bit columns is NUM_MON. CNT_LAST and WINDOWS are taken at every
``done`` (sweep, linear or guard window); with CNT_SEL >= NUM_MON both
fields are taken as 0. WARN_CODE[m], GUARD_MARGIN and ALARM_CODE hold six
bits and read back as written; only their low DLY_BITS bits act. CMD.ABORT
with no sweep running has no effect (a pending request stays pending and
starts).

14. Assertions and formal properties
====================================

14.1 Assertions (concurrent SVA, off under SYNTHESIS)
-----------------------------------------------------

============ ================================================================
unit         assertions
============ ================================================================
core_count   request toggles only while idle; counters never decrease inside
             a window and stay at or below CNT_MAX; counters stable outside
             windows; ``cyc_q`` never above ``obs_eff``; done only after a
             toggle; outputs known
dly_drive    codes and enables change only with ``win_q = 0``; open only with
             ``since_q + 1 >= SETTLE_CYC`` and no pending change; ``win_q``
             clears only on done, time-out or abort; a window or held request
             with ``timer_q + 1 >= max(WIN_TIMEOUT, 16)`` and no done closes
             at that edge, its timer 0, WIN_TIMEOUT written below the running
             timer included; the timer below the bound in force at the edge
             it last counted
sweep        state legal; ``bit`` one-hot while searching; opened only in
             OPEN; history record only from DONE or REC; mask stable in a
             sweep
guard        ``consec`` at most 15; warn flag sets only at a decision edge or
             holds; ``slack_warn_o`` equals OR of the flags one edge later
history      at most one RAM user granted per cycle; writer and trend never
             both request; bus wait low only with the read's data in flight;
             HIST_FILL at most HIST_DEPTH
trend        RAM reads only in READ; divider busy exactly DIV_W cycles;
             multiplier operands below 2^16
csr          readdatavalid one cycle after an accepted read (front end);
             events only set by their sources or cleared by W1C
============ ================================================================

14.2 Formal (SymbiYosys)
------------------------

Immediate assertions over registered history, and the same properties as
concurrent SVA in simulation:

* **codes and settle** (dly_drive): ``dly_code_o`` and ``mon_en_o`` change
  only at edges with no window open; every opening edge is at least
  max(SETTLE_CYC, 1) edges after the last change edge;
* **one RAM access per cycle** (history): at most one of writer, trend and
  bus drives the port in a cycle, and the RAM request equals their OR;
* **window handshake** (core_count, both clocks, multiclock): the number of
  request toggles, start edges and done edges never differ by more than one
  in the order toggle, start, done; every window counts exactly
  ``obs_eff`` edges; no start while counting.

15. Timing constraints
======================

``flow/oxbow_slack/constraint.sdc``: ``clk_i`` 20 ns, ``core_clk_i`` 10 ns;
input and output delays of 30 % of the period of each port's domain;
crossings of section 5 bounded with ``set_max_delay -ignore_clock_latency``
(clk to core 10 ns, core to clk 20 ns), hold between the clocks cut; no
clock groups (OpenSTA gives them precedence over ``set_max_delay``). The
longest clk paths: the register read multiplexer, the 16 x 16 multiplier
(one cycle), the 21-bit divider step, the 12-bit count compares of NUM_MON
monitors.

16. Test plan
=============

The reference model (SV classes, from this specification) gives each path a
delay that drifts from sweep to sweep and a random activity, decides
``viol_i``/``act_i`` every core cycle from the driven code, and predicts
every result, status, history entry, minimum, slope and REMAIN bit for bit.

================== ===========================================================
test               what it checks
================== ===========================================================
sweep_ratio        parallel SAR sweeps at r = 0.25, 0.5, 1, 1.5, 2: >= 1,000
                   monitor results with every status, equal to the model;
                   sweep time per window within OBS_CYC Tc + SETTLE_CYC + 16
                   Tclk
linear_mode        linear runs: every count and slot equal to the model
count_exact        windows at every ratio: counts equal the number of asserted
                   inputs at the counted edges, CNT_LAST and WINDOWS
guard_warn         warnings after DEBOUNCE violating windows, latency <= 8
                   clk_i cycles from the close, host and automatic clearing,
                   automatic codes
trend_alarm        a drift that walks the trend to its alarm at the sweep the
                   model predicts; SLOPE, REMAIN, statuses, trend cycle count
hist_wrap          more than HIST_DEPTH sweeps: ring, HIST_PTR, HIST_FILL,
                   minima and their sweep numbers
hist_race          bus reads of the history racing the writer and trend:
                   waitrequest, no torn or stale entry
core_clock_stop    core clock stopped in a window: time-out, SWEEP_ABORT,
                   CORE_CLOCK, no history write, recovery when it returns
core_reset_window  core reset in a window: the same
timeout_lowered    WIN_TIMEOUT lowered in a window: time-out at the new bound
reset_in_sweep     block reset in a sweep and in a record: no partial entry
abort_sweep        CMD.ABORT and ENABLE 0 in each state: codes 0, no history
cnt_saturation     OBS_CYC above CNT_MAX: saturation, CNT_SAT, failing step,
                   violating guard window
shadow_write       codes, WARN_AUTO, margin and mask written during windows:
                   effect at the next boundary
bus_random         random register traffic in every top test
================== ===========================================================

Unit tests: core_count (ratios, counts, handshake, reset of either half),
dly_drive (settle, gate, time-out), trend (arithmetic of 11.1 against an
independent implementation, cycle count). Configurations for lint and tests:
default, min (NUM_MON 1, DLY_BITS 2, HIST_DEPTH 16), max (32, 6, 256), odd
(5, 3, 32).

17. Known limits
================

* A core reset asserts the crossing reset asynchronously in the clk domain;
  the clk half's outputs then change at an arbitrary phase of ``clk_i``, the
  exposure every reset-domain crossing of the family has. A core reset
  always costs the window in flight a time-out.
* A linear run uses the history ring: an abort leaves a partial table, and at
  2^DLY_BITS > HIST_DEPTH the run overwrites its own first codes.
* A monitor masked in a sweep gets an invalid entry, which keeps its trend
  INSUFFICIENT for the next N sweeps.
* The history RAM is built of macros only at RAM_DEPTH >= 1,024; smaller
  sizes are flops, and the flow settings list the one macro of the defaults.
* No test results yet.
