#!/usr/bin/env python3
"""Correction measurements of the reference model on 16QAM AWGN 6-bit LLRs."""

import argparse
import collections
import concurrent.futures
import json
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

DESIGN = {"tp": "42,15,15", "alpha": "8,10,12", "beta": "8,10,12", "lsoft": 22, "egap": "7,7,7,2"}
# alpha and beta of each profile, chosen on the tuning seeds
PROFILES = {
    "42/15/15": {"tp": "42,15,15", "alpha": "4,5,6", "beta": "16,20,24"},
    "93/93/93": {"tp": "93,93,93", "alpha": "3,4,5", "beta": "8,10,12"},
}
# Tuning runs start at this seed, far from every measurement seed, so that no
# reported figure decodes an LLR file that chose its settings.
TUNING_SEED = 9000
# HARD without the anchor guard; the runner's default is the register's reset value
BEFORE = {"hard": 3}
SCALE = 1.5
FLUSH = 12


class Run:
    def __init__(self, group, label, ber, blocks, seed, chunks=1, scale=SCALE, diagnose=False,
                 **settings):
        self.group = group
        self.label = label
        self.ber = ber
        self.blocks = blocks
        self.seed = seed
        self.chunks = chunks
        self.scale = scale
        self.diagnose = diagnose
        self.settings = dict(DESIGN, **settings)
        self.results = []
        self.diagnosis = []


def plan(size):
    """The measurements, with block counts multiplied by size."""

    def n(blocks):
        return max(3, int(blocks * size))

    runs = [
        Run("target-1.4e-2", "42/15/15, both hard stages, anchored", 1.4e-2, n(10000), 1000,
            chunks=3, diagnose=True, **PROFILES["42/15/15"]),
        Run("target-1.4e-2-release", "42/15/15, anchored, alpha and beta 8,10,12", 1.4e-2,
            n(10000), 1000, chunks=3, diagnose=True),
        Run("target-1.4e-2-before", "42/15/15, both hard stages", 1.4e-2, n(10000), 1000,
            chunks=3, diagnose=True, **BEFORE),
        Run("target-1.4e-2-lower-limit", "42/15/15, anchored, lower limit on d", 1.4e-2,
            n(10000), 1000, chunks=3, diagnose=True, **{"exempt-own": 0}),
    ]
    # hard-stage guards on the same LLRs at 1.5e-2
    for label, guard in (("no guard", BEFORE),
                         ("anchoring, stage 5", {"hard": 11, "fresh": 0, "anchor-max": 4}),
                         ("anchoring, stages 4 and 5", {"hard": 15, "fresh": 0, "anchor-max": 4}),
                         ("fresh anchoring, stage 5", {"hard": 11, "anchor-max": 4}),
                         ("fresh anchoring, stage 5, at most 1 correction", {}),
                         ("fresh anchoring, stages 4 and 5", {"hard": 15, "anchor-max": 4}),
                         ("bit marking 40, stages 4 and 5", {**BEFORE, "guard": "mark", "mark": 40}),
                         ("bit marking 40, stage 5", {**BEFORE, "guard": "mark", "mark": 40,
                                                     "guard-stages": 2})):
        runs.append(Run("guard-sweep", label, 1.5e-2, n(1000), 2150, chunks=2,
                        diagnose=guard is BEFORE, **guard))
    # the first design point (L_SOFT 24, L_HARD 13, e_s 2) for comparison
    runs.append(Run("target-1.4e-2-first-schedule", "42/15/15, L_SOFT 24, e_s 2", 1.4e-2,
                    n(3000), 4000, chunks=3, lsoft=24, egap="2,2,2,2"))
    runs.append(Run("target-1.4e-2-alpha", "42/15/15, alpha 16,16,16", 1.4e-2,
                    n(3000), 4000, chunks=3, alpha="16,16,16"))
    # each profile with its own alpha and beta, then both with the release set
    for ber in (1.5e-2, 1.7e-2, 1.9e-2):
        seed = 2000 + int(round(ber * 1e4))
        for name in ("42/15/15", "93/93/93"):
            runs.append(Run("tp-compare", f"{name}, anchored", ber, n(1000), seed, chunks=2,
                            **PROFILES[name]))
        runs.append(Run("tp-compare-release", "42/15/15, anchored", ber, n(1000), seed, chunks=2))
        runs.append(Run("tp-compare-release", "93/93/93, anchored", ber, n(1000), seed, chunks=2,
                        tp="93,93,93"))
    # extrinsic and guard variants on the 1.9e-2 comparison, with the profile sets
    seed = 2000 + 190
    for name in ("42/15/15", "93/93/93"):
        runs.append(Run("variants-1.9e-2", f"{name}, w = r' - r", 1.9e-2, n(1000), seed, chunks=2,
                        subtract=1, **PROFILES[name]))
        runs.append(Run("variants-1.9e-2", f"{name}, bit marking 40", 1.9e-2, n(1000), seed,
                        chunks=2, guard="mark", mark=40, **PROFILES[name]))
    for lsoft in (20, 22, 24, 26):
        for egap in (1, 2, 4):
            runs.append(Run("schedule-sweep", f"L_SOFT {lsoft}, e_s {egap}", 1.5e-2, n(400), 3000,
                            lsoft=lsoft, egap=egap))
    for alpha in ("8,10,12", "4,6,8", "12,14,16", "16,16,16"):
        runs.append(Run("alpha-beta-sweep", f"alpha {alpha}, beta 8,10,12", 1.5e-2, n(400), 3000,
                        alpha=alpha))
    for beta in ("4,6,8", "12,14,16", "16,20,24"):
        runs.append(Run("alpha-beta-sweep", f"alpha 8,10,12, beta {beta}", 1.5e-2, n(400), 3000,
                        beta=beta))
    for scale in (1.0, 2.0):
        runs.append(Run("llr-scale", f"scale {scale}", 1.5e-2, n(400), 3000, scale=scale))
    return runs


def scaled(values, factor):
    return ",".join(str(min(31, int(v * factor + 0.5))) for v in values)


def tuning_plan(size):
    """The alpha and beta sweeps, on the tuning seeds only."""

    def n(blocks):
        return max(3, int(blocks * size))

    tp = {"93": "93,93,93", "42": "42,15,15"}
    runs = []

    # coarse grid: common factors on the release set
    for name in tp:
        for ber in (1.7e-2, 1.9e-2):
            seed = TUNING_SEED + int(round(ber * 1e4))
            for alpha_scale in (0.5, 0.75, 1.0, 1.25, 1.5, 2.0):
                for beta_scale in (0.5, 1.0, 1.5, 2.0):
                    alpha = scaled((8, 10, 12), alpha_scale)
                    beta = scaled((8, 10, 12), beta_scale)
                    runs.append(Run(f"tune-{name}-coarse", f"alpha {alpha}, beta {beta}", ber,
                                    n(300), seed, tp=tp[name], alpha=alpha, beta=beta))

    # finer points around the best of the coarse grids, same seeds
    fine = {
        "93": [(alpha, beta)
               for alpha in ("2,3,4", "3,4,5", "4,5,6", "5,6,7", "4,4,4", "2,4,6", "4,6,8")
               for beta in ("2,3,4", "4,5,6", "6,8,9", "8,10,12")]
        + [("3,4,5", "6,8,10"), ("3,4,5", "10,12,14"), ("3,3,3", "8,10,12"), ("3,4,4", "8,10,12")],
        "42": [("4,5,6", "20,24,28"), ("4,5,6", "16,20,24"), ("5,6,8", "12,15,18"),
               ("6,8,9", "12,15,18"), ("8,10,12", "8,10,12"), ("6,6,6", "16,16,16"),
               ("8,8,8", "12,12,12"), ("4,6,8", "12,15,18")],
    }
    for name, points in fine.items():
        for ber in (1.7e-2, 1.9e-2):
            seed = TUNING_SEED + int(round(ber * 1e4))
            for alpha, beta in points:
                runs.append(Run(f"tune-{name}-fine", f"alpha {alpha}, beta {beta}", ber,
                                n(300), seed, tp=tp[name], alpha=alpha, beta=beta))

    # the leading sets and the release set again on the next tuning seed, and
    # at 1.5e-2 over more blocks, where errors are rare
    check = {
        "93": [("8,10,12", "8,10,12"), ("3,4,5", "8,10,12"), ("4,4,4", "8,10,12"),
               ("4,5,6", "6,8,9"), ("2,3,4", "8,10,12")],
        "42": [("8,10,12", "8,10,12"), ("4,5,6", "16,20,24"), ("6,6,6", "16,16,16"),
               ("8,8,8", "12,12,12")],
    }
    for name, points in check.items():
        for ber, blocks in ((1.5e-2, 1000), (1.7e-2, 300), (1.9e-2, 300)):
            seed = TUNING_SEED + int(round(ber * 1e4)) + 1
            for alpha, beta in points:
                runs.append(Run(f"tune-{name}-check", f"alpha {alpha}, beta {beta}", ber,
                                n(blocks), seed, chunks=2 if blocks > 300 else 1,
                                tp=tp[name], alpha=alpha, beta=beta))

    # a changed 42/15/15 set must keep the 1.4e-2 target
    for alpha, beta in (("8,10,12", "8,10,12"), ("4,5,6", "16,20,24")):
        runs.append(Run("tune-42-target", f"alpha {alpha}, beta {beta}", 1.4e-2, n(10000),
                        TUNING_SEED + 140, chunks=3, alpha=alpha, beta=beta))
    return runs


def chunk_command(args, run, blocks, seed, diagnosis=None):
    s = run.settings
    gen = [sys.executable, args.gen, "--blocks", str(blocks), "--flush", str(FLUSH),
           "--ber", repr(run.ber), "--scale", repr(run.scale), "--seed", str(seed), "--stream"]
    egap = s["egap"] if isinstance(s["egap"], str) else ",".join([str(s["egap"])] * 4)
    model = [args.runner, "--blocks", str(blocks), "--flush", str(FLUSH), "--tp", s["tp"],
             "--alpha", s["alpha"], "--beta", s["beta"], "--lsoft", str(s["lsoft"]),
             "--egap", egap]
    for option in ("guard", "guard-stages", "mark", "fresh", "anchor-max", "subtract", "exempt-own",
                   "hard"):
        if option in s:
            model += ["--" + option, str(s[option])]
    if diagnosis:
        model += ["--diagnose", str(diagnosis)]
    # Runs on the same LLRs share one stream file, written by the first to need it.
    stream = pathlib.Path(args.out) / f"llr-{run.ber:.2e}-{run.scale}-{seed}-{blocks}.bin"
    write = (f"[ -s {stream} ] || {{ {' '.join(map(shlex.quote, gen))} 2>/dev/null >{stream}.tmp "
             f"&& mv {stream}.tmp {stream}; }}")
    return (f"set -o pipefail; flock {stream}.lock bash -c {shlex.quote(write)} && "
            + " ".join(map(shlex.quote, model)) + f" <{stream}")


# figures every chunk must report
FIGURES = ("blocks", "payload_bits", "pre_errors", "post_errors", "error_blocks",
           *(f"uncorr{stage}" for stage in range(1, 6)))

# one thread per generator, so that a job is one pipeline of two processes
SINGLE_THREAD = {name: "1" for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS")}


def reuse_key(command, runner):
    """The generator and model arguments of a chunk, however the stream is passed."""
    if runner not in command or sys.executable not in command:
        return None
    generator = command[command.index(sys.executable):command.index("--stream")]
    model = re.sub(r" <\S+$", "", command[command.rindex(runner):])
    return generator, model


def execute(command):
    started = time.time()
    done = subprocess.run(["bash", "-c", command], capture_output=True, text=True,
                          env={**os.environ, **SINGLE_THREAD})
    if done.returncode != 0:
        raise RuntimeError(f"run failed ({done.returncode}): {command}\n{done.stderr}")
    fields = {}
    for word in done.stdout.split():
        key, equals, value = word.partition("=")
        try:
            fields[key] = float(value)
        except ValueError:
            equals = ""
        if not equals:
            raise RuntimeError(f"unparsed output {word!r}: {command}\n{done.stdout}")
    missing = [key for key in FIGURES if key not in fields]
    if missing:
        raise RuntimeError(f"no {', '.join(missing)} in the output: {command}\n{done.stdout}")
    fields["wall"] = time.time() - started
    return fields


def total(run, key):
    return sum(r[key] for r in run.results)


def complete(run):
    return len(run.results) == run.chunks


def ber_text(errors, bits):
    return "0" if errors == 0 else f"{errors / bits:.2e}"


# wrong output bits of a diagnosed run, by cause
def classify(row):
    if row["flipped_by_miscorr"] == "1":
        return f"flipped by a hard-stage miscorrection in {row['last']}"
    if row["stall"] == "1":
        return "stall: row at R5 and column at C5 both hold 5 or more errors"
    if row["last"] == "none":
        return "channel error that no pass changed"
    return f"left wrong by {row['last']}, not a miscorrection or stall"


def diagnosis_table(run):
    rows = run.diagnosis
    where = f" at {run.ber:.1e}" if run.ber else ""
    lines = [f"Residual errors of {run.label}{where}: {len(rows)} bits in "
             f"{len({(r['chunk'], r['block']) for r in rows})} blocks"]
    classes = collections.Counter(classify(r) for r in rows)
    blocks = collections.defaultdict(set)
    for r in rows:
        blocks[classify(r)].add((r["chunk"], r["block"]))
    lines.append(f"  {'class':68} {'bits':>5} {'blocks':>6}")
    for name, count in classes.most_common():
        lines.append(f"  {name:68} {count:5d} {len(blocks[name]):6d}")
    miscorr = collections.Counter(p for r in rows for p in r["miscorr"].split(",") if p != "-")
    lines.append("  bits whose row or column codeword a hard stage miscorrected, by pass: " +
                 (", ".join(f"{p} {n}" for p, n in sorted(miscorr.items())) or "none"))
    if len(rows) <= 40:
        lines.append("  chunk block row col last wR4 wC4 wR5 wC5 miscorr flipped stall soft_wrong")
        for r in rows:
            lines.append("  " + " ".join(str(r[k]) for k in (
                "chunk", "block", "row", "col", "last", "wR4", "wC4", "wR5", "wC5", "miscorr",
                "flipped_by_miscorr", "stall", "soft_wrong")))
    lines.append("")
    return lines


def report(runs, args, elapsed):
    lines = [
        "Correction measurements of the reference model",
        "",
        "Produced by: " + ("make correction-tuning (" if args.tuning else
                           "make correction (target model-correction, ") +
        "dv/scripts/run_correction.py)",
        f"Size factor {args.size}, {args.jobs} jobs, {elapsed / 60:.1f} minutes.",
        "Channel: Gray 16QAM with AWGN, exact LLRs from gen_llr.py, quantized as",
        f"round({SCALE} x LLR) saturated to -31 .. 31 unless a run states another scale.",
        "The BER named is the channel's pre-FEC BER; pre-FEC below is measured on the",
        "signs of the quantized payload LLRs. Post-FEC counts payload bits of the",
        f"measured blocks only; each chunk is a chain from the all-zero block with {FLUSH}",
        f"flush blocks after it. Design settings: tp {DESIGN['tp']}, alpha {DESIGN['alpha']},",
        f"beta {DESIGN['beta']}, HARD 0xB (both hard stages, anchor guard in stage 5),",
        "the profiles' own alpha and beta in tp-compare and the variants (" +
        "; ".join(f"{name} alpha {p['alpha']}, beta {p['beta']}" for name, p in PROFILES.items()) + "),",
        f"L_SOFT {DESIGN['lsoft']}, L_HARD from the",
        f"model's constants, e_s {DESIGN['egap']}.",
        "",
    ]
    groups = []
    for run in runs:
        if run.group not in groups:
            groups.append(run.group)
    for group in groups:
        lines.append(f"[{group}]")
        lines.append(f"{'settings':34} {'BER':>8} {'blocks':>7} {'pre-FEC':>9} {'post err':>9} "
                     f"{'post-FEC':>9} {'err blk':>8} {'unc1..5 per block':>30}")
        for run in (r for r in runs if r.group == group):
            if not complete(run):
                lines.append(f"{run.label:34} {run.ber:8.1e} not measured, {len(run.results)} of "
                             f"{run.chunks} chunks")
                continue
            bits = total(run, "payload_bits")
            blocks = int(total(run, "blocks"))
            post = int(total(run, "post_errors"))
            unc = " ".join(f"{total(run, f'uncorr{s}') / blocks:5.1f}" for s in range(1, 6))
            lines.append(
                f"{run.label:34} {run.ber:8.1e} {blocks:7d} {total(run, 'pre_errors') / bits:9.2e} "
                f"{post:9d} {ber_text(post, bits):>9} {int(total(run, 'error_blocks')):8d} {unc:>30}")
        lines.append("")

    for run in runs:
        if run.diagnose:
            lines += diagnosis_table(run)

    missed = 0
    if not args.tuning:
        verdict_lines, missed = verdicts(runs)
        lines += verdict_lines
    return "\n".join(lines) + "\n", missed


def ber_name(ber):
    return f"{ber:.1e}".replace("e-0", "e-")


def find(runs, group, name, ber):
    """The complete run of a profile in a group at one BER, or None."""
    for run in runs:
        if run.group == group and run.label.startswith(name) and run.ber == ber and complete(run):
            return run
    return None


def verdicts(runs):
    """Verdict lines of the judged targets and the reference figures, and the missed count."""
    lines = ["Judged targets (a target that was not measured is missed):"]
    missed = 0

    for group, name in (("target-1.4e-2", "own set"), ("target-1.4e-2-release", "release set")):
        run = find(runs, group, "42/15/15", 1.4e-2)
        if run is None:
            verdict, figure = "MISSED", "not measured"
        else:
            post = int(total(run, "post_errors"))
            blocks = int(total(run, "blocks"))
            verdict = "met" if post == 0 and blocks >= 10000 else "MISSED"
            figure = f"{post} errors in {blocks} blocks"
        missed += verdict != "met"
        lines.append(f"  {verdict:6} 42/15/15 {name}, no post-FEC error in 10,000 blocks at "
                     f"1.4e-2 ({group}): {figure}")

    for ber in (1.5e-2, 1.7e-2, 1.9e-2):
        low = find(runs, "tp-compare", "42/15/15", ber)
        high = find(runs, "tp-compare", "93/93/93", ber)
        if low is None or high is None:
            verdict, figure = "MISSED", "not measured"
        else:
            low_errors = int(total(low, "post_errors"))
            high_errors = int(total(high, "post_errors"))
            verdict = "met" if high_errors <= low_errors else "MISSED"
            figure = f"{high_errors} against {low_errors} errors"
        missed += verdict != "met"
        lines.append(f"  {verdict:6} 93/93/93 no higher than 42/15/15 at {ber_name(ber)}, own sets "
                     f"(tp-compare): {figure}")

    # The release set is the register reset value, not a shipped profile.
    lines.append("Reference figures, not judged: both profiles with the release 1.0 set (alpha "
                 "and beta 8,10,12), while each shipped profile carries its own alpha and beta:")
    for ber in (1.5e-2, 1.7e-2, 1.9e-2):
        low = find(runs, "tp-compare-release", "42/15/15", ber)
        high = find(runs, "tp-compare-release", "93/93/93", ber)
        if low is None or high is None:
            figure = "not measured"
        else:
            low_errors = int(total(low, "post_errors"))
            high_errors = int(total(high, "post_errors"))
            order = "no higher" if high_errors <= low_errors else "higher"
            figure = f"93/93/93 {order}, {high_errors} against {low_errors} errors"
        lines.append(f"  93/93/93 against 42/15/15 at {ber_name(ber)}, release set "
                     f"(tp-compare-release): {figure}")

    lines.append(f"{5 - missed} of 5 judged targets met.")
    return lines, missed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runner")
    parser.add_argument("--gen")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", help="folder for per-run results and LLR streams")
    parser.add_argument("--report")
    parser.add_argument("--size", type=float, default=1.0, help="block count factor, 1 for the full runs")
    parser.add_argument("--only", help="run only these groups, separated by commas")
    parser.add_argument("--tuning", action="store_true",
                        help="run the alpha and beta sweeps on the tuning seeds instead")
    parser.add_argument("--reuse", action="store_true",
                        help="take the results of identical commands from earlier logs in --out")
    parser.add_argument("--classify", nargs="+", metavar="FILE",
                        help="print the residual-error table of cyb_run --diagnose files and stop")
    args = parser.parse_args()

    if args.classify:
        run = Run("classify", " ".join(args.classify), 0.0, 0, 0)
        for chunk, name in enumerate(args.classify):
            lines = pathlib.Path(name).read_text().split("\n")
            header = lines[0].split()
            for line in filter(None, lines[1:]):
                if len(line.split()) != len(header):
                    print(f"FAIL unparsed diagnosis line in {name}: {line}", file=sys.stderr)
                    return 1
                run.diagnosis.append({"chunk": chunk, **dict(zip(header, line.split()))})
        print("\n".join(diagnosis_table(run)))
        return 0

    if not (args.runner and args.gen and args.out and args.report):
        parser.error("--runner, --gen, --out and --report are required")
    runs = tuning_plan(args.size) if args.tuning else plan(args.size)
    if args.only:
        runs = [r for r in runs if r.group in args.only.split(",")]
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    pathlib.Path(args.report).unlink(missing_ok=True)

    # Long runs are split into chunks with seeds of their own, each chunk a
    # chain from the all-zero block, so that the jobs stay balanced.
    tasks = []
    for run in runs:
        base = run.blocks // run.chunks
        for c in range(run.chunks):
            blocks = base + (1 if c < run.blocks % run.chunks else 0)
            diagnosis = None
            if run.diagnose:
                diagnosis = out / f"diagnosis-{run.group}-{run.ber:.1e}-{run.seed + c}.txt"
            tasks.append((run, chunk_command(args, run, blocks, run.seed + c, diagnosis), diagnosis,
                          c))
    # longest first
    tasks.sort(key=lambda t: -t[0].blocks / t[0].chunks * (4 if "93" in t[0].settings["tp"] else 1))

    earlier = {}
    if args.reuse:
        for log in sorted(out.glob("runs-*.jsonl")):
            for line in filter(None, log.read_text().split("\n")):
                entry = json.loads(line)
                earlier[reuse_key(entry["command"], args.runner)] = entry
    log_name = (args.only or ("tuning" if args.tuning else "all")).replace(",", "-")
    log_path = out / f"runs-{log_name}.jsonl"
    log_path.write_text("")
    started = time.time()
    failed = False
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        def start(command):
            key = reuse_key(command, args.runner)
            if key in earlier:
                # only the figures, so that the log names this run's group
                figures = {k: v for k, v in earlier[key].items()
                           if k not in ("group", "label", "ber", "command")}
                return pool.submit(lambda: figures)
            return pool.submit(execute, command)

        futures = {start(command): (run, command, diagnosis, chunk)
                   for run, command, diagnosis, chunk in tasks}
        for future in concurrent.futures.as_completed(futures):
            run, command, diagnosis, chunk = futures[future]
            try:
                result = future.result()
            except RuntimeError as error:
                print(f"FAIL {error}", file=sys.stderr)
                failed = True
                continue
            run.results.append(result)
            if diagnosis:
                lines = diagnosis.read_text().split("\n")
                header = lines[0].split()
                if len(header) != 12:
                    print(f"FAIL unparsed diagnosis header in {diagnosis}", file=sys.stderr)
                    failed = True
                for line in filter(None, lines[1:]):
                    fields = line.split()
                    if len(fields) != len(header):
                        print(f"FAIL unparsed diagnosis line in {diagnosis}: {line}", file=sys.stderr)
                        failed = True
                        continue
                    run.diagnosis.append({"chunk": chunk, **dict(zip(header, fields))})
                if len([r for r in run.diagnosis if r["chunk"] == chunk]) != int(result["post_errors"]):
                    print(f"FAIL diagnosis of {diagnosis} does not explain every error", file=sys.stderr)
                    failed = True
            with open(log_path, "a") as log:
                log.write(json.dumps({"group": run.group, "label": run.label, "ber": run.ber,
                                      "command": command, **result}) + "\n")
            print(f"{run.group}: {run.label} at {run.ber:.1e}: {int(result['post_errors'])} errors "
                  f"in {int(result['blocks'])} blocks, {result['wall']:.0f} s", flush=True)
    text, missed = report(runs, args, time.time() - started)
    pathlib.Path(args.report).write_text(text)
    print(text)
    if failed:
        print("FAIL a run crashed or its output or diagnosis could not be read", file=sys.stderr)
    if missed:
        print(f"FAIL {missed} judged targets missed or not measured", file=sys.stderr)
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
