#!/usr/bin/env python3
"""Draws one-line RTL faults for mutation testing and runs them one at a time.

  mutants.py draw UNIT... [--control N --data N] [--test NAME]   add a unit's share
  mutants.py list                                               ids that CI runs
  mutants.py tests                                              tests that they use
  mutants.py summary                                            rows of each status
  mutants.py clean TEST                                         run a test on an unchanged copy
  mutants.py run ID [--update]                                  apply one row to a copy, run its test
  mutants.py waive ID REASON                                    waive a survivor, at most two
  mutants.py equivalent ID PROOF                                mark a survivor proved equivalent
  mutants.py proofs                                             ids of the rows proved equivalent
  mutants.py apply ID                                           mutated copy for a proof, prints its rtl/

A row is killed when its test reports FAIL, which includes the testbench's
cycle watchdog and a failed assertion. A build error, a crash without that
line or a wall-clock time-out is no kill.
"""

import argparse
import csv
import fcntl
import hashlib
import os
import pathlib
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
SEED = 20261220
CCACHE = "ccache"

# Tests that build the top, and the target that builds it. On a shared
# machine, MUTANT_TOP_LOCK names a lock file, and the top's build then waits
# for it, so that only one large build runs at a time.
TOP_BUILDS = {"top_window_set": "harness-build"}

# The tests with the longest builds, longest first. Their rows start first,
# and the short runs fill in around them.
LONG_TESTS = ["top_window_set", "soft_lanes4"]

HEADER = [
    "# Deliberate test bugs for mutation testing. Each row is one fault that is applied",
    "# only to a copy of rtl/ in the build folder, never to the RTL itself.",
]
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "note"]

# Rows that CI does not run, each with its reason or proof in the note
NOT_RUN = ("waived", "equivalent")
MAX_WAIVED = 2

# Share of each unit in the 30 rows, as (control, data) lines
SHARES = {
    "ingress": (2, 1),
    "window": (2, 2),
    "lrp": (2, 2),
    "bch": (2, 2),
    "select": (2, 2),
    "hiho": (2, 2),
    "ctrl": (2, 2),
    "egress": (1, 2),
}

# The carrier recovery top has 30 rows of its own, half in control logic.
# The derotator is pure datapath, so its control row goes to the estimator.
SHARES.update(
    {
        "cpr_metric": (1, 3),
        "cpr_estimate": (3, 2),
        "cpr_rotate": (0, 3),
        "cpr_frame": (3, 1),
        "cpr_pilot": (3, 2),
        "cpr_delay": (2, 2),
        "cpr_ctrl": (3, 2),
    }
)

# Files of each unit. The ring and the pass sequencer count with the ingress,
# and the soft stage's wrapper, which gates the write-back, with the selector.
UNIT_FILES = {
    "ingress": ["cyb_ingress.sv", "cyb_sched.sv", "cyb_desc_ring.sv"],
    "window": [
        "cyb_window_owner.sv",
        "cyb_window_store.sv",
        "cyb_window_copy.sv",
        "cyb_window_entry.sv",
        "cyb_window_soft.sv",
        "cyb_window_hard.sv",
        "cyb_window_last.sv",
        "cyb_window_hold.sv",
    ],
    "lrp": ["cyb_lrp.sv", "cyb_lrp_codeword.sv", "cyb_lrp_sort.sv", "cyb_synd432.sv"],
    "bch": ["cyb_bch.sv", "cyb_bch_lane.sv"],
    "select": [
        "cyb_select.sv",
        "cyb_select_codeword.sv",
        "cyb_select_lane.sv",
        "cyb_select_extrinsic.sv",
        "cyb_locator_rom.sv",
        "cyb_soft_stage.sv",
    ],
    "hiho": ["cyb_hiho.sv"],
    "ctrl": ["cyb_ctrl.sv"],
    "egress": ["cyb_egress.sv"],
    "cpr_metric": ["cyb_cpr_metric.sv"],
    "cpr_estimate": ["cyb_cpr_estimate.sv"],
    "cpr_rotate": ["cyb_cpr_rotate.sv"],
    "cpr_frame": ["cyb_cpr_frame.sv"],
    "cpr_pilot": ["cyb_cpr_pilot.sv"],
    "cpr_delay": ["cyb_cpr_delay.sv", "cyb_cpr_queue.sv"],
    "cpr_ctrl": ["cyb_cpr_ctrl.sv"],
}

# Test that should catch a fault in each file, the cheapest one that builds it
FILE_TESTS = {
    "cyb_ingress.sv": "front_unit_s1",
    "cyb_sched.sv": "front_unit_s1",
    "cyb_desc_ring.sv": "front_unit_s1",
    "cyb_egress.sv": "front_unit_s1",
    "cyb_bch_lane.sv": "bch_lane",
    "cyb_bch.sv": "bch_array",
    "cyb_ctrl.sv": "ctrl_unit_tp4",
    "cyb_hiho.sv": "hiho_mixed",
    "cyb_lrp.sv": "soft_lanes4",
    "cyb_lrp_codeword.sv": "soft_lanes4",
    "cyb_lrp_sort.sv": "soft_lanes4",
    "cyb_synd432.sv": "soft_lanes4",
    "cyb_select.sv": "soft_lanes4",
    "cyb_select_codeword.sv": "soft_lanes4",
    "cyb_select_lane.sv": "soft_lanes4",
    "cyb_select_extrinsic.sv": "soft_lanes4",
    "cyb_locator_rom.sv": "soft_lanes4",
    "cyb_soft_stage.sv": "soft_lanes4",
    "cyb_window_owner.sv": "top_window_set",
    "cyb_window_store.sv": "top_window_set",
    "cyb_window_copy.sv": "top_window_set",
    "cyb_window_entry.sv": "top_window_set",
    "cyb_window_soft.sv": "top_window_set",
    "cyb_window_hard.sv": "top_window_set",
    "cyb_window_last.sv": "top_window_set",
    "cyb_cpr_metric.sv": "cpr_unit_bps",
    "cyb_cpr_estimate.sv": "cpr_unit_bps",
    "cyb_cpr_rotate.sv": "cpr_top_full_rate",
    "cyb_cpr_frame.sv": "cpr_unit_frame",
    "cyb_cpr_pilot.sv": "cpr_unit_pilot",
    "cyb_cpr_delay.sv": "cpr_unit_delay",
    "cyb_cpr_queue.sv": "cpr_unit_delay",
    "cyb_cpr_ctrl.sv": "cpr_ctrl_unit",
}

# A line is control logic when it decides, enables or counts
CONTROL = re.compile(
    r"\b(if|case|unique|priority)\b|valid|ready|_en\b|_en_|enable|start|state|"
    r"count|cnt|commit|epoch|lock|abort|hunt|rst|reset|irq|ptr|tick|busy|done|hold|advance",
    re.IGNORECASE,
)

# Lines that carry no logic to mutate
SKIP = re.compile(
    r"^\s*($|//|/\*|\*|`|module\b|endmodule\b|import\b|input\b|output\b|inout\b|"
    r"parameter\b|localparam\b|typedef\b|logic\b|wire\b|genvar\b|function\b|"
    r"endfunction\b|always_ff\b|always_comb\b|always_latch\b|begin\b|end\b|"
    r"end\s+else\s*begin\s*$|endcase\b|endgenerate\b|generate\b|default\s*:\s*;)"
)

# elaboration-time parameter checks
ELAB_CHECK = re.compile(r"\bbegin\s*:\s*g_\w*check\b|\$(error|fatal|warning)\b")


def find_condition(text):
    """Span of the condition inside 'if (...)', or None."""
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return match.end(), index
    return None


def invert_condition(text):
    span = find_condition(text)
    if not span:
        return None
    start, end = span
    return text[:start] + "!(" + text[start:end] + ")" + text[end:]


def swap_equality(text):
    match = re.search(r"==|!=", text)
    if not match:
        return None
    swapped = "!=" if match.group() == "==" else "=="
    return text[: match.start()] + swapped + text[match.end() :]


def swap_logic(text):
    match = re.search(r"&&|\|\|", text)
    if not match:
        return None
    swapped = "||" if match.group() == "&&" else "&&"
    return text[: match.start()] + swapped + text[match.end() :]


def swap_relation(text):
    match = re.search(r"(?<![<>=-])(>=|>)(?![>=])", text)
    if not match:
        return None
    swapped = ">" if match.group() == ">=" else ">="
    return text[: match.start()] + swapped + text[match.end() :]


def off_by_one(text):
    match = re.search(r"\b(\d+)'d(\d+)\b", text)
    if match:
        width, value = int(match.group(1)), int(match.group(2))
        value = value + 1 if value + 1 < 2**width else value - 1
        return text[: match.start()] + f"{width}'d{value}" + text[match.end() :]
    match = re.search(r"(?<=[-+<>=]\s)(\d+)\b(?!')", text)
    if match:
        return text[: match.start()] + str(int(match.group(1)) + 1) + text[match.end() :]
    return None


def operand_end(text, start):
    """End of the operand that begins at start: a name with its selects and
    call arguments, or a bracketed group."""
    match = re.match(r"[A-Za-z_][\w.$]*(')?", text[start:])
    index = start + (match.end() if match else 0)
    if not match and (start >= len(text) or text[start] not in "({"):
        return None
    while index < len(text) and text[index] in "([{":
        depth = 0
        for index in range(index, len(text)):
            depth += text[index] in "([{"
            depth -= text[index] in ")]}"
            if depth == 0:
                break
        else:
            return None
        index += 1
    return index


def drop_xor_term(text):
    for match in re.finditer(r"\s*\^\s*", text):
        before = text[: match.start()].rstrip()
        if not before or before[-1] not in ")]}" and not re.search(r"\w$", before):
            continue
        if text[match.end() - 1 : match.end() + 1] in ("^=", "^~") or text[match.start() - 1 : match.start()] == "~":
            continue
        end = operand_end(text, match.end())
        if end is None:
            return None
        return text[: match.start()] + text[end:]
    return None


def stuck_enable(text):
    match = re.match(
        r"^(\s*(assign\s+)?\w*(_en|enable|valid|_we)\w*(\[[^\]]*\])*\s*<?=\s*)(.+);(.*)$", text
    )
    if not match or match.group(5).strip() in ("'1", "1'b1"):
        return None
    return match.group(1) + "'1;" + match.group(6)


def flip_constant_load(text):
    match = re.search(r"<=\s*('0|'1|1'b0|1'b1)\s*;", text)
    if not match:
        return None
    flipped = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}[match.group(1)]
    return text[: match.start(1)] + flipped + text[match.end(1) :]


# The fixed list of fault operators
OPERATORS = {
    "invert-condition": invert_condition,
    "swap-equality": swap_equality,
    "swap-logic": swap_logic,
    "swap-relation": swap_relation,
    "off-by-one": off_by_one,
    "drop-xor-term": drop_xor_term,
    "stuck-enable": stuck_enable,
    "flip-constant-load": flip_constant_load,
}


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(rows):
    # Removal notes sit below the header and stay with the table.
    notes = []
    if TABLE.exists():
        notes = [line for line in TABLE.read_text().splitlines()[len(HEADER) :] if line.startswith("#")]
    with TABLE.open("w", newline="") as handle:
        handle.write("\n".join(HEADER + notes) + "\n")
        writer = csv.DictWriter(
            handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE, lineterminator="\n"
        )
        writer.writeheader()
        writer.writerows({column: row.get(column) or "" for column in COLUMNS} for row in rows)


def code_of(line):
    return line.split("//")[0].strip()


def candidates(unit):
    """Lines of a unit that at least one operator changes, split by kind."""
    found = {"control": [], "data": []}
    for name in UNIT_FILES[unit]:
        path = ROOT / "rtl" / name
        open_brackets = 0
        checker = False
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            code = line.split("//")[0].rstrip()

            # simulation-only checkers
            if re.match(r"\s*`ifndef\s+SYNTHESIS\b", code):
                checker = True
            if checker:
                checker = not re.match(r"\s*`endif\b", code)
                continue

            # assertions and covers, which may span several lines
            if open_brackets > 0 or re.search(r"CYB_ASSERT|CYB_COVER|\bassert\b|\bcover\b", code):
                open_brackets += code.count("(") - code.count(")")
                open_brackets = max(open_brackets, 0)
                continue

            # A tab would break the table.
            if SKIP.match(code) or ELAB_CHECK.search(code) or "\t" in code:
                continue
            if not any(operator(code.strip()) for operator in OPERATORS.values()):
                continue
            kind = "control" if CONTROL.search(code) else "data"
            found[kind].append(f"rtl/{name}:{number}")
    return found


def seeded(*words):
    text = "-".join(str(word) for word in (SEED,) + words)
    return int.from_bytes(hashlib.sha256(text.encode()).digest()[:8], "big")


def shuf(items, *words):
    """Orders the items with shuf, fed by a byte stream from the fixed seed."""
    if not items:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seeded(*words)).randbytes(1 << 16))
        source.flush()
        result = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    return result.stdout.split()


def removed():
    """(id, file, line) of each row that left the table."""
    if not TABLE.exists():
        return []
    return re.findall(r"^# removed row (\d+): (\S+):(\d+) ", TABLE.read_text(), re.M)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    taken |= {(file_name, line) for _, file_name, line in removed()}
    next_id = max([int(row["id"]) for row in rows] + [int(row[0]) for row in removed()], default=0) + 1
    for unit in args.units:
        if unit not in UNIT_FILES:
            sys.exit(f"{unit}: unknown unit")
        control, data = SHARES.get(unit, (0, 0))
        control = args.control if args.control is not None else control
        data = args.data if args.data is not None else data
        if control + data == 0:
            sys.exit(f"{unit}: no share for this unit")

        # A share that lost rows is topped up from the same order.
        control -= sum(row["unit"] == unit and row["kind"] == "control" for row in rows)
        data -= sum(row["unit"] == unit and row["kind"] == "data" for row in rows)
        if control <= 0 and data <= 0:
            print(f"{unit}: already drawn, nothing added")
            continue
        control, data = max(control, 0), max(data, 0)
        found = candidates(unit)
        for kind, count in (("control", control), ("data", data)):
            drawn = [item for item in shuf(found[kind], unit, kind) if tuple(item.split(":")) not in taken]
            if len(drawn) < count:
                sys.exit(f"{unit}: only {len(drawn)} {kind} lines to draw from, {count} wanted")
            for item in drawn[:count]:
                file_name, number = item.split(":")
                test = args.test or FILE_TESTS.get(pathlib.Path(file_name).name)
                if not test:
                    sys.exit(f"{file_name}: no test named for this file")
                old = code_of((ROOT / file_name).read_text().splitlines()[int(number) - 1])
                usable = [name for name, operator in OPERATORS.items() if operator(old)]
                name = random.Random(seeded(unit, item)).choice(usable)
                rows.append(
                    {
                        "id": str(next_id),
                        "unit": unit,
                        "file": file_name,
                        "line": number,
                        "kind": kind,
                        "operator": name,
                        "old": old,
                        "new": OPERATORS[name](old),
                        "test": test,
                        "status": "drawn",
                    }
                )
                next_id += 1
        print(f"{unit}: {control} control and {data} data lines drawn")
    write_table(rows)


def cost_order(test):
    return LONG_TESTS.index(test) if test in LONG_TESTS else len(LONG_TESTS)


def runnable():
    """Rows that CI runs, the long ones first."""
    if not TABLE.exists():
        sys.exit("no mutants drawn yet")
    rows = [row for row in read_table() if row["test"] and row["status"] not in NOT_RUN]
    return sorted(rows, key=lambda row: cost_order(row["test"]))


def list_ids(_args):
    for row in runnable():
        print(row["id"])


def list_tests(_args):
    for test in sorted({row["test"] for row in runnable()}, key=lambda test: (cost_order(test), test)):
        print(test)


def summary(_args):
    rows = read_table()
    counts = {}
    for row in rows:
        counts[row["status"]] = counts.get(row["status"], 0) + 1
    text = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"mutant table: {len(rows)} rows ({text}); {len(runnable())} run here")


def clean(args):
    """Runs a mutants' test on an unchanged copy. It must pass, or its kills
    mean nothing, and it fills the compiler cache for the mutants after it."""
    if not shutil.which(CCACHE):
        sys.exit(f"{CCACHE} is missing; without it the mutant builds do not fit CI's time")
    work = WORK / f"clean-{args.test}"
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    (work / "build").mkdir()
    start = time.monotonic()
    verdict = run_test(work, {"test": args.test}, args.timeout)
    if verdict != "survived":
        show_tail(work / "test.log")
    seconds = round(time.monotonic() - start)
    print(f"{args.test} on the unchanged design: " + ("passed" if verdict == "survived" else verdict) + f" in {seconds} s")
    sys.exit(0 if verdict == "survived" else 1)


def locate(lines, row):
    """Index of the row's line in the copy, following it if the file moved."""
    number = int(row["line"]) - 1
    if number < len(lines) and code_of(lines[number]) == row["old"]:
        return number
    matches = [index for index, line in enumerate(lines) if code_of(line) == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - number))


def builds(work, row):
    """The mutated design still elaborates, checked by a second front end."""
    rtl = work / "rtl"
    names = ("cyb_pkg.sv", "cyb_pattern_pkg.sv", "cyb_window_pkg.sv", "cyb_cpr_pkg.sv")
    packages = [str(rtl / name) for name in names]
    top = pathlib.Path(row["file"]).stem
    command = ["slang", "-q", "-I", str(rtl), *packages, str(work / row["file"]), "-y", str(rtl)]
    command += ["--libext", ".sv", "--top", top]
    result = subprocess.run(command, capture_output=True, text=True)
    (work / "elaborate.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0


def run_test(work, row, timeout):
    # The test runs in the copy's folder, where everything but rtl/ and build/
    # links back to the project, so it builds below the copy and reads only
    # the copy.
    for entry in ROOT.iterdir():
        if entry.name not in ("rtl", "build", ".git") and not (work / entry.name).exists():
            (work / entry.name).symlink_to(entry)
    jobs = os.environ.get("MUTANT_JOBS", "1")
    command = [
        "make", "-C", str(work), "--no-print-directory", row["test"], "RTL_DIR=rtl", "BUILD_DIR=build",
        f"JOBS={jobs}", f"HARNESS_JOBS={jobs}", f"MODEL_CXX={CCACHE} g++", "COVERAGE_TOP=off",
    ]
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MAKELEVEL", "MFLAGS", "CHECK_KEEP_GOING", "CHECK_DIR"):
        environment.pop(name, None)

    # Every mutant of a unit builds the same testbench, and the simulator
    # writes the same C++ for the code that the fault leaves alone, as long as
    # the paths it was given are the same. That is why every copy builds under
    # the same relative paths, and a shared compiler cache takes the objects
    # of unchanged code from the build before.
    environment.update(
        OBJCACHE=CCACHE,
        CCACHE_DIR=str(WORK / "ccache"),
        CCACHE_BASEDIR=str(WORK),
        CCACHE_NOHASHDIR="1",
        CCACHE_MAXSIZE="20G",
    )

    # The top's build waits for the lock, and the time limit starts once the
    # lock is held. The test follows within the same limit.
    lock = os.environ.get("MUTANT_TOP_LOCK")
    if lock and row["test"] in TOP_BUILDS:
        build = command[:4] + [TOP_BUILDS[row["test"]]] + command[5:]
        with open(lock, "a") as handle:
            waited = time.monotonic()
            fcntl.flock(handle, fcntl.LOCK_EX)
            print(f"waited {round(time.monotonic() - waited)} s for {lock}", flush=True)
            deadline = time.monotonic() + timeout
            status, output = run_step(build, environment, deadline)
        if status == 0:
            status, text = run_step(command, environment, deadline)
            output += text
    else:
        status, output = run_step(command, environment, time.monotonic() + timeout)
    (work / "test.log").write_text(output)

    reported = set(output.splitlines())
    if status is None:
        return "no-kill-timeout"
    if f"FAIL {row['test']}" in reported:
        return "killed"
    if f"PASS {row['test']}" in reported and status == 0:
        return "survived"
    return "no-kill-error"


def run_step(command, environment, deadline):
    """Exit status and output of one command, status None past the deadline."""
    process = subprocess.Popen(
        command,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        env=environment,
        start_new_session=True,
    )
    try:
        output, _ = process.communicate(timeout=max(deadline - time.monotonic(), 1))
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return None, output
    return process.returncode, output


def show_tail(log, lines=12):
    """Prints the end of a run's log, so that the check's own log says why
    it ended without a verdict."""
    text = log.read_text().splitlines() if log.exists() else ["(no log)"]
    print(f"end of {log}:")
    for line in text[-lines:]:
        print("    " + line)


def make_copy(work, row):
    """A copy of rtl/ below work with the row's fault applied, False where
    its line is gone."""
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    (work / "build").mkdir()
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return False
    original = lines[index]
    indent = original[: len(original) - len(original.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def apply(args):
    """Writes the mutated copy for a proof of equivalence and prints its rtl/."""
    row = next((row for row in read_table() if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"no mutant {args.id}")
    work = WORK / f"proof-{args.id}"
    if not make_copy(work, row):
        sys.exit(f"mutant {args.id}: its line is gone")
    print(work / "rtl")


def run(args):
    rows = read_table()
    row = next((row for row in rows if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"no mutant {args.id}")
    if not row["test"]:
        sys.exit(f"mutant {args.id} names no test")
    if not shutil.which(CCACHE):
        sys.exit(f"{CCACHE} is missing; without it the mutant builds do not fit CI's time")

    start = time.monotonic()
    work = WORK / args.id
    if not make_copy(work, row):
        verdict = "line-gone"
    elif not builds(work, row):
        verdict = "no-build"
    else:
        verdict = run_test(work, row, args.timeout)
        if verdict == "no-kill-error":
            # A build or run that ends without the test's verdict is no kill.
            # Its log is shown and the run is made once more from an empty
            # build folder, in case the first run met a fault of the machine.
            show_tail(work / "test.log")
            shutil.rmtree(work / "build", ignore_errors=True)
            (work / "build").mkdir()
            verdict = run_test(work, row, args.timeout)
            if verdict == "no-kill-error":
                show_tail(work / "test.log")

    seconds = round(time.monotonic() - start)
    print(f"mutant {row['id']} ({row['unit']}, {row['file']}:{row['line']}, {row['operator']}): {verdict} in {seconds} s")
    # A top-level build is over a gigabyte, and thirty of them do not fit
    # every disk, so only the logs and the mutated copy are kept.
    shutil.rmtree(work / "build", ignore_errors=True)
    if args.update:
        # Two runs may finish together, so the table is re-read under a lock.
        WORK.mkdir(parents=True, exist_ok=True)
        with (WORK / "table.lock").open("w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            rows = read_table()
            if verdict in ("no-build", "line-gone"):
                reason = "its line is gone"
                if verdict == "no-build":
                    errors = re.findall(r"error: (.*)", (work / "elaborate.log").read_text())
                    reason = "it does not build (" + (errors[0] if errors else "elaboration failed") + ")"
                rows = [item for item in rows if item["id"] != row["id"]]
                with TABLE.open("a") as handle:
                    handle.write(f"# removed row {row['id']}: {row['file']}:{row['line']} {row['operator']}, {reason}\n")
            else:
                next(item for item in rows if item["id"] == row["id"])["status"] = verdict
            write_table(rows)
    sys.exit(0 if verdict == "killed" else 1)


def block(row):
    """Each top has its own 30 rows and its own two waivers."""
    return "cpr" if row["unit"].startswith("cpr_") else "decoder"


def waive(args):
    rows = read_table()
    row = next((row for row in rows if row["id"] == args.id), None)
    if row is None or row["status"] != "survived":
        sys.exit(f"mutant {args.id} is not a survivor")
    waived = [item for item in rows if item["status"] == "waived" and block(item) == block(row)]
    if len(waived) >= MAX_WAIVED:
        sys.exit(f"already {MAX_WAIVED} rows of this block waived")
    if "\t" in args.reason:
        sys.exit("a reason cannot hold a tab")
    row["status"] = "waived"
    row["note"] = args.reason
    write_table(rows)


def equivalent(args):
    rows = read_table()
    row = next((row for row in rows if row["id"] == args.id), None)
    if row is None or row["status"] != "survived":
        sys.exit(f"mutant {args.id} is not a survivor")
    if "\t" in args.proof:
        sys.exit("a proof cannot hold a tab")
    row["status"] = "equivalent"
    row["note"] = args.proof
    write_table(rows)


def list_proofs(_args):
    for row in read_table():
        if row["status"] == "equivalent":
            print(row["id"])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("units", nargs="+")
    draw_parser.add_argument("--control", type=int)
    draw_parser.add_argument("--data", type=int)
    draw_parser.add_argument("--test", help="test for every row drawn, instead of the file's own")
    draw_parser.set_defaults(handler=draw)
    list_parser = commands.add_parser("list")
    list_parser.set_defaults(handler=list_ids)
    tests_parser = commands.add_parser("tests")
    tests_parser.set_defaults(handler=list_tests)
    summary_parser = commands.add_parser("summary")
    summary_parser.set_defaults(handler=summary)
    clean_parser = commands.add_parser("clean")
    clean_parser.add_argument("test")
    clean_parser.add_argument("--timeout", type=int, default=1800)
    clean_parser.set_defaults(handler=clean)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("id")
    run_parser.add_argument("--update", action="store_true")
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.set_defaults(handler=run)
    equivalent_parser = commands.add_parser("equivalent")
    equivalent_parser.add_argument("id")
    equivalent_parser.add_argument("proof")
    equivalent_parser.set_defaults(handler=equivalent)
    proofs_parser = commands.add_parser("proofs")
    proofs_parser.set_defaults(handler=list_proofs)
    apply_parser = commands.add_parser("apply")
    apply_parser.add_argument("id")
    apply_parser.set_defaults(handler=apply)
    waive_parser = commands.add_parser("waive")
    waive_parser.add_argument("id")
    waive_parser.add_argument("reason")
    waive_parser.set_defaults(handler=waive)
    args = parser.parse_args()
    args.handler(args)


if __name__ == "__main__":
    main()
