=================================================
oxbow_auth: challenge-response authorization
=================================================

:Version: 0.1, not released (status word field ``VERSION`` = 0x01)
:Clocks: ``tck_i`` (TCK, up to 50 MHz) and ``clk_i`` (50 MHz), asynchronous

1. Overview
===========

oxbow_auth opens the locked segments of an IEEE 1687 network only for a user
who holds a credential for exactly those segments. It carries out the secure
access of "A Comprehensive End-to-end Solution for a Secure and Dynamic
Mixed-signal 1687 System" (section IV, dynamic authentication-based secure
access): each user holds a Segment Set Authorization Key (SSAK) derived from
the circuit's one secret key and the configuration vector that names the
segments; the controller derives the SSAK itself from the configuration the
user scans in, issues a fresh challenge, and opens the segments of that
configuration when the response is the challenge encrypted under the SSAK.
A static key never crosses the scan port, so seeing one unlock reveals
nothing that opens anything later.

The block is one TDR on an IEEE 1687 client scan port (``tck_i``) and a
protocol engine with a PRESENT cipher in ``clk_i``, so TCK may stop or run at
any ratio to clk_i. It is usable with any 1687 network: ``unlock_o[k]`` goes to
the lock input of the network's k-th lockable SIB (a SIB is locked while its
bit is 0).

::

      scan_in_i  select/capture/shift/update/scan_reset          tck_i
          |        |                                                 
   +------v--------v---------------------------+                      
   | auth_tdr: 68-bit shift register,          |---> scan_out_o       
   |  capture {tag, status | challenge},       |                      
   |  command decode at Update-DR, busy        |                      
   +---------+-----------------^---------------+                      
             | command          | response, status snapshot            
   +---------v-----------------+---------------+   +-----------------+
   | xfer: command tck->clk (acknowledge at    |   | unlock: open    |
   |  done, with the response), status clk->tck|   | mask (tck_i)    |--> unlock_o
   +---------+-----------------^---------------+   +-----------------+
   - - - - - | - - - - - - - - | - - - - - - - - - - - - - tck_i / clk_i
   +---------v-----------------+---------------+   +-----------------+
   | protocol: SSAK, challenge, response check |<->| guard: fails,   |
   |  (constant time), entropy fetch           |   | back-off,       |
   +-----+-----------------------^-------------+   | lockout (por_ni)|
         | block, key, start     | result          +-----------------+
   +-----v-----------------------+-------------+                      
   | present: PRESENT-128, one round a cycle   |<-- key_i (fuses)     
   +-------------------------------------------+                      
   entropy_req_o / entropy_valid_i / entropy_i (TRNG)                 

Units:

==================== ==========================================================
unit                 job
==================== ==========================================================
oxbow_auth_pkg       parameters' limits, commands, states, status layout,
                     TDR layout, PRESENT constants and helpers
oxbow_auth           top: reset synchronizers, the units wired
oxbow_auth_tdr       the scan register, capture word, command decode, busy,
                     tck_i sticky flags
oxbow_auth_xfer      the two crossings (``oxbow_xfer``): command with its
                     response, status snapshot
oxbow_auth_present   PRESENT block cipher, 80- or 128-bit key schedule
oxbow_auth_protocol  clk_i state machine: SSAK derivation, challenge fetch,
                     response check, verdict
oxbow_auth_guard     failure counter, back-off, lockout (reset by por_ni only)
oxbow_auth_unlock    open mask in tck_i, set by a matched verdict, cleared by
                     LOCK, Test-Logic-Reset, trst, rst_ni, LOAD_CONFIG
==================== ==========================================================

2. Parameters
=============

=============== ======= ============ ===========================================
parameter       default legal        meaning
=============== ======= ============ ===========================================
SEG_W           8       1..32        lockable segments (bits of ``unlock_o``)
MAX_FAIL        3       1..15        failures to lockout
BACKOFF_BASE    256     1..65535     back-off unit in clk_i cycles
ENTROPY_TIMEOUT 1024    16..65535    clk_i cycles allowed for a challenge fetch
RELOCK_ON_TLR   1       0, 1         Test-Logic-Reset closes every segment
=============== ======= ============ ===========================================

``oxbow_auth_present`` has its own parameter KEY_BITS (80 or 128); the protocol
instantiates it at 128. The top stops elaboration on a parameter outside its
range.

3. Ports of oxbow_auth
======================

Domain: T = tck_i, C = clk_i, A = asynchronous, S = static.

================= === ====== ==== ==============================================
port              dir width  dom  meaning
================= === ====== ==== ==============================================
tck_i             in  1      T    TCK (1687 TCKPort)
trst_ni           in  1      A    TRST_N, low active
scan_in_i         in  1      T    scan input of the auth TDR
scan_out_o        out 1      T    scan output (bit 0 of the shift register)
select_i          in  1      T    the auth TDR is in the active path
capture_en_i      in  1      T    Capture-DR
shift_en_i        in  1      T    Shift-DR
update_en_i       in  1      T    Update-DR
scan_reset_i      in  1      T    Test-Logic-Reset (1687 ResetPort)
clk_i             in  1      C    50 MHz
rst_ni            in  1      A    clk_i system reset, low active
por_ni            in  1      A    power-on reset, low active; the only reset
                                  that clears a lockout or a back-off
key_i             in  128    S    circuit key from fuses, stable after por_ni
entropy_req_o     out 1      C    request to the TRNG, registered
entropy_valid_i   in  1      C    a word is on ``entropy_i`` (one cycle)
entropy_i         in  64     C    entropy word
unlock_o          out SEG_W  T    open mask, registered in tck_i; bit k opens
                                  lockable segment k
================= === ====== ==== ==============================================

``capture_en_i``, ``shift_en_i``, ``update_en_i`` act only when ``select_i`` is
high at the same edge; ``scan_reset_i`` acts whether selected or not. At most
one of the four is high at an edge.

4. Clocks and resets
====================

Every reset goes through its own ``oxbow_rst_sync`` (asynchronous assert,
release after two rising edges of its clock), xrst_clk_n through
``oxbow_rst_join``.

============= ======= =============================== ==========================
reset         clock   source                          resets
============= ======= =============================== ==========================
xrst_tck_n    tck_i   trst_ni AND rst_ni AND por_ni   auth_tdr, unlock, the
                                                      tck_i end of both
                                                      crossings
xrst_clk_n    clk_i   por_ni; a pulse of trst_ni      protocol, present, the
                      AND rst_ni taken, then two      clk_i end of both
                      flops                           crossings
por_clk_n     clk_i   por_ni                          guard; the protocol's
                                                      last challenge word
                                                      (6.3)
============= ======= =============================== ==========================

Both ends of each crossing share one reset source, so a toggle handshake never
sees one end reset and the other not. por_ni clears both ends at once;
trst_ni or rst_ni clears the tck_i end at once and the clk_i end at a clk_i
edge: its fall sets a pending flag at once, held until the clk_i end is in
reset (``oxbow_rst_join``), so a pulse of any width reaches it; the first
clk_i edge that samples the flag captures it, the clk_i end (and
``entropy_req_o`` with it) clears at the second. The flag falls at the
first clk_i edge with the clk_i end in reset and trst_ni AND rst_ni high. It
also holds the tck_i end in reset through two TCK flops of its own: the tck_i
end releases at the later of the second TCK edge after trst_ni, rst_ni and
por_ni are all high and the second TCK edge after the flag has fallen, so
neither end leaves reset while the other still holds toggles from before it. So the guard and the last
challenge word (por_ni alone), which keep clocking, sample the verdict pulses
and the protocol state before or after the clear, never half cleared. trst_ni or rst_ni drops any command in
flight, the SSAK, the challenge and the open mask; they leave the failure
count, the back-off, the lockout and the last challenge word untouched, so
resetting between guesses does not speed up a brute-force search and does
not let an earlier challenge be issued again. While TCK is stopped the tck_i side
stays in reset until two TCK edges after the release.

5. The auth TDR (oxbow_auth_tdr)
================================

5.1 Layout
----------

68 bits, bit 0 nearest scan_out_o, TDI enters bit 67.

===== ======= ===================================================================
bits  name    meaning
===== ======= ===================================================================
63:0  payload update: the command's 64-bit argument (configuration or
              response); capture: the status word or the challenge
67:64 cmd     update: the command; capture: the tag of the captured word
===== ======= ===================================================================

Commands (``auth_cmd_e``):

===== ============= ============================================================
code  command       effect at Update-DR
===== ============= ============================================================
0     NOP           nothing (a scan that only reads): never sent, never
                    refused, leaves BUSY, REFUSED and BAD_CMD alone; clears
                    SHOW_CHALLENGE only when its capture read the challenge
1     LOAD_CONFIG   payload = configuration vector; closes every segment,
                    discards the challenge, derives the SSAK
2     GET_CHALLENGE fetches a fresh challenge (discards the previous one)
3     RESPONSE      payload = E_SSAK(challenge); checks it
4     LOCK          closes every segment at this edge, discards the SSAK and
                    the challenge; never refused
5..15 --            illegal: never sent, BAD_CMD set (REFUSED unchanged),
                    busy or not
===== ============= ============================================================

Capture tags (``auth_tag_e``): 0x5 status word, 0xA challenge. Capture-DR
loads ``{tag, word}``: the challenge with tag 0xA while SHOW_CHALLENGE is set,
otherwise the status word with tag 0x5. SHOW_CHALLENGE is set at the tck_i
edge at which the (uncancelled) response of a GET_CHALLENGE with a challenge
arrives. It is cleared at the Update-DR of a scan whose Capture-DR loaded the
challenge (it has been read), at the Update-DR of a command that is launched
or held (LOAD_CONFIG, GET_CHALLENGE, RESPONSE not refused, every LOCK), at
Test-Logic-Reset and by the reset; when a set and a clear fall on the same
edge the set wins. A status poll (NOP) during which the challenge arrives
therefore leaves it for the next capture. The challenge stays in a tck_i register
(capture source only). The shift stage resets to 0 with xrst_tck_n and keeps
what was shifted in after Update-DR; the circuit key, the SSAK and the
expected response are never loaded into it.

Capture-DR loads all 68 bits; Shift-DR shifts towards bit 0 (``scan_out_o`` =
bit 0, ``scan_in_i`` enters bit 67); Update-DR decodes bits 67:64 and hands
bits 63:0 to the command.

5.2 Command acceptance
----------------------

The tck_i register BUSY is set at the edge at which a command is launched
into the command crossing and cleared at the edge at which its response
arrives (``rsp_valid_i``, the crossing's done pulse), unless a held LOCK is
launched at that same edge (then BUSY stays set for the LOCK). At most one
command is in the crossing at a time; the crossing never holds a second one.
At an Update-DR with ``select_i``:

* LOAD_CONFIG, GET_CHALLENGE or RESPONSE with BUSY set (also at the edge at
  which the response arrives) is refused in tck_i: nothing is sent, REFUSED
  is set.
* LOAD_CONFIG, GET_CHALLENGE or RESPONSE with BUSY clear is launched at this
  edge (the crossing takes ``{cmd, payload}`` at this edge) and BUSY is set.
  LOAD_CONFIG also closes every segment at this edge (section 9), whatever
  clk_i later decides.
* LOCK is always executed: every segment closes at this edge (section 9).
  With BUSY clear, or at the edge at which the in-flight response arrives, it
  is launched at this edge. With BUSY set otherwise, the command in flight is
  *cancelled* (its response, when it arrives, is ignored entirely: it opens
  nothing, sets no flag, shows no challenge) and the LOCK is *held* in tck_i;
  it is launched at the edge at which the cancelled response arrives. Further
  LOCKs while one is held merge into it.
* Test-Logic-Reset (``scan_reset_i``, selected or not) with RELOCK_ON_TLR = 1
  cancels the command in flight in the same way but sends nothing; a held
  LOCK stays held. A response that arrives at the very edge of a
  Test-Logic-Reset is cancelled too (nothing opens, no flag, no challenge
  shown). With RELOCK_ON_TLR = 0 it only clears SHOW_CHALLENGE.

The response of an uncancelled command, at the edge at which it arrives:
*refused* sets REFUSED; *challenge* loads the challenge register and sets
SHOW_CHALLENGE; *match* opens the segments of its word (section 9). A LOCK at
the same edge cancels it.

REFUSED and BAD_CMD are sticky in tck_i; the Update-DR of a command that is
launched or held (LOAD_CONFIG, GET_CHALLENGE, RESPONSE not refused, and every
LOCK) clears both, after which a refusal reported by clk_i (section 6.6) may
set REFUSED again when its response arrives. Test-Logic-Reset leaves them.

5.3 Status word (``auth_status_t``, 64 bits)
--------------------------------------------

===== ================ ==== ======================================================
bits  field            side meaning
===== ================ ==== ======================================================
3:0   STATE            C    protocol state (``auth_state_e``, section 6.1)
4     BUSY             T    a command is in flight
5     LOCKOUT          C    MAX_FAIL failures: locked until por_ni
6     BACKOFF          C    a back-off is running
7     NO_KEY           C    key_i is all zeros or all ones
8     NO_ENTROPY       C    the last challenge fetch timed out
9     REFUSED          T    sticky: a command was refused
10    BAD_CMD          T    sticky: an illegal command code
11    CONFIG_LOADED    C    an SSAK is ready for the loaded configuration
12    CHALLENGE_VALID  C    a challenge is issued and not yet used
13    LAST_MATCH       C    the last verdict was a match
15:14 --               --   0
19:16 FAIL_CNT         C    failures since the last match or por_ni
27:20 REPEAT_CNT       C    entropy words refused as repetitions (saturates 255)
31:28 VERSION          --   0x1 (this specification, version 0.1)
63:32 OPEN             T    open mask ``unlock_o`` (SEG_W bits, zero above)
===== ================ ==== ======================================================

Fields marked C come from the clk_i status snapshot (section 7.2); they show
the clk_i state of a few cycles before the capture. Fields marked T are the
tck_i registers at the capture edge. After a reset and until the first
snapshot arrives the C fields read as the reset snapshot: VERSION = 0x1, every
other C field 0.

6. Protocol (oxbow_auth_protocol, clk_i)
========================================

6.1 States
----------

============ ====== ============================================================
state        code   meaning
============ ====== ============================================================
IDLE         0      no command running
SSAK_LO      1      encrypting the configuration: SSAK[127:64] = E_K(config)
SSAK_HI      2      encrypting its complement: SSAK[63:0] = E_K(~config)
FETCH        3      waiting for an entropy word
VERIFY       4      encrypting the challenge under the SSAK
VERDICT      5      comparing, one cycle
============ ====== ============================================================

SSAK = {E_K(config), E_K(~config)}: the first block is the SSAK's high 64 bits.
E is PRESENT-128 with key K = key_i.

Timing is stated in clk_i edges. The *acceptance edge* A of a command is the
edge at which the protocol, in IDLE, samples ``cmd_valid_i`` high. The
*completion edge* D is the edge at which ``cmd_done_o`` (a register, high for
the one cycle after D) and ``rsp_o`` are loaded; the crossing takes the
response at D+1. A refused command and LOCK complete at D = A, state IDLE.

6.2 LOAD_CONFIG
---------------

Accepted (6.6) at edge A: the protocol stores the configuration, clears
CONFIG_LOADED and CHALLENGE_VALID, enters SSAK_LO and starts E_K(config) at A
(cipher edge e0 = A). At A+33 (the cipher's done) it stores SSAK[127:64],
enters SSAK_HI and starts E_K(~config); at A+66 it stores SSAK[63:0], sets
CONFIG_LOADED, enters IDLE and completes (D = A+66, word 0).

Configuration vector (``auth_config_t``): bits 31:0 segment mask (bits SEG_W
and above are ignored), 55:32 user identifier, 63:56 version. Only the mask
affects the block; the whole vector enters the SSAK.

6.3 GET_CHALLENGE
-----------------

Accepted at A: clears CHALLENGE_VALID, enters FETCH; ``entropy_req_o`` (a
register) is high from the cycle after A. The protocol samples
``entropy_valid_i`` at the edges A+1 .. A+ENTROPY_TIMEOUT. A word equal to the
previous challenge word (the register ``last_entropy`` with its flag
``last_entropy_valid``, both reset by por_ni only: trst and rst_ni leave
them, so a word repeated across such a reset is still refused) is dropped,
REPEAT_CNT counts it (saturating at 255), and the request stays up. Before
the first challenge after por_ni (``last_entropy_valid`` clear) every word is
accepted, 0 included. The first acceptable word, at edge A+k, becomes the
challenge: ``last_entropy`` and the challenge take it, ``last_entropy_valid``
is set, CHALLENGE_VALID is set, NO_ENTROPY is cleared, the command completes
(D = A+k, word = the challenge, flag *challenge*) and ``entropy_req_o`` is low
from the cycle after D. If no acceptable word came by edge A+ENTROPY_TIMEOUT, that edge
completes the command without a challenge (D = A+ENTROPY_TIMEOUT, word 0) and
sets NO_ENTROPY. ``entropy_req_o`` is high for exactly D-A cycles. A word
offered while ``entropy_req_o`` is low is ignored.

6.4 RESPONSE
------------

Accepted at edge R: the protocol starts E_SSAK(challenge) (VERIFY, 32 cycles)
with the stored SSAK and challenge, whatever CONFIG_LOADED and
CHALLENGE_VALID say, then compares the result with the response over all 64
bits in VERDICT (one cycle, an OR of the 64 XORed bits). The verdict is a
*match* when all 64 bits are equal AND CONFIG_LOADED AND CHALLENGE_VALID were
set at R. CHALLENGE_VALID is cleared at R: a challenge answers one response
only. The command completes at the VERDICT edge with the verdict in its
response; a match reports the configuration's mask (bits SEG_W-1:0), a
mismatch counts one failure in the guard.

Timing: accepted at A = R, the protocol enters VERIFY and starts the cipher at
R (e0 = R). At R+33 (the cipher's done) the 64-bit compare of the registered
cipher result with the stored response, ANDed with the two flags, is loaded
into the verdict registers and the response (D = R+33), and the protocol
enters VERDICT; ``verdict_match_o`` or ``verdict_fail_o`` and ``cmd_done_o``
are high in that one VERDICT cycle; at R+34 it is IDLE again. LAST_MATCH
takes the verdict at D.

Constant time: from R to the completion is always VERIFY_CYC = 33 clk_i
cycles, whatever the response, the challenge, the key and the flags; the
cipher runs in all cases, so a response without a challenge (or to a
discarded one) costs the same time and counts one failure.

6.5 LOCK
--------

Clears CONFIG_LOADED and CHALLENGE_VALID, sets the stored SSAK and challenge
to 0 and completes at once (D = A). It reaches the protocol only in IDLE: a
LOCK scanned while a command is in flight closes the segments in tck_i at its
Update-DR, cancels that command's response, and is held in tck_i until that
response arrives, then launched (5.2).

6.6 Acceptance in clk_i
-----------------------

A command arrives from the crossing only while the protocol is IDLE (the
tck_i side sends one at a time). It is refused (completes at once with the
*refused* flag in its response, nothing else changes) when any of: LOCKOUT,
BACKOFF, or NO_KEY for LOAD_CONFIG, GET_CHALLENGE or RESPONSE. LOCK is never
refused. A refused command counts no failure.

6.7 Response of a command (``auth_rsp_t``, crosses clk_i -> tck_i)
-------------------------------------------------------------------

========= ====== ===============================================================
field     width  meaning
========= ====== ===============================================================
refused   1      refused by the guard or NO_KEY (6.6)
match     1      RESPONSE: the verdict was a match
challenge 1      GET_CHALLENGE: a challenge was issued
word      64     GET_CHALLENGE: the challenge; RESPONSE with match: the mask
                 in bits SEG_W-1:0; otherwise 0
========= ====== ===============================================================

7. Crossings (oxbow_auth_xfer)
==============================

7.1 Command, tck_i -> clk_i
---------------------------

``oxbow_xfer`` with ACK_ON_DONE = 1: word ``{cmd[3:0], payload[63:0]}``
(68 bits) launched at the Update-DR edge (or, for a held LOCK, at the edge
its predecessor's response arrives), loaded in clk_i when the protocol is
IDLE, acknowledged at the protocol's completion with the response (67 bits).
The payload is held stable in the source register from the launch to the
acknowledge. Latency, counted with the two-flop synchronizer taking a toggle
at the first edge after it (in silicon one edge more when it misses it): the
acceptance edge A is the fourth clk_i edge after the launching tck_i edge
(two synchronizer edges, the load, then the protocol's sample); the response
arrives in tck_i at the fourth tck_i edge after the crossing's acknowledge at
D+1 (two synchronizer edges, the done register, then the TDR's sample). TCK
stopped after the Update-DR leaves the response waiting in clk_i; it is
delivered after TCK resumes. A held LOCK's word is the constant
``{LOCK, 0}`` driven by the tck_i side while it is held.

7.2 Status snapshot, clk_i -> tck_i
-----------------------------------

``oxbow_xfer`` with ACK_ON_DONE = 0 carrying the C fields of the status word
(32 bits, the T fields 0 in it). The clk_i side launches a new snapshot at
every edge at which the C fields differ from the last launched value and the
crossing is not busy, taking the C fields of that edge; both ends and the
last launched value reset to the reset snapshot (VERSION = 0x1, the rest 0).
No snapshot is launched while the clk_i end is in reset: ``oxbow_xfer``
launches nothing with its source end in reset, so its source word changes
only with a request toggle (``doc/oxbow_ijtag.rst`` section 9.1); the same
holds for the command crossing's tck_i end.
So the tck_i copy follows the clk_i state within a few edges of both clocks
and every delivered snapshot is a value the clk_i side really held. One
snapshot, counted as in 7.1: launched at clk_i edge L (the C fields sampled at
L), it is in the tck_i copy from the third tck_i edge after L
(two synchronizer edges, the load) and so in a Capture-DR at the fourth
edge or later. The acknowledge of that load edge T reaches clk_i at the
second clk_i edge after T (two synchronizer edges), and the next launch, if
the fields differ then from the last launched value, is at the third clk_i
edge after T. With asynchronous clocks the count of edges between two
snapshots is not fixed.

8. Guard (oxbow_auth_guard, clk_i, por_ni)
==========================================

The guard samples the verdict pulses at the edge after the completion of a
RESPONSE (the *verdict edge* V = R+34).

* ``fail_cnt`` (0..MAX_FAIL): +1 at each mismatch verdict (saturating at
  MAX_FAIL), 0 at a match.
* Back-off: at each mismatch verdict with fail_cnt becoming f < MAX_FAIL, a
  down-counter loads BACKOFF_BASE × 2^f (f = the new count, 1..MAX_FAIL-1) and
  BACKOFF is set for exactly that many clk_i cycles, the cycles after V up to
  and including the cycle after V+N-1 (N = BACKOFF_BASE × 2^f); a command
  whose acceptance edge is V+1 .. V+N is refused (every command but LOCK).
* Lockout: the mismatch verdict that brings fail_cnt to MAX_FAIL sets the
  sticky LOCKOUT (no back-off is loaded then), held until por_ni; every
  command but LOCK is refused and nothing opens.
* The guard's registers are reset by por_ni alone.

The counter is 30 bits wide (BACKOFF_BASE × 2^14 < 2^30).

9. Unlock (oxbow_auth_unlock, tck_i)
====================================

``open_q[SEG_W-1:0]`` drives ``unlock_o`` directly.

==================================== ============================================
event (at a tck_i edge)              effect
==================================== ============================================
response of a RESPONSE arrives with  open_q <= mask of the response (the loaded
match, not cancelled                 configuration's segments)
Update-DR of LOCK                    open_q <= 0
Update-DR of LOAD_CONFIG, launched   open_q <= 0 (whatever clk_i decides)
scan_reset_i, RELOCK_ON_TLR = 1      open_q <= 0 (and the command in flight
                                     is cancelled, 5.2)
xrst_tck_n low (trst, rst_ni, por)   open_q = 0 (asynchronous)
==================================== ============================================

A clear and a set at the same edge: the clear wins. ``unlock_o`` never rises
except at the edge a matched, uncancelled response arrives.

10. PRESENT (oxbow_auth_present)
================================

PRESENT as its specification defines it ("PRESENT: An Ultra-Lightweight Block
Cipher", Bogdanov et al., CHES 2007, section 3 and its appendices): a 64-bit
block, 31 rounds of addRoundKey, sBoxLayer and pLayer, and a final
addRoundKey with K32. S-box ``S = C 5 6 B 9 0 A D 3 E F 8 4 7 1 2`` (input 0..F);
pLayer moves bit i to bit 16·i mod 63 (bit 63 stays). Key register k (KEY_BITS
bits, bit KEY_BITS-1 leftmost): round key = leftmost 64 bits; update after round
i (i = 1..31): rotate left by 61, S-box on the top nibble (128-bit: the top two
nibbles), XOR i into bits 19:15 (128-bit: bits 66:62).

Timing: ``start_i`` high at edge e0 loads state = block and the key register;
rounds 1..31 run at edges e1..e31 (one round a cycle); at e32 the result
register takes state XOR K32 and ``done_o`` is high in the cycle after e32.
``busy_o`` is high from the cycle after e0 to the cycle after e31 (32
cycles) and low in the ``done_o`` cycle, so a start sampled with ``done_o``
(at e33) begins the next block at once. A start while busy is ignored (the
protocol never issues one). ``result_o`` holds its value until the next
e32. 32 cycles a block, 33 edges from one start to the next.

11. Timing figures
==================

At TCK = clk_i = 50 MHz, from the Update-DR edge of a command to its
completion edge D in clk_i: 4 edges to acceptance (7.1), then LOAD_CONFIG 66,
GET_CHALLENGE k (the TRNG's latency, k >= 1), RESPONSE VERIFY_CYC = 33; the
crossing acknowledges at D+1 and the response arrives in tck_i 4 tck_i edges
later. The last Update-DR of a full unlock is the RESPONSE's: its computations
complete 4 + 33 = 37 clk_i cycles after it (D), and ``unlock_o`` rises about
5 cycles after D, against the requirement of 200 clk_i cycles. The verdict's
cycle count does not depend on the response or the key (section 6.4).

Implementation at the defaults (the flow's synth step of ``make synth
BLOCK=oxbow_auth``, then OpenSTA on that netlist before placement, data pins
only since the reset nets are not yet buffered): 6,100 cells, 1,294 flops,
113,802 µm²; worst setup slack +11.27 ns at the slow corner and +12.73 ns at
the fast corner (the key_i port through NO_KEY and the refusal into the SSAK
register's enable; the PRESENT round has more), the crossings +19.39 ns
against their 20 ns bound; worst hold slack +0.188 ns (slow) and +0.023 ns
(fast). The reset nets' recovery checks fail before placement (-2.93 ns at
the slow corner, the unbuffered xrst_clk_n net into the cipher's flops);
buffer and clock tree insertion come with placement, which has not been
run.

12. Errors
==========

=================================== =============================================
event                               behaviour
=================================== =============================================
response without a challenge, or    one failure, nothing opens (6.4)
to a discarded one
wrong response                      one failure, back-off (8)
command while busy                  refused in tck_i, REFUSED (5.2)
command in back-off or lockout      refused in clk_i, REFUSED (6.6)
illegal command code                refused, BAD_CMD (5.1)
no entropy within the timeout       NO_ENTROPY, no challenge (6.3)
repeated entropy word               dropped, REPEAT_CNT, fetched again (6.3)
unprogrammed key (all 0 or all 1)   NO_KEY, every command but LOCK refused
trst, Test-Logic-Reset, rst_ni in   trst, rst_ni: computation dropped, every
a computation                       segment closed, no failure counted (the
                                    guard keeps its state). Test-Logic-Reset
                                    with RELOCK_ON_TLR: every segment closed
                                    and the command's response cancelled in
                                    tck_i (it runs to its end in clk_i, a
                                    verdict there is counted, nothing opens)
TCK stopped in a computation        the computation completes in clk_i; the
                                    response is delivered when TCK resumes
=================================== =============================================

13. Verification plan
=====================

A reference model written from this specification and the PRESENT
specification (PRESENT-80 and PRESENT-128, checked against the published test
vectors, typed in with their source named), a security provider that issues
credentials (configuration, SSAK), and a prediction of every captured bit.

Tests: cipher known-answer vectors through the RTL at both key sizes and
10,000 random blocks against the model (unit bench of oxbow_auth_present);
the full flow opening exactly the named segments; replay of an earlier
response; a response computed for another configuration; brute force with
back-off of the exact length and lockout; lockout surviving trst and rst_ni,
cleared by por_ni only; no entropy within the timeout; a repeated entropy
word; unprogrammed key; trst, Test-Logic-Reset and rst_ni in every
computation; trst_ni and rst_ni pulses of 0.2 to 45 ns at swept phases in
each computation, a failed response's verdict counted once or not at all
(short_reset_pulse); TCK stopped in a computation; commands while busy and in
back-off; random scans and resets throughout; the verdict's cycle count
independent of the response and the key.

Formal (SymbiYosys, ``bash formal/run_formal.sh oxbow_auth``), over the whole
oxbow_auth at the default parameters (tasks prove_default), at the minimum
(SEG_W 1, MAX_FAIL 1, BACKOFF_BASE 1, ENTROPY_TIMEOUT 16, RELOCK_ON_TLR 0;
prove_min) and at the maximum (SEG_W 32, MAX_FAIL 15, BACKOFF_BASE 65535,
ENTROPY_TIMEOUT 65535; prove_max), with tck_i and clk_i free (multiclock:
any ratio, either clock stopped), the scan port, the entropy source and the
three resets free (all low in the first step; for (a) and (b) trst_ni AND
rst_ni rise only while xrst_clk_n is low, an assumption kept from the
earlier rule of section 4 that a pulse last two clk_i periods, which the
pending flag has since made unnecessary: the proof does not cover a rise
with the clk_i end out of reset), key_i a free constant:

============================ ==================================================
property                     statement and proof
============================ ==================================================
(a) ``a_open_needs_match``   an ``unlock_o`` bit is high only for a segment of
                             a matched verdict that came after the last
                             LOAD_CONFIG reached the protocol (refused or
                             not) and after the last reset; so no bit rises
                             without one. Unbounded: k-induction, depth 4,
                             with helper invariants of the command crossing's
                             toggle chain and of the response path
                             (formal/oxbow_auth/unlock.sby)
(b) ``a_lockout_holds``,     LOCKOUT once set stays set until por_ni, through
``a_lockout_no_match``       trst, rst_ni, Test-Logic-Reset and any scan; no
                             verdict matches in lockout. Same task and proof
(c) ``a_scan_out_equal``     two copies differing only in key_i (both
(also ``a_unlock_equal``,    programmed) with the same clocks, resets, scans
``a_entropy_req_equal``)     and entropy: ``scan_out_o`` (and ``unlock_o``,
                             ``entropy_req_o``) equal bit for bit while the
                             verdict pulses have been equal at every clk_i
                             edge. Unbounded: k-induction, depth 3, with every
                             register outside the key path (SSAK, the
                             cipher's state, key and result) equal in both
                             copies as helper invariants; the key path is
                             left free, so the proof does not evaluate
                             PRESENT (formal/oxbow_auth/miter.sby)
============================ ==================================================

Covers, with tck_i and clk_i on the same edges: a command refused as busy, a
challenge shown, a mismatch verdict, lockout and a LOCK held (MAX_FAIL = 1,
BACKOFF_BASE = 1); the same mismatch verdict in both miter copies and a
capture after it. A full unlock is not among the covers. Concurrent twins in
simulation: (a) ``a_open_needs_match`` in oxbow_auth, (b) ``a_lockout_holds``
in oxbow_auth_guard and ``a_no_match_in_lockout`` in oxbow_auth; (c) has no
simulation twin (it needs two copies). key_i is held constant from the
first step (fuses are static); the helper invariants are proved together
with the properties.

14. Known limits
================

* Only the previous challenge word is remembered: a source that alternates
  between two words passes the repetition check. Entropy quality (stuck
  bits, bias) is the TRNG's own health test's job.
* trst or rst_ni between a RESPONSE's acceptance and its verdict edge drops
  the attempt without a failure; its verdict is never delivered, so the
  attempt reveals nothing through the scan port.
* A RESPONSE cancelled in tck_i (LOCK, Test-Logic-Reset) still runs in clk_i
  and its verdict counts there (FAIL_CNT, LAST_MATCH, back-off); nothing
  opens.
* Test-Logic-Reset (RELOCK_ON_TLR) acts in tck_i only: it closes every
  segment and cancels the response in flight, but a cancelled LOAD_CONFIG
  or GET_CHALLENGE still completes in clk_i (CONFIG_LOADED, CHALLENGE_VALID
  set; the challenge is never shown). A LOCK discards both.
* FAIL_CNT restarts at 0 with every match: LOCKOUT bounds the failures in a
  row, not the failures since por_ni, so a user who holds one credential can
  interleave matches with guesses at another configuration at the back-off
  rate of the first failures (2^64 responses per challenge).
* The cipher's key and result registers keep the last block's key state and
  result (after a RESPONSE: the expected response of the consumed challenge)
  until the next block; LOCK zeroes only the stored SSAK and challenge. None
  of them reaches the scan port (section 13, property (c)).
* The C fields of the status word are a snapshot a few edges old; a short
  clk_i state between two snapshots may never be shown.
* The back-off and the entropy timeout count clk_i cycles: with clk_i
  stopped they do not elapse.
* The protocol always uses PRESENT-128; the 80-bit key schedule of
  oxbow_auth_present is reachable only through the unit itself.
* The formal proofs take key_i constant from the first step and treat the
  compare's result as the verdict; that the compare computes E_SSAK(C) is
  shown by simulation against the reference model, not by the proofs.

15. Layout and gate level
=========================

What was run, at the defaults, with the stock OpenROAD flow on IHP SG13G2
(``flow/oxbow_auth/config.mk``: 45 % utilization, density 0.60, hold repaired
to 80 ps; ``flow/oxbow_auth/constraint.sdc``: tck_i and clk_i at 20 ns each,
30 % port delays against each port's own clock, the crossings bounded by
``set_max_delay`` at one period with the reason stated there). The layout ran
on a copy of commit 37e6fd1 on four cores; the RTL, flow settings and formal
harnesses of that commit are those of d72c9ef, on a copy of which the
gate-level runs were made.

================================== ============================================
figure                             measured (make target)
================================== ============================================
cells after synthesis              6,100 cells, 1,294 flops, 113,802 µm²
                                   (``make pnr``, ``synth_stat.txt``)
clocks                             tck_i 20 ns, clk_i 20 ns (``make pnr-check``)
instances after routing            6,506 without fill cells, 47.8 %
                                   utilization (``make pnr``,
                                   ``6_report.json``)
signal nets                        6,647 routed, 0 unrouted (``make pnr-check``)
router DRC, antenna                0 violations, 0 antenna violations
                                   (``make pnr``, ``5_2_route.json``)
setup worst slack, slow / fast     +7.567 ns / +11.370 ns, TNS 0 at both
                                   (``make pnr-check``, extracted parasitics)
hold worst slack, slow / fast      +0.324 ns / +0.077 ns, TNS 0 at both
                                   (``make pnr-check``)
gate level, synthesized netlist    ``make gl-test``: PASSED
gate level, routed ``6_final.v``   ``make gl-test GL_NETLIST=.../6_final.v``:
                                   PASSED
================================== ============================================

``make gl-test`` runs ``tests/oxbow_auth/gl/tb_gl_reset.sv`` in Icarus on the
PDK's cell models without timing (``-gno-specify``): every flop and input
starts at X; at every reset assertion ``unlock_o`` and ``entropy_req_o`` are 0
and ``scan_out_o`` known, and they stay known from then on. With TCK/clk_i at
0.77 and then 2.86, the first status capture after reset reads the reset
state (tag 0x5, VERSION 1, every other field 0); LOAD_CONFIG sets
CONFIG_LOADED, GET_CHALLENGE captures the TRNG's word with tag 0xA and sets
CHALLENGE_VALID, a wrong RESPONSE gives FAIL_CNT 1 and a back-off of
BACKOFF_BASE x 2 cycles that then ends, and ``unlock_o`` never rises; trst and
rst_ni inside the SSAK computation leave the reset state with FAIL_CNT kept,
and a full reset inside a fetch drops ``entropy_req_o`` at once. The top tests
flow_open, reset_in_comp and tlr_relock then ran on the netlist flattened
over the Liberty cells in Verilator, the bench's predictor checking every
captured bit (flow_open: 12 of 12 unlocks opened exactly their mask).

Not run: cell delays and timing checks in simulation, the bound checkers
(they attach to unit instances that the flat netlist lacks), any
configuration but the defaults, and a layout of oxbow_ijtag in its AUTH lock
mode. The routed layout's clock tree has leaf buffers driving up to 21 flops
against the flow's fanout limit of 8 (80 such buffers, all on the clock
trees); slew and capacitance have no violation.
