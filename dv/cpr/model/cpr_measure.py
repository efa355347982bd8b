#!/usr/bin/env python3
"""Measures the carrier recovery tracking, slip and jump targets in the model."""

import argparse
import concurrent.futures
import math
import os
import shutil
import subprocess
import sys
import time

LANES = 112
WARMUP = 256  # cycles, the first frame after the reset
TAIL = 48  # cycles fed after the window so that its last output leaves
CHANNEL = ["--es-n0-db", "13.3", "--linewidth", "2e-6", "--freq-offset", "2e-4"]
PERIODS = (28, 56, 112, 224)
RESET_SETTINGS = {"k": 2, "period": 56, "v": 4, "t": 3}

TRACKING_SYMBOLS = 10**7
TRACKING_RATIO = 1.25
SLIP_SYMBOLS = 10**8
SLIP_CHUNKS = 10
SLIP_RATE = 1e-6
JUMPS = 1000
# Four pilots a cycle with T of 6 or more is where the agreeing pilot can
# leave the 8-pilot history before the vote decides.
JUMP_SETTINGS = [RESET_SETTINGS] + [{"k": 2, "period": 28, "v": 8, "t": t} for t in (6, 7, 8)]


def run_chunk(args, name, seed, measure, extra, settings=RESET_SETTINGS):
    """Writes one channel, runs it through the model and returns its figures."""
    folder = os.path.join(args.out, name)
    start = time.monotonic()
    shutil.rmtree(folder, ignore_errors=True)
    cycles = WARMUP + measure + TAIL
    psel = PERIODS.index(settings["period"])
    subprocess.run([sys.executable, args.channel, folder, "--cycles", str(cycles), "--seed", str(seed),
                    "--phase", "--psel", str(psel)] + CHANNEL + extra, check=True)
    generated = time.monotonic()
    result = subprocess.run([args.runner, folder, "--warmup", str(WARMUP), "--measure", str(measure),
                             "--k", str(settings["k"]), "--v", str(settings["v"]),
                             "--t", str(settings["t"])],
                            check=True, capture_output=True, text=True)
    figures = {}
    for line in result.stdout.splitlines():
        key, value = line.split()
        figures[key] = int(value)
    figures["seed"] = seed
    figures["seconds_channel"] = generated - start
    figures["seconds_model"] = time.monotonic() - generated
    if not args.keep:
        shutil.rmtree(folder, ignore_errors=True)
    return figures


def run_all(args, jobs):
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_chunk, args, *job) for job in jobs]
        return [future.result() for future in futures]


def tracking(args):
    measure = math.ceil(TRACKING_SYMBOLS / LANES)
    [figures] = run_all(args, [("tracking", args.seed + 3000, measure, [])])
    bits = 4 * figures["data_symbols"]
    ber = figures["bit_errors"] / bits
    ideal = figures["bit_errors_ideal"] / bits
    ratio = ber / ideal
    lines = [
        "Target 3, tracking: data bit error rate against the same noise at ideal phase",
        f"  seed {figures['seed']}, {figures['measured_symbols_per_pol']} symbols per polarization "
        f"after a warm-up of {WARMUP} cycles",
        f"  data symbols (both polarizations)  {figures['data_symbols']}",
        f"  bit errors                         {figures['bit_errors']}  (BER {ber:.4e})",
        f"  bit errors at ideal phase          {figures['bit_errors_ideal']}  (BER {ideal:.4e})",
        f"  ratio                              {ratio:.4f}  (limit {TRACKING_RATIO})",
        f"  quarter-turn errors X, Y           {figures['quarter_x']}, {figures['quarter_y']}",
        f"  slips X, Y                         {figures['count_slip_x']}, {figures['count_slip_y']}",
        f"  run time                           {figures['seconds_channel']:.1f} s channel, "
        f"{figures['seconds_model']:.1f} s model",
    ]
    return ratio <= TRACKING_RATIO, lines


def slips(args):
    measure = math.ceil(SLIP_SYMBOLS / SLIP_CHUNKS / LANES)
    jobs = [(f"slips_{n}", args.seed + 4000 + n, measure, []) for n in range(SLIP_CHUNKS)]
    chunks = run_all(args, jobs)
    symbols = sum(c["measured_symbols_per_pol"] for c in chunks)
    data = sum(c["data_symbols"] for c in chunks) // 2
    wrong = [sum(c["quarter_x"] for c in chunks), sum(c["quarter_y"] for c in chunks)]
    rates = [w / data for w in wrong]
    lines = [
        "Target 4, slips: data symbols with a quarter-turn error",
        f"  {SLIP_CHUNKS} chunks, each from a datapath reset, seeds "
        f"{chunks[0]['seed']} to {chunks[-1]['seed']}",
        f"  symbols per polarization           {symbols}",
        f"  data symbols per polarization      {data}",
        f"  quarter-turn errors X, Y           {wrong[0]}, {wrong[1]}",
        f"  rate X, Y                          {rates[0]:.3e}, {rates[1]:.3e}  (limit {SLIP_RATE:g})",
        f"  slips X, Y                         {sum(c['count_slip_x'] for c in chunks)}, "
        f"{sum(c['count_slip_y'] for c in chunks)}",
        f"  losses of lock X, Y                {sum(c['count_loss_x'] for c in chunks)}, "
        f"{sum(c['count_loss_y'] for c in chunks)}",
        f"  errors in the warm-ups             {sum(c['quarter_warmup'] for c in chunks)}",
        f"  bit error rate                     "
        f"{sum(c['bit_errors'] for c in chunks) / (8 * data):.4e}, at ideal phase "
        f"{sum(c['bit_errors_ideal'] for c in chunks) / (8 * data):.4e}",
        f"  run time                           "
        f"{sum(c['seconds_channel'] for c in chunks):.1f} s channel, "
        f"{sum(c['seconds_model'] for c in chunks):.1f} s model, summed over chunks",
    ]
    return max(rates) <= SLIP_RATE, lines


def jumps(args):
    jobs = []
    for index, settings in enumerate(JUMP_SETTINGS):
        gap = 20 * settings["period"]
        measure = math.ceil((JUMPS + 2) * 2 * gap / LANES)
        extra = ["--jumps", str(JUMPS), "--jump-gap", str(gap), "--jump-after", str(WARMUP * LANES + gap)]
        jobs.append((f"jumps_{index}", args.seed + 5000, measure, extra, settings))
    runs = run_all(args, jobs)

    lines = [
        "Target 5, injected jumps of +pi/2, -pi/2 and pi, at least 20 pilot periods apart",
        f"  seed {runs[0]['seed']}, {JUMPS} jumps on both polarizations per setting, "
        f"counted per polarization",
        "  setting             jumps  not corrected  over P  most errors  slips X, Y   result",
    ]
    passed = True
    for settings, figures in zip(JUMP_SETTINGS, runs):
        period = settings["period"]
        ok = (figures["jumps"] == JUMPS and figures["jump_uncorrected"] == 0
              and figures["jump_over_p"] == 0)
        passed = passed and ok
        name = f"P {period} K {settings['k']} V {settings['v']} T {settings['t']}"
        slips_xy = f"{figures['count_slip_x']}, {figures['count_slip_y']}"
        lines.append(f"  {name:18}  {figures['jumps']:5}  {figures['jump_uncorrected']:13}  "
                     f"{figures['jump_over_p']:6}  {figures['jump_worst_errors']:5} of {period:3}  "
                     f"{slips_xy:11}  {'PASS' if ok else 'FAIL'}")
    lines += [
        f"  errors before the first jump       "
        f"{', '.join(str(figures['quarter_before_jumps']) for figures in runs)}",
        f"  symbols per polarization           "
        f"{', '.join(str(figures['measured_symbols_per_pol']) for figures in runs)}",
        f"  run time                           {sum(f['seconds_channel'] for f in runs):.1f} s channel, "
        f"{sum(f['seconds_model'] for f in runs):.1f} s model, summed over settings",
    ]
    return passed, lines


TARGETS = {"tracking": tracking, "slips": slips, "jumps": jumps}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("target", choices=sorted(TARGETS))
    parser.add_argument("--runner", required=True, help="the cpr_measure binary")
    parser.add_argument("--channel", required=True, help="cpr_channel.py")
    parser.add_argument("--out", required=True, help="folder for the channel files")
    parser.add_argument("--report", required=True, help="report section to write")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--seed", type=int, default=0, help="added to every run's fixed seed")
    parser.add_argument("--keep", action="store_true", help="keep the channel files")
    args = parser.parse_args()

    start = time.monotonic()
    name = f"cpr_measure_{args.target}"
    try:
        passed, lines = TARGETS[args.target](args)
    except (subprocess.CalledProcessError, KeyError, ValueError) as error:
        print(f"FAIL {name}: {error}")
        return 1
    lines.append(f"  wall time                          {time.monotonic() - start:.1f} s, "
                 f"{args.jobs} processes at most")
    lines.append(f"  result                             {'PASS' if passed else 'FAIL'}")
    os.makedirs(os.path.dirname(os.path.abspath(args.report)), exist_ok=True)
    with open(args.report, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"{'PASS' if passed else 'FAIL'} {name}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
