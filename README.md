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
  than correct a shortened or known-zero position.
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
| 0x01C | HARD | RW | shadow hard-stage enables |
| 0x020 | BYPASS | RW | shadow bypass |
| 0x024 | COMMIT | WO | copy shadow to active, advance the epoch |
| 0x028 | EPOCH | RO | active epoch |
| 0x030-0x040 | ACT_* | RO | active profile |
| 0x050-0x058 | IRQ_STATUS, IRQ_ENABLE, IRQ_CFG | W1C, RW, RW | interrupt causes, enables, stage and threshold |
| 0x05C | CNT_CLEAR | WO | clear every counter |
| 0x100-0x154 | CNT_*_LO, CNT_*_HI | RO | eleven 48-bit counters |

## Build and test

The test command is `make test`. CI runs `.ci/run`, which installs what it
needs, runs `make lint`, `make test`, `make elab`, `make mutants` and
`make formal`, and ends with a line `N passed, N failed`. `tools/README.rst` says which tool
runs each step. Outside CI, `make synth` synthesizes each unit at full size
and `make correction` runs the correction measurements in the model.

## Measured results

Each figure names the make target that measured it. Runs were made on the
development machine; the correction runs use the reference model, the rest
the RTL.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput | one block per 18 cycles in every profile | met: every full-rate top test takes a row group every cycle | `make test` (`top_full_*`) |
| Latency at full rate | at most 220 cycles, fixed | 218 cycles in every profile (214 ticks + 4) | `make test` (`top_full_rate`) |
| 42/15/15, both hard stages, 1.4e-2, 10,000 blocks | no post-FEC error | missed: 16 errors in 15 blocks (4.1e-8) | `make correction` |
| 93/93/93 vs 42/15/15 at 1.5e-2 (600 blocks) | no higher | met: 0 against 7 errors | `make correction` |
| 93/93/93 vs 42/15/15 at 1.7e-2 | no higher | met: 6,046 against 6,738 errors | `make correction` |
| 93/93/93 vs 42/15/15 at 1.9e-2 | no higher | missed: 248,654 against 231,758 errors | `make correction` |

The schedule sweep of `make correction` (1.5e-2, 400 blocks) set the
schedule constants. The first design point, L_SOFT 24 with e_s 2, gave 66
errors; the shipped one, L_SOFT 22 with e_s 7, 7, 7, 2, gave 15 in a separate
run of the same command line. At 1.4e-2 the first design point gave 311
errors in 10,000 blocks.

Unit synthesis at the slow corner, 480 MHz, with boundary constraints
(`make synth-<unit>`, full-size parameters). The verdict of the flow is the
slack of the synthesis tool's layout estimate; the ideal-clock slack is
listed beside it.

| Unit | Cells | Flip-flops | Slack, layout estimate (ps) | Slack, ideal clock (ps) |
|---|---|---|---|---|
| `cyb_bch_lane` | 12,108 | 904 | +16.6 | +54.6 |
| `cyb_hiho` | 299,902 | 64,161 | +43.5 | -93.7 |
| `cyb_lrp_codeword` (one of 12 per soft stage) | 163,124 | 23,948 | +16.1 | -253.6 |
| `cyb_select_codeword`, 93 lanes (one of 12) | 712,325 | 18,837 | +13.5 | -253.7 |
| `cyb_ingress` | 65,512 | 31,211 | +684.9 | +635.7 |
| `cyb_egress` | 23,263 | 7,536 | +28.1 | +19.2 |
| `cyb_desc_ring` | 11,158 | 1,967 | +21.8 | +110.5 |
| `cyb_ctrl` | 3,952 | 866 | +180.7 | +137.9 |

Verification in CI: unit tests of the lane, lane array, hard stage, soft
stage (16 and 93 lanes), ingress with ring and egress, and register block;
the model's own checks and the galois check; 36 top-level tests at
TP_LANES = 4 that compare every output pin with the model every cycle, all
passing (`make test`). Under 35% random input gaps the latency is 578 to 697
cycles and always 214 ticks, with the same output as at full rate
(`top_random_gaps`). Outside CI, `make test-long` runs 1,000 random commits
under full-rate traffic at TP_LANES = 4 (792 blocks, every block 18 cycles
apart, final epoch 1000) and a long counter run, both passing. The
mutant shares of the lane, register block, ingress, egress and hard stage:
17 killed, one removed because it no longer elaborates, one waived as
invisible at the ports (`make mutants`). Thirteen unbounded proofs of delivery order, epochs and
window port budgets, each also run as SVA in simulation (`make formal`).

## Known issues

Each line is a missed target, a failing test or a part not yet built.

- The 42/15/15 profile leaves 16 post-FEC errors in 10,000 blocks at
  1.4e-2, where the target is none (`make correction`). Two schedules were
  tried; the best figure is the shipped one. Stale extrinsics from the
  22-tick soft stage are the main cause: the sweep shows fewer errors at
  shorter L_SOFT.
- At 1.9e-2 the 93/93/93 profile leaves more errors than 42/15/15 (both
  decoders have collapsed there).
- The full-size top-level tests (`top_full_max`, `top_tp_step`,
  `top_commit_random` and `top_commit_1000` at TP_LANES = 93) were not run:
  Verilating the whole top at that size ran out of memory. They ran at
  TP_LANES = 4, where tp steps 4, 1, 4.
- The window holds 7.66 Mb of flip-flops by its parameters against the
  architecture's 6.44 Mb (design review finding 7). The copy pipelines that
  e_s = 7 needs account for most of the difference. Not yet counted by
  synthesis: `cyb_window_soft` was not synthesized.
- Window storage uses per-tile write enables rather than clock gates through
  the wrapper, because hand-instantiated gates per tile made the simulator
  model too large.
- Several units meet 480 MHz only by the layout estimate; with ideal clocks
  the lane's stage 3 to 4 path and the soft stage slices are up to 254 ps
  short.
- `make lint` runs Verilator's front end (`--json-only -Wall`) on the whole
  top, because its full lint pass of the top ran out of memory. Loops that
  only the later passes find are left to `make elab`.
- Not yet built: `make coverage`, `make pnr` (layout, equivalence and the
  netlist test, and with it the reduced size that layout builds), and the
  mutant shares of the window, LRP finder and selector, whose tests need
  builds of 10 to 20 minutes each.
