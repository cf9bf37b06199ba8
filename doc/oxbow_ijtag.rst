=====================================
oxbow-ijtag block specification
=====================================

:Block: ``oxbow_ijtag`` (TAP top) and ``oxbow_ijtag_net`` (network top)
:Clocks: ``tck_i`` and ``clk_i``, 50 MHz each, asynchronous, IHP SG13G2
:Companion of: oxbow-monitor (``doc/oxbow_monitor.rst``)
:Version: release 1.3 (IDCODE version field 1, ``0x1168_7001``): release 1.1 (1.0 and the
           lock mode, section 7) with the crossing resets repaired (sections 4
           and 9.1); measured figures in section 17

.. contents::
   :depth: 2

1. Overview
===========

oxbow-ijtag gives a tester or a debug probe direct access to the raw
instruments that oxbow-monitor runs: the shared offset-voltage instrument (β,
S, SM1..SM3, SW1/SW2 per channel, comparator), the per-channel SAR-ADC delay
monitors (enable, finish, thermometer code), the monitor's trims and spare
requests, and oxbow-monitor's Avalon-MM registers. It is the IEEE 1687
segment-insertion-bit (SIB) network with test-data-register (TDR) wrappers
that the reference documents put between the instruments and the JTAG TAP
("Applying IJTAG-Compatible Embedded Instruments for Lifetime Enhancement of
Analog Front-Ends of Cyber-Physical Systems", section III for the aging that
the instruments watch, section IV for the raw instruments and their IJTAG
wrappers, section V for the SIB network around them), with locked segments
that open only after a key ("A Comprehensive End-to-end Solution for a Secure
and Dynamic Mixed-signal 1687 System", section IV, secure access: the test
infrastructure is opened only after an authentication with a secret key).

The block is usable alone: ``oxbow_ijtag_net`` has an IEEE 1687 client scan
port for a chip that has its own TAP; ``oxbow_ijtag`` adds an IEEE 1149.1 TAP.

The lockable segments open by one of two lock modes (parameter LOCK_MODE,
section 7): ``"KEY"`` (default, as in release 1.0), one static key compared
by key_lock that opens every lockable segment; or ``"AUTH"``, the
challenge-response controller oxbow_auth (``doc/oxbow_auth.rst``), which
opens exactly the segments of a configuration whose Segment Set
Authorization Key the user proves to hold (the dynamic authentication of "A
Comprehensive End-to-end Solution for a Secure and Dynamic Mixed-signal 1687
System", section IV), one unlock bit per lockable SIB.

::

   oxbow_ijtag
   +--------------------------------------------------------------------------+
   |  TCK TMS TDI TRST_N            TDO TDO_EN                                |
   |   |   |   |   |                  ^                                       |
   |  +v---v---v---v------------------+-+  select, capture_en, shift_en,      |
   |  | tap: 16 states, IR, BYPASS,      |  update_en, scan_reset, TDI        |
   |  | IDCODE, TDO on falling edge      |------------------+                 |
   |  +----------------------------------+<-- scan_out --+  |                 |
   |                                                     |  v                 |
   |  oxbow_ijtag_net (1687 client scan port) ...........|..|...............  |
   |                                                     |  |                 |
   |  scan_in -> SIB_key -> SIB_mon* -> SIB_ofs* -> SIB_dly* -> scan_out      |
   |               |          |           |            |    (* lockable)     |
   |           key_lock    bridge,     ofs_tdr     SIB_dly[k]{dly_tdr[k]}     |
   |            lock -->*  mon_tdr        |            |                      |
   |  - - - - - - - - - - - - | - | - - - | - - - - - - | - -  tck_i / clk_i   |
   |                     X5 cmd  X4 trims X1/X2      X3 enables               |
   |                          |   ^       |  ^         |                      |
   |                   Avalon-MM  |       v  | status  v                      |
   |                     master   |     +------------------+                  |
   |                          |   |     | arbiter          |--> sw, beta, S,  |
   |                          |   |     | engine | network |    SM, dm_en     |
   |                          |   |     +------------------+    (macros)      |
   +--------------------------|---|-------------^-----------------------------+
                              v   |             | sw, beta, S, SM, dm_en
                        oxbow_monitor (Avalon-MM slave, trims, engine drive)

Units:

======================= ==========================================================
unit                    role
======================= ==========================================================
oxbow_ijtag_pkg         limits, fixed TDR layouts (packed structs), enums, helpers
oxbow_ijtag             top: TAP reset synchronizer, tap, oxbow_ijtag_net
oxbow_ijtag_net         top: reset synchronizers, the SIB network, the delay
                        enable crossing, the arbiter
oxbow_ijtag_tap         16-state IEEE 1149.1 controller, IR, BYPASS, IDCODE,
                        IJTAG_ACCESS, TDO on the falling edge
oxbow_ijtag_sib         segment insertion bit
oxbow_ijtag_sib_lock    lockable SIB
oxbow_ijtag_tdr         generic TDR: capture, shift and update stages
oxbow_ijtag_key_lock    key TDR, compare, fail counter, lockout (LOCK_MODE
                        ``"KEY"``)
oxbow_auth              auth TDR, challenge-response protocol, unlock bits
                        (LOCK_MODE ``"AUTH"``; its own block and specification)
oxbow_ijtag_ofs_tdr     offset-instrument TDR, its crossings, comparator sync
oxbow_ijtag_dly_tdr     delay-monitor TDR of one channel, finish sync
oxbow_ijtag_mon_tdr     read-only snapshot of trims and spare requests
oxbow_ijtag_avmm_bridge bridge TDR, command crossing, Avalon-MM master
oxbow_ijtag_arbiter     instrument ownership in clk_i, registered macro drive
oxbow_xfer              toggle request/acknowledge crossing (every multi-bit
                        crossing; shared wrapper in rtl/common), built on
                        ``oxbow_sync_cell``
oxbow_sync_cell         two-flop synchronizer (shared wrapper)
oxbow_rst_sync          reset synchronizer (shared wrapper)
======================= ==========================================================

2. Parameters
=============

Parameters belong to the tops and are passed down; the tops stop elaboration
when one is outside its range. ``oxbow_ijtag_net`` takes all but IR_W and
IDCODE.

=============== ============== ========== ===================================
parameter       default        legal      meaning
=============== ============== ========== ===================================
NUM_CH          16             1..16      channels (as oxbow-monitor)
DAC_BITS        10             4..12      offset DAC bits (as oxbow-monitor)
TDC_TAPS        8              2..15      delay-line taps (as oxbow-monitor)
LOCK_MODE       ``"KEY"``      ``"KEY"``, lock source of the lockable SIBs
                               ``"AUTH"`` (section 7)
KEY_W           64             8..256;    key width in bits (``key_i``)
                               AUTH: 128
MAX_FAIL        3              1..15      mismatches (KEY) or failed
                                          responses (AUTH) to lockout
AUTH_BACKOFF    256            1..65535   AUTH: oxbow_auth's BACKOFF_BASE,
                                          back-off unit in clk_i cycles
AUTH_ENTROPY_TO 1024           16..65535  AUTH: oxbow_auth's
                                          ENTROPY_TIMEOUT, clk_i cycles
IR_W            4              2..8       instruction register bits
IDCODE          0x1168_7001    bit 0 = 1  IDCODE register value
BRIDGE_TIMEOUT  64             4..1023    bridge timeout, clk_i cycles
CSR_AW          6              1..16      Avalon-MM word address bits
=============== ============== ========== ===================================

The default IDCODE is version 1, part number 0x1687, manufacturer field 0; an
integrator sets the manufacturer field to its own JEDEC code. The version
field (bits 31:28) carries the major release: 1 for releases 1.0 and 1.1.

In AUTH mode the tops stop elaboration unless KEY_W = 128 (oxbow_auth's
circuit key is 128 bits, PRESENT-128), and on a LOCK_MODE other than the two
names. AUTH_BACKOFF and AUTH_ENTROPY_TO are passed to oxbow_auth, which
checks their ranges; in KEY mode they are unused.

TDR layouts do not move with the parameters: every field is sized to its
parameter's maximum (β 12 bits, channel 4 bits, code 15 bits, address 16 bits);
bits above the configured width are shifted like the others, read back as
shifted from the update stage, and ignored by the instruments.

Fixed constants (``oxbow_ijtag_pkg``): OFS_W = 26, DLY_W = 18, BR_W = 98,
MON_CH_W = 16, mon_tdr width MON_W = 1 + 16·NUM_CH (257), KEY_STS_W = 6,
SYNC_STAGES = 2, COUNT_W = 8, TOP_SIBS = 4, AUTH_TDR_W = 68 (the auth TDR),
AUTH_SEGS = 3 (lockable SIBs, oxbow_auth's SEG_W), AUTH_KEY_W = 128,
AUTH_WORD_W = 64 (entropy word).

3. Ports
========

3.1 oxbow_ijtag_net
-------------------

Domain: T = tck_i, C = clk_i, A = asynchronous, S = static.

==================== ===== ====================== ==== ==========================
port                 dir   width                  dom  meaning
==================== ===== ====================== ==== ==========================
tck_i                in    1                      T    TCK (1687 TCKPort)
trst_ni              in    1                      A    TRST_N AND power-on reset,
                                                       low active
scan_in_i            in    1                      T    ScanInPort
scan_out_o           out   1                      T    ScanOutPort; changes after
                                                       the rising edge
select_i             in    1                      T    SelectPort: network is the
                                                       data register
capture_en_i         in    1                      T    CaptureEnPort (Capture-DR)
shift_en_i           in    1                      T    ShiftEnPort (Shift-DR)
update_en_i          in    1                      T    UpdateEnPort (Update-DR)
scan_reset_i         in    1                      T    ResetPort, synchronous,
                                                       high in Test-Logic-Reset
key_i                in    KEY_W                  S    KEY: unlock key; AUTH:
                                                       circuit key (128 bits);
                                                       from fuses, stable while
                                                       trst_ni (KEY) or por_ni
                                                       (AUTH) is high
por_ni               in    1                      A    power-on reset, low
                                                       active; AUTH: the only
                                                       reset that clears
                                                       oxbow_auth's lockout;
                                                       KEY: unused
clk_i                in    1                      C    50 MHz, the monitor's clock
rst_ni               in    1                      A    clk_i reset (oxbow-monitor's)
eng_sw_i             in    NUM_CH                 C    oxbow_monitor ``sw_o``
eng_dac_beta_i       in    DAC_BITS               C    oxbow_monitor ``dac_beta_o``
eng_dac_sign_i       in    1                      C    oxbow_monitor ``dac_sign_o``
eng_sm_i             in    3                      C    oxbow_monitor ``sm_o``
eng_dm_en_i          in    NUM_CH                 C    oxbow_monitor ``dm_en_o``
mon_trim_i           in    NUM_CH x (DAC_BITS+1)  C    oxbow_monitor ``trim_o``
mon_spare_req_i      in    NUM_CH                 C    oxbow_monitor ``spare_req_o``
sw_o                 out   NUM_CH                 C    SW1/SW2 to the macros,
                                                       registered, at most one set
dac_beta_o           out   DAC_BITS               C    β to the macro, registered
dac_sign_o           out   1                      C    S to the macro, registered
sm_o                 out   3                      C    {SM3, SM2, SM1}, registered
dm_en_o              out   NUM_CH                 C    delay monitor enables,
                                                       registered
comp_i               in    1                      A    comparator (also to
                                                       oxbow_monitor ``comp_i``)
dm_finish_i          in    NUM_CH                 A    finish (also to
                                                       oxbow_monitor)
dm_code_i            in    NUM_CH x TDC_TAPS      A    thermometer code, stable
                                                       while finish is high
net_owns_o           out   1                      C    the network owns the
                                                       instruments, registered
avm_address_o        out   CSR_AW                 C    word address
avm_read_o           out   1                      C    read
avm_write_o          out   1                      C    write
avm_writedata_o      out   32                     C    write data
avm_byteenable_o     out   4                      C    byte enables
avm_waitrequest_i    in    1                      C    slave not ready
avm_readdata_i       in    32                     C    read data
avm_readdatavalid_i  in    1                      C    read data valid
entropy_req_o        out   1                      C    AUTH: request to the TRNG,
                                                       registered; KEY: 0
entropy_valid_i      in    1                      C    AUTH: a word on
                                                       ``entropy_i``; KEY: unused
entropy_i            in    64                     C    AUTH: entropy word; KEY:
                                                       unused
==================== ===== ====================== ==== ==========================

Every clk_i output is driven by a flop (``entropy_req_o`` in KEY mode is the
constant 0). In KEY mode ``por_ni``, ``entropy_valid_i`` and ``entropy_i``
are read by nothing; an integrator ties them off (``por_ni`` high or to the
power-on reset, the entropy inputs 0). Packed arrays follow oxbow-monitor:
``mon_trim_i[NUM_CH-1:0][DAC_BITS:0]``, ``dm_code_i[NUM_CH-1:0][TDC_TAPS-1:0]``.

Integration with oxbow_monitor: its instrument outputs go to ``eng_*``, its
``trim_o``/``spare_req_o`` to ``mon_*``, its Avalon-MM slave to ``avm_*``
(``avs_address_i`` from ``avm_address_o`` and so on); the macros take
``sw_o``, ``dac_*``, ``sm_o``, ``dm_en_o`` from this block; ``comp_i``,
``dm_finish_i`` and ``dm_code_i`` fan out from the macros to both blocks. Both
blocks share ``clk_i`` and ``rst_ni``. The macros see oxbow_monitor's drive one
cycle late: with CTRL.FILTER 2 or 3 the comparator has eight cycles (160 ns)
before its first sample, and ``dm_en_o`` spans c = 1 .. 1313.

3.2 oxbow_ijtag
---------------

The same ports as ``oxbow_ijtag_net`` except the client scan port
(``scan_in_i``, ``scan_out_o``, ``select_i``, ``capture_en_i``,
``shift_en_i``, ``update_en_i``, ``scan_reset_i``), replaced by:

========== ===== ===== ==== ================================================
port       dir   width dom  meaning
========== ===== ===== ==== ================================================
tck_i      in    1     T    TCK
trst_ni    in    1     A    TRST_N AND power-on reset
tms_i      in    1     T    TMS, sampled at the rising edge
tdi_i      in    1     T    TDI, sampled at the rising edge
tdo_o      out   1     T    TDO, changes at the falling edge; 0 when disabled
tdo_en_o   out   1     T    TDO output enable, changes at the falling edge
========== ===== ===== ==== ================================================

4. Clocks and resets
====================

``tck_i`` and ``clk_i`` are asynchronous. TCK may stop at any level for any
time and run at any ratio to clk_i; no logic of one domain ever waits on the
other in a way a stopped clock turns into a hang.

Four internal resets, each through its own ``oxbow_rst_sync`` (asynchronous
assert, release after the second rising edge of its clock), xrst_clk_n through
``oxbow_rst_join``:

============= ======= ======================== ===============================
reset         clock   source                   resets
============= ======= ======================== ===============================
trst_n        tck_i   trst_ni                  TAP (own synchronizer in
                                               ``oxbow_ijtag``), every SIB,
                                               key_lock
xrst_tck_n    tck_i   trst_ni AND rst_ni,      every TDR (shift and update
                      held while a trst is     stages), mon shadow, tck_i end
                      pending in clk_i         of every crossing, comp and
                                               finish synchronizers
xrst_clk_n    clk_i   rst_ni; a trst_ni pulse  clk_i end of every crossing
                      taken, then two flops    (network drive words, bridge
                                               command endpoint, snapshot
                                               senders)
rst_clk_n     clk_i   rst_ni                   arbiter, bridge bus master
============= ======= ======================== ===============================

AUTH mode adds oxbow_auth's own three synchronizers (``doc/oxbow_auth.rst``
section 4): it takes the network's ``trst_ni``, ``rst_ni`` and ``por_ni`` pins
and ``tck_i``/``clk_i`` directly. Its TDR, unlock bits and the tck_i ends of
its crossings are reset by trst_ni AND rst_ni AND por_ni in tck_i, its
protocol, cipher and the clk_i ends by por_ni and, at a clk_i edge through two
flops, by trst_ni AND rst_ni in clk_i, its guard
(failure count, back-off, lockout) and last challenge word by por_ni alone
in clk_i. So in AUTH mode rst_ni alone closes every lockable segment too (the
unlock bits reset), unlike key_lock, which trst alone resets; and after an
rst_ni pulse the auth TDR waits for clk_i as the network's TDRs do after a
trst (oxbow_auth's own pending flag, which rst_ni sets as well).

Both ends of every crossing are reset by trst_ni or rst_ni, so a crossing
never sees one end reset and the other not; that is what makes a toggle
protocol safe across resets. rst_ni clears both ends at once. trst_ni clears
the tck_i ends at once and the clk_i ends synchronously: its fall sets a
pending flag at once, held until the clk_i ends are in reset, so a pulse of
any width reaches them; the first clk_i edge that samples the flag captures
it and the clk_i ends clear at the second (with clk_i stopped, at the second
edge after it resumes). The flag falls at the first edge with the clk_i ends
in reset and trst_ni high, and they release two clk_i edges after that, with
rst_ni high. The flag also holds the tck_i ends in reset through two TCK
flops of their own (reset with xrst_tck_n's synchronizer): they release at the
later of the second TCK edge after trst_ni and rst_ni are both high and the
second TCK edge after the flag has fallen, so neither end leaves reset while
the other still holds toggles from before it. With clk_i stopped through a trst,
the TDRs and the tck_i crossing ends stay in reset until clk_i has run (the
TAP, the SIBs and key_lock do not wait). The arbiter and the bus master are reset by
rst_ni alone and keep clocking through a trst, so they sample each crossed
word before or after the clear, never half cleared, and a trst never cuts an
Avalon-MM transaction in half (section 10.4). A crossing's source word has no
reset and does not change while its source end is in reset, so a source reset
never changes it under a load (9.1): a word whose toggle left before a trst
and that loads at a clk_i edge before the clear is the word the toggle
carried, and a toggle not taken before the clear loads nothing.

Integration: oxbow_monitor's ``rst_ni`` is
this block's ``rst_ni``, so ``eng_*``, ``mon_*`` and the Avalon-MM link are
one reset domain: reset together, both sides clear at once and the arbiter
and the bus master never sample them torn.

Consequences: rst_ni alone returns the TDR update stages (own request,
connect, β, S, SM, delay enables, bridge command) to their reset values but
leaves the SIBs, the key state and the TAP as they are. A TDR that is reset
while in the path shifts its reset contents. While TCK is stopped the tck_i
side stays in reset until two TCK edges after the release.

Power-on: an integrator ANDs the chip's power-on reset into ``trst_ni`` (IEEE
1149.1 resets the TAP at power-up) and drives ``rst_ni`` from it as well.

5. TAP (oxbow_ijtag_tap)
========================

5.1 State machine
-----------------

IEEE 1149.1 16-state controller, TMS sampled at the rising edge. Encoding as
``tap_state_e``:

================== ===== ================ ================
state              code  next, TMS = 0    next, TMS = 1
================== ===== ================ ================
Test-Logic-Reset   0xF   Run-Test/Idle    Test-Logic-Reset
Run-Test/Idle      0xC   Run-Test/Idle    Select-DR-Scan
Select-DR-Scan     0x7   Capture-DR       Select-IR-Scan
Capture-DR         0x6   Shift-DR         Exit1-DR
Shift-DR           0x2   Shift-DR         Exit1-DR
Exit1-DR           0x1   Pause-DR         Update-DR
Pause-DR           0x3   Pause-DR         Exit2-DR
Exit2-DR           0x0   Shift-DR         Update-DR
Update-DR          0x5   Run-Test/Idle    Select-DR-Scan
Select-IR-Scan     0x4   Capture-IR       Test-Logic-Reset
Capture-IR         0xE   Shift-IR         Exit1-IR
Shift-IR           0xA   Shift-IR         Exit1-IR
Exit1-IR           0x9   Pause-IR         Update-IR
Pause-IR           0xB   Pause-IR         Exit2-IR
Exit2-IR           0x8   Shift-IR         Update-IR
Update-IR          0xD   Run-Test/Idle    Select-DR-Scan
================== ===== ================ ================

``trst_n`` low forces Test-Logic-Reset asynchronously. Five rising edges with
TMS = 1 reach Test-Logic-Reset from any state.

The action of a state happens at the rising edge at which the controller is in
it (the edge that leaves it): Capture-IR/DR load, Shift-IR/DR shift (one bit
per edge, including the edge that leaves for Exit1), Update-IR/DR load the
update stages. All TAP flops are rising-edge except ``tdo_o`` and
``tdo_en_o``.

5.2 Instructions
----------------

============= ============= =================================================
instruction   code (IR_W=4) data register
============= ============= =================================================
IDCODE        0x1           32-bit IDCODE register; loaded into the IR in
                            Test-Logic-Reset and by trst
IJTAG_ACCESS  0x2           the network (``select_o`` high)
BYPASS        0xF           1-bit bypass register
(other)       any other     BYPASS
============= ============= =================================================

For any IR_W the codes are IDCODE = 1 and IJTAG_ACCESS = 2 zero-extended,
BYPASS = all ones; every other code acts as BYPASS. There is no boundary scan.

IR: an IR_W-bit shift stage and an IR_W-bit update stage. Capture-IR loads
the shift stage with the IEEE 1149.1 pattern ``0...01`` (bit 0 = 1, bit 1 =
0, the rest 0). Shift-IR shifts toward TDO: TDI enters bit IR_W-1, bit 0 is on
TDO, so the code is shifted LSB first. Update-IR copies the shift stage into
the update stage; Test-Logic-Reset (at every edge in that state) and trst load
IDCODE.

Data registers: BYPASS captures 0 and shifts TDI through one flop. IDCODE
captures IDCODE and shifts toward TDO, LSB first (bit 0 appears on TDO first,
so the first bit out is 1).

5.3 TDO and the client port
---------------------------

At every falling edge of TCK:

* in Shift-IR: ``tdo_o`` <= IR shift bit 0, ``tdo_en_o`` <= 1;
* in Shift-DR: ``tdo_o`` <= bit 0 of the selected data register (BYPASS,
  IDCODE, or the network's ``scan_out``), ``tdo_en_o`` <= 1;
* in any other state: ``tdo_o`` <= 0, ``tdo_en_o`` <= 0.

A tester drives TMS/TDI at the falling edge and samples TDO at the rising
edge: the bit it samples at the k-th rising edge in Shift-DR is bit k-1 of
the register as captured (k = 1 .. length), and the TDI bit at that edge
enters at the TDI end. trst clears both TDO flops asynchronously.

Client-port outputs (combinational decodes of the state and IR update stage,
sampled by the network at the next rising edge): ``select_o`` = IR decodes to
IJTAG_ACCESS; ``capture_en_o`` = state is Capture-DR; ``shift_en_o`` = Shift-DR;
``update_en_o`` = Update-DR; ``scan_reset_o`` = Test-Logic-Reset. The enables
are not gated by the select; the network gates them. ``scan_in_i`` of the
network is ``tdi_i``.

6. The network
==============

6.1 Client-port rules
---------------------

All network state is sampled and changes at the rising edge of tck_i. At each
edge, with the values just before it:

* An element is *active* when ``select_i`` is high and every SIB that hosts
  it, directly or through its parents, is open. Top-level SIBs are active
  whenever ``select_i`` is high.
* ``capture_en_i``: every active element loads its capture value into its
  shift stage.
* ``shift_en_i``: every active element shifts one bit toward TDO.
* ``update_en_i``: every active element applies its update.
* ``scan_reset_i``: every SIB closes, every TDR update stage takes its reset
  value, the lock source locks (key_lock; oxbow_auth clears its unlock bits,
  RELOCK_ON_TLR = 1); shift stages are untouched. It has priority and holds
  at every edge while high.

At most one of the four is high at an edge (asserted). Because SIB states
change only at Update-DR (or reset, or a lock), the active path is constant
through a Capture/Shift sequence, and the update of a scan applies to the
elements that were in its path.

6.2 Path and bit order
----------------------

Every register shifts toward TDO; bit 0 of each register is the bit nearest
TDO (first out); TDI enters the register's highest bit. With every segment
open, from TDI to TDO::

  TDI -> SIB_key -> key TDR[KEY_W-1 .. 0]
      -> SIB_mon -> bridge TDR[97 .. 0] -> mon_tdr[MON_W-1 .. 0]
      -> SIB_ofs -> ofs_tdr[25 .. 0]
      -> SIB_dly -> SIB_dly[0] -> dly_tdr[0][17 .. 0]
                 -> SIB_dly[1] -> dly_tdr[1][17 .. 0]
                 ...
                 -> SIB_dly[NUM_CH-1] -> dly_tdr[NUM_CH-1][17 .. 0]
      -> TDO

A SIB's hosted segment lies between its own shift bit and the next element:
``seg_si`` is the SIB's shift bit, and the SIB's scan output is the segment's
output when open and its own shift bit when closed. The first bit out on TDO
is therefore the bit of the element nearest TDO: with every SIB closed it is
SIB_dly, then SIB_ofs, SIB_mon, SIB_key. To open only SIB_key, shift (first to
last) 0, 0, 0, 1.

In AUTH mode the auth TDR (68 bits, ``auth[67 .. 0]``) takes the key TDR's
place behind SIB_key.

Path length, o_x = 1 for an open SIB, n = number of open SIB_dly[k], W_L the
width of the TDR behind SIB_key (KEY_W in KEY mode, AUTH_TDR_W = 68 in AUTH
mode)::

  L = 4 + o_key·W_L + o_mon·(98 + 1 + 16·NUM_CH) + o_ofs·26
        + o_dly·(NUM_CH + 18·n)

Defaults (KEY): all closed 4; SIB_key open 68; SIB_mon open 359; SIB_ofs open
30; SIB_dly open 20 + 18·n; all open 4 + 64 + 355 + 26 + 16 + 288 = 753. AUTH
with the other parameters at their defaults: SIB_key open 72, all open 757.
The package's ``path_len`` gives the formula (with ``lock_tdr_w`` for W_L).

6.3 SIB (oxbow_ijtag_sib)
-------------------------

A shift bit ``s`` and an update bit ``u``; open = ``u``.

================ ============================================================
event (active)   effect
================ ============================================================
Capture-DR       s <= u
Shift-DR         s <= scan input
Update-DR        u <= s
scan_reset_i     u <= 0 (whether active or not)
trst_n low       s = 0, u = 0 (asynchronous)
================ ============================================================

SIB_dly[k] are plain SIBs inside SIB_dly: active only while SIB_dly is open;
they keep their state while SIB_dly is closed or locked.

6.4 Lockable SIB (oxbow_ijtag_sib_lock)
---------------------------------------

As the SIB, with the lock input ``lock``, registered in tck_i by its source:
in KEY mode key_lock's lock state, the same for all three; in AUTH mode
NOT ``unlock_o[k]`` of oxbow_auth, one bit each (section 7.2):
open = ``u AND NOT lock``, so an open SIB reads closed (and its segment leaves
the path) from the edge at which ``lock`` rises.

================ ============================================================
event            effect
================ ============================================================
Capture-DR       s <= open (0 while locked)
Shift-DR         s <= scan input
Update-DR        u <= s AND NOT lock (never opens while locked)
lock high        u <= 0 at every edge (an open SIB closes)
scan_reset_i     u <= 0
trst_n low       s = 0, u = 0
================ ============================================================

``lock`` is the value before the edge. A key match at Update-DR edge e clears
``lock`` at e, so lockable SIBs updated by the same Update-DR stay closed: the
tester unlocks in one scan and opens in a later one. In AUTH mode the unlock
bits rise when a matched response returns from clk_i, some edges after the
RESPONSE's Update-DR (``doc/oxbow_auth.rst`` sections 7.1 and 11); the tester
polls the status word's OPEN field before it opens the segments. SIB_mon, SIB_ofs and
SIB_dly are lockable; SIB_key and SIB_dly[k] are not.

6.5 Generic TDR (oxbow_ijtag_tdr)
---------------------------------

Parameters UPD_W, CAP_W, UPD_RST. Shift stage ``sh[UPD_W+CAP_W-1:0]``,
update stage ``upd[UPD_W-1:0]``. Every TDR word is ``{capture field, update
field}`` with the update field in the low bits.

================ ============================================================
event            effect
================ ============================================================
Capture-DR       sh <= {capture_i, upd}: status sampled, update stage read back
Shift-DR         sh <= {scan input, sh[W-1:1]}; scan output = sh[0]
Update-DR        upd <= sh[UPD_W-1:0] unless ``update_block_i``; ``upd_o`` high
                 (combinational) at an edge at which upd loads (not when
                 blocked)
scan_reset_i     upd <= UPD_RST
reset low        sh = 0, upd = UPD_RST (asynchronous)
================ ============================================================

``update_d_o`` is the value ``upd`` takes at this edge (its D input): the
value a crossing launched at this edge carries. ``shift_upd_o`` is
``sh[UPD_W-1:0]``. Bits of the capture field shifted in are discarded at
Update-DR. The update stage holds from one update to the next.

7. Lock modes
=============

LOCK_MODE selects, at elaboration, the unit behind SIB_key (never locked)
and the source of the three lockable SIBs' locks. The rest of the network,
its path order and every other TDR are the same in both modes.

============== =============================== ===================================
LOCK_MODE      behind SIB_key                  lock of SIB_mon, SIB_ofs, SIB_dly
============== =============================== ===================================
``"KEY"``      key TDR, KEY_W bits (7.1)       one bit: NOT key_lock's unlocked
(default)                                      state, the same for all three
``"AUTH"``     auth TDR, 68 bits (7.2)         one bit each: NOT ``unlock_o[k]``
                                               of oxbow_auth, k = 0 SIB_mon, 1
                                               SIB_ofs, 2 SIB_dly
============== =============================== ===================================

7.1 KEY: key_lock
-----------------

A KEY_W-bit shift register on the path inside SIB_key (never locked) and the
lock state ``unlocked``, ``fail_cnt`` (0..MAX_FAIL), ``lockout = (fail_cnt ==
MAX_FAIL)``. ``lock_o = NOT unlocked``.

================== ==========================================================
event              effect
================== ==========================================================
Capture-DR         sh <= {0, key_sts_t}: bit 0 unlocked, bit 1 lockout,
                   bits 5:2 fail_cnt, bits KEY_W-1:6 zero. The key (key_i) is
                   never captured.
Shift-DR           as a TDR
Update-DR, lockout no effect (a matching key is ignored)
Update-DR, match   sh equals key_i over all KEY_W bits: unlocked <= 1,
                   fail_cnt <= 0
Update-DR, other   mismatch: unlocked <= 0 (relock; lockable SIBs close),
                   fail_cnt <= fail_cnt + 1 (lockout when it reaches MAX_FAIL)
scan_reset_i       unlocked <= 0; fail_cnt and lockout kept
trst_n low         unlocked = 0, fail_cnt = 0, sh = 0
================== ==========================================================

Every Update-DR with the key TDR active is a compare, so a scan that passes
through an open SIB_key must carry the key again (or close SIB_key in the
same scan with the key in place). After MAX_FAIL mismatches in a row the
network stays locked until trst_ni (or power-on); Test-Logic-Reset does not
clear a lockout. The shift register keeps the shifted bits after Update-DR;
bits a tester shifts in may come out again in the same scan (Pause-DR and
more shifting), never key_i.

7.2 AUTH: oxbow_auth
--------------------

oxbow_auth (``doc/oxbow_auth.rst``, the block's own specification, whose
protocol, status word, timing and errors apply unchanged) is instantiated
with SEG_W = AUTH_SEGS = 3, MAX_FAIL = MAX_FAIL, BACKOFF_BASE = AUTH_BACKOFF,
ENTROPY_TIMEOUT = AUTH_ENTROPY_TO and RELOCK_ON_TLR = 1. Its client scan port
is SIB_key's segment: ``select_i`` is the network's select AND SIB_key open,
the enables, ``scan_reset_i``, ``tck_i`` and the scan data as for any TDR
there; ``clk_i``, ``trst_ni``, ``rst_ni``, ``por_ni``, ``key_i`` (128 bits)
and the entropy ports are the network's. Its ``unlock_o[2:0]`` (registered in
tck_i) drive the locks:

====== =========== ==========================================================
bit    segment     lock input of
====== =========== ==========================================================
0      SIB_mon     the bridge and mon_tdr
1      SIB_ofs     ofs_tdr
2      SIB_dly     SIB_dly[k] and dly_tdr[k]
====== =========== ==========================================================

So bit k of a configuration vector's segment mask (bits 31:0 of the
LOAD_CONFIG payload; bits 3 and above are ignored) names lockable segment k.
The auth TDR is 68 bits: payload 63:0 (bit 0 nearest TDO), command 67:64 at
Update-DR, ``{tag, status word or challenge}`` at Capture-DR. Every Update-DR
with SIB_key open decodes the command field, so a scan that passes through
an open SIB_key and only reads shifts NOP (0) there.

Unlock sequence through the TAP (IJTAG_ACCESS, SIB_key open): LOAD_CONFIG
with the configuration vector; GET_CHALLENGE; a NOP scan whose capture shows
the challenge (tag 0xA); RESPONSE with E_SSAK(challenge); a NOP scan whose
status shows OPEN = the mask; then a scan that sets the lockable SIBs of the
mask. A lockable SIB outside the mask stays locked: it captures 0, never
opens, and the path length does not change.

Relock: LOCK, Test-Logic-Reset (RELOCK_ON_TLR = 1), a launched LOAD_CONFIG,
trst_ni, rst_ni or por_ni clear the unlock bits, and a lockable SIB that is
open closes at the edge at which its lock rises (6.4). A wrong response, a
response without a challenge, a response for another configuration, a
command in back-off or lockout open nothing; failures, back-off and lockout
(MAX_FAIL failures, until por_ni) are oxbow_auth's (its sections 8 and 12).
The circuit key, the SSAK and the expected response never reach the scan
path.

In AUTH mode key_lock is not instantiated; in KEY mode oxbow_auth is not, and
``por_ni``, ``entropy_valid_i``, ``entropy_i`` are unused and
``entropy_req_o`` is 0.

8. TDR layouts
==============

Bit 0 is nearest TDO. "U" update field (written at Update-DR, read back at
Capture-DR), "C" capture-only (ignored at Update-DR).

8.1 ofs_tdr (26 bits, ``ofs_tdr_t``), reset 0
---------------------------------------------

===== ======== === ===========================================================
bits  field    U/C meaning
===== ======== === ===========================================================
0     own_req  U   request ownership of the instruments
1     connect  U   close SW1/SW2 of ``channel`` while the network owns
5:2   channel  U   channel; a value >= NUM_CH closes nothing
17:6  beta     U   β; bits DAC_BITS-1:0 drive the DAC, the rest ignored
18    sign     U   S
21:19 sm       U   {SM3, SM2, SM1}
22    pending  C   an update of this TDR has not yet reached clk_i (crossing
                   busy or held)
23    comp     C   comparator, synchronized in tck_i (pin at the rising edge
                   two edges before the Capture-DR edge)
24    granted  C   arbiter: the network owns (snapshot from clk_i)
25    conflict C   arbiter: sticky conflict flag (snapshot from clk_i)
===== ======== === ===========================================================

8.2 dly_tdr[k] (18 bits, ``dly_tdr_t``), reset 0
------------------------------------------------

===== ======== === ===========================================================
bits  field    U/C meaning
===== ======== === ===========================================================
0     en       U   enable channel k's delay monitor while the network owns
1     pending  C   the delay-enable crossing is busy or held (shared by all k)
2     finish   C   ``dm_finish_i[k]`` synchronized in tck_i
17:3  code     C   ``dm_code_i[k]`` in bits 3 .. 3+TDC_TAPS-1 if the
                   synchronized finish is high at the Capture-DR edge, else
                   0; upper bits 0
===== ======== === ===========================================================

The code is sampled directly at the Capture-DR edge, only while the
synchronized finish is high (the pin rose at least two TCK edges earlier and
the code has been stable since, by the instrument contract of
``doc/oxbow_monitor.rst`` section 6.1). It is valid while the monitor is
enabled.

8.3 mon_tdr (MON_W = 1 + 16·NUM_CH bits), read only
---------------------------------------------------

===================== ========== =============================================
bits                  field      meaning
===================== ========== =============================================
0                     valid      a snapshot has arrived since reset
1+16k+11 .. 1+16k     mag[k]     ``trim_o[k]`` magnitude, DAC_BITS low bits,
                                 rest 0
1+16k+12              sign[k]    ``trim_o[k]`` sign (bit DAC_BITS of trim_o[k])
1+16k+13              spare[k]   ``spare_req_o[k]``
1+16k+15 .. 1+16k+14  (zero)     reserved
===================== ========== =============================================

Entry k (``mon_ch_t``) for k = 0 .. NUM_CH-1; channel 0 nearest TDO after the
valid bit. All fields come from one clk_i snapshot (never torn). Update-DR
has no effect; before the first snapshot every bit reads 0.

8.4 Bridge TDR (98 bits, ``br_tdr_t``), update reset 0
------------------------------------------------------

====== ======== === ==========================================================
bits   field    U/C meaning
====== ======== === ==========================================================
1:0    cmd      U   00 NOP, 01 READ, 10 WRITE, 11 reserved (as NOP)
5:2    be       U   byte enables (``avm_byteenable_o``, reads and writes)
37:6   wdata    U   write data
53:38  addr     U   word address; bits CSR_AW-1:0 drive ``avm_address_o``
54     pending  C   a command is held or in flight, or its response has not
                    yet reached tck_i
55     overrun  C   the last READ/WRITE Update-DR was dropped (a command was
                    already held)
56     done     C   pending is 0 and a response has arrived since reset
57     error    C   the last response ended by timeout
65:58  count    C   completed READ/WRITE transactions mod 256 since rst_ni
                    (from clk_i; trst does not clear the master's count)
97:66  rdata    C   read data of the last completed read (0 after a read
                    timeout)
====== ======== === ==========================================================

Fields 57..97 are the last response, 0 after reset.

9. Crossings
============

9.1 The toggle handshake (oxbow_xfer)
-------------------------------------

Parameters WIDTH, RSP_W, RST_VAL (destination reset value), ACK_ON_DONE.
Both ends are reset by trst_ni or rst_ni, each through its domain's reset
(section 4). The source's word (``hold``) has no reset and changes only at a
launch, which toggles the request; there is no launch while the source end is
in reset (its request toggle is held at 0 there, so a word taken then would be
carried by no toggle and would replace the word of a toggle still on its way).
So a source reset never changes the word under a load, and no load takes it
before a launch. The toggles
pass through ``oxbow_sync_cell`` (two
flops); the data words never pass a synchronizer: they are held stable from
before their toggle leaves until after it is seen.

Source, at each source edge (values before the edge; ``ack_s`` = ack toggle
through the source's sync cell)::

  busy   = (req != ack_s)                   src_busy_o
  launch = src_rst_ni && !busy && (src_send_i || held)
  launch:            hold <= src_data_i; req <= !req; held <= 0
  src_send_i & busy: held <= 1               src_held_o = held
  ack_s changed:     src_rsp_o <= destination's response register;
                     src_done_o high for the next cycle

Destination, at each destination edge (``req_s`` = request through the
destination's sync cell)::

  load = (req_s != seen) && dst_ready_i && !outstanding
  load: seen <= req_s; dst_data_o <= hold; dst_valid_o high next cycle
        ACK_ON_DONE = 0: ack <= req_s (acknowledge at load), rsp <= dst_rsp_i
        ACK_ON_DONE = 1: outstanding <= 1
  ACK_ON_DONE = 1, dst_done_i && outstanding:
        rsp <= dst_rsp_i; ack <= seen; outstanding <= 0

A send while busy is held (one deep) and launched at the edge the
acknowledge is seen, with the source's data at that edge, so a newer value
supersedes a held one: the last value always arrives and nothing is torn.
The TDR's capture shows ``pending = busy OR held``.

Latency. Let t be the launch edge and d1 the first destination edge after it.
The first flop samples the new toggle at d1, or at d2 if the toggle changed
too close to d1; the synchronized toggle is seen at d2 or d3 and the word
loads at **d3, at latest d4** (with ``dst_ready_i`` high). The acknowledge
comes back the same way: if L is the acknowledge edge and s1 the first source
edge after it, ``ack_s`` changes at s2 (s3 in the late case), so a source
edge from s3 (s4) on sees busy low: a Capture-DR there reads pending 0 unless
a held send was launched at that edge.

9.2 List of crossings
---------------------

==== ================ ====== ============ ================== ==================
id   word             dir    width        sent when          unit
==== ================ ====== ============ ================== ==================
X1   ofs update       T->C   22           Update-DR of       ofs_tdr
     (``ofs_upd_t``)                      ofs_tdr, or
                                          scan_reset_i
X2   arbiter status   C->T   2            continuously       ofs_tdr
     (``arb_sts_t``)                      (every idle edge)
X3   delay enables    T->C   NUM_CH       Update-DR of any   oxbow_ijtag_net
                                          dly_tdr, or
                                          scan_reset_i
X4   trims, spares    C->T   NUM_CH x     continuously       mon_tdr
                             (DAC_BITS+2)
X5   bridge command / T->C   54 / 41      accepted           avmm_bridge
     response         (rsp                READ/WRITE
                      C->T)               Update-DR;
                                          ACK_ON_DONE = 1
L1   comp_i           A->T   1            two-flop sync      ofs_tdr
L2   dm_finish_i[k]   A->T   1 each       two-flop sync      dly_tdr
L3   dm_code_i[k]     A->T   TDC_TAPS     sampled only when  dly_tdr
                                          L2 is high
R    trst_ni, rst_ni  A->T,C 1            oxbow_rst_sync;    tops
                                          trst_ni to C:
                                          oxbow_rst_join
S    key_i            static KEY_W        not synchronized:  key_lock,
                                          stable by contract oxbow_auth
A1   auth command /   T->C   68 / 67      AUTH: Update-DR of oxbow_auth
     response         (rsp                a command
                      C->T)
A2   auth status      C->T   32           AUTH: when its     oxbow_auth
     snapshot                             clk_i fields
                                          change
==== ================ ====== ============ ================== ==================

A1 and A2 exist in AUTH mode only and are oxbow_auth's (``doc/oxbow_auth.rst``
section 7), on the same ``oxbow_xfer``; their latencies are stated there.

X1 and X3 send at every edge while ``scan_reset_i`` is high, so a
Test-Logic-Reset brings the clk_i side to the reset values (ownership
release) within one handshake after it; the repeated sends are coalesced.
While xrst_tck_n holds the source ends in reset (a trst) they launch nothing
(9.1); xrst_clk_n clears the clk_i ends.
X1/X3 destinations reset to 0 with xrst_clk_n, so trst_ni clears the
network's drive in clk_i at the edge after the first clk_i edge that
samples it low (section 4), rst_ni at once.

9.3 Latency bounds (clk_i cycles T_c, tck_i cycles T_t)
-------------------------------------------------------

With the crossing idle at the Update-DR edge t:

* X1, X3: the clk_i word loads at d3..d4; the arbiter registers the macro
  outputs one edge later: the macros see a network update at the latest at
  d5, i.e. within 5 T_c after t. ``pending`` falls within 4 T_t after the
  load.
* X5: see 10.2: the transaction completes within 6 T_c plus the slave's own
  wait and read latency after t, within the 12 T_c bound of the
  requirements.
* X2, X4 (snapshots): a clk_i value stable from edge c is in the tck_i shadow
  at the latest 8 T_t + 4 T_c after c (the transfer in flight finishes,
  the next carries the value).

An update issued while its crossing is busy waits for the acknowledge
(at most 4 T_c + 4 T_t), then the bounds above apply.

9.4 Timing constraints
----------------------

The clocks are asynchronous; the SDC bounds every path between tck_i and clk_i
at one destination period (``set_max_delay`` without clock latency, hold cut)
rather than declaring asynchronous clock groups, which OpenSTA would let
override the bound. Each crossing is safe without a phase relation because:
the first sync-cell flop of every toggle (X1..X5) and level (L1, L2) is the
only flop that samples the other domain's toggle; the X data words are stable
for at least two destination cycles before the load, through a source reset
too (9.1); the L3 code is stable
while the synchronized finish is high; key_i is static; the reset inputs enter
only ``oxbow_rst_sync``. The data paths of X1..X5 stay below one destination
period (the max-delay bound above). In AUTH mode A1, A2 and the entropy
word are bounded the same way (the clock-to-clock bound covers every path
between the two clocks); the layout of release 1.1 is made in KEY mode only
(section 17). TDO is launched on the
falling edge from the network's rising-edge scan flops: a half-cycle path of
10 ns at 50 MHz.

10. avmm_bridge
===============

10.1 tck_i side
---------------

At an Update-DR with the bridge TDR active, with the shifted ``cmd``:

* NOP or reserved: nothing happens (update stage, overrun, pending unchanged).
  Polling scans shift NOP.
* READ/WRITE and no command held: *accepted*. The update stage loads, X5
  launches it (or holds it if a command is in flight), overrun <= 0.
* READ/WRITE while a command is held: *dropped*. The update stage keeps the
  held command, overrun <= 1.

So at most two commands are outstanding (one in flight, one held), each is one
Avalon-MM transaction, and ``pending`` stays high until the last one's
response is in tck_i: ``pending`` = X5 busy OR held OR a response not yet
taken, the last term set at an accepted Update-DR and cleared at the edge at
which ``src_done_o`` is high with X5 neither busy nor held (one edge after
the response fields load). ``scan_reset_i`` returns the update stage to 0 and
sends nothing; a command in flight completes and its response arrives. A
command held at that point launches, as every X5 send, with the update stage
at its launch edge, now the reset word (NOP): the master acknowledges it
without a bus transaction (10.2).

10.2 Avalon-MM master (clk_i)
-----------------------------

One transaction at a time; ``dst_ready_i`` of X5 is "bus master idle".
Outputs are registered. For a command loaded at edge L (d3..d4 after the
Update-DR edge t):

* edge S = L+1: ``avm_read_o`` or ``avm_write_o`` rises with address
  ``addr[CSR_AW-1:0]``, ``be``, and for a write ``wdata``.
* accept edge A: the first edge >= S+1 at which ``avm_waitrequest_i`` is low;
  read/write fall at A (held until accepted). A write completes at C = A.
* a read completes at C = the first edge >= A at which
  ``avm_readdatavalid_i`` is high; ``avm_readdata_i`` is taken there. Any
  read latency is accepted; ``avm_readdatavalid_i`` while idle is ignored.
* timeout: if no completion has happened at edges S+1 .. S+BRIDGE_TIMEOUT,
  the transaction ends with error at S+BRIDGE_TIMEOUT (read/write fall there
  if still high; a completion at that edge itself wins). A late
  ``readdatavalid`` is ignored while idle.
* at C (or the timeout edge) the result registers load: count + 1 (mod 256),
  error, rdata (read: readdata, or 0 on timeout; write: unchanged). At C+1 the
  response is acknowledged to X5 (``dst_done_i``); the master is idle from
  C+1.
* a NOP or reserved word (only after a scan reset, 10.1): no bus
  transaction, C = S, result registers unchanged, acknowledged at S+1.
* the result registers and the master are reset by rst_ni only. A
  transaction that was started before the crossing's last reset (a trst)
  completes on the bus and loads the result registers, but is not
  acknowledged: ``dst_done_i`` is raised only for a word X5 delivered since
  its reset.

Bound: C <= d4 + 2 + W + R, with W the number of waitrequest-high cycles and R
the read latency (edges from A to readdatavalid, 0 for writes); since d1 is
within one T_c of t, **C is within 6 T_c + W + R after the Update-DR edge**
(oxbow_monitor: W = 0, R = 1: 7 T_c), inside the 12 T_c + slave latency
target.

10.3 Timeline (write to oxbow_monitor, idle bridge)
---------------------------------------------------

::

  tck_i  edge t: Update-DR, X5 request toggles
  clk_i   d1    d2    d3    d4    d5    d6
  req_s         ____/~~~~~~~~~~~~~~~~~~          (early case)
  load               ^L
  write                    /~~~~~\                S = d4, A = d5
  C                              ^               count+1
  ack                                  ^         C+1, back to tck_i in 3..4 T_t

10.4 Resets
-----------

* rst_ni mid-transaction: read/write and every bus output fall at once with
  the slave's own reset (oxbow_monitor shares rst_ni); the crossing and the
  tck_i bridge state reset too (pending 0, response 0). No command is
  replayed after the release.
* trst_ni mid-transaction: the bus master (rst_ni only) finishes the
  transaction normally, so no half transaction reaches the bus; the crossing
  ends and the tck_i state reset (the clk_i end at a clk_i edge, section 4: a
  command loaded before it reaches the master whole), the finished
  transaction's acknowledge is
  dropped (``outstanding`` was cleared), and a new command waits until the
  master is idle.

11. Arbiter
===========

All in clk_i, reset by rst_clk_n. At each edge, with the values before it:

::

  eng_open = (eng_sw_i == 0) && (eng_dm_en_i == 0)
  net_sw   = (connect && channel < NUM_CH) ? (1 << channel) : 0
  net_open = (net_sw == 0) && (net_dm_en == 0)
  ENGINE -> NET     when own_req  && eng_open && net_open
  NET    -> ENGINE  when !own_req && eng_open && net_open

States (``own_e``): OWN_ENGINE (reset), OWN_NET. With ``owner`` the state
after the edge, the macro outputs register at the same edge:

============= ======================================= =========================
output        owner = OWN_NET                         owner = OWN_ENGINE
============= ======================================= =========================
sw_o          net_sw                                  eng_sw_i if at most one
                                                      bit set, else 0
dac_beta_o    beta[DAC_BITS-1:0]                      eng_dac_beta_i
dac_sign_o    sign                                    eng_dac_sign_i
sm_o          sm                                      eng_sm_i
dm_en_o       net_dm_en (X3)                          eng_dm_en_i
============= ======================================= =========================

Break-before-make: an ownership change happens only at an edge at which both
drives are open, so the macros see ``sw_o = 0`` and ``dm_en_o = 0`` for at
least the cycle after it. While the network owns, the engine's drive is
blocked; ``conflict`` is set at every edge with owner OWN_NET and
``eng_open`` false, kept until the next ENGINE -> NET grant (cleared there) or
reset. ``granted`` = (state == OWN_NET). Both go to tck_i through X2;
``net_owns_o`` = granted.

Tester sequence: stop the engine (CTRL.ENABLE = 0 through the bridge, wait for
LIVE.STOPPED), set own_req with connect = 0 and the enables 0, wait for
granted, then drive. To release: open everything and clear own_req.

12. Errors
==========

================================ =============================================
event                            behaviour
================================ =============================================
wrong key                        fail_cnt + 1, unlocked <= 0 (lockable SIBs
                                 close); at MAX_FAIL lockout until trst_ni
key while locked out             ignored, stays locked
scan into a locked SIB           captures 0, never opens; path length
                                 unchanged
bridge slave timeout             ends at S + BRIDGE_TIMEOUT, error = 1, count
                                 + 1, read/write low
bridge command while one held    Update-DR dropped, overrun = 1
update while crossing in flight  held and sent after the acknowledge (latest
                                 value); capture shows pending
engine drive while network owns  blocked at the macros, conflict = 1 (sticky)
trst_ni mid-scan                 SIBs close, key locks and its counter clears,
                                 update stages to reset values, clk_i drive
                                 words to 0 at a clk_i edge (section 4;
                                 ownership released
                                 break-before-make), TAP to Test-Logic-Reset
Test-Logic-Reset mid-scan        as trst_ni for SIBs, lock and update stages
                                 (through X1/X3), fail counter kept; reaching
                                 it from Shift-DR passes Update-DR first
rst_ni mid-transaction           bus aborts with the slave's reset, no replay;
                                 TDR update stages and crossings reset; AUTH:
                                 every lockable SIB closes (unlock bits reset)
AUTH: wrong response, response   nothing opens, failure counted, back-off;
without a challenge or for       lockout after MAX_FAIL (oxbow_auth 8, 12)
another configuration
AUTH: LOCK, Test-Logic-Reset,    unlock bits 0: open lockable SIBs close at
launched LOAD_CONFIG             once, a response in flight is cancelled
AUTH: scan into a SIB outside    captures 0, never opens, path unchanged
the unlocked configuration
================================ =============================================

13. Assertions
==============

Every unit includes ``oxbow_assert.svh`` (empty under SYNTHESIS).

============ ================================================================
unit         assertions
============ ================================================================
tap          state and IR known; tdo_en_o high only after a falling edge in
             Shift-IR/DR; at most one of capture/shift/update/reset enables
sib          open_o changes only at Update-DR, scan reset or reset
sib_lock     open_o low whenever lock_i is high; update bit never rises
             while lock_i is high
tdr          update stage changes only at upd_o, scan reset or reset;
             at most one of capture/shift/update
key_lock     fail_cnt <= MAX_FAIL; unlocked rises only at an Update-DR with
             a match outside lockout; no unlock while lockout
xfer         source data held while busy and while the source end is in
             reset (checked in reset too); destination loads only on a
             toggle change; no load while outstanding; dst_done_i only while
             outstanding (ACK_ON_DONE); a held send never outlives an edge
             with busy low (it launches there)
rst_join     a low sample of the second reset clears the output at the next
             edge; output known
ofs_tdr      pending equals crossing busy or held
dly_tdr      code field 0 while synchronized finish is low
mon_tdr      valid never falls outside reset
avmm_bridge  read and write never together; address/data/be/read/write
             stable while waitrequest is high; at most one transaction;
             timeout counter <= BRIDGE_TIMEOUT; tck_i: at most one held
arbiter      sw_o one-hot or zero; owner changes only with both drives open;
             sw_o and dm_en_o zero after an owner change; conflict only
             while OWN_NET or held from it
============ ================================================================

14. Formal properties
=====================

SymbiYosys with immediate assertions over registered history, each also as
concurrent SVA for simulation; free inputs, reset only in the first step:

* F1, lock (key_lock with the three lockable SIBs): a lockable SIB is open at
  an edge only if a key match happened at an Update-DR after the last lock
  event (trst, Test-Logic-Reset, mismatch) and outside lockout.
* F2, one channel (arbiter): ``sw_o`` has at most one bit set at every edge,
  whoever owns, for any engine and network inputs.
* F3, break-before-make (arbiter): the owner changes only at an edge at which
  both drives were open, and ``sw_o`` and ``dm_en_o`` are zero after that
  edge.

F1 is proved for KEY mode (the harness holds key_lock and the lockable
SIBs). AUTH mode has no formal task of this block: oxbow_auth's own proofs
(``doc/oxbow_auth.rst`` section 13: no unlock bit without a matched response
since its configuration was loaded; lockout until por_ni; the key leaks
through nothing but the verdict) cover the unlock bits, and the lockable SIB
is the same unit in both modes; that the network wires bit k to segment k is
checked in simulation only, by the network model's prediction of every TDO
bit (section 16) in the AUTH tests of section 15. The network checker's
``a_open_needs_key_match`` (the simulation twin of F1) is a KEY-mode check;
in AUTH mode the checker keeps its covers (each lockable SIB open, an
Update-DR into a locked SIB, a segment open beside a locked one).

15. Test plan
=============

Unit benches in ``tests/oxbow_ijtag/unit/``, top benches in
``tests/oxbow_ijtag/top/``, written from this specification by others than
the designers. A JTAG driver (TMS/TDI at the falling edge, TDO at the rising
edge, IR and DR scans, Pause, Test-Logic-Reset by TMS) and an independent
network model (section 16) are shared. Seeds named in
``tests/cases/oxbow_ijtag/``; random initial state and assertions on.

=================== ========================================= ===============================
test                stimulus                                  pass criterion
=================== ========================================= ===============================
tap_fsm             every state and TMS value, trst at random every state equals the table
                    points                                    (5.1); TLR after 5 TMS = 1
idcode_bypass       DR scan after reset; every IR code        IDCODE bits LSB first; 1-bit
                    (2^IR_W)                                  delay for BYPASS and unassigned
                                                              codes; IR capture 0...01;
                                                              tdo_en only in shifts
sib_random          >= 1,000 random open/close scans of all   path length by flush pattern and
                    SIBs (after an unlock), random lengths    every TDO bit equal to the model
tdr_values          random update words in every TDR, capture update read back, capture fields
                    with driven instrument inputs             equal to the model
key_rules           right and wrong keys, MAX_FAIL wrongs,    unlock/relock/lockout as section
                    key during lockout, TLR, trst, random     7; key_i never seen on TDO
                    key_i
locked_scan         scans that try to open locked SIBs        capture 0, closed, length as
                                                              model
bridge_monitor      reads and writes of every oxbow_monitor   read data as its specification;
                    register through the bridge, real         completion within the bound of
                    oxbow_monitor instance                    10.2 (measured, printed)
bridge_timeout      slave stub: waitrequest stuck, and no     error at S + BRIDGE_TIMEOUT, bus
                    readdatavalid; random waits, latencies    idle, count; bound 10.2 for the
                                                              others
update_in_flight    Update-DRs while X1/X3/X5 busy, at ratios held and applied after (latest
                    1/10..3                                   value), pending captured, bridge
                                                              overrun on a third command
ownership           grant/release with oxbow_monitor and its  grant only with both open; macros
                    C plant model; engine running             break-before-make; conflict on an
                                                              engine drive; CTRL.ENABLE = 0 and
                                                              LIVE.STOPPED through the bridge
sar_via_scans       offset SAR search run only through        β, S and setting equal to the
                    ofs_tdr scans (β, S, SM, comp)            plant model
delay_codes         all 256 codes through dly_tdr             code and finish as driven
clock_ratio         random TCK/clk ratios 1/10..3 over the    no lost or torn update (every clk
                    traffic above                             word equals an update stage value,
                                                              the last one arrives)
tck_stop            TCK stopped at random points, restarted   clk_i side and engine run on; the
                                                              scan resumes correctly
reset_trst_scan     trst_ni mid-scan and mid-transaction      section 12; bus never cut
reset_tlr_scan      Test-Logic-Reset by TMS mid-scan          section 12; fail count kept
reset_rst_mid_tx    rst_ni mid-transaction                    bus outputs low at once, no
                                                              replay, pending 0
engine_conflict     engine drives while the network owns      macros keep the network's
                                                              values, conflict sticky
trst_clk_phase      trst_ni falling at 0.5 ns steps over      drive words clear at the second
                    clk_i with the network owning channel 5,  clk_i edge, break-before-make, no
                    and around the load edge of a bridge      other channel; every bus transfer
                    WRITE                                     equals a command sent, whole or
                                                              dropped whole; crossed words
                                                              change only at clk_i edges
trst_short_pulse    trst_ni pulses of 0.2 to 45 ns at swept   the clear as section 4 states;
                    phases, back to back, with clk_i stopped  no command replayed or torn;
                    through them, owning and bridging         break-before-make
trst_tck_first      a trst with clk_i stopped, or TCK at 3 x  the tck_i ends wait for the clk_i
                    clk_i and the pulse just after a clk_i    ends (section 4): no stale
                    edge, then scans and bridge commands      response, captures as the model
trst_upd_inflight   a 3 ns trst with an X1 or X3 update in    the clk_i end loads the word the
                    flight, TCK 8.23 ns running: falls 0.2 to toggle carried (d3..d4, before
                    79.8 ns after its Update-DR edge, 0.2 ns  the clear) or nothing: old drive
                    steps; clk_i stopped between the          then that word up to the clear,
                    synchronizer and the load edge; network   open from the edge after it,
                    owning channel 1, the update to channel   never a reset word; clk_i
                    15 (ofs_tdr) or to its monitor (dly_tdr)  stopped: the edges of section 4;
                                                              both outcomes seen
rst_join (unit)     oxbow_rst_join: pulses of 0.1 ns to       the rule of section 4 at every
                    three periods at any phase, clk_i         edge
                    stopped, rst_ni
auth_unlock (AUTH)  full unlock through the TAP with a        exactly the mask's SIBs open,
                    credential from an independent            the others capture 0 and stay
                    PRESENT-128 reference, every mask of the  closed; relock by LOCK and by
                    3 segments; LOCK; Test-Logic-Reset; a     Test-Logic-Reset; the wrong
                    wrong response; a response for another    responses open nothing, FAIL_CNT
                    configuration                             and BACKOFF as oxbow_auth 8
=================== ========================================= ===============================

AUTH mode (configuration ``auth`` of ``tests/cases/oxbow_ijtag/configs.list``)
runs auth_unlock, trst_clk_phase, trst_short_pulse, trst_tck_first and
trst_upd_inflight and, with the unlock of section 7.2 in place of the key,
sib_random (path lengths with the 68-bit auth TDR), tdr_values, bridge_slave,
clock_ratio, ofs_search and dly_codes. KEY mode runs every other test as in
release 1.0.

Measured targets: the path length with every SIB closed (4); the bridge
completion bound (10.2); the macro latency of X1/X3 (9.3).

16. What the network model predicts
===================================

The model tracks, from the JTAG pins and the instrument inputs alone: the TAP
state and IR; every SIB (shift and update bits), the lock, fail count and
lockout; every TDR shift and update stage; the bridge's held/in-flight
commands. For every scan it predicts the path length and every TDO bit, and
after every Update-DR the new update stages and the words X1/X3/X5 must
deliver.

Capture fields that depend on clk_i timing (pending, granted, conflict, comp,
finish, code, bridge response, mon_tdr) are predicted exactly when the scan's
Capture-DR comes later than the bounds of 9.3 after the last change, and
otherwise checked to be either the old or the new value (pending to be
consistent with the value then captured).

AUTH mode: the model knows the auth TDR's length (68) and predicts its
capture from ``doc/oxbow_auth.rst`` (sections 5, 6, 8, 9): the tag, the
challenge (the entropy word the bench's TRNG delivered), and every field of
the status word, the response's match from its own PRESENT-128 reference
(the oxbow_auth verification model, independent of the RTL). A command's
effect in clk_i and its response back in tck_i take a time that depends on
the clocks' phase, so from a command's Update-DR until its bound has passed
(acceptance, the command's clk_i cycles of oxbow_auth section 11, the
response's return and the snapshot of its 7.2, with margin; for a failed
response the back-off as well) and after a reset's release, the capture
fields that the command or reset changes are don't-care: the status word's
clk_i fields (STATE .. FAIL_CNT, REPEAT_CNT), BUSY, REFUSED, OPEN and the tag
and word of a challenge. VERSION, BAD_CMD and every field no command in
flight can change are predicted exactly at every capture. The tests wait for
the bound before the next command and before opening a segment.

17. Releases
============

17.1 Release 1.3
----------------

Release 1.3 (IDCODE unchanged, ``0x1168_7001``) repairs release 1.2: a
crossing's source end launches nothing while it is in reset (section 9.1), so
the word of a toggle that left before a trst is still the word the clk_i end
loads at an edge before the clear, though X1 and X3 send at every TCK edge of
Test-Logic-Reset. No feature was added. The targets are those
of 17.4 in both lock modes; the figures of 1.3 are in the repository's README,
each with the make target that measured it, and these were rerun on the 1.3
RTL: ``make test`` (with trst_upd_inflight and the xfer unit bench's source
reset case), ``make coverage``, ``make formal`` (9 tasks), ``make mutants``,
``make pnr`` at KEY mode with TMS and TDI timed from the falling TCK edge
(0 DRC; setup +0.892 / +2.641 ns, hold +0.325 / +0.067 ns slow / fast, port
paths included) and ``make gl-test`` (passed on the synthesized and the
routed netlist).

17.2 Release 1.2
----------------

Release 1.2 (IDCODE unchanged, ``0x1168_7001``) repairs release 1.1: a trst
clears the clk_i crossing ends at a clk_i edge through ``oxbow_rst_join``
(a pulse of any width), the tck_i ends wait for them, and a crossing's source
word has no reset (sections 4, 9.1), so no flop reset by rst_ni alone samples
a word that trst clears between edges and no crossing end sees the other's
toggles from before a reset. The SDC times the asynchronous clear and preset
arcs. No feature was added. The targets are those of 17.4 in both lock
modes; these were rerun on the 1.2 RTL: ``make test``
(with trst_clk_phase, trst_short_pulse, trst_tck_first and the rst_join unit
bench), ``make coverage``, ``make formal`` (9 tasks), ``make mutants``,
``make pnr`` at KEY mode (0 DRC; setup +0.867 / +2.620 ns, hold +0.328 /
+0.080 ns slow / fast, port paths included with minimum port delays) and
``make gl-test`` (passed on the synthesized and the routed netlist).

17.3 Release 1.1
----------------

Release 1.1 adds the lock mode (LOCK_MODE, section 7): ``"KEY"`` (default)
is release 1.0's logic unchanged; ``"AUTH"`` hosts oxbow_auth with one unlock
bit per lockable SIB and the auth TDR in place of the key TDR. New ports
``por_ni``, ``entropy_req_o``, ``entropy_valid_i``, ``entropy_i`` (unused in
KEY mode). IDCODE is unchanged (``0x1168_7001``, version field 1: the major
release). Both modes are linted, elaborated (``make lint``, ``make elab``:
configuration ``auth``) and tested (``make test``); the closure checks of
release 1.0 are rerun for 1.1. Targets are those of release 1.0 (17.4) in
both modes; the figures measured for 1.1, each with the make target that
measured it, on the tests and seeds of ``tests/cases/oxbow_ijtag/`` (KEY: the
default and small configurations, AUTH: configuration ``auth``):

====================== ======================== ==========================================
requirement            target                   measured (make target)
====================== ======================== ==========================================
closed path            4 bits                   ``make test`` sib_random: 4 by marker
                                                flush in KEY and AUTH; all open 753
                                                (KEY), 757 (AUTH, 68-bit auth TDR)
random SIB scans       >= 1,000, lengths by     ``make test`` sib_random: 1,000 scans per
                       flush                    run; KEY 1,024 and 1,015 lengths checked
                                                (84 and 77 distinct), AUTH 1,133 (87
                                                distinct, 22 unlocks through the TAP, 15
                                                LOCKs, 8 trst)
AUTH unlock            exactly the              ``make test`` auth_unlock: 8 of 8
                       configuration's          segment masks opened exactly, the others
                       segments                 captured 0; 4 relocks by LOCK, 5 by
                                                Test-Logic-Reset; a wrong response and
                                                one for another configuration opened
                                                nothing (FAIL_CNT 1, 2; BACKOFF inside
                                                the back-off)
bridge transaction     <= 12 T_c + the slave's  ``make test`` bridge_slave: worst 4.12
                       latency (10.2)           T_c + W + R over 270 transactions, KEY
                                                and AUTH; bridge_monitor (KEY): worst
                                                5.69 T_c
clock ratios 1/10..3   0 lost or torn updates   ``make test`` clock_ratio: 12 ratios, 0
                                                torn words, KEY and AUTH
offset search          >= 50 offsets equal to   ``make test`` ofs_search: 60 of 60, KEY
                       the plant model          and AUTH (after an AUTH unlock)
delay codes            256 codes                ``make test`` dly_codes: 256 of 256, KEY
                                                and AUTH
all tests              pass                     ``make test``: 35 passed, 0 failed (28
                                                as in 1.0, 7 AUTH)
coverage               90 % lines and branches  ``make coverage``: 100 % lines (85), 100
                                                % branches (136), 57 test-plan cover
                                                points; the AUTH runs (auth_unlock,
                                                sib_random) merged in, their 5 checker
                                                covers hit
formal                 F1..F3                   ``make formal``: 9 tasks pass (KEY mode;
                                                AUTH has no task of its own, section 14);
                                                ``make formal-faults``: 9 of 9 caught
mutants                30 faults caught         ``make mutants``: 30 killed, 0 survived,
                                                0 waived
layout (KEY)           routed, no DRC, no       ``make pnr``: 8,301 nets, 0 unrouted, 0
                       negative slack, both     DRC, 0 antenna violations; both clocks at
                       corners, both clocks     20 ns; setup +2.533 / +3.231 ns, hold
                                                +0.332 / +0.080 ns (slow / fast); 6,736
                                                cells after synthesis (1,792 flops,
                                                140,532 µm²), 7,911 instances after
                                                routing without fill, 50.0 % utilization
gate level (KEY)       one top test, reset      ``make gl-test`` on the synthesized and
                       from X                   the routed netlist: reset from X at TCK/
                                                clk_i 0.77 and 2.86 (233 clk_i and 239
                                                TCK edges, 0 errors), clock_ratio,
                                                update_in_flight, resets, bridge_slave
                                                pass
====================== ======================== ==========================================

Not run for 1.1: a layout and gate-level runs in AUTH mode (the layout is
the default KEY mode, as release 1.0's; oxbow_auth's own implementation
figures are in ``doc/oxbow_auth.rst`` section 11); a formal task over the
network in AUTH mode (section 14).

17.4 Release 1.0
----------------

Release 1.0 has every feature of this specification; IDCODE reads
``0x1168_7001`` (version field 1). Its figures, measured on the repository's
tests with the seeds of ``tests/cases/oxbow_ijtag/``, each with the make
target that measured it (targets are the requirements' and this
specification's):

====================== ======================== ==========================================
requirement            target                   measured (make target)
====================== ======================== ==========================================
closed path            4 bits                   ``make test`` sib_random: 4 by marker
                                                flush, all open 753
random SIB scans       >= 1,000, lengths by     ``make test`` sib_random: 1,000 scans per
                       flush                    seed, about 1,020 lengths checked each
bridge transaction     <= 12 T_c + the slave's  ``make test`` bridge_slave: worst 4.12
                       latency (10.2)           T_c + W + R over 270 transactions;
                                                bridge_monitor: worst 5.69 T_c
clock ratios 1/10..3   0 lost or torn updates   ``make test`` clock_ratio: 12 ratios, 0
                                                torn words
offset search          >= 50 offsets equal to   ``make test`` ofs_search: 60 of 60
                       the plant model
delay codes            256 codes                ``make test`` dly_codes: 256 of 256
all tests              pass                     ``make test``: 28 passed, 0 failed
coverage               90 % lines and branches  ``make coverage``: 100 % lines (85),
                                                100 % branches (136), 57 cover points
layout                 routed, no DRC, no       ``make pnr``: 0 unrouted, 0 DRC; both
                       negative slack, both     clocks at 20 ns; setup +2.684 / +3.283
                       corners, both clocks     ns, hold +0.329 / +0.075 ns (slow / fast)
gate level             one top test at two      ``make gl-test``: reset from X at TCK/
                       clock ratios, reset      clk_i 0.77 and 2.86, and four top tests
                       from X                   (clock_ratio: 12 ratios) pass on the
                                                synthesized and the routed netlist
====================== ======================== ==========================================

The formal and mutant figures are in the repository's README with the make
targets that measured them, as are the known issues of the release.
