#!/usr/bin/env python3
# ==============================================================================
# top_timing.py: figures and verdict of the whole-netlist timing
# ==============================================================================

import argparse
import os
import sys

from pnr_summary import CHECK_KINDS, ReportError, print_paths, read_checks, read_corner, read_summary, timing_misses, worst

SUMMARY_KEYS = {"stage": str, "parasitics": str, "corners": str, "cells": int, "registers": int}

# setup and hold of the paths from every start point but rst_ni
OTHER_KINDS = ("others_setup", "others_hold")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("--reports", required=True, help="folder of top_timing.tcl")
    parser.add_argument("--figures", required=True, help="file of figures to write")
    parser.add_argument("--paths", type=int, default=10)
    args = parser.parse_args()

    try:
        summary = read_summary(os.path.join(args.reports, "summary.txt"), SUMMARY_KEYS)
        corners = summary["corners"].split()
        timing = {}
        for corner in corners:
            for kind, paths in read_corner(args.reports, corner).items():
                timing[kind, corner] = paths
            for kind in OTHER_KINDS:
                timing[kind, corner] = read_checks(os.path.join(args.reports, f"{kind}_{corner}.json"))
    except ReportError as error:
        print(f"timing {args.name}: {error}", file=sys.stderr)
        return 2

    figures = [("cells", f"{summary['cells']}"), ("registers", f"{summary['registers']}")]
    for corner in corners:
        for kind in CHECK_KINDS + OTHER_KINDS:
            figures.append((f"{kind}_{corner}_ps", worst(timing[kind, corner])))
    for name, value in figures:
        print(f"  {name:<18} {value}")
    for corner in corners:
        for kind in CHECK_KINDS + OTHER_KINDS:
            print_paths(f"{kind.replace('_', ' ')} paths, {corner}", timing[kind, corner], args.paths)

    missed = timing_misses(timing, corners)
    result = "missed" if missed else "met"
    with open(args.figures, "w") as handle:
        for name, value in figures + [("result", result)]:
            handle.write(f"{name:<18} {value}\n")
    if missed:
        print(f"timing {args.name}: missed: {'; '.join(missed)}", file=sys.stderr)
        return 1
    print(f"timing {args.name}: met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
