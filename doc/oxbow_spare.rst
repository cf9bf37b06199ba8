=====================================
oxbow-spare block specification
=====================================

:Block: ``oxbow_spare``
:Clock: one clock, ``clk_i``, 50 MHz (20 ns), IHP SG13G2
:Version: 1.1 (ID register ``0x4F53_0101``)

.. contents::
   :depth: 2

1. Overview
===========

oxbow-spare is the spare-AFE isolation and bypass controller of the oxbow
family, a companion of oxbow-monitor that is usable alone. It carries out the
second repair stage of "Applying IJTAG-Compatible Embedded Instruments for
Lifetime Enhancement of Analog Front-Ends of Cyber-Physical Systems", section
VI with its Figure 9: when recalibration has reached its range limit, the aged
front-end is isolated and bypassed by a spare (the figure's scenario keeps two
spares per IP).

``NUM_CH`` primary analog front-ends (AFEs) share a pool of ``NUM_SPARE``
spares. On a spare request the controller powers a free spare, lets it warm
up, connects it to the aged channel's sensor, lets it settle, and at the
handover strobe, a fixed phase of the servo cycle, breaks the primary's
output from the channel's output node, waits a dead time and makes the
spare's output onto it; then it isolates the primary's input and powers the
primary down. A restore runs the mirror sequence; a spare that faults while
serving is replaced by another spare through the same handover.

::

     sync_i        spare_req_i   Avalon-MM            spare_fault_i
       |               |            |                      |
  +----v-------+  +----v---------+  |                +-----v--------+
  | sync_point |  | request_     |<-+-- commands ----| spare_pool   |
  | sync cell, |  | queue        |  |                | health, map, |
  | strobe,    |  | FIFO, wait   |  |   +--------+   | allocation   |
  | timeout    |  | set, checks  |  +-->| csr    |   +--+--------^--+
  +----+-------+  +----+-----^---+      | regs,  |      | map    | commit,
       | strobes       | head |  pop,   | shadow,|      | alloc, | retire
       |               | wait |  park   | events |      | move   |
       |          +----v-----+--------+ +---+----+      |        |
       +--------->| sequencer          |<---|-----------+        |
                  | one job at a time  |----|--------------------+
                  +---------+----------+    | timing, enable, force
                            | seq_t         | irq_o
                  +---------v----------+
                  | switch_drive       |<-- pool (map)
                  | registered controls|
                  +---------+----------+
                            |
   pri_in_iso_o pri_out_iso_o pri_pwr_dn_o sp_pwr_en_o sp_in_* sp_out_*
   ================ analog switch network (supplied) ====================

Switch network of one channel c (primary P_c, spares S_0 .. S_n-1)::

   sensor c ---+--[pri_in_iso]--- P_c ---[pri_out_iso]---+--- output node c
               |                 (pri_pwr_dn)             |
               +--[sp_in_sel[s][c]]-- S_s --[sp_out_sel[s][c]]--+
                                    (sp_pwr_en[s])

=================== ===========================================================
unit                role
=================== ===========================================================
oxbow_spare_pkg     limits, derived constants, enums, structs, register map
sync_point          sync synchronizer and edge detector, handover strobe,
                    sync-missing timeout, free-running reference (section 6)
sequencer           job dispatch, step timing, strobe wait (section 7)
switch_drive        the registered analog controls, only driver (section 8)
request_queue       FIFO of requests and commands, wait set, command checks,
                    per-channel state (section 9)
spare_pool          spare health, channel-to-spare map, allocation, move
                    request (section 10)
csr                 register map behind the Avalon-MM slave front end, shadow
                    and active timing banks, sticky events, irq (section 13)
oxbow_avmm_slave    Avalon-MM slave front end: lane mask, read latency one,
                    unmapped reads 0, no wait states here (shared, with
                    ``oxbow_avmm_pkg``, ``rtl/common``)
oxbow_sync_cell     two-flop synchronizer (wrapper, ``rtl/common``)
oxbow_rst_sync      reset synchronizer (wrapper, ``rtl/common``)
oxbow_ram_1r1w      request FIFO storage (wrapper, flops)
=================== ===========================================================

Only ``sync_point`` measures the servo phase and only ``sequencer`` counts
step times; only ``switch_drive`` drives the analog controls.

2. Parameters and derived constants
===================================

``NUM_CH`` and ``NUM_SPARE`` are parameters of the top module
``oxbow_spare`` and are passed to every unit, so two instances with different
configurations can sit in one design. The package types are sized to the
maxima. ``oxbow_spare`` stops elaboration when a parameter is out of range.

=========== ======= =========== ================================================
parameter   default legal range meaning
=========== ======= =========== ================================================
NUM_CH      16      1..16       primary AFE channels
NUM_SPARE   2       1..4        spares in the pool
=========== ======= =========== ================================================

================ =================================== ==========================
constant         definition                          value (defaults)
================ =================================== ==========================
CH_W, SP_W       index widths at the maxima          4, 2
TIME_W           width of the timing registers       20 (20.97 ms at 50 MHz)
QUEUE_DEPTH      smallest power of two >=            32
                 NUM_CH + NUM_SPARE, at least 2
SYNC_LAT         sync sample edge to acting edge     2
STROBE_LEAD      strobe flop rise to switchover edge 2
DONE_OFS_C       switchover edge + DEADTIME to done  3
DONE_LAT_C       done-latency bound constant         5
DONE_LAT_MIN_C   shortest request to done, less      6
                 WARMUP + SETTLE + DEADTIME
================ =================================== ==========================

Timing registers (section 13), all in ``clk_i`` cycles, 20 bits:

============== ======= ======= =============================================
register       reset   minimum meaning
============== ======= ======= =============================================
WARMUP         64      1       new source powered to its input connected
SETTLE         32      1       input connected to the earliest strobe wait
DEADTIME       4       1       break to make of the output node
HANDOVER_OFS   128     8       sync sample edge to switchover edge (H)
SYNC_TIMEOUT   30,000  16      reference to free-running reference (T)
============== ======= ======= =============================================

A shadow value under its minimum acts as the minimum (it is clamped when the
active bank is loaded; the register reads back as written). The reset values
keep a replace at 106 cycles (2.12 µs) plus at most one sync period, cheap
to simulate; SYNC_TIMEOUT
resets above the 25,000-cycle free-run period of oxbow-monitor, so a system
whose monitor free-runs is still reported as missing sync. The host must keep
``SYNC_TIMEOUT > HANDOVER_OFS``; otherwise the free-running reference cancels
each strobe before it is given (6.4). HANDOVER_OFS = 128 places the
switchover before oxbow-monitor's slot 0 connect (its SYNC_OFS = 256), the
quiet part of its frame.

3. Ports
========

Every output is driven by a flop and none depends combinationally on an
input; ``avs_waitrequest_o`` is tied low. Control polarity: 1 isolates,
powers down, powers up or selects as named.

===================== ===== ==================== ======= ======================
port                  dir   width                reset   meaning
===================== ===== ==================== ======= ======================
clk_i                 in    1                            50 MHz clock
rst_ni                in    1                            asynchronous reset,
                                                         low
sync_i                in    1                            servo sync pulse,
                                                         asynchronous, high
                                                         for >= 2 cycles
spare_req_i           in    NUM_CH                       spare request levels
                                                         (oxbow_monitor
                                                         ``spare_req_o``),
                                                         synchronous to clk_i
spare_fault_i         in    NUM_SPARE                    spare reported bad,
                                                         asynchronous level
avs_address_i         in    6                            word address
avs_read_i            in    1                            read strobe
avs_write_i           in    1                            write strobe
avs_writedata_i       in    32                           write data
avs_byteenable_i      in    4                            byte lanes of a write
avs_readdata_o        out   32                   0       read data, latency 1
avs_readdatavalid_o   out   1                    0       read data valid
avs_waitrequest_o     out   1                    0       always 0
irq_o                 out   1                    0       level interrupt
pri_in_iso_o          out   NUM_CH               0       primary c's input
                                                         isolated from its
                                                         sensor
pri_out_iso_o         out   NUM_CH               0       primary c's output
                                                         isolated from output
                                                         node c
pri_pwr_dn_o          out   NUM_CH               0       primary c powered
                                                         down
sp_pwr_en_o           out   NUM_SPARE            0       spare s powered
sp_in_en_o            out   NUM_SPARE            0       spare s input
                                                         connected
sp_in_sel_o           out   NUM_SPARE x NUM_CH   0       one-hot channel whose
                                                         sensor spare s sees,
                                                         packed ``[s][c]``
sp_out_en_o           out   NUM_SPARE            0       spare s output
                                                         connected
sp_out_sel_o          out   NUM_SPARE x NUM_CH   0       one-hot output node
                                                         spare s drives,
                                                         packed ``[s][c]``
===================== ===== ==================== ======= ======================

``sp_in_sel_o[s]`` has exactly one bit set when ``sp_in_en_o[s]`` is 1 and is
zero when it is 0; the same for ``sp_out_sel_o`` and ``sp_out_en_o``. Output
node c is *driven by* the primary when ``pri_out_iso_o[c] = 0`` and by spare s
when ``sp_out_en_o[s] && sp_out_sel_o[s][c]``. The reset state is every
primary connected and powered, every spare off and disconnected.

4. Clocking and reset
=====================

Time is counted in rising edges of ``clk_i``. "X changes at edge n" means its
flop takes the new value at edge n; a monitor sampling just before each edge
sees it first at edge n + 1. A pulse "high from edge n" is high between edges
n and n + 1.

Reset. ``rst_ni`` asserts asynchronously: every control flop takes its reset
value at once, so every analog control is at its reset state (section 3)
while ``rst_ni`` is low, whatever step the sequencer was in. The release
passes ``oxbow_rst_sync`` (two flops): the internal reset releases just after
the second rising edge after ``rst_ni`` rises, so the third edge is the first
at which the block's flops can change (edge E_rst below). After release: the
timing registers and CTRL hold their reset values, the queue, the wait set
and the map are empty, no spare is faulty or retired, the sequencer is IDLE,
and the sync point has no phase (6.2). A fault input that is high at release
is seen as a new fault three edges later (10.2). The request FIFO storage is
datapath without reset; nothing reads an entry before it is written.

Sync. ``sync_i`` passes ``oxbow_sync_cell`` (two flops) and a rising-edge
detector in ``sync_point``. The sync's sample edge, **t = 0**, is the edge at
which the synchronizer's first flop captures a 1 after a 0. The second flop
holds the 1 from edge 1, and ``sync_point`` acts on the sync at its acting
edge **t = SYNC_LAT = 2**. Testbenches drive ``sync_i`` synchronously, so t =
0 is defined; in silicon an asynchronous sync carries the usual one-cycle
sampling uncertainty, and every figure below is exact from the edge that
samples it.

``spare_req_i`` comes from flops of the same clock (oxbow_monitor's
``spare_req_o``), but oxbow_monitor's own reset clears it at any point of a
cycle and no document makes the two blocks share a reset. One register per
bit (``spare_req_q`` in ``oxbow_spare``, reset with the block) is its only
reader: every flop of the queue sees that register, so all of them see one
value of a request at each edge. A request high before edge n is seen by the
queue from edge n + 1. ``spare_fault_i`` is asynchronous and passes one
``oxbow_sync_cell`` per spare. The Avalon-MM master is reset with ``rst_ni``
(Avalon Interface Specifications, section 2.8, one associated reset per
interface): ``avs_*`` are used unregistered.

5. Units and internal interfaces
================================

All units share the synchronized reset. ``seq_t``, ``map_entry_t``,
``spare_state_t``, ``timing_t``, ``cmd_t`` and ``cmd_status_t`` are the
package's packed structs. "reg" marks a flop output, "comb" logic of flops
only (no path from a block input). The longest paths are the dispatch path of
7.2 (FIFO read multiplexer, the four-spare priority pick, the rank decision,
into the queue's pointer and bit updates), the 16-channel lowest-index pick of
the queue and the 20-bit equality compares of the counters; no divider, no
adder wider than 20 bits.

============================== ========== ======= ====================================
signal                         from       kind    meaning
============================== ========== ======= ====================================
timing_active (timing_t)       csr        reg     active timing bank, clamped (13.2)
ctrl_enable, ctrl_force        csr        reg     CTRL.ENABLE, CTRL.FORCE
auto_mask [NUM_CH]             csr        reg     AUTO_MASK
cmd_valid, cmd (cmd_t)         csr        reg     a host command, high from the CMD
                                                  write edge for one cycle
fault_clr [NUM_SPARE]          csr        reg     FAULT W1C bits, one cycle from the
                                                  write edge
sync_strobe, free_strobe       sync_point reg     handover strobes (6.3, 6.4)
sync_missing                   sync_point reg     live sync-missing state
sync_missing_ev, sync_early_ev sync_point reg     event pulses
seq (seq_t)                    sequencer  reg     state, job kind, channel, new and
                                                  old spare
head_pop, park_valid, park_ch, sequencer  comb    dispatch decisions, acting at the
wait_take, retire_valid,                          coming edge in queue and pool
retire_idx
done_ev, no_spare_ev,          sequencer  reg     event pulses
forced_ev
head_valid, head (cmd_t)       queue      comb    oldest queued entry
wait_valid, wait_ch            queue      comb    lowest channel waiting for a spare
ch_state [NUM_CH]              queue      comb    per-channel state (9.4)
retire_queued [NUM_SPARE]      queue      reg     a RETIRE of spare s is queued
cmd_status (cmd_status_t)      queue      reg     result of the last command (9.3)
cmd_err_ev                     queue      reg     event pulse
spare_map [NUM_CH]             pool       comb    per channel: served, unhealthy,
(map_entry_t)                                     spare (from pool_state)
pool_state [NUM_SPARE]         pool       reg     per spare: serving, faulty,
(spare_state_t)                                   retired, in_seq, channel
alloc_valid, alloc_idx         pool       comb    lowest free healthy spare (10.1)
move_valid, move_ch, move_old  pool       comb    a channel to move off an unhealthy
                                                  spare (10.3)
fault_ev                       pool       reg     event pulse
============================== ========== ======= ====================================

``pool_state.in_seq`` is comb from the pool's flops and ``seq``. Event pulses
are high for one cycle from the edge of their event and are gathered into
``events[EV_W-1:0]`` at the positions of the EVENTS register.

6. Sync point
=============

6.1 References
--------------

A *reference* is an instant of the servo cycle from which the handover strobe
is timed. Its reference edge R is the sample edge of an accepted sync (a real
reference) or a computed edge while sync is missing (a free-running
reference). At a reference's acting edge R + 2 the sync point loads its phase
counter and takes ``H = HANDOVER_OFS`` and ``T = SYNC_TIMEOUT`` from the
active bank; both hold for that reference. A new reference cancels a strobe
of the previous one not yet given. A strobe due at the new reference's acting
edge is cancelled.

6.2 Acceptance
--------------

A sync (a rising edge of the synchronized ``sync_i``) with sample edge s acts
at s + 2. With R, H the current reference:

* no phase (after reset, until the first accepted sync): accepted;
* sync missing (6.4): accepted, sync missing clears at s + 2;
* otherwise accepted iff ``s >= R + H`` (at or after the current reference's
  switchover edge); an earlier sync is ignored and ``sync_early_ev`` pulses
  from s + 2. Timing is untouched.

An accepted sync's sample edge becomes the new R.

6.3 Handover strobe
-------------------

For every real reference, ``sync_strobe`` is high from edge R + H - 2 for one
cycle. The sequencer acts on it at R + H - 1 and ``switch_drive`` changes the
output controls at the **switchover edge X = R + H**. H >= 8 keeps the strobe
after the acting edge. Strobes of consecutive references with the same H are
exactly the sync period apart: zero cycles of variation.

6.4 Sync missing and the free-running reference
-----------------------------------------------

If no sync is accepted with acting edge in R + 3 .. R + T + 2, the edge
R + T + 2 is the acting edge of a free-running reference R' = R + T (a sync
acting at R + T + 2 wins and is a real reference). At that edge
``sync_missing`` rises if it was low and ``sync_missing_ev`` pulses. Further
free-running references follow every T' cycles (T' taken at each). Each gives
``free_strobe`` from R' + H' - 2 for one cycle; ``sync_strobe`` is never given
while sync is missing. After reset the first reference is a phaseless one
with acting edge E_rst (section 4): it gives no strobe, and its timeout leads
to the first free-running reference, acting at E_rst + T.

::

   t:  0   2            H-2 H-1 H              T  T+2
       |   |             |   |  |              |   |
  sync ^   acting edge   strobe |              |   free-running reference
           (H, T taken)      |  switchover X   |   (if no sync accepted)
                         sequencer acts

7. Handover sequencer
=====================

7.1 Sources and steps
---------------------

Every job moves channel c from an *old source* O to a *new source* N:

========= =============== ============== =======================================
job       O               N              when
========= =============== ============== =======================================
REPLACE   primary c       spare new_sp   auto request or REPLACE(c) command
RESTORE   spare old_sp    primary c      RESTORE(c) command
MOVE      spare old_sp    spare new_sp   the spare serving c is faulty or
                                         retired and a spare is free (10.3)
========= =============== ============== =======================================

The sequencer state ``seq.state`` walks these steps; a timed step entered at
edge a is left at edge a + N (N its register value), a one-cycle step at a + 1.

=========== ========= =====================================================
step        duration  entered when / what the controls do
=========== ========= =====================================================
IDLE        --        no job; controls follow the map
WARMUP      WARMUP    dispatch: N powered
SETTLE      SETTLE    N's input connected to sensor c
WAIT        >= 1      first edge with a strobe (7.3) leaves to DEAD
DEAD        DEADTIME  O's output released from node c (the break)
OUT         1         N's output onto node c (the make)
ISO_IN      1         O's input released from sensor c
PWR_DN      1         O powered down
DONE        1         nothing changes; the edge leaving DONE updates the map
                      and returns to IDLE (the done edge)
=========== ========= =====================================================

Controls of the job's sources per step (1 = powered, connected), as held from
one edge after the step is entered (``switch_drive`` registers them):

=========== ====== ===== ====== ====== ===== ======
step        N pwr  N in  N out  O out  O in  O pwr
=========== ====== ===== ====== ====== ===== ======
WARMUP      1      0     0      1      1     1
SETTLE      1      1     0      1      1     1
WAIT        1      1     0      1      1     1
DEAD        1      1     0      0      1     1
OUT         1      1     1      0      1     1
ISO_IN      1      1     1      0      0     1
PWR_DN      1      1     1      0      0     0
DONE        1      1     1      0      0     0
=========== ====== ===== ====== ====== ===== ======

For the primary: pwr = ``!pri_pwr_dn_o[c]``, in = ``!pri_in_iso_o[c]``,
out = ``!pri_out_iso_o[c]``. For spare s: pwr = ``sp_pwr_en_o[s]``, in =
``sp_in_en_o[s]`` with ``sp_in_sel_o[s]`` = one-hot c, out = ``sp_out_en_o[s]``
with ``sp_out_sel_o[s]`` = one-hot c (selects zero when off). A MOVE keeps the
primary isolated and powered down throughout.

WARMUP, SETTLE and DEADTIME of a job are copied from the active bank (as held
just before the dispatch edge) at the dispatch edge; the job runs on its copy.

7.2 Dispatch
------------

At an edge at which the sequencer is IDLE (held before the edge) and
``ctrl_enable`` is 1, it starts at most one job, first match wins:

==== ============================================== ==============================
rank condition                                      action at this edge
==== ============================================== ==============================
1    ``move_valid``                                 MOVE(move_ch, old = move_old,
                                                    new = alloc_idx) -> WARMUP
2    ``wait_valid && alloc_valid``                  REPLACE(wait_ch, new =
                                                    alloc_idx) -> WARMUP;
                                                    ``wait_take``
3    head REPLACE(c), ``alloc_valid``               REPLACE(c, new = alloc_idx)
                                                    -> WARMUP; ``head_pop``
4    head REPLACE(c), no spare                      ``head_pop``, ``park`` c into
                                                    the wait set; NO_SPARE event
5    head RESTORE(c)                                RESTORE(c, old = map[c].spare)
                                                    -> WARMUP; ``head_pop``
6    head RETIRE(s)                                 ``head_pop``, ``retire`` s
                                                    (10.2); stays IDLE
==== ============================================== ==============================

With ``ctrl_enable`` = 0 no job starts; a running job completes. A job
finishing at its done edge d can be followed by a dispatch at d + 1 at the
earliest (the pool and queue are updated at d).

7.3 Strobe wait and forced handover
-----------------------------------

In WAIT the sequencer leaves for DEAD at the first edge at which it samples
``sync_strobe = 1``, or ``free_strobe = 1`` with ``ctrl_force = 1`` (a forced
handover, FORCED event from that edge). While sync is missing and FORCE is 0
it waits indefinitely; it never switches at an unknown phase.

7.4 Abort
---------

At an edge in WARMUP, SETTLE or WAIT at which the new spare is unhealthy
(``pool_state[new_sp].faulty``, held before the edge; a spare cannot be
retired during a job, 7.2 rank 6), the job is abandoned:
the sequencer goes to IDLE at that edge (abort wins over a strobe at the same
edge), and one edge later the controls follow the map again (N's power and
input off together; no output node has changed). An aborted REPLACE parks
its channel into the wait set (``park`` at the abort edge, no NO_SPARE event);
an aborted MOVE is offered again by the pool. A RESTORE has no spare as N and
is never aborted. From DEAD on, a job always completes.

7.5 Cycle table of a replace
----------------------------

r: the edge at which the queue enqueues the request (an auto request whose
pin the input register sampled at r - 1, section 4, or a command written at
r - 1). Sequencer idle, queue empty, a spare
free, sync present with period P. W, S, D the job's copies, R the accepted
sync's sample edge, H its offset, X = R + H.

================== ================================ ==========================
edge               what changes                     unit
================== ================================ ==========================
r                  REPLACE(c) written to the FIFO;  request_queue
                   ch_state c = QUEUED
r + 1 = d          dispatch: WARMUP, job latched,   sequencer
                   spare reserved (in_seq)
d + 1              ``sp_pwr_en_o[s]`` rises         switch_drive
d + W              SETTLE                           sequencer
d + W + 1          ``sp_in_en_o[s]``, sel c rise    switch_drive
d + W + S          WAIT                             sequencer
X - 2              ``sync_strobe`` rises            sync_point
X - 1              DEAD (first strobe sampled at    sequencer
                   an edge >= d + W + S + 1)
**X = R + H**      ``pri_out_iso_o[c]`` rises       switch_drive
                   (break)
X + D - 1          OUT                              sequencer
**X + D**          ``sp_out_en_o[s]``, sel c rise   switch_drive
                   (make); ISO_IN
X + D + 1          ``pri_in_iso_o[c]`` rises;       switch_drive, sequencer
                   PWR_DN
X + D + 2          ``pri_pwr_dn_o[c]`` rises; DONE  switch_drive, sequencer
X + D + 3          done edge: map c -> s, IDLE,     pool, sequencer
                   ch_state SPARED, ``done_ev``
X + D + 4          EVENTS.DONE set, DONE_CNT + 1    csr
X + D + 5          ``irq_o`` rises if IRQ_EN.DONE   csr
================== ================================ ==========================

Output node c is undriven from edge X to edge X + D: exactly DEADTIME cycles.
A restore and a move follow the same table with O and N of 7.1 (restore:
``pri_pwr_dn_o`` falls at d + 1, ``pri_in_iso_o`` falls at d + W + 1,
``sp_out_en_o`` of the old spare falls at X, ``pri_out_iso_o`` falls at
X + D, the old spare's input at X + D + 1 and power at X + D + 2).

Done latency. X is the first switchover edge with X - 1 >= d + W + S + 1,
i.e. X >= r + W + S + 3, and switchovers are P apart, so

    W + S + D + 6  <=  done - r  <=  W + S + D + P + **5**

DONE_LAT_C = 5 (``oxbow_spare_pkg``, PARAM[31:24]). Measured from the CMD
write edge of a REPLACE command, add 1; from the edge at which
oxbow_monitor's ``spare_req_o`` rises, add 2 (the input register's edge and
the enqueue edge). With sync missing and FORCE set, T
takes the place of P.

8. Switch drive
===============

Every control output is a flop that takes, at each edge, the value of a
function of ``seq`` and ``pool_state`` held before the edge, so a control
changes one edge after the step that calls for it:

* Steady values (no job, or not part of the running job): primary c isolated
  in and out and powered down iff some spare serves c; spare s powered with
  input and output selecting its channel iff it serves one, else all off.
* While ``seq.state != IDLE``: the job's O and N take the per-step values of
  7.1; every other primary and spare keeps its steady value.

The map changes only at the done edge, together with the return to IDLE, and
the DONE row equals the new steady values, so no control changes at the edge
after the done edge. After an abort the steady values return. Under reset
every flop is at its reset value (section 3).

9. Request queue
================

9.1 FIFO and ordering
---------------------

One FIFO of ``cmd_t`` entries (op, index) of depth QUEUE_DEPTH in
``oxbow_ram_1r1w``, with per-channel bits REPLACE-queued and RESTORE-queued,
a per-spare bit RETIRE-queued and the wait set (one bit per channel). A
channel has at most one entry or wait bit and a spare at most one RETIRE, so
the FIFO never overflows. Requests are served oldest first, age being the
enqueue order:

* At most one entry is written per edge. An accepted host command decided at
  that edge takes it; otherwise the lowest-numbered channel with an eligible
  auto request (fixed tie-break). A request not written waits for a later
  edge; with 16 channels rising together the last is written 16 edges after
  the first.
* Auto request of channel c eligible at an edge: ``spare_req_q[c]`` (the
  pin as the input register sampled it one edge before), ``AUTO_MASK[c]``
  and ch_state c = NORMAL (not served, not in the running
  job, not queued, not waiting), all held before the edge. So a request is
  never queued twice. oxbow_monitor's ``spare_req_o`` stays high until the
  host clears it (oxbow-monitor specification, section 7), so a served
  channel is not queued again, and after a restore it is queued again at once
  if its request is still high and AUTO_MASK is set.
* The head is read at the read pointer; ``head_pop`` advances it at the
  coming edge; a write and a pop at the same edge are both done.
* Wait set: ``park`` sets channel c's bit, ``wait_take`` clears the bit of
  ``wait_ch`` (the lowest set bit). Waiting requests left the FIFO head before
  anything now queued was written, so they are served first (7.2 rank 2),
  lowest channel first among themselves.

9.2 Commands
------------

``cmd_valid`` is high from the CMD write edge w; the queue decides at w + 1
with state held before w + 1; first failing check wins:

=========== ========================================= ======================
command     checks, in order                          result
=========== ========================================= ======================
REPLACE(c)  c >= NUM_CH                               ERR_INDEX
            c is the running job's channel            ERR_BUSY
            c queued (either kind) or waiting         ERR_QUEUED
            c served by a spare                       ERR_STATE
            otherwise                                 ACCEPTED, enqueued
RESTORE(c)  c >= NUM_CH                               ERR_INDEX
            c is the running job's channel            ERR_BUSY
            c queued (either kind) or waiting         ERR_QUEUED
            c not served                              ERR_STATE
            otherwise                                 ACCEPTED, enqueued
RETIRE(s)   s >= NUM_SPARE                            ERR_INDEX
            a RETIRE of s queued                      ERR_QUEUED
            s already retired                         ERR_STATE
            otherwise                                 ACCEPTED, enqueued
=========== ========================================= ======================

9.3 Command result
------------------

At w + 1 ``cmd_status`` takes {result, op, index}; an error result pulses
``cmd_err_ev`` from w + 1 (EVENTS.CMD_ERR set at w + 2). A rejected command
changes nothing else.

9.4 Per-channel state
---------------------

ch_state (``ch_state_e``, 4 bits), first match wins:

===== ================= ======================================================
code  name              condition
===== ================= ======================================================
3     REPLACING         running job REPLACE on c
7     RESTORING         running job RESTORE on c
8     MOVING            running job MOVE on c
6     RESTORE_QUEUED    a RESTORE(c) is queued
1     QUEUED            a REPLACE(c) is queued
2     NO_SPARE          c is in the wait set
5     SPARED_FAULTY     served by a faulty or retired spare (a move is due)
4     SPARED            served by a healthy spare
0     NORMAL            on its primary, nothing pending
===== ================= ======================================================

10. Spare pool
==============

10.1 Allocation
---------------

Spare s is *free* when it is not serving, not faulty, not retired and not
``in_seq`` (the new or old spare of the running job). ``alloc_idx`` is the
lowest free spare, ``alloc_valid`` whether one exists (a priority pick over at
most four spares).

10.2 Health
-----------

* Fault: ``spare_fault_i[s]`` first sampled high at edge f (first synchronizer
  flop) sets ``faulty[s]`` at f + 2 and pulses ``fault_ev`` from f + 2 (only
  when ``faulty[s]`` rises). ``faulty`` is sticky.
* Clear: a FAULT write of 1 to bit s at edge w gives ``fault_clr[s]`` from w;
  at w + 1 ``faulty[s]`` clears unless the synchronized fault is high then.
* Retire: ``retire`` of s (7.2 rank 6) sets ``retired[s]`` at the dispatch
  edge; only reset clears it.
* Unhealthy = faulty or retired. A free spare that becomes unhealthy is no
  longer allocated; a serving one makes its channel SPARED_FAULTY.

10.3 Map and move
-----------------

The map is held per spare (``serving``, ``ch``), so a spare serves at most one
channel by construction (``ch`` is 0 when not serving); ``spare_map[c]`` is
derived from it. At the done edge
(the edge leaving DONE):

======= ===================================================
job     map update
======= ===================================================
REPLACE new_sp serves c
RESTORE old_sp stops serving
MOVE    old_sp stops serving, new_sp serves c, same edge
======= ===================================================

``move_valid`` is high when some serving spare is unhealthy and
``alloc_valid``; ``move_old`` is the lowest such spare and ``move_ch`` its
channel.

11. Rules the design guarantees
===============================

These four rules are what formal proves (14.2) and what the model checks at
every edge (15.3). They hold outside reset; under reset every control is at
its reset state, which satisfies them.

1. **One driver per output node.** For every channel c at every edge,
   ``drivers(c) = !pri_out_iso_o[c] + sum_s(sp_out_en_o[s] &&
   sp_out_sel_o[s][c]) <= 1``. ``drivers(c) = 0`` only in a dead window: a
   run of exactly DEADTIME consecutive cycles (the job's copy) from a break
   at a switchover edge X to the make at X + DEADTIME.
2. **Spare exclusivity and readiness.** For every spare s, ``sp_in_sel_o[s]``
   and ``sp_out_sel_o[s]`` are one-hot when their enable is 1 and zero when it
   is 0. ``sp_out_en_o[s]`` implies ``sp_pwr_en_o[s]``, ``sp_in_en_o[s]`` and
   ``sp_in_sel_o[s] == sp_out_sel_o[s]``; the input select does not change
   while the output is on. At a make edge of spare s, ``sp_pwr_en_o[s]`` has
   been high for at least WARMUP + SETTLE cycles and its input on the channel
   for at least SETTLE cycles (the job's copies). The same holds for a primary
   made onto its node by a restore (powered, input on).
3. **Switchovers only at the strobe.** Every break edge (``pri_out_iso_o[c]``
   rises or ``sp_out_en_o[s]`` falls) is X = R + H of a reference accepted
   as in 6.2 (real, or free-running with FORCE set at the sequencer's acting
   edge X - 1), and every make edge is X + DEADTIME of a break. No output
   select or isolate changes at any other edge. Zero cycles of variation.
4. **Primary powered down only after isolation.** ``pri_pwr_dn_o[c]`` rises
   only at an edge before which ``pri_out_iso_o[c]`` and ``pri_in_iso_o[c]``
   were already 1, and ``pri_pwr_dn_o[c] = 1`` implies both at every edge.
   Mirror: ``pri_out_iso_o[c]`` falls only when the primary is powered and its
   input connected (held before the edge).

12. Errors
==========

========================= ===================================================
case                      behaviour
========================= ===================================================
request, no spare free    at its dispatch turn the channel is parked:
                          ch_state NO_SPARE, EVENTS.NO_SPARE (irq if
                          enabled); it is served (7.2 rank 2) at the first
                          idle edge with a spare free, e.g. after a RESTORE
                          or a FAULT clear
serving spare faults      EVENTS.SPARE_FAULT; ch_state SPARED_FAULTY; MOVE to
                          the lowest free spare through a normal handover (at
                          a strobe, DEADTIME break-before-make); with none
                          free it stays on the faulty spare, flagged, until
                          one frees
new spare faults during   abort (7.4), channel parked, served by another
WARMUP/SETTLE/WAIT        spare if one is free
sync missing              EVENTS.SYNC_MISSING, STATUS.SYNC_MISSING; a job in
                          WAIT waits; with CTRL.FORCE = 1 it hands over at
                          the next free-running strobe (EVENTS.FORCED)
early sync                ignored, EVENTS.SYNC_EARLY (6.2)
command for a channel in  rejected, ERR_BUSY, EVENTS.CMD_ERR; other bad
the running sequence      commands likewise with their result code (9.2)
reset in any step         every control at its reset state at once: primaries
                          connected and powered, spares off and disconnected;
                          queue, wait set, map, faults and retires cleared
========================= ===================================================

13. Configuration and status (csr)
==================================

13.1 Avalon-MM
--------------

32-bit data, word address (6 bits), ``byteenable`` honoured on writes (each
lane written only when its bit is set; a W1C register clears only bits in
enabled lanes). Reads have a fixed latency of one cycle: a read sampled at
edge e gives ``avs_readdatavalid_o`` high and ``avs_readdata_o`` from e to
e + 1, with values as held just before e. ``avs_waitrequest_o`` is always 0.
Unmapped reads return 0; unmapped writes and writes to RO fields are ignored.
``avs_readdata_o`` is 0 when ``avs_readdatavalid_o`` is 0. A read and a write
in the same cycle is a protocol error (asserted in simulation). No read has a
side effect.

The bus side is the family's shared front end ``oxbow_avmm_slave`` with
``oxbow_avmm_pkg`` (``rtl/common``), built without wait states: it registers
the read data and ``avs_readdatavalid_o``, returns 0 for an address the csr
reports unmapped (above 0x14; CMD is write-only and reads 0), and hands the
csr each accepted write with its lane mask.

13.2 Shadow transfer
--------------------

The timing registers (access S) are written into a shadow bank and read back
from it. The active bank ``timing_active`` = clamp(shadow) (minima of
section 2) is loaded at every edge at which the sequencer is IDLE (held
before the edge) and holds while a job runs. A write at edge w lands in the
shadow at w and is active from the first such edge after w. A job uses the
active values held before its dispatch edge (7.1); H and T are taken per
reference (6.1).

13.3 Register map
-----------------

Access: RO read-only; RW read-write, acts at once; S shadowed; W write-only
(reads 0); W1C write one to clear.

==== ============ ======= ====== ========== ===================================
addr name         bits    access reset      meaning
==== ============ ======= ====== ========== ===================================
0x00 ID           31:16   RO     0x4F53     block identifier "OS"
                  15:8    RO     1          major version
                  7:0     RO     1          minor version
0x01 PARAM        7:0     RO     NUM_CH     channels
                  15:8    RO     NUM_SPARE  spares
                  23:16   RO     (32)       QUEUE_DEPTH
                  31:24   RO     5          DONE_LAT_C
0x02 CTRL         0       RW     1          ENABLE: dispatch jobs
                  1       RW     0          FORCE: hand over at free-running
                                            strobes while sync is missing
0x03 AUTO_MASK    15:0    RW     0          bit c: spare_req_i[c] queues a
                                            REPLACE(c); bits >= NUM_CH read 0
0x04 WARMUP       19:0    S      64         cycles
0x05 SETTLE       19:0    S      32         cycles
0x06 DEADTIME     19:0    S      4          cycles
0x07 HANDOVER_OFS 19:0    S      128        cycles, sync sample edge to
                                            switchover
0x08 SYNC_TIMEOUT 19:0    S      30000      cycles
0x09 CMD          1:0     W      --         op: 0 none, 1 REPLACE, 2 RESTORE,
                                            3 RETIRE
                  11:8    W      --         index: channel, or spare for
                                            RETIRE
0x0A CMD_STATUS   2:0     RO     0          result: 0 NONE, 1 ACCEPTED,
                                            2 ERR_INDEX, 3 ERR_BUSY,
                                            4 ERR_QUEUED, 5 ERR_STATE
                  9:8     RO     0          op of the last command
                  19:16   RO     0          index of the last command
0x0B EVENTS       0       W1C    0          DONE: a job completed
                  1       W1C    0          NO_SPARE: a request parked
                  2       W1C    0          SPARE_FAULT: a spare faulted
                  3       W1C    0          SYNC_MISSING
                  4       W1C    0          SYNC_EARLY
                  5       W1C    0          CMD_ERR: a command was rejected
                  6       W1C    0          FORCED: a forced handover
0x0C IRQ_EN       6:0     RW     0          interrupt enable per EVENTS bit
0x0D STATUS       3:0     RO     0          sequencer step: 0 IDLE, 1 WARMUP,
                                            2 SETTLE, 3 WAIT, 4 DEAD, 5 OUT,
                                            6 ISO_IN, 7 PWR_DN, 8 DONE
                  5:4     RO     0          job kind: 0 none, 1 REPLACE,
                                            2 RESTORE, 3 MOVE
                  11:8    RO     0          job channel
                  13:12   RO     0          job new spare
                  15:14   RO     0          job old spare
                  16      RO     0          SYNC_MISSING (live)
                  17      RO     0          BUSY: step != IDLE
                  23:20   RO     0          RETIRE queued, bit per spare
0x0E POOL         8s+7:8s RO     0          spare s: bit 0 serving, 1 faulty,
                                            2 retired, 3 in_seq, 7:4 channel
                                            (0 when not serving)
0x0F FAULT        3:0     W1C    0          faulty per spare (10.2)
0x10 MAP0         4c+3:4c RO     0          channel c = 0..7: bit 3 served,
                                            bit 2 unhealthy, 1:0 spare; 0 when
                                            not served
0x11 MAP1         4c+3:4c RO     0          channels 8..15 (c - 8)
0x12 CH_STATE0    4c+3:4c RO     0          ``ch_state_e`` of channels 0..7
0x13 CH_STATE1    4c+3:4c RO     0          channels 8..15
0x14 DONE_CNT     15:0    RO     0          completed jobs, mod 2^16
==== ============ ======= ====== ========== ===================================

Fields for channels >= NUM_CH and spares >= NUM_SPARE read 0, and in the
pool, map and state views a job field reads 0 when no job runs. A job's
unused spare field reads 0 as well (STATUS new spare of a RESTORE, old spare
of a REPLACE): ``seq`` holds 0 there.

Commands. A CMD write with lanes 0 and 1 both enabled and op != 0 issues one
command (``cmd_valid`` from the write edge); any other CMD write is ignored.
Outcome as 9.2 and 9.3.

Events. A unit's event pulse high from edge E sets its EVENTS bit at E + 1;
an event and a W1C clear of the same bit at the same edge leave it set.
DONE_CNT counts at the same edge. ``irq_o`` is the OR of (EVENTS & IRQ_EN) as
held just before the edge: it rises one edge after the bit that causes it and
falls one edge after the clear.

============== ==============================================================
event          pulse edge E
============== ==============================================================
DONE           the done edge
NO_SPARE       the park edge of a REPLACE at the head (not an abort)
SPARE_FAULT    f + 2, f the fault's first sample edge (10.2)
SYNC_MISSING   the acting edge of the first free-running reference (6.4)
SYNC_EARLY     the acting edge s + 2 of an ignored sync
CMD_ERR        w + 1, w the CMD write edge
FORCED         the edge the sequencer leaves WAIT on a free-running strobe
============== ==============================================================

14. Assertions and formal properties
====================================

14.1 Assertions (concurrent SVA in each module, off under SYNTHESIS)
--------------------------------------------------------------------

============== ===============================================================
unit           assertions
============== ===============================================================
sync_point     strobes one cycle wide; ``sync_strobe`` never while
               ``sync_missing``; ``free_strobe`` only while ``sync_missing``;
               no strobe in the phaseless state; outputs known
request_queue  no write when full; no pop when empty; at most one of
               REPLACE-queued, RESTORE-queued, waiting per channel; the entry
               count equals the number of queued bits; ``wait_take`` only with
               ``wait_valid``; ``park`` never sets a set bit; outputs known
spare_pool     a channel served by at most one spare; a retired bit never
               clears; ``alloc_idx`` names a free spare; no allocation of a
               faulty, retired or in_seq spare; map updated only at a done
               edge or reset; outputs known
sequencer      state legal; a timed step lasts exactly its copy; DEAD entered
               only from WAIT on a strobe (forced only with FORCE); one job at
               a time (dispatch only from IDLE); no abort from DEAD on;
               outputs known
switch_drive   rules 1, 2 and 4 of section 11 at its outputs; selects one-hot
               or zero and zero with the enable low; no control change at the
               edge after a done edge
csr            readdata 0 when not valid; waitrequest low; active bank
               changes only at idle edges and stays within its minima; in its
               front end ``oxbow_avmm_slave``: readdatavalid exactly one cycle
               after each read and never unasked, unmapped reads 0, no read
               and write together
oxbow_spare    rule 3 against ``sync_point``'s reference (break edge one edge
               after the sequencer takes a strobe); rule 1 dead window exactly
               DEADTIME
============== ===============================================================

14.2 Formal (SymbiYosys)
------------------------

Each property as an immediate assertion over registered history (harness
counters), and the same property as concurrent SVA run in simulation:

* rule 1: at most one driver per output node; an undriven run lasts exactly
  the job's DEADTIME;
* rule 2: selects one-hot or zero; a spare output on only when powered, input
  on the same channel, for at least WARMUP + SETTLE and SETTLE cycles;
* rule 3: a break only one edge after the sequencer leaves WAIT, which it
  does only on ``sync_strobe`` or on ``free_strobe`` with FORCE; the strobe
  exactly H - 2 edges after its reference edge;
* rule 4: a primary powered down only after both isolates, and reconnected
  only when powered and its input connected;
* queue: never overflows, no channel queued twice; map: one spare per channel.

Free inputs, reset in the first step only; with small timing values (the
clamped minima) and NUM_CH = 4, NUM_SPARE = 2 so that the proofs are
unbounded (k-induction) or, where induction does not close, the bounded depth
is stated in the harness.

15. Test plan and model
=======================

15.1 Unit tests
---------------

``tests/oxbow_spare/unit/<unit>/tb_<unit>.sv``, one per unit, written from
this specification by someone other than the unit's designer: sync_point
(acceptance, early syncs, timeout, free-running cadence, strobe edges for H
and T changes at references), request_queue (ordering, tie-break, duplicates,
every command result, wait set), spare_pool (allocation order, fault sync and
clear, retire, map update, move request), sequencer (step durations, dispatch
ranks, abort, strobe and forced wait), switch_drive (the 7.1 table for each
job, steady values, no change at the done edge), csr (register map, shadow
transfer, events, irq).

15.2 Top tests
--------------

``tests/oxbow_spare/top/tb_top.sv``, test by ``+test=<name>``, seeds named in
``tests/cases/oxbow_spare/``. Every test runs with the model of 15.3 checking
every edge, assertions on, and also from random initial state
(``+verilator+rand+reset+2``); a cycle watchdog ends a stuck test as a
failure. Expected values come from the model, never from the design.

================== ================================== ==================================
test               stimulus                           pass criterion
================== ================================== ==================================
replace_basic      one auto request, sync period 400  every control edge at the 7.5
                                                      table's edge; done within the
                                                      bound; map, state, events right
restore_move       REPLACE, RESTORE and a fault-      every edge as 7.5 for each job;
                   triggered MOVE                     primary reconnected only powered
handover_soak      >= 2,000 handovers (replace and    every break at R + H and make at
                   restore, random channels, random   X + DEADTIME: largest variation
                   W, S, D, H and sync period),       printed, must be 0; every dead
                   random Avalon-MM traffic           window DEADTIME; every done-
                                                      latency within the 7.5 bound
                                                      (largest printed)
no_spare           NUM_SPARE + 1 requests; then a     NO_SPARE state, event and irq;
                   RESTORE, and a FAULT clear         waiting channel served when a
                                                      spare frees, at the model's edge
spare_fault        fault of a serving spare with a    MOVE at the next handover; with
                   spare free and with none; fault    none: SPARED_FAULTY, stays on
                   of the new spare in WARMUP,        the spare; abort leaves no node
                   SETTLE and WAIT                    changed; rules hold
sync_missing_force sync stopped during WAIT; FORCE 0  SYNC_MISSING after T; no switch
                   then 1; sync restarted; early      without FORCE; forced switch at
                   syncs                              R' + H; SYNC_EARLY for early ones
cmd_error          each command result of 9.2, incl.  CMD_STATUS and CMD_ERR as the
                   a command for the channel in the   model; rejected commands change
                   running sequence                   nothing
reset_every_step   reset asserted in each step (9)    every control at its reset value
                   of each job kind (3), released,    while rst_ni is low and after
                   requests again                     release; next job as the model
queue_order        simultaneous auto requests and a   service order = enqueue order of
                   command at one edge, duplicates    9.1; no duplicate entry
retire             RETIRE of a free and of a serving  retired spare never allocated;
                   spare                              serving one moved
csr_regs           reset values, unmapped, byteenable read data equal to section 13
                   W1C, irq, CMD lanes
shadow_timing      timing writes during a job and     new values act from the next
                   while idle                         idle edge only
random_ops         random requests, faults, commands, every output equal to the model at
                   sync gaps, resets; configs         every edge
                   NUM_CH = 1/NUM_SPARE = 1 and
                   16/4 as well
monitor_handover   a real oxbow_monitor instance with spare_req_o rises in the frame its
                   its C plant model: a model offset  model predicts; the REPLACE is
                   drift walks the trim to its limit; handed over at the switchover edge
                   monitor ``spare_req_o`` drives     the spare model predicts (R + H of
                   ``spare_req_i``, one sync_i for    the first accepted sync after
                   both, sync period 22,000 cycles    settle)
req_tear           ``spare_req_i`` cleared between    the queue's request input changes
                   edges (bench-driven at swept       only at clk_i edges; queue state,
                   phases, and by a reset of          FIFO and wait set as the model;
                   oxbow_monitor alone)               the channel served afterwards
================== ================================== ==================================

Cover points: every step of every job kind; every dispatch rank; every
command result; abort in each of WARMUP, SETTLE, WAIT; forced handover;
early sync; strobe at the edge SETTLE ends; pool exhausted and recovered;
reset in every step; FAULT clear while the fault is still high.

15.3 The model
--------------

An independent model (C over DPI-C or SystemVerilog classes), written from
this specification, takes the block's inputs every edge and predicts every
output; at every edge it checks:

* the electrical rules of section 11 on the actual outputs: no two drivers on
  a node, no undriven node beyond the dead window, no spare output on while
  unpowered, unsettled or on another input, no primary powered down before
  isolation;
* every analog control equal to its prediction (so the edge of every
  switchover is checked, not only its order);
* the map, per-channel states, pool, CMD_STATUS, EVENTS and ``irq_o`` as read
  over the bus, and read data of every read.

16. Releases
============

16.1 Release 1.1
----------------

Release 1.1 (ID ``0x4F53_0101``) repairs release 1.0: ``spare_req_i`` passes
one register before the request queue (section 4), so a reset of
oxbow_monitor alone cannot leave a channel queued without an entry; an auto
request is enqueued one edge later (7.5, "Done latency"; DONE_LAT_C
unchanged). No feature was added. The targets are those of 16.2; the figures
of 1.1 are in the repository's README, each with the make target that
measured it, and these were rerun on the 1.1 RTL: ``make test`` (with the new
req_tear test), ``make coverage`` (100 % of 149 line points, 98.9 % of 94
branch points, 71 test-plan points), ``make formal`` (2 tasks), ``make
mutants`` (30 killed), ``make pnr`` (0 DRC; setup +9.470 / +12.077 ns, hold
+0.309 / +0.063 ns slow / fast, port paths included with minimum port delays)
and ``make gl-test`` (passed on the synthesized and the routed netlist).

16.2 Release 1.0
----------------

Release 1.0 had every feature of this specification; its ID register read
``0x4F53_0100``. Its figures, measured on the repository's tests with the
seeds of ``tests/cases/oxbow_spare/``, each with the make target that
measured it (targets are the requirements' and this specification's):

====================== ======================== ==========================================
requirement            target                   measured (make target)
====================== ======================== ==========================================
switchover phase       0 cycles of variation    ``make test`` handover_soak: 2,000
                       over >= 2,000 handovers  handovers, largest variation 0; 500 at
                                                NUM_SPARE 4, variation 0
dead time              exactly DEADTIME         ``make test`` handover_soak: every dead
                                                window equal to its DEADTIME
done latency           7.5 bound                ``make test`` done_latency: 76 to 325
                                                cycles, bound 76..325
electrical rules       0 violations             every top test, the model's rule checker
with oxbow_monitor     handover at the          ``make test`` with_monitor: frame 7 as
                       predicted strobe         predicted, switchover at sync + H
all tests              pass                     ``make test``: 37 passed, 0 failed
coverage               90 % lines and branches  ``make coverage``: 100 % lines (148),
                                                98.9 % branches (91 of 92), 71 cover
                                                points
formal                 rules 1 to 4, queue, map ``make formal``: 2 tasks pass at NUM_CH
                                                4, NUM_SPARE 2 (41 properties, 4 covers)
mutants                30 faults caught         ``make mutants``: 30 killed, 0 waived,
                                                0 survived
layout                 routed, no DRC, no       ``make pnr``: 0 unrouted, 0 DRC;
                       negative slack, both     setup +10.220 / +12.396 ns, hold
                       corners                  +0.294 / +0.064 ns (slow / fast)
gate level             one top test, reset      ``make gl-test``: reset from X and four
                       from X                   top tests pass on the synthesized and
                                                the routed netlist
====================== ======================== ==========================================

The known issues of the release are listed in the repository's README.
