Correction measurements
=======================

The correction targets are measured in the reference model, which is
bit-exact with the RTL, on 16QAM AWGN channels quantized to 6-bit LLRs.
``make correction`` runs ``dv/scripts/run_correction.py`` and writes
``build/model/correction_report.txt``. Every chunk of a run is a chain from
the all-zero block with 12 flush blocks after it, and runs with the same BER,
seed and block count decode the same LLR file. Both profiles run with both
hard stages enabled, and each carries its own alpha and beta for stages 1 to
3:

========  ==========  ===========  ========================================
Profile   alpha       beta         Chosen by
========  ==========  ===========  ========================================
42/15/15  4, 5, 6     16, 20, 24   the sweep below, on tuning seeds
93/93/93  3, 4, 5     8, 10, 12    the sweep below, on tuning seeds
========  ==========  ===========  ========================================

Release 1.0 ran both profiles with the reset values, alpha 8, 10, 12 and beta
8, 10, 12. The classification and the guards below were measured with those.

Where the residual errors came from
-----------------------------------

``cyb_run --diagnose`` follows every decision and every hard decode against
the sent bits (see ``dv/model/README.rst``). We classified every wrong output
bit of the specified rules before the anchor guard, on the LLRs of the
target run at 1.4e-2 (10,000 blocks, seeds 1000 to 1002) and of the
comparison run at 1.5e-2 (1,000 blocks, seeds 2150 and 2151):

=====================================================  ================  ================
Class                                                  1.4e-2            1.5e-2
=====================================================  ================  ================
flipped by a C5 miscorrection                          16 in 15 blocks   9 in 3 blocks
stall (row at R5 and column at C5 hold 5+ errors)      0                 2 in 2 blocks
all residual errors                                    16 in 15 blocks   11 in 5 blocks
=====================================================  ================  ================

Every one of the 16 bits at 1.4e-2 looks the same. Its column codeword held
five to eight errors at C4 and at C5, both hard stages decoded it to a wrong
codeword, and C5 flipped a correct bit. The row codeword of that bit held no
error or one when R5 read it, so R5 had decoded it. Stage 3's column pass had
already chosen a wrong codeword for that column in every case, and all 16
columns lie in column groups 0 to 4. The single wrong bits in separate blocks
are therefore last-pass miscorrections, and none of them is a stall.

Guards tried
------------

Each guard is a run option of ``cyb_run`` (``--guard``, ``--guard-stages``,
``--fresh``, ``--anchor-max``) and each was run on the same LLR files as the
rule before it. "Anchoring" refuses a hard decode that would flip a
column-part bit whose row codeword the same stage decoded in the previous
pair. "Fresh" restricts it to tiles that the previous column pass wrote
before the row pass read them, and "at most N" sets an anchor only for a
decode of at most N corrections.

==================================================  =================  ==============
Hard-stage rule                                     1.4e-2, 10,000     1.5e-2, 1,000
==================================================  =================  ==============
none (the rule before the guard)                    16 in 15 blocks    11 in 5 blocks
anchoring, stages 4 and 5                           49 in 6 blocks     0
anchoring, stage 5                                  not run            7 in 7 blocks
fresh anchoring, stage 5                            20 in 7 blocks     3 in 3 blocks
fresh anchoring, stages 4 and 5                     not run            3 in 3 blocks
fresh anchoring, stage 5, at most 2                 not run            3 in 3 blocks
fresh anchoring, stage 5, at most 1 (chosen)        1 in 1 block       3 in 3 blocks
==================================================  =================  ==============

Anchoring in both stages clears 1.5e-2 but is three times worse at 1.4e-2.
There the errors are R4 miscorrections: R4 anchors the row it has just
miscorrected, and the guard then refuses C4's and C5's repairs. Anchoring
stage 5 alone refuses repairs of late C4 miscorrections, because R5 read the
row before C4's flip landed. The fresh limit removes those, and then R5's own
miscorrections of five-error rows were anchored the same way (20 bits, all
flipped by R5). A wrong correction of five to seven errors always has two or
more positions, so anchoring only decodes of at most one correction removes
them too.

The alpha and beta sweeps per profile follow below. Bit marking and the
w = r' - r extrinsic (``--subtract``) were each run once, on the 1.9e-2
comparison (see Results). The earlier alpha, beta and LLR scale sweeps of
42/15/15 at 1.5e-2 are in the report of ``make correction``.

The chosen rule
---------------

The specification gives the rule under "Anchor guard" (``HARD.ANCHOR4`` and
``ANCHOR5``, reset value with ANCHOR5 set). It lives entirely in the hard
stage: 216 anchor bits for the previous pair and 216 for the pair being
decoded, a count-of-one test on the decode result, and a masked OR over the
216 column-part flips in the guard step. The last anchors of a pair are
decided one tick before the first guard step of the next pair needs them.

The first form of the guard had no lower limit on the group difference and
no exemption. Its review (``doc/design_review.rst``) showed that it refuses
a correct repair where a stage reads a bit before its own one-position row
flip of that bit has landed. We measured two fixes on the same LLRs of the
1.4e-2 target run:

===================================================  ================
Form of the guard                                    1.4e-2, 10,000
===================================================  ================
first form (refuses some correct repairs)            1 in 1 block
lower limit d > L_HARD - 18                          8 in 8 blocks
the row's own flip in flight let through (shipped)   0
===================================================  ================

The shipped rule keeps the guard on every tile below G_s and lets through
only the one bit that the anchoring row decode flipped, where that flip has
not landed yet. It costs 216 flip records of 10 bits per pair and stage in
the hard stage. ``cyb_run --exempt-own 0`` gives the lower-limit form.

Alpha and beta per profile
--------------------------

Alpha and beta are fields of the profile, so each profile can carry its own
set. We swept them on tuning seeds, which no reported figure uses: 9000 +
BER x 1e4 and the next few (9140 to 9142, 9151, 9152, 9170, 9171, 9190 and
9191). One set per profile has to serve every BER, so the sweep ranks each
set at 1.7e-2 and 1.9e-2 together and never picks one per BER.
``make correction-tuning`` runs the sweep and writes
``build/model/tuning_report.txt``. It took 27 minutes with three jobs.

The coarse grid scales the release set (8, 10, 12) by common factors from
0.5 to 2 on alpha and on beta, rounded. Each cell gives the post-FEC errors
at 1.7e-2 and at 1.9e-2 in 300 blocks (tuning seeds 9170 and 9190), and the
columns are beta. For 93/93/93:

=============  ================  ================  ================  ================
alpha          4, 5, 6           8, 10, 12         12, 15, 18        16, 20, 24
=============  ================  ================  ================  ================
4, 5, 6        72 / 54,889       20 / 59,341       34 / 80,055       192 / 94,943
6, 8, 9        86 / 68,409       259 / 97,366      1,892 / 118,203   9,272 / 128,732
8, 10, 12      212 / 89,560      2,414 / 123,547   16,809 / 138,706  31,510 / 143,292
10, 13, 15     1,021 / 108,395   18,152 / 142,701  40,525 / 150,401  53,611 / 154,262
12, 15, 18     4,700 / 128,945   35,063 / 153,683  54,878 / 157,602  67,906 / 160,915
16, 20, 24     23,578 / 153,169  63,392 / 165,988  77,071 / 169,532  88,663 / 172,091
=============  ================  ================  ================  ================

For 42/15/15:

=============  ================  ================  ================  ================
alpha          4, 5, 6           8, 10, 12         12, 15, 18        16, 20, 24
=============  ================  ================  ================  ================
4, 5, 6        43,900 / 134,788  13,118 / 120,873  4,008 / 113,888   2,630 / 111,814
6, 8, 9        24,615 / 124,921  3,796 / 114,001   2,777 / 115,151   4,016 / 120,873
8, 10, 12      15,008 / 119,052  3,056 / 113,175   4,396 / 121,127   8,761 / 131,986
10, 13, 15     9,093 / 115,799   3,481 / 117,139   8,601 / 131,395   19,184 / 143,065
12, 15, 18     5,761 / 113,108   5,123 / 120,787   14,186 / 136,936  27,668 / 150,572
16, 20, 24     4,922 / 112,976   10,338 / 132,064  30,383 / 150,757  43,859 / 161,787
=============  ================  ================  ================  ================

The 93/93/93 profile gains far more than 42/15/15 from a smaller alpha, and
its best coarse point sat at the edge of the grid. With 93 patterns the soft
stages almost always find a valid candidate (15 to 21 uncorrectable
codewords per block and stage at 1.9e-2, against 62 to 102 for 42/15/15,
with the release set). We read this as the extrinsic of wrong candidates
outweighing the channel LLRs in the next stage, which a smaller alpha
prevents, but the sweep does not measure that cause. The finer grid for
93/93/93 on the same seeds, columns again beta:

=============  ==============  ============  ===========  ===========
alpha          2, 3, 4         4, 5, 6       6, 8, 9      8, 10, 12
=============  ==============  ============  ===========  ===========
2, 3, 4        1,285 / 72,019  218 / 60,652  70 / 51,688  22 / 50,155
3, 4, 5        753 / 69,479    63 / 53,458   50 / 50,827  12 / 47,209
4, 4, 4        857 / 68,657    249 / 57,880  37 / 49,701  35 / 49,763
4, 5, 6        350 / 66,092    72 / 54,889   16 / 52,464  20 / 59,341
5, 6, 7        335 / 69,046    72 / 60,722   28 / 62,677  33 / 68,398
2, 4, 6        666 / 71,239    129 / 58,251  41 / 52,734  28 / 55,198
4, 6, 8        374 / 70,381    82 / 63,454   27 / 63,537  21 / 74,026
=============  ==============  ============  ===========  ===========

Four more points around the best of it:

=======  ==========  ===========
alpha    beta        errors
=======  ==========  ===========
3, 4, 5  6, 8, 10    47 / 50,443
3, 4, 5  10, 12, 14  16 / 55,017
3, 3, 3  8, 10, 12   97 / 51,537
3, 4, 4  8, 10, 12   16 / 47,637
=======  ==========  ===========

The 42/15/15 surface is flat. Its finer points on the same seeds:

=========  ==========  ===============
alpha      beta        errors
=========  ==========  ===============
4, 5, 6    20, 24, 28  2,698 / 113,546
4, 5, 6    16, 20, 24  2,630 / 111,814
5, 6, 8    12, 15, 18  2,968 / 113,009
6, 8, 9    12, 15, 18  2,777 / 115,151
4, 6, 8    12, 15, 18  3,442 / 113,301
6, 6, 6    16, 16, 16  2,994 / 111,966
8, 8, 8    12, 12, 12  3,316 / 111,863
8, 10, 12  8, 10, 12   3,056 / 113,175
=========  ==========  ===============

The leading sets, with the release set beside them, then ran on the next
tuning seeds: 1,000 blocks at 1.5e-2 (seeds 9151 and 9152), 300 blocks at
1.7e-2 (9171) and at 1.9e-2 (9191). A change of the 42/15/15 set must keep
its 1.4e-2 target, so both of its sets also ran 10,000 blocks there (seeds
9140 to 9142). The figures are post-FEC errors:

========  =========  ==========  =======  ======  ======  =======
Profile   alpha      beta        1.4e-2   1.5e-2  1.7e-2  1.9e-2
========  =========  ==========  =======  ======  ======  =======
93/93/93  8, 10, 12  8, 10, 12   not run  0       4,311   121,018
93/93/93  3, 4, 5    8, 10, 12   not run  0       19      45,472
93/93/93  4, 4, 4    8, 10, 12   not run  0       45      46,201
93/93/93  4, 5, 6    6, 8, 9     not run  0       45      51,120
93/93/93  2, 3, 4    8, 10, 12   not run  0       78      48,306
42/15/15  8, 10, 12  8, 10, 12   0        1       4,526   112,301
42/15/15  4, 5, 6    16, 20, 24  0        2       3,920   110,006
42/15/15  6, 6, 6    16, 16, 16  not run  0       4,836   109,770
42/15/15  8, 8, 8    12, 12, 12  not run  1       4,589   109,283
========  =========  ==========  =======  ======  ======  =======

For 93/93/93 we chose alpha 3, 4, 5 and beta 8, 10, 12. It was the best
point at 1.7e-2 and at 1.9e-2 on both pairs of seeds. For 42/15/15 we chose
alpha 4, 5, 6 and beta 16, 20, 24. Its gain is small, 13 to 14% fewer errors
at 1.7e-2 and 1 to 2% at 1.9e-2 on both pairs of seeds, and at 1.9e-2 on
the second seeds two flatter sets did slightly better while losing at
1.7e-2. At 1.4e-2 and 1.5e-2 the counts are too small to rank the sets.

Results
-------

Measured with ``make correction`` with the shipped rule, reset value
HARD = 0xB, on the measurement seeds: 1000 to 1002 at 1.4e-2 and
2000 + BER x 1e4 and the next for each comparison. The run judges five
targets and fails, with a FAIL recorded for the check ``model-correction``,
when any of them is missed or was not measured:

* 42/15/15 with its own set leaves no post-FEC error in at least 10,000
  blocks at 1.4e-2 (group ``target-1.4e-2``).
* 42/15/15 with the release set does the same (``target-1.4e-2-release``).
* 93/93/93 leaves no more post-FEC errors than 42/15/15 at 1.5e-2, 1.7e-2
  and 1.9e-2, each profile with its own set (``tp-compare``).

The comparisons with the release set in both profiles
(``tp-compare-release``) are reference figures. The run prints them without
a verdict, because each shipped profile carries its own alpha and beta and
neither uses the release set. The figures before the guard are from the
earlier rule and are not judged either. The last run passed and gave the
figures below, the release 1.0 figures again exactly. It took 17.5 minutes
with three jobs on the shared development machine.

==========================================  =====================  ======================  ==========================
Target                                      Before the guard       With the guard,         With the guard and the
                                                                   release set             profiles' own alpha, beta
==========================================  =====================  ======================  ==========================
42/15/15, 1.4e-2, 10,000 blocks, no error   16 in 15 blocks        met, 0 errors           met, 0 errors
93/93/93 no higher than 42/15/15, 1.5e-2    0 vs 7                 reference, 0 vs 2       met, 1 vs 2
93/93/93 no higher than 42/15/15, 1.7e-2    6,046 vs 6,738         reference, 11,104 vs    met, 64 vs 9,937
                                                                   11,747
93/93/93 no higher than 42/15/15, 1.9e-2    248,654 vs 231,758     reference, 409,463 vs   met, 161,377 vs
                                                                   379,144                 374,414
==========================================  =====================  ======================  ==========================

The comparisons before the guard ran 600 blocks on other seeds, so only
which profile leaves fewer errors compares across the columns. The others ran 1,000 blocks per
comparison. With the release set, both profiles have collapsed at 1.9e-2
(post-FEC BER 9.8e-3 and 1.05e-2) and 93/93/93 is worse. With their own sets
93/93/93 leaves 4.2e-3 and 42/15/15 9.6e-3, and both still have errors in
997 and 998 of the 1,000 blocks. At 1.5e-2 the verdict rests on one bit
against two. All three are stalls (row at R5 and column at C5 with five or
more errors, ``cyb_run --diagnose``), and counts that small do not rank the
profiles. They show only that 93/93/93 is not worse on these LLRs.

The 42/15/15 set differs from the register reset values (alpha and beta
8, 10, 12), which software has to overwrite to get it. With the reset values
42/15/15 still meets the 1.4e-2 target (the middle column), and 93/93/93
with its own set leaves fewer errors than that 42/15/15 at all three BERs
(1 against 2, 64 against 11,747 and 161,377 against 379,144). That last
comparison is read from the report's tables and not judged by the run.
Making 4, 5, 6 and 16, 20, 24 the reset values would change the RTL and the
specification, so it is left as a possible next step.

Extrinsic and guard variants
----------------------------

The w = r' - r extrinsic and bit marking ran once each on the 1.9e-2
comparison with the profiles' own sets (group ``variants-1.9e-2``, seeds
2190 and 2191, 1,000 blocks). Bit marking at 40 acts in both hard stages on
top of the anchor guard. The figures are post-FEC errors:

=============================================  ==========  ==========
Rule                                           42/15/15    93/93/93
=============================================  ==========  ==========
shipped rule                                   374,414     161,377
w = r' - r where D and C differ (--subtract)   382,912     207,569
bit marking at 40, stages 4 and 5              368,914     159,751
=============================================  ==========  ==========

The w = r' - r extrinsic is worse for both profiles. Bit marking removes
1.5% and 1.0% of the errors. It would need a mark bit per position in the
hard plane and a check of it in each hard stage, which changes the RTL and
the specification, so it stays a possible next step and neither holds it.
