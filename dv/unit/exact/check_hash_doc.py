#!/usr/bin/env python3
"""Compares the hash rows listed in the specification with gsk_hash_pkg."""

import re
import sys

SPEC = "doc/interface.rst"
PACKAGE = "rtl/common/gsk_hash_pkg.sv"
TABLES = {
    "Bloom hash rows": ["BLOOM_H3_0", "BLOOM_H3_1", "BLOOM_H3_2", "BLOOM_H3_3"],
    "Exact-table hash rows": ["EXACT_H3_0", "EXACT_H3_1"],
}


def spec_rows(text, title):
    start = text.find(f".. list-table:: {title}")
    if start < 0:
        sys.exit(f"error: table '{title}' not found in {SPEC}")
    body = text[start:].split("\n\n", 2)[1]
    rows = []
    for line in body.splitlines():
        line = line.strip()
        if line.startswith("* - ") and line[4:].isdigit():
            rows.append([int(line[4:])])
        elif line.startswith("- ``") and rows:
            rows[-1].append(int(line.strip("-` "), 16))
    return rows


def package_rows(text, name):
    match = re.search(rf"localparam logic \[(\d+):0\]\[63:0\] {name} = \{{(.*?)\}};", text, re.S)
    if not match:
        sys.exit(f"error: {name} not found in {PACKAGE}")
    values = [int(word, 16) for word in re.findall(r"64'h([0-9a-f]+)", match.group(2))]
    if len(values) != int(match.group(1)) + 1:
        sys.exit(f"error: {name} has {len(values)} rows")
    return list(reversed(values))


def main():
    spec = open(SPEC, encoding="utf-8").read()
    package = open(PACKAGE, encoding="utf-8").read()
    checked = 0
    for title, names in TABLES.items():
        rows = spec_rows(spec, title)
        matrices = [package_rows(package, name) for name in names]
        if len(rows) != len(matrices[0]):
            sys.exit(f"error: '{title}' lists {len(rows)} rows, {names[0]} has {len(matrices[0])}")
        for index, row in enumerate(rows):
            if row[0] != index or len(row) != len(names) + 1:
                sys.exit(f"error: '{title}' row {index} is malformed")
            for column, name in enumerate(names):
                if row[column + 1] != matrices[column][index]:
                    sys.exit(f"error: '{title}' row {index} differs from {name}")
                checked += 1
    print(f"{checked} hash rows match")
    print("PASS")


if __name__ == "__main__":
    main()
