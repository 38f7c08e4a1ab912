#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

draw UNIT   draws what the unit lacks of its share of lines with shuf and appends rows
run         applies each row of an active unit to a copy and runs its test
equiv ID    proves a surviving row equivalent to the original with eqy
relocate    follows each row's line through edits made since the table's last commit
"""

import argparse
import csv
import difflib
import glob
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
ACTIVE = os.path.join(ROOT, "dv", "mutants", "active_units.txt")
RUN_TIMES = os.path.join(ROOT, "dv", "tests", "run_times.txt")
FIELDS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test", "waiver"]
# A wall-clock limit only stops a run that never ends. The testbench's cycle
# watchdog decides a kill, and a build that waits for cores beside the tests
# must not end as a survivor, so the limit is generous.
TEST_TIMEOUT = 3600

# Units, their files and their share of rows (control, data)
UNITS = {
    "transmitter": (["rtl/tx/*.sv"], 2, 1),
    "host": (["rtl/host/mnr_regs*.sv", "rtl/host/mnr_counters*.sv", "rtl/host/mnr_key*.sv",
              "rtl/host/mnr_irq*.sv", "rtl/host/mnr_dma*.sv"], 2, 1),
    "sequencer": (["rtl/seq/*.sv"], 1, 1),
    "conditioning": (["rtl/rx/mnr_rx_cond*.sv"], 1, 1),
    "tracking": (["rtl/rx/mnr_rx_derot*.sv", "rtl/rx/mnr_rx_label*.sv"], 1, 2),
    "acquisition": (["rtl/rx/mnr_rx_corr*.sv", "rtl/rx/mnr_rx_acq*.sv"], 1, 2),
    "estimator": (["rtl/rx/mnr_rx_engine*.sv", "rtl/rx/mnr_rx_ctrl*.sv"], 2, 1),
    "delimiter": (["rtl/rx/mnr_rx_delim*.sv", "rtl/rx/mnr_rx_header*.sv"], 2, 1),
    "first_path": (["rtl/rx/mnr_rx_fp*.sv"], 1, 1),
    "sequence": (["rtl/rx/mnr_sts*.sv", "rtl/lib/mnr_aes*.sv"], 1, 1),
    "payload": (["rtl/rx/mnr_rx_viterbi*.sv", "rtl/rx/mnr_rx_payload*.sv"], 1, 1),
    "agc": (["rtl/rx/mnr_rx_agc*.sv", "rtl/rx/mnr_rx_notch*.sv"], 1, 1),
    "round": (["rtl/seq/mnr_seq_round*.sv", "rtl/seq/mnr_seq_record*.sv"], 1, 1),
    "fit": (["rtl/rx/mnr_rx_fp_fit*.sv", "rtl/rx/mnr_rx_fp_stamp*.sv"], 1, 1),
    "sts_estimate": (["rtl/rx/mnr_rx_sts*.sv"], 1, 1),
    "loops": (["rtl/rx/mnr_rx_track*.sv"], 1, 1),
    "notch": (["rtl/rx/mnr_rx_notch*.sv"], 1, 1),
}

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("ge_to_gt", r">=", ">"),
    ("lt_to_le", r"(?<![<=])<(?![<=])", "<="),
    ("add_to_sub", r"(?<![+])\+(?![+:])", "-"),
    ("sub_to_add", r"(?<![-:\[])-(?![-:>])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("bitand_to_or", r"(?<!&)&(?!&)", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|state|valid|ready|enable|start|done|busy|abort|late|error|timeout|"
    r"skip|repeat|write|arm|count|last|full|empty|pending|_en\b")


def say(message):
    print(f"[mutants] {message}", flush=True)


def unit_files(unit):
    files = []
    for pattern in UNITS[unit][0]:
        files.extend(sorted(glob.glob(os.path.join(ROOT, pattern))))
    return [os.path.relpath(path, ROOT) for path in files]


def statement_lines(path):
    """Lines that hold logic, outside comments and declarations."""
    lines = []
    in_block = False
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, start=1):
            code = text.split("//")[0]
            if "/*" in code:
                in_block = True
            if in_block:
                if "*/" in code:
                    in_block = False
                continue
            stripped = code.strip()
            if not stripped or stripped.startswith(("module", "import", "localparam", "parameter",
                                                    "input", "output", "logic", "typedef", "`")):
                continue
            if re.match(r"\w+_t\b", stripped):
                continue
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                lines.append((number, text.rstrip("\n")))
    return lines


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def test_for(path, tests):
    """The test folder for a file: the first NAME=TEST whose NAME starts the file name."""
    default = None
    for entry in tests:
        if "=" in entry:
            name, folder = entry.split("=", 1)
            if os.path.basename(path).startswith(name):
                return folder
        else:
            default = entry
    if default is None:
        sys.exit(f"no test given for {path}")
    return default


def draw(unit, tests):
    rows = read_table()
    _, control_share, data_share = UNITS[unit]

    # Draw only what the unit lacks of its share, so a unit whose rows left
    # with their lines gets new rows and no unit ever loses a row to a draw
    held = {kind: sum(1 for row in rows if row["unit"] == unit and row["class"] == kind)
            for kind in ("control", "data")}
    wanted = {"control": max(0, control_share - held["control"]),
              "data": max(0, data_share - held["data"])}
    if not any(wanted.values()):
        sys.exit(f"unit {unit} already holds its share of rows; later draws only add rows")
    files = unit_files(unit)
    if not files:
        sys.exit(f"unit {unit} has no RTL files yet")
    candidates = {"control": [], "data": []}
    for path in files:
        for number, text in statement_lines(path):
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            candidates[kind].append(f"{path}:{number}")
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for kind, share in wanted.items():
        pool = "\n".join(candidates[kind]) + "\n"
        picked = subprocess.run(["shuf", "-n", str(share)], input=pool, text=True,
                                capture_output=True, check=True).stdout.split()
        for place in picked:
            path, number = place.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as handle:
                old = handle.read().splitlines()[int(number) - 1]
            usable = [op for op in OPERATORS if re.search(op[1], old.split("//")[0])]
            name, pattern, replacement = random.choice(usable)
            code, _, comment = old.partition("//")
            new = re.sub(pattern, replacement, code, count=1) + (("//" + comment) if comment else "")
            rows.append({"id": str(next_id), "unit": unit, "class": kind, "file": path,
                         "line": number, "operator": name, "old": old, "new": new,
                         "test": test_for(path, tests), "waiver": ""})
            say(f"row {next_id}: {path}:{number} {name}")
            next_id += 1
    write_table(rows)


def locate(path, row):
    """Line number of the row's old text, or None when it is gone."""
    if not os.path.exists(path):
        return None, []
    with open(path) as handle:
        lines = handle.read().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number, lines
    matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    if len(matches) == 1:
        return matches[0], lines
    return None, lines


def plant(row, work, parts):
    """Copy the given folders into work and apply the row there; False when its line is gone."""
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for part in parts:
        shutil.copytree(os.path.join(ROOT, part), os.path.join(work, part))
    target = os.path.join(work, row["file"])
    number, lines = locate(target, row)
    if number is None:
        return False
    lines[number - 1] = row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return True


def run_row(row, build):
    work = os.path.join(build, f"m{row['id']}")
    if not plant(row, work, ("rtl", "dv", "scripts")):
        return "line-gone"
    env = dict(os.environ, BUILD_DIR=os.path.join(work, "build"), SIM_JOBS="1")
    # Run the test in a session of its own, so a timeout stops its compilers too
    process = subprocess.Popen(["scripts/sim.sh", row["test"]], cwd=work, env=env,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        log, _ = process.communicate(timeout=TEST_TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "survived-timeout"
    finally:
        # Drop the row's objects, which fill the disk over 38 rows
        shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
    with open(os.path.join(work, "run.log"), "w") as handle:
        handle.write(log)
    if "[sim] build failed" in log:
        return "no-build"
    if process.returncode != 0 or "TEST FAILED" in log:
        return "killed"
    return "survived"


def recorded_seconds():
    """Seconds of each unit test in dv/tests/run_times.txt, build and run together."""
    seconds = {}
    if os.path.exists(RUN_TIMES):
        with open(RUN_TIMES) as handle:
            for line in handle:
                fields = line.split("\t")
                if not line.startswith("#") and len(fields) >= 3:
                    seconds[fields[0]] = float(fields[1]) + float(fields[2])
    return seconds


def run(build):
    rows = read_table()
    if not rows:
        say("no mutant table")
        return 1
    active = set()
    if os.path.exists(ACTIVE):
        with open(ACTIVE) as handle:
            active = {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}
    chosen = [row for row in rows if row["unit"] in active]
    say(f"{len(chosen)} of {len(rows)} rows belong to active units: {', '.join(sorted(active))}")
    if not chosen:
        say("no active unit has rows")
        return 1
    build = os.path.abspath(build)
    os.makedirs(build, exist_ok=True)
    jobs = int(os.environ.get("MUTANT_JOBS", 0)) or os.cpu_count() or 2

    # Start the rows of the slowest tests first, so that no long row starts last
    seconds = recorded_seconds()
    order = sorted(chosen, key=lambda row: -seconds.get(os.path.basename(row["test"]), 1e9))
    say(f"{len(order)} rows on {jobs} jobs, slowest tests first")

    # Prove a survivor equivalent in the same worker, so proofs overlap the other rows' tests
    def run_and_prove(row):
        started = time.time()
        outcome = run_row(row, build)
        proved = False
        if outcome.startswith("survived") and row["waiver"].strip().startswith("equivalent"):
            proved = equiv(row["id"], build) == 0
        say(f"row {row['id']} {outcome} ({time.time() - started:.0f} s)")
        return outcome, proved

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        finished = dict(zip((row["id"] for row in order), pool.map(run_and_prove, order)))
    outcomes = [finished[row["id"]] for row in chosen]
    bad = 0
    for row, (outcome, proved) in zip(chosen, outcomes):
        waived = row["waiver"].strip()
        if outcome == "killed":
            verdict = "killed"
        elif outcome.startswith("survived") and waived.startswith("equivalent"):
            verdict = "equivalent, proved by eqy" if proved else "survived, equivalence not proved"
            bad += 0 if proved else 1
        elif outcome.startswith("survived") and waived:
            verdict = f"waived ({waived})"
        else:
            verdict = outcome
            bad += 1
        say(f"row {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {verdict}")
    waivers = sum(1 for row in rows
                  if row["waiver"].strip() and not row["waiver"].startswith("equivalent"))
    if waivers > 2:
        say(f"{waivers} waivers, at most two are allowed")
        bad += 1
    say(f"{len(chosen) - bad} of {len(chosen)} rows killed or waived")
    return 1 if bad else 0


def equiv(row_id, build):
    """Run eqy on the row's module, original against mutant."""
    rows = {row["id"]: row for row in read_table()}
    row = rows.get(row_id)
    if row is None:
        sys.exit(f"no row {row_id}")
    work = os.path.abspath(os.path.join(build, f"equiv{row_id}"))
    shutil.rmtree(work, ignore_errors=True)
    mutant_root = os.path.join(work, "mutant")
    with open(os.path.join(ROOT, "rtl", "mnr_top.f")) as handle:
        files = [line.strip() for line in handle if line.strip()]
    if not plant(row, mutant_root, ("rtl",)):
        sys.exit(f"row {row_id}: line gone")
    with open(os.path.join(ROOT, row["file"])) as handle:
        top = re.search(r"^module\s+(\w+)", handle.read(), re.M).group(1)
    gold = " ".join(os.path.join(ROOT, name) for name in files)
    gate = " ".join(os.path.join(mutant_root, name) for name in files)
    config = f"""[gold]
read_slang --unroll-limit 100000 {gold} --top {top}
prep -top {top}
memory_map

[gate]
read_slang --unroll-limit 100000 {gate} --top {top}
prep -top {top}
memory_map

[strategy sat]
use sat
depth 10
"""
    with open(os.path.join(work, "equiv.eqy"), "w") as handle:
        handle.write(config)
    say(f"row {row_id}: eqy on {top}")
    result = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work, capture_output=True, text=True)
    with open(os.path.join(work, "eqy.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    say(f"row {row_id}: {'equivalent' if proved else 'not proved equivalent'} (log {work}/eqy.log)")
    return 0 if proved else 1


def relocate():
    """Move each row's line number along with the edits since the table was committed."""
    table_path = os.path.relpath(TABLE, ROOT)
    base = subprocess.run(["git", "log", "-1", "--format=%H", "--", table_path], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout.strip()
    committed = subprocess.run(["git", "show", f"{base}:{table_path}"], cwd=ROOT,
                               capture_output=True, text=True, check=True).stdout
    committed_lines = {row["id"]: row["line"]
                       for row in csv.DictReader(committed.splitlines(), delimiter="\t")}
    rows = read_table()
    for row in rows:
        current = os.path.join(ROOT, row["file"])
        number, lines = locate(current, row)
        if number is not None and number == int(row["line"]):
            continue
        if row["id"] not in committed_lines:
            say(f"row {row['id']}: drawn after the table's last commit, left at line {row['line']}")
            continue
        old = subprocess.run(["git", "show", f"{base}:{row['file']}"], cwd=ROOT,
                             capture_output=True, text=True, check=True).stdout.splitlines()
        # Map from the committed line, so that a second run before a commit
        # does not move a row again
        line = int(committed_lines[row["id"]]) - 1
        mapped = None
        matcher = difflib.SequenceMatcher(None, old, lines, autojunk=False)
        for tag, old_start, old_end, new_start, _ in matcher.get_opcodes():
            if tag == "equal" and old_start <= line < old_end:
                mapped = new_start + line - old_start + 1
        if mapped is None:
            say(f"row {row['id']}: line gone from {row['file']}")
            continue
        say(f"row {row['id']}: {row['file']} line {row['line']} is now {mapped}")
        row["line"] = str(mapped)
    write_table(rows)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit", choices=sorted(UNITS))
    draw_parser.add_argument("--test", required=True, action="append",
                             help="TEST or FILE_PREFIX=TEST: the unit test folder that must catch a row")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    equiv_parser = sub.add_parser("equiv")
    equiv_parser.add_argument("id")
    equiv_parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    sub.add_parser("relocate")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.unit, args.test)
        return 0
    if args.command == "equiv":
        return equiv(args.id, args.build)
    if args.command == "relocate":
        relocate()
        return 0
    return run(args.build)


if __name__ == "__main__":
    sys.exit(main())
