#!/usr/bin/env python3
"""Planted faults: draw lines of unit RTL into the table, then run each row on a copy.

draw   picks lines with shuf and appends rows to the table, half control, half data
run    copies the tree, applies a row's fault there and runs the row's test, and the proof of a row
       marked equivalent
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))
sys.path.insert(0, HERE)
import run_tests  # noqa: E402
import miter  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "before", "after", "test",
           "status"]
PROOFS = "dv/mutants/proofs.tsv"
PROOF_COLUMNS = ["id", "top", "free", "engine", "depth"]
MAX_WAIVED = 2
NOTE = "# deliberate test bugs: each row is one planted fault, applied to a copy of the tree only\n"

# fixed operator list, the first that fits a line is used
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-ge", r"(?<=\s)<(?=\s)", ">="),
    ("gt-to-le", r"(?<=\s)>(?=\s)", "<="),
    ("le-to-gt", r"(?<=[\s)])<=(?=\s)", ">"),
    ("ge-to-lt", r"(?<=\s)>=(?=\s)", "<"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
]

DATA_OPERATORS = {"plus-to-minus", "minus-to-plus", "drop-invert", "bitand-to-bitor", "bitor-to-bitand"}
SKIPPED_STARTS = ("input", "output", "parameter", "localparam", "import", "typedef", "logic", "wire",
                  "reg", "bit", "int", "integer", "genvar", "module", "function", "package", "`")
CONDITION = re.compile(r"\b(if|case|casez|while|for)\s*\(")
TARGET = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_]\w*)[\w.\[\]: +\-']*?\s*(?:<=|=)(?!=)")
CONTROL_WORDS = {
    "valid", "ready", "state", "busy", "done", "pend", "pending", "grant", "req", "ack", "en", "we",
    "full", "empty", "count", "cnt", "ptr", "head", "tail", "credit", "start", "stall", "hold", "drop",
    "abort", "err", "error", "take", "fire", "go", "last", "first", "sel", "idle", "hit", "miss",
    "flag", "ok", "good", "bad", "kill", "commit", "clear", "flush", "match", "due", "stop",
}
ASSERTION = re.compile(r"\b(assert|assume|cover|property|sequence)\b|\$(error|fatal|display|info|warning)")


def classify(code):
    """Decisions, single-bit flags and named control state are control, vector arithmetic is data."""
    if CONDITION.search(code):
        return "control"
    target = TARGET.match(code)
    if target and set(target.group(1).lower().split("_")) & CONTROL_WORDS:
        return "control"
    fault = first_fault(code)
    return "data" if fault and fault[0] in DATA_OPERATORS else "control"


def first_fault(code):
    # look right of an assignment only, so that a nonblocking <= is never taken for a compare
    target = TARGET.match(code)
    start = target.end() if target else 0
    for name, pattern, replacement in OPERATORS:
        match = re.compile(pattern).search(code, start)
        if match:
            return name, code[: match.start()] + replacement + code[match.end():]
    return None


def code_near(lines, index, direction):
    """The nearest line above or below that holds code, which tells apart rows whose text occurs more than once."""
    number = index + direction
    while 0 <= number < len(lines):
        if lines[number].split("//")[0].strip():
            return lines[number].strip()
        number += direction
    return ""


def locate(lines, row):
    """Index of the row's line in the current file, or None when its text is gone or cannot be told apart."""
    places = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if len(places) > 1:
        places = [number for number in places
                  if code_near(lines, number, -1) == row["before"] and code_near(lines, number, 1) == row["after"]]
    if not places:
        return None

    def distance(number):
        return abs(number + 1 - int(row["line"]))

    nearest = min(places, key=distance)
    if sum(distance(number) == distance(nearest) for number in places) > 1:
        return None
    return nearest


def read_lines(root, rel):
    with open(os.path.join(root, rel)) as handle:
        return handle.read().split("\n")


def unit_folders(root):
    rtl = os.path.join(root, "rtl")
    return sorted(name for name in os.listdir(rtl)
                  if os.path.isdir(os.path.join(rtl, name)) and name not in ("common", "top"))


def candidate_lines(root, unit):
    rows = []
    folder = os.path.join("rtl", unit)
    for name in sorted(os.listdir(os.path.join(root, folder))):
        if not name.endswith(".sv"):
            continue
        rel = os.path.join(folder, name)
        guard_depth = 0
        in_comment = False
        with open(os.path.join(root, rel)) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0]
                if in_comment or "/*" in code:
                    in_comment = "*/" not in code
                    continue
                directive = code.strip()
                # the check block holds its own `ifdef, so nesting is counted
                if guard_depth:
                    if directive.startswith(("`ifdef", "`ifndef")):
                        guard_depth += 1
                    elif directive.startswith("`endif"):
                        guard_depth -= 1
                    continue
                if directive.startswith("`ifndef SYNTHESIS"):
                    guard_depth = 1
                    continue
                if not directive or directive.startswith(SKIPPED_STARTS) or ASSERTION.search(code):
                    continue
                if first_fault(code):
                    rows.append((rel, number, classify(code)))
    return rows


def shuf(lines, seed):
    if not lines:
        return []
    result = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes gsk-mutants-{seed})"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def spread(order, count):
    """Take the shuffled lines unit by unit, so that every unit gets a turn before any gets a second."""
    rank = {}
    ranked = []
    for position, line in enumerate(order):
        unit = line.split("\t")[0]
        rank[unit] = rank.get(unit, -1) + 1
        ranked.append((rank[unit], position, line))
    return [line for _, _, line in sorted(ranked)[:count]]


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


def write_table(path, rows):
    with open(path, "w") as handle:
        handle.write(NOTE)
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def changed_lines(root, rel, revision):
    """Line numbers of the file that were added or changed since the revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", rel], cwd=root, capture_output=True, text=True,
                          check=True)
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff.stdout, re.M):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        lines.update(range(first, first + count))
    return lines


def draw(args):
    root = os.path.abspath(args.root)
    table = os.path.join(root, TABLE)
    rows = read_table(table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    changed = {}
    pools = {"control": [], "data": []}
    for unit in args.units or unit_folders(root):
        for rel, number, kind in candidate_lines(root, unit):
            if args.since and rel not in changed:
                changed[rel] = changed_lines(root, rel, args.since)
            if args.since and number not in changed[rel]:
                continue
            if (rel, number) not in taken:
                pools[kind].append(f"{unit}\t{rel}\t{number}")
    half = args.count // 2
    picks = spread(shuf(sorted(pools["control"]), args.seed), half)
    picks += spread(shuf(sorted(pools["data"]), args.seed), args.count - half)
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for pick in picks:
        unit, rel, number = pick.split("\t")
        lines = read_lines(root, rel)
        text = lines[int(number) - 1]
        code, separator, comment = text.partition("//")
        operator, new_code = first_fault(code)
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "file": rel, "line": number, "class": classify(code),
            "operator": operator, "old": text.strip(), "new": (new_code + separator + comment).strip(),
            "before": code_near(lines, int(number) - 1, -1), "after": code_near(lines, int(number) - 1, 1),
            "test": args.tests.get(unit, f"{unit}_unit"), "status": "drawn",
        })
        next_id += 1
    write_table(table, rows)
    print(f"{len(picks)} rows added to {TABLE}")
    return 0


def unit_top(root, unit):
    with open(os.path.join(root, "rtl", f"{unit}.f")) as handle:
        last = [line.strip() for line in handle if line.strip().endswith(".sv")][-1]
    with open(os.path.join(root, last)) as handle:
        return re.search(r"^module\s+(\w+)", handle.read(), re.M).group(1)


def settled(status):
    return re.match(r"(equivalent|waived):\s*\S", status or "") is not None


def equivalent(status):
    return status.startswith("equivalent")


def waived_row(status):
    return status.startswith("waived")


class Slots:
    """Hands each running row its own share of the cores, so the simulator does not oversubscribe."""

    def __init__(self, jobs):
        cores = sorted(os.sched_getaffinity(0))
        share = max(1, len(cores) // jobs)
        self.free = [cores[i * share:(i + 1) * share] or cores for i in range(jobs)]
        self.lock = threading.Lock()

    def take(self):
        with self.lock:
            return self.free.pop()

    def give(self, slot):
        with self.lock:
            self.free.append(slot)


def step(command, cwd, cores, limit):
    try:
        return subprocess.run(command, cwd=cwd, capture_output=True, text=True, timeout=limit,
                              preexec_fn=lambda: os.sched_setaffinity(0, cores))
    except subprocess.TimeoutExpired:
        return None


def make_copy(root, row):
    work = os.path.join(root, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    skipped = shutil.ignore_patterns(".git", "obj_dir", "__pycache__", "*.pcap")
    shutil.copytree(root, work, ignore=lambda folder, names: skipped(folder, names)
                    | ({"build"} if os.path.samefile(folder, root) else set()))
    lines = read_lines(work, row["file"])
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(os.path.join(work, row["file"]), "w") as handle:
        handle.write("\n".join(lines))
    return work


def run_test(work, row, test, cores, limit):
    log = open(os.path.join(work, "mutant.log"), "w")
    unit_list = ["rtl/gsk_pkg.sv", "-f", "rtl/common.f", "-f", f"rtl/{row['unit']}.f"]
    parse = step(["slang", "-q", "--top", unit_top(work, row["unit"])] + unit_list, work, cores, limit)
    if parse is None or parse.returncode != 0:
        log.write(parse.stdout + parse.stderr if parse else "parse timed out\n")
        return "no-build"
    # elaboration only, because a full C++ build per row would cost minutes and adds no check
    verilator = ["verilator", "--lint-only", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                 "--top-module", test.top] + run_tests.source_arguments(test)
    build = step(verilator, work, cores, limit)
    if build is None or build.returncode != 0:
        log.write(build.stdout + build.stderr if build else "elaboration timed out\n")
        return "no-build"
    runner = [sys.executable, "dv/scripts/run_tests.py", "--build", "build/tests", "--known", "/dev/null",
              "-j", "1", row["test"]]
    result = step(runner, work, cores, limit)
    if result is None:
        return "timeout"
    log.write(result.stdout + result.stderr)
    summary = re.search(rf"^{re.escape(row['test'])}\s+\S+\s+(\w+)\s+\S+\s+\S+\s*(.*)$", result.stdout, re.M)
    if not summary:
        return "no-run"
    status, note = summary.groups()
    if status == "PASS":
        return "survived"
    if status == "ERROR":
        return "no-run"
    if note.startswith("timeout after"):
        return "timeout"
    if note == "build failed":
        return "no-build"
    # every other failure counts, the testbench watchdog included
    return "killed"


def run_row(root, row, tests, proofs, slots, options):
    """Returns the test verdict, the proof verdict or None, and whether the row passes."""
    work = make_copy(root, row)
    if work is None:
        return "line-gone", None, False
    test = tests.get(row["test"])
    if test is None:
        return "no-test", None, False

    cores = slots.take()
    try:
        verdict = "not run" if options.proof_only else run_test(work, row, test, cores, options.limit)
        if not equivalent(row["status"]):
            kept = verdict in ("survived", "timeout") and waived_row(row["status"]) and settled(row["status"])
            return verdict, None, verdict == "killed" or kept
        if verdict not in ("survived", "timeout", "not run"):
            return verdict, None, False
        proof = miter.prove(root, work, row, proofs[row["id"]], cores, options.proof_limit)
        return verdict, proof, proof == "PASS"
    finally:
        slots.give(cores)


def read_proofs(root):
    path = os.path.join(root, PROOFS)
    with open(path) as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    return {row["id"]: row for row in rows}


def check_table(root, rows, proofs):
    """Rules that hold for the whole table, whatever rows are selected."""
    problems = []
    waived = [row["id"] for row in rows if waived_row(row["status"])]
    if len(waived) > MAX_WAIVED:
        problems.append(f"{len(waived)} rows waived ({', '.join(waived)}), at most {MAX_WAIVED} allowed")
    for row in rows:
        status = row["status"]
        if status.startswith(("equivalent", "waived")) and not settled(status):
            problems.append(f"{row['id']}: status without a reason: {status}")
        if equivalent(status) and row["id"] not in proofs:
            problems.append(f"{row['id']}: marked equivalent, but {PROOFS} holds no proof for it")
        path = os.path.join(root, row["file"])
        if not os.path.isfile(path):
            problems.append(f"{row['id']}: {row['file']} not found")
        elif locate(read_lines(root, row["file"]), row) is None:
            problems.append(f"{row['id']}: line not found in {row['file']}, or its copies not told apart: {row['old']}")
    ids = {row["id"]: row for row in rows}
    for name, proof in proofs.items():
        if name not in ids or not equivalent(ids[name]["status"]):
            problems.append(f"{name}: proof in {PROOFS} for a row not marked equivalent")
        elif [column for column in PROOF_COLUMNS if not proof.get(column)]:
            problems.append(f"{name}: proof row in {PROOFS} has an empty column")
    return problems


def run(args):
    root = os.path.abspath(args.root)
    table = os.path.join(root, TABLE)
    rows = read_table(table)
    proofs = read_proofs(root)
    problems = check_table(root, rows, proofs)
    for problem in problems:
        print(f"error: {problem}", file=sys.stderr)
    if problems:
        return 1
    selected = [row for row in rows if (not args.ids or row["id"] in args.ids)
                and (not args.units or row["unit"] in args.units)]
    if args.proof_only:
        selected = [row for row in selected if equivalent(row["status"])]
    if not selected:
        print("error: no row selected", file=sys.stderr)
        return 2

    # a waived row is not run again, its reason stands in the table
    for row in [row for row in selected if waived_row(row["status"]) and not args.ids]:
        print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{row['test']}\twaived, not run")
    waived = sum(1 for row in selected if waived_row(row["status"]) and not args.ids)
    selected = [row for row in selected if args.ids or not waived_row(row["status"])]
    tests = {test.name: test for test in run_tests.parse_list(os.path.join(root, "dv/tests.list"), 300.0)}
    jobs = max(1, min(args.jobs, len(selected)))
    slots = Slots(jobs)
    verdicts = {}
    passed = waived
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        start = time.monotonic()
        futures = {pool.submit(run_row, root, row, tests, proofs, slots, args): row for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, proof, good = future.result()
            verdicts[row["id"]] = verdict
            passed += good
            failed += not good
            shown = verdict if proof is None else f"{verdict}, proof {proof}"
            print(f"{row['id']}\t{row['unit']}\t{row['file']}:{row['line']}\t{row['test']}\t{shown}"
                  f"\t{time.monotonic() - start:.0f} s", flush=True)
    if args.record:
        for row in rows:
            verdict = verdicts.get(row["id"])
            if verdict and verdict != "not run" and not (verdict in ("survived", "timeout") and settled(row["status"])):
                row["status"] = verdict
            lines = read_lines(root, row["file"])
            index = locate(lines, row)
            if index is not None:
                row["line"] = str(index + 1)
                row["before"] = code_near(lines, index, -1)
                row["after"] = code_near(lines, index, 1)
        write_table(table, rows)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--root", default=os.path.join(HERE, "..", ".."))
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--unit", dest="units", action="append")
    draw_parser.add_argument("--test", dest="test_pairs", action="append", default=[], help="unit=test")
    draw_parser.add_argument("--since", metavar="REV", help="draw only lines added or changed since this git revision")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    run_parser.add_argument("--limit", type=float, default=1800.0, help="wall-clock seconds per step")
    run_parser.add_argument("--proof-limit", type=float, default=900.0, help="wall-clock seconds per proof")
    run_parser.add_argument("--proof-only", action="store_true", help="run only the proofs of equivalent rows")
    run_parser.add_argument("--record", action="store_true",
                            help="write each verdict into the status column and each line number found")
    run_parser.add_argument("--unit", dest="units", action="append")
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        args.tests = dict(pair.split("=", 1) for pair in args.test_pairs)
        return draw(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
