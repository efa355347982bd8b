# Cayambe-SDFEC

Soft-decision staircase FEC decoder for an 800G coherent DSP. It decodes
216 x 216-bit blocks of a 20%-overhead staircase code built on BCH(432,396)
component codes (BCH(511,475) shortened, t = 4), with three Chase-Pyndiah
soft stages and two hard stages, at one block per 18 cycles on a single
480 MHz clock in ASAP7.

```
              +---------+   +--------+   +--------+   +--------+   +--------+   +--------+   +--------+
 LLRs 12x216  |         |   | soft 1 |   | soft 2 |   | soft 3 |   | R4 copy|   | hard   |   |        |  12x180 bits
 ------------>| ingress |-->| slice 1|-->| slice 2|-->| slice 3|-->| slice 4|-->| plane  |-->| egress |------------>
 valid, start |         |   |        |   |        |   |        |   |        |   | hard4,5|   |        |  status
              +----+----+   +--------+   +--------+   +--------+   +--------+   +--------+   +---+----+
                   | snapshot             descriptor ring (epoch, profile, flags, counts)        |
              +----+---------------------------------------------------------------------------+----+
 APB4 <------>|  cyb_ctrl: shadow and active profile, COMMIT, epoch, 48-bit counters, interrupt       |---> irq
              +--------------------------------------------------------------------------------------+
```

Each stage reads 12 codewords per cycle, so it walks through a pair of
blocks in 18 cycles. The blocks in flight live in flip-flop slices beside
the stages. A column pass forwards the tiles it reads to the next slice, and
every write carries its block's tag. The pipeline is cut-through and
advances only on valid input cycles, so the latency is fixed in valid
cycles: 218 cycles at full rate.

## Features

- Ports, code, formats, schedule, decoding rules, registers and resets as
  specified in `doc/interface.rst`.
- BCH engine lane with a closed-form t = 4 locator and algebraic root
  finding (affine polynomial and a pipelined GF(2) elimination), exact
  against a root search over the 432 positions. Up to 93 lanes per codeword
  slot, each register stage gated by the tp carried with its group.
- Soft stages: soft input with alpha, 8-of-432 tournament, tp test
  patterns, correlation metric with cancellation, best and competitor, and
  the Pyndiah extrinsic with beta, saturated to 6 bits.
- Hard stages that write only the positions they correct and fail rather
  than correct a shortened or known-zero position, with an anchor guard
  that refuses a column correction of a bit whose row the same stage has
  just found clean (on in stage 5 at reset).
- Ingress with missing and misplaced block-start handling, filler ticks,
  resync, chain flags and per-block profile snapshots. Descriptor ring with
  in-order, exactly-once delivery.
- APB4 register block: shadow and active profile, COMMIT with a 16-bit
  epoch, eleven 48-bit counters read through a low-word latch, threshold and
  resync interrupts. Software header `sw/cyb_sdfec_regs.h`, checked against
  the RTL in simulation.
- Both resets synchronized on both edges, PREADY and ready_o low while their
  logic is in reset.

## Register summary

| Offset | Register | Access | Purpose |
|---|---|---|---|
| 0x000 | ID | RO | 0xCA5DFEC1 |
| 0x004 | CAPS | RO | TP_LANES, L_SOFT, L_HARD |
| 0x008 | SCHED | RO | LAT_TICKS, FLUSH_BLOCKS |
| 0x010-0x018 | SOFT1..3 | RW | shadow tp, alpha, beta |
| 0x01C | HARD | RW | shadow hard-stage enables and anchor guards |
| 0x020 | BYPASS | RW | shadow bypass |
| 0x024 | COMMIT | WO | copy shadow to active, advance the epoch |
| 0x028 | EPOCH | RO | active epoch |
| 0x030-0x040 | ACT_* | RO | active profile |
| 0x050-0x058 | IRQ_STATUS, IRQ_ENABLE, IRQ_CFG | W1C, RW, RW | interrupt causes, enables, stage and threshold |
| 0x05C | CNT_CLEAR | WO | clear every counter |
| 0x100-0x154 | CNT_*_LO, CNT_*_HI | RO | eleven 48-bit counters |

## Build and test

The test command is `make test`. CI runs `.ci/run`, which installs what it
needs, runs `make lint`, `make test`, `make elab`, `make coverage`,
`make mutants` and `make formal` with as many jobs as the machine has
cores, and ends with a line `N passed, N failed`. `tools/README.rst` says
which tool runs each step. Outside CI, `make synth` synthesizes each unit at
full size, `make pnr` lays out the units at their layout sizes and runs the
netlist tests (`make pnr-netlist` alone), `make correction` runs the
correction measurements in the model, `make correction-tuning` the alpha and
beta sweeps that chose each profile's set, `make test-long` and
`make test-full-size` run the long and full-size top-level sets, and
`make mutant-proofs` runs the proofs of the mutants found equivalent. The
carrier recovery's tests, coverage, proofs and mutants run in the same
groups. Outside CI, `make cpr-measure` measures its tracking, slip and jump
targets in the model, `make coverage-cpr` runs its coverage alone, and
`make cpr-formal-verilator` runs its proofs' SVA twins in Verilator.

## Release

The decoder is release 1.0: every unit of its `make pnr` passes its layout,
sign-off and equivalence checks, and its netlist tests pass. Its known
issues below hold missed figures and parts not built, and no missing
feature, data corruption or hang.

The carrier recovery block has every unit built, wired into `cyb_cpr` and
tested there, and meets its correction and latency targets, but it is not
released. Every unit passes its layout, sign-off, equivalence and netlist
checks, but the whole top synthesized as one run misses the layout
estimate, and the metric and the derotator miss 480 MHz with ideal clocks
(see the known issues).

`.ci/run` was run from a clean clone with an empty HOME on the 8-core
development machine, with nothing else running. Every group passed, 371
checks with no failure in 38 minutes (lint 165 s, test 456 s, elab 82 s,
coverage 91 s, mutants 1,067 s, formal 373 s). By the serial times of its
mutants and their clean runs the carrier recovery holds about 30% of the
mutant group's work (1,066 of 3,510 s), which puts its share near 11 of the
38 minutes.

## Measured results

Each figure names the make target that measured it. Runs were made on the
development machine; the correction runs use the reference model, the rest
the RTL.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput | one block per 18 cycles in every profile | met: every full-rate top test takes a row group every cycle | `make test` (`top_full_*`) |
| Latency at full rate | at most 220 cycles, fixed | 218 cycles in every profile (214 ticks + 4) | `make test` (`top_full_rate`) |
| 42/15/15, both hard stages, 1.4e-2, 10,000 blocks, measurement seeds | no post-FEC error | own set: met, 0 errors. Release 1.0 set: met, 0 errors; 16 in 15 blocks before the anchor guard | `make correction` (`target-1.4e-2`, `target-1.4e-2-release`) |
| 93/93/93 vs 42/15/15 at 1.5e-2, 1,000 blocks, measurement seeds | no higher | own sets: met, 1 against 2 errors. Release 1.0 set, reference only: 0 against 2 | `make correction` (`tp-compare`, `tp-compare-release`) |
| 93/93/93 vs 42/15/15 at 1.7e-2, 1,000 blocks, measurement seeds | no higher | own sets: met, 64 against 9,937 errors. Release 1.0 set, reference only: 11,104 against 11,747 | `make correction` (`tp-compare`, `tp-compare-release`) |
| 93/93/93 vs 42/15/15 at 1.9e-2, 1,000 blocks, measurement seeds | no higher | own sets: met, 161,377 against 374,414 errors. Release 1.0 set, reference only: 409,463 against 379,144 | `make correction` (`tp-compare`, `tp-compare-release`) |
| w = r' - r and bit marking at 1.9e-2, own sets, 1,000 blocks, measurement seeds | none (model options) | 93/93/93: 207,569 and 159,751 errors; 42/15/15: 382,912 and 368,914 | `make correction` (`variants-1.9e-2`) |
| Alpha and beta sweep, 1.7e-2 and 1.9e-2, 300 blocks a point, tuning seeds | none (chooses the sets) | best 93/93/93 point 12 and 47,209 errors, release set 2,414 and 123,547 | `make correction-tuning` |
| Line coverage of the RTL | 90% | 99.5% (1,653 of 1,662) | `make coverage` |
| Branch coverage of the RTL | 90% | 98.2% (279 of 284) | `make coverage` |
| Test plan cover points | all hit | 39 of 39 | `make coverage` |
| CI time, all six groups | about 30 minutes | missed: 38 minutes on 8 cores from a clean clone, 371 checks (lint 165 s, test 456 s, elab 82 s, coverage 91 s, mutants 1,067 s, formal 373 s) | `.ci/run` |
| Full size (TP_LANES = 93): full rate, tp 93 to 1 and back mid-stream, saturated LLRs, random commits | bit-exact against the model | met: 4 of 4 | `make test-full-size` |
| 1,000 random commits under full-rate traffic at TP_LANES = 93 | bit-exact, final epoch 1000 | met: 808 blocks, 14,783 cycles | `make test-long` (`top_commit_1000_tp93`) |

Both correction profiles run with the reset HARD value 0xB (both hard
stages, anchor guard in stage 5). Release 1.0 measured both with the reset
alpha and beta, 8, 10, 12 in every soft stage. Each profile now carries its
own set: 42/15/15 alpha 4, 5, 6 and beta 16, 20, 24, and 93/93/93 alpha
3, 4, 5 and beta 8, 10, 12, chosen by a sweep on tuning seeds (9140 to 9191)
that no measured figure uses. The measurements use seeds 1000 to 1002 at
1.4e-2 and 2150 to 2191 for the comparisons. `make correction` fails when a
target that it judges is missed or was not measured, and
`doc/correction.rst` ("Results") lists those targets. Its last run passed in
17.5 minutes with three jobs. The 42/15/15 set is not the register reset
value, so software writes it. At 1.5e-2 the comparison rests
on one residual bit against two, all of them stalls, which does not rank the
profiles. At 1.9e-2 both decoders still leave errors in nearly every block
(post-FEC 4.2e-3 and 9.6e-3). Before the
anchor guard every residual error at 1.4e-2 was a correct bit flipped by a
C5 miscorrection, and none was a stall; `doc/correction.rst` gives the
classification and the guards that were tried. The first form of the guard
left 1 error, and it refused some correct repairs (design review of the
anchor guard, finding 1). A lower limit on the group difference fixed that
and left 8 errors; letting only the row's own flip in flight through, the
shipped rule, leaves none. The schedule sweep
of `make correction` set the schedule constants, L_SOFT 22 with e_s 7, 7, 7, 2.
The coverage figures are from the coverage group of a `.ci/run` on the
development machine, on the instrumented top-level build and the unit builds.

Unit synthesis at the slow corner, 480 MHz, with boundary constraints
(`make synth-<unit>`, full-size parameters). The verdict of the flow is the
slack of the synthesis tool's layout estimate; the ideal-clock slack is
listed beside it.

| Unit | Cells | Flip-flops | Slack, layout estimate (ps) | Slack, ideal clock (ps) |
|---|---|---|---|---|
| `cyb_bch_lane` | 11,999 | 822 | +38.0 | +55.8 |
| `cyb_hiho` | 326,388 | 67,157 | +29.0 | -71.7 |
| `cyb_lrp_codeword` (one of 12 per soft stage) | 160,778 | 25,719 | +45.6 | +100.9 |
| `cyb_select_codeword`, 93 lanes (one of 12) | 571,872 | 18,837 | +1.0 | -79.2 |
| `cyb_ingress` | 65,512 | 31,211 | +684.9 | +635.7 |
| `cyb_egress` | 22,984 | 4,704 | +275.0 | +179.6 |
| `cyb_desc_ring` | 11,158 | 1,967 | +21.8 | +110.5 |
| `cyb_ctrl` | 3,952 | 866 | +180.7 | +137.9 |

The worst ideal-clock path of each soft-stage unit:

| Unit | Path | Arrival (ps) | Cause |
|---|---|---|---|
| `cyb_bch_lane` | `affine_q` to `system_low_q` (coefficient matrix and three elimination steps) | 1,936 | logic depth, met |
| `cyb_lrp_codeword` | `alpha_i` to `soft_q` (soft input, alpha times W with rounding) | 1,902 | met |
| `cyb_select_codeword` | `result_i` to a lane's `lane_q` (LRP compare and reliability look-up of a correction) | 2,102 | unbuffered fan-out |
| `cyb_hiho` | lane 7's `affine_q` to `system_low_q` (the lane's stage 4, as in `cyb_bch_lane`) | 2,075 | unbuffered fan-out; the lane alone meets by 67.5 ps |

The window is synthesized by parts, with clock gates inferred from its
per-tile write enables (`make synth-<part>`). A whole slice does not fit one
synthesis run on a 24 GB machine. `doc/window.rst` gives the parts and how
they add up.

| Part | Cells | Flip-flops | Clock gates | Slack, layout estimate (ps) | Slack, ideal clock (ps) |
|---|---|---|---|---|---|
| `cyb_window_entry` without its tile arrays | 840,625 | 55,335 | 36 | +60.7 | +3.6 |
| `cyb_window_copy`, e_s = 7 (one of 2) | 607,440 | 280,104 | 0 | +140.1 | +222.7 |
| `cyb_window_hold`, slice 4's held tiles | 101,327 | 38,945 | 2,435 | +10.7 | +302.0 |
| `cyb_window_owner`, slice 1 | 15,759 | 3,240 | 648 | +3.9 | +109.1 |
| `cyb_window_owner`, slices 2 and 3 (one of 2) | 22,488 | 3,240 | 648 | +0.1 | +112.6 |
| `cyb_window_owner`, slice 4, two arrival ports | 31,513 | 3,240 | 648 | +3.2 | +88.7 |
| `cyb_window_owner`, hard plane | 68,008 | 8,100 | 1,620 | +24.6 | +35.1 |
| soft array bank, 1 write 1 read (one of 18) | 47,717 | 31,104 | 1,944 | +3.2 | +181.4 |
| hard plane d bank, 6 writes 4 reads (one of 18) | 162,891 | 12,960 | 810 | +0.8 | +68.7 |
| slice 4 L bank, 2 writes 2 reads, held port on 3 places (one of 18) | 67,497 | 31,104 | 1,944 | +15.6 | +87.4 |
| slice 4 W bank, 3 writes 2 reads, held port on 3 places (one of 36) | 93,746 | 31,104 | 1,944 | +7.8 | -12.2 |

Slice 4 takes the copy from slice 3 without a pipeline: 309 of its 324
tiles land one tick after C3 reads them, and the other 15 wait in
`cyb_window_hold` until the older block's R4 read has passed. The second
write port of slice 4's arrays reaches only those 15 places, which is what
makes the change smaller than the pipeline (`doc/window.rst`, "Direct copy
into slice 4"). Every bank kind of the window was synthesized again with
the store that writes tile by tile, and `doc/window.rst` lists them all.
They all meet the layout estimate, and all but slice 4's W bank meet the
ideal clock. The requirements give the window as about 3.4 Mb in ASAP7
SRAM macros, but it holds 7,411,508 flip-flops and no macro (the window
parts of `make synth` and the parameters, `doc/window.rst`). Five stages
each read 12 rows and 12 columns per cycle, which takes banks of up to three
writes and two reads in the soft slices and six writes and four reads in the
hard plane, and the ASAP7 SRAM macros of OpenROAD-flow-scripts have a single
read-write port.

Layout at 480 MHz under the stock OpenROAD-flow-scripts on ASAP7, from one
config and SDC in `syn/pnr/` (`make pnr`, one unit with `make pnr-<unit>`).
Units up to 40,000 cells are laid out whole, and so are the ingress, the
LRP slice and the hard stage, which have no size parameter. The selector slice is laid out with two lanes
(`LANES=2`), so its full-size timing rests on `make synth`, and the window
by one soft bank with one buffer of 864-bit tiles. Port delays count from
the clock's arrival at one of the unit's own registers at each corner, with
separate minimum and maximum budgets, and the sign-off check fails a unit
when a data port lacks either (`tools/README.rst`). Slack is the worst slack
and the total negative slack in ps. Cells include the port and hold buffers
that the flow adds. Every row of this table and of the carrier recovery's
comes from `make -j2 pnr` on the current RTL and scripts, with
`PNR_CORES=4`, and every sign-off report of that run has its constraints
section complete.

| Unit | Size | Cells | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence |
|---|---|---|---|---|---|---|---|---|---|
| `cyb_ctrl` | whole | 4,322 | +384.0 / 0 | +25.4 / 0 | +632.3 / 0 | +12.1 / 0 | 0 | 0 | proved |
| `cyb_desc_ring` | whole | 12,978 | +443.2 / 0 | +21.9 / 0 | +650.7 / 0 | +11.2 / 0 | 0 | 0 | proved |
| `cyb_bch_lane` | whole | 12,633 | +263.4 / 0 | +29.3 / 0 | +913.2 / 0 | +12.6 / 0 | 0 | 0 | proved |
| `cyb_egress` | whole | 37,077 | +177.4 / 0 | +21.0 / 0 | +845.2 / 0 | +4.6 / 0 | 0 | 0 | proved |
| `cyb_ingress` | whole | 129,121 | +763.0 / 0 | +11.0 / 0 | +807.1 / 0 | +7.1 / 0 | 0 | 0 | proved |
| `cyb_select_codeword` | `LANES=2` | 58,863 | +374.1 / 0 | +7.1 / 0 | +928.1 / 0 | +6.5 / 0 | 0 | 0 | proved |
| `cyb_window_store_bank` | 1 write 1 read, one buffer | 29,177 | +251.3 / 0 | +11.8 / 0 | +551.5 / 0 | +10.7 / 0 | 0 | 0 | proved, clock gates read as enables |
| `cyb_lrp_codeword` | whole | 175,933 | +241.3 / 0 | +35.3 / 0 | +853.9 / 0 | +10.1 / 0 | 0 | 0 | proved |
| `cyb_hiho` | whole | 361,965 | +280.0 / 0 | +18.9 / 0 | +937.0 / 0 | +7.8 / 0 | 0 | 0 | proved |

In that run the layout of the LRP slice took 4.2 minutes and that of the
hard stage 8.0, at a peak of 2.6 GB and 4.7 GB, and their equivalence proofs
took 1.4 and 8.5 minutes. The whole run, two units at a time and with the
netlist tests, took 46 minutes.

The egress counts corrected bits per row as the group enters its read
register. Counted over the whole group in one sum, its equivalence proof
gave no answer after 70 minutes. The window bank's proof reads each
inferred clock gate as its enable and lets an unknown RTL output take any
value in the netlist, so the gates themselves are not proved.

Synthesized netlists run under their own unit testbenches in the
four-state simulator from X, and each leaves reset with every control
output known (`make pnr-netlist`, `dv/netlist/README.rst`): `cyb_ctrl`; the
ingress, descriptor ring and egress together; the lane; both hard stages;
and the soft stage at 4 lanes, composed of separately synthesized parts
(3,719,843 cells). No netlist of the top was simulated, because the top at
TP_LANES = 4 is at least 19.3 million cells, which needs about 70 GB to
synthesize.

Verification in CI: unit tests of the lane, lane array, hard stage
(including the anchor guard on random pairs and on a staircase of error
patterns), soft stage (16 lanes), ingress with ring and egress, and
register block; the model's own checks and the galois check; 60 top-level
tests at TP_LANES = 4 that compare every output pin with the model every
cycle (`make test`). They include APB strobes and the register map,
resets at each of the 18 phases of a slot, resets mid-output, each reset
alone with an access in its first free cycle, requests that meet in one
cycle (a COMMIT within three cycles of a block-start with gaps around it,
a status word and a block-start event at one edge, a counter read in its
increment cycle), 6,000 idle cycles in each ingress state, and a seeded
soak of every in-service change over 200 blocks (`top_soak`). Under 35%
random input gaps the latency is 578 to 697 cycles and always 214 ticks,
with the same output as at full rate (`top_random_gaps`). Line, branch and
cover-point coverage from the unit tests and the top-level tests
(`make coverage`, `dv/coverage/README.rst`). The mutant table holds 30 rows
drawn over all eight units (`make mutants`, `dv/mutants/mutants.tsv`): 26
killed, 2 proved equivalent (`make mutant-proofs`) and 2 waived as
invisible at the ports. Row 22, whose writes land only in the plane of an
aborted block and never reach a port, is caught by the hard plane's check
that every write belongs to a live block (`WriteLiveBlock`). Sixteen formal checks of
delivery order, epochs, window write budgets, the slice-4 arrival schedule
and hard-plane read hazards, at the full control geometry with the data
tied to zero, each also run as SVA in the simulator (`make formal`,
`dv/formal/README.rst`). Verilator's full lint pass and slang run on the
top at both sizes, the full pass with its hierarchical blocks in about 90 s
at TP_LANES = 4 and 3 minutes at 93 (2.2 GB peak), with no warning
(`make lint`).

Outside CI, `make test-full-size` builds the top at TP_LANES = 93 in 18
minutes with one job (2.3 GB peak for one process, 3.4 GB for the build)
and runs `top_full_max`, `top_tp_step` (tp 93, 93, 1, 1, 93, 1, 93, 47, 1,
93 block by block), `top_llr_saturated` and `top_commit_random` at that
size, and the 93-lane soft stage unit test. `make test-long` runs 1,000
random commits under full-rate traffic at both sizes, a long counter run,
the datapath reset at each phase of a slot without gaps
(`top_reset_phases`), and the soak on eight more seeds, with and without
resets in traffic.

## Carrier phase recovery (cyb_cpr)

`cyb_cpr` is a separate top for the same DSP. It recovers the carrier phase
of dual-polarization 16QAM after the equalizer, 112 symbols per polarization
in every valid cycle on the same 480 MHz clock (53.76 GBd per
polarization). Blind phase search over 16 test phases estimates the phase of
every 16-symbol sub-block, an unwrapper follows it across the four-fold
ambiguity, and pilot symbols detect cycle slips, which a delay line corrects
from where they most likely began. `doc/cpr_interface.rst` specifies the
ports, formats, rules and registers.

```
               +--------+ M(b) +----------+ b, q, steps +--------+  y   +---------+
 X, Y symbols  | metric |----->| estimate |------------>| rotate |----->|  delay  |  X, Y symbols
 ------------->| 7 per  |      | window,  |             | input  |      |  line,  |-------------->
 valid         |  pol   |      | arg-min, |             | delay, |      |  event  |  lock, slip
 frame start   +--------+      | unwrap   |             | derot. |      |  queue, |
      |                        +----------+             +---+----+      |  exit   |
      |      +-------+                                      | pilots    +----+----+
      +----->| frame |  framing, signs, settings       +----v-----+  events  ^
             |       |-------------------------------->|  pilot   |----------+
             +---+---+                                 | detector |
                 | snapshot at each frame start        +----+-----+
             +---+--------------------------------------------+-------------+
 APB4 <----->| cyb_cpr_ctrl: shadow and active set, COMMIT, epoch, PENDING,  |---> irq
             | 48-bit counters, interrupt                                   |
             +--------------------------------------------------------------+
```

Features:

- Test rotations with 8-bit constants and exact rounding, decisions at 0
  and +-2A, errors saturated to +-15, sums per sub-block, windows of 16 to
  112 symbols (K = 0 to 3, always built for K = 3), arg-min with the lowest
  phase on a tie, and an unwrapping prefix with a registered 2-bit carry.
- Derotation with the same constants, saturated to -127 to 127, and the
  quarter turn as a swap and negation.
- Frame flywheel with missing, unexpected and moved frame starts, pilots
  every 28, 56, 112 or 224 symbols chosen by a PRBS per polarization, a
  vote over the last V pilots with threshold T, acquisition, slips and loss
  of lock, each event placed at the unwrap step or pilot interval where it
  most likely began, and a restart when correction is turned on.
- An event queue of 20 per polarization and an exit that applies a restart
  and two lane boundaries per cycle.
- Settings taken at each frame start and carried down with it, so every
  symbol of a frame sees one set at every depth. COMMIT, epoch and PENDING,
  thirteen 48-bit counters through a low-word latch, five interrupt causes.
  Software header `sw/cyb_cpr_regs.h`.
- Fixed latency of 34 ticks, 36 cycles at full rate, in every setting.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput | 112 symbols per polarization in every valid cycle, every setting | met: every top test takes a cycle whenever one is offered, random commits of every setting included | `make test` (`cpr_top_commit_random`, `cpr_top_soak`) |
| Latency | fixed, at most 48 cycles at full rate | 36 cycles at full rate, 34 ticks under random gaps | `make test` (`cpr_top_full_rate`, `cpr_top_random_gaps`) |
| Tracking, 13.3 dB, 10^7 symbols per polarization | bit error rate at most 1.25 times that at ideal phase | met: 1.5858e-2 against 1.4548e-2, ratio 1.090 (B = 16) | `make cpr-measure` (`cpr_measure_tracking`) |
| Slips, 10^8 symbols per polarization | at most 1e-6 of data symbols with a quarter-turn error | met: 16 (X) and 0 (Y) of 98,214,600, 1.6e-7 | `make cpr-measure` (`cpr_measure_slips`) |
| 1,000 injected jumps of +-pi/2 and pi | every jump corrected, at most P = 56 data symbols in error each | met: all corrected, at most 55 | `make cpr-measure` (`cpr_measure_jumps`) |
| 1,000 injected jumps each at P = 28, V = 8 and T = 6, 7 and 8 (K = 2) | every jump corrected, at most P = 28 data symbols in error each | met: all corrected, at most 27 at each T | `make cpr-measure` (`cpr_measure_jumps`) |

The measurements run the bit-exact model on channels that
`dv/cpr/scripts/cpr_channel.py` writes, with the reset settings (P = 56,
K = 2, V = 4, T = 3); `dv/cpr/model/README.rst` defines each figure.

Unit synthesis at the slow corner, 480 MHz, with the units' boundary
constraints (`make synth-<unit>`, full size). As for the decoder, the flow's
verdict is the slack of the layout estimate, and the ideal-clock slack is
listed beside it.

| Unit | Cells | Flip-flops | Slack, layout estimate (ps) | Slack, ideal clock (ps) |
|---|---|---|---|---|
| `cyb_cpr_metric` (one of 14) | 53,385 | 848 | +35.2 | -187.8 |
| `cyb_cpr_estimate` (one of 2) | 37,167 | 4,463 | +24.7 | +33.6 |
| `cyb_cpr_rotate` (one of 2) | 104,109 | 18,279 | +2.5 | -124.1 |
| `cyb_cpr_frame` | 718 | 168 | +227.3 | +124.2 |
| `cyb_cpr_pilot` (one of 2) | 1,760 | 364 | +546.1 | +514.0 |
| `cyb_cpr_delay` with its queue (one of 2) | 99,200 | 45,185 | +148.8 | +216.0 |
| `cyb_cpr_ctrl` | 4,508 | 1,007 | +196.0 | +269.0 |

The units are laid out at 480 MHz from the config and SDC of the decoder's
units, with the same checks (`make pnr-<unit>`). Those up to 40,000 cells at
synthesis are laid out whole. The metric, the derotator and the delay line
are laid out at a reduced size, set by a parameter whose default is the
full size. The metric keeps 8 of its 16 symbols (`NUM_SYMBOLS=8`), which is
one whole group, so its rotation, decision and adder tree are those of full
size and only its last sum adds one group instead of two. The derotator
and the delay line keep 32 of their 112 lanes (`NUM_LANES=32`). The
derotator still computes the factors of all seven sub-blocks, and its four
pilot taps wrap onto the lanes it has. The delay line keeps its depth of
24 ticks and the whole event queue. Lanes and symbols are alike, so the
full-size timing of the three rests on `make synth`. Slack is the worst
slack and the total negative slack in ps, and cells include the port and
hold buffers that the flow adds.

| Unit | Size | Cells | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence |
|---|---|---|---|---|---|---|---|---|---|
| `cyb_cpr_ctrl` | whole | 4,834 | +316.2 / 0 | +18.8 / 0 | +599.5 / 0 | +13.2 / 0 | 0 | 0 | proved |
| `cyb_cpr_frame` | whole | 941 | +655.4 / 0 | +22.2 / 0 | +754.2 / 0 | +16.0 / 0 | 0 | 0 | proved |
| `cyb_cpr_pilot` | whole | 1,874 | +814.2 / 0 | +25.3 / 0 | +1,180.8 / 0 | +14.7 / 0 | 0 | 0 | proved |
| `cyb_cpr_estimate` | whole (37,167 at synthesis) | 41,025 | +323.9 / 0 | +9.3 / 0 | +902.5 / 0 | +7.5 / 0 | 0 | 0 | proved |
| `cyb_cpr_metric` | `NUM_SYMBOLS=8` (26,641 at synthesis) | 27,818 | +83.7 / 0 | +16.8 / 0 | +1,101.5 / 0 | +9.9 / 0 | 0 | 0 | proved |
| `cyb_cpr_rotate` | `NUM_LANES=32` (30,257 at synthesis) | 33,602 | +428.9 / 0 | +18.4 / 0 | +1,064.6 / 0 | +9.7 / 0 | 0 | 0 | proved |
| `cyb_cpr_delay` with its queue | `NUM_LANES=32` (29,552 at synthesis) | 32,451 | +940.0 / 0 | +15.9 / 0 | +1,203.2 / 0 | +9.4 / 0 | 0 | 0 | proved |

Each layout took under two and a half minutes.

Synthesized netlists run from X in the four-state simulator
(`make pnr-netlist`, `dv/netlist/README.rst`). The register block runs under
its own testbench. The framer, the pilot detector, the delay line at 112
lanes, and the seven metrics with the estimator replay the pins of their
unit tests' RTL runs. The whole top is synthesized at full size, 1,276,199
cells in 92 s and 3.0 GB, and its netlist replays the pins of
`cpr_top_jump_double` (355 cycles with two slips, three losses of lock and
four acquisitions) in 15 s and 2.0 GB. Each replay left reset with every
control output known and agreed with the RTL at every compared bit, and so
did a replay of `cpr_top_random_gaps` (3,246 cycles, `make
pnr-netlist-cpr_top NETLIST_CPR_TOP_TEST=cpr_top_random_gaps`). The
register block's netlist passes its unit testbench, after a race of that
bench in the four-state simulator was removed from its counter loads.

| Run | Cells | Cycles | Result |
|---|---|---|---|
| `cyb_cpr_ctrl` under `tb_cyb_cpr_ctrl` | 4,508 | 223,501 | pass |
| `cyb_cpr_frame`, unit test replayed | 739 | 54,939 | pass |
| `cyb_cpr_pilot`, unit test replayed | 1,760 | 25,544 | pass |
| `cyb_cpr_delay`, 112 lanes, unit test replayed | 99,292 | 4,889 | pass |
| 7 x `cyb_cpr_metric` and `cyb_cpr_estimate`, unit test replayed | 410,862 | 20,012 | pass |
| `cyb_cpr`, `cpr_top_jump_double` replayed | 1,276,199 | 355 | pass |

Verification in CI: the model's self-test (`cpr_model_test`), unit tests of
the register block and its header (`cpr_ctrl_unit`, `cpr_ctrl_header`), of
the metric with the estimator against a plain BPS (`cpr_unit_bps`), of the
pilot detector (`cpr_unit_pilot`), the frame flywheel (`cpr_unit_frame`) and
the delay line with its queue (`cpr_unit_delay`), each against a reference
written from the specification, and 39 top-level tests (38 on their own
seeds and the soak again from a random start) that compare every output pin
with the model every cycle and check stated outcomes against the symbols
that were sent (`dv/cpr/harness/`). Lint and elaboration cover the top
(`lint-verilator-cpr`, `lint-verilator-full-cpr`, `lint-slang-cpr`,
`elab-cpr`).

`make coverage` reports the carrier recovery apart from the decoder: 1,015
of 1,015 lines, 218 of 218 branches and 80 of 80 cover points, from its unit
tests and top-level tests, with three package functions and the frame
unit's slot table function excluded for their reasons (`coverage-cpr-*`,
`dv/coverage/README.rst`). `make formal` proves
five properties on the real RTL at full size by k-induction: the unwrapping
prefix against the sequential rule, the queue and the exit (every event due
exactly once, in order, at its lane, at most 18 waiting), every taken cycle
leaving once after 34 ticks, and settings that change only where a frame
start reaches each depth. Each also runs as concurrent SVA in both
simulators (`dv/cpr/formal/README.rst`). The block's own 30 mutant rows (34
to 63 in `dv/mutants/mutants.tsv`) run in `make mutants`: 28 killed and 2
waived. The units' layouts and netlist runs are in the tables below.

## Known issues

Each line is a missed target, a failing test, a part not yet built or a
known weakness.

- The window misses the requirements' about 3.4 Mb in ASAP7 SRAM macros.
  It holds 7,411,508 flip-flops and no macro (`make synth`, window parts),
  because the stages' reads need more ports per bank than the single
  read-write port of the kit's macros. The count is also 15% over the
  architecture's own 6.44 Mb. Indexing the tile arrays by bank and the
  direct copy into slice 4 were tried. The copy pipelines into slices 2 and
  3 are most of the rest, and a direct copy at boundary 1 to 2 would cost
  more area than it saves (`doc/window.rst`).
- A whole window slice does not fit a synthesis run on a 24 GB machine, so
  `make synth` runs the window by parts. The read path through the address
  arithmetic, the array and the rotation, and the direct path from slice 3's
  read register to slice 4's write ports, are timed in halves under the
  unit port budget, not as one path.
- Window tile clock gates are inferred by synthesis from the per-tile write
  enables, not instantiated through the clock-gate wrapper, because
  hand-instantiated gates per tile made the simulator model too large.
- With ideal clocks the selector slice is 79 ps, the hard stage 72 ps and
  slice 4's W bank 12 ps short of 480 MHz (`make synth-<unit>`). The
  layout estimate meets the clock in all three, and the layouts that were
  made meet it at both corners. Each worst path is fan-out that synthesis
  leaves unbuffered: the selector's LRP compare, a read select of the bank,
  and in the hard stage the lane's stage 4, which meets by 67.5 ps when the
  lane is synthesized alone. Moving logic between the lane's stages only
  moved the hard stage's negative paths.
- Not laid out: the selector slice at 93 lanes, the window parts other
  than one soft bank with one buffer, the soft stage and the top.
- `.ci/run` took 38 minutes from a clean clone on the 8-core development
  machine with nothing else running, against the requirements' about 30.
  The mutant group is the largest share (1,067 s).
- The full-size set stays outside CI, because its build alone takes 18
  minutes.
- The layout's constraints check counts each port's minimum and maximum
  delays, not each clock's. A port with both delays relative to one clock
  and only a maximum relative to a second would pass, with hold from the
  second clock untimed. A port name that holds a backslash is read as
  lacking its delays, so such a unit would fail although its constraints
  are complete. No unit has either today.
- The carrier recovery top synthesized as one run misses the layout
  estimate by 29.2 ps on its worst path (-440.2 ps with ideal clocks), from
  a metric's symbol register to its group sum, so the synthesis check of
  `pnr-netlist-cpr_top` fails. Synthesis also times the whole top again
  with the estimate's wires and ideal clocks, and by that timing its own
  summary of the run puts the clock 234 ps short. The check reads only the
  paths of the estimate, so it can pass while that summary reports a miss.
  The metric synthesized alone meets the estimate.
- With ideal clocks the carrier recovery metric is 187.8 ps and the
  derotator 124.1 ps short of 480 MHz (`make synth-<unit>`). The layout
  estimate meets the clock in both, and their layouts at reduced size meet
  it at both corners (+83.7 ps and +428.9 ps at WC). The worst paths are
  fan-out that synthesis leaves unbuffered: each symbol bit of the metric
  feeds about 50 inputs, and each sub-block's rotation factors feed 16
  lanes. Carry-save group sums, shared products, copied registers, Booth
  digits one stage earlier and smaller multipliers were tried, and none
  made the ideal-clock slack positive.
- A jump of the carrier recovery's input while framing is in doubt is
  corrected from the symbol after the last pilot that agreed before the
  doubt, because a step after the doubt cannot be placed against it. The
  symbols between that pilot and the jump then leave with a wrong
  correction, 309 of them in the model's self-test case of two missing
  frame starts at F = 2 (`cpr_model_test`, "intervals in doubt"). The bound
  of the specification's "Slip position" holds only with framing confirmed.
- Mutant rows 38 and 41 of the carrier recovery (reset values of two
  registers of the pilot detector that are read only behind an issue flag)
  are waived. The equivalence check gave no answer in 30 minutes.
- The carry into bits 47:32 of a carrier recovery counter between a LO and
  a HI read is not tested at the top level, because it takes 2^32 events
  and the top cannot preload a counter. The register block's unit test
  loads the counters to cover it.
- The carrier recovery cover point of a full queue less one counts an event
  from the pilot detector's event register, one tick before the queue takes
  it. The queue's own count never passes 18 by the specification's rules.
- No synthesized netlist of the decoder top has run a top-level test. The top at
  TP_LANES = 4 is at least 19.3 million cells, which needs about 70 GB to
  synthesize, so each unit's netlist runs under its own unit testbench
  instead (`make pnr-netlist`, `dv/netlist/README.rst`).
