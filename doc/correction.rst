Correction measurements
=======================

The correction targets are measured in the reference model, which is
bit-exact with the RTL, on 16QAM AWGN channels quantized to 6-bit LLRs.
``make correction`` runs ``dv/scripts/run_correction.py`` and writes
``build/model/correction_report.txt``. Every chunk of a run is a chain from
the all-zero block with 12 flush blocks after it, and runs with the same BER,
seed and block count decode the same LLR file. Both profiles use alpha
8, 10, 12 and beta 8, 10, 12 (stages 1 to 3), with both hard stages enabled.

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

Bit marking and the soft-stage sweeps (beta, alpha per stage, LLR scale and
the w = r' - r extrinsic, ``--subtract``) are in the runner but were not run.
The table of the earlier alpha, beta and scale sweeps at 1.5e-2 is in the
report of ``make correction``.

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

Results
-------

Measured with ``make correction`` (groups ``target-1.4e-2`` and
``tp-compare``) with the shipped rule, reset value HARD = 0xB.

==========================================  ========================  ==========================
Target                                      Before the guard          With the guard
==========================================  ========================  ==========================
42/15/15, 1.4e-2, 10,000 blocks, no error   missed, 16 in 15 blocks   met, 0 errors
93/93/93 no higher than 42/15/15, 1.5e-2    met, 0 vs 7               met, 0 vs 2
93/93/93 no higher than 42/15/15, 1.7e-2    met, 6,046 vs 6,738       met, 11,104 vs 11,747
93/93/93 no higher than 42/15/15, 1.9e-2    missed, 248,654 vs        missed, 409,463 vs
                                            231,758                   379,144
==========================================  ========================  ==========================

The comparisons before the guard ran 600 blocks on other seeds, so only the
verdicts compare across the columns. With the guard each comparison ran
1,000 blocks (seeds 2000 + BER x 1e4 and the next). At 1.9e-2 both profiles
have collapsed (post-FEC BER 9.8e-3 and 1.05e-2), and 93/93/93 stays worse.
