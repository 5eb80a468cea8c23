#!/usr/bin/env python3
"""Report RTL line and branch coverage and the testbench cover points of a merged coverage file."""

import argparse
import collections
import os
import re
import sys

TARGET_PERCENT = 90.0

# Verilator marks the arms of an outer if or case as line points and those of
# nested ifs and of ?: as branch points. Every arm counts as a branch here.
ARM_COMMENTS = ("if", "elsif", "else", "case")
TARGET_NAME = "line_branch_target"

# File name prefixes of the units, for files that the top-level build does not place
UNIT_PREFIXES = [
    ("bul_acq_resampler", "acq_resampler"),
    ("bul_capture_buffer", "capture_buffer"),
    ("bul_corr_lane", "corr_lane"),
    ("bul_ca_gen", "corr_lane"),
    ("bul_dfe", "dfe"),
    ("bul_fft", "fft"),
    ("bul_host_", "host_if"),
    ("bul_loop_", "loop_processor"),
    ("bul_nca", "nca"),
    ("bul_search_scheduler", "search_scheduler"),
    ("bul_search_leak_", "search_scheduler"),
    ("bul_search_", "search_datapath"),
    ("bul_time_base", "time_base"),
    ("bul_baseband", "baseband"),
]


def fail(message):
    """Stop with a failure, because a check that cannot run fails."""
    print(f"coverage: {message}")
    print("coverage: FAILED")
    sys.exit(1)


def parse_points(path):
    """Read the points of a Verilator coverage file as (fields, count) pairs."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                fail(f"{path}:{number}: line not understood: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def line_set(spec, default):
    """Expand an S field such as 12-14,17 into line numbers."""
    lines = set()
    if not spec:
        return {default}
    for part in spec.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_table(path, columns):
    """Read a table of '|' separated rows, ignoring comments and blank lines."""
    rows = []
    if not os.path.exists(path):
        fail(f"{path} not found")
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != columns or not all(parts):
                fail(f"{path}:{number}: expected {columns} fields separated by '|'")
            rows.append(parts)
    return rows


def unit_of_file(path, placed):
    """Name the unit of an RTL file, from the top-level hierarchy or its name."""
    if path in placed:
        return placed[path].most_common(1)[0][0]
    stem = os.path.basename(path)
    if path.startswith("rtl/common/"):
        return "common"
    for prefix, unit in UNIT_PREFIXES:
        if stem.startswith(prefix):
            return unit
    return "other"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", help="merged coverage file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--known-misses", required=True)
    parser.add_argument("--report", required=True, help="file for the full report")
    args = parser.parse_args()

    if not os.path.exists(args.merged):
        fail(f"{args.merged} not found")
    points = parse_points(args.merged)
    if not points:
        fail(f"{args.merged} holds no coverage points")

    # Merge the instances of each point and find each file's unit
    merged = collections.OrderedDict()
    placed = collections.defaultdict(collections.Counter)
    for fields, count in points:
        path = fields.get("f", "")
        kind = fields.get("t", "")
        hierarchy = fields.get("h", "")
        if path.startswith("rtl/") and kind in ("line", "branch"):
            key = (path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            entry = merged.setdefault(key, {"count": 0, "lines": set()})
            entry["count"] += count
            entry["lines"] |= line_set(fields.get("S", ""), int(fields["l"]))
            match = re.search(r"\.u_dut\.(u_[A-Za-z_]+?)\d*(\.|$)", hierarchy)
            if hierarchy.startswith("bul_tb_top.") and match:
                placed[path][match.group(1)[2:]] += 1

    if not merged:
        fail("no RTL line or branch points in the coverage file")

    # Apply the exclusions, each a file, a text on the excluded line and a reason
    exclusions = read_table(args.exclusions, 3)
    sources = {}
    used = [0] * len(exclusions)
    excluded = {}
    for key in merged:
        path, line = key[0], key[1]
        if path not in sources:
            try:
                with open(path, encoding="utf-8") as handle:
                    sources[path] = handle.read().split("\n")
            except OSError:
                fail(f"cannot read {path}")
        text = sources[path][line - 1] if line <= len(sources[path]) else ""
        for index, (file_name, needle, reason) in enumerate(exclusions):
            if file_name == path and needle in text:
                excluded[key] = reason
                used[index] += 1
    for index, (file_name, needle, _) in enumerate(exclusions):
        if not used[index]:
            fail(f"exclusion '{needle}' in {file_name} matches no coverage point")

    # Count lines and branches per file
    per_file = collections.defaultdict(lambda: {"lines": {}, "branches": [0, 0], "missed": []})
    for key, entry in merged.items():
        if key in excluded:
            continue
        path, line, _, kind, comment = key
        record = per_file[path]
        for number in entry["lines"]:
            record["lines"][number] = record["lines"].get(number, False) or entry["count"] > 0
        if kind == "branch" or comment in ARM_COMMENTS:
            record["branches"][1] += 1
            if entry["count"] > 0:
                record["branches"][0] += 1
            else:
                record["missed"].append((line, comment))

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, record in per_file.items():
        unit = units[unit_of_file(path, placed)]
        unit[0] += sum(record["lines"].values())
        unit[1] += len(record["lines"])
        unit[2] += record["branches"][0]
        unit[3] += record["branches"][1]
    total = [sum(unit[i] for unit in units.values()) for i in range(4)]

    # Read the cover points of the testbench
    user = collections.OrderedDict()
    for fields, count in points:
        if fields.get("t") == "user" and fields.get("f", "").startswith("dv/coverage/"):
            name = fields.get("o", "")
        elif fields.get("t") == "covergroup" and fields.get("f", "").startswith("dv/coverage/"):
            name = fields.get("h", "")
        else:
            continue
        user[name] = user.get(name, 0) + count
    listed = [row[0] for row in read_table(args.cover_points, 2)]
    known = {row[0]: row[1] for row in read_table(args.known_misses, 2)}

    # Write the full report
    os.makedirs(os.path.dirname(os.path.abspath(args.report)), exist_ok=True)
    with open(args.report, "w", encoding="utf-8") as out:
        out.write("RTL line and branch coverage over the tests of the last make test\n\n")
        out.write(f"{'unit':24} {'lines':>16} {'branches':>16}\n")
        for name in sorted(units):
            hit_lines, lines, hit_branches, branches = units[name]
            out.write(f"{name:24} {percent(hit_lines, lines):6.1f}% {hit_lines:4}/{lines:<5}"
                      f"{percent(hit_branches, branches):6.1f}% {hit_branches:4}/{branches:<5}\n")
        out.write(f"{'all':24} {percent(total[0], total[1]):6.1f}% {total[0]:4}/{total[1]:<5}"
                  f"{percent(total[2], total[3]):6.1f}% {total[2]:4}/{total[3]:<5}\n\n")
        out.write("Cover points\n\n")
        for name in listed:
            out.write(f"  {user.get(name, 'absent')!s:>8}  {name}\n")
        out.write("\nExcluded points\n\n")
        for key, reason in sorted(excluded.items()):
            out.write(f"  {key[0]}:{key[1]} {key[3]} {key[4]}: {reason}\n")
        for path in sorted(per_file):
            record = per_file[path]
            lines = record["lines"]
            missed_lines = sorted(number for number, hit in lines.items() if not hit)
            out.write(f"\n{path} ({unit_of_file(path, placed)}): lines "
                      f"{sum(lines.values())}/{len(lines)}, branches "
                      f"{record['branches'][0]}/{record['branches'][1]}\n")
            for number in missed_lines:
                text = sources[path][number - 1].strip() if number <= len(sources[path]) else ""
                out.write(f"  line {number:5} not hit: {text[:100]}\n")
            for number, comment in sorted(record["missed"]):
                text = sources[path][number - 1].strip() if number <= len(sources[path]) else ""
                out.write(f"  branch {number:5} {comment} not taken: {text[:100]}\n")

    # Print the summary
    print(f"coverage: {'unit':22} {'lines':>8} {'branches':>9}")
    for name in sorted(units):
        hit_lines, lines, hit_branches, branches = units[name]
        print(f"coverage: {name:22} {percent(hit_lines, lines):7.1f}% "
              f"{percent(hit_branches, branches):8.1f}%")
    print(f"coverage: {'all':22} {percent(total[0], total[1]):7.1f}% "
          f"{percent(total[2], total[3]):8.1f}%  ({total[0]} of {total[1]} lines, "
          f"{total[2]} of {total[3]} branches, {len(excluded)} points excluded)")
    print(f"coverage: report with every line and branch not hit in {args.report}")

    failures = []
    met = percent(total[0], total[1]) >= TARGET_PERCENT and \
        percent(total[2], total[3]) >= TARGET_PERCENT
    if met:
        print(f"coverage: the {TARGET_PERCENT:.0f}% target of lines and branches is met")
        if TARGET_NAME in known:
            print(f"coverage: note: {TARGET_NAME} is met but listed in {args.known_misses}")
    elif TARGET_NAME in known:
        print(f"coverage: the {TARGET_PERCENT:.0f}% target of lines and branches is NOT MET "
              f"(known issue, see {args.known_misses})")
    else:
        failures.append(f"the {TARGET_PERCENT:.0f}% target of lines and branches is not met")

    hit = 0
    for name in listed:
        count = user.get(name)
        if count is None:
            failures.append(f"cover point {name} is not in the coverage file")
            print(f"coverage: cover point {name}: absent")
        elif count > 0:
            hit += 1
            print(f"coverage: cover point {name}: {count}")
            if name in known:
                print(f"coverage: note: {name} is hit but listed in {args.known_misses}")
        elif name in known:
            print(f"coverage: cover point {name}: 0 (known issue, see {args.known_misses})")
        else:
            failures.append(f"cover point {name} is never hit")
            print(f"coverage: cover point {name}: 0")
    for name in user:
        if name not in listed:
            failures.append(f"cover point {name} is not listed in {args.cover_points}")
    for name in known:
        if name != TARGET_NAME and name not in listed:
            failures.append(f"{args.known_misses} names {name}, which is not a listed cover point")
    print(f"coverage: {hit} of {len(listed)} cover points hit")

    for message in failures:
        print(f"coverage: {message}")
    if failures:
        print("coverage: FAILED")
        sys.exit(1)
    print("coverage: passed")


if __name__ == "__main__":
    main()
