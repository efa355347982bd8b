#!/usr/bin/env python3
"""Channel files for the carrier recovery tests and measurements."""

import argparse
import json
import math
import os

import numpy as np

LANES = 112
AMP = 16
LEVELS = np.array([-3, -1, 1, 3], dtype=np.int8) * AMP
PERIODS = (28, 56, 112, 224)
ES = 10 * AMP * AMP  # mean energy of the 16QAM points
BLOCK = 4096  # cycles written at a time


def prbs_bits(seed, count):
    """Output bits of x^15 + x^14 + 1 from a 15-bit seed, first bit first."""
    state = seed
    bits = np.empty(count, dtype=np.uint8)
    for n in range(count):
        out = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) | out) & 0x7FFF
        bits[n] = out
    return bits


def frame_cycle_index(cycles, starts, frame):
    """fc of every cycle: counts from each true frame start and runs on as a
    flywheel of `frame` cycles; -1 before the first start."""
    fc = np.full(cycles, -1, dtype=np.int64)
    bounds = sorted(s for s in starts if 0 <= s < cycles) + [cycles]
    for begin, end in zip(bounds[:-1], bounds[1:]):
        fc[begin:end] = np.arange(end - begin) % frame
    return fc


def pick_jumps(rng, count, first, gap, limit):
    """`count` positions at least `gap` apart from `first`, with the three
    kinds of step in equal shares and random order."""
    positions = first + np.cumsum(rng.integers(gap, 2 * gap, size=count)) - gap
    if count and positions[-1] >= limit:
        raise SystemExit(f"{count} jumps do not fit before symbol {limit}")
    kinds = np.resize(np.array([math.pi / 2, -math.pi / 2, math.pi]), count)
    rng.shuffle(kinds)
    return [(int(p), float(a)) for p, a in zip(positions, kinds)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="folder for the channel files")
    parser.add_argument("--cycles", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1, help="random generator seed")
    parser.add_argument("--es-n0-db", type=float, help="Es/N0 in dB; no noise without it")
    parser.add_argument("--linewidth", type=float, default=0.0,
                        help="laser linewidth times the symbol period")
    parser.add_argument("--freq-offset", type=float, default=0.0,
                        help="frequency offset as a fraction of the symbol rate")
    parser.add_argument("--phase0", type=float, help="start phase in radians; random without it")
    parser.add_argument("--psel", type=int, default=1, choices=range(4), help="P = 28, 56, 112, 224")
    parser.add_argument("--frame", type=int, default=256, help="F, cycles per frame")
    parser.add_argument("--first-frame", type=int, default=0, help="cycle of the first frame start")
    parser.add_argument("--frame-starts", type=int, nargs="*",
                        help="true frame starts, in place of one every F cycles")
    parser.add_argument("--drop", type=int, nargs="*", default=[],
                        help="frame starts left unflagged (missing)")
    parser.add_argument("--extra", type=int, nargs="*", default=[],
                        help="cycles flagged without a frame start (stray)")
    parser.add_argument("--seed-x", type=lambda v: int(v, 0), default=0x7FFF)
    parser.add_argument("--seed-y", type=lambda v: int(v, 0), default=0x5A5A)
    parser.add_argument("--jumps", type=int, default=0, help="random phase steps")
    parser.add_argument("--jump-gap", type=int, help="least symbols between jumps, 20 P by default")
    parser.add_argument("--jump-after", type=int, default=0, help="no jump before this symbol")
    parser.add_argument("--jump", action="append", default=[],
                        help="a phase step as SYMBOL:RADIANS, repeatable")
    parser.add_argument("--phase", action="store_true", help="also write the true phase")
    args = parser.parse_args()

    cycles = args.cycles
    symbols = cycles * LANES
    period = PERIODS[args.psel]
    rng = np.random.default_rng(args.seed)

    # frames and pilots
    if args.frame_starts is None:
        starts = list(range(args.first_frame, cycles, args.frame))
    else:
        starts = sorted(args.frame_starts)
    fc = frame_cycle_index(cycles, starts, args.frame)
    flags = np.zeros(cycles, dtype=np.uint8)
    flags[[s for s in starts if 0 <= s < cycles and s not in args.drop]] = 1
    flags[[s for s in args.extra if 0 <= s < cycles]] = 1
    pilots_per_frame = -(-LANES * args.frame // period)
    pilot_bits = [prbs_bits(seed, 2 * pilots_per_frame) for seed in (args.seed_x, args.seed_y)]

    # phase steps
    jumps = [(int(p), float(a)) for p, a in (j.split(":") for j in args.jump)]
    if args.jumps:
        gap = args.jump_gap or 20 * period
        jumps += pick_jumps(rng, args.jumps, max(args.jump_after, gap), gap, symbols)
    jumps.sort()
    jump_pos = np.array([p for p, _ in jumps], dtype=np.int64)
    jump_sum = np.concatenate([[0.0], np.cumsum([a for _, a in jumps])])

    # laser phase shared by both polarizations, each with its own offset
    sigma_noise = math.sqrt(ES / (2 * 10 ** (args.es_n0_db / 10))) if args.es_n0_db is not None else 0.0
    sigma_walk = math.sqrt(2 * math.pi * args.linewidth)
    offsets = rng.uniform(0, 2 * math.pi, size=2) if args.phase0 is None else np.full(2, args.phase0)
    walk = 0.0

    os.makedirs(args.out, exist_ok=True)
    files = {name: open(os.path.join(args.out, name), "wb")
             for name in ("rx.bin", "tx.bin", "fc.bin", "start.bin")}
    if args.phase:
        files["phase.bin"] = open(os.path.join(args.out, "phase.bin"), "wb")

    for begin in range(0, cycles, BLOCK):
        end = min(begin + BLOCK, cycles)
        count = end - begin
        index = np.arange(begin * LANES, end * LANES, dtype=np.int64)

        # sent symbols, pilots from the PRBS
        sent = LEVELS[rng.integers(0, 4, size=(count, 2, LANES, 2))]
        k = (fc[begin:end, None] * LANES + np.arange(LANES)[None, :])
        is_pilot = (fc[begin:end, None] >= 0) & (k % period == 0)
        cyc, lane = np.nonzero(is_pilot)
        number = k[cyc, lane] // period
        for pol in range(2):
            bits = pilot_bits[pol]
            sent[cyc, pol, lane, 0] = np.where(bits[2 * number] == 1, -3 * AMP, 3 * AMP)
            sent[cyc, pol, lane, 1] = np.where(bits[2 * number + 1] == 1, -3 * AMP, 3 * AMP)

        # true phase per symbol
        steps = rng.normal(0.0, sigma_walk, size=index.size) if sigma_walk > 0 else np.zeros(index.size)
        laser = walk + np.cumsum(steps)
        walk = laser[-1]
        laser += 2 * math.pi * args.freq_offset * index
        laser += jump_sum[np.searchsorted(jump_pos, index, side="right")]
        theta = laser.reshape(count, 1, LANES) + offsets.reshape(1, 2, 1)

        # channel, then 8-bit quantization with saturation
        tx = sent[..., 0].astype(np.float64) + 1j * sent[..., 1]
        rx = tx * np.exp(1j * theta)
        if sigma_noise > 0:
            rx = rx + rng.normal(0.0, sigma_noise, size=rx.shape) + 1j * rng.normal(0.0, sigma_noise, size=rx.shape)
        quantized = np.empty((count, 2, LANES, 2), dtype=np.int8)
        quantized[..., 0] = np.clip(np.rint(rx.real), -128, 127)
        quantized[..., 1] = np.clip(np.rint(rx.imag), -128, 127)

        files["rx.bin"].write(quantized.tobytes())
        files["tx.bin"].write(sent.astype(np.int8).tobytes())
        files["fc.bin"].write(fc[begin:end].astype(np.int32).tobytes())
        files["start.bin"].write(flags[begin:end].tobytes())
        if args.phase:
            files["phase.bin"].write(np.mod(theta, 2 * math.pi).astype(np.float32).tobytes())

    for handle in files.values():
        handle.close()
    with open(os.path.join(args.out, "jumps.txt"), "w") as handle:
        for pos, angle in jumps:
            handle.write(f"{pos} {angle!r}\n")

    header = {
        "format": "cyb_cpr channel 1",
        "generator": "dv/cpr/scripts/cpr_channel.py",
        "cycles": cycles,
        "lanes": LANES,
        "amp": AMP,
        "layout": {
            "rx.bin": "int8 [cycle][pol X, Y][lane][I, Q], received and quantized",
            "tx.bin": "int8 [cycle][pol][lane][I, Q], sent symbols with pilots",
            "fc.bin": "int32 [cycle], true frame cycle index, -1 before the first frame",
            "start.bin": "uint8 [cycle], in_frame_start",
            "phase.bin": "float32 [cycle][pol][lane], true phase in radians, 0 to 2 pi",
            "jumps.txt": "one phase step per line: symbol, radians",
        },
        "seed": args.seed,
        "es_n0_db": args.es_n0_db,
        "linewidth": args.linewidth,
        "freq_offset": args.freq_offset,
        "phase_offsets": [float(v) for v in offsets],
        "psel": args.psel,
        "pilot_period": period,
        "frame": args.frame,
        "frame_starts": [int(s) for s in starts],
        "dropped": args.drop,
        "extra": args.extra,
        "seed_x": args.seed_x,
        "seed_y": args.seed_y,
        "jumps": len(jumps),
        "phase_written": args.phase,
    }
    with open(os.path.join(args.out, "channel.json"), "w") as handle:
        json.dump(header, handle, indent=1)
        handle.write("\n")


if __name__ == "__main__":
    main()
