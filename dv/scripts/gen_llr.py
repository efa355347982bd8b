#!/usr/bin/env python3
"""Writes 6-bit LLRs of staircase blocks sent over Gray 16QAM with AWGN."""

import argparse
import json
import math
import pathlib
import sys

import numpy as np

ROWS = 216
HALF = 216
PAYLOAD = 180
N = 432
K = 396
PARITY = 36
LLR_LIMIT = 31
GF_M = 9
GF_ORDER = 511
GF_POLY = 0x211  # x^9 + x^4 + 1


def gf_tables():
    exp = [0] * (2 * GF_ORDER)
    log = [0] * (1 << GF_M)
    x = 1
    for i in range(GF_ORDER):
        exp[i] = exp[i + GF_ORDER] = x
        log[x] = i
        x <<= 1
        if x & (1 << GF_M):
            x ^= GF_POLY
    return exp, log


def generator_poly():
    """g(x) over GF(2), coefficient of x^i at index i: the product of the minimal
    polynomials of alpha, alpha^3, alpha^5 and alpha^7."""
    exp, log = gf_tables()

    def mul(a, b):
        return 0 if a == 0 or b == 0 else exp[log[a] + log[b]]

    poly = [1]
    seen = set()
    for j in (1, 3, 5, 7):
        e = j
        while e not in seen:
            seen.add(e)
            root = exp[e]
            shifted = [0] + poly
            scaled = [mul(c, root) for c in poly] + [0]
            poly = [a ^ b for a, b in zip(shifted, scaled)]
            e = 2 * e % GF_ORDER
    assert len(poly) == PARITY + 1 and all(c in (0, 1) for c in poly)
    return poly


def parity_matrix():
    """P such that the parity of message m is m @ P mod 2. Position p is the
    coefficient of x^(431 - p); the parity positions 396 .. 431 hold the remainder
    of m(x) x^36 mod g(x), x^35 first."""
    g = generator_poly()
    matrix = np.zeros((K, PARITY), dtype=np.uint8)
    for p in range(K):
        degree = N - 1 - p
        rem = [0] * (degree + 1)
        rem[degree] = 1
        for d in range(degree, PARITY - 1, -1):
            if rem[d]:
                for i in range(PARITY + 1):
                    rem[d - PARITY + i] ^= g[i]
        for i in range(PARITY):
            matrix[p, PARITY - 1 - i] = rem[i]
    return matrix


class Staircase:
    """Encodes blocks of [B(k-1)^T B(k)] rows, chained from the all-zero block.
    Flush blocks continue the chain with a zero payload."""

    def __init__(self):
        self.parity = parity_matrix().astype(np.int64)
        self.previous = np.zeros((ROWS, ROWS), dtype=np.uint8)

    def next(self, payload):
        message = np.concatenate([self.previous.T, payload], axis=1)
        parity = (message.astype(np.int64) @ self.parity) % 2
        block = np.concatenate([payload, parity.astype(np.uint8)], axis=1)
        self.previous = block
        return block


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def ber_16qam(sigma):
    """Exact bit error rate of Gray 16QAM, levels -3, -1, 1, 3 per dimension."""
    q1, q3, q5 = (q_function(d / sigma) for d in (1.0, 3.0, 5.0))
    return (3.0 * q1 + 2.0 * q3 - q5) / 4.0


def sigma_for_ber(ber):
    low, high = 1e-3, 10.0
    for _ in range(200):
        mid = math.sqrt(low * high)
        if ber_16qam(mid) < ber:
            low = mid
        else:
            high = mid
    return math.sqrt(low * high)


# Gray PAM4 per dimension: (first bit, second bit) -> level
LEVELS = np.array([3.0, 1.0, -3.0, -1.0])  # index 2 * b0 + b1
LEVEL_BITS = np.array([[0, 0], [0, 1], [1, 0], [1, 1]])


def modulate(bits):
    """A block's bits are sent row by row, bits 4m to 4m + 3 in symbol m, the
    first pair on I and the second on Q."""
    pairs = bits.reshape(-1, 2)
    return LEVELS[2 * pairs[:, 0] + pairs[:, 1]]


def pam4_llr(received, sigma, exact):
    """LLR of both bits of each PAM4 sample, log P(0) / P(1); shape (n, 2)."""
    distance = (received[:, None] - LEVELS[None, :]) ** 2 / (2.0 * sigma**2)
    llr = np.empty((received.size, 2))
    for bit in range(2):
        zero = LEVEL_BITS[:, bit] == 0
        if exact:
            # distances stay far below the double exponent range at these noise levels
            likelihood = np.exp(-distance)
            llr[:, bit] = np.log(likelihood[:, zero].sum(axis=1)) - np.log(
                likelihood[:, ~zero].sum(axis=1)
            )
        else:
            llr[:, bit] = distance[:, ~zero].min(axis=1) - distance[:, zero].min(axis=1)
    return llr.reshape(-1)


def quantize(llr, scale):
    return np.clip(np.rint(llr * scale), -LLR_LIMIT, LLR_LIMIT).astype(np.int8)


def main():
    parser = argparse.ArgumentParser(
        description=__doc__,
        epilog="Files: PREFIX.llr (int8, 216 x 216 per block, row major), PREFIX.bits "
        "(sent bits, numpy.packbits per block) and PREFIX.json. With --stream each block "
        "goes to stdout as its packed bits followed by its LLRs.",
    )
    parser.add_argument("--blocks", type=int, required=True, help="blocks with random payload")
    parser.add_argument("--flush", type=int, default=12, help="flush blocks after them (zero payload)")
    parser.add_argument("--ber", type=float, required=True,
                        help="pre-FEC BER of hard decisions on the unquantized channel")
    parser.add_argument("--scale", type=float, default=1.5,
                        help="LSBs per natural-log LLR unit; LLRs are round(scale * LLR) "
                        "saturated to -31 .. 31")
    parser.add_argument("--llr", choices=("exact", "maxlog"), default="exact")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", help="file prefix, for example build/model/llr/ber14")
    parser.add_argument("--stream", action="store_true", help="write records to stdout instead")
    args = parser.parse_args()
    if not args.stream and not args.out:
        parser.error("give --out or --stream")

    rng = np.random.default_rng(args.seed)
    sigma = sigma_for_ber(args.ber)
    code = Staircase()
    total = args.blocks + args.flush

    if args.stream:
        sink_bits = sink_llr = sys.stdout.buffer
    else:
        prefix = pathlib.Path(args.out)
        prefix.parent.mkdir(parents=True, exist_ok=True)
        sink_llr = open(prefix.with_suffix(".llr"), "wb")
        sink_bits = open(prefix.with_suffix(".bits"), "wb")

    channel_errors = 0
    for n in range(total):
        if n < args.blocks:
            payload = rng.integers(0, 2, size=(ROWS, PAYLOAD), dtype=np.uint8)
        else:
            payload = np.zeros((ROWS, PAYLOAD), dtype=np.uint8)
        block = code.next(payload)
        bits = block.reshape(-1)
        received = modulate(bits) + rng.normal(0.0, sigma, size=bits.size // 2)
        llr = pam4_llr(received, sigma, args.llr == "exact")
        channel_errors += int(np.count_nonzero((llr < 0) != (bits == 1)))
        sink_bits.write(np.packbits(bits).tobytes())
        sink_llr.write(quantize(llr, args.scale).tobytes())

    info = {
        "blocks": args.blocks,
        "flush": args.flush,
        "ber_target": args.ber,
        "ber_measured": channel_errors / (total * ROWS * ROWS),
        "sigma": sigma,
        "es_n0_db": 10.0 * math.log10(10.0 / (2.0 * sigma**2)),
        "scale": args.scale,
        "llr": args.llr,
        "seed": args.seed,
    }
    if args.stream:
        sys.stdout.buffer.flush()
        print(json.dumps(info), file=sys.stderr)
    else:
        sink_llr.close()
        sink_bits.close()
        prefix.with_suffix(".json").write_text(json.dumps(info, indent=2) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
