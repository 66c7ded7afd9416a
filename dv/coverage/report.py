#!/usr/bin/env python3
"""Merge the coverage files of the Verilator tests and check the line, branch and cover-point targets."""

import argparse
import json
import os
import re
import subprocess
import sys
from collections import defaultdict

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))
import run_tests  # noqa: E402

UNITS = ["feed_rx", "dedup", "exact", "sched", "build", "tcp_tx", "retx", "tcp_rx", "mac_tx", "host_if", "risk",
         "common", "top"]
TARGET = 90.0
COVER_SOURCES = ("rtl/", "dv/coverage/")
EXCLUSION = re.compile(r"^(\S+):(\d+)\s+\|\s(.*?)\s\|\s(.+)$")
FUNCTION_EXCLUSION = re.compile(r"^(\S+)\s+function\s+(\w+)\s+\|\s(.+)$")
COVER_EXCLUSION = re.compile(r"^cover\s+(\w+)\s+\|\s(.+)$")


class ReportError(Exception):
    pass


def unit_of(path):
    if path == "rtl/gsk_pkg.sv":
        return "common"
    parts = path.split("/")
    if len(parts) == 3 and parts[0] == "rtl" and parts[1] in UNITS:
        return parts[1]
    return None


def read_points(path):
    """Points of a Verilator coverage file, each a dict of its key fields and its count."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise ReportError(f"{path}:{number}: line not understood")
            fields = {}
            for part in match.group(1).split("\x01"):
                if part:
                    key, _, value = part.partition("\x02")
                    fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise ReportError(f"{path}:{number}: point without '{key}'")
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def covered_lines(point):
    # S holds the source lines of a block as "a-b,c"; a point without it stands for its own line
    spec = point.get("S", point["l"])
    lines = set()
    for item in spec.split(","):
        if "-" in item:
            first, last = item.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif item:
            lines.add(int(item))
    return lines


def is_branch(point):
    # if and else arms and ?: arms are branch points, case items are line points with comment "case"
    return point["t"] == "branch" or (point["t"] == "line" and point.get("o") == "case")


def function_lines(source, name):
    """Lines of a function from its header to its endfunction."""
    with open(source, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    header = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*\(")
    for index, text in enumerate(lines):
        if header.match(text):
            for end in range(index + 1, len(lines)):
                if lines[end].strip().startswith("endfunction"):
                    return range(index + 1, end + 2)
    return None


def read_exclusions(path):
    """FILE:LINE | source text | reason, FILE function NAME | reason, or cover NAME | reason."""
    exclusions = {}
    cover_exclusions = {}
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            where = f"{path}:{number}"
            cover = COVER_EXCLUSION.match(text)
            if cover:
                name, reason = cover.groups()
                if len(reason.strip()) < 20:
                    raise ReportError(f"{where}: exclusion without a reason")
                if name in cover_exclusions:
                    raise ReportError(f"{where}: cover point {name} is excluded twice")
                cover_exclusions[name] = (number, reason)
                continue
            function = FUNCTION_EXCLUSION.match(text)
            line = EXCLUSION.match(text)
            if function:
                source, name, reason = function.groups()
                try:
                    span = function_lines(source, name)
                except OSError:
                    raise ReportError(f"{where}: {source} not found") from None
                if span is None:
                    raise ReportError(f"{where}: no function {name} in {source}")
                keys = [(source, number_in) for number_in in span]
            elif line:
                source, line_number, code, reason = line.groups()
                try:
                    with open(source, encoding="utf-8") as handle_source:
                        actual = handle_source.read().splitlines()[int(line_number) - 1].strip()
                except (OSError, IndexError):
                    raise ReportError(f"{where}: {source}:{line_number} not found") from None
                if actual != code.strip():
                    raise ReportError(f"{where}: {source}:{line_number} now reads '{actual}'")
                keys = [(source, int(line_number))]
            else:
                raise ReportError(f"{where}: expected FILE:LINE | source text | reason,"
                                  " FILE function NAME | reason or cover NAME | reason")
            if len(reason.strip()) < 20:
                raise ReportError(f"{where}: exclusion without a reason")
            for key in keys:
                exclusions[key] = (number, reason)
    return exclusions, cover_exclusions


def check_data(tests, folder, cover_lists, known=frozenset()):
    """Every Verilator test must have a coverage file written from the current sources."""
    files = []
    problems = []
    for test in tests:
        data = os.path.join(folder, f"{test.name}.dat")
        manifest = os.path.join(folder, f"{test.name}.json")
        if not os.path.isfile(data) or not os.path.isfile(manifest):
            problems.append(f"{test.name}: no coverage data, run make test")
            continue
        with open(manifest, encoding="utf-8") as handle:
            record = json.load(handle)
        extra = [path for top, path in cover_lists if top == test.top]
        if record.get("digest") != run_tests.coverage_digest(test, extra):
            problems.append(f"{test.name}: coverage data older than its sources or settings, run make test")
            continue
        # a known failure still counts, since the runner records the result before it applies the list
        if record.get("result") != "PASS" and not (record.get("result") == "FAIL" and test.name in known):
            problems.append(f"{test.name}: its last run ended {record.get('result')}")
            continue
        files.append(data)
    return files, problems


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="doc/known_issues.rst")
    parser.add_argument("--data", default="build/coverage")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-bind", action="append", default=[], metavar="TOP=LIST")
    parser.add_argument("--rst", default=None, help="also write the unit table here in reStructuredText")
    options = parser.parse_args()

    try:
        listed = [test for test in run_tests.parse_list(options.list, 300.0)
                  if test.kind in run_tests.VERILATOR_KINDS]
        tests = [test for test in listed if test.coverage]
        for test in listed:
            if not test.coverage:
                print(f"note: {test.name} is built without coverage (coverage=off in {options.list})")
        cover_lists = [tuple(item.split("=", 1)) for item in options.cover_bind]
        known = run_tests.read_known_failures(options.known)
        files, problems = check_data(tests, options.data, cover_lists, known)
        if problems:
            for problem in problems:
                print(f"error: {problem}")
            raise ReportError(f"{len(problems)} of {len(tests)} tests have no usable coverage data")
        if not files:
            raise ReportError("no Verilator test in the list")
        exclusions, cover_exclusions = read_exclusions(options.exclusions)

        merged = os.path.join(options.data, "merged.dat")
        merge = subprocess.run(["verilator_coverage", "--write", merged] + files,
                               capture_output=True, text=True)
        if merge.returncode != 0 or not os.path.isfile(merged):
            raise ReportError("verilator_coverage could not merge the data: "
                              + (merge.stderr.strip() or f"exit {merge.returncode}"))
        points = read_points(merged)
    except (OSError, ReportError, run_tests.ListError, ValueError) as error:
        print(f"error: {error}")
        return 1

    # lines and branches of the design, summed over instances
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    covers = defaultdict(int)
    cover_where = {}
    used_exclusions = set()
    for point in points:
        source = point["f"]
        if point["t"] == "user":
            if source.startswith(COVER_SOURCES):
                name = point.get("o") or f"{source}:{point['l']}"
                covers[name] += point["count"]
                cover_where[name] = f"{source}:{point['l']}"
            continue
        if unit_of(source) is None or point["t"] not in ("line", "branch"):
            continue
        lines = covered_lines(point)
        excluded = {line for line in lines if (source, line) in exclusions}
        used_exclusions.update((source, line) for line in excluded)
        if is_branch(point) and int(point["l"]) not in excluded:
            branch_hits[(source, point["l"], point.get("n", ""), point.get("o", ""))] += point["count"]
        for line in lines - excluded:
            line_hits[(source, line)] += point["count"]

    entries = {entry for entry, _ in exclusions.values()}
    used_entries = {exclusions[key][0] for key in used_exclusions}
    unused = sorted(entries - used_entries)
    if unused:
        for entry in unused:
            print(f"error: exclusion on line {entry} of {options.exclusions} matches no coverage point")
        return 1

    figures = {unit: [0, 0, 0, 0] for unit in UNITS}
    for (source, _), count in line_hits.items():
        figures[unit_of(source)][0] += count > 0
        figures[unit_of(source)][1] += 1
    for key, count in branch_hits.items():
        figures[unit_of(key[0])][2] += count > 0
        figures[unit_of(key[0])][3] += 1
    total = [sum(values[index] for values in figures.values()) for index in range(4)]

    rows = []
    failed = []
    for unit in UNITS + ["design"]:
        values = total if unit == "design" else figures[unit]
        line = percent(values[0], values[1])
        branch = percent(values[2], values[3])
        name = f"coverage-{unit}"
        met = values[1] > 0 and values[3] > 0 and line >= TARGET and branch >= TARGET
        if met:
            verdict = "XPASS" if name in known else "PASS"
        else:
            verdict = "XFAIL" if name in known else "FAIL"
            if verdict == "FAIL":
                failed.append(name)
        rows.append((unit, values, line, branch, verdict))

    missing = sorted(set(cover_exclusions) - set(covers))
    if missing:
        for name in missing:
            print(f"error: exclusion on line {cover_exclusions[name][0]} of {options.exclusions}"
                  f" names {name}, which is no cover point")
        return 1

    # an excluded point that is hit shows that the reason for its exclusion is wrong
    cover_rows = []
    for name in sorted(covers):
        hit = covers[name] > 0
        if name in cover_exclusions:
            verdict = "FAIL" if hit else "EXCL"
            if hit:
                failed.append(name)
                print(f"error: {name} is hit although line {cover_exclusions[name][0]} of"
                      f" {options.exclusions} excludes it as unreachable")
        elif hit:
            verdict = "XPASS" if name in known else "PASS"
        else:
            verdict = "XFAIL" if name in known else "FAIL"
            if verdict == "FAIL":
                failed.append(name)
        cover_rows.append((name, covers[name], cover_where[name], verdict))

    stray = sorted(name for name in known if (name.startswith("coverage-") and name[9:] not in UNITS + ["design"])
                   or (name.startswith("cp_") and (name not in covers or name in cover_exclusions)))
    if stray:
        print(f"error: {options.known} names unknown coverage items: {' '.join(stray)}")
        return 1

    print(f"merged {len(files)} coverage files into {merged}, {len(entries)} exclusions covering"
          f" {len(used_exclusions)} lines, {len(cover_exclusions)} cover points excluded")
    print()
    print(f"{'unit':<8}  {'lines':>13}  {'line %':>6}  {'branches':>11}  {'branch %':>8}  result")
    for unit, values, line, branch, verdict in rows:
        print(f"{unit:<8}  {values[0]:>6}/{values[1]:<6}  {line:6.1f}  {values[2]:>5}/{values[3]:<5}  "
              f"{branch:8.1f}  {verdict}")
    print()
    print(f"{'cover point':<40}  {'hits':>8}  {'result':<6}  where")
    for name, count, where, verdict in cover_rows:
        print(f"{name:<40}  {count:>8}  {verdict:<6}  {where}")
    print()
    if not cover_rows:
        print("error: the merged data holds no cover point")
        failed.append("cover points")

    if options.rst:
        with open(options.rst, "w", encoding="utf-8") as handle:
            handle.write(".. list-table::\n   :header-rows: 1\n\n")
            handle.write("   * - Unit\n     - Lines\n     - Line %\n     - Branches\n     - Branch %\n")
            for unit, values, line, branch, verdict in rows:
                handle.write(f"   * - {unit}\n     - {values[0]:,} of {values[1]:,}\n     - {line:.1f}\n"
                             f"     - {values[2]:,} of {values[3]:,}\n     - {branch:.1f}\n")

    planned = [row for row in cover_rows if row[0] not in cover_exclusions]
    hits = sum(1 for row in planned if row[1] > 0)
    print(f"{hits} of {len(planned)} cover points hit, {len(cover_exclusions)} excluded,"
          f" target {TARGET:g} % of lines and branches")
    if failed:
        print("coverage failed: " + " ".join(failed))
        return 1
    print("coverage passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
