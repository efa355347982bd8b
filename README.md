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
`make mutants` and `make formal`, and ends with a line `N passed, N failed`.
`tools/README.rst` says which tool runs each step. Outside CI,
`make synth` synthesizes each unit at full size, `make pnr` lays out the
units at their layout sizes, `make correction` runs the correction
measurements in the model, and `make test-long` and `make test-full-size`
run the long and full-size top-level sets.

## Measured results

Each figure names the make target that measured it. Runs were made on the
development machine; the correction runs use the reference model, the rest
the RTL.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput | one block per 18 cycles in every profile | met: every full-rate top test takes a row group every cycle | `make test` (`top_full_*`) |
| Latency at full rate | at most 220 cycles, fixed | 218 cycles in every profile (214 ticks + 4) | `make test` (`top_full_rate`) |
| 42/15/15, both hard stages, 1.4e-2, 10,000 blocks | no post-FEC error | met: 0 errors; 16 in 15 blocks before the anchor guard | `make correction` |
| 93/93/93 vs 42/15/15 at 1.5e-2 (1,000 blocks) | no higher | met: 0 against 2 errors | `make correction` |
| 93/93/93 vs 42/15/15 at 1.7e-2 (1,000 blocks) | no higher | met: 11,104 against 11,747 errors | `make correction` |
| 93/93/93 vs 42/15/15 at 1.9e-2 (1,000 blocks) | no higher | missed: 409,463 against 379,144 errors | `make correction` |
| Line coverage of the RTL | 90% | 97.6% (1,450 of 1,485) | `make coverage` |
| Branch coverage of the RTL | 90% | 96.6% (257 of 266) | `make coverage` |
| Test plan cover points | all hit | 39 of 39 | `make coverage` |

Both correction profiles use alpha 8, 10, 12 and beta 8, 10, 12 and the
reset HARD value 0xB (both hard stages, anchor guard in stage 5). Before the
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
| `cyb_lrp_codeword` (one of 12 per soft stage) | 165,183 | 24,188 | +46.9 | -230.6 |
| `cyb_select_codeword`, 93 lanes (one of 12) | 571,287 | 18,837 | +3.6 | -81.5 |
| `cyb_ingress` | 65,512 | 31,211 | +684.9 | +635.7 |
| `cyb_egress` | 23,263 | 7,536 | +28.1 | +19.2 |
| `cyb_desc_ring` | 11,158 | 1,967 | +21.8 | +110.5 |
| `cyb_ctrl` | 3,952 | 866 | +180.7 | +137.9 |

The worst ideal-clock path of each soft-stage unit:

| Unit | Path | Arrival (ps) | Cause |
|---|---|---|---|
| `cyb_bch_lane` | `affine_q` to `system_low_q` (coefficient matrix and three elimination steps) | 1,936 | logic depth, met |
| `cyb_lrp_codeword` | tournament level 0 to the register inside the level-2 merge (six compare levels) | 2,234 | logic depth |
| `cyb_select_codeword` | `result_i` to `lane_q` (reliability look-up of a correction) | 2,104 | unbuffered fan-out |

The window is synthesized by parts, with clock gates inferred from its
per-tile write enables (`make synth-<part>`). A whole slice does not fit one
synthesis run on a 24 GB machine. `doc/window.rst` gives the parts and how
they add up.

| Part | Cells | Flip-flops | Clock gates | Slack, layout estimate (ps) | Slack, ideal clock (ps) |
|---|---|---|---|---|---|
| `cyb_window_entry` without its tile arrays | 840,625 | 55,335 | 36 | +60.7 | +3.6 |
| `cyb_window_copy`, e_s = 7 (one of 3) | 607,440 | 280,104 | 0 | +140.1 | +222.7 |
| `cyb_window_owner`, slice 1 | 15,759 | 3,240 | 648 | +3.9 | +109.1 |
| `cyb_window_owner`, slices 2 and 3 (one of 2) | 22,488 | 3,240 | 648 | +0.1 | +112.6 |
| `cyb_window_owner`, slice 4 | 20,610 | 3,240 | 648 | +0.9 | +99.8 |
| `cyb_window_owner`, hard plane | 68,008 | 8,100 | 1,620 | +24.6 | +35.1 |
| soft array bank, 1 write 1 read (one of 18) | 47,766 | 31,104 | 1,944 | +3.9 | +175.5 |
| hard plane d bank, 6 writes 4 reads (one of 18) | 150,506 | 12,960 | 810 | +8.0 | -62.0 |

The other bank kinds (2 writes 1 read, 1 write 2 reads, 3 writes 1 read,
2 writes 2 reads and the plane's channel bank) were synthesized before the
tile array was indexed by bank, when each bank's decoders reached 64 words.
They met the layout estimate then and were not run again. The window holds
7,652,667 flip-flops by synthesized parts and parameters, against the
architecture's 6.44 Mb.

Layout at 480 MHz under the stock OpenROAD-flow-scripts on ASAP7, from one
config and SDC in `syn/pnr/` (`make pnr`). Units up to 40,000 cells are laid
out whole. The selector slice is laid out with two lanes (`LANES=2`), so its
full-size timing rests on `make synth`. Slack is the worst slack and the total
negative slack in ps.

| Unit | Size | Cells | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Equivalence |
|---|---|---|---|---|---|---|---|---|---|
| `cyb_ctrl` | whole | 4,362 | +390.9 / 0 | +23.5 / 0 | +626.9 / 0 | +17.9 / 0 | 0 | 0 | proved |
| `cyb_desc_ring` | whole | 12,977 | +398.2 / 0 | +27.0 / 0 | +614.8 / 0 | +11.7 / 0 | 0 | 0 | proved |
| `cyb_bch_lane` | whole | 13,887 | +232.4 / 0 | +35.9 / 0 | +813.8 / 0 | +12.7 / 0 | 0 | 0 | proved |
| `cyb_select_codeword` | `LANES=2` | 79,020 | +245.5 / 0 | +27.1 / 0 | +793.6 / 0 | +7.3 / 0 | 0 | 0 | proved |
| `cyb_egress` | whole | 48,317 | +129.7 / 0 | -90.0 / -293,240 | +1132.5 / 0 | -45.1 / -40,417 | 0 | 0 | not finished |

The synthesized netlists of `cyb_ctrl`, and of the ingress, descriptor ring
and egress together, pass their own unit testbenches in the four-state
simulator from X, with every control output known after reset
(`make pnr-netlist-cyb_ctrl`, `make pnr-netlist-front`). No netlist of the
top was simulated. The layout runs were made before the anchor guard and the
soft-stage re-pipelining, which touch none of the units laid out except
`cyb_select_codeword`.

Verification in CI: unit tests of the lane, lane array, hard stage
(including the anchor guard on random pairs and on a staircase of error
patterns), soft stage (16 and 93 lanes), ingress with ring and egress, and
register block; the model's own checks and the galois check; 37 top-level
tests at TP_LANES = 4 that compare every output pin with the model every
cycle (`make test`). Under 35% random input gaps the latency is 578 to 697
cycles and always 214 ticks, with the same output as at full rate
(`top_random_gaps`). Line, branch and cover-point coverage from the unit
tests and the top-level tests (`make coverage`, `dv/coverage/README.rst`).
The mutant table holds 18 rows of the lane, register block, ingress, egress
and hard stage: 17 killed and one waived as invisible at the ports
(`make mutants`). Two rows left the table, one that does not build and one
whose line is gone. Twelve unbounded proofs of delivery order, epochs, window
write budgets and hard-plane read hazards, at the full control geometry with
the data tied to zero, each also run as SVA in the simulator
(`make formal`, `dv/formal/README.rst`). Outside CI, `make test-long` runs
1,000 random commits under full-rate traffic at TP_LANES = 4 (792 blocks,
every block 18 cycles apart, final epoch 1000) and a long counter run.

## Known issues

Each line is a missed target, a failing test or a part not yet built.

- At 1.9e-2 the 93/93/93 profile leaves more errors than 42/15/15
  (409,463 against 379,144 in 1,000 blocks, `make correction`). Both
  decoders have collapsed there, at about 1e-2 post-FEC. Two schedules and
  the anchor guard were tried.
- The full-size top-level tests (`make test-full-size`: `top_full_max`,
  `top_tp_step`, `top_llr_saturated` and `top_commit_random` at
  TP_LANES = 93, and `top_commit_1000_tp93` in `make test-long`) have not
  run. The simulator builds a hierarchical block that has parameters on its
  own and then inlines every instance anyway, so the full-size top still
  holds all 36 selector codeword slices of 93 lanes and 3,348 lane
  instances. At TP_LANES = 4 the inlined selector slices are 338 MB of the
  top's 417 MB of generated C++. The modules that grow with tp
  (`cyb_bch`, `cyb_select`, `cyb_select_codeword`) would need their lane
  count without a parameter port.
- `make lint` runs Verilator's front end (`--json-only -Wall`) on the whole
  top, because its full lint pass ignores hierarchical blocks and reads the
  top flat. The full pass also reports SYNCASYNCNET on `rst_ni` in
  `cyb_select.sv`, which the waiver file does not cover. Loops that only the
  later passes find are left to `make elab`.
- The window holds 7,652,667 flip-flops (synthesized parts and parameters)
  against the architecture's 6.44 Mb. The copy pipelines that e_s = 7 needs
  are 62% of the excess. Only the copy at the boundary of slices 3 and 4
  could land in slice 4 directly, saving 241,056, and it is not built
  (`doc/window.rst`).
- A whole window slice does not fit a synthesis run on a 24 GB machine, so
  `make synth` runs the window by parts. The read path through the address
  arithmetic, the array and the rotation is not timed as one path.
- Window tile clock gates are inferred by synthesis from the per-tile write
  enables, not instantiated through the clock-gate wrapper, because
  hand-instantiated gates per tile made the simulator model too large.
- With ideal clocks the LRP finder slice is 231 ps, the selector slice
  81 ps and the hard stage 72 ps short of 480 MHz
  (`make synth-<unit>`); the layout estimate meets the clock in all three.
  The tournament needs 30 compare levels in its five ticks, and six levels
  of about 350 ps do not fit one tick. The selector's shortfall is fan-out
  that synthesis leaves unbuffered.
- `make pnr` fails on `cyb_egress`, which misses hold at its 5,184 plane
  input ports by 90.0 ps at WC and 45.1 ps at BC (`make pnr-cyb_egress`).
  The port clock has one latency for both corners, and hold repair reaches
  its buffer cap. The egress equivalence proof did not finish in 25 minutes.
- Not laid out: `cyb_hiho`, `cyb_lrp_codeword`, `cyb_ingress`, the window
  parts, the soft stage and the top. The hard stage and the LRP codeword have
  no parameter that reduces their size. No netlist of the top was
  simulated. The layouts predate the soft-stage re-pipelining of the
  selector.
- CI is near an hour, against the aim of half an hour. A `.ci/run` with its
  builds already made took 26 minutes, and the instrumented top-level build
  at TP_LANES = 4 alone took 22 minutes in a clean run.
- The mutant shares of the window, LRP finder and selector (12 of the 30
  rows) are not drawn. Their tests need a 4-lane soft stage build of about
  5 CPU-minutes per mutant and a top-level build of about 20 per window
  mutant, which CI's budget does not hold while the simulator compiles each
  parameterized selector instance into the top.
- The simulator reports no hits inside six package functions that the tests
  run (`gf_mul`, `gf_sq`, `gf_sq_n`, `gf_inv`, `gf_sqrt`, `soft_input`), so
  the coverage figures count them as missed lines.
