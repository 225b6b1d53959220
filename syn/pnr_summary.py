#!/usr/bin/env python3
# ==============================================================================
# pnr_summary.py: layout figures and verdict from the stage reports
# ==============================================================================

import argparse
import json
import os
import re
import sys

SUMMARY_KEYS = {
    "stage": str,
    "parasitics": str,
    "corners": str,
    "cells": int,
    "fill_cells": int,
    "macros": int,
    "cell_um2": float,
    "macro_um2": float,
    "core_um2": float,
    "die_um2": float,
    "utilization_pct": float,
    "signal_nets": int,
    "unrouted_nets": int,
}

FINAL_STAGE = "6_final"


class ReportError(Exception):
    pass


# ------------------------------------------------------------------------------
# Inputs
# ------------------------------------------------------------------------------

def read_summary(path, keys=SUMMARY_KEYS):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    values = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip():
                continue
            match = re.match(r"^([a-z_0-9]+)\s+(\S.*?)\s*$", line)
            if not match or match.group(1) not in keys:
                raise ReportError(f"{path}:{number}: line not parsed: {line.rstrip()}")
            name, text = match.groups()
            try:
                values[name] = keys[name](text)
            except ValueError:
                raise ReportError(f"{path}:{number}: {name} is not a number: {text}")
    missing = [name for name in keys if name not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


# Each check carries its path group, its slack in seconds and the pins of its
# data path. The timer's warnings land in the same file ahead of the JSON and
# are passed on. Checks come worst first within each group, so they are
# sorted again across groups.
def read_checks(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    with open(path) as handle:
        lines = handle.read().split("\n")
    while lines and re.match(r"^\[(WARNING|INFO) [A-Z]+-[0-9]+\] ", lines[0]):
        print(f"  note: {os.path.basename(path)}: {lines.pop(0)}")
    try:
        checks = json.loads("\n".join(lines))["checks"]
    except (ValueError, KeyError, TypeError):
        raise ReportError(f"{path}: not a timing report in JSON")
    if not checks:
        raise ReportError(f"{path}: no timed path")
    paths = []
    for check in checks:
        try:
            cells = {pin["instance"] for pin in check["source_path"] if pin.get("instance")}
            paths.append({"group": check["path_group"], "start": check["startpoint"],
                          "end": check["endpoint"], "slack_ps": float(check["slack"]) * 1e12,
                          "depth": len(cells)})
        except (KeyError, TypeError, ValueError):
            raise ReportError(f"{path}: a check without group, start, end, slack or path")
    return sorted(paths, key=lambda path: path["slack_ps"])


# Recovery and removal checks form the timer's group "asynchronous". Every
# layout has reset flops, so a corner without both checks is an error, while
# a unit in which rst_ni is no data has no reset data path.
ASYNC_GROUP = "asynchronous"


def read_corner(folder, corner):
    setup = read_checks(os.path.join(folder, f"setup_{corner}.json"))
    hold = read_checks(os.path.join(folder, f"hold_{corner}.json"))
    reset_setup = read_checks(os.path.join(folder, f"reset_setup_{corner}.json"))
    reset_hold = read_checks(os.path.join(folder, f"reset_hold_{corner}.json"))
    checks = {
        "setup": [path for path in setup if path["group"] != ASYNC_GROUP],
        "hold": [path for path in hold if path["group"] != ASYNC_GROUP],
        "recovery": [path for path in setup if path["group"] == ASYNC_GROUP],
        "removal": [path for path in hold if path["group"] == ASYNC_GROUP],
        "reset_setup": [path for path in reset_setup if path["group"] != ASYNC_GROUP],
        "reset_hold": [path for path in reset_hold if path["group"] != ASYNC_GROUP],
    }
    for kind in ("setup", "hold", "recovery", "removal"):
        if not checks[kind]:
            raise ReportError(f"{folder}: no {kind} check at {corner}")
    return checks


def worst(paths):
    return f"{paths[0]['slack_ps']:+.1f}" if paths else "none"


CHECK_KINDS = ("setup", "hold", "recovery", "removal", "reset_setup", "reset_hold")


def print_paths(title, paths, count):
    print(f"  worst {title}")
    if not paths:
        print("  none")
        return
    print(f"  {'rank':<4}  {'slack_ps':>9}  {'depth':>5}  {'start':<40}  end")
    for rank, path in enumerate(paths[:count], 1):
        print(f"  {rank:<4}  {path['slack_ps']:>+9.1f}  {path['depth']:>5}  {path['start']:<40}  {path['end']}")


def timing_misses(timing, corners):
    missed = []
    for corner in corners:
        for kind in CHECK_KINDS:
            paths = timing[kind, corner]
            if paths and paths[0]["slack_ps"] < 0:
                missed.append(f"{kind.replace('_', ' ')} slack at {corner}")
    return missed


# The router's report holds one block per violation, opening with its type
# and followed by indented lines; a report without violations is empty.
def read_drc(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    count = 0
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if re.match(r"^violation type:", line):
                count += 1
            elif line.strip() and not line[0].isspace():
                raise ReportError(f"{path}:{number}: line not parsed: {line.rstrip()}")
    return count


# ------------------------------------------------------------------------------
# Verdict
# ------------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--reports", required=True, help="folder of pnr_report.tcl")
    parser.add_argument("--drc", required=True, help="detailed-route DRC report")
    parser.add_argument("--size", required=True, help="configuration laid out")
    parser.add_argument("--figures", required=True, help="file of figures to write")
    parser.add_argument("--paths", type=int, default=5)
    args = parser.parse_args()

    try:
        summary = read_summary(os.path.join(args.reports, "summary.txt"))
        corners = summary["corners"].split()
        if len(corners) < 2:
            raise ReportError(f"{args.reports}: corners '{summary['corners']}', a slow and a fast one needed")
        timing = {}
        for corner in corners:
            for kind, paths in read_corner(args.reports, corner).items():
                timing[kind, corner] = paths
        final = summary["stage"] == FINAL_STAGE
        drc = read_drc(args.drc) if final else None
    except ReportError as error:
        print(f"pnr {args.name}: {error}", file=sys.stderr)
        return 2

    figures = [("size", args.size), ("stage", summary["stage"]), ("parasitics", summary["parasitics"])]
    for corner in corners:
        for kind in CHECK_KINDS:
            figures.append((f"{kind}_{corner}_ps", worst(timing[kind, corner])))
    figures += [
        ("cells", f"{summary['cells']}"),
        ("macros", f"{summary['macros']}"),
        ("cell_um2", f"{summary['cell_um2']:.1f}"),
        ("macro_um2", f"{summary['macro_um2']:.1f}"),
        ("core_um2", f"{summary['core_um2']:.1f}"),
        ("utilization_pct", f"{summary['utilization_pct']:.1f}"),
        ("unrouted_nets", f"{summary['unrouted_nets']}"),
        ("drc_violations", "not routed" if drc is None else f"{drc}"),
    ]
    for name, value in figures:
        print(f"  {name:<16} {value}")

    for corner in corners:
        for kind in CHECK_KINDS:
            print_paths(f"{kind.replace('_', ' ')} paths, {corner}", timing[kind, corner], args.paths)

    # every miss is named before the status is returned
    missed = []
    if not final:
        missed.append(f"layout stopped at {summary['stage']}")
    missed += timing_misses(timing, corners)
    if final and summary["unrouted_nets"] > 0:
        missed.append(f"{summary['unrouted_nets']} nets not routed")
    if drc:
        missed.append(f"{drc} DRC violations")
    result = "missed" if missed else "met"
    with open(args.figures, "w") as handle:
        for name, value in figures + [("result", result)]:
            handle.write(f"{name:<16} {value.replace(' ', '_')}\n")
    if missed:
        print(f"pnr {args.name}: missed: {'; '.join(missed)}", file=sys.stderr)
        return 1
    print(f"pnr {args.name}: met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
