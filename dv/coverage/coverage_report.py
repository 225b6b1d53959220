#!/usr/bin/env python3
# ==============================================================================
# coverage_report.py: line and branch figures per unit
# ==============================================================================

import argparse
import fnmatch
import math
import os
import re
import sys
from collections import defaultdict

ARM_COMMENTS = {"if", "else", "elsif", "case"}


# ------------------------------------------------------------------------------
# Inputs
# ------------------------------------------------------------------------------

def read_list(path):
    names = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("//") and not line.startswith("-"):
                names.append(line)
    return names


def unit_of_files(root, design_list):
    rtl = os.path.join(root, "rtl")
    unit_lists = {}
    for name in sorted(os.listdir(rtl)):
        path = os.path.join(rtl, name)
        if not name.endswith(".f") or path == design_list or name == "gz_macros_sim.f":
            continue
        unit_lists[name[3:-2]] = set(read_list(path))

    units = {}
    for name in read_list(design_list):
        stem = name[:-3]
        holders = [unit for unit, files in unit_lists.items() if name in files]
        prefixed = [unit for unit in holders if stem == "gz_" + unit or stem.startswith("gz_" + unit + "_")]
        if len(holders) == 1:
            units[name] = holders[0]
        elif prefixed:
            units[name] = max(prefixed, key=len)
        else:
            units[name] = stem[3:]
    return units


# A rule is a file glob, then optionally "point=KIND" (the kind of point as
# the coverage data names it: if, else, case, block ..), then optionally a
# regular expression or "region EXPR", then "#" and the reason.
def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            if " #" not in text or not text.split(" #", 1)[1].strip():
                sys.exit(f"{path}:{number}: an exclusion needs a reason after '#'")
            body, reason = text.split(" #", 1)
            fields = body.split(None, 1)
            expression = fields[1].strip() if len(fields) > 1 else ""
            kind = None
            if expression.startswith("point="):
                words = expression.split(None, 1)
                kind = words[0][len("point="):]
                expression = words[1].strip() if len(words) > 1 else ""
                if not kind:
                    sys.exit(f"{path}:{number}: point= names no kind")
            region = expression.startswith("region ")
            if region:
                expression = expression[len("region "):].strip()
            rules.append({"where": f"{path}:{number}", "glob": fields[0], "kind": kind,
                          "pattern": re.compile(expression) if expression else None, "region": region,
                          "reason": reason.strip(), "points": 0, "hit": []})
    return rules


# Lines from one matching the pattern through the end of what it opens: the
# matching `endif of a directive, or else the next endfunction.
def region_lines(lines, pattern):
    inside = set()
    depth = 0
    closing = None
    for number, text in enumerate(lines, 1):
        word = text.strip()
        if closing is None:
            if pattern.search(text):
                closing = "`endif" if word.startswith("`if") else "endfunction"
                depth = 1
                inside.add(number)
            continue
        inside.add(number)
        if closing == "`endif" and word.startswith("`if"):
            depth += 1
        elif word.startswith(closing):
            depth -= 1
        if depth == 0:
            closing = None
    return inside


def read_points(path, root):
    points = defaultdict(int)
    with open(path) as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            sys.exit(f"{path}: not a coverage data file")
        for number, line in enumerate(handle, 2):
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                sys.exit(f"{path}:{number}: line not parsed")
            keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            if keys.get("t") not in ("line", "branch"):
                continue
            source = os.path.relpath(os.path.abspath(keys["f"]), root)
            key = (source, int(keys["l"]), int(keys.get("n", 0)), keys["t"], keys.get("o", ""))
            points[key] += int(match.group(2))
    return points


# ------------------------------------------------------------------------------
# Figures
# ------------------------------------------------------------------------------

# rounded down, so a printed 90.0 always meets a 90 percent minimum
def percent(hit, total):
    return math.floor(1000.0 * hit / total) / 10.0 if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--design", default="rtl/gz_ifu.f")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("data")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    status = 0
    units = unit_of_files(root, os.path.join(root, args.design))
    rules = read_exclusions(args.exclusions)
    points = read_points(args.data, root)

    sources = {}
    for name in units:
        with open(os.path.join(root, "rtl", name)) as handle:
            sources[name] = handle.read().split("\n")

    totals = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = defaultdict(list)
    seen_files = set()
    regions = {}
    for (source, line, column, kind, comment), count in sorted(points.items()):
        directory, name = os.path.split(source)
        if directory != "rtl" or name not in units:
            continue
        seen_files.add(name)
        text = sources[name][line - 1] if line <= len(sources[name]) else ""

        excluded = False
        for rule in rules:
            if not fnmatch.fnmatch(source, rule["glob"]):
                continue
            if rule["kind"] is not None and comment != rule["kind"]:
                continue
            if rule["region"]:
                key = (name, rule["where"])
                if key not in regions:
                    regions[key] = region_lines(sources[name], rule["pattern"])
                matched = line in regions[key]
            else:
                matched = rule["pattern"] is None or rule["pattern"].search(text)
            if matched:
                rule["points"] += 1
                if count > 0:
                    rule["hit"].append(f"{source}:{line}: {comment or kind}")
                excluded = True
                break
        if excluded:
            continue

        unit = units[name]
        is_line = kind == "line"
        is_arm = kind == "branch" or (kind == "line" and comment in ARM_COMMENTS)
        counts = totals[unit]
        if is_line:
            counts[0] += 1
            counts[1] += count > 0
        if is_arm:
            counts[2] += 1
            counts[3] += count > 0
        if count == 0:
            uncovered[unit].append(f"{source}:{line}: {comment or kind}: {text.strip()}")

    # packages of types alone carry no points
    missing = sorted(name for name in units if name not in seen_files)

    # per unit, then the total
    overall = [0, 0, 0, 0]
    for unit in sorted(totals):
        counts = totals[unit]
        for index in range(4):
            overall[index] += counts[index]
        print(f"FIGURE coverage_line_{unit} {percent(counts[1], counts[0]):.1f}")
        if counts[2]:
            print(f"FIGURE coverage_branch_{unit} {percent(counts[3], counts[2]):.1f}")
        else:
            print(f"coverage: no branch arm in {unit}")
    line_total = percent(overall[1], overall[0])
    arm_total = percent(overall[3], overall[2])
    print(f"FIGURE coverage_line {line_total:.1f}")
    print(f"FIGURE coverage_branch {arm_total:.1f}")
    print(f"coverage: {overall[1]} of {overall[0]} line points and {overall[3]} of {overall[2]} branch arms hit")

    # Only points that cannot count are left out, so a hit one is an error.
    for rule in rules:
        print(f"coverage: {rule['points']} points excluded by {rule['where']} ({rule['reason']})")
        if rule["points"] == 0:
            print(f"coverage: {rule['where']} matches no point", file=sys.stderr)
        for point in rule["hit"]:
            print(f"coverage: {rule['where']} excludes a point that was hit, {point}", file=sys.stderr)
            status = 1

    with open(args.uncovered, "w") as handle:
        for unit in sorted(uncovered):
            handle.write(f"== {unit}: {len(uncovered[unit])} points not hit\n")
            handle.write("\n".join(uncovered[unit]) + "\n")
    print(f"coverage: points not hit are listed in {args.uncovered}")

    if missing:
        print(f"coverage: no points in {' '.join(missing)}")
    if overall[0] == 0 or overall[2] == 0:
        print("coverage: no line or branch points in the design", file=sys.stderr)
        status = 1
    if line_total < args.minimum or arm_total < args.minimum:
        print(f"coverage: line {line_total:.1f}% and branch {arm_total:.1f}% against {args.minimum:.0f}%",
              file=sys.stderr)
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
