#!/usr/bin/env python3
"""Cells per submodule by kind from a hierarchical Yosys synth_stat.txt."""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

MODULE_LINE = re.compile(r"^=== (.+) ===$")
CELL_LINE = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")
KINDS = (
    ("flops", re.compile(r"^sg13g2_(s?dfr|dfrbp|sdf|dll|dlh)")),
    ("muxes", re.compile(r"^sg13g2_mux")),
    ("xor", re.compile(r"^sg13g2_x(n)?or")),
    ("buffers", re.compile(r"^sg13g2_(buf|inv|dlygate)")),
    ("macros", re.compile(r"^RM_IHPSG13_")),
)
SKIPPED = re.compile(r"^(wires|wire|public|ports|port|memories|memory|processes)$")


def parse(path):
    modules = {}
    current = None
    for line in path.read_text().splitlines():
        match = MODULE_LINE.match(line)
        if match:
            current = None if match.group(1) == "design hierarchy" else match.group(1)
            if current is not None:
                modules[current] = Counter()
            continue
        if current is None:
            continue
        match = CELL_LINE.match(line)
        if not match:
            continue
        count, _, name = match.groups()
        if name in ("cells", "submodules") or SKIPPED.match(name):
            continue
        modules[current][name.lstrip("\\")] += int(count)
    if not modules:
        raise SystemExit(f"synth_breakdown: no module statistics in {path}")
    return modules


def flatten(name, modules, memo):
    if name in memo:
        return memo[name]
    total = Counter()
    for cell, count in modules[name].items():
        if cell in modules:
            for sub_cell, sub_count in flatten(cell, modules, memo).items():
                total[sub_cell] += count * sub_count
        elif cell.startswith("sg13g2_") or cell.startswith("RM_IHPSG13_"):
            total[cell] += count
        else:
            raise SystemExit(f"synth_breakdown: {name} holds unknown cell {cell}")
    memo[name] = total
    return total


def kinds(cells):
    row = Counter()
    for cell, count in cells.items():
        row["cells"] += count
        for kind, pattern in KINDS:
            if pattern.match(cell):
                row[kind] += count
                break
        else:
            row["other"] += count
    return row


def report(name, count, depth, limit, modules, memo, columns):
    row = kinds(flatten(name, modules, memo))
    label = "  " * depth + name.split("$")[-1]
    print(f"{label:<48} {count:>5} " + " ".join(f"{row[c] * count:>8}" for c in columns))
    if depth >= limit:
        return
    for child, child_count in sorted(modules[name].items()):
        if child in modules:
            report(child, count * child_count, depth + 1, limit, modules, memo, columns)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stat", type=Path)
    parser.add_argument("top")
    parser.add_argument("--depth", type=int, default=1, help="levels of submodules to list")
    args = parser.parse_args()
    if not args.stat.is_file():
        raise SystemExit(f"synth_breakdown: missing {args.stat}")
    modules = parse(args.stat)
    if args.top not in modules:
        raise SystemExit(f"synth_breakdown: no statistics for {args.top}")
    memo = {}
    columns = ["cells", "flops", "muxes", "xor", "buffers", "other", "macros"]
    print(f"{'module':<48} {'count':>5} " + " ".join(f"{c:>8}" for c in columns))
    report(args.top, 1, 0, args.depth, modules, memo, columns)
    return 0


if __name__ == "__main__":
    sys.exit(main())
