#!/usr/bin/env python3
"""Per-unit layout summary from the OpenROAD flow reports."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CHECKS = ("setup", "hold", "recovery", "removal")
ASYNC_GROUP = "asynchronous"
SLACK_LINE = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)\s*$")
SECTION_LINE = re.compile(r"^=== corner (\S+) (max|min)$")
ROUTED_LINE = re.compile(r"^=== routed ([01])$")
CHECK_TEXT = re.compile(r"\((recovery|removal) check against")
LIBRARY_LINE = re.compile(r"^\s*-?\d+\.\d+\s+-?\d+\.\d+\s+library (\w+) time$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def path_check(path, delay, fields):
    """Name the check of one reported path and make sure the report agrees."""
    if fields.get("type") != delay or "group" not in fields:
        raise ReportError(f"{path}: path without its group or type {delay}: {fields}")
    asynchronous = fields["group"] == ASYNC_GROUP
    if asynchronous:
        check = "recovery" if delay == "max" else "removal"
        if fields.get("endpoint") != check or fields.get("library") != check:
            raise ReportError(f"{path}: {ASYNC_GROUP} path is not a {check} check: {fields}")
    else:
        check = "setup" if delay == "max" else "hold"
        if fields.get("endpoint") or fields.get("library") not in (None, check):
            raise ReportError(f"{path}: {fields['group']} path is not a {check} check: {fields}")
    return check


def corner_slacks(path):
    """Return {(corner, check): worst slack} and the routed flag from the corner report."""
    slacks = {}
    routed = None
    section = None
    seen = set()
    fields = {}
    for line in read_text(path).splitlines():
        match = SECTION_LINE.match(line)
        if match:
            section = (match.group(1), match.group(2))
            if section in seen:
                raise ReportError(f"{path}: section {section} twice")
            seen.add(section)
            fields = {}
            continue
        match = ROUTED_LINE.match(line)
        if match:
            routed = match.group(1) == "1"
            section = None
            continue
        if line.startswith("==="):
            raise ReportError(f"{path}: unparsed line: {line.strip()}")
        if section is None:
            if line.strip():
                raise ReportError(f"{path}: line outside a section: {line.strip()}")
            continue
        if line.startswith("Startpoint:"):
            if fields:
                raise ReportError(f"{path}: path without slack before: {line.strip()}")
            fields = {"start": line}
        elif line.startswith("Endpoint:") or (line.startswith("  ") and "endpoint" in fields
                                               and "group" not in fields):
            # Take the check from the endpoint line or from its continuation,
            # because a long endpoint name pushes the check to a line of its own
            match = CHECK_TEXT.search(line)
            if match or "endpoint" not in fields:
                fields["endpoint"] = match.group(1) if match else ""
        elif line.startswith("Path Group:"):
            fields["group"] = line.split(":", 1)[1].strip()
        elif line.startswith("Path Type:"):
            fields["type"] = line.split(":", 1)[1].strip()
        elif "library" in line and "time" in line:
            match = LIBRARY_LINE.match(line)
            if not match or "library" in fields:
                raise ReportError(f"{path}: unparsed line: {line.strip()}")
            fields["library"] = match.group(1)
        elif "slack (" in line:
            match = SLACK_LINE.match(line)
            if not match or "start" not in fields:
                raise ReportError(f"{path}: unparsed line: {line.strip()}")
            check = path_check(path, section[1], fields)
            key = (section[0], check)
            slacks[key] = min(slacks.get(key, float(match.group(1))), float(match.group(1)))
            fields = {}
    if fields:
        raise ReportError(f"{path}: last path has no slack")
    if routed is None:
        raise ReportError(f"{path}: no routed line")
    return slacks, routed


def drc_count(path):
    """Count the violations of the detailed router's final DRC report."""
    count = 0
    for line in read_text(path).splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not re.match(r"^\s+(srcs|bbox|layer|comment)", line):
            raise ReportError(f"{path}: unparsed line: {line.strip()}")
    return count


def summarize(build, unit, corners):
    logs = build / unit / "logs" / PLATFORM / unit / "base"
    reports = build / unit / "reports" / PLATFORM / unit / "base"
    final_json = logs / "6_report.json"
    final = json.loads(read_text(final_json))
    route_json = logs / "5_2_route.json"
    route = json.loads(read_text(route_json))
    slacks, routed = corner_slacks(reports / "6_corners.rpt")
    drc = drc_count(reports / "5_route_drc.rpt")
    if drc != metric(route, "detailedroute__route__drc_errors", route_json):
        raise ReportError(f"{unit}: DRC report and route metrics disagree")
    for corner in corners:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{unit}: no {check} slack at the {corner} corner")
    return {
        "cells": metric(final, "finish__design__instance__count__stdcell", final_json),
        "area": metric(final, "finish__design__instance__area__stdcell", final_json),
        "macros": metric(final, "finish__design__instance__count__macros", final_json),
        "macro_area": metric(final, "finish__design__instance__area__macros", final_json),
        "slacks": slacks,
        "routed": routed,
        "drc": drc,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="build/pnr folder")
    parser.add_argument("--corners", default="slow fast")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    corners = args.corners.split()

    header = ["unit", "cells", "area_um2", "macros"]
    for corner in corners:
        header += [f"{check}_{corner}" for check in CHECKS]
    header += ["drc", "routed"]
    print(" ".join(f"{name:>12}" for name in header))

    failed = False
    for unit in args.units:
        try:
            result = summarize(args.build, unit, corners)
        except (ReportError, json.JSONDecodeError) as error:
            print(f"pnr_report: {unit}: {error}")
            failed = True
            continue
        row = [unit, str(result["cells"]), f"{result['area']:.0f}", str(result["macros"])]
        for corner in corners:
            row += [f"{result['slacks'][(corner, check)]:.3f}" for check in CHECKS]
        row += [str(result["drc"]), "yes" if result["routed"] else "no"]
        print(" ".join(f"{value:>12}" for value in row))
        worst_key = min(result["slacks"], key=result["slacks"].get)
        worst = result["slacks"][worst_key]
        if worst < 0 or result["drc"] or not result["routed"]:
            print(f"pnr_report: {unit}: FAILED (worst slack {worst:.3f} ns, "
                  f"{worst_key[1]} at the {worst_key[0]} corner, "
                  f"{result['drc']} DRC violations, routed {result['routed']})")
            failed = True
    if failed:
        print("pnr_report: FAILED")
        return 1
    print("pnr_report: every unit routed and met setup, hold, recovery and removal")
    return 0


if __name__ == "__main__":
    sys.exit(main())
