#!/usr/bin/env python3
# ==============================================================================
# synth_spread.py: range of synthesis figures over seeds
# ==============================================================================

import argparse
import os
import re
import sys

KEYS = ("cells", "area_um2", "worst_ps", "tns_ps", "estimate_ps")


def read_summary(folder):
    path = os.path.join(folder, "summary.txt")
    if not os.path.isfile(path):
        raise ValueError(f"{path}: missing, so this draw did not build")
    values = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip():
                continue
            match = re.match(r"^([a-z_0-9]+)\s+(\S+)\s*$", line)
            if not match:
                raise ValueError(f"{path}:{number}: line not parsed")
            values[match.group(1)] = match.group(2)
    missing = [key for key in KEYS if key not in values]
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)}")
    return {key: float(values[key]) for key in KEYS}


def worst_end(folder):
    path = os.path.join(folder, "paths.txt")
    with open(path) as handle:
        rows = handle.read().split("\n")[1:]
    fields = rows[0].split() if rows and rows[0].strip() else []
    if len(fields) < 5:
        raise ValueError(f"{path}: no worst path")
    return fields[4]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("folders", nargs="+")
    args = parser.parse_args()

    rows = []
    try:
        for folder in args.folders:
            rows.append((os.path.basename(folder), read_summary(folder), worst_end(folder)))
    except (OSError, ValueError) as error:
        print(f"spread {args.unit}: {error}", file=sys.stderr)
        return 1

    print(f"{'draw':<8} {'cells':>9} {'area_um2':>10} {'worst_ps':>9} {'tns_ps':>11} {'estimate_ps':>11}  worst end")
    for name, values, end in rows:
        print(f"{name:<8} {values['cells']:>9.0f} {values['area_um2']:>10.1f} {values['worst_ps']:>+9.1f} "
              f"{values['tns_ps']:>11.1f} {values['estimate_ps']:>+11.0f}  {end}")
    for key in ("worst_ps", "estimate_ps", "cells"):
        numbers = [values[key] for _, values, _ in rows]
        print(f"FIGURE spread_{args.unit}_{key} {min(numbers):.10g} to {max(numbers):.10g}, "
              f"range {max(numbers) - min(numbers):.10g} over {len(numbers)} draws")
    return 0


if __name__ == "__main__":
    sys.exit(main())
