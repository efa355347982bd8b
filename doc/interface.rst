Cayambe-SDFEC interface specification
=====================================

Cayambe-SDFEC decodes a soft-decision staircase code. It takes 12 rows of
6-bit channel LLRs per valid cycle, decodes each block with three
Chase-Pyndiah soft stages and two hard stages, and delivers 12 rows of 180
payload bits per cycle at a latency that is fixed in valid input cycles. A
decoding profile set over APB selects, per block, how hard each stage works.

This document states what is seen at the ports and registers. It is the
reference for the transaction-level model and the tests. Numbers named in
capitals are constants of ``rtl/cyb_pkg.sv``, and their values are given here
once. The design rationale is in the architecture notes and in
``doc/design_review.rst``.

Ports
-----

All signals are synchronous to ``clk_i`` and sampled on its rising edge.
"Cycle c" is the clock period that ends with rising edge c. A port in cycle
c means its value during that cycle.

=====================  ===  ====================  =================================================
Port                   Dir  Width                 Meaning
=====================  ===  ====================  =================================================
``clk_i``              in   1                     clock for the datapath and APB, 480 MHz
``rst_ni``             in   1                     datapath reset, active low
``presetn_i``          in   1                     APB and register reset, active low
``ready_o``            out  1                     the datapath takes input in this cycle
``in_valid_i``         in   1                     input row group valid
``in_block_start_i``   in   1                     first row group of a block
``in_llr_i``           in   12 x 216 x 6          ``in_llr_i[r][c]``: LLR of row 12g + r, column c
``out_valid_o``        out  1                     output row group valid
``out_block_start_o``  out  1                     first row group of a block
``out_data_o``         out  12 x 180              ``out_data_o[r][c]``: decoded bit of row 12g + r, column c
``status_valid_o``     out  1                     ``status_o`` holds a block's status
``status_o``           out  ``status_t``          per-block status word
``paddr_i``            in   12                    APB address (byte address)
``psel_i``             in   1                     APB select
``penable_i``          in   1                     APB enable
``pwrite_i``           in   1                     APB write
``pwdata_i``           in   32                    APB write data
``pstrb_i``            in   4                     APB write strobes
``pprot_i``            in   3                     APB protection, ignored
``prdata_o``           out  32                    APB read data
``pready_o``           out  1                     APB ready
``pslverr_o``          out  1                     APB error
``irq_o``              out  1                     interrupt, level, active high
=====================  ===  ====================  =================================================

The top module is ``cyb_sdfec`` with the parameter ``TP_LANES`` (1 to 93,
93 at full size), the number of test patterns each soft stage can run.
Packed arrays use the index order given above, so ``in_llr_i[r][c]`` is
``in_llr_i[(r*216 + c)*6 +: 6]`` when flattened.

The code
--------

Field and positions
~~~~~~~~~~~~~~~~~~~

Arithmetic is in GF(2^9) with the primitive polynomial x^9 + x^4 + 1, and
alpha is the element x. A field element is a 9-bit vector whose bit i is the
coefficient of alpha^i.

The component code is BCH(511,475) with t = 4, shortened to 432 bits. Its
generator g(x) is the product of the minimal polynomials of alpha,
alpha^3, alpha^5 and alpha^7, of degree 36. Codeword position p (0 to 431)
is the coefficient of x^(431 - p), so it has the locator
X_p = alpha^(431 - p). The 79 exponents 432 to 510 are the shortened
positions, which are always zero and never appear in a codeword.

The syndromes of a 432-bit word are S_j = sum of X_p^j over the positions p
that hold a one, for j = 1, 3, 5 and 7. The column syndrome of position p is
(X_p, X_p^3, X_p^5, X_p^7).

Staircase
~~~~~~~~~

A block B(k) is 216 x 216 bits. Row i of B(k) holds payload in columns 0 to
179 and parity in columns 180 to 215. Codeword i of the pair
P(k) = [B(k-1)^T B(k)] is column i of B(k-1) followed by row i of B(k):
position p < 216 is B(k-1)[p][i] and position p >= 216 is B(k)[i][p - 216].
Positions 0 to 395 are the message, and the parity positions 396 to 431
(columns 180 to 215 of B(k)) are set so that the codeword polynomial is a
multiple of g(x). The predecessor of the first block of a stream is the
all-zero block.

Decoding rule
~~~~~~~~~~~~~

Every stage decodes a syndrome with the same rule. Given S = (S1, S3, S5, S7)
and a forbidden set F, which is positions 0 to 215 in a chain-start pair
(see Ingress) and empty otherwise:

* If S is zero, the decode succeeds with no correction.
* Otherwise it succeeds if there is an error set E of 1 to 4 positions in
  0 to 431, none of them in F, whose syndrome equals S in all four
  components. Such an E is unique, and it is the correction.
* In every other case the decode fails.

Failure therefore covers locators with roots among the shortened exponents,
repeated roots, locators that do not split, five or more errors that steer
a nearest-codeword correction into the shortened positions, and syndromes
such as S1 = S3 = S5 = 1, S7 = 0 for which a closed-form solver finds a
lower-degree locator whose roots do not reproduce S5 and S7.

Number formats
--------------

An LLR is a 6-bit two's-complement value. A positive LLR favours bit 0 and a
negative one bit 1. The input value -32 is read as -31, so every LLR in the
decoder lies in -31 to 31 and its magnitude fits 5 bits.

An extrinsic W is a 6-bit two's-complement value in -31 to 31. Every sum
that forms an LLR or an extrinsic saturates to -31 to 31 and never wraps.

``alpha`` is a 5-bit unsigned value a, meaning a / 16 (0 to 1.9375).
``beta`` is a 5-bit unsigned value in LLR units (0 to 31).

Time base
---------

Ticks and slots
~~~~~~~~~~~~~~~

A cycle with ``in_valid_i`` and ``ready_o`` both high is a taken cycle. The
ingress turns each taken cycle into a tick or discards it (see Ingress).
Ticks are numbered from 0 after each datapath reset. Let c(tau) be the cycle
of the taken cycle that became tick tau.

The whole pipeline advances by one step per tick and holds in every other
cycle. Results therefore depend only on the sequence of taken cycles and the
ticks made of them, never on the gaps between them.

A slot is 18 consecutive ticks, numbered n = 0, 1, ... from the first tick
after reset. The block accepted in slot n is B(n), and its row group g
arrives in tick 18n + g. Every slot holds either a block or an aborted
partial block completed with filler ticks.

Latency
~~~~~~~

Row group g of B(n) leaves in cycle c(18n + g + LAT_TICKS) + R_IN + R_OUT.
With the constants below, LAT_TICKS = 214 and R_IN + R_OUT = 4, so at full
rate, with a tick in every cycle, the latency is 218 cycles. The output valid
pattern is the input's taken-cycle pattern delayed by 4 cycles, with the
ticks that carry no leaving row group left low.

A block leaves only after 214 further ticks. After the last block of a burst
the upstream must send FLUSH_BLOCKS = 12 further blocks. Flush blocks must
continue the staircase encoding from the last real block (for example, an
all-zero payload encoded against it). The last passes over a block decode the
pairs it forms with the blocks that follow it, and an unrelated block in that
position gives random syndromes that cause false corrections.

Pass schedule
-------------

Stage s (1 to 5) decodes pair P(n) in ticks 18n + O_s + t for t = 0 to 17. In
tick 18n + O_s + t it reads codeword group t, which is codewords 12t to
12t + 11: row group t of B(n) and column group t of B(n-1). Its result for
that group lands in tick 18n + O_s + t + L, where L is L_SOFT for stages 1
to 3 and L_HARD for stages 4 and 5.

Freshness: a read in tick tau sees every write that landed in a tick before
tau, and no write that lands in tau or later.

=================  ======  =================================================
Constant           Value   Meaning
=================  ======  =================================================
L_SOFT             22      soft stage, read to landing of its write
L_HARD             11      hard stage, read to landing of its flips
e_1 to e_4         7, 7,   extra spacing between stages s and s + 1
                   7, 2
O_1                0       stage 1 offset
O_2 to O_5         43, 86  stage offsets, O_s+1 = O_s + 36 + e_s
                   129,
                   167
LAT_TICKS          214     O_5 + 36 + L_HARD
R_IN, R_OUT        2, 2    register cycles at ingress and egress
FLUSH_BLOCKS       12      ceil(LAT_TICKS / 18)
=================  ======  =================================================

For block B(n), stage s makes its row pass Rs in P(n) and its column pass Cs
in P(n+1). R1 reads each row group in the tick it arrives. L_SOFT is larger
than 17, so no write of a pair has landed by the time that pair's newer block
could be aborted.

The depth of each step sets L_SOFT and L_HARD:

========================================  =====  =====
Step                                      Soft   Hard
========================================  =====  =====
storage read register                     1      1
soft input r                              1
syndrome and 8-of-432 tournament          5
LRP column syndromes                      1
decision syndrome                                1
BCH lane: pattern syndrome to checked     8      8
roots
reliability look-up and metric            2
best and competitor                       3
extrinsic and write register              1
guard and flip mask                              1
total                                     22     11
========================================  =====  =====

Soft stages
-----------

Soft stage s (1 to 3) decodes pair P(n) with ``tp``, ``alpha`` and ``beta``
of stage s from B(n)'s profile (see Profile). For each codeword, with
positions p = 0 to 431:

Soft input
~~~~~~~~~~

Each position has an LLR L and the other dimension's extrinsic W, both as
visible at the read tick. For p < 216 (column part) they are L and W_R of
B(n-1)[p][i]. For p >= 216 (row part) they are L and W_C of
B(n)[i][p - 216]. The ingress clears W_R and W_C of every new block, so both
read as zero until a write to them lands (W_C in R1, and W_R in C1 for rows
whose R1 write has not landed).

  r_p = sat(L + floor((a * W + 8) / 16))

where a is ``alpha`` and sat limits to -31 to 31. The hard decision is
h_p = 1 when r_p < 0, and the reliability is m_p = abs(r_p).

In a chain-start pair, positions 0 to 215 are known zeros: h_p = 0,
m_p = 31, they are never LRPs, never corrected and never written.

Least reliable positions
~~~~~~~~~~~~~~~~~~~~~~~~

The LRPs are the 8 positions with the smallest (m_p, p), compared first by
m_p and then by position, known zeros excluded. LRP 0 is the smallest.

Candidates
~~~~~~~~~~

S is the syndrome of h. Candidate k, for k = 0 to tp - 1, flips the LRPs
selected by bit i of the pattern table entry ``PATTERN[k]`` (bit i is LRP i).
The 93 entries are the subsets of the 8 LRPs of weight 3 or less, ordered
by the sum of (i + 1) over their members, then by weight, then by mask
value. The table is ``rtl/cyb_pattern_pkg.sv``; it begins with the empty
pattern, then LRP 0, LRP 1, LRP 2, {0,1}, LRP 3, {0,2}.

Candidate k decodes S xor (the column syndromes of its flipped LRPs) with
the decoding rule. If the decode fails, candidate k is invalid. Otherwise its
flip set F_k is the symmetric difference of the flipped LRPs and the
correction E_k, so a correction that lands on a flipped LRP cancels it. Its
metric is M_k = sum of m_p over F_k (at most 7 x 31 = 217).

Best and competitor
~~~~~~~~~~~~~~~~~~~

D is the valid candidate with the smallest metric, the lowest k on a tie. C
is the valid candidate with the smallest metric among those whose flip set
differs from F_D, the lowest k on a tie. C may not exist. Candidates with
k >= tp never take part.

Extrinsic
~~~~~~~~~

With d_p = h_p xor (p in F_D) and sign_p = +1 when d_p = 0 and -1 when
d_p = 1, the extrinsic written for position p is:

* sign_p x min(M_C - M_D, 31) where C exists and p is in exactly one of F_D
  and F_C;
* sign_p x beta everywhere else.

A codeword with no valid candidate is uncorrectable. It writes W = 0 at every
position and counts one for the stage.

Write-back
~~~~~~~~~~

The row part is written to W_R of B(n)[i][p - 216] and the column part to
W_C of B(n-1)[p][i]. Both land in tick 18n + O_s + t + L_SOFT. A chain-start
pair writes no column part. A bypassed or aborted pair writes nothing and
counts nothing.

Hard plane and hard stages
--------------------------

Hard plane
~~~~~~~~~~

From R4 onwards a block is decoded on a hard plane of two bits per position:
the channel sign ch = (L < 0) and the current decision d. R4 copies both when
it reads a row group, in the read tick, from the values it sees:

  d = 1 when L + W_R + W_C < 0 (summed without saturation)

R4 makes the copy also when stage 4 is disabled and when the pair is
bypassed.

A stage-3 column write to tile (a, b) of B(n) that lands in or after the tick
in which R4 read row group a of B(n) was missed by the copy. It updates the
plane: at each position of the tile where the decision computed with the new
W_C differs from the one computed with the W_C it replaces, d is set to the
new decision. In a tick where both the copy and such an update touch a
position, the update is applied after the copy.

Hard stages
~~~~~~~~~~~

Hard stage s (4 or 5) reads, for each codeword of pair P(n), the decisions d
of B(n-1)[p][i] for p < 216 (zero in a chain-start pair) and of
B(n)[i][p - 216] for p >= 216. For R4 these are the decisions being copied
in that tick. It computes the syndrome, applies the decoding rule and then
the anchor guard below.

* Zero syndrome: nothing is written.
* Successful decode: at each position of E, the complement of the bit the
  stage read is written to d. These writes land in tick
  18n + O_s + t + L_HARD and touch no other position.
* Failed decode: nothing is written and the codeword counts one for the
  stage.

A disabled stage (its ``EN`` bit of ``HARD`` in the profile is 0), a bypassed pair
and an aborted pair write nothing and count nothing.

Anchor guard
~~~~~~~~~~~~

A hard decode of five or more errors can succeed with a wrong correction,
and at the last passes nothing is left to undo it. Most such corrections
flip a bit whose other codeword the same stage has just found clean, so we
refuse them.

Each hard stage records an anchor bit for every codeword of the pair it
decodes. The anchor of codeword i of P(n) is set when its syndrome is zero
or its decode succeeds with exactly one corrected position. It is clear
otherwise: a failed decode (a failure by this guard included) and a
successful decode of two to four positions. The second case matters because
a wrong correction of a codeword with five to seven errors always has two or
more positions, and anchoring it would protect it from the repair by the
other dimension. The anchor is clear for every codeword of a pair that the
stage does not decode (stage disabled or pair bypassed). The anchors
are recorded whatever the stage's ``ANCHOR`` bit. An aborted pair may leave
anchors, because its abort can arrive after the stage has read it, but no
decode reads them: the pair after an aborted slot is always a chain start.

When stage s decodes P(n) and its ``ANCHOR`` bit is set in B(n)'s profile, a
successful decode of codeword i is a failure instead if E holds a column-part
position p (p < 216) such that:

* the anchor of codeword p of P(n-1), as recorded by stage s, is set,
* d = floor(i / 12) - floor(p / 12) < G_s, and
* it is not the stage's own flip in flight: codeword p of P(n-1) was
  anchored by a one-position correction at position 216 + i, and
  d <= L_HARD - 18 (-7).

Such a failure writes nothing and counts one for the stage, like any failed
decode. In a chain-start pair the column part is forbidden anyway, so the
guard never applies there.

G_s is O_s - O_(s-1) - 18 - L, where L is the latency of stage s - 1 (L_SOFT
for stage 3, L_HARD for stage 4). In the tiles with a larger difference the
column pass of stage s - 1 can still write bit B(n-1)[p][i] after stage s read
row p, so the anchor tells nothing about the value the bit has now. Without
this limit the guard refuses the correct repair of a late stage-4
miscorrection.

The third condition is there for the stage's own corrections. A
one-position correction of row p in P(n-1) lands L_HARD ticks after the row
was read, and at a difference of -7 or less the same stage reads
B(n-1)[p][i] for column i before that flip has landed. The column then still
sees the bit that row p corrected, and refusing it would count a false
failure or keep a second error in the column. Take stage 5 with one wrong
bit at (120, 0): R5 reads row 120 (group 10) and corrects position 216, C5
reads column 0 (group 0) before the flip lands and finds E = {120}. The
difference is -10 and row 120's correction was at 216 + 0, so the guard does
not apply and C5 writes the same correction. Every other anchored position
of the same column stays guarded.

The anchors are state that a pass leaves behind, like its corrections. The
anchors of P(n-1) follow from B(n-1)'s profile, so a COMMIT that turns a
stage on or takes bypass off gives the guard nothing to work with in the
first pair after it, and a guard failure in P(n-1) depends on B(n-1)'s
``ANCHOR`` bit.

For example, stage 5 decodes row 40 of B(n) in P(n) with one error and
corrects it, so the anchor of codeword 40 of P(n) is set. In P(n+1), column
17 of B(n) holds five errors and decodes to a four-position E that includes
position 40, the bit B(n)[40][17], which is correct. The groups give
1 - 3 = -2, below G_5. With ``ANCHOR5`` set the decode fails, the codeword
keeps its five errors and the stage counts one. Without the guard the decode
would write all four positions of E. Had the wrong flip been at row 5 of
column 130 instead, 10 - 0 = 10 is not below G_5, and the decode would stand.

Two plane writes of different passes never land on one position in one tick,
except a stage-4 correction and a stage-3 update, which both write the
complement of the decision R4 copied, so their order is free.

Egress
~~~~~~

Row group g of B(n) is read in tick 18n + g + LAT_TICKS, after every write of
C5 has landed. ``out_data_o[r][c]`` is d of B(n)[12g + r][c] for c = 0 to 179,
with ``out_block_start_o`` high for g = 0. ``out_block_start_o`` and
``out_data_o`` are undefined when ``out_valid_o`` is low, and ``status_o``
when ``status_valid_o`` is low.

Ingress
-------

The ingress classifies each taken cycle in one of four states. After a
datapath reset it is in HUNT.

=========  ====================  ====================================================
State      Taken cycle           Outcome
=========  ====================  ====================================================
HUNT       block-start high      tick, row group 0 of a new block, which starts a
                                 chain; go to LOCKED
HUNT       block-start low       discarded, not counted
LOCKED     row group g in 1..17  tick, row group g; after group 17 go to EXPECT
           expected, block-start
           low
LOCKED     block-start high at   misplaced (counted); the partial block is aborted;
           row group g in 1..17  this cycle is the first filler tick, at row group g;
                                 go to FILL (or HUNT after g = 17)
EXPECT     block-start high      tick, row group 0 of the next block of the chain;
                                 go to LOCKED
EXPECT     block-start low       missing (counted); discarded; the chain breaks; go
                                 to HUNT
FILL       any                   filler tick at the next row group, data ignored;
                                 block-start high is counted as misplaced and has no
                                 other effect; after row group 17 go to HUNT
=========  ====================  ====================================================

A block-start in the first taken cycle after an aborted slot is therefore
accepted. Filler ticks are taken cycles, so the outcome never depends on
input gaps.

Chains and flags
~~~~~~~~~~~~~~~~

A block accepted in HUNT starts a chain. Its pair is [0^T B(n)]: its
predecessor is the all-zero block, whose positions are the known zeros above.
A chain ends at a missing block-start, at a misplaced one, or at a datapath
reset. Each block's status carries three flags:

* ``chain_start``: the block started a chain.
* ``chain_next``: the block follows a chain-start block in its chain.
* ``chain_end``: the chain broke after this block (missing block-start, or
  the next block was aborted). Its column passes do not happen, because the
  next pair is aborted or is a chain start.

A block with any flag set is flagged. An aborted partial block never leaves
and has no status. Its pair writes nothing and counts nothing in every
stage, so pending write-backs of that pair are cancelled.

Profile, commit and epochs
--------------------------

The profile is ``tp``, ``alpha`` and ``beta`` for each soft stage, an enable
and an anchor guard for each hard stage, and the bypass. Software writes the
shadow registers and then COMMIT. A COMMIT copies the shadow set to the
active set and increments the 16-bit epoch, which wraps.

A block accepted with its block-start in cycle c takes the active set and
epoch that ``cyb_ctrl`` holds in cycle c + 1. It therefore includes every
COMMIT whose APB access phase was in cycle c or earlier. Two COMMITs between
block-starts both count: the epoch advances by two, and the next block gets
the shadow set of the second. A block's profile never changes after it is
accepted.

Every codeword is decoded under the profile of the newer block of its pair:
stage s decodes P(n) with B(n)'s profile, including B(n-1)'s column part.

In a bypassed pair no stage writes or corrects anything and no stage counts.
A stream that is entirely bypassed leaves as the signs of its LLRs (d = 1
where L < 0), at the same latency.

Status
------

``status_valid_o`` is high for one cycle per leaving block, in the cycle its
row group 17 leaves. ``status_o`` is a ``status_t``:

==================  =====  ======================================================
Field               Bits   Meaning
==================  =====  ======================================================
``epoch``           16     epoch of the block's profile
``chain_start``     1      flag, see Ingress
``chain_next``      1      flag
``chain_end``       1      flag
``uncorr[4:0]``     5 x 8  uncorrectable codewords of pair P(n), stage 1 in
                           ``uncorr[0]``
``corr_ones``       16     positions of B(n) with ch = 1 and d = 0 on leaving
``corr_zeros``      16     positions of B(n) with ch = 0 and d = 1 on leaving
==================  =====  ======================================================

The corrected counts cover all 46,656 positions, parity included. The
packed order is that of the struct in the package, ``epoch`` at the top.

Registers
---------

cyb_ctrl is an APB4 slave with 32-bit data. Reserved bits read as zero and
ignore writes.

===========  ======  ======  ==================================================  =====================
Register     Offset  Access  Fields                                              Reset
===========  ======  ======  ==================================================  =====================
ID           0x000   RO      [31:0] 0xCA5DFEC1                                   0xCA5DFEC1
CAPS         0x004   RO      [6:0] TP_LANES, [15:8] L_SOFT, [23:16] L_HARD       per build
SCHED        0x008   RO      [7:0] LAT_TICKS, [15:8] FLUSH_BLOCKS                per build
SOFT1..3     0x010,  RW      [6:0] TP, [12:8] ALPHA, [20:16] BETA                see below
             0x014,
             0x018
HARD         0x01C   RW      [0] EN4, [1] EN5, [2] ANCHOR4, [3] ANCHOR5          0xB
BYPASS       0x020   RW      [0] BYPASS                                          0x0
COMMIT       0x024   WO      [0] write 1 to commit; reads 0                      0x0
EPOCH        0x028   RO      [15:0] active epoch                                 0x0
ACT_SOFT1..3 0x030,  RO      active set, layout of SOFT1..3                      as SOFT1..3
             0x034,
             0x038
ACT_HARD     0x03C   RO      active set, layout of HARD                          0xB
ACT_BYPASS   0x040   RO      active set, layout of BYPASS                        0x0
IRQ_STATUS   0x050   W1C     [0] UNCORR, [1] RESYNC                              0x0
IRQ_ENABLE   0x054   RW      [0] UNCORR, [1] RESYNC                              0x0
IRQ_CFG      0x058   RW      [2:0] STAGE (1 to 5), [15:8] THRESHOLD              0x001
CNT_CLEAR    0x05C   WO      [0] write 1 to clear every counter; reads 0         0x0
CNT_x_LO     0x100+  RO      [31:0] counter bits 31:0, latches bits 47:32        0x0
CNT_x_HI     +4      RO      [15:0] latched bits 47:32                           0x0
===========  ======  ======  ==================================================  =====================

Profile reset values: TP = 42, 15, 15 for stages 1 to 3 (each limited to
TP_LANES), ALPHA = 8, 10, 12, BETA = 8, 10, 12.

The counters, each 48 bits, at 8-byte steps from 0x100:

======  =============  ===================================================
Offset  Counter        Increment
======  =============  ===================================================
0x100   CNT_UNC1       ``uncorr[0]`` of each status word
0x108   CNT_UNC2       ``uncorr[1]``
0x110   CNT_UNC3       ``uncorr[2]``
0x118   CNT_UNC4       ``uncorr[3]``
0x120   CNT_UNC5       ``uncorr[4]``
0x128   CNT_ONES       ``corr_ones``
0x130   CNT_ZEROS      ``corr_zeros``
0x138   CNT_BLOCKS     1 per status word
0x140   CNT_FLAGGED    1 per status word with any flag set
0x148   CNT_MISSING    1 per missing block-start
0x150   CNT_MISPLACED  1 per misplaced block-start
======  =============  ===================================================

Counters wrap modulo 2^48. Reading a counter's LO word returns bits 31:0 and
copies bits 47:32 of the same value into that counter's own latch, which its
HI word returns. CNT_CLEAR clears every counter and every latch.

A status word is counted at the edge that ends its ``status_valid_o`` cycle.
A missing or misplaced block-start in cycle c is counted at the edge that
ends cycle c + 2, and it is lost when the datapath reset is active in cycle
c + 1 or c + 2. A read whose access phase is in a later cycle sees the
count.

Interrupt
~~~~~~~~~

IRQ_STATUS has two sticky causes:

* UNCORR is set by a status word without flags whose ``uncorr`` for stage
  IRQ_CFG.STAGE is greater than IRQ_CFG.THRESHOLD. Flagged blocks never set
  it, so a resync does not raise a false uncorrectable alarm. Their counts
  still go to the counters.
* RESYNC is set by every missing or misplaced block-start.

Causes are set at the edge where the event is counted. ``irq_o`` is high
when some cause is set in IRQ_STATUS and enabled in IRQ_ENABLE, and it follows
the registers with no further delay. A write of 1 clears a cause.

APB behaviour
~~~~~~~~~~~~~

Transfers complete with no wait state: ``pready_o`` is high in every cycle
outside reset. A write takes effect at the edge that ends its access phase.
A read returns the register as it is during its access phase.

``pstrb_i`` selects the bytes written, and the register's legality check
applies to the value after the merge. Bytes without strobe keep their value,
and a bit of COMMIT, CNT_CLEAR or IRQ_STATUS in a byte without strobe is
taken as 0. ``pprot_i`` is ignored.

``pslverr_o`` is high in the access phase, and the write has no effect, for:

* an address that is not in the map, including any address not a multiple
  of 4;
* a write to a read-only register;
* a write to SOFT1..3 whose merged TP is 0 or greater than TP_LANES;
* a write to IRQ_CFG whose merged STAGE is 0 or greater than 5.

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
``out_block_start_o`` and ``status_valid_o`` are low and every block in
flight is discarded, including blocks partly delivered. ``ready_o`` is high
in every cycle outside the datapath reset, and input in a cycle with
``ready_o`` low is ignored. After the reset the ingress is in HUNT, ticks and
slots count from 0, and the first accepted block starts a chain. The
registers, the active profile, the epoch and the counters are kept.

APB reset
~~~~~~~~~

While the APB reset is active, ``pready_o``, ``pslverr_o`` and ``irq_o`` are
low, every register, latch and counter is at its reset value, the active set
is the reset profile and the epoch is 0. Status words and block-start events
counted in those cycles are lost. Blocks already accepted keep their
profile, decode as before and leave bit-exact. A block whose block-start is
in cycle c takes the reset profile and epoch 0 when cycle c + 1 is in the APB
reset or later, until the next COMMIT.

Requests that meet
------------------

=========================================================  ==============================================
Requests in one cycle                                      Outcome
=========================================================  ==============================================
COMMIT access phase and a block-start in the same cycle    the block gets the new profile and epoch
two COMMITs between block-starts                           epoch + 2, the second shadow set applies
CNT_CLEAR and a counter increment                          the counter holds the increment alone
counter LO read and an increment                           the read returns the value before the
                                                           increment, and the latch its bits 47:32
IRQ_STATUS write of 1 and a new event of that cause        the cause stays set
APB reset and a status word or block-start event           the event is lost
IRQ_CFG write and a status word                            the status word is compared with the old
                                                           IRQ_CFG
stage-4 correction and stage-3 plane update, one position  both write the same value, order free
R4 copy and stage-3 plane update, one position             the update applies after the copy
datapath reset and APB transfers                           independent
=========================================================  ==============================================
