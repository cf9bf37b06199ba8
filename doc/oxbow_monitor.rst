=====================================
oxbow-monitor block specification
=====================================

:Block: ``oxbow_monitor``
:Clock: one clock, ``clk_i``, 50 MHz (20 ns), IHP SG13G2
:Version: release 1.1 (ID register ``0x4F58_0101``); its measured figures are in section 13

.. contents::
   :depth: 2

1. Overview
===========

oxbow-monitor is a time-shared health-monitor engine for up to ``NUM_CH``
analog front-end (AFE) channels. It runs two embedded instruments per channel
on a fixed schedule locked to the servo sync pulse: the shared offset-voltage
instrument (a DAC_BITS-bit DAC β with sign S, a detector comparator and the switch
mixers SM1..SM3) and the channel's own SAR-ADC delay monitor (a finish flag
and a thermometer time-to-digital code). It replaces the embedded processor
that the reference documents use to run these instruments ("Applying
IJTAG-Compatible Embedded Instruments for Lifetime Enhancement of Analog
Front-Ends of Cyber-Physical Systems", section IV.A with its Figure 5 for the
offset flow, section IV.B for the delay monitor, section VI for recalibration
and spare replacement).

Every frame, each channel gets one slot of exactly ``SLOT_CYC`` cycles. In its
slot the engine connects the channel to the offset instrument, runs the
binary search over β, S and the SM setting, reads the channel's delay monitor,
updates the channel's trim and spare request, and sends one Avalon-ST record
per measurement. Configuration arrives over Avalon-MM into shadow registers
that take effect at the next frame.

::

         sync_i          Avalon-MM                         Avalon-ST
           |                 |                                 ^
      +----v-----+   +-------v-------+   cfg_t      +----------+---------+
      | frame_   |   | csr           |------------->| result_path        |
      | sched    |<--| shadow/active |<--events-----| record, drop flag, |
      +----+-----+   +---+-------+---+              | FIFO, ST source    |
           | tb          | cfg   | preload          +---^-----------^----+
           v             v       v                      | ofs       | dly
   +-------+-----+  +----+-------+--+  ofs result +-----+-----+ +---+---------+
   | afe_switch  |  | trim_bank     |<------------| offset_   | | delay_      |
   | sw_o, dm_en |  | trim_o, spare |             | search    | | readout     |
   +--+------+---+  +---------------+             +-+-----^---+ +--^------^---+
      |      |                              β,S,SM  |     |comp   |finish|code
      v      v                                      v     |       |      |
   ====================== analog macros (supplied) ===========================

The units and what they own:

=================== ===========================================================
unit                role
=================== ===========================================================
oxbow_monitor_pkg   legal maxima, fixed constants, functions of the derived
                    constants, record and config structs, enums
oxbow_frame_sched   sync synchronizer and edge detector, frame accept, ignore
                    or free-run, frame number, the timebase (only time source)
oxbow_afe_switch    registered one-hot SW1/SW2, delay-monitor enables, slot
                    strobe
oxbow_offset_search comparator synchronizer, SAR sequencer, decision filter,
                    outcome classification, β/S/SM outputs
oxbow_delay_readout finish synchronizers, timeout, code capture, decode
oxbow_trim_bank     trims, spare requests, host preload
oxbow_result_path   record assembly, drop rule, FIFO, Avalon-ST source
oxbow_csr           Avalon-MM slave, register map, shadow/active banks, irq
oxbow_sync_cell     two-flop synchronizer (wrapper)
oxbow_rst_sync      reset synchronizer (wrapper)
oxbow_ram_1r1w      FIFO storage (wrapper, flops)
=================== ===========================================================

The search and readout units never count time: they act on timebase strobes
from ``oxbow_frame_sched``. Configuration crosses units as one packed struct,
``cfg_t``, the active bank.

2. Parameters and derived constants
===================================

The parameters are module parameters of ``oxbow_monitor``, with the defaults
below. ``oxbow_monitor`` stops elaboration when one is outside its legal range
and passes each unit the ones it uses, so instances of different
configurations can sit in one design.

=============== ======= =========== ========================================= ============================
parameter       default legal range meaning                                   units that take it
=============== ======= =========== ========================================= ============================
NUM_CH          16      1..16       channels (slots per frame)                frame_sched, afe_switch,
                                                                              delay_readout, trim_bank, csr
DAC_BITS        10      4..12       offset DAC bits                           frame_sched, offset_search,
                                                                              delay_readout, trim_bank, csr
SETTLE_CYC      16      16..64      cycles per search step                    frame_sched, offset_search,
                                                                              delay_readout, csr
SM_SETTINGS     4       1..4        SM settings searched                      frame_sched, offset_search,
                                                                              delay_readout, csr
TDC_TAPS        8       2..15       delay-line taps                           delay_readout, csr
SYNC_OFS        256     8..4095     sync reference edge to slot 0 connect     frame_sched, csr
FIFO_DEPTH      32      4..64       result FIFO records, power of two         result_path, csr
=============== ======= =========== ========================================= ============================

Each derived constant has one formula, a constant function of
``oxbow_monitor_pkg`` (``steps``, ``c_disconnect``, ``c_push_ofs``,
``c_push_dly``, ``slot_cyc``, ``frame_cyc``, ``frame_busy``,
``dm_timeout_max``, ``trim_limit_rst``, ``floor_code_rst``) that every unit
evaluates from its parameters. The fixed constants are package constants.

================ ============================================= ================== ========
constant         definition                                    default value      largest
================ ============================================= ================== ========
STEP_CYC         SETTLE_CYC                                    16                 64
STEPS            SM_SETTINGS x 2 x DAC_BITS                    80                 96
CONNECT_CYC      fixed                                         32                 32
REPORT_CYC       fixed                                         32                 32
SLOT_CYC         CONNECT_CYC + STEPS x STEP_CYC + REPORT_CYC   1,344              6,208
FRAME_CYC        NUM_CH x SLOT_CYC                             21,504 (430.08 µs) 99,328
FRAME_SPACING    max(FRAME_CYC, SYNC_OFS + 1), the shortest    21,504             99,328
                 frame spacing
FRAME_BUSY       SYNC_OFS + FRAME_CYC, a frame's slots end     21,760             103,423
C_DISCONNECT     CONNECT_CYC + STEPS x STEP_CYC                1,312              6,176
C_PUSH_OFS       C_DISCONNECT + 4 (offset record, trim)        1,316              6,180
C_PUSH_DLY       C_DISCONNECT + 5 (delay record)               1,317              6,181
C_SLOT_DONE      C_PUSH_DLY + 1 (a slot's records are pushed)  1,318              6,182
SYNC_LAT         synchronizer latency, fixed                   2                  2
T_FRAME_START    SYNC_LAT + 1                                  3                  3
DM_TIMEOUT_MAX   C_DISCONNECT - 2                              1,310              6,174
================ ============================================= ================== ========

The types shared between units are sized to the legal maxima, whatever the
configuration; bits above the configuration are zero:

=========================== ===== ==============================================
field                       bits  covers
=========================== ===== ==============================================
slot index, record channel  4     NUM_CH <= 16
slot cycle                  13    SLOT_CYC <= 6,208
step index                  7     STEPS <= 96
step cycle                  6     STEP_CYC <= 64
step setting, step bit      2, 4  SM_SETTINGS <= 4, DAC_BITS <= 12
β, TRIM_LIMIT, FLOOR_CODE   12    DAC_BITS <= 12
channel masks               16    NUM_CH <= 16
SM table                    4 x 3 SM_SETTINGS <= 4
DM_TIMEOUT                  13    DM_TIMEOUT_MAX <= 6,174
FRAME_PERIOD, frame time    24    FRAME_BUSY <= 103,423
decoded taps                4     TDC_TAPS <= 15
=========================== ===== ==============================================

The ports at the block boundary and the register fields keep the widths of
the configuration (sections 3 and 9.3).

3. Ports
========

Every output is driven by a flop and none depends combinationally on an
input; ``avs_waitrequest_o`` is tied low. Widths follow the parameters; at the
defaults ``sw_o`` is 16 bits, ``dac_beta_o`` 10, ``dm_code_i`` 16 x 8 and
``trim_o`` 16 x 11.

===================== ===== ======================= ==========================
port                  dir   width                   meaning
===================== ===== ======================= ==========================
clk_i                 in    1                       50 MHz clock
rst_ni                in    1                       asynchronous reset, low
sync_i                in    1                       servo sync pulse, async,
                                                    high for >= 2 cycles
avs_address_i         in    6                       word address
avs_read_i            in    1                       read strobe
avs_write_i           in    1                       write strobe
avs_writedata_i       in    32                      write data
avs_byteenable_i      in    4                       byte lanes of a write
avs_readdata_o        out   32                      read data, latency 1
avs_readdatavalid_o   out   1                       read data valid
avs_waitrequest_o     out   1                       always 0
aso_data_o            out   64                      record (section 8)
aso_valid_o           out   1                       record valid
aso_ready_i           in    1                       sink ready, readyLatency 0
sw_o                  out   NUM_CH                  SW1 and SW2 of channel k
                                                    closed; at most one bit set
dac_beta_o            out   DAC_BITS                offset DAC code β
dac_sign_o            out   1                       sign S (1 = negative)
sm_o                  out   3                       {SM3, SM2, SM1}
comp_i                in    1                       detector output, async
dm_en_o               out   NUM_CH                  delay monitor enable
dm_finish_i           in    NUM_CH                  delay monitor finish, async
dm_code_i             in    NUM_CH x TDC_TAPS       thermometer code, packed
                                                    ``[NUM_CH-1:0][TDC_TAPS-1:0]``
trim_o                out   NUM_CH x (DAC_BITS+1)   trim {S, magnitude} per
                                                    channel, packed
spare_req_o           out   NUM_CH                  spare request per channel
slot_strobe_o         out   1                       high one cycle at each
                                                    slot's connect edge
irq_o                 out   1                       level interrupt
===================== ===== ======================= ==========================

4. Time
=======

4.1 Edges and the reference edge
--------------------------------

Time is counted in rising edges of ``clk_i``. Saying that an output "changes
at edge n" means its flop takes the new value at edge n; a monitor that
samples just before each edge sees the new value first at edge n + 1.

The frame time ``t`` of an edge is its distance from the frame's reference
edge, ``t = 0``:

* for a frame started by a sync, the edge at which ``sync_i`` is first sampled
  high (the first flop of its synchronizer captures a 1 after a 0);
* for a free-running frame, the deadline edge (4.3).

Testbenches drive ``sync_i`` synchronously, so the reference edge is defined.
In silicon an asynchronous sync carries the usual one-cycle sampling
uncertainty; all figures below are exact from the edge that samples it.

``sync_i`` passes a two-flop synchronizer and a rising-edge detector;
``frame_sched`` acts on a sync sampled at t = 0 at edge t = SYNC_LAT = 2, and
the frame-start edge, at which the shadow bank is copied and the frame number
advances, is t = T_FRAME_START = 3 (later while the previous frame's last slot
still reports, 4.3). The latency is absorbed: every slot event
below is exact in t. The synchronizer resets to 0: ``sync_i`` high when reset
releases is a sync sampled at the third edge.

4.2 Slot schedule
-----------------

Slot k (channel k, k = 0..NUM_CH-1) starts at frame time
``SYNC_OFS + k x SLOT_CYC``. Within a slot, c is the slot cycle of an edge
(c = 0 at the slot's first edge). The cycle numbers below are the defaults';
in general step j starts at ``CONNECT_CYC + STEP_CYC x j`` and the report
events sit at C_DISCONNECT, C_PUSH_OFS and C_PUSH_DLY (section 2).

============================ ==================================================
slot cycle c (edge)          event
============================ ==================================================
0                            connect: ``slot_strobe_o`` high for one cycle
                             (every slot, enabled or not); ``sw_o[k]`` rises if
                             the channel's offset measurement is enabled;
                             ``dm_en_o[k]`` rises if its delay measurement is
                             enabled; β = 0, S = 0, SM = 0
0 .. 31                      connect settle
32 + 16j, j = 0..79          step j starts: the trial β, S and SM of step j
                             change at this edge (offset measurement
                             enabled; otherwise β, S and SM stay 0 for the
                             slot)
32 + 16j + 16                the decision of step j is applied (this is the
                             next step's start, or the disconnect for j = 79)
1312 (C_DISCONNECT)          disconnect: ``sw_o`` and ``dm_en_o`` fall; β, S,
                             SM return to 0
1314                         offset and delay results valid (internal)
1316 (C_PUSH_OFS)            offset record pushed; trim and spare request
                             updated
1317 (C_PUSH_DLY)            delay record pushed
1318 .. 1343                 idle
============================ ==================================================

Channel k's switches open at c = 1312 of slot k, 32 cycles before channel
k+1's close at c = 0 of slot k+1, so no two channels are ever connected. A
disabled channel's slot takes its full ``SLOT_CYC``, idle, so every other
channel's timing is independent of the configuration.

Step j searches setting ``m = j / (2 x DAC_BITS)``, sign
``S = (j / DAC_BITS) mod 2``, bit ``b = DAC_BITS - 1 - (j mod DAC_BITS)``;
the timebase carries m, S and b as counters (4.5), so no unit divides.

Comparator sampling. Let c0 be the edge at which step j starts. The first flop
of the comparator synchronizer captures ``comp_i`` at every edge; the decision
uses the pin values captured at these edges:

============== ========================= ============================
CTRL.FILTER    samples (pin, edge)       decision
============== ========================= ============================
0 (1 sample)   c0+13                     that sample
1 (3 samples)  c0+11, c0+12, c0+13       majority (2 of 3 ones)
2 (5 samples)  c0+9 .. c0+13             majority (3 of 5 ones)
3 (reserved)   as 2                      as 2
============== ========================= ============================

The edges are those of STEP_CYC = 16; for another SETTLE_CYC every sample
edge moves by STEP_CYC - 16, with the window ending at c0 + STEP_CYC - 3. The
samples reach the decision logic two edges later (c0+11 .. c0+15), so
the decision is ready at c0+16 (c0 + STEP_CYC). The instrument contract gives the
comparator nine cycles (180 ns) after a change of β, S or SM before the first
possible sample.

Frame timeline (default parameters, one frame)::

  t:  0  3        256            1600          ...  20416         21760
      |  |         |              |                   |              |
  sync^  frame     slot 0         slot 1              slot 15        busy
         start     connect        connect             connect        ends
         (shadow   |<-- 1344 -->|
         copy)

  slot k:   c = 0     32         1312    1316  1317        1343
            |connect  |80 steps  |disc.  |ofs  |dly         |
   sw_o[k]  ___/~~~~~~~~~~~~~~~~~~\_____________________________
   dm_en_o  ___/~~~~~~~~~~~~~~~~~~\_____________________________
   strobe   ___/~\______________________________________________

4.3 Frame start
---------------

``frame_sched`` is in one of three states:

========= ===================================================================
state     meaning
========= ===================================================================
STOPPED   CTRL.ENABLE = 0 and no frame busy. No frames; the shadow bank is
          copied every cycle.
BUSY      a frame is between its reference edge and FRAME_BUSY - 1, the last
          cycle of its last slot.
WAIT      enabled and idle: waiting for a sync or the free-run deadline.
========= ===================================================================

Frames are spaced by at least FRAME_SPACING, the length of the slots
(FRAME_CYC), not FRAME_BUSY: a new frame's slot 0 connects at its
t = SYNC_OFS, so a new frame whose reference edge is at t >= FRAME_CYC of the
current frame connects at or after the current frame's t = FRAME_BUSY, the
edge after its last slot. The two frames overlap only in the current frame's
tail, where the new one has no slot yet. FRAME_SPACING exceeds FRAME_CYC only
where SYNC_OFS >= FRAME_CYC (short slots, a long sync offset): a new
reference then waits until the current frame's slot 0 has connected, since
the engine times one frame reference at a time.

* A sync (rising edge of the synchronized ``sync_i``) sampled at frame time
  t with ``t >= FRAME_SPACING`` of the current frame, while the engine is
  enabled, is accepted: its sample edge becomes t = 0 of a new frame.
* A sync sampled at ``t < FRAME_SPACING`` of the current frame is ignored and
  sets the sticky status SYNC_EARLY; timing is untouched. This holds whether
  or not ENABLE is set.
* A sync while STOPPED is ignored and flags nothing, and so is one sampled
  at ``t >= FRAME_SPACING`` with ENABLE = 0 while a frame is still busy.
* Let ``P = max(FRAME_PERIOD, FRAME_SPACING)`` (the clamp), with FRAME_PERIOD
  from the active bank, which changes only at frame-start edges and while
  STOPPED, so P is constant while a frame waits. If no sync is sampled
  at the edges ``t = FRAME_SPACING .. P - 1``, the edge ``t = P`` is the reference
  edge of a free-running frame: sticky SYNC_MISSING and live FREE_RUN are set,
  and every record of that frame carries the free-running flag.
* A sync sampled exactly at ``t = P`` wins: the frame at that edge is a sync
  frame, SYNC_MISSING is not set, and FREE_RUN is cleared.
* A sync frame clears live FREE_RUN at its frame-start edge.
* A sync's acceptance is decided when ``frame_sched`` acts on it, at its
  t = 2: it is accepted if ENABLE is 1 at that edge and the sample edge was
  at ``t >= FRAME_SPACING`` of the current frame. A deadline passed while
  ENABLE = 0 inside a busy window starts its free-running frame at the first
  edge frame_sched acts on with ENABLE = 1 (that edge is its t = 2).

The frame-start edge of a frame is its t = T_FRAME_START = 3, unless the
previous frame's last slot (slot NUM_CH - 1) has not pushed its records by
then: the frame start is then that slot's edge c = C_SLOT_DONE, the edge
after its delay record push. For a frame whose reference edge is at
t = t_r of the previous frame, the frame-start edge is

    ``t = max(T_FRAME_START, FRAME_BUSY - (SLOT_CYC - C_SLOT_DONE) - t_r)``

of the new frame, at most ``FRAME_BUSY - 26 - FRAME_SPACING`` (t_r =
FRAME_SPACING; ``SYNC_OFS - 26`` where FRAME_SPACING = FRAME_CYC) and always
before its slot 0 connect. So the previous frame's last slot keeps its own
active bank, and its records their frame's number and free-running flag;
the new frame's slots run on the bank copied at its own frame start. For
t_r >= FRAME_BUSY - 29 (every frame spaced by FRAME_BUSY or more) the frame
start is at t = 3.

Leaving reset, and leaving STOPPED, ``frame_sched`` starts a virtual frame
with no slots and no busy window: the first edge at which its registers are
out of reset and it samples ENABLE = 1 is t = 3 of that virtual frame. Syncs
that frame_sched acts on from that edge on are accepted (including one sampled
while STOPPED and acted on at that very edge), and if none comes the first
free-running frame has its reference edge at t = P of the virtual frame. A
free-running frame, like a sync frame, needs ENABLE = 1 at the edge at which
frame_sched acts on it (t = 2); a frame is committed there, so clearing ENABLE
later does not cancel it. FREE_RUN keeps its value through STOPPED.

Clearing ENABLE acts at once in WAIT (the state goes to STOPPED). In BUSY the
frame in progress completes, and the state goes to STOPPED when the busy
window ends.

The busy window as seen by ``frame_sched`` (and so by LIVE.RUNNING) runs
from the frame-start edge to edge t = FRAME_BUSY + SYNC_LAT, where RUNNING
falls; the state changes (WAIT, STOPPED) happen at that edge. A frame that
starts inside the previous frame's busy window keeps RUNNING high without a
gap.

4.4 Frame number
----------------

The frame number counts frame starts since reset, modulo 2^16: the first
frame after reset is number 1 (FRAME_NUM reads 0 before it). It advances at
the frame-start edge. Every record pushed in a frame carries its number.
Leaving STOPPED does not restart it; reset does.

4.5 Timebase
------------

``oxbow_frame_sched`` is the only counter of time. It drives the other units
with one registered struct, ``timebase_t``; the value held between edges n and
n + 1 describes edge n + 1, so a unit that registers on a strobe acts exactly
at the scheduled edge.

=========== ===== ===========================================================
field       bits  meaning (for the edge it describes)
=========== ===== ===========================================================
frame_start 1     frame-start edge (t = T_FRAME_START, or deferred, 4.3)
in_slot     1     the edge lies in a slot
phase       2     IDLE, CONNECT (c < 32), SEARCH (32 <= c < C_DISCONNECT),
                  REPORT
slot_idx    4     k
slot_cyc    13    c
connect     1     c = 0
step_start  1     first edge of a step
step_idx    7     j
step_set    2     setting m of step j
step_sign   1     S of step j (0 first, then 1)
step_bit    4     bit b under trial: DAC_BITS - 1 at a search's first step
                  down to 0
step_cyc    6     cycle within the step, 0 .. STEP_CYC - 1
disconnect  1     c = C_DISCONNECT
push_ofs    1     c = C_PUSH_OFS
push_dly    1     c = C_PUSH_DLY
trim_upd    1     c = C_PUSH_OFS (trim and spare update)
=========== ===== ===========================================================

step_set, step_sign and step_bit are counters: at the first step they load
0, 0 and DAC_BITS - 1; at each further step start b counts down, and when it
wraps from 0 to DAC_BITS - 1, S toggles and, after S = 1, m counts up. Outside
the search phase every step field is zero.

5. Offset search
================

5.1 Detector convention and the search
--------------------------------------

Shared by the RTL and the plant model:

    ``comp = 1`` when the residual ``V_eff(SM) - σ·β·LSB`` is positive,
    with ``σ = +1`` for S = 0 and ``σ = -1`` for S = 1.

Per (setting, sign) pair the engine runs a plain DAC_BITS-step MSB-first
successive approximation. At the start of a search its code is 0. At each
step it drives ``trial = code | (1 << b)``; when the step's decision d is
available it keeps the trial bit iff ``d != S`` (the detector has not yet
inverted), else clears it. After bit 0 the search's result is ``code``.

A search FOUND a solution iff ``0 < code < 2^DAC_BITS - 1``. A result of 0 or
of all ones means the detector never inverted in that search. Searches run in
the order setting 0 with S = 0, setting 0 with S = 1, setting 1 with S = 0,
and so on. The first found search ends the search: the remaining steps idle
with β, S and SM holding the found code, its sign and its setting's SM
pattern, and no further decisions are taken. At full code (result all ones)
the search is not found and the next search starts, so an offset at the full
code of setting m is found in setting m + 1.

The SM pattern of setting m is ``SM_TABLE[m]`` = {SM3, SM2, SM1}, default
setting m drives SM1 = m[0], SM2 = m[1], SM3 = 0.

5.2 Decision filter
-------------------

The decision is the majority of 1, 3 or 5 synchronized comparator samples
(CTRL.FILTER, default 1 sample), taken as in section 4.2.

5.3 Outcomes
------------

The outcome is decided at the disconnect from the slot's searches and
decisions. The first matching row wins:

==== =============== ========================================= ======= =================
rank status          condition                                 error   β, S, setting
==== =============== ========================================= ======= =================
1    BELOW_FLOOR (1) a search found, its setting is 0 and      no      of the found
                     ``β < FLOOR_CODE``                                search
2    OK (0)          a search found                            no      of the found
                                                                       search
3    BELOW_FLOOR (1) every search ended at code 0: the         no      0, 0, 0
                     offset is under one LSB of either sign
4    STUCK_HIGH (3)  every decision of the slot was 1          yes     of the last
                                                                       search
5    STUCK_LOW (4)   every decision of the slot was 0          yes     of the last
                                                                       search
6    NO_SOLUTION (2) otherwise (nothing found, the comparator  yes     of the last
                     changed)                                          search
==== =============== ========================================= ======= =================

"Of the last search" is the result code of the last search (setting
SM_SETTINGS-1, S = 1), S = 1 and setting SM_SETTINGS-1.

The detector cannot tell a comparator stuck at one level from an offset at or
beyond the full code of every setting with one sign: both give the same
decision every step. Such an offset is reported as STUCK_HIGH (positive) or
STUCK_LOW (negative). A found search always has decisions of both values, so
ranks 4 and 5 only apply when nothing was found.

Every outcome, errors included, leaves at C_PUSH_OFS; the slot length never
changes.

5.4 Plant convention (for the model and the analog team)
---------------------------------------------------------

The reference documents give a range of 200 µV to 70 mV with an accuracy of
about 100 µV (section IV.A). The engine assumes this detector behaviour; the
C plant model implements it:

* LSB = 10 µV at the detector input in setting 0.
* SM1 and SM2 select the input attenuation, gain ``g = 2^-(SM1 + 2·SM2)``:
  the four default settings see the offset at 1, 1/2, 1/4 and 1/8, so their
  full scales are 10.23, 20.46, 40.92 and 81.84 mV and offsets from 0.21 to
  70 mV of both signs are found in every one of the four settings by some
  offset. SM3 inverts the seen offset (chopper polarity).
* ``V_eff = (-1)^SM3 · g · V_os``. V_os is the channel's offset without its
  trim: ``trim_o`` does not act on the detector's input. Residual in LSB
  ``r = V_eff / 10 µV - σ·β + n`` with Gaussian noise n of standard deviation
  σ_n LSB, drawn independently for every sampled cycle; ``comp = (r > 0)``.
* Without noise, a positive offset x = V_eff / LSB gives code
  ``ceil(x) - 1`` (clipped at full code) with S = 0; a negative one gives
  ``floor(-x)`` with S = 1.
* Floor: FLOOR_CODE resets to 200 µV in setting-0 codes (20 at the
  defaults). An offset at or under 200 µV positive (code <= 19 at the
  defaults) reports BELOW_FLOOR.
* The model's fault modes: comparator stuck high, stuck low, and a chopper
  fault in which SM2 = 1 inverts the seen offset; with ``|V_os| = 90 mV`` the
  chopper fault has no solution in any setting and the comparator changes
  between settings, giving NO_SOLUTION.

The search is exact for the plant without noise: β, S and setting match the
model bit for bit.

6. Delay readout
================

6.1 Contract for the mixed-signal team
--------------------------------------

* ``dm_en_o[k]`` is high from c = 0 to c = 1312 of slot k when the channel's
  delay measurement is enabled, and low otherwise.
* The instrument counts ten SAR decisions (to '1010') and raises
  ``dm_finish_i[k]``; the 8-tap delay line (58 ps per tap, up to 464 ps,
  section IV.B) is captured at the negative edge of the delay pulse.
* ``dm_code_i[k]`` is held stable from the rise of ``dm_finish_i[k]`` until
  ``dm_en_o[k]`` falls; ``dm_finish_i[k]`` returns low within one cycle of
  ``dm_en_o[k]`` falling.
* ``dm_code_i`` is not synchronized bit by bit: the engine captures the
  selected channel's code into one register one edge after the synchronized
  finish is first seen, at least two cycles after the pin rose.

6.2 Timing
----------

Each ``dm_finish_i[k]`` has its own synchronizer (synchronize first, select
after). The synchronized finish "seen at edge c" is the pin value at edge
c - 2. For an enabled slot:

* Early check, edge c = 2: if finish is seen high (the pin was high at the
  edge at which the enable rose), the outcome is EARLY_FINISH; nothing is
  captured.
* Otherwise the first edge c in ``3 .. T`` at which finish is seen high,
  ``T = min(DM_TIMEOUT, DM_TIMEOUT_MAX)``, triggers the capture of
  ``dm_code_i[k]`` at edge c + 1.
* No finish seen by edge T: INCOMPLETE, taps 0.

6.3 Decode
----------

Bit i of the code set means the delay pulse reached tap i. With n the
number of taps (TDC_TAPS = 8):

=================================== ============== ========================
captured code                       status         taps reported
=================================== ============== ========================
``2^n - 1`` for n = 0..TDC_TAPS-1   OK (0)         n
all ones                            OVERRANGE (1)  TDC_TAPS
any other pattern                   BUBBLE (2)     number of ones
(no finish)                         INCOMPLETE (3) 0
(finish high at enable)             EARLY_FINISH   0
                                    (4)
=================================== ============== ========================

Of the 256 codes, 8 are OK, 1 is OVERRANGE and 247 are BUBBLE. BUBBLE,
INCOMPLETE and EARLY_FINISH are errors; OVERRANGE is a saturated measurement,
not an error.

7. Recalibration and spare request
==================================

At edge C_PUSH_OFS of slot k, when the channel's offset measurement and its
recalibration (RECAL_EN bit k) are enabled and the outcome is OK or
BELOW_FLOOR, the trim becomes ``trim_o[k] = {S, mag}`` with

* ``mag = β`` when the outcome's setting is 0;
* ``mag = 2^DAC_BITS - 1`` otherwise: the trim spans the instrument's setting-0
  range, and an offset found in a coarser setting is beyond it.

On an error outcome, or with recalibration or the offset measurement disabled,
the trim holds. When a trim update gives ``mag >= TRIM_LIMIT``, ``spare_req_o[k]``
rises at the same edge (the reference documents' second stage: replacement of
an aged IP by a spare) and stays high until the host writes 1 to SPARE bit k;
a set and a clear at the same edge leave it set. Each rise sets STATUS.SPARE.

The host can preload a trim (to restore saved calibration after reset) by
writing TRIM[k]; the value is applied at the next shadow transfer (section 9.2).
A preload never raises a spare request. Trims reset to 0.

8. Records and flow control
===========================

8.1 Record layout
-----------------

One 64-bit beat per measurement. Unused bits are zero.

======= ============ =========================================================
bits    field        meaning
======= ============ =========================================================
63:48   frame        frame number (4.4)
47:44   channel      channel k
43      kind         0 offset, 1 delay
42:40   status       offset (5.3) or delay (6.3) status code by kind
39      drop         one or more records were dropped since the last record
                     that was stored
38      free_run     the frame was started by the free-run deadline
37:36   setting      SM setting of the result (offset), 0 for delay
35      sign         S (offset), 0 for delay
34:32   reserved     0
31:20   beta         β in bits [20+DAC_BITS-1:20] (offset), 0 for delay
19:16   taps         decoded taps (delay), 0 for offset
15:0    reserved     0
======= ============ =========================================================

The offset record of slot k is pushed at C_PUSH_OFS when ``CH_EN`` offset
bit k is set; the delay record at C_PUSH_DLY when delay bit k is set.

8.2 FIFO and drops
------------------

The result FIFO holds up to FIFO_DEPTH (32, one frame) records, counting the
one presented on the bus. A record pushed at edge e is dropped if the FIFO
held FIFO_DEPTH records just before edge e; an acceptance by the sink at the
same edge does not make room. A dropped record

* increments DROP_CNT (16 bits, saturating at 0xFFFF);
* sets STATUS.DROP;
* sets a pending drop flag, carried (bit 39) by the next record that is
  stored, which clears it. Any number of consecutive drops give one flagged
  record.

The schedule never waits for the sink.

8.3 Avalon-ST source
--------------------

``aso_valid_o`` and ``aso_data_o`` hold until accepted (``aso_valid_o`` and
``aso_ready_i`` both high at an edge). The FIFO is first-word-fall-through:

* a record stored at edge e into a FIFO whose bus slot is empty or is
  accepted at edge e + 1 is on the bus (valid high) from edge e + 1;
* the next stored record follows at the edge at which the previous one is
  accepted.

Exact occupancy model, for an edge e with ``pop = valid && ready`` (values
just before e), ``push`` the schedule's push strobe, ``count`` the records
held and ``head`` whether a record is on the bus, all just before e::

    drop      = push && (count == FIFO_DEPTH)
    stored    = push && !drop
    count'    = count - pop + stored
    waiting   = count - head          (records in storage behind the bus)
    head'     = (head && !pop) || (waiting > 0)
    waiting'  = waiting + stored - (head' && !(head && !pop))

(The record stored at edge e is never put on the bus at edge e itself.) With
the sink always ready a record is on the bus one cycle after its push: the
offset record of a slot from c = 1317, its delay record from c = 1318.

9. Configuration and status
===========================

9.1 Avalon-MM
-------------

32-bit data, word address (6 bits), ``byteenable`` honoured on writes (each
lane written only when its bit is set; a write-one-to-clear register clears
only bits in enabled lanes). Reads have a fixed latency of one cycle: a read
sampled at edge e gives ``avs_readdatavalid_o`` high and ``avs_readdata_o``
from edge e to e + 1, with the register values as they were just before e.
``avs_waitrequest_o`` is always low. Unmapped reads return zero; unmapped
writes and writes to read-only fields are ignored. ``avs_readdata_o`` is zero
when ``avs_readdatavalid_o`` is low. A read and a write in the same cycle is a
protocol error (asserted in simulation). No read has a side effect.
Transfers are taken from the third edge after ``rst_ni`` rises (section 10).

9.2 Shadow transfer
-------------------

Registers marked S (shadowed) are written into a shadow bank and read back
from it. The active bank, which the engine uses, is loaded from the shadow
bank in one cycle:

* at every frame-start edge (t = 3, or later as in 4.3), and
* at every edge while STOPPED, the edge that leaves STOPPED included,

unless CTRL.HOLD is 1, which defers every transfer (including pending trim
preloads) until a transfer edge with HOLD = 0. A write sampled at a transfer
edge lands in the shadow bank at that edge and reaches the active bank at the
next transfer: a write sampled before the frame-start edge (at t <= 2 when
the start is not deferred) acts in the frame starting now, one at or after it
in the next.

9.3 Register map
----------------

Access: RO read-only; RW read-write, acts at once; S shadowed read-write;
W1C write one to clear; WC any write clears, whatever byteenable. In the bits column N is NUM_CH
and D is DAC_BITS; the reset column gives the value at the defaults, with the
formulas of the scaled values below the table.

==== ============ ======== ====== ============== ===============================
addr name         bits     access reset          meaning
==== ============ ======== ====== ============== ===============================
0x00 ID           31:16    RO     0x4F58         block identifier
                  15:8     RO     1              major version
                  7:0      RO     1              minor version
0x01 PARAM0       7:0      RO     16             NUM_CH
                  15:8     RO     10             DAC_BITS
                  23:16    RO     16             SETTLE_CYC
                  31:24    RO     4              SM_SETTINGS
0x02 PARAM1       7:0      RO     8              TDC_TAPS
                  15:8     RO     32             FIFO_DEPTH
                  31:16    RO     256            SYNC_OFS
0x03 PARAM2       15:0     RO     1344           SLOT_CYC
                  31:16    RO     0              reads 0
0x04 CTRL         0        RW     1              ENABLE
                  1        RW     0              HOLD: defer shadow transfers
                  5:4      S      0              FILTER: 0/1/2 = 1/3/5
                                                 samples, 3 as 2
0x05 FRAME_PERIOD 23:0     S      25000          free-run period in cycles,
                                                 clamped to >= FRAME_SPACING
0x06 CH_EN        N-1:0    S      0xFFFF         offset measurement per channel
                  15+N:16  S      0xFFFF         delay measurement per channel
0x07 RECAL_EN     N-1:0    S      0              recalibration per channel
0x08 TRIM_LIMIT   D-1:0    S      1000           spare request threshold
0x09 DM_TIMEOUT   12:0     S      1310           finish timeout (slot cycle),
                                                 clamped to <= DM_TIMEOUT_MAX
0x0A FLOOR_CODE   D-1:0    S      20             offset floor code
0x0B SM_TABLE     4m+2:4m  S      0x3210         {SM3,SM2,SM1} of setting
                                                 m < SM_SETTINGS; other bits
                                                 read 0
0x0C STATUS       0        W1C    0              SYNC_EARLY
                  1        W1C    0              SYNC_MISSING
                  2        W1C    0              DROP
                  3        W1C    0              ERROR: a record with an
                                                 error status was built
                  4        W1C    0              SPARE: a spare request rose
0x0D IRQ_EN       4:0      RW     0              interrupt enable per STATUS
                                                 bit
0x0E LIVE         0        RO     0              RUNNING (frame busy)
                  1        RO     0              FREE_RUN
                  2        RO     0              STOPPED
0x0F FRAME_NUM    15:0     RO     0              current frame number
0x10 DROP_CNT     15:0     WC     0              dropped records, saturating
0x11 SPARE        N-1:0    W1C    0              spare_req_o
0x12 PARAM3       23:0     RO     21504          FRAME_CYC
                  31:24    RO     0              reads 0
0x20 TRIM[k]      D:0      RW*    0              read: trim_o[k] {S at bit D,
+k                                               β D-1:0}; write: preload
                                                 value
                  31       RO     0              preload pending
==== ============ ======== ====== ============== ===============================

Reset values that scale with the configuration:

============== ======================================= ==========================
field          reset value                             at DAC_BITS 4 / 6 / 10 / 12
============== ======================================= ==========================
CH_EN          one bit per channel in each half        (0xFFFF at NUM_CH = 16)
TRIM_LIMIT     floor(1000 x 2^DAC_BITS / 1024)         15 / 62 / 1000 / 4000
FLOOR_CODE     max(1, floor(20 x 2^DAC_BITS / 1024))   1 / 1 / 20 / 80
DM_TIMEOUT     DM_TIMEOUT_MAX = C_DISCONNECT - 2       (1310 at the defaults)
SM_TABLE       entries m < SM_SETTINGS of 0x3210       (0x3210 at SM_SETTINGS 4)
============== ======================================= ==========================

Unlisted addresses and bits read zero. TRIM[k] exists for k < NUM_CH. A
preload write (lanes 0 or 1 enabled) updates the enabled lanes of the preload
value and sets pending; the next transfer loads it into ``trim_o[k]`` and
clears pending. A status event and a W1C clear of the same bit at the same
edge leave it set; an event and a WC of DROP_CNT at the same edge give 1.

``irq_o`` is the OR of (STATUS & IRQ_EN) as held just before the edge, so it
rises one cycle after the status bit that causes it and falls one cycle after
the clear.

Event edges. Each sticky bit is set at the edge of its event, and a read
sampled at that edge still returns the old value:

============== ===============================================================
bit            edge at which it is set
============== ===============================================================
SYNC_EARLY     t_s + 2 for a sync sampled at t_s < FRAME_SPACING (when
               frame_sched acts on it)
SYNC_MISSING   the edge t = 3 of a free-running frame
DROP           the push edge of the dropped record (DROP_CNT counts there)
ERROR          the push edge of a record with an error status, stored or
               dropped
SPARE          the trim update edge (C_PUSH_OFS) at which a request rises
============== ===============================================================

LIVE and FRAME_NUM read the state as held just before the read edge:
RUNNING rises at the frame-start edge and falls at t = FRAME_BUSY + 2
(it stays high into a frame that starts before then); FREE_RUN and
FRAME_NUM change at the frame-start edge; STOPPED rises at the
first edge at which frame_sched samples ENABLE = 0 while not busy (or at the
end of the busy window with ENABLE = 0) and falls at the first edge at which it
samples ENABLE = 1. A W1C write to SPARE clears ``spare_req_o`` at the write
edge; a WC write to DROP_CNT clears it at the write edge.

10. Reset
=========

``rst_ni`` asserts asynchronously: every control flop goes to its reset value
at once and the outputs are safe (``sw_o``, ``dm_en_o``, ``dac_beta_o``,
``dac_sign_o``, ``sm_o``, ``aso_valid_o``, ``aso_data_o``,
``avs_readdatavalid_o``, ``avs_readdata_o``, ``trim_o``, ``spare_req_o``,
``slot_strobe_o``, ``irq_o`` all 0). The release passes ``oxbow_rst_sync`` (two flops): the internal reset
releases just after the second rising edge after ``rst_ni`` rises, so the
third edge is the first at which the engine's flops can change. After release the registers hold their reset values (ENABLE = 1), the
FIFO is empty, the frame number is 0 and ``frame_sched`` waits for a sync or
the free-run deadline (4.3). A reset in the middle of a search abandons the
slot: no record of it is sent.

The FIFO storage array is datapath and has no reset; nothing reads it before it
is written.

The Avalon-MM master and the Avalon-ST sink are reset with ``rst_ni`` (each
Avalon interface has one associated reset, Avalon Interface Specifications,
section 2.8): ``avs_*`` and ``aso_ready_i`` are used unregistered by several
flops, and a register could not make a transfer torn by the master's or the
sink's own reset whole. oxbow_ijtag's bus master shares ``rst_ni`` with this
block (oxbow_ijtag specification, section 3.1). The engine's other outputs
(``spare_req_o``, the macro drive) may go to blocks with a reset of their own;
a receiver registers them once before use (oxbow_spare specification,
section 4).

11. Assertions and formal properties
====================================

Every module includes ``oxbow_assert.svh`` and carries concurrent assertions
(off under SYNTHESIS) on its own invariants and handshakes, written for any
legal configuration:

================ =============================================================
unit             assertions
================ =============================================================
frame_sched      timebase fields in range (slot_idx < NUM_CH, slot_cyc <
                 SLOT_CYC, step_idx < STEPS, step_cyc < STEP_CYC, step_set <
                 SM_SETTINGS, step_bit < DAC_BITS); step_set, step_sign and
                 step_bit agree with step_idx, and every step field is zero
                 outside the search phase; slot_cyc advances by one per edge
                 in a slot and wraps at SLOT_CYC; connect exactly at c = 0;
                 the last step starts STEP_CYC before the disconnect; a frame
                 starts outside any slot or in the last slot at c >=
                 C_SLOT_DONE; slot 0 loads outside a slot or at the last
                 slot's last cycle; a pending start fires before the next
                 slot 0 and before the next commit; at most one of
                 BUSY/STOPPED; FREE_RUN
                 changes only at a frame start; outputs known
afe_switch       sw_o and dm_en_o one-hot or zero; they rise only at a connect
                 edge and fall only at a disconnect edge, after which all are
                 open; the slot strobe follows each connect; outputs known
offset_search    β, S, SM zero outside the search phase; the trial bit is
                 one-hot, set in the trial code, with no bit below it set;
                 sample count in range; result status legal; outputs known
delay_readout    a capture lands after the early check and by
                 DM_TIMEOUT_MAX + 1; the outcome is decided at the result
                 update; result status legal, taps <= TDC_TAPS; state and
                 result known
trim_bank        trims, spare requests and the spare event known
result_path      FIFO count <= FIFO_DEPTH, pointers agree with the count,
                 never pops when empty; valid and data stable while valid and
                 not ready; drop only when full; one push per edge
csr              readdatavalid exactly one cycle after a read; read data zero
                 when not valid; waitrequest low; no read and write together;
                 the active bank holds while HOLD is set; mask and code bits
                 above the configuration zero in the active bank
================ =============================================================

Checks that need a reference model or a history of past edges are not in the
RTL: they are checker modules of the bench (``tests/oxbow_monitor/checkers/``),
bound to the unit instances and connected to their ports and parameters
only. They check frame start, BUSY, STOPPED, FREE_RUN, SYNC_EARLY and
SYNC_MISSING against a reference model of 4.3, the slot spacing and count per
frame, the switch and monitor-enable channel at each connect and
break-before-make, the push and trim-update strobe positions, each delay
result against a port-level model of section 6 and its stability, and that a
spare request and a trim change only for their causes and to their values.

Formal (SymbiYosys, immediate assertions through read_slang; ``make
formal``), each property also as concurrent SVA run in simulation (in the
bench checkers):

* constant slot length: consecutive connect strobes within a frame are exactly
  SLOT_CYC edges apart, and a slot's disconnect is exactly C_DISCONNECT edges
  after its connect;
* no two channels connected: ``sw_o`` has at most one bit set at every edge,
  and a switch closes only after every switch has been open for
  SLOT_CYC - C_DISCONNECT = 32 edges;
* result FIFO: the count never exceeds FIFO_DEPTH, no pop when empty, a drop
  only when full;
* Avalon-ST: valid and data held until accepted.

The proofs are unbounded (k-induction; the FIFO and Avalon-ST properties also
by abc pdr) at the default and at the small configuration of section 12,
with free inputs and a reset only in the first step. Reachability covers at
the small configuration show they are not vacuous: slot 0's connect after a
sync, the last slot's disconnect, a free-running frame start and a FIFO
drop. The deep covers follow one fixed input path (ENABLE set, a sync at the
start, no reset), since a free-input search does not reach that depth.

12. Test plan
=============

Unit tests (``tests/oxbow_monitor/unit/``), one testbench per unit, each written from this
specification by someone other than the unit's designer. Top-level tests
(``tests/oxbow_monitor/top/``) run ``oxbow_monitor`` against the C model over DPI-C
(``tests/oxbow_monitor/model/``), which gives both the plant and the expected records, trims
and spare requests; no expected value is read from the design. Seeds are named
in ``tests/cases/oxbow_monitor/``. All top tests also run from random initial state
(``+verilator+rand+reset+2``) with assertions on. A cycle watchdog ends any
test that stops making progress, as a failure.

===================== =========================================== =====================================
test                  stimulus                                    pass criterion
===================== =========================================== =====================================
search_exact          >= 2,000 searches, offsets 0.21 to 70 mV,   every record's β, S, setting and
                      both signs, every setting hit, no noise      status equal to the model
search_noise          10,000 searches, σ_n = 0.5 LSB, 5-sample    >= 99 % within one code of the
                      filter                                      noise-free result; misses printed
timing_soak           20,000 slots, random Avalon-MM traffic,     every slot strobe and switch close
                      random ST backpressure, early (up to        at exactly SYNC_OFS + k x 1,344 from
                      FRAME_SPACING - 1) and missing syncs,       its reference edge; largest
                      syncs in [FRAME_SPACING, FRAME_BUSY)        variation printed, must be 0
sync_spacing          syncs P = 21,504 .. 21,759 apart and        every sync starts a frame at its
                      free-run periods P in that range, a         reference, no SYNC_EARLY, records
                      register written between close frames,      with their own frame's number and
                      a sync at FRAME_SPACING - 1                 flag; free-running frames every P
                                                                  cycles; the write acts in the frame
                                                                  4.3 gives
shadow                writes before and at the transfer edge,     new values act at the specified
                      HOLD                                        frame only
results_throttled     throttled sink forcing drops                records equal the model in order,
                                                                  drop flag after every drop,
                                                                  DROP_CNT right
csr                   reset values, unmapped, byteenable, W1C,    read data equal to this section's
                      interrupt                                   table and rules
corner_search         offset under the floor, at full code of     statuses of 5.3, slot length
                      setting 0 and of the last setting, no       unchanged
                      solution, comparator stuck high and low
reset_mid_search      reset in the middle of a search             outputs safe during reset, numbering
                                                                  restarts, records equal the model
delay_codes           all 2^TDC_TAPS codes (at 15 taps: 2,048     status and taps equal the model
                      random codes of the named seed plus zero,
                      all ones and every thermometer code),
                      timeout, early finish
recal_drift           offset drift walks the trim to TRIM_LIMIT   trims equal the model every frame;
                                                                  spare_req_o rises in the frame the
                                                                  model predicts
fifo_pop_drop         a push into a full FIFO at the edge the     the push is dropped (8.2), the next
                      sink accepts the head                       stored record is flagged, DROP_CNT
                                                                  right; outputs equal the model
filter_settings       FILTER 0, 1, 2 and 3 under comparator       every output equal to the model at
                      noise of 1 LSB                              every edge
ctrl_lane0_off        CTRL written with byte lane 0 off, then     ENABLE, HOLD and FILTER unchanged by
                      lane 0 only, no lane, lanes 1-3 only        writes without lane 0; every output
                                                                  equal to the model
trim_pending_transfer TRIM[k] written at a transfer edge while    the transfer loads the pending value;
                      TRIM[k] is pending, at t = 2, by lanes      the new one loads at the next
                                                                  transfer (9.2)
reset_bank_free_run   no sync after reset: two free-running       the active bank's reset values act:
                      frames                                      period, CH_EN, RECAL_EN, DM_TIMEOUT,
                                                                  FLOOR_CODE, SM_TABLE, FILTER,
                                                                  TRIM_LIMIT
===================== =========================================== =====================================

The top tests run at the default parameters. search_exact, timing_soak
(shortened), delay_codes, corner_search, results_throttled and
reset_mid_search also run at two other configurations of
``tests/cases/oxbow_monitor/configs.list``: small (NUM_CH = 3, DAC_BITS = 6,
SETTLE_CYC = 20, SM_SETTINGS = 2, TDC_TAPS = 4, SYNC_OFS = 40, FIFO_DEPTH = 4)
and max (16, 12, 64, 4, 15, 4095, 64). The plant's LSB is
10.24 mV / 2^DAC_BITS. Lint and elaboration cover the same three
configurations.

A noise-search result is within one code when, with ``v = (-1)^S · β · 2^m``
in setting-0 codes, ``|v_noisy - v_exact| <= 2^max(m_noisy, m_exact)``.

Cover points: every offset status; found in each setting and both signs;
every delay status; each filter setting; sync early, sync missing, sync at
the deadline edge, a sync in the previous frame's tail, a sync early at
t = FRAME_SPACING - 1, a deferred frame start; FIFO full, drop, flagged record; HOLD deferring a
transfer; a write at the transfer edge; spare request rise and clear; reset
during a search.

13. Releases
============

13.1 Release 1.1
----------------

Release 1.1 (ID ``0x4F58_0101``) repairs release 1.0: frames are spaced by
FRAME_SPACING (the 21,504-cycle FRAME_CYC at the defaults) instead of
FRAME_BUSY, for a sync and for the free-run clamp, and a frame that starts in
the previous frame's last slot defers its frame-start edge to that slot's
C_SLOT_DONE (4.3). No feature was added. The targets are those of 13.2; the
figures of 1.1 are in the repository's README, each with the make target
that measured it, and these were rerun on the 1.1 RTL: ``make test`` (with
the new sync_spacing test: every sync 21,504 to 21,759 cycles apart starts a
frame, free-running frames exactly every P cycles), ``make coverage`` (100 %
of 122 line and 110 branch points, 37 test-plan points), ``make formal`` (15
tasks, the schedule proofs with frames spaced by FRAME_SPACING), ``make
formal-faults`` (15 of 15), ``make mutants`` (29 killed, 1 waived),
``make pnr`` (0 DRC; setup +9.771 / +12.196 ns, hold +0.295 / +0.064 ns
slow / fast, port paths included with minimum port delays) and ``make
gl-test`` (passed on the synthesized and the routed netlist).

13.2 Release 1.0
----------------

Release 1.0 (ID ``0x4F58_0100``) had every feature of this specification. Its
figures, measured on
the repository's tests with the seeds of ``tests/cases/oxbow_monitor/``, each
with the make target that measured it (targets are the requirements'):

====================== ======================== ==========================================
requirement            target                   measured (make target)
====================== ======================== ==========================================
offset search exact    every record equal to    ``make test`` search_exact: 2,080
                       the model                searches, 0 errors; also 0 at the small,
                                                max, min and odd configurations
search with noise      >= 99 % of 10,000 within ``make test`` search_noise: 10,015 of
(0.5 LSB, 5 samples)   one code                 10,016 (0.9999), the miss printed
slot timing            0 cycles of variation    ``make test`` timing_soak: 20,033
                       over 20,000 slots        strobes, largest variation 0
delay codes            all 256 codes            ``make test`` delay_codes: 256 of 256
recalibration          spare_req_o in the       ``make test`` recal_drift: frames 18
                       predicted frame          and 22, as predicted
throttled results      in order, drop flag      ``make test`` results_throttled: 102
                       after every drop         drops, 0 mismatches
coverage               90 % lines and branches  ``make coverage``: 100 % lines (120),
                                                100 % branches (110), 33 cover points
formal                 slot length, one         ``make formal``: 13 tasks pass at the
                       channel connected        default and small configurations
mutants                30 faults caught         ``make mutants``: 29 killed, 1 waived
                                                (equivalent, not proved), 0 survived
layout                 routed, no DRC, no       ``make pnr``: 0 unrouted, 0 DRC;
                       negative slack, both     setup +10.603 / +12.576 ns, hold
                       corners                  +0.332 / +0.073 ns (slow / fast)
gate level             one top test, reset      ``make gl-test``: reset from X and three
                       from X                   top tests pass on the synthesized and
                                                the routed netlist
====================== ======================== ==========================================

The known issues of the release are listed in the repository's README.
