#!/usr/bin/env python3
"""Correction measurements of the reference model on 16QAM AWGN 6-bit LLRs."""

import argparse
import concurrent.futures
import json
import os
import pathlib
import shlex
import subprocess
import sys
import time

DESIGN = {"tp": "42,15,15", "alpha": "8,10,12", "beta": "8,10,12", "lsoft": 22, "egap": "7,7,7,2"}
SCALE = 1.5
FLUSH = 12


class Run:
    def __init__(self, group, label, ber, blocks, seed, chunks=1, scale=SCALE, **settings):
        self.group = group
        self.label = label
        self.ber = ber
        self.blocks = blocks
        self.seed = seed
        self.chunks = chunks
        self.scale = scale
        self.settings = dict(DESIGN, **settings)
        self.results = []


def plan(size):
    """The measurements, with block counts multiplied by size."""

    def n(blocks):
        return max(3, int(blocks * size))

    runs = [
        Run("target-1.4e-2", "42/15/15, both hard stages", 1.4e-2, n(10000), 1000, chunks=3),
    ]
    # the first design point (L_SOFT 24, L_HARD 13, e_s 2) for comparison
    runs.append(Run("target-1.4e-2-first-schedule", "42/15/15, L_SOFT 24, e_s 2", 1.4e-2,
                    n(3000), 4000, chunks=3, lsoft=24, egap="2,2,2,2"))
    runs.append(Run("target-1.4e-2-alpha", "42/15/15, alpha 16,16,16", 1.4e-2,
                    n(3000), 4000, chunks=3, alpha="16,16,16"))
    for ber in (1.5e-2, 1.7e-2, 1.9e-2):
        seed = 2000 + int(round(ber * 1e4))
        runs.append(Run("tp-compare", "42/15/15", ber, n(600), seed, chunks=2))
        runs.append(Run("tp-compare", "93/93/93", ber, n(600), seed, chunks=2, tp="93,93,93"))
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


def chunk_command(args, run, blocks, seed):
    s = run.settings
    gen = [sys.executable, args.gen, "--blocks", str(blocks), "--flush", str(FLUSH),
           "--ber", repr(run.ber), "--scale", repr(run.scale), "--seed", str(seed), "--stream"]
    egap = s["egap"] if isinstance(s["egap"], str) else ",".join([str(s["egap"])] * 4)
    model = [args.runner, "--blocks", str(blocks), "--flush", str(FLUSH), "--tp", s["tp"],
             "--alpha", s["alpha"], "--beta", s["beta"], "--lsoft", str(s["lsoft"]),
             "--egap", egap]
    return "set -o pipefail; " + " ".join(map(shlex.quote, gen)) + " 2>/dev/null | " + " ".join(
        map(shlex.quote, model))


# one thread per generator, so that a job is one pipeline of two processes
SINGLE_THREAD = {name: "1" for name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS")}


def execute(command):
    started = time.time()
    done = subprocess.run(["bash", "-c", command], capture_output=True, text=True,
                          env={**os.environ, **SINGLE_THREAD})
    fields = {}
    for word in done.stdout.split():
        key, _, value = word.partition("=")
        fields[key] = float(value)
    fields["wall"] = time.time() - started
    if done.returncode != 0 or "post_errors" not in fields:
        raise RuntimeError(f"run failed ({done.returncode}): {command}\n{done.stderr}")
    return fields


def total(run, key):
    return sum(r[key] for r in run.results)


def ber_text(errors, bits):
    return "0" if errors == 0 else f"{errors / bits:.2e}"


def report(runs, args, elapsed):
    lines = [
        "Correction measurements of the reference model",
        "",
        "Produced by: make correction (target model-correction, dv/scripts/run_correction.py)",
        f"Size factor {args.size}, {args.jobs} jobs, {elapsed / 60:.1f} minutes.",
        "Channel: Gray 16QAM with AWGN, exact LLRs from gen_llr.py, quantized as",
        f"round({SCALE} x LLR) saturated to -31 .. 31 unless a run states another scale.",
        "The BER named is the channel's pre-FEC BER; pre-FEC below is measured on the",
        "signs of the quantized payload LLRs. Post-FEC counts payload bits of the",
        f"measured blocks only; each chunk is a chain from the all-zero block with {FLUSH}",
        f"flush blocks after it. Design settings: tp {DESIGN['tp']}, alpha {DESIGN['alpha']},",
        f"beta {DESIGN['beta']}, both hard stages, L_SOFT {DESIGN['lsoft']}, L_HARD from the",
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
            bits = total(run, "payload_bits")
            blocks = int(total(run, "blocks"))
            post = int(total(run, "post_errors"))
            unc = " ".join(f"{total(run, f'uncorr{s}') / blocks:5.1f}" for s in range(1, 6))
            lines.append(
                f"{run.label:34} {run.ber:8.1e} {blocks:7d} {total(run, 'pre_errors') / bits:9.2e} "
                f"{post:9d} {ber_text(post, bits):>9} {int(total(run, 'error_blocks')):8d} {unc:>30}")
        lines.append("")

    for target in (r for r in runs if r.group == "target-1.4e-2"):
        post = int(total(target, "post_errors"))
        blocks = int(total(target, "blocks"))
        verdict = "met" if post == 0 and blocks >= 10000 else "MISSED"
        if blocks < 10000:
            verdict += f" (reduced size: {blocks} blocks)"
        lines.append(f"Target 1, 42/15/15 with both hard stages, no post-FEC error in 10,000 "
                     f"blocks at 1.4e-2: {verdict}, {post} errors in {blocks} blocks.")
    for ber in (1.5e-2, 1.7e-2, 1.9e-2):
        pair = [r for r in runs if r.group == "tp-compare" and r.ber == ber]
        if len(pair) != 2:
            continue
        low = total(pair[0], "post_errors")
        high = total(pair[1], "post_errors")
        verdict = "met" if high <= low else "MISSED"
        lines.append(f"Target 2 at {ber:.1e}, 93/93/93 no higher than 42/15/15 (same LLRs): "
                     f"{verdict}, {int(high)} against {int(low)} errors.")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runner", required=True)
    parser.add_argument("--gen", required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", required=True, help="folder for per-run results")
    parser.add_argument("--report", required=True)
    parser.add_argument("--size", type=float, default=1.0, help="block count factor, 1 for the full runs")
    parser.add_argument("--only", help="run only this group")
    args = parser.parse_args()

    runs = plan(args.size)
    if args.only:
        runs = [r for r in runs if r.group == args.only]
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Long runs are split into chunks with seeds of their own, each chunk a
    # chain from the all-zero block, so that the jobs stay balanced.
    tasks = []
    for run in runs:
        base = run.blocks // run.chunks
        for c in range(run.chunks):
            blocks = base + (1 if c < run.blocks % run.chunks else 0)
            tasks.append((run, chunk_command(args, run, blocks, run.seed + c)))
    # longest first
    tasks.sort(key=lambda t: -t[0].blocks / t[0].chunks * (4 if "93" in t[0].settings["tp"] else 1))

    log_path = out / f"runs-{args.only or 'all'}.jsonl"
    log_path.write_text("")
    started = time.time()
    failed = False
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(execute, command): (run, command) for run, command in tasks}
        for future in concurrent.futures.as_completed(futures):
            run, command = futures[future]
            try:
                result = future.result()
            except RuntimeError as error:
                print(f"FAIL {error}", file=sys.stderr)
                failed = True
                continue
            run.results.append(result)
            with open(log_path, "a") as log:
                log.write(json.dumps({"group": run.group, "label": run.label, "ber": run.ber,
                                      "command": command, **result}) + "\n")
            print(f"{run.group}: {run.label} at {run.ber:.1e}: {int(result['post_errors'])} errors "
                  f"in {int(result['blocks'])} blocks, {result['wall']:.0f} s", flush=True)
    if failed:
        return 1

    text = report(runs, args, time.time() - started)
    pathlib.Path(args.report).write_text(text)
    print(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
