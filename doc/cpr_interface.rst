Carrier phase recovery interface specification
==============================================

``cyb_cpr`` recovers the carrier phase of a dual-polarization 16QAM signal
after the 2x2 equalizer. Each cycle it takes 112 symbols of each
polarization (X and Y), estimates the phase of every 16-symbol sub-block by
blind phase search over 16 test phases, unwraps the estimate across the
four-fold ambiguity of 16QAM and derotates the symbols. Known pilot symbols
then detect cycle slips, and a delay line corrects them retroactively from
where they most likely began. Settings are set over APB and change only at a
frame start.

This document states what is seen at the ports and registers. It is the
reference for the transaction-level model and the tests. Names in capitals
are constants of ``rtl/cyb_cpr_pkg.sv``, and their values are given here
once.

Ports
-----

All signals are synchronous to ``clk_i`` and sampled on its rising edge.
"Cycle c" is the clock period that ends with rising edge c.

========================  ===  =================  =================================================
Port                      Dir  Width              Meaning
========================  ===  =================  =================================================
``clk_i``                 in   1                  clock for the datapath and APB, 480 MHz
``rst_ni``                in   1                  datapath reset, active low
``presetn_i``             in   1                  APB and register reset, active low
``ready_o``               out  1                  the datapath takes input in this cycle
``in_valid_i``            in   1                  input symbols valid
``in_frame_start_i``      in   1                  lane 0 of this cycle is symbol 0 of a frame
``in_x_i``, ``in_y_i``    in   112 x 16 each      symbols of polarization X and Y
``out_valid_o``           out  1                  output symbols valid
``out_frame_start_o``     out  1                  lane 0 of this cycle is symbol 0 of a frame
``out_x_o``, ``out_y_o``  out  112 x 16 each      derotated and corrected symbols
``out_lock_o``            out  2                  per polarization: locked
``out_slip_o``            out  2                  per polarization: a correction starts here
``paddr_i``               in   12                 APB address (byte address)
``psel_i``                in   1                  APB select
``penable_i``             in   1                  APB enable
``pwrite_i``              in   1                  APB write
``pwdata_i``              in   32                 APB write data
``pstrb_i``               in   4                  APB write strobes
``pprot_i``               in   3                  APB protection, ignored
``prdata_o``              out  32                 APB read data
``pready_o``              out  1                  APB ready
``pslverr_o``             out  1                  APB error
``irq_o``                 out  1                  interrupt, level, active high
========================  ===  =================  =================================================

Bit 0 of ``out_lock_o`` and ``out_slip_o`` is X and bit 1 is Y.

Symbols
-------

A symbol is a ``sym_t``, a packed pair of 8-bit two's-complement values, the
in-phase part I in bits 15:8 and the quadrature part Q in bits 7:0. Lane l of
a port is bits 16l + 15 to 16l, and lane 0 is the earliest symbol in time.
Sub-block j (0 to 6) of a cycle is lanes 16j to 16j + 15.

The 16QAM levels are at +-A and +-3A with A = 16, so the constellation
points have I and Q in {-48, -16, 16, 48}. The input may hold any 8-bit
value, including -128. Every symbol that the block derotates leaves in the
range -127 to 127.

Time base and latency
---------------------

A cycle with ``in_valid_i`` and ``ready_o`` both high is a taken cycle. A
taken cycle c is a tick unless the datapath reset is active in cycle c + 1,
in which case it is lost with everything else in flight. Ticks are numbered
from 0 after each datapath reset, and input cycle n is the symbols taken in
tick n. Let c(n) be the
clock cycle of tick n. The whole pipeline advances by one step per tick and
holds in every other cycle, so every result depends only on the sequence of
taken cycles, never on the gaps between them. There is no backpressure.

Input cycle n leaves in cycle c(n + LAT_TICKS) + 2, with LAT_TICKS = 34.
``out_valid_o`` is high in cycle c(m) + 2 for every tick m >= LAT_TICKS
whose cycle c(m) + 2 is outside the datapath reset, and low in every other
cycle, so at full rate the latency is
L_CPR = LAT_TICKS + 2 = 36 cycles in every setting and across commits.
``out_frame_start_o``, ``out_slip_o``, ``out_x_o`` and ``out_y_o`` are
defined only in cycles with ``out_valid_o`` high, and the first two are low
in every other cycle. ``out_lock_o`` is defined in every cycle: it is 0 in
reset and until the first output, and keeps its last value between outputs.

The pilot detector's decisions on input cycle n are counted DET_TICKS = 12
ticks after the cycle enters (see Counters).

Phase estimation
----------------

Test phases
~~~~~~~~~~~

There are B = 16 test phases phi_b = (b - 8) pi/32, b = 0 to 15, from -pi/4
to 7 pi/32. Rotation by -phi_b uses the constants C_b = round(256 cos phi_b)
and S_b = round(256 sin phi_b):

===  ===  ======  ===  ===  ======
b    C_b  S_b     b    C_b  S_b
===  ===  ======  ===  ===  ======
0    181  -181    8    256  0
1    198  -162    9    255  25
2    213  -142    10   251  50
3    226  -121    11   245  74
4    237  -98     12   237  98
5    245  -74     13   226  121
6    251  -50     14   213  142
7    255  -25     15   198  162
===  ===  ======  ===  ===  ======

The test rotation of a symbol (I, Q) by b is

  R_I = floor((I C_b + Q S_b + 128) / 256)

  R_Q = floor((Q C_b - I S_b + 128) / 256)

exactly, with no saturation (the results lie in -182 to 181).

Distance
~~~~~~~~

Each rotated component v is decided to the nearest level with the
thresholds 0 and +-2A: dec(v) = -48 for v < -32, -16 for -32 <= v < 0, 16 for
0 <= v < 32 and 48 for v >= 32. The error e = v - dec(v) saturates to
-15 to 15, and the distance of the symbol is e_I^2 + e_Q^2 (0 to 450).

For each input cycle, sub-block j and test phase b, M_j(b) is the sum of the
16 distances of the sub-block (0 to 7,200).

Window and estimate
~~~~~~~~~~~~~~~~~~~

The sub-blocks form one stream in time: sub-block j of cycle n has stream
index s = 7n + j. Sub-blocks before stream index 0 (before the first cycle
after a datapath reset) have M = 0. With the window half-width K (0 to 3)
of the cycle's settings, the window sum of stream index s is

  W_s(b) = sum of M_(s+m)(b) for m = -K to K

(at most 50,400). The estimate b_s is the b with the smallest W_s(b), and
the smallest b on a tie. All-zero input, for example, gives the same
distance 450 at every b, so every estimate is 0.

Unwrapping
----------

The unwrapper keeps a quadrant count q (mod 4). For each stream index s in
order, d = b_s - b_(s-1) and

* if d > 8, q decreases by 1 (a down-step),
* if d < -8, q increases by 1 (an up-step),
* otherwise q is unchanged, so d = 8 and d = -8 give no step.

q_s is the count after the step of s. Before stream index 0 the estimate is
8 and q is 0. The phase index u_s = b_s + 16 q_s mod 64 is in units of pi/32,
and the estimated phase is (u_s - 8) pi/32. A step at s is located at the
first symbol of its sub-block and is recorded for the slip locator (see Slip
position).

Derotation
----------

Every symbol of sub-block s is rotated by its estimate. The fine part is the
test rotation by b_s, saturated to -127 to 127 in each component. The coarse
part then rotates by q_s quarter turns with rotq, where

  rotq((I, Q), 0) = (I, Q)      rotq((I, Q), 1) = (Q, -I)

  rotq((I, Q), 2) = (-I, -Q)    rotq((I, Q), 3) = (-Q, I)

is multiplication by (-j)^k. The result y = rotq(sat(R(x, b_s)), q_s) is the
derotated symbol. It is what the pilot detector compares, and it enters the
delay line.

Framing
-------

A frame is F cycles long, F from the settings. Framing is decided on ticks
only, and ``in_frame_start_i`` is read only in taken cycles. The frame cycle
index fc of each input cycle counts from 0 at each frame boundary.

Framing has three states: none (after a datapath reset), confirmed, and in
doubt. For each input cycle, with fs its frame-start bit:

* None: a frame start is accepted and opens framing, which becomes
  confirmed, with fc = 0. Cycles before it belong to no frame and hold no
  pilots.
* Otherwise the cycle is expected when fc of the previous cycle is F - 1,
  with F of the previous cycle's settings. An expected cycle is a frame
  boundary (fc = 0) whether or not it has a frame start.

  * Expected, with fs: the frame start is accepted and framing is
    confirmed. Any candidate (below) is dropped.
  * Expected, without fs: a missing frame start. It is counted, framing is
    in doubt, and the flywheel carries on from fc = 0.
  * Not expected, with fs, and a candidate started exactly F' cycles
    earlier: the frame start is accepted, framing moves here (fc = 0) and
    is confirmed, and the candidate is dropped. F' is F of the active set
    as it was in cycle c + 1 of the candidate's taken cycle c, the set that
    the candidate would have taken had it been accepted. A framer that
    changes F after a COMMIT of the new F is therefore followed within two
    frames.
  * Not expected, with fs, otherwise: an unexpected frame start. It is
    counted, framing is in doubt, fc runs on, and this cycle becomes the
    candidate in place of any earlier one.
  * Not expected, without fs: fc runs on. A candidate that has reached F'
    cycles without a frame start is dropped.

Framing therefore moves after two consecutive frame starts agree on a new
position, and a single stray frame start leaves it where it was. A cycle
votes (see Pilot detector) only when framing is confirmed after that cycle's
update. ``out_frame_start_o`` is high on output cycles with fc = 0, which
are the accepted frame starts and the flywheel's boundaries at missing ones.

Each accepted frame start takes a snapshot of the settings (see Settings).

Pilots
------

Symbol k of a frame (k = 112 fc + lane) is a pilot when k mod P = 0, with P
from {28, 56, 112, 224} of the cycle's settings. Pilots therefore sit on
lanes 0, 28, 56 and 84 for P = 28, lanes 0 and 56 for P = 56, lane 0 for
P = 112, and lane 0 of every cycle with an even fc for P = 224.

Pilot number i = k / P of a frame is a corner point chosen by two bits of a
PRBS per polarization. The PRBS is x^15 + x^14 + 1 in a 15-bit register
r[14:0], loaded with the polarization's seed at every frame boundary
(including the flywheel's). Each step outputs o = r[14] xor r[13] and shifts
r to {r[13:0], o}. Output bit 2i sets the sign of I and bit 2i + 1 the sign
of Q of pilot i, where a 1 gives -3A = -48 and a 0 gives +48. Pilot 0 uses
the first two bits after the load. The seed of each polarization comes from
the settings of the frame.

The quadrant of a point is taken from its sign bits, with zero counted as
positive: 0 for I >= 0, Q >= 0; 1 for I < 0, Q >= 0; 2 for I < 0, Q < 0; 3
for I >= 0, Q < 0. A rotation by +pi/2 moves a corner point to the next
quadrant.

For each pilot the detector takes the offset o = quadrant(y) - quadrant(s)
mod 4 of the derotated pilot y against the sent pilot s.

Pilot detector
--------------

Each polarization has a reference correction c_ref (0 to 3), a lock state
and a history of up to 8 pilots. After a datapath reset, c_ref is 0, the
polarization is unlocked and the history is empty.

Voting
~~~~~~

In each cycle that votes and holds pilots, the cycle's pilots are appended
to the history in lane order, and the history keeps its 8 newest. Each
pilot's vote is r = o - c_ref mod 4 against c_ref as it stands before this
cycle. Over the newest V pilots of the history (all of them when it holds
fewer), n_k is the number with r = k. With V and T of the cycle's settings
(V/2 < T <= V), the first of the following that holds is declared:

* Unlocked, and some n_k >= T: an acquisition of k. c_ref advances by k, the
  polarization is locked and the history is cleared.
* Locked, and n_k >= T for some k != 0: a slip of k. c_ref advances by k
  and the history is cleared.
* Locked, and n_1 + n_2 + n_3 >= T: a loss of lock. The polarization is
  unlocked and the history is cleared. c_ref holds.

Because T > V/2, at most one k can reach T. The pilots of one cycle are
counted together, so at most one declaration is made per cycle and
polarization. A cycle that does not vote (framing none or in doubt) or holds
no pilot changes nothing. Slips, acquisitions and losses are declared and
counted with correction on or off, and c_ref follows them in both cases.

Slip position
~~~~~~~~~~~~~

Positions are symbols of the input stream: lane l of input cycle n is
position 112n + l.

Every pilot position closes an interval. The interval of a pilot runs from
the symbol after the previous pilot position (or from position 0 when there
was none since the datapath reset) to the pilot itself, inclusive. Pilot
positions in cycles that do not vote close intervals too. A down-step can
explain a slip of 1 and an up-step a slip of 3, and no step explains 0 or 2.

The start of a slip is searched among the pilots appended to the history
since the last declaration, and not only among the 8 that the history
keeps, because with V = 8 the last pilot that agreed can leave the history
before the vote reaches T (P = 28 with T of 6 or more, for example). After a
slip or an acquisition the search starts again from the pilots of the
deciding cycle, with r taken again against the new c_ref, so a pilot of that
cycle that already agrees with the new correction can be a. After a loss of
lock, and after the datapath reset, it starts with no pilot. For the pilots
searched, in the order they were appended, the detector keeps:

* a, the newest of them with r = 0, if there is one;
* the pilot appended right after a, or the first of them when none has
  r = 0, with the last down-step and the last up-step located in its
  interval.

A slip of k, or an acquisition of k other than the first since the datapath
reset, declared on input cycle n, is given a start position from the pilots
searched before the declaration, this cycle's included, with r against c_ref
as it stood before this cycle.

* If a exists and a pilot follows it, the start is the last step of the
  right kind in the interval of the pilot after a, if that interval begins
  right after a and holds one, and otherwise the symbol after a. The
  interval begins later when a cycle that did not vote holds a pilot
  position between the two.
* If a is the newest pilot, the start is the symbol after a.
* If no pilot has r = 0, the start is the last step of the right kind in the
  interval of the first pilot, if there is one, and otherwise the first
  symbol of that interval.

The first acquisition since the datapath reset starts at position
112 max(n - BACK_LIMIT, 0), the oldest symbol still in the delay line.

Every start is then limited from below by 112 max(n - BACK_LIMIT, 0) (lane
0 of cycle n - 16) and by the position of the previous event of the
polarization since the datapath reset. The result is the event's position.

These rules bound the error of a single abrupt quarter- or half-turn jump
on a noiseless channel, at every legal P, V and T. Let p be the last pilot
before the jump, and take correction on, bypass off, the polarization locked
before the cycle of p, and framing confirmed in every cycle from p to the
deciding cycle. Then p is a, at most V P symbols (16 cycles) before the
deciding cycle, and the start lies in the interval of the pilot after p,
which also holds the jump. The jump therefore leaves fewer than P data
symbols with a wrong correction.

Events
~~~~~~

An event is a position and a new value c for the exit's correction. With
correction on (CORR_EN of the cycle's settings), every slip and acquisition
declared on cycle n issues an event with c = c_ref after the declaration.
With correction off no event is issued, and a loss of lock never issues one.

When the settings of an accepted frame start at cycle f have CORR_EN = 1 and
those of cycle f - 1 had CORR_EN = 0, the frame start issues a restart
event at position 112f with c = c_ref as it stands before cycle f's
declaration. A slip or acquisition declared on cycle f then issues its own
event after the restart, by the rules above, so the restart is the previous
event that limits it. For the first cycle after a datapath reset the
previous settings are the reset settings.

Events apply in the order they were issued, and by these rules no event lies
before the previous one. An output cycle of one polarization holds at most
one restart, which lies at lane 0, and at most two other events. For
example, with P = 28 and V = T = 1 a slip declared on cycle f can start at
lane 57 of f after the restart at lane 0, and a slip declared on f + 1 can
start at lane 85 of f.

A slip or acquisition event of input cycle n waits from tick n + 16 until
its output cycle, so at most 18 of them wait at once in a polarization,
within QUEUE_DEPTH.

Exit
----

The exit holds the applied correction c_out (0 after a datapath reset) of
each polarization. For output cycle n, lane l takes c(l), the value of the
newest event of the polarization whose position lies in cycle n at or before
112n + l, or c_out when there is none. c_out then takes c(111).

The output symbol is rotq(y, c(l)), or the input symbol x unchanged when
BYPASS of the cycle's settings is 1. ``out_slip_o`` is high in an output
cycle that holds the position of an event, in bypass too. ``out_lock_o`` in
output cycle n is the lock state after the detector's decision on input
cycle n. Bypass changes only the output symbols. The estimator, the detector
and the events run as they do without it.

With correction on, c_out equals c_ref once the events of every decision
have been applied.

Settings
--------

The settings are K, P, V, T, F, SEED_X, SEED_Y, CORR_EN and BYPASS. APB
writes go to a shadow set, and a COMMIT copies the shadow set to the active
set and advances the 16-bit epoch, modulo 2^16.

An accepted frame start in taken cycle c takes a snapshot of the active set
as it is in cycle c + 1. Every input cycle is handled under the set of its
frame, the snapshot of the last accepted frame start at or before it. Cycles
after a datapath reset and before its first accepted frame start use the
reset set. So every symbol of a frame sees one set at every depth, from the
estimator's K to the exit's BYPASS, and a missing frame start keeps the set
of the frame before.

STATUS.PENDING is set at the edge that ends a COMMIT's access phase and
cleared at the edge that ends cycle c + 1 of an accepted frame start's taken
cycle c. A COMMIT in cycle c + 1 is too late for that frame start, so
PENDING stays set.

Registers
---------

cyb_cpr_ctrl is an APB4 slave with 32-bit data. Reserved bits read as zero
and ignore writes.

===========  ======  ======  ======================================================  ==========
Register     Offset  Access  Fields                                                  Reset
===========  ======  ======  ======================================================  ==========
ID           0x000   RO      [31:0] 0xCA5DCB51                                       0xCA5DCB51
CAPS         0x004   RO      [7:0] LANES, [15:8] SUB, [23:16] PHASES,                0x14101070
                             [31:24] QUEUE_DEPTH
SCHED        0x008   RO      [7:0] LAT_TICKS, [15:8] DET_TICKS                       0x00000C22
EST          0x010   RW      [1:0] K, [5:4] PSEL, [11:8] V, [15:12] T                0x00003412
FRAME        0x014   RW      [15:0] F                                                0x00000100
SEED_X       0x018   RW      [14:0] SEED                                             0x00007FFF
SEED_Y       0x01C   RW      [14:0] SEED                                             0x00005A5A
CTRL         0x020   RW      [0] CORR_EN, [1] BYPASS                                 0x00000001
COMMIT       0x024   WO      [0] write 1 to commit; reads 0                          0x0
EPOCH        0x028   RO      [15:0] active epoch                                     0x0
STATUS       0x02C   RO      [0] PENDING, [1] FRAMED, [2] LOCK_X, [3] LOCK_Y         0x0
ACT_EST      0x030   RO      active set, layout of EST                               0x00003412
ACT_FRAME    0x034   RO      active set, layout of FRAME                             0x00000100
ACT_SEED_X   0x038   RO      active set, layout of SEED_X                            0x00007FFF
ACT_SEED_Y   0x03C   RO      active set, layout of SEED_Y                            0x00005A5A
ACT_CTRL     0x040   RO      active set, layout of CTRL                              0x00000001
IRQ_STATUS   0x050   W1C     [0] SLIP_X, [1] SLIP_Y, [2] LOSS_X, [3] LOSS_Y,          0x0
                             [4] FRAMING
IRQ_ENABLE   0x054   RW      layout of IRQ_STATUS                                    0x0
CNT_CLEAR    0x05C   WO      [0] write 1 to clear every counter; reads 0             0x0
CNT_x_LO     0x100+  RO      [31:0] counter bits 31:0, latches bits 47:32            0x0
CNT_x_HI     +4      RO      [15:0] latched bits 47:32                               0x0
===========  ======  ======  ======================================================  ==========

PSEL selects P: 0 for 28, 1 for 56, 2 for 112 and 3 for 224. The reset set
is therefore K = 2, P = 56, V = 4, T = 3, F = 256 cycles, correction on and
bypass off. STATUS.FRAMED is 1 while framing is confirmed, and LOCK_X and
LOCK_Y show the lock state.

Counters
~~~~~~~~

The counters, each 48 bits, at 8-byte steps from 0x100:

======  ==============  ==============================================================
Offset  Counter         Increment
======  ==============  ==============================================================
0x100   CNT_SLIP_X      1 per slip of X
0x108   CNT_SLIP_Y      1 per slip of Y
0x110   CNT_ACQ_X       1 per acquisition of X
0x118   CNT_ACQ_Y       1 per acquisition of Y
0x120   CNT_LOSS_X      1 per loss of lock of X
0x128   CNT_LOSS_Y      1 per loss of lock of Y
0x130   CNT_PILOT_X     1 per pilot of X in a cycle that votes (up to 4 per cycle)
0x138   CNT_PILOT_Y     1 per pilot of Y in a cycle that votes
0x140   CNT_MISM_X      1 per such pilot of X with r != 0
0x148   CNT_MISM_Y      1 per such pilot of Y with r != 0
0x150   CNT_FRAMES      1 per accepted frame start
0x158   CNT_MISSING     1 per missing frame start
0x160   CNT_UNEXPECTED  1 per unexpected frame start
======  ==============  ==============================================================

Counters wrap modulo 2^48. Reading a counter's LO word returns bits 31:0 and
copies bits 47:32 of the same value into that counter's own latch, which its
HI word returns. CNT_CLEAR clears every counter and every latch.

The framing events of input cycle n are counted at the edge that ends cycle
c(n) + 2, and the detector's events of input cycle n at the edge that ends
cycle c(n + DET_TICKS) + 2. An event counted at the edge that ends cycle e
is lost when the datapath reset is active in any cycle from c(n) + 1 to e,
or when the APB reset is active in cycle e. A read whose access phase is in
a later cycle sees the count.

STATUS.FRAMED (framing confirmed), LOCK_X and LOCK_Y are copies of the
datapath's state taken at every edge, so they change at the same edges as
the counts of the cycle that changed them. They read 0 in the cycle after a
cycle in which the datapath reset is active, in every cycle of the APB
reset and in the first cycle after it.

Interrupt
~~~~~~~~~

IRQ_STATUS has five sticky causes: SLIP_X and SLIP_Y, set by every slip of
the polarization, LOSS_X and LOSS_Y, set by every loss of lock, and
FRAMING, set by every missing or unexpected frame start. Acquisitions set
no cause. Causes are set at the edge where the event is counted. ``irq_o``
is high when some cause is set in IRQ_STATUS and enabled in IRQ_ENABLE, and
it follows the registers with no further delay. A write of 1 clears a cause.

APB behaviour
~~~~~~~~~~~~~

Transfers complete with no wait state: ``pready_o`` is high in every cycle
outside the APB reset. A write takes effect at the edge that ends its access
phase. A read returns the register as it is during its access phase.

``pstrb_i`` selects the bytes written, and the register's legality check
applies to the value after the merge. Bytes without strobe keep their value,
and a bit of COMMIT, CNT_CLEAR or IRQ_STATUS in a byte without strobe is
taken as 0. ``pprot_i`` is ignored.

``pslverr_o`` is high in the access phase, and the write has no effect, for:

* an address that is not in the map, including any address not a multiple
  of 4;
* a write to a read-only register;
* a write to EST whose merged V is 0 or greater than 8, or whose merged T is
  not in V/2 < T <= V (that is, 2T > V and T <= V);
* a write to FRAME whose merged F is 0;
* a write to SEED_X or SEED_Y whose merged SEED is 0.

Reads never fail except at unmapped addresses. Outside an access phase
``prdata_o`` and ``pslverr_o`` are undefined.

Resets and ready
----------------

Each reset input is synchronized on both edges. The internal reset of a
domain is active in cycle c + 2 exactly when its input was low in cycle c.
The clock must run during reset.

Datapath reset
~~~~~~~~~~~~~~

While the datapath reset is active, ``ready_o``, ``out_valid_o``,
``out_frame_start_o``, ``out_lock_o`` and ``out_slip_o`` are low, and every
cycle in flight is discarded. ``ready_o`` is high in every cycle outside the
datapath reset, and input in a cycle with ``ready_o`` low is ignored. After
the reset, ticks count from 0, framing is none, both polarizations are
unlocked with c_ref = c_out = 0 and empty histories, the queue is empty, and
the datapath uses the reset set until its first accepted frame start. The
registers, the active set, the epoch and the counters are kept.

APB reset
~~~~~~~~~

While the APB reset is active, ``pready_o``, ``pslverr_o`` and ``irq_o`` are
low, every register, latch and counter is at its reset value, the active set
is the reset set and the epoch is 0. Events counted in those cycles are
lost. The datapath runs on under the set of each frame, and a frame start
whose cycle c + 1 is in the APB reset or later takes the reset set, until
the next COMMIT.

Requests that meet
------------------

==========================================================  ===============================================
Requests in one cycle                                       Outcome
==========================================================  ===============================================
COMMIT access phase in the taken cycle of an accepted       the frame gets the new set, and PENDING is 0
frame start                                                 after it
COMMIT access phase one cycle after that taken cycle        the frame gets the old set, PENDING stays 1
two COMMITs between frame starts                            epoch + 2, the second shadow set applies
CNT_CLEAR and a counter increment                           the counter holds the increment alone
counter LO read and an increment                            the read returns the value before the
                                                            increment, and the latch its bits 47:32
IRQ_STATUS write of 1 and a new event of that cause         the cause stays set
APB reset and a counted event                               the event is lost
datapath reset and APB transfers                            independent
a slip or acquisition on the cycle of a correction-on       a restart at lane 0, then the declaration's
frame start                                                 own event
two events in one output cycle                              both apply, each from its own lane
==========================================================  ===============================================

Constants
---------

===========  =====  ==========================================================
Constant     Value  Meaning
===========  =====  ==========================================================
LANES        112    symbols per polarization per cycle
SUB          16     symbols per sub-block (S)
NUM_SUB      7      sub-blocks per cycle
PHASES       16     test phases (B)
AMP          16     level A of the 16QAM constellation
ERR_MAX      15     saturation of each error component
HISTORY      8      pilots in the history (largest V)
BACK_LIMIT   16     cycles an event may reach back from its cycle
LAT_TICKS    34     ticks from input to output
DET_TICKS    12     ticks from input to the detector's counted decisions
QUEUE_DEPTH  20     events that each polarization's queue holds
===========  =====  ==========================================================
