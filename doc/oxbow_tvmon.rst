=====================================
oxbow-tvmon block specification
=====================================

:Block: ``oxbow_tvmon``
:Clocks: ``clk_i`` 50 MHz (20 ns); ``ts_clk_i[NUM_TS]`` and ``vs_clk_i``,
         ring oscillators up to 200 MHz (5 ns); IHP SG13G2
:Version: 0.1, not released (ID register ``0x4F54_0001``)

.. contents::
   :depth: 2

1. Overview
===========

oxbow-tvmon is the temperature and supply monitor sampler of the oxbow family,
a companion of oxbow-monitor that is usable alone. "Applying IJTAG-Compatible
Embedded Instruments for Lifetime Enhancement of Analog Front-Ends of
Cyber-Physical Systems", section IV, names temperature (T) and supply-voltage
(V) embedded instruments as the major health monitors of every IP, since local
heat and voltage stress accelerate ageing, and notes that supply monitors can
be shared. This block runs them: it counts ring oscillators in a gate of exact
length, converts the counts into calibrated values, filters them, watches
limits with hysteresis and debounce, drives two hardware alarm levels, streams
every sample and keeps a triggered black-box log in an SRAM.

The raw instruments (supplied macros): ``NUM_TS`` temperature sensors, each a
ring oscillator with an enable whose frequency follows the local temperature;
one supply ring oscillator shared over ``NUM_VS`` supply sense points through
an analog multiplexer with a select and an enable.

::

  ts_clk_i[k] --> +-----------+ Gray  +---------+ counts +---------+
  vs_clk_i    --> | ro_count  |------>| sampler |------->| convert |  A+Bn+Cn^2
  (own domains)   | x NUM_TS+1|  16b  | 2-flop, |        | 1 shared|  (one
                  | presc,Gray|       | gate    |        | multiply|  multiplier)
                  +-----^-----+       +----^----+        +----+----+
                        | en, presc        | open, close      | value
        sync_i  +-------+------+           |             +----v----+
       -------->| sched        |-----------+             | filter  | EMA, min,
                | period, RR,  |--> vmux_sel_o,          | fault   | max, fault
                | gap, settle  |    vmux_en_o            +----+----+
                +-------^------+                              |
                        | active bank, start            +-----v----+
  Avalon-MM <-->+-------+------+   live, min/max,       | limits   |--> temp_crit_o
  irq_o    <----| csr          |<-- alarm states -------| hyst,    |--> supply_fault_o
                | shadow/active|<-- events -------------| debounce |
                +---^-------^--+                        +--+----+--+
                    | RAM   | drops                record|    |record
                    | read  |                     +------v+  +v-------+
                    |       +---------------------| stream|  | log    |--> oxbow_ram_1p
                    +-------------------------------------+--| trigger|    LOG_DEPTH x 64
                                                  +---+---+  +--------+
                                                      v Avalon-ST

=================== ===========================================================
unit                role
=================== ===========================================================
oxbow_tvmon_pkg     limits, derived constants, structs, register map, functions
ro_count            one per oscillator, in its domain: reset synchronizer,
                    enable synchronizer, prescaler (clock enable), 16-bit Gray
                    counter (section 6)
sampler             clk_i: two-flop synchronizers of every Gray bit and of the
                    domain resets, open and close samples, count (section 7)
sched               start (period or sync), supply round-robin, multiplexer
                    break-before-make and settle, gate window (section 8)
convert             calibration of every channel on one shared two-stage
                    multiplier (section 9)
filter              moving average, minimum, maximum, SENSOR_FAULT, live values
                    (section 10)
limits              per channel threshold state machines, events, alarm
                    outputs, the record (section 11)
log                 ring buffer in the single-port RAM, trigger, freeze, bus
                    read arbitration (section 12)
stream              Avalon-ST FIFO of records, drops (section 13)
csr                 Avalon-MM slave, register map, shadow and active banks,
                    commands, sticky events, irq (section 14)
oxbow_sync_cell     two-flop synchronizer (wrapper, ``rtl/common``)
oxbow_rst_sync      reset synchronizer (wrapper, ``rtl/common``)
oxbow_ram_1p        log storage (wrapper; SRAM macro at 1,024 x 64)
oxbow_ram_1r1w      stream FIFO storage (wrapper, flops)
oxbow_avmm_slave    Avalon-MM front end (wrapper, ``USE_WAIT = 1``)
=================== ===========================================================

2. Parameters and derived constants
===================================

Parameters of the top ``oxbow_tvmon``, passed to every unit; the package types
are sized to the maxima. The top stops elaboration on a value out of range.

=========== ======= =========================== ==============================
parameter   default legal range                 meaning
=========== ======= =========================== ==============================
NUM_TS      4       1..8                        temperature sensors
NUM_VS      4       1..8                        supply sense points
LOG_DEPTH   1024    power of two, 64..2048      log entries (64 bits each)
=========== ======= =========================== ==============================

=============== ================================ ==============================
constant        definition                       value (defaults)
=============== ================================ ==============================
NUM_OSC         NUM_TS + 1 (oscillator NUM_TS is 5
                the supply oscillator)
CNT_W           Gray counter and count width     16
CH_W            record channel field             4 (TS k = k, VS p = 8 + p)
VS_SEL_W        max(1, clog2(NUM_VS))            2
LOG_AW          clog2(LOG_DEPTH)                 10
CONV_CYC        cycles per channel in convert    6
TAIL_CYC        14 + CONV_CYC x NUM_TS           38
STREAM_DEPTH    stream FIFO entries              16
AVMM_ADDR_W     bus word address width           12
GATE_MIN        smallest gate                    16
GAP_MIN         smallest VMUX_GAP                2
=============== ================================ ==============================

3. Ports
========

Every output is driven by a flop of the clock named, except ``st_data_o``
(FIFO storage flops through the read multiplexer of the registered read
pointer) and the readdata path of the front end. Reset values hold while
``rst_ni`` is low, except that ``avs_waitrequest_o`` is then high for a
presented log window read.

===================== ===== ============ ========== ====== =====================
port                  dir   width        domain     reset  meaning
===================== ===== ============ ========== ====== =====================
clk_i                 in    1                              50 MHz clock
rst_ni                in    1            async             reset of everything,
                                                           low
ts_clk_i              in    NUM_TS       own               temperature
                                                           oscillators
ts_rst_ni             in    NUM_TS       async             reset of one sensor's
                                                           domain, low (macro
                                                           power-good; tie high
                                                           if none)
vs_clk_i              in    1            own               supply oscillator
vs_rst_ni             in    1            async             reset of its domain
sync_i                in    1            async             sample sync (sync
                                                           mode), high for >= 2
                                                           cycles
ts_en_o               out   NUM_TS       clk_i      0      sensor enables
vs_en_o               out   1            clk_i      0      supply oscillator
                                                           enable
vmux_sel_o            out   VS_SEL_W     clk_i      0      supply point select
vmux_en_o             out   1            clk_i      0      multiplexer enable
avs_address_i         in    12           clk_i             word address
avs_read_i            in    1            clk_i             read
avs_write_i           in    1            clk_i             write
avs_writedata_i       in    32           clk_i             write data
avs_byteenable_i      in    4            clk_i             byte lanes
avs_readdata_o        out   32           clk_i      0      read data, one cycle
                                                           after acceptance
avs_readdatavalid_o   out   1            clk_i      0      read data valid
avs_waitrequest_o     out   1            clk_i      0      a log read waits for
                                                           the RAM (12.3)
irq_o                 out   1            clk_i      0      level interrupt
st_data_o             out   64           clk_i      0      record (section 13)
st_valid_o            out   1            clk_i      0      record valid
st_ready_i            in    1            clk_i             sink ready
temp_crit_o           out   1            clk_i      0      thermal shutdown
                                                           level (11.4)
supply_fault_o        out   1            clk_i      0      power manager level
===================== ===== ============ ========== ====== =====================

``avs_waitrequest_o`` is combinational from the presented access (a log window
read) and flops, as Avalon-MM allows.

4. Clocking, reset and crossings
================================

Time is counted in rising edges of ``clk_i``. "X changes at edge n" means its
flop takes the new value at edge n; a monitor sampling just before each edge
sees it first at edge n + 1. A pulse "high from edge n" is high between edges
n and n + 1.

4.1 Resets
----------

=================== ================================= =========================
domain              reset source                      synchronizer
=================== ================================= =========================
clk_i               ``rst_ni``                        oxbow_rst_sync in the top
ts_clk_i[k]         ``rst_ni && ts_rst_ni[k]``        oxbow_rst_sync in
                                                      ro_count k
vs_clk_i            ``rst_ni && vs_rst_ni``           oxbow_rst_sync in the
                                                      supply ro_count
=================== ================================= =========================

Each asserts asynchronously and releases after two edges of its own clock.
The clk_i internal reset releases just after the second rising edge after
``rst_ni`` rises; the third edge, **E_rst**, is the first at which the block's
clk_i flops can change. A clk_i reset in a window discards the window: every
output takes its reset value at once (asynchronously), the log RAM keeps its
contents but the log state restarts (empty). An oscillator domain held in
reset keeps its Gray counter at 0; it does not count until two edges of its
oscillator after the release. An oscillator stopped during a reset keeps its
domain in reset until it runs again.

4.2 Crossings
-------------

==================== ============ ============ ================================
signal               from         to           synchronizer, reason
==================== ============ ============ ================================
enable (per osc)     clk_i        osc          oxbow_sync_cell in ro_count; a
                                               level, changes only at a start
                                               edge S (8.2)
prescaler (7 bits)   clk_i        osc          none: quasi-static, changes only
                                               at S; the channel's sample that
                                               starts at that S is not used
                                               (8.5), so the word is settled
                                               long before it matters
Gray counter (16)    osc          clk_i        oxbow_sync_cell per bit in the
                                               sampler (4.3)
ts_rst_ni, vs_rst_ni async        clk_i        oxbow_sync_cell per oscillator
                                               in the sampler: voids a window
                                               (7.3)
sync_i               async        clk_i        oxbow_sync_cell in sched
==================== ============ ============ ================================

4.3 Why a Gray word may be synchronized bit by bit
--------------------------------------------------

The counter register ``gray_q`` changes by exactly one bit per increment, and
increments are at least one oscillator period (5 ns) apart. The SDC bounds
every path from ``gray_q`` to the first synchronizer flop at 4 ns, below that
period. Two bit changes of consecutive increments therefore reach the
synchronizer at least 5 - 4 = 1 ns apart (more with a prescaler), so within
the setup-and-hold aperture of a ``clk_i`` edge at most one bit is in flight.
Every other bit is stable, and the one in flight resolves to its old or its
new value: the sampled word is the Gray code of the count just before or just
after that increment, never a mixture of two distant counts. The binary
difference of two such samples is off by at most the increment in flight at
each end, which is the one-count quantization of 7.2. A binary counter would
change several bits per increment and could be sampled as any value.

5. Units and internal interfaces
================================

All clk_i units share the synchronized reset. "reg" marks a flop output,
"comb" logic of flops. Channel index ``ch`` is 0..7 for TS k and 8 + p for
VS point p.

======================= ========= ===== ======================================
signal                  from      kind  meaning
======================= ========= ===== ======================================
gray [NUM_OSC]          ro_count  reg   Gray counters (osc domains)
count [NUM_OSC],        sampler   reg   counts of the last window, high from
count_valid, void                       C + 3 for one cycle (7.2)
start                   sched     comb  the coming edge is a start edge S
open, close             sched     reg   high from O + 1, C + 1 for one cycle
vs_point                sched     reg   the supply point of this sample
win_ts                  sched     reg   timestamp of this sample (O)
active (bank_t)         csr       reg   active bank, loaded at S (14.2)
part_ts, part_vs        csr       reg   channel participates in this sample
                                        (8.5), loaded at S
clr_minmax, clr_filt,   csr       comb  pending commands acting at S
log_arm
crit_clr, sfault_clr,   csr       reg   one-cycle command pulses from the
log_trig                                write edge
conv (conv_t)           convert   reg   converted value of one channel slot,
                                        high from R_j for one cycle
filt (filt_t)           filter    reg   filter output, high from R_j + 1
chan_view [16]          filter    reg   live, average, minimum, maximum,
                                        flags per channel
rec_valid, rec (rec_t)  limits    reg   record, high from R_j + 2
alarm states            limits    reg   per channel WARN, CRIT, LOW / OV, UV
events                  several   reg   event pulses (limits, stream, log,
                                        sched), gathered in csr
log_rd_wait, log rdata  log       comb  bus read arbitration (12.3)
======================= ========= ===== ======================================

The longest clk_i paths: the 26 x 8 partial products of the multiplier (one
stage), the 42-bit sum of the second stage, the 16-channel coefficient
multiplexer in front of convert, the register read multiplexer. In the
oscillator domains: the 16-bit increment and its Gray code, and the 7-bit
prescaler compare.

6. ro_count (one per oscillator, in its own domain)
===================================================

Domain reset: ``oxbow_rst_sync`` on the oscillator clock (4.1). The enable
``en`` (clk_i, from ``ts_en_o[k]`` or ``vs_en_o``) passes an
``oxbow_sync_cell`` clocked by the oscillator. The prescaler setting
``presc`` (PRESC field, divisor P = presc + 1, 1..128) is registered in the
domain at every oscillator edge.

Per oscillator edge, with ``en_s`` the synchronized enable:

* ``tick = en_s && (pcnt_q >= presc_q)`` (the compare is a flag registered
  with ``pcnt_q``);
* ``pcnt_q`` becomes 0 on a tick, ``pcnt_q + 1`` when ``en_s`` and no tick,
  and holds when ``en_s`` is 0, so a tick comes every P counted edges; after
  a change of ``presc`` the first interval is at most the new P (that sample
  is not used, 8.5);
* on a tick ``bin_q`` increments (mod 2^16) and ``gray_q`` takes
  ``(bin_q + 1) ^ ((bin_q + 1) >> 1)``, so ``gray_q`` is always the Gray code
  of ``bin_q``.

Reset: ``pcnt_q``, ``presc_q``, ``bin_q``, ``gray_q`` 0, so the first
counted edge ticks. The increment runs as two bytes with a carry flag registered one tick
ahead (no 16-bit carry chain at 5 ns). There is no derived clock: the
prescaler is a clock enable. With P = 1 every counted edge is a tick. The
Gray counter runs free; only differences are used.

7. sampler (clk_i)
==================

7.1 Timing
----------

Every Gray bit of every oscillator passes an ``oxbow_sync_cell`` at every
edge. The **opening sampling edge O** and the **closing sampling edge
C = O + GATE_CYC** are the ``clk_i`` edges at which the first synchronizer
flops capture the words used (sched, 8.3). ``open`` is high from O + 1, so the
sampler registers ``gray2bin`` of the synchronizer output at O + 2 (the word
captured at O); ``close`` is high from C + 1 and the closing binary word is
registered at C + 2. At C + 3 the count registers take

``count = (bin(C) - bin(O)) mod 2^16`` (or 0 when void)

and ``count_valid`` is high from C + 3 for one cycle. Latency: gate edge O to
opening word registered 2 cycles; gate edge C to count 3 cycles.
``gray2bin``: ``b[15] = g[15]``, ``b[i] = b[i+1] ^ g[i]``.

7.2 The counts the gate allows
------------------------------

Let t_O and t_C be the times of edges O and C (t_C - t_O = GATE_CYC x 20 ns
exactly) and E the number of rising edges of the oscillator at which its
synchronized enable was high that lie strictly between t_O and t_C (an
oscillator edge at the very instant of t_O or t_C may fall on either side; in
the silicon, within the flop's aperture). With divisor P the ticks are every
P-th counted edge, at a phase set by the history, so

``count = floor(E / P)`` or ``ceil(E / P)``; with P = 1, ``count = E``.

For an oscillator of constant period T over the window, with
r = GATE_CYC x 20 ns / (P x T), the count is one of the two values
**floor(r) and floor(r) + 1**; when r is an integer it is r, or r - 1 or
r + 1 only if a tick coincides with a sampling instant. The count is modulo
2^16: the host keeps r below 65,536 (at 200 MHz and P = 1, GATE_CYC <=
16,383). The gate itself adds no error: both samples pass the same two flops.

7.3 Void windows (oscillator domain reset)
------------------------------------------

``ts_rst_ni[k]`` (``vs_rst_ni``) passes an ``oxbow_sync_cell`` in clk_i. The
window of oscillator k is **void** when that synchronizer's first flop
captured 0 at any edge from O to C + 1 (its output is low before any edge
O + 2 .. C + 3). A void window's count is 0 and its ``void`` bit is 1: a
reset clears the counter at an arbitrary instant, several bits at once, so a
sample at that moment may be torn. A domain reset pulse must last at least two
``clk_i`` cycles to be seen. The other oscillators are unaffected.

8. sched (clk_i)
================

8.1 Start of a sample
---------------------

CTRL.RUN = 0: no sample starts (one in progress completes). CTRL.RUN = 1:

* period mode (CTRL.SYNC_MODE = 0): a period counter makes an **expiry** at
  the edge after the CTRL write edge that changed RUN from 0 to 1 (or
  SYNC_MODE from 1 to 0 while RUN is 1), then every P_exp edges, P_exp =
  max(PERIOD, 1) as held just before the previous expiry edge; a CTRL write
  that leaves RUN at 1 and SYNC_MODE at 0 does not restart the period;
* sync mode (CTRL.SYNC_MODE = 1): an expiry at the acting edge s + 2 of each
  rising edge of the synchronized ``sync_i``, s its sample edge (the first
  flop of the synchronizer captures 1 after 0 at s).

An expiry at edge X is a **start edge S = X** if sched is IDLE as held before
X; otherwise the start is skipped and the OVERRUN event pulses from X. The
sample that started at S leaves TAIL at its done edge D (8.3), so a start is
accepted iff X >= D + 1 of the previous sample; PERIOD >= L + 1 (8.4) never
overruns.

8.2 At the start edge
---------------------

At S: the active bank loads from the shadow registers as held before S
(14.2); the participation of every channel is set (8.5); pending MINMAX_CLR,
FILT_CLR and LOG_ARM act (14.3); ``ts_en_o`` and ``vs_en_o`` take the new
active enables (``vs_en_o`` = 1 iff VS_EN has any bit set for a point below
NUM_VS); ``vmux_en_o`` falls to 0 (the break); SAMPLE_CNT increments.

8.3 States and timing
---------------------

====== =============== ==================================================
state  length          what happens
====== =============== ==================================================
IDLE   --              waits for a start; the multiplexer holds its point
GAP    G_gap cycles    ``vmux_en_o`` 0 from S; ``vmux_sel_o`` changes at
                       S + 1 to the next point (8.4); at M = S + G_gap
                       ``vmux_en_o`` rises (if any point is enabled)
SETTLE G_set cycles    the multiplexer settles; at O = M + G_set the
                       opening sample is taken
WINDOW GATE cycles     gate; closing sample at C = O + GATE
TAIL   TAIL_CYC cycles counts, conversions, records; IDLE at
                       D = C + TAIL_CYC
====== =============== ==================================================

G_gap = max(VMUX_GAP, 2), G_set = max(VMUX_SETTLE, 1), GATE = max(GATE_CYC,
16), all from the active bank. So, with S the start edge:

``M = S + G_gap``, ``O = M + G_set``, ``C = O + GATE``, ``D = C + TAIL_CYC``

and the sample length is **L = G_gap + G_set + GATE + TAIL_CYC** cycles. The
gap and settle are run on every sample, whatever the point, so the timing
never depends on the data. ``open`` is high from O + 1, ``close`` from C + 1,
``win_ts`` takes the timestamp at O + 1 (8.6). SAMPLE_DONE pulses from D.

Multiplexer rules (the formal properties of 16.2): ``vmux_sel_o`` changes
only at an edge where ``vmux_en_o`` has been 0 for one cycle and stays 0;
the break begun at a start edge S lasts G_gap cycles (``vmux_en_o`` 0 from S
to M = S + G_gap) with the select change at S + 1; when the previous sample had
no point enabled, the enable was already 0 before S and the low run is longer;
``vmux_en_o`` is 1 and
``vmux_sel_o`` unchanged from M through C + 1, that is for G_set cycles before
O and through the whole window.

8.4 Supply round-robin
----------------------

At S + 1, with the active VS_EN (points below NUM_VS): if no point is enabled,
the select holds and ``vmux_en_o`` stays 0 for this sample. Otherwise the
point becomes the lowest enabled index above the current one, wrapping to the
lowest enabled index; the first sample after reset that has a point enabled
takes the lowest enabled index. ``vmux_sel_o`` is the current point; it is the supply channel of this
sample (channel 8 + p).

8.5 Participation
-----------------

A TS channel k participates in the sample started at S iff TS_EN[k] is set in
the new and in the previous active bank and its PRESC is equal in both. The
supply channel participates iff a point is enabled in both banks and the
supply PRESC is equal in both. So the first sample after an enable or a
prescaler change is not used: the oscillator starts and the prescaler crosses
during it. A channel that does not participate keeps its convert slot (the
timing is constant) but updates nothing and gives no record, event or log
entry. A channel whose enable bit (TS_EN[k], VS_EN[p]) is 0 in the active
bank has its limit states cleared at every edge from S + 1 (11.2), so a
disabled sensor or supply point never holds an alarm output. After reset the previous bank is the
reset bank (everything disabled), so the first sample after an enable is
never used.

8.6 Timestamp
-------------

A 32-bit counter TIME is 0 at reset and increments at every edge from E_rst,
so it reads n - E_rst + 1 after edge n. A sample's timestamp is TIME as held
between edges O and O + 1: ``(O - E_rst + 1) mod 2^32``.

9. convert (clk_i)
==================

9.1 Fixed-point formats
-----------------------

All values are two's complement; "sN.F" is a signed N-bit number with F
fractional bits, "uN" unsigned integer.

============ ========= ==========================================================
quantity     format    meaning
============ ========= ==========================================================
n            u16       count of the window
A            s16.0     offset, in output LSB
B            s16.12    slope, output LSB per count (range -8 .. +8 - 2^-12)
C            s16.28    curvature, output LSB per count^2 (TS only; 0 for VS)
p1 = C x n   s33.28    exact product
u            s26.20    ``(B << 8) + (p1 >>> 8)``: B + C n, floored to 20 bits
p2 = u x n   s42.20    exact product
w            s43.20    ``(A << 20) + p2``
result       s16.0     ``sat16((w + 2^19) >>> 20)``
============ ========= ==========================================================

So the result is A + B n + C n^2 evaluated as A + n (B + C n) (Horner), with
one floor (``>>>`` is an arithmetic shift, rounding towards minus infinity)
in the inner term, round half up (towards plus infinity) at the end, and
saturation to -32,768 .. 32,767. Every intermediate is exact in its width. For
a supply channel C is forced to 0, so u = B << 8 and the result is
``sat16(floor((A 2^20 + B 2^8 n + 2^19) / 2^20))`` = A + B n rounded. The unit
of the output LSB is the host's (e.g. 1/64 °C, 1/8,192 V); the hardware only
sees the formats. Reset coefficients A = 0, B = 0x1000 (1.0), C = 0 give
result = min(n, 32,767).

9.2 Shared multiplier and schedule
----------------------------------

One multiplier, operand a s26 (C sign-extended, or u), operand b u16 (n). Stage
1 registers the two partial products a x b[7:0] and a x b[15:8] (s34 each);
stage 2 registers their sum ``pl + (ph << 8)``. Per channel slot, six cycles:

===== ============================== ======================================
state cycle after edge E_j + i       action
===== ============================== ======================================
MUL1  i = 0                          operands (C, n) into stage 1
PROD1 i = 1                          stage 2 sums: p1 at E_j + 2
SUM   i = 2                          u registered at E_j + 3
MUL2  i = 3                          operands (u, n) into stage 1
PROD2 i = 4                          stage 2: p2 at E_j + 5
ROUND i = 5                          result registered at E_j + 6
===== ============================== ======================================

Slot j takes channel TS j for j < NUM_TS and the supply channel for j =
NUM_TS. At E_0 = C + 4 (the edge after ``count_valid``) slot 0 latches its
count and coefficients from the active bank; slot j starts at E_j = C + 4 +
6 j. Its result is registered at **R_j = C + 10 + 6 j** with ``conv.valid``
high from R_j for one cycle. Every slot runs, participating or not.

10. filter (clk_i)
==================

At R_j + 1, for a participating channel (``filt`` high from R_j + 1 carries
the channel, count, value, average, flags):

* **SENSOR_FAULT** = ``n == 0 || n < MIN_COUNT || n > MAX_COUNT`` with the TS
  or VS pair of COUNT_LIM registers (a void window has n = 0, so it is always
  a fault);
* if not faulted: minimum = min(minimum, value), maximum = max(maximum, value);
  the accumulator ``acc`` (s24.8) becomes ``value << 8`` if it holds no
  sample (after reset or FILT_CLR) or K = 0, else
  ``acc + (((value << 8) - acc) >>> K)``; the average is ``acc >>> 8``
  (s16, floor). With K = 0 (off) the average equals the value;
* if faulted: accumulator, minimum and maximum hold;
* the live view takes count, value, FAULT and VOID in every case.

K = FILTER.K, 0..8 (a value above 8 acts as 8). Minimum resets (and clears) to
32,767, maximum to -32,768, accumulator to 0 with no sample; the average then
reads 0.

11. limits (clk_i)
==================

11.1 Thresholds
---------------

The checked value v is the filter's average (s16). T is a threshold (s16), H
the channel's HYST (u16); the compares are done in 18 bits, no wrap:

========= ========== ==================== ======================
channel   machine    beyond (enter)       released (leave)
========= ========== ==================== ======================
TS k      WARN       v > WARN_HI          v < WARN_HI - H
TS k      CRIT       v > CRIT_HI          v < CRIT_HI - H
TS k      LOW        v < LOW              v > LOW + H
VS p      OV         v > OV               v < OV - H
VS p      UV         v < UV               v > UV + H
========= ========== ==================== ======================

11.2 State machine (each machine of each channel)
-------------------------------------------------

States OK and ALARM with a debounce counter ``cnt`` (4 bits); DB =
max(DEBOUNCE, 1). At R_j + 2 for the channel of slot j:

============================= =================================================
condition                     action
============================= =================================================
enable bit 0 in the active    state OK, cnt 0 (no event), at every edge from
bank                          the edge after the start edge S that loaded it
participating, not faulted,   OK: cnt + 1 >= DB -> ALARM, cnt 0, entry event;
beyond (in OK) / released     else cnt + 1. ALARM: cnt + 1 >= DB -> OK, cnt 0;
(in ALARM)                    else cnt + 1
participating, not faulted,   cnt 0, state holds
otherwise
participating, faulted        cnt 0, state holds (the channel is excluded)
enabled, not participating    nothing changes
============================= =================================================

So an alarm enters at the DB-th consecutive usable sample beyond its
threshold and leaves at the DB-th consecutive usable sample past the
hysteresis; a sample in the band between resets the run; a faulted sample
breaks it. Reset: every machine OK, cnt 0.

11.3 Record
-----------

At R_j + 2 a participating channel's record is high on ``rec_valid`` for one
cycle (section 13 format, DROP bit 0), with its alarm states after this
update. The event pulses (entries per machine, SENSOR_FAULT per channel) are
high from R_j + 2.

11.4 Alarm outputs
------------------

At every edge ``temp_crit_o`` takes ``any_crit || (CTRL.CRIT_LATCH &&
temp_crit_o && !crit_clr)``, any_crit the OR of the CRIT states held before
the edge, ``crit_clr`` the CMD.CRIT_CLR pulse (high from its write edge w, so
the output clears at w + 1 unless a CRIT state is active).
``supply_fault_o`` likewise with the OR of every OV and UV state, CTRL.
SFAULT_LATCH and CMD.SFAULT_CLR. In following mode (latch bit 0) an output
follows its states, which release through hysteresis and debounce; in
latched mode it holds until cleared after the states have released.

**temp_crit_o timing.** The DB-th consecutive sample beyond CRIT_HI of TS
channel j is converted at R_j (the convert result edge), filtered at
R_j + 1, and its CRIT machine enters ALARM at R_j + 2; **temp_crit_o rises at
R_j + 3**, three cycles after the conversion (the target is at most 4). With
K > 0 "beyond" is judged on the average, as the model computes it.

12. log (clk_i)
===============

12.1 Ring and trigger
---------------------

Each record of a participating channel is written at R_j + 3 (the writer owns
the RAM that cycle) when LOG_CTRL.EN is 1 and the log is not FROZEN: at
address ``wr_ptr``, which then increments mod LOG_DEPTH; LOG_COUNT increments,
saturating at LOG_DEPTH. The entry is the record with DROP = 0.

States: COLLECT (not triggered), POST (triggered, counting), FROZEN.

* A written record is the **trigger record** when in COLLECT and (LOG_CTRL.
  TRIG_CRIT and the record's channel entered CRIT at this sample) or (LOG_CTRL.
  TRIG_SUPPLY and it entered OV or UV) or a host trigger is pending. Then
  TRIG_PTR = its address, the pending host trigger clears and POST_LEFT =
  min(POST_TRIG, LOG_DEPTH - 1); with POST_LEFT = 0 the log is FROZEN after
  that write, else it goes to POST.
* In POST each written record decrements POST_LEFT; the write that makes it 0
  freezes the log (LOG_FROZEN event). So exactly POST_TRIG records follow the
  trigger record.
* A host trigger (CMD.LOG_TRIG at write edge w) is pending from w + 1; the
  first record written at an edge >= w + 2 in COLLECT is the trigger record.
  A host trigger in POST or FROZEN is ignored.
* LOG_ARM (acting at the next S, 14.3): COLLECT, ``wr_ptr`` 0, LOG_COUNT 0,
  TRIG_PTR 0, POST_LEFT 0, no pending trigger. The RAM is not erased.

12.2 Reading
------------

A read of the log window address 0x800 + i (i < LOG_DEPTH) returns bits 31:0
of entry i and loads bits 63:32 into LOG_HI, so a read of the window word
followed by a read of LOG_HI gives one whole entry, never a torn one. Window
addresses i >= LOG_DEPTH are unmapped (0, no wait).

12.3 Arbitration (one RAM access per cycle)
-------------------------------------------

The RAM (``oxbow_ram_1p``, registered read data) has one port. The writer has
priority. A log window read presented in a cycle in which no read is issued
yet (``rd_issued_q`` 0) issues a RAM read if the writer does not write in
that cycle, and is held with waitrequest; in the next cycle ``rd_issued_q``
is 1, waitrequest is low, the access is accepted with the RAM's registered
output. So a log read takes two cycles, three if the writer wrote in its
first cycle; the writer writes at most one cycle in six, so a read never waits
more than one extra cycle. At most one of write and read is presented to the
RAM in any cycle. The entry returned is the one held at the edge the RAM read
was issued: a write of the same entry in the accepting cycle is not seen.

13. stream (clk_i) and the record format
========================================

========= ======= ==============================================================
bits      field   meaning
========= ======= ==============================================================
31:0      TS      timestamp of the sample (8.6)
47:32     VALUE   converted value (s16, section 9), not the average
55:48     FLAGS   bit 0 FAULT (SENSOR_FAULT), 1 DROP (stream only: a record
                  before this one was dropped), 2 HI1 (TS WARN / VS OV state),
                  3 HI2 (TS CRIT state / VS 0), 4 LO (TS LOW / VS UV state), 5
                  ENTRY (an alarm machine of this channel entered at this
                  sample), 6 VOID (7.3), 7 0
59:56     CH      channel: TS k = k, VS p = 8 + p
63:60     --      0
========= ======= ==============================================================

The records of one sample leave in slot order (TS 0 .. NUM_TS - 1, then the
supply point). At R_j + 3 the record is pushed into a 16-entry FIFO if it
holds fewer than 16 entries before that edge (a pop at the same edge makes
no room), with DROP = the drop-pending bit, which then clears. A record that
finds the FIFO full is dropped: DROP_CNT increments (mod 2^16), the DROP event
pulses and drop-pending is set. The schedule never waits; the log is not
affected. ``st_valid_o`` = FIFO not empty, ``st_data_o`` = its oldest entry;
an entry leaves at an edge with ``st_valid_o && st_ready_i`` (Avalon-ST, ready
latency 0).

14. csr (clk_i) and register map
================================

14.1 Bus
--------

``oxbow_avmm_slave`` with ADDR_W = 12, USE_WAIT = 1. Transfers are taken from
E_rst, the third edge after ``rst_ni`` rises (4.1). A write is accepted at
the edge w it is presented without waitrequest, byte lanes merge into the
register; a read returns the register as held before its accepting edge, with
readdatavalid the cycle after. Unmapped addresses and fields beyond
NUM_TS/NUM_VS read 0 and ignore writes. Only log window reads wait (12.3).

14.2 Shadow and active bank
---------------------------

Registers marked S in the table are shadowed: the bus reads and writes the
shadow; the **active bank** loads from the shadow at every start edge S, as
held before S. A write accepted at edge w therefore takes effect in the
first sample whose start edge is after w; the sample in progress, and every
window, uses the values loaded at its own start. PERIOD, CTRL, LOG_CTRL,
LOG_POST and the interrupt enables act at once.

14.3 Commands (CMD, write only, reads 0)
----------------------------------------

A CMD write with lane 0 enabled issues the bits set. MINMAX_CLR, FILT_CLR and
LOG_ARM become pending and act at the next start edge S (> w), for every
channel. CRIT_CLR, SFAULT_CLR and LOG_TRIG are pulses high from w.

14.4 Register map (word addresses)
----------------------------------

===== ============ ====== ===== ============ ==================================
addr  name         bits   acc   reset        meaning
===== ============ ====== ===== ============ ==================================
0x000 ID           31:0   RO    0x4F540001   'O', 'T', version 0.1
0x001 PARAM        3:0    RO    NUM_TS
                   7:4    RO    NUM_VS
                   11:8   RO    LOG_AW
                   15:12  RO    6            CONV_CYC
                   23:16  RO    TAIL_CYC
0x002 CTRL         0      RW    0            RUN
                   1      RW    0            SYNC_MODE
                   2      RW    0            CRIT_LATCH
                   3      RW    0            SFAULT_LATCH
0x003 CMD          0      WO    0            MINMAX_CLR
                   1      WO    0            FILT_CLR
                   2      WO    0            LOG_TRIG
                   3      WO    0            LOG_ARM
                   4      WO    0            CRIT_CLR
                   5      WO    0            SFAULT_CLR
0x004 PERIOD       23:0   RW    5000         period mode, cycles (8.1)
0x005 GATE         15:0   S     1000         GATE_CYC (min 16)
0x006 VMUX         7:0    S     4            VMUX_GAP (min 2)
                   23:8   S     16           VMUX_SETTLE (min 1)
0x007 ENABLE       7:0    S     0            TS_EN, bit per sensor
                   15:8   S     0            VS_EN, bit per point
0x008 PRESC0       byte k S     0            TS k = 0..3: divisor - 1 in bits
                                             6:0 of byte k
0x009 PRESC1       byte k S     0            TS 4 + k
0x00A PRESC2       6:0    S     0            supply oscillator
0x00B FILTER       3:0    S     0            K (0 off)
0x00C TS_CNT_LIM   15:0   S     1            MIN_COUNT
                   31:16  S     0xFFFF       MAX_COUNT
0x00D VS_CNT_LIM   15:0   S     1            MIN_COUNT
                   31:16  S     0xFFFF       MAX_COUNT
0x00E DEBOUNCE     3:0    S     2            DB (0 acts as 1)
0x00F STATUS       0      RO    0            BUSY (sched not IDLE)
                   3:1    RO    0            sched state (0 IDLE, 1 GAP,
                                             2 SETTLE, 3 WINDOW, 4 TAIL)
                   10:8   RO    0            current supply point
                   16     RO    0            temp_crit_o
                   17     RO    0            supply_fault_o
0x010 ALARM_TS     7:0    RO    0            WARN state per sensor
                   15:8   RO    0            CRIT state
                   23:16  RO    0            LOW state
0x011 ALARM_VS     7:0    RO    0            UV state per point
                   15:8   RO    0            OV state
0x012 EV_TS        7:0    W1C   0            WARN entered
                   15:8   W1C   0            CRIT entered
                   23:16  W1C   0            LOW entered
                   31:24  W1C   0            SENSOR_FAULT
0x013 EV_VS        7:0    W1C   0            UV entered
                   15:8   W1C   0            OV entered
                   23:16  W1C   0            SENSOR_FAULT
0x014 EV_SYS       0      W1C   0            DROP
                   1      W1C   0            OVERRUN
                   2      W1C   0            LOG_FROZEN
                   3      W1C   0            SAMPLE_DONE
0x015 IE_TS        31:0   RW    0            interrupt enables of EV_TS
0x016 IE_VS        23:0   RW    0            of EV_VS
0x017 IE_SYS       3:0    RW    0            of EV_SYS
0x018 DROP_CNT     15:0   RO    0            dropped records, mod 2^16
0x019 SAMPLE_CNT   31:0   RO    0            started samples, mod 2^32
0x01A LOG_CTRL     0      RW    1            EN
                   1      RW    1            TRIG_CRIT
                   2      RW    0            TRIG_SUPPLY
0x01B LOG_POST     11:0   RW    LOG_DEPTH/2  POST_TRIG
0x01C LOG_STATUS   11:0   RO    0            wr_ptr
                   13:12  RO    0            state (0 COLLECT, 1 POST,
                                             2 FROZEN)
                   27:16  RO    0            LOG_COUNT
0x01D LOG_TRIG     11:0   RO    0            TRIG_PTR
                   27:16  RO    0            POST_LEFT
0x01E LOG_HI       31:0   RO    0            bits 63:32 of the last window read
0x040 CHANNEL      ..     ..    ..           8 words per channel ch at 0x040 +
                                             8 ch (ch 0..7 TS, 8..15 VS p =
                                             ch - 8), below
0x800 LOG window   31:0   RO    ..           entry i at 0x800 + i (12.2)
===== ============ ====== ===== ============ ==================================

Channel block (offset from 0x040 + 8 ch):

====== ========= ====== ===== ======= ==========================================
offset name      bits   acc   reset   meaning
====== ========= ====== ===== ======= ==========================================
+0     COEF_A    15:0   S     0       A (s16.0)
+1     COEF_B    15:0   S     0x1000  B (s16.12)
+2     COEF_C    15:0   S     0       C (s16.28); VS channels read 0
+3     THR_HI    15:0   S     0x7FFF  TS WARN_HI / VS OV
                 31:16  S     0x7FFF  TS CRIT_HI; VS reads 0
+4     THR_LO    15:0   S     0x8000  TS LOW / VS UV
                 31:16  S     0       HYST (u16)
+5     LIVE      15:0   RO    0       value of the last usable sample
                 31:16  RO    0       its count
+6     AVG       15:0   RO    0       average
                 16     RO    0       FAULT of the last sample
                 17     RO    0       VOID of the last sample
                 18     RO    0       the accumulator holds a sample
                 24     RO    0       HI1 state (WARN / OV)
                 25     RO    0       HI2 state (CRIT)
                 26     RO    0       LO state (LOW / UV)
+7     MINMAX    15:0   RO    0x7FFF  minimum
                 31:16  RO    0x8000  maximum
====== ========= ====== ===== ======= ==========================================

"Last usable sample" is the last participating one (faulted or not).

14.5 Events and irq
-------------------

An event pulse high from edge E sets its bit at E + 1; an event and a W1C
clear of the same bit at the same edge leave it set. ``irq_o`` is the OR of
(EV & IE) over the three pairs as held before the edge: it rises one edge
after the bit and falls one edge after the clear.

============ ===================================================
event        pulse from
============ ===================================================
WARN, CRIT,  R_j + 2 of the entering sample
LOW, OV, UV
SENSOR_FAULT R_j + 2 of every faulted participating sample
DROP         R_j + 3 of the dropped record
OVERRUN      the skipped expiry edge X
LOG_FROZEN   R_j + 3 of the write that froze the log
SAMPLE_DONE  D
============ ===================================================

15. Errors
==========

=============================== ===============================================
event                           behaviour
=============================== ===============================================
oscillator stopped (count 0)    SENSOR_FAULT for that channel: flag in the
or out of MIN/MAX_COUNT         record and AVG, event and irq; excluded from
                                the average, minimum, maximum and limits; the
                                other channels go on
coefficient or threshold write  shadow; acts from the next start edge; the
during a window                 window and its conversions use the bank of
                                their own start
Avalon-ST sink not ready        record dropped when the FIFO is full, the next
                                pushed record has DROP, DROP_CNT, DROP event;
                                the log keeps every record
log read while the writer       waitrequest until the RAM is free (12.3); the
owns the RAM                    entry is read whole
clk_i reset in a window         the window is discarded; every output at its
                                reset value at once; after release sched is
                                IDLE, the log empty in COLLECT
oscillator domain reset         that channel's window is void (count 0, FAULT
                                and VOID); the others go on
start while busy                skipped, OVERRUN event
=============================== ===============================================

16. Assertions, formal properties, test plan
============================================

16.1 Assertions (concurrent SVA in each module, off under SYNTHESIS)
--------------------------------------------------------------------

============= ================================================================
unit          assertions
============= ================================================================
ro_count      Gray register is the code of the binary counter; one bit changes
              per edge at most; the prescaler counter below 128
sampler       count_valid exactly three edges after close; void only with a
              seen domain reset
sched         state legal; the multiplexer rules of 8.3; open and close
              GATE cycles apart; phase lengths
convert       one slot at a time; result valid exactly six cycles after slot
              start; supply slot with C = 0
filter        minimum <= maximum once a sample is in; fault excludes updates
limits        alarm machines (16.2); outputs known
log           one RAM access per cycle; freeze after POST_TRIG records; no
              write while FROZEN
stream        no push when full; no pop when empty; valid stable until taken
csr           waitrequest only on a log window read; accepted read gets data
============= ================================================================

16.2 Formal (SymbiYosys)
------------------------

As immediate assertions over registered history in the harnesses of
``formal/oxbow_tvmon/`` (``bash formal/run_formal.sh oxbow_tvmon``), and the
same as concurrent SVA in the units for simulation:

* sched (``sched.sby``, at NUM_VS = 4, 1 and 8): ``vmux_sel_o`` changes only
  while ``vmux_en_o`` is 0 and was 0 the cycle before; a make after a select
  change follows at least G_gap low cycles and at least G_gap - 1 cycles after
  the change; at the open pulse the enable has been high with the select
  unchanged for at least G_set + 1 edges; enable high and select stable
  through the window and at the close pulse;
* log (``log.sby``, at LOG_DEPTH = 64): never a RAM write and a RAM read in
  the same cycle, and never both requesters granted; every record the log must
  take is written in its cycle; a bus read takes the port only when the writer
  is idle and is accepted only after its RAM read; no write while FROZEN; the
  freeze exactly at the POST_TRIG-th record after the trigger record;
* limits (``limits.sby``, at NUM_TS = NUM_VS = 1): each alarm machine flips
  only at the DB-th consecutive usable sample beyond its threshold (OK) or past
  the hysteresis (ALARM), or to OK when its enable bit is 0, and always then;
  the entry events are those flips; ``temp_crit_o`` and ``supply_fault_o``
  follow their states one edge later, or in latched mode hold until a clear
  after the states released, and never rise without a state.

Each proof is k-induction with helper invariants; ``formal/oxbow_tvmon/
faults.tsv`` holds one deliberate test bug per task that the task must catch
(``formal/check_faults.sh oxbow_tvmon``).

16.3 Tests (by the verification engineer, from this specification)
------------------------------------------------------------------

================== ==========================================================
test               what it checks
================== ==========================================================
counts_range       every count against 7.2 for >= 10,000 samples per
                   oscillator at clk_i/8 .. 4 x clk_i, with jitter, P = 1..128
convert_signs      every sign of A, B, C, saturation both ways, VS with C
                   ignored: bit exact with 9.1
filter_avg         K = 0..8, clears, min/max, fault exclusion
limits_edges       threshold, hysteresis and debounce edges of every machine
temp_crit_time     temp_crit_o at R_j + 3 of the predicted sample, both modes
supply_rr          round-robin over enable masks, vmux timing of 8.3
log_trigger        wrap, CRIT / supply / host trigger, POST_TRIG, freeze, arm
log_race           window reads racing the writer, waitrequest, whole entries
stream_drops       backpressure, drops, DROP flags, DROP_CNT
osc_stopped        a stopped and an out-of-range oscillator: SENSOR_FAULT,
                   others go on
shadow_writes      coefficient and threshold writes during a window
reset_clk          clk_i reset in a window: outputs, restart
reset_osc          one oscillator domain reset: void window, others go on
random_bus         random register traffic throughout
================== ==========================================================

Configurations to lint and test: default (4, 4, 1024), min (1, 1, 64), max
(8, 8, 2048), odd (3, 5, 256).

17. Known limits
================

* An oscillator edge that falls in a flop's aperture at a sampling edge gives
  either count (7.2); a prescaler change or an enable rise costs one unused
  sample (8.5).
* The prescaler word crosses without a synchronizer (quasi-static, 4.2).
* A SENSOR_FAULT does not raise ``temp_crit_o``: a faulty sensor only flags.
* A domain reset shorter than two clk_i cycles may escape the void check.
* Only results of participating channels are recorded; a disabled channel's
  slot idles.
* In sync mode a sync that stops is not detected: no sample starts and no
  event is raised (only an early sync is flagged, as OVERRUN).
* A latched alarm output cannot be cleared while one of its states is active.
* The formal proofs cover sched, log and limits; ro_count, sampler, convert,
  filter, stream and csr are checked by their assertions in simulation only.
