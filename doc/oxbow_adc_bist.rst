=========================================
oxbow-adc-bist block specification
=========================================

:Block: ``oxbow_adc_bist``
:Clock: one clock, ``clk_i``, 50 MHz (20 ns), IHP SG13G2
:Version: 0.1, not released (ID register ``0x4F41_0001``)

.. contents::
   :depth: 2

1. Overview
===========

oxbow-adc-bist is the digital side of a reduced-code static linearity
built-in self-test of a SAR ADC, after "A Comprehensive End-to-end Solution
for a Secure and Dynamic Mixed-signal 1687 System", section I. The block
takes over the SAR's capacitor DAC (test mode), uses it to generate DC
voltages proportional to the widths of the codes at its major carrier
transitions (MCTs), digitizes each with an embedded first-order incremental
sigma-delta converter (IADC: switched-capacitor integrator, comparator and a
counter, the counter and the phases here), and maps the few measurements to
the width of every code, hence to the DNL and INL of all codes.

::

   Avalon-MM                                                   Avalon-ST
      |                                                            ^
  +---v-----+ config, start/abort   +---------+  records     +-----+-----+
  | csr     |---------------------->| dsp     |------------->| stream    |
  | regs,   |<----------------------| sum,    |  stall       | FIFO, ST  |
  | events, |  results, summary,    | divider,|<-------------| source    |
  | query   |  query                | sweep,  |              +-----------+
  +---+-----+                       | query   |
      | config          +---------->+----^----+
  +---v-----------------+--+  proc start  | counts
  | seq                    |--------------+
  | list, steps, states    |  conv start/done, count, overrange
  +---+--------------+-----+<----------------------+
      | cfg, load,   | conv start            +-----+------+
      | sample, test |                       | iadc_ctrl  |<-- iadc_cmp_i
  +---v---------+    +---------------------->| phases,    |   (oxbow_sync_cell)
  | sw_drive    |                            | reset, fb, |
  | registered  |                            | chop, count|
  | switches    |                            +-----+------+
  +---+---------+                                  |
      | dut_test_o dut_sw_o dut_sample_o           | iadc_rst_o phi1 phi2 fb chop
  ====v======= SAR capacitor DAC + IADC (analog, supplied) =====v==========

=================== ===========================================================
unit                role
=================== ===========================================================
oxbow_adc_bist_pkg  limits, enums, structs, register map, pure functions
                    (switch patterns, width index, code counts)
seq                 measurement list of the family, step timing, states
                    (section 6)
sw_drive            the registered DAC controls, only driver, break through
                    open (section 7)
iadc_ctrl           phases, integrator reset, feedback, chopping, counter,
                    overrange (section 8)
dsp                 corrected widths, weighted sum, divisions, code sweep,
                    summary, direct code query (section 9)
oxbow_adc_bist_div  the shared sequential divider of dsp (section 9.3)
stream              record FIFO and Avalon-ST source (section 10)
csr                 Avalon-MM register file on ``oxbow_avmm_slave``, events,
                    irq (section 12)
oxbow_sync_cell     comparator synchronizer (wrapper, ``rtl/common``)
oxbow_rst_sync      reset synchronizer (wrapper, ``rtl/common``)
oxbow_ram_1r1w      stream FIFO storage (wrapper, flops)
=================== ===========================================================

2. Principle and families
=========================

2.1 Code widths from MCT widths
-------------------------------

Let ``n`` be the number of bits in use (register BITS, section 12) and
``T(c)`` the transition level into code ``c`` (``c = 1 .. 2^n - 1``). The
width of code ``c`` is ``W(c) = T(c+1) - T(c)`` for ``c = 1 .. 2^n - 2``;
codes 0 and ``2^n - 1`` are edge codes without a width. For a DAC whose bit
weights superpose, ``W(c)`` depends only on one bit position ``t(c)`` of
``c``, its *width index*, and equals the MCT width ``m_t``:

=============== =================================== ==========================
family          width index ``t(c)``                MCT width ``m_t``
=============== =================================== ==========================
binary (0)      position of the lowest 0 bit of c   ``w_t - sum_{i<t} w_i``,
                                                    ``t = 0 .. n-1``
split (1)       as binary                           as binary, with the
                                                    effective weights through
                                                    the bridge
Vcm-based (2)   c odd: lowest 0 bit of c;           ``(C_{t-1} - sum_{i<t-1}
                c even: lowest 1 bit of c           C_i) * Vref / (2 C_T)``,
                                                    ``t = 1 .. n-1``
=============== =================================== ==========================

``w_i`` is the effective weight of bit ``i`` (the top-plate voltage step of
switching its bottom plate from VREFN to VREFP); ``C_i`` the capacitor of the
Vcm-based DAC's bit ``i`` (an n-bit Vcm-based DAC has ``n - 1`` capacitors,
``C_0 .. C_{n-2}``; the MSB is decided with every plate at VCM), ``C_T`` the
total top-plate capacitance. The mapping is exact while every ``m_t`` is
positive (checked by an exhaustive search over random mismatch at 6 bits
during the design; the model of section 15 repeats it). The split DAC is a
linear capacitor network, so its effective weights superpose and it maps
like the binary one; its switch patterns add one measurement at the split
(section 2.2). The number of width indices ``K`` is ``n`` (binary, split) or
``n - 1`` (Vcm-based); ``t_lo`` is 0 or 1.

Each width index ``t`` covers ``cnt_t`` of the ``D = 2^n - 2`` non-edge
codes:

============ ===================================================
family       ``cnt_t``
============ ===================================================
binary/split ``cnt_0 = 2^(n-1) - 1``; ``cnt_t = 2^(n-1-t)`` for t >= 1
Vcm-based    ``cnt_t = 2^(n-t)`` for t = 1 .. n-1
============ ===================================================

Endpoint LSB, DNL and INL (end points ``T(1)`` and ``T(2^n - 1)``)::

   LSB    = sum_t cnt_t * m_t / D
   DNL(c) = m_t(c) / LSB - 1                 c = 1 .. 2^n - 2; 0 at edge codes
   INL(c) = sum_{k=1}^{c-1} DNL(k)           c = 0 .. 2^n - 1 (INL(0) = INL(1) = 0)
          = sum_t n_t(c) * DNL_t

with ``n_t(c)`` the number of non-edge codes ``k < c`` of width index ``t``:

============ ==================================================================
family       ``n_t(c)`` (``>>`` a right shift; ``n_t(0) = 0``)
============ ==================================================================
binary/split ``n_0(c) = (c - 1) >> 1`` for c >= 1; ``n_t(c) = (c + 2^t) >> (t+1)``
Vcm-based    ``n_t(c) = ((c + 2^t) >> (t+1)) + ((c + 2^t - 1) >> (t+1))``
============ ==================================================================

A width ``m_t <= 0`` makes every code of index ``t`` a *missing code*; a
width ``m_t < 0`` means the DAC is *non-monotonic* there. The block reports
both from the measured widths (the real SAR then has a characteristic the
linear mapping does not describe; section 17).

2.2 Measurement list and switch patterns
----------------------------------------

Every measurement has a sample configuration (the top plate connected to its
common-mode by ``dut_sample_o``, the bottom plates at the sample levels) and
an evaluate configuration (top plate floating, bottom plates at the evaluate
levels). The top plate moves by ``x = sum_i w'_i (L_eval,i - L_sample,i)``
with levels VREFN = 0, VCM = 1/2, VREFP = 1 (in Vref) and ``w'_i`` the
capacitor ratio of bit ``i``; the IADC converts ``x``.

Bits at and above ``n`` (not in use) are held at the family's rest level R
in every configuration: R = VREFN for binary and split, R = VCM for
Vcm-based (for Vcm-based also bit ``n - 1``, which has no capacitor).
``S = SPLIT_POS`` (effective value, section 12).

============ ========= ============================ ============================ ===========
family       name      sample levels                evaluate levels              x
============ ========= ============================ ============================ ===========
all          Z         every bit R                  every bit R                  0 (offset)
binary/split MCT j     bit j VREFN, bits < j VREFP, bit j VREFP, bits < j VREFN, ``m_j``
             (0..n-1)  others VREFN                 others VREFN
split        S'        evaluate levels of MCT S     sample levels of MCT S       ``-m_S``
Vcm-based    MCT j     bit j-1 VCM, bits < j-1      bit j-1 VREFP, bits < j-1    ``m_j``
             (1..n-1)  VREFP, others VCM            VCM, others VCM
============ ========= ============================ ============================ ===========

The measurements run in this order (``Nm`` of them):

============ ============================================= ============
family       list (index q = 0, 1, ...)                    Nm
============ ============================================= ============
binary       Z, MCT 0, MCT 1, ..., MCT n-1                 n + 1
split        Z, MCT 0, ..., MCT S, S', MCT S+1, ..., n-1   n + 2
Vcm-based    Z, MCT 1, ..., MCT n-1                        n
============ ============================================= ============

The zero measurement Z keeps both phases in one configuration: its count is
the IADC's offset plus the charge injected when the sampling switch opens,
which every other measurement carries as well and which is subtracted. The
split DAC's extra measurement S' repeats the split MCT with the phases
swapped: the split width carries the bridge capacitor's error, the largest of
a split DAC, and the difference of the two counts needs no offset correction
and halves the quantization error there.

3. Parameters and derived constants
===================================

============ ======= =========== ==============================================
parameter    default legal range meaning
============ ======= =========== ==============================================
ADC_BITS     10      6..12       DAC bits (width of ``dut_sw_o``); BITS may
                                 select fewer at run time
FIFO_DEPTH   4       2..16, 2^k  stream FIFO entries
============ ======= =========== ==============================================

The top stops elaboration when a parameter is out of range.

============== ============================================ ===================
constant       definition                                   value
============== ============================================ ===================
MAX_BITS       largest ADC_BITS                             12
CNT_W          count width (0 .. 2^16)                      17
MW_W           corrected width, signed                      19
SUM_W          weighted sum, signed                         32
DNL_FRAC       fraction bits of the internal DNL            20
INL_W          internal INL accumulator, signed             46
OUT_W          record and register DNL/INL, signed Q8.8     16
DIV_CYC        cycles per division                          34
SWEEP_LAT      load of code 0 to its record                 3 (section 9.4)
CHOP_RST_CYC   integrator reset between chopped halves      4
QUERY_CYC      query write to its result                    146
REC_W          stream record width                          48
============== ============================================ ===================

4. Ports
========

Every output comes from a flop or from logic of flops only; no output
depends combinationally on an input. ``avs_waitrequest_o`` is tied low
(``USE_WAIT = 0``: every register is a flop, and the code query is started by
a write and polled, so no read needs a wait state).

===================== === ================= ======= ==========================
port                  dir width             reset   meaning
===================== === ================= ======= ==========================
clk_i                 in  1                         50 MHz clock
rst_ni                in  1                         asynchronous reset, low
dut_test_o            out 1                 0       the BIST owns the DAC
                                                    switches
dut_sw_o              out ADC_BITS x 3      0       per bit one-hot {VREFP,
                                                    VCM, VREFN} = bits
                                                    [3i+2 : 3i]; 000 open
dut_sample_o          out 1                 0       top-plate sampling switch
                                                    closed
iadc_rst_o            out 1                 1       integrator held in reset
iadc_phi1_o           out 1                 0       sampling phase
iadc_phi2_o           out 1                 0       integrating phase
iadc_fb_o             out 1                 0       feedback: 1 subtracts
                                                    V_FB in phi2, 0 adds it
iadc_chop_o           out 1                 0       1: input polarity swapped
iadc_cmp_i            in  1                         comparator, asynchronous
                                                    level (1: integrator above
                                                    its threshold)
avs_address_i         in  7                         word address
avs_read_i            in  1                         read strobe
avs_write_i           in  1                         write strobe
avs_writedata_i       in  32                        write data
avs_byteenable_i      in  4                         byte lanes of a write
avs_readdata_o        out 32                0       read data, latency 1
avs_readdatavalid_o   out 1                 0       read data valid
avs_waitrequest_o     out 1                 0       always 0
irq_o                 out 1                 0       level interrupt
st_valid_o            out 1                 0       record valid
st_ready_i            in  1                         sink ready (readyLatency 0)
st_data_o             out 48                0       record (section 10)
st_sop_o              out 1                 0       record of code 0
st_eop_o              out 1                 0       record of code 2^n - 1
===================== === ================= ======= ==========================

``dut_sw_o`` bit ``3i`` selects VREFN, ``3i + 1`` VCM, ``3i + 2`` VREFP for
DAC bit ``i``; at most one of the three is ever 1. While ``dut_test_o`` is 0
every switch output is 0 (open), ``dut_sample_o`` is 0 and the SAR's own
logic drives its DAC.

5. Clocking, reset and the crossing
===================================

Time is counted in rising edges of ``clk_i``. "X changes at edge e" means its
flop takes the new value at edge e; a pulse "high from edge e" is high
between edges e and e + 1.

Reset. ``rst_ni`` asserts asynchronously: every control flop takes its reset
value at once, so every output of section 4 is at its reset value (test mode
off, switches open) while ``rst_ni`` is low, whatever the state. The release
passes ``oxbow_rst_sync``; the third edge after ``rst_ni`` rises is the
first at which the block's flops change. After release every register holds
its reset value and ``seq`` is IDLE. The FIFO storage has no reset; nothing
reads an entry before it is written.

Crossing. ``iadc_cmp_i`` is the only asynchronous input. It passes one
``oxbow_sync_cell`` (two flops, first flop at edge e, second at e + 1). The
decision ``d_n`` of IADC cycle n is the comparator level that the first flop
captures at the edge **PH_CYC - 2 edges after the cycle's first edge**
(slot PH - 2 of section 8.1, for the default PH_CYC = 2 the cycle's first
edge); it reaches the feedback flop two edges later, at the edge where phi1
falls. That sample point lies ``PH_CYC + GAP_CYC - 2 >= 1`` edges after phi2
of the previous cycle fell, and the comparator must show the new integrator
state before it (section 8.3).

All other inputs are synchronous to ``clk_i``.

6. Sequencer (seq)
==================

6.1 States
----------

::

             start                   last conversion stored
   IDLE ----------> MEASURE ---------------------------------> PROCESS
    ^  DONE, ERROR    |  \ overrange / abort                     |   \ gain error / abort
    |   --start-->    |   +-----------------> ERROR <------------+    |
    |                 |                                               v
    +-- (reset) ------+---------------------------------------------- DONE

============ =========================================================
state        meaning
============ =========================================================
IDLE (0)     after reset; no test has run
MEASURE (1)  test mode on; the measurement list runs
PROCESS (2)  test mode off; dsp computes widths, LSB, DNL, the sweep
DONE (3)     the last test completed; results valid
ERROR (4)    the last test ended in error (cause in STATUS)
============ =========================================================

A start (section 12.2) is taken in IDLE, DONE and ERROR; in MEASURE or
PROCESS it is ignored and flagged. An abort in MEASURE or PROCESS ends the
test: ERROR with cause ABORTED at the abort edge A, and every DAC and IADC
output of section 4 (``dut_*``, ``iadc_*``) at its reset value at edge A (the
abort write's accepting edge);
an abort in IDLE, DONE or ERROR has no effect. ``dut_test_o`` is 1 exactly
in the cycles where the state is MEASURE.

6.2 Cycle timing of a test
--------------------------

S is the edge that accepts the start. At S: state MEASURE, ``dut_test_o``
rises with every switch still open, the result registers clear and TEST_CYC
= 0. Measurement q begins at ``E0(q) = S + 1 + q * T_meas``, with
``P = 2 (PH_CYC + GAP_CYC)``, ``M = 2^OSR_LOG2``::

   E0            dut_sample_o = 1; bits whose level changes go open
   E0 + SW_GAP   those bits take their sample levels
   E1 = E0 + SW_GAP + SETTLE_CYC        dut_sample_o = 0
   E1 + 1        bits whose level changes go open
   E1 + 1 + SW_GAP                      those bits take their evaluate levels
   E2 = E1 + 1 + SW_GAP + SETTLE_CYC    iadc_rst_o = 0, phi1 rises: conversion
   E3 = E2 + M * P  (+ CHOP_RST_CYC with chopping)   iadc_rst_o = 1;
                 COUNT written; next measurement's E0 = E3

   T_meas = 2 (SW_GAP + SETTLE_CYC) + 1 + M * P  (+ CHOP_RST_CYC with chopping)

Every bit whose level does not change keeps it (no gap). In the zero
measurement no bit changes after its sample configuration is set; the steps
keep their lengths. ``iadc_rst_o`` is 1 from S to E2 and between
conversions.

At ``P0 = S + 1 + Nm * T_meas`` (the last E3) the state becomes PROCESS and
every DAC and IADC output of section 4 (``dut_*``, ``iadc_*``) returns to its
reset value at that edge. If a
conversion is over range (section 8.4), the state becomes ERROR (cause
OVERRANGE) at its E3 instead, with the outputs at reset values at that edge,
and no later measurement runs. PROCESS timing is in section 9.5. TEST_CYC is
the number of edges from S to the edge the state becomes DONE or ERROR (or
the abort edge).

7. Switch drive (sw_drive)
==========================

The only driver of ``dut_test_o``, ``dut_sw_o`` and ``dut_sample_o``, all
flops. seq gives it, for the coming edge, the test-mode level, the sample
switch level and a *load* with a target configuration (one level per bit).
At a load edge L every bit whose output level differs from its target goes
open (000); at ``L + SW_GAP`` each of them takes its target level. A bit is
thus open for exactly SW_GAP cycles between two different levels and never
passes directly from one level to another; at most one of its three controls
is 1. When test mode goes off (end of MEASURE, error, abort) every output
takes its reset value at that edge, and reset sets them asynchronously. A
load never comes within SW_GAP edges of the previous one (the steps of 6.2
are longer).

8. IADC control (iadc_ctrl)
===========================

8.1 Phases
----------

A conversion starts at edge E2 and is M cycles of P clock cycles each (two
halves of M/2 with chopping). Slot s of IADC cycle n is the clock cycle from
edge ``E2 + n P + s``::

   slot      0 .. PH-1    PH .. PH+G-1   PH+G .. 2PH+G-1   2PH+G .. P-1
   phi1      1            0              0                 0
   phi2      0            0              1                 0
   fb        d_(n-1)      d_n (from slot PH on)

(PH = PH_CYC, G = GAP_CYC.) phi1 and phi2 are never 1 together; between any
fall of one and the next rise of either both are 0 for exactly GAP_CYC cycles
inside a conversion and for at least GAP_CYC cycles across a conversion start:
between conversions the last cycle's trailing G slots and at least
``2 (SW_GAP + SETTLE_CYC) + 1`` reset cycles (``CHOP_RST_CYC`` between chopped
halves) pass, and after an abort followed at once by a start at least 7
cycles, which is why GAP_CYC acts in 1 .. 7. Outside conversions both are 0
and ``iadc_rst_o`` is 1.

8.2 Decisions, feedback and counter
-----------------------------------

``d_n`` is the synchronized comparator level of section 5 (sampled at slot
PH - 2's first edge). ``iadc_fb_o`` takes ``d_n`` at the edge that starts slot
PH of cycle n and holds it to slot PH of cycle n + 1; it is 0 outside
conversions (it takes 0 at E3, and at the end of the first half with
chopping). The counter counts the ``d_n = 1`` over the M cycles (each half
with chopping).

8.3 What the model may assume (full scale and noise)
----------------------------------------------------

* The IADC converts the held top-plate step ``x`` (section 2.2) without
  disturbing it; in phi1 it samples ``s * x`` (``s = -1`` while
  ``iadc_chop_o`` is 1, else +1) and in phi2 integrates it together with the
  feedback: at the fall of phi2, ``v <- v + s * x - V_FB * (2 d_n - 1)``.
  ``v = 0`` while ``iadc_rst_o`` is 1.
* Full scale: ``V_FB = 4 * Vref / 2^ADC_BITS``, four ideal LSBs of the DAC at
  its parameter width (the same for every family and every BITS). A count
  ``k`` of M decisions represents ``x = (2k/M - 1) * V_FB``, i.e. ``M / 8``
  counts per ideal LSB above ``M / 2`` (32 counts at the default M = 256). A
  first-order incremental converter started from ``v = 0`` keeps
  ``|v| < 2 V_FB`` for ``|x| < V_FB``, so the count is within one count of
  that value.
* The integrator is ideal (unity gain, no leakage, no saturation within
  ``+-2 V_FB``); the comparator gives ``d = 1`` when ``v`` is above its
  threshold (offset within ``+-V_FB / 2``), its output settles within one
  clock cycle after phi2 falls, it may carry Gaussian input noise of up to
  0.25 ideal LSB rms per decision; the IADC input offset plus charge
  injection is a constant of at most 0.5 ideal LSB, equal in every
  measurement. The DAC settles fully within SW_GAP + SETTLE_CYC.

8.4 Chopping and overrange
--------------------------

With CTRL.CHOP_EN the conversion is two half conversions of M/2 cycles: the
first with ``iadc_chop_o = 0`` from E2, then at ``Eh = E2 + (M/2) P``
``iadc_rst_o`` and ``iadc_chop_o`` rise, at ``Eh + CHOP_RST_CYC`` reset falls
and phi1 rises for the second half, which ends at
``E3 = Eh + CHOP_RST_CYC + (M/2) P`` where ``iadc_rst_o`` rises and
``iadc_chop_o`` falls. With half counts ``k_a`` and ``k_b``::

   count = k_a - k_b + M/2          (same scale as an unchopped count)

Overrange: unchopped ``count = 0`` or ``count = M``; chopped ``k_a`` or
``k_b`` equal to 0 or M/2. A comparator stuck high or low gives every
decision equal, hence overrange. COUNT holds the count and the OVR flag.

9. Processing (dsp)
===================

9.1 Corrected widths and the weighted sum
-----------------------------------------

From the counts ``k_Z`` (zero), ``k_j`` (MCT j) and ``k_S'``, in half counts,
signed ``MW_W`` bits (exact, no rounding)::

   MW_t = 2 (k_t - k_Z)            every measured t, except
   MW_S = k_S - k_S'               split family at t = S
   MW_t = 0                        t not measured (t >= n; t = 0 for Vcm)

   SUM  = sum_{t = t_lo}^{n-1} cnt_t * MW_t       (signed, exact, SUM_W bits)

``cnt_t * MW_t`` is a shift (``cnt_0`` of binary and split: a shift and one
subtraction). SUM <= 0 is GAIN_ERROR: the test ends in ERROR, no LSB, DNL or
INL is computed, no record is sent.

9.2 LSB and DNL (rounding and saturation)
-----------------------------------------

``round(a / b)`` below is, for integers ``a >= 0`` and ``b > 0``,
``(floor(2 a / b) + 1) >> 1`` (half up). ``D = 2^n - 2``.

========= ========================================== =========================
value     definition                                 format
========= ========================================== =========================
LSB       ``round(SUM * 2^8 / D)``                   unsigned, half counts with
                                                     8 fraction bits
R_t       ``min(round(abs(MW_t) * D * 2^20 / SUM),   unsigned ratio
          2^31 - 2^20)``                             ``m_t / LSB``, 20 fraction
                                                     bits
DNL_t     ``+-R_t - 2^20`` (sign of MW_t)            signed 32 bits, 20
                                                     fraction bits (range
                                                     -2048 .. +2046 LSB)
========= ========================================== =========================

DNL_t of a t that is not measured is 0. ``D * abs(MW_t)`` is a shift and a
subtraction. At the default M = 256 one ideal LSB is 64 half counts and LSB
reads about 16,384.

9.3 Shared divider
------------------

``oxbow_adc_bist_div``: restoring division, one quotient bit a cycle, a
64-bit dividend by a 32-bit divisor into a 32-bit quotient; a quotient that
does not fit saturates (flag). dsp runs ``K + 1`` divisions through it:
first the LSB (dividend ``SUM * 2^9``, divisor D), then the widths in
ascending t (dividend ``abs(MW_t) * D * 2^21``, divisor SUM). Each takes
DIV_CYC = 34 cycles.

9.4 Sweep, records and summary
------------------------------

Codes ``c = 0 .. 2^n - 1`` in ascending order, one a cycle, through a
three-stage pipeline that stops as a whole in each *stall cycle*: a cycle
from X up to the cycle that pushes the record of code ``2^n - 1``, in which
the stream is enabled and its FIFO is full (also before the first push, when
records of an earlier test still fill it). The summary and DONE follow the
last push by one edge whatever the FIFO then holds. For each code::

   edge(c)   = (c == 0) || (c == 2^n - 1)
   dnl(c)    = edge(c) ? 0 : DNL_t(c)                    (20 fraction bits)
   inl(0)    = 0;  inl(c + 1) = inl(c) + dnl(c)           (INL_W bits, exact)
   DNL_out   = sat16((dnl(c) + 2^11) >>> 12)              (Q8.8, half up)
   INL_out   = sat16((inl(c) + 2^11) >>> 12)
   missing   = !edge(c) && MW_t(c) <= 0
   negative  = !edge(c) && MW_t(c) <  0
   dnl_fail  = |DNL_out| > DNL_LIMIT ;  inl_fail = |INL_out| > INL_LIMIT

(``>>>`` arithmetic shift, ``sat16`` clamps to -32768 .. 32767, ``|x|`` on 17
bits.) ``inl(c)`` equals ``sum_t n_t(c) * DNL_t`` exactly. MAX_DNL holds the
first code with the largest ``|DNL_out|`` and its DNL_out (start 0 at code 0,
replaced only when strictly larger); MAX_INL the same for INL_out. MISSING
counts the missing codes; NONMONO is set if any code is negative; DNL_FAIL
and INL_FAIL if any code fails; PASS = no missing code, no DNL_FAIL, no
INL_FAIL.

9.5 PROCESS timing
------------------

From P0 (state PROCESS), without stream stalls::

   P0 + 1 + t          MW_t written, SUM updated, t = 0 .. n-1
   G = P0 + n + 1      SUM <= 0: ERROR (GAIN_ERROR); else division 0 starts
   G + 34 (i + 1)      result of division i written (i = 0: LSB; i = 1 .. K:
                       DNL_t, t = t_lo + i - 1)
   X = G + 34 (K + 1)  code 0 is loaded at X + 1, code c at X + 1 + c
   X + 3 + c           record of code c pushed into the FIFO (stream on)
   X + 3 + 2^n         summary written, RESULT_VALID = 1, state DONE

   TEST_CYC = 1 + Nm T_meas + n + 1 + 34 (K + 1) + 2^n + 3   (plus stall cycles)

Each stall cycle (9.4) delays every later push and DONE by one edge; a
full FIFO after the last push delays nothing.

9.6 Direct code query
---------------------

A QUERY write with code c (taken while not busy, section 12.2) computes,
for ``c mod 2^n``, DNL_out, INL_out and the four flags of its record, from
the DNL_t and MW_t of the last test, with the family, ``n``, DNL_LIMIT and
INL_LIMIT that test started with (taken in the cycle after S; before any
test the reset values), so that a configuration write after the test does not
change a query; as
``sum_t n_t(c) * DNL_t`` by shift-and-add over the 12 bits of each ``n_t``
for t = 0 .. 11 (one bit a cycle; ``DNL_t`` of unused t is 0), then the
rounding of 9.4. The results are written and QUERY.BUSY clears at
``W + QUERY_CYC`` (W the write edge). They equal the record of that code
bit for bit. VALID in QUERY copies RESULT_VALID at W. A start stops a
running query: its results clear at S and no QUERY_DONE follows. QUERY[11:0]
reads the code as written by the last accepted query (before the mask). At
every start edge S the whole of QUERY (code, BUSY, VALID), QUERY_DNL and
QUERY_INL clears to 0, whether or not a query ran.

10. Stream
==========

Record of one code (48 bits, also the layout of the query flags):

========= ========= =====================================================
bits      field     meaning
========= ========= =====================================================
11:0      code      c (upper bits 0 when n < 12)
12        missing   width <= 0
13        negative  width < 0 (DAC non-monotonic)
14        dnl_fail  abs(DNL) > DNL_LIMIT
15        inl_fail  abs(INL) > INL_LIMIT
31:16     dnl       DNL_out, signed Q8.8 LSB
47:32     inl       INL_out, signed Q8.8 LSB
========= ========= =====================================================

With CTRL.STREAM_EN the sweep pushes every code's record, in code order,
into a FIFO of FIFO_DEPTH entries; ``st_valid_o`` is 1 while the FIFO holds a
record and ``st_data_o``, ``st_sop_o`` (code 0), ``st_eop_o`` (code
``2^n - 1``) show its oldest; a record leaves at an edge with
``st_valid_o && st_ready_i``. The FIFO is full at FIFO_DEPTH entries, and
the sweep stalls while it is full, so no record is lost. A record pushed at
edge e into an empty FIFO is on the port from e (``st_valid_o`` high
between e and e + 1: the port shows the FIFO's storage, with no output
register). Records already in the
FIFO at an abort or a new start are still delivered; reset empties it.
Without STREAM_EN no record is pushed and the sweep never stalls.

11. Errors and statuses
=======================

======================== ===================================================
event                    behaviour
======================== ===================================================
conversion over range    COUNT.OVR of that measurement; ERROR, cause
(count 0 or M)           OVERRANGE, at its E3, test mode off at that edge
comparator stuck high    every decision 1 (count M), or 0 (count 0):
or low                   overrange as above
SUM <= 0                 ERROR, cause GAIN_ERROR, at G; no LSB, DNL, INL,
                         record
abort in MEASURE or      ERROR, cause ABORTED, at the abort edge; every
PROCESS                  DAC and IADC output of section 4 (``dut_*``,
                         ``iadc_*``) at its reset value at that edge
reset                    asynchronous: outputs at reset values at once;
                         registers at reset values, state IDLE
configuration, CTRL (no  ignored, EVENTS.IGNORED; a start while busy too
abort) or QUERY write
while busy
QUERY write while a      ignored, EVENTS.IGNORED
query runs
stream backpressure      the sweep waits; no record lost
======================== ===================================================

Results of an aborted or failed test keep what was written before its end
(9.5 says when each is written); nothing is written at the abort edge A
itself (no COUNT, MW, SUM, LSB, DNL or summary, even where A is the edge at
which it would be written), and RESULT_VALID stays 0, also for an abort at
the DONE edge. A record whose push falls on A is pushed and delivered.

12. Configuration and status (csr)
==================================

12.1 Avalon-MM
--------------

``oxbow_avmm_slave`` (USE_WAIT = 0). Transfers are taken from the third edge
after ``rst_ni`` rises (section 5). One access a cycle, read latency one
with ``avs_readdatavalid_o``, unmapped reads 0, byte lanes merged into the
register. Reads see the registers as they were just before the accepting
edge.

12.2 Frozen configuration and commands
--------------------------------------

"Busy" is MEASURE or PROCESS. The configuration registers (CTRL fields, BITS
to INL_LIMIT) are the values the test uses; while busy a write to one of them
is ignored and sets EVENTS.IGNORED. A CTRL write with lane 0 enabled:

* not busy, START = 1: CTRL fields written at that edge, the test starts at
  that edge (S) with them; ABORT is ignored;
* not busy, START = 0: CTRL fields written;
* busy, ABORT = 1: the test aborts at that edge (A), no IGNORED;
* busy, ABORT = 0: ignored, IGNORED set.

A CTRL write with lane 0 disabled has no effect and sets no flag. A QUERY
write with lanes 0 and 1 enabled starts a query when not busy and no query
runs; otherwise it is ignored and sets IGNORED; a QUERY write without both
lanes has no effect and sets no flag. A write to BITS .. INL_LIMIT while busy
sets IGNORED whatever its lanes. Writes to EVENTS and IRQ_EN act while busy
as at any other time; writes to read-only and unmapped addresses have no
effect; none of these sets IGNORED. A value outside its
range *acts* as the nearest limit (the register reads back as written).

12.3 Register map
-----------------

Access: RO read-only; RW read-write; W write-only (reads 0); W1C write one to
clear. All results clear to 0 at a start edge.

====== ============ ======= ====== ========== =====================================
addr   name         bits    access reset      meaning
====== ============ ======= ====== ========== =====================================
0x00   ID           31:0    RO     0x4F410001 "OA", version 0.1
0x01   PARAM        7:0     RO     ADC_BITS
                    15:8    RO     FIFO_DEPTH
                    23:16   RO     48         record width
0x02   CTRL         0       W      n/a        START
                    1       W      n/a        ABORT
                    2       RW     0          STREAM_EN
                    3       RW     0          CHOP_EN
                    5:4     RW     0          FAMILY: 0 binary, 1 split, 2
                                              Vcm-based, 3 acts as binary
0x03   BITS         3:0     RW     ADC_BITS   n, acts in 6 .. ADC_BITS
0x04   SPLIT_POS    3:0     RW     4          S, acts in 1 .. n - 1
0x05   OSR_LOG2     4:0     RW     8          acts in 6 .. 16
0x06   PH_CYC       3:0     RW     2          acts in 2 .. 15
0x07   GAP_CYC      3:0     RW     1          acts in 1 .. 7
0x08   SW_GAP       3:0     RW     2          acts in 1 .. 15
0x09   SETTLE_CYC   7:0     RW     16         acts in 1 .. 255
0x0A   DNL_LIMIT    15:0    RW     0x0080     Q8.8 LSB (0.5)
0x0B   INL_LIMIT    15:0    RW     0x0100     Q8.8 LSB (1.0)
0x0C   STATUS       2:0     RO     0          state (6.1)
                    5:4     RO     0          cause: 0 none, 1 OVERRANGE, 2
                                              GAIN_ERROR, 3 ABORTED
                    11:8    RO     0          q of the current measurement:
                                              0 from S, q from E0(q), an
                                              abort at E0(q) = E3(q - 1)
                                              included
                    12      RO     0          BUSY
                    13      RO     0          QUERY_BUSY
                    14      RO     0          RESULT_VALID
0x0D   EVENTS       0       W1C    0          DONE: a test completed
                    1       W1C    0          ERROR: a test ended in ERROR
                    2       W1C    0          IGNORED: a write was ignored
                    3       W1C    0          QUERY_DONE
0x0E   IRQ_EN       3:0     RW     0          per EVENTS bit
0x0F   TEST_CYC     31:0    RO     0          edges since S (9.5), frozen at the
                                              end
0x10   LSB          31:0    RO     0          9.2
0x11   SUM          31:0    RO     0          9.1, signed
0x12   MAX_DNL      15:0    RO     0          DNL_out of the largest abs(DNL)
                    27:16   RO     0          its code
0x13   MAX_INL      15:0    RO     0          INL_out of the largest abs(INL)
                    27:16   RO     0          its code
0x14   SUMMARY      12:0    RO     0          MISSING: missing codes
                    16      RO     0          NONMONO
                    17      RO     0          DNL_FAIL
                    18      RO     0          INL_FAIL
                    19      RO     0          PASS
0x15   QUERY        11:0    RW*    0          code (write starts, 9.6)
                    16      RO     0          BUSY
                    17      RO     0          VALID
0x16   QUERY_DNL    15:0    RO     0          DNL_out of the queried code
                    19:16   RO     0          its record flags (bits 15:12)
0x17   QUERY_INL    15:0    RO     0          INL_out of the queried code
0x20   COUNT_Z      16:0    RO     0          count (8.4)
                    30      RO     0          MEASURED in this test
                    31      RO     0          OVR
0x21+j COUNT[j]     as 0x20 RO     0          MCT j, j < ADC_BITS
0x2D   COUNT_S2     as 0x20 RO     0          S' (split family)
0x30+t MW[t]        31:0    RO     0          MW_t, signed
0x40+t DNL[t]       31:0    RO     0          DNL_t, signed, 20 fraction bits
====== ============ ======= ====== ========== =====================================

Addresses 0x21 + j, 0x30 + t, 0x40 + t at or above ADC_BITS are unmapped.
Results are cleared at S; QUERY results are cleared at S as well.

12.4 Events and irq
-------------------

An event pulse at edge E sets its EVENTS bit at E + 1 (DONE: the DONE edge;
ERROR: the ERROR edge; IGNORED: the ignored write's edge; QUERY_DONE:
``W + QUERY_CYC``). An event and a W1C clear at the same edge leave the bit
set. ``irq_o`` is the OR of ``EVENTS & IRQ_EN`` registered: it rises one edge
after the bit and falls one edge after the clear.

13. Timing figures
==================

At the defaults (n = 10, OSR_LOG2 = 8, PH_CYC = 2, GAP_CYC = 1, SW_GAP = 2,
SETTLE_CYC = 16, no chopping, no stream): ``P = 6``, ``T_meas = 2 (2 + 16) +
1 + 256 * 6 = 1,573``, PROCESS ``10 + 1 + 34 (K + 1) + 1,024 + 3``:

============ ==== ==== ================== ===================================
family       Nm   K    TEST_CYC           time
============ ==== ==== ================== ===================================
binary       11   10   1 + 17,303 + 1,412 18,716 cycles = 374.3 us
split        12   10   1 + 18,876 + 1,412 20,289 cycles = 405.8 us
Vcm-based    10   9    1 + 15,730 + 1,378 17,109 cycles = 342.2 us
============ ==== ==== ================== ===================================

All three are within the target of 23,040 cycles (460.8 us). Chopping adds
``Nm * CHOP_RST_CYC`` (48 for split). At 12 bits (split) the test takes
26,577 cycles.

Path lengths at 20 ns: the divider's 33-bit compare and subtract, the
sweep's 46-bit accumulate and the query's 46-bit shift-and-add are one adder
each per cycle; the weighted sum is one 32-bit add of a shifted term per
cycle; the register read mux is 64 words of flops.

Implementation at the defaults (``make synth BLOCK=oxbow_adc_bist``, then
OpenSTA on that netlist before placement with the block's constraints, ideal
clock, data pins only since the reset nets are not yet buffered): 18,520
cells, 2,025 flops, 261,428 µm²; worst setup slack +8.04 ns at the slow
corner (a bus write through the sequencer's next state into the switch
drive, with the 30 % input delay), +10.26 ns from flop to flop (the weighted
sum); worst hold slack +0.02 ns at the fast corner (the synchronizer flops).
Placement, routing and the fast-corner setup check have not been run.

14. Accuracy and the choice of OSR
==================================

The zero measurement's quantization error enters every width equally, a
pure gain error that the endpoint LSB removes. Each MCT count is within one
count of its value (8.3): ``|e_t| < 8 / M`` LSB. The INL error at code c from
``e_t`` is ``e_t (n_t(c) - (c - 1) cnt_t / D)``, whose coefficient is within
+-1 because the codes of index t repeat with period ``2^(t+1)``. Hence the
worst INL error is below ``K * 8 / M`` LSB: 0.31 LSB at M = 256, n = 10
(0.375 at 12 bits), against the target of 0.6; with quantization errors that
are not aligned the rms is well below 0.1 LSB, against 0.25. M = 128 would
give a bound of 0.625, so OSR_LOG2 = 8 is the smallest default with a
guaranteed bound. Comparator noise of 0.25 LSB rms per decision adds about
``0.25 / sqrt(M) = 0.016`` LSB per width. The fixed-point rounding adds less
than ``2^n * 2^-21`` LSB (0.002 at 12 bits) through the 20 fraction bits of
DNL_t and the exact INL accumulation. Records round to 1/256 LSB. The
IADC's range (``|x| < V_FB`` = 4 ideal LSB, less the offset) bounds each
width: a width of more than about 3.5 LSB is reported as overrange.

15. Test plan and model
=======================

15.1 The model
--------------

Written from this specification by someone other than the designer: a SAR
ADC with random capacitor mismatch (and one 3-sigma worst case) for each
family, its exact transition levels by an exhaustive search (the true DNL
and INL, endpoint through T(1) and T(2^n - 1)), and the IADC of 8.3 driven by
the block's ``dut_sw_o``, ``dut_sample_o``, phases, reset, feedback and chop
outputs, returning ``iadc_cmp_i``. It predicts every COUNT, MW, SUM, LSB,
DNL, record, summary, query and TEST_CYC in this fixed point and checks at
every edge: phi1 and phi2 never together, GAP_CYC between them; no switch
with two controls, every change through open for SW_GAP cycles; ``dut_test_o``
only in MEASURE and every DAC and IADC output of section 4 (``dut_*``,
``iadc_*``) at its reset value during reset and after an abort edge.

15.2 Tests
----------

================== ==========================================================
test               what it checks
================== ==========================================================
csr_regs           reset values, ID, PARAM, RW/RO/W/W1C, byte lanes,
                   unmapped reads 0, clamps of 12.3
exact_binary       >= 200 mismatch instances, every register and record
exact_split        equal to the model; at BITS 6, 10, 12 (ADC_BITS 12 and
exact_vcm          the parameter at 6 and 10), SPLIT_POS varied
inl_accuracy       defaults, each family: INL error against the true
                   characteristic <= 0.25 LSB rms and <= 0.6 LSB worst over
                   all instances, misses printed
test_time          defaults, 10 bits, no stream: TEST_CYC equal to 9.5 and
                   <= 23,040 for each family
chop               CHOP_EN: counts and results equal to the model
overrange          an instance with a width beyond the IADC range: OVR,
                   ERROR/OVERRANGE, test mode off at E3
gain_error         counts giving SUM <= 0: GAIN_ERROR at G, no records
cmp_stuck_high     comparator held 1, then 0: OVERRANGE of measurement 0
cmp_stuck_low
abort_every_state  abort in every step of MEASURE (each 6.2 step, chop
                   halves) and of PROCESS (sum, each division, sweep with
                   and without stalls), and in IDLE, DONE, ERROR: outputs
                   at reset values at the abort edge, ABORTED or no effect
reset_every_state  reset in the same points; outputs at reset values at
                   once, IDLE after release, next test exact
cfg_write_busy     writes of every configuration register, CTRL without
                   ABORT, START and QUERY while busy: ignored, IGNORED set
stream_throttle    random ready patterns, FIFO_DEPTH 2 and 16: every record
                   in order, none lost, sop/eop, TEST_CYC with stalls
query_codes        random and edge codes after a test equal to the records;
                   query while busy and while a query runs ignored
random_bus         random reads and writes throughout every test
================== ==========================================================

Configurations: ADC_BITS 6, 10 (default), 12; FIFO_DEPTH 2 and 16.

16. Assertions and formal properties
====================================

Concurrent SVA in each module (off under SYNTHESIS): top: ``dut_test_o``
only in MEASURE, every DAC and IADC output at its reset value from an abort
edge, RESULT_VALID rising only into DONE; seq: state legal, conversion and
processing results only in their steps; sw_drive: each bit one-hot or open,
a bit taking a level was open for SW_GAP cycles before, targets always a
reference level, no load while a move is pending, outputs at reset values
with test mode off; iadc_ctrl: phases never together, GAP_CYC apart, reset
only outside phases, chop changes only in reset; divider: quotient bits
exact (``q * b + r = a``, ``r < b``) at done; dsp: the test's configuration
copy equal to the frozen configuration while processing, codes in order;
stream: no push when full, a valid record held until taken; csr: a start
and an abort taken by seq at their edge, QUERY_DONE ending a running query,
no query while busy, configuration stable while busy (readdatavalid one
cycle after a read is checked in ``oxbow_avmm_slave``).

Formal (SymbiYosys), each also as concurrent SVA in simulation: phases never
overlap and are GAP_CYC apart; every bottom-plate change passes through open
for SW_GAP cycles (and no switch has two controls); test mode is off in every
state but MEASURE (with every switch open and the sample switch open).

17. Known limits
================

* The code-width mapping holds while every width is positive. With a width
  at or below zero the block still reports widths, DNL, INL and the missing
  and non-monotonic flags of the linear DAC model; the real SAR then skips
  codes and its characteristic differs from the mapping, so the INL accuracy
  figure of section 14 does not apply to such an instance.
* The IADC range is +-4 ideal LSB per width (section 14).
* The comparator must settle within one clock cycle after phi2 falls at
  PH_CYC = 2, GAP_CYC = 1 (section 5); larger PH_CYC or GAP_CYC give more.
* Test results are stated in the README with the make targets that measured them; section 18 holds the layout and gate-level runs.

18. Layout and gate level
=========================

What was run, at the defaults, with the stock OpenROAD flow on IHP SG13G2
(``flow/oxbow_adc_bist/config.mk``: 45 % utilization, density 0.60, hold
repaired to 50 ps; ``flow/oxbow_adc_bist/constraint.sdc``: clk_i at 20 ns,
30 % input and output delays on every port). The layout (``make pnr``) ran on
a copy of commit 37e6fd1 on four cores; the RTL, flow settings and formal
harnesses of that commit are those of d72c9ef, on a copy of which the
gate-level runs were made.

================================== ============================================
figure                             measured (make target)
================================== ============================================
cells after synthesis              18,520 cells, 2,025 flops, 261,428 µm²
                                   (``make pnr``, ``synth_stat.txt``)
after clock tree synthesis         18,054 instances, 45.9 % utilization
                                   (``make pnr``, ``4_1_cts.json``)
after global routing, estimated    17,971 nets, no overflow; worst setup
parasitics                         slack +3.735 ns, hold +0.080 ns, TNS 0
                                   (``make pnr``, ``5_1_grt.json``)
detailed routing, extracted        not finished when this section was
parasitics, pnr-check              written (see below)
gate level, synthesized netlist    ``make gl-test``: PASSED
gate level, routed ``6_final.v``   not run (no routed netlist yet)
================================== ============================================

The detailed router's first pass ended with 18,796 violations to repair (the
global route had no overflow on any layer), and its repair passes were
running when this section was written; ``make pnr-check`` (clock period,
routing, DRC, setup and hold at the slow and fast corners on the extracted
parasitics) and the routed netlist's ``make gl-test`` have therefore not been
run, and the layout figures above are the flow's own estimates, not a
sign-off.

``make gl-test`` runs ``tests/oxbow_adc_bist/gl/tb_gl_reset.sv`` in Icarus on
the PDK's cell models without timing (``-gno-specify``): every flop and input
starts at X; at every reset assertion, before any clock edge, every output of
section 4 is at its reset value (``dut_test_o`` 0, every switch open,
``dut_sample_o`` 0, ``iadc_rst_o`` 1, phases, feedback and chop 0, stream and
bus outputs 0, ``irq_o`` 0), and the outputs stay known. After release it
reads ID, PARAM, an unmapped address and the zeroed results; with the
comparator stuck high at OSR_LOG2 6 the test ends in ERROR (OVERRANGE) at
``S + 1 + T_meas`` (edge 422 after S) with COUNT_Z = M with MEASURED and OVR,
TEST_CYC, EVENTS.ERROR and ``irq_o`` as specified; an abort and a reset
inside the conversion release test mode at their edge. The phases, the
one-hot references, the open gap of every level change and ``dut_test_o``
against the bench's own timeline are checked every cycle. The top tests
exact_binary (200 mismatch instances, 8,800 registers and 91,200 records
equal to the model) and abort_every_state (237 interruption points) then ran
on the netlist flattened over the Liberty cells in Verilator, with the
port-level electrical rule checker bound to the netlist's top
(``tests/oxbow_adc_bist/gl/build.args``): 0 rule violations and 0 pin
mismatches against the model.

Not run: cell delays and timing checks in simulation, the unit-level cover
checkers (no units in the flat netlist), and any configuration but the
defaults.
