#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NUMBER = r"-?[0-9.]+(?:e[-+]?[0-9]+)?"
SLACK_LINE = re.compile(rf"slack (setup|hold) (WC|BC) ({NUMBER})$")
PATH_LINE = re.compile(rf"path (setup|hold) (WC|BC) ({NUMBER}) (\S+) (\S+)$")
UNROUTED_LINE = re.compile(r"unrouted (\d+)$")
XOR_TYPES_LINE = re.compile(r"xor types (\d+)$")
THROUGH_LINE = re.compile(rf"through (\S+) (A|B) cells (\d+) (setup|hold) (WC|BC) ({NUMBER}|none)$")
DEF_PIN = re.compile(r"^\s*- (\S+) \+ NET \S+.*?\+ DIRECTION (INPUT|OUTPUT|INOUT)(.*)$")
SDC_DELAY = re.compile(r"^set_(input|output)_delay \S+ -clock \[get_clocks \{[^}]*\}\] (?:(-min|-max) )?"
                       r"(?:-add_delay )?(?:-reference_pin \[get_pins \{([^}]*)\}\] )?"
                       r"\[get_ports \{([^}]*)\}\]$")
SDC_CLOCK = re.compile(r"^create_clock .*\[get_ports \{([^}]*)\}\]$")
SHOWN_PATHS = 10

UNIT_NAMES = {
    "feed_rx": "feed receive (feed A)",
    "dedup": "dedup front",
    "exact": "exact table",
    "sched": "trigger scheduler",
    "build": "order builder",
    "tcp_tx": "TCP transmit",
    "tcp_rx": "TCP receive",
    "retx": "retransmit manager",
    "mac_tx": "MAC transmit (port 0)",
    "host_if": "host interface",
    "risk": "risk check",
}


class Failure(Exception):
    pass


def read_cells(summary):
    if not summary.is_file():
        raise Failure(f"synthesis summary {summary} not found")
    for line in summary.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "cells" and words[1].isdigit():
            return int(words[1])
    raise Failure(f"no cell count in {summary}")


def read_signoff(report):
    if not report.is_file():
        raise Failure(f"timing report {report} not found")
    slacks = {}
    paths = []
    unrouted = None
    xor_types = None
    through = []
    for number, line in enumerate(report.read_text().splitlines(), 1):
        if match := SLACK_LINE.match(line):
            slacks[match[1], match[2]] = float(match[3])
        elif match := PATH_LINE.match(line):
            paths.append((float(match[3]), match[1], match[2], match[4], match[5]))
        elif match := UNROUTED_LINE.match(line):
            unrouted = int(match[1])
        elif match := XOR_TYPES_LINE.match(line):
            xor_types = int(match[1])
        elif match := THROUGH_LINE.match(line):
            through.append((match[1], match[2], match[4], match[5], match[6]))
        else:
            raise Failure(f"{report}:{number}: unparsed line: {line.strip()[:80]}")
    for check in CHECKS:
        for corner in CORNERS:
            if (check, corner) not in slacks:
                raise Failure(f"no {check} slack at {corner} in {report}")
    if unrouted is None:
        raise Failure(f"no count of unrouted nets in {report}")
    if xor_types is None:
        raise Failure(f"no paths through the XOR cells in {report}")
    if len(through) != xor_types * 2 * len(CORNERS) * len(CHECKS):
        raise Failure(f"{len(through)} XOR pin lines for {xor_types} cell types in {report}")
    untimed = [f"{master}/{pin} {check} {corner}"
               for master, pin, check, corner, slack in through if slack == "none"]
    return slacks, sorted(paths), unrouted, untimed


# the router writes one block per violation: a heading, then indented details
def read_drc(report):
    if not report.is_file():
        raise Failure(f"router DRC report {report} not found")
    count = 0
    for number, line in enumerate(report.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise Failure(f"{report}:{number}: unparsed line: {line.strip()[:80]}")
    return count


def read_pins(design):
    if not design.is_file():
        raise Failure(f"{design} not found")
    pins = {}
    inside = False
    for line in design.read_text().splitlines():
        if line.startswith("PINS "):
            inside = True
        elif line.startswith("END PINS"):
            break
        elif inside and (match := DEF_PIN.match(line)):
            if "USE POWER" in match[3] or "USE GROUND" in match[3]:
                continue
            pins[match[1].replace("\\", "")] = match[2]
    if not pins:
        raise Failure(f"no signal pins in {design}")
    return pins


# every data port needs its own minimum and maximum delay, counted from the
# reference pin of the unit's clock
def unbounded_ports(design, constraints):
    if not constraints.is_file():
        raise Failure(f"{constraints} not found")
    clocks = set()
    bounds = {}
    for line in constraints.read_text().splitlines():
        if match := SDC_CLOCK.match(line):
            clocks.update(match[1].split())
        elif match := SDC_DELAY.match(line):
            if not match[3]:
                continue
            kinds = {match[2]} if match[2] else {"-min", "-max"}
            for port in match[4].split():
                bounds.setdefault((match[1], port), set()).update(kinds)
    missing = []
    for pin, direction in sorted(read_pins(design).items()):
        if pin in clocks:
            continue
        kind = "input" if direction == "INPUT" else "output"
        if bounds.get((kind, pin), set()) != {"-min", "-max"}:
            missing.append(pin)
    return missing


# the flow's step that failed, and the router's count if it got that far
def stopped_at(work, reports):
    text = ""
    steps = re.findall(r"\[\S*Makefile:\d+: do-(\S+)\] Error", (work / "flow.log").read_text(errors="replace"))
    if steps:
        text += f" in step {steps[0]}"
    try:
        drc = read_drc(reports / "5_route_drc.rpt")
        text += f", {drc} router DRC violations"
        return text, drc
    except Failure:
        return text, None


def check_unit(args):
    unit, work = args.unit, Path(args.work)
    results = work / "results" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"
    record = {"unit": unit, "size": args.size, "seconds": args.seconds, "cells": None,
              "slack": {}, "drc": None, "unrouted": None, "result": "fail", "reason": ""}

    try:
        record["cells"] = read_cells(Path(args.summary))
        status = work / "flow.status"
        if not status.is_file():
            raise Failure(f"layout did not run, {status} not found")
        code = status.read_text().strip()
        if code != "0":
            reason = " (time limit)" if code == "124" else ""
            text, record["drc"] = stopped_at(work, reports)
            raise Failure(f"layout stopped with exit {code}{reason}{text}, see {work / 'flow.log'}")
        for name in ("6_final.v", "6_final.def", "6_final.gds", "6_final.sdc"):
            if not (results / name).is_file():
                raise Failure(f"{results / name} not found")
        record["drc"] = read_drc(reports / "5_route_drc.rpt")
        slacks, paths, unrouted, untimed = read_signoff(reports / "6_signoff.rpt")
        record["slack"] = {f"{check} {corner}": slacks[check, corner]
                           for corner in CORNERS for check in CHECKS}
        record["unrouted"] = unrouted
        unbounded = unbounded_ports(results / "6_final.def", results / "6_final.sdc")
    except (Failure, OSError) as error:
        record["reason"] = str(error)
        (work / "result.json").write_text(json.dumps(record, indent=1) + "\n")
        print(f"FAIL {unit}: {error}")
        return 1

    figures = " ".join(f"{check}_{corner.lower()} {slacks[check, corner]:+.1f}"
                       for corner in CORNERS for check in CHECKS)
    problems = []
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if record["drc"]:
        problems.append(f"{record['drc']} DRC violations")
    if untimed:
        problems.append(f"no timed path through {len(untimed)} XOR cell pins ({', '.join(untimed[:4])})")
    if unbounded:
        problems.append(f"{len(unbounded)} ports without a minimum and a maximum delay from the reference pin "
                        f"({' '.join(unbounded[:5])})")
    problems += [f"negative {check} slack at {corner}"
                 for corner in CORNERS for check in CHECKS if slacks[check, corner] < 0]

    line = (f"{unit} size {args.size} cells {record['cells']} {figures} drc {record['drc']} "
            f"unrouted {unrouted} minutes {args.seconds / 60:.0f}")
    record["result"] = "fail" if problems else "pass"
    record["reason"] = ", ".join(problems)
    (work / "result.json").write_text(json.dumps(record, indent=1) + "\n")
    if problems:
        print(f"FAIL {line}: {record['reason']}")
        for slack, check, corner, start, end in paths[:SHOWN_PATHS]:
            print(f"  {check} {corner} {slack:+.1f} from {start} to {end}")
        return 1
    print(f"PASS {line}")
    return 0


def read_equivalence(work):
    status, log = work / "equiv.status", work / "equiv.log"
    netlist = work / "results" / "asap7" / work.name / "base" / "6_final.v"
    if not status.is_file():
        return "not run"
    if netlist.is_file() and netlist.stat().st_mtime > status.stat().st_mtime:
        return "stale"
    code = status.read_text().strip()
    if code == "0":
        return "proved"
    if code == "1":
        return "not equivalent"
    if code == "2":
        return "undecided"
    return f"no result ({code})"


def rst_table(header, rows):
    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(f"{cell:<{width}}" for cell, width in zip(header, widths)).rstrip(), rule]
    lines += ["  ".join(f"{cell:<{width}}" for cell, width in zip(row, widths)).rstrip() for row in rows]
    return "\n".join(lines + [rule])


def summarize(args):
    root = Path(args.root)
    header = ["Unit", "Size", "Cells", "Setup WC", "Hold WC", "Setup BC", "Hold BC", "DRC",
              "Equivalence", "Result", "Minutes"]
    rows = []
    verdicts = []
    for unit in args.units:
        work = root / unit
        try:
            record = json.loads((work / "result.json").read_text())
        except (OSError, ValueError):
            record = {"size": "", "cells": None, "slack": {}, "drc": None, "seconds": None,
                      "result": "fail", "reason": "no layout result"}
        equivalence = read_equivalence(work)
        timed = bool(record["slack"])
        slack = [f"{record['slack'][f'{check} {corner}']:+.1f}" if timed else "not timed"
                 for corner in CORNERS for check in CHECKS]
        sized = record["size"] == args.size
        passed = record["result"] == "pass" and equivalence == "proved" and sized
        rows.append([UNIT_NAMES.get(unit, unit), record["size"] or "",
                     f"{record['cells']:,}" if record["cells"] is not None else "",
                     *slack, "" if record["drc"] is None else f"{record['drc']:,}", equivalence,
                     "pass" if passed else "fail",
                     "" if record["seconds"] is None else f"{record['seconds'] / 60:.0f}"])
        reasons = [record["reason"]] if record["result"] != "pass" else []
        if equivalence != "proved":
            reasons.append(f"equivalence {equivalence}")
        if record["size"] and not sized:
            reasons.append(f"laid out at size {record['size']}, not {args.size}")
        verdicts.append(f"PASS {unit}" if passed else f"FAIL {unit}: {'; '.join(reasons)}")

    print(rst_table(header, rows))
    print()
    print("\n".join(verdicts))
    return 0 if all(verdict.startswith("PASS") for verdict in verdicts) else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    unit = commands.add_parser("unit")
    unit.add_argument("unit")
    unit.add_argument("work")
    unit.add_argument("summary")
    unit.add_argument("--size", required=True)
    unit.add_argument("--seconds", type=int, required=True)
    table = commands.add_parser("table")
    table.add_argument("root")
    table.add_argument("units", nargs="+")
    table.add_argument("--size", required=True, choices=("whole", "reduced"))
    args = parser.parse_args()
    return check_unit(args) if args.command == "unit" else summarize(args)


if __name__ == "__main__":
    sys.exit(main())
