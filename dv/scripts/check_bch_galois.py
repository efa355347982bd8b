#!/usr/bin/env python3
"""Checks the model's BCH(432,396) encoder, syndromes and hard decoding against galois."""

import argparse
import pathlib
import subprocess
import sys

import galois
import numpy as np

N_FULL = 511
K_FULL = 475
N = 432
K = 396
HALF = 216
SHORT = N_FULL - N  # 79 shortened exponents, 432 .. 510

GF = galois.GF(2**9, irreducible_poly="x^9 + x^4 + 1")
GF2 = galois.GF(2)
ALPHA = GF(2)
# Position p of the shortened word is index p + 79 of the full word, exponent 431 - p.
BCH = galois.BCH(N_FULL, K_FULL, extension_field=GF, alpha=ALPHA)
LOCATOR = ALPHA ** (N - 1 - np.arange(N))


class Driver:
    """Batches text commands through the model's code_check program."""

    def __init__(self, path):
        self.path = path

    def run(self, lines):
        text = "".join(line + "\n" for line in lines)
        result = subprocess.run(
            [self.path], input=text, capture_output=True, text=True, check=True
        )
        answers = result.stdout.splitlines()
        if len(answers) != len(lines):
            raise RuntimeError(f"driver answered {len(answers)} of {len(lines)} lines")
        return answers


def bits_text(bits):
    return "".join("1" if b else "0" for b in bits)


def syndromes(word):
    """S1, S3, S5, S7 of a 432-bit word, from galois arithmetic."""
    ones = LOCATOR[np.asarray(word, dtype=bool)]
    return [int(np.sum(ones**j)) if ones.size else 0 for j in (1, 3, 5, 7)]


def expected_decode(words, chain_start):
    """Decoding rule: the unique error set of weight 4 or less, at valid and allowed
    positions, whose syndrome is the word's; None on failure."""
    full = np.zeros((len(words), N_FULL), dtype=int)
    full[:, SHORT:] = words
    decoded, counts = BCH.decode(GF2(full), output="codeword", errors=True)
    decoded = np.asarray(decoded, dtype=int)
    results = []
    for row, count in enumerate(counts):
        if count == 0:
            results.append([])
            continue
        if count < 0:
            results.append(None)
            continue
        error = np.nonzero(decoded[row] ^ full[row])[0]
        if error.size == 0 or error.size > 4 or np.any(error < SHORT):
            results.append(None)
            continue
        positions = sorted(int(i) - SHORT for i in error)
        pattern = np.zeros(N, dtype=int)
        pattern[positions] = 1
        if syndromes(pattern) != syndromes(words[row]):
            results.append(None)
            continue
        if chain_start[row] and positions[0] < HALF:
            results.append(None)
            continue
        results.append(positions)
    return results


def rule_from_galois(synd, chain_start):
    """Decoding rule for one syndrome through galois' Berlekamp-Massey and root
    finding over the whole field: positions, or None on failure, with the class."""
    s1, s3, s5, s7 = (GF(int(v)) for v in synd)
    if not (s1 or s3 or s5 or s7):
        return [], "zero"
    full = GF([int(v) for v in (s1, s1**2, s3, s1**4, s5, s3**2, s7, s1**8)])
    minimal = galois.berlekamp_massey(full)
    if minimal.degree > 4:
        return None, "degree above 4"
    roots, multiplicity = minimal.roots(multiplicity=True)
    if np.any(multiplicity > 1):
        return None, "repeated root"
    if len(roots) != minimal.degree:
        return None, "does not split"
    exponents = [int(r.log()) for r in roots]
    if any(e >= N for e in exponents):
        return None, "root at a shortened exponent"
    positions = sorted(N - 1 - e for e in exponents)
    pattern = np.zeros(N, dtype=int)
    pattern[positions] = 1
    if syndromes(pattern) != [int(v) for v in synd]:
        return None, "roots miss the syndrome"
    if chain_start and positions[0] < HALF:
        return None, "correction in the known-zero half"
    return positions, "corrects"


def model_bch(driver, cases):
    answers = driver.run([f"bch {int(c)} {' '.join(str(v) for v in s)}" for s, c in cases])
    results = []
    for answer in answers:
        fields = [int(x) for x in answer.split()]
        results.append(sorted(fields[2 : 2 + fields[1]]) if fields[0] else None)
    return results


def random_syndromes(rng, count):
    """Random syndromes, and sums of 1 to 5 locators anywhere in the field."""
    cases = []
    for n in range(count):
        if n % 2 == 0:
            synd = [int(v) for v in rng.integers(0, 512, size=4)]
        else:
            exponents = rng.choice(N_FULL, size=int(rng.integers(1, 6)), replace=False)
            x = ALPHA ** exponents
            synd = [int(np.sum(x**j)) for j in (1, 3, 5, 7)]
        cases.append((synd, bool(rng.integers(0, 2))))
    return cases


def check_random_syndromes(driver, rng, count):
    cases = random_syndromes(rng, count)
    got = model_bch(driver, cases)
    failures = 0
    classes = {}
    for (synd, start), g in zip(cases, got):
        want, kind = rule_from_galois(synd, start)
        classes[kind] = classes.get(kind, 0) + 1
        if g != want:
            failures += 1
            if failures <= 5:
                print(f"  syndrome {synd} chain start {start}: model {g}, reference {want} ({kind})")
    ok = report("decoding rule on random syndromes", failures, len(cases))
    print("  " + ", ".join(f"{k} {v}" for k, v in sorted(classes.items())))
    return ok


def read_cases(path):
    cases = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("#")[0].split()
        if not line:
            continue
        start = line[0] == "1"
        synd = [int(v) for v in line[1:5]]
        want = None if line[5] == "fail" else [int(v) for v in line[6:]]
        cases.append((synd, start, want))
    return cases


def check_case_file(driver, path):
    cases = read_cases(path)
    got = model_bch(driver, [(s, c) for s, c, _ in cases])
    failures = 0
    for (synd, start, want), g in zip(cases, got):
        reference, kind = rule_from_galois(synd, start)
        if want != reference:
            print(f"  case file entry {synd} {int(start)} disagrees with galois ({kind})")
            failures += 1
        elif g != want:
            print(f"  case {synd} {int(start)}: model {g}, expected {want} ({kind})")
            failures += 1
    return report(f"corner cases of {pathlib.Path(path).name}", failures, len(cases))


def write_case_file(rng, path):
    """Writes the hand-picked corner cases with their expected results."""

    def synd_of(exponents):
        x = ALPHA ** np.array(exponents)
        return [int(np.sum(x**j)) for j in (1, 3, 5, 7)]

    def pos(p):
        return N - 1 - p

    groups = [
        ("zero syndrome", [([0, 0, 0, 0], False), ([0, 0, 0, 0], True)]),
        ("single errors at the edges", [(synd_of([pos(p)]), c)
                                        for p in (0, 1, 215, 216, 395, 396, 431) for c in (False, True)]),
        ("two to four errors", [(synd_of([pos(p) for p in ps]), c) for ps in
                                ((0, 431), (215, 216), (0, 1, 2), (0, 1, 2, 3), (428, 429, 430, 431),
                                 (100, 200, 300, 400), (216, 217, 218, 219)) for c in (False, True)]),
        ("errors at shortened exponents", [(synd_of(es), False) for es in
                                           ((432,), (471,), (510,), (432, 0), (510, 431, 5, 77),
                                            (450, 451, 452, 453))]),
        ("closed-form degree drop", [([1, 1, 1, 0], False), ([1, 1, 1, 0], True)]
         + [(synd_of([pos(p)])[:3] + [0], False) for p in (7, 300)]),
    ]

    found = {"repeated root": [], "does not split": [], "degree above 4": [],
             "roots miss the syndrome": []}
    for _ in range(40000):
        synd = [int(v) for v in rng.integers(0, 512, size=4)]
        _, kind = rule_from_galois(synd, False)
        if kind in found and len(found[kind]) < 4:
            found[kind].append((synd, False))
        if all(len(v) >= 4 for k, v in found.items() if k != "roots miss the syndrome"):
            break
    for kind, cases in found.items():
        if cases:
            groups.append((kind, cases))

    steered = []
    attempts = 0
    while len(steered) < 6 and attempts < 4000:
        attempts += 1
        word = np.zeros(N_FULL, dtype=int)
        short = int(rng.integers(0, SHORT))
        valid = rng.choice(N, size=4, replace=False) + SHORT
        word[[short, *valid]] = 1
        decoded, count = BCH.decode(GF2(word), output="codeword", errors=True)
        if count != 4:
            continue
        e4 = np.nonzero(np.asarray(decoded, dtype=int) ^ word)[0]
        if np.any(e4 < SHORT) or set(e4) & set(valid):
            continue
        positions = sorted([int(valid[3]) - SHORT] + [int(i) - SHORT for i in e4])
        steered.append((synd_of([pos(p) for p in positions]), False))
    groups.append(("five errors steered into shortened exponents", steered))

    lines = ["# BCH decoding-rule corner cases: chain_start S1 S3 S5 S7 expected",
             "# expected is 'fail' or 'ok' and the corrected positions; from check_bch_galois.py"]
    for title, cases in groups:
        lines.append(f"# {title}")
        for synd, start in cases:
            want, _ = rule_from_galois(synd, start)
            result = "fail" if want is None else "ok " + " ".join(map(str, want))
            lines.append(f"{int(start)} {synd[0]} {synd[1]} {synd[2]} {synd[3]} {result}".rstrip())
    pathlib.Path(path).write_text("\n".join(lines) + "\n")


def report(name, failures, total):
    status = "PASS" if failures == 0 and total > 0 else "FAIL"
    print(f"{status} {name}: {total - failures} of {total} agree")
    return status == "PASS"


def check_encoder(driver, rng, count):
    messages = rng.integers(0, 2, size=(count, K))
    answers = driver.run(["enc " + bits_text(m) for m in messages])
    reference = np.asarray(BCH.encode(GF2(messages)), dtype=int)
    failures = sum(1 for a, r in zip(answers, reference) if a != bits_text(r))
    zero = sum(1 for r in reference if any(syndromes(r)))
    return report("encoder", failures + zero, count)


def check_syndromes(driver, rng, count):
    words = rng.integers(0, 2, size=(count, N))
    answers = driver.run(["syn " + bits_text(w) for w in words])
    failures = 0
    for answer, word in zip(answers, words):
        if [int(x) for x in answer.split()] != syndromes(word):
            failures += 1
    return report("syndromes", failures, count)


def model_hard(driver, words, chain_start):
    answers = driver.run(
        [f"hard {int(c)} {bits_text(w)}" for w, c in zip(words, chain_start)]
    )
    results = []
    for answer in answers:
        fields = [int(x) for x in answer.split()]
        if fields[0]:
            results.append(None)
        else:
            results.append(sorted(p for p in fields[2 : 2 + fields[1]]))
    return results


def check_hard(driver, rng, per_weight, per_weight_high):
    """Up to 4 errors have a unique solution, the injected one, so the reference
    follows from the rule; 5 and 6 errors are decoded by galois."""
    words = []
    chain_start = []
    want = []
    for weight in range(7):
        for n in range(per_weight if weight <= 4 else per_weight_high):
            start = n % 2 == 1
            message = rng.integers(0, 2, size=K)
            if start:
                message[:HALF] = 0
            word = np.asarray(BCH.encode(GF2(message)), dtype=int)
            errors = sorted(int(p) for p in rng.choice(N, size=weight, replace=False))
            word[errors] ^= 1
            words.append(word)
            chain_start.append(start)
            if weight <= 4:
                want.append(None if start and errors and errors[0] < HALF else errors)
            else:
                want.append("decode")
    high = [i for i, w in enumerate(want) if w == "decode"]
    decoded = expected_decode(np.array([words[i] for i in high]), [chain_start[i] for i in high])
    for i, result in zip(high, decoded):
        want[i] = result
    got = model_hard(driver, words, chain_start)
    failures = 0
    for index, (g, w) in enumerate(zip(got, want)):
        if g != w:
            failures += 1
            if failures <= 5:
                print(f"  word {index}: model {g}, reference {w}")
    fails = sum(1 for w in want if w is None)
    ok = report("hard decoding, 0 to 6 errors", failures, len(words))
    print(f"  {len(words)} words, {fails} expected failures")
    return ok


def power_sums(exponents):
    """(S1, S3, S5, S7) of sets of full-word exponents, one set per row."""
    exponents = np.asarray(exponents)
    return [
        [int(v) for v in np.sum(ALPHA ** ((j * exponents) % N_FULL), axis=1)]
        for j in (1, 3, 5, 7)
    ]


def check_steered(driver, rng, attempts):
    """Five valid errors whose unique weight-4 solution holds a shortened exponent.
    Errors at A plus one valid position b decode, when they miscorrect, to a set E of
    four valid positions; then E plus b has the syndrome of A. The model's decoder
    only picks the candidates, and galois decodes every final word."""
    exponents = []
    for _ in range(attempts):
        shortened = int(rng.integers(N, N_FULL))
        valid = N - 1 - rng.choice(N, size=4, replace=False)
        exponents.append([shortened] + [int(e) for e in valid])
    sums = power_sums(exponents)
    answers = driver.run(
        [f"bch 0 {sums[0][i]} {sums[1][i]} {sums[2][i]} {sums[3][i]}" for i in range(attempts)]
    )
    words = []
    for row, answer in zip(exponents, answers):
        fields = [int(x) for x in answer.split()]
        if fields[0] != 1 or fields[1] != 4:
            continue
        e4 = set(fields[2:6])
        touched = {N - 1 - e for e in row[1:]}
        if e4 & touched:
            continue
        b = N - 1 - row[4]
        message = rng.integers(0, 2, size=K)
        word = np.asarray(BCH.encode(GF2(message)), dtype=int)
        word[sorted(e4 | {b})] ^= 1
        words.append(word)
    if not words:
        print("FAIL five errors steered into shortened positions: no case found")
        return False
    chain = [False] * len(words)
    want = expected_decode(np.array(words), chain)
    got = model_hard(driver, words, chain)
    failures = sum(1 for g, w in zip(got, want) if g != w)
    steered = sum(1 for w in want if w is None)
    ok = report("five errors steered into shortened positions", failures, len(words))
    return report("steered cases fail in the reference", len(words) - steered, len(words)) and ok


def check_special(driver):
    answer = driver.run(["bch 0 1 1 1 0"])[0].split()
    ok = answer[0] == "0"
    print(f"{'PASS' if ok else 'FAIL'} S1 = S3 = S5 = 1, S7 = 0 fails: model answers {' '.join(answer[:2])}")
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--driver", required=True, help="code_check program of the model")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--words", type=int, default=400, help="words per error weight up to 4")
    parser.add_argument("--words-high", type=int, default=150, help="words with 5 and 6 errors")
    parser.add_argument("--attempts", type=int, default=4000, help="tries at steered cases")
    parser.add_argument("--syndromes", type=int, default=3000, help="random syndromes")
    parser.add_argument("--cases", default="dv/tests/cases/bch_corner_cases.txt")
    parser.add_argument("--write-cases", action="store_true", help="rewrite the corner-case file")
    args = parser.parse_args()

    assert BCH.t == 4 and BCH.generator_poly.degree == 36
    driver = Driver(args.driver)
    rng = np.random.default_rng(args.seed)
    if args.write_cases:
        write_case_file(rng, args.cases)

    results = [
        check_encoder(driver, rng, 500),
        check_syndromes(driver, rng, 500),
        check_hard(driver, rng, args.words, args.words_high),
        check_steered(driver, rng, args.attempts),
        check_special(driver),
        check_random_syndromes(driver, rng, args.syndromes),
        check_case_file(driver, args.cases),
    ]
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
