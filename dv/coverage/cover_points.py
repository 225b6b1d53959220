#!/usr/bin/env python3
# ==============================================================================
# cover_points.py: hit counts of the benches' cover points
# ==============================================================================

import argparse
import os
import re
import sys
from collections import defaultdict

CALL = re.compile(r"\bcover_hit\s*\(")
LITERAL = re.compile(r'"((?:[^"\\]|\\.)*)"')
COVER_LINE = re.compile(r"^COVER (\S+) (\d+)\s*$")
FORMATS = {"d": "[0-9]+", "h": "[0-9a-fA-F]+", "x": "[0-9a-fA-F]+", "s": "[A-Za-z0-9]+"}


# ------------------------------------------------------------------------------
# Points the benches define
# ------------------------------------------------------------------------------

# Source files of a file list, with nested -F lists read relative to the list
# that names them, as the simulators do.
def list_sources(path, seen=None):
    seen = set() if seen is None else seen
    path = os.path.normpath(path)
    if path in seen:
        return []
    seen.add(path)
    base = os.path.dirname(path)
    sources = []
    with open(path) as handle:
        for line in handle:
            text = line.split("//", 1)[0].strip()
            if not text or text.startswith("+"):
                continue
            if text.startswith("-F "):
                sources += list_sources(os.path.join(base, text[3:].strip()), seen)
            elif text.startswith("-"):
                sys.exit(f"{path}: option not read: {text}")
            else:
                sources.append(os.path.normpath(os.path.join(base, text)))
    return sources


# the text of the call from its opening parenthesis to the matching one
def call_argument(text, start):
    depth = 0
    quoted = False
    escaped = False
    for index in range(start, len(text)):
        char = text[index]
        if escaped:
            escaped = False
        elif quoted:
            if char == "\\":
                escaped = True
            elif char == '"':
                quoted = False
        elif char == '"':
            quoted = True
        elif char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
            if depth == 0:
                return text[start + 1:index]
    return None


def format_pattern(text):
    pattern = ""
    position = 0
    for match in re.finditer(r"%0?([a-zA-Z])", text):
        kind = match.group(1).lower()
        if kind not in FORMATS:
            return None
        pattern += re.escape(text[position:match.start()]) + FORMATS[kind]
        position = match.end()
    return re.compile(pattern + re.escape(text[position:]) + "$")


# Fixed names and formatted families, each with the first place that uses it.
# A call whose name is neither a literal nor a $sformatf of one cannot be
# counted, and stops the report.
def defined_points(sources):
    names = {}
    families = {}
    for source in sources:
        with open(source) as handle:
            text = handle.read()
        for match in CALL.finditer(text):
            line = text.count("\n", 0, match.start()) + 1
            where = f"{source}:{line}"
            head = text[max(0, match.start() - 40):match.start()]
            if re.search(r"\bfunction\b[^;]*$", head):
                continue
            argument = call_argument(text, match.end() - 1)
            if argument is None:
                sys.exit(f"{where}: cover_hit call not parsed")
            formatted = re.search(r"\$sformatf\s*\(\s*" + LITERAL.pattern, argument)
            if formatted:
                pattern = format_pattern(formatted.group(1))
                if pattern is None:
                    sys.exit(f"{where}: format of a cover point not read: {formatted.group(1)}")
                families.setdefault(formatted.group(1), (pattern, where))
                continue
            literals = LITERAL.findall(argument)
            if not literals:
                sys.exit(f"{where}: cover point name is not a literal")
            for name in literals:
                names.setdefault(name, where)
    return names, families


# ------------------------------------------------------------------------------
# Counts from the logs
# ------------------------------------------------------------------------------

def read_counts(logs):
    counts = defaultdict(int)
    for log in logs:
        with open(log, errors="replace") as handle:
            for line in handle:
                if not line.startswith("COVER "):
                    continue
                match = COVER_LINE.match(line)
                if not match:
                    sys.exit(f"{log}: cover line not parsed: {line.rstrip()}")
                counts[match.group(1)] += int(match.group(2))
    return counts


def read_waivers(path):
    waivers = {}
    if path is None:
        return waivers
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            if " #" not in text or not text.split(" #", 1)[1].strip():
                sys.exit(f"{path}:{number}: a waiver needs a reason after '#'")
            name, reason = text.split(" #", 1)
            waivers[name.strip()] = (f"{path}:{number}", reason.strip())
    return waivers


# ------------------------------------------------------------------------------
# Report
# ------------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bench", action="append", required=True)
    parser.add_argument("--waivers")
    parser.add_argument("logs", nargs="*")
    args = parser.parse_args()

    sources = []
    for bench in args.bench:
        sources += [source for source in list_sources(bench) if source not in sources]
    names, families = defined_points(sources)
    if not names and not families:
        sys.exit("cover points: the benches define none")
    if not args.logs:
        sys.exit("cover points: no log to read")
    counts = read_counts(args.logs)
    waivers = read_waivers(args.waivers)
    status = 0

    # every name seen must be one the benches define
    members = defaultdict(dict)
    for name, count in sorted(counts.items()):
        if name in names:
            continue
        owners = [text for text, (pattern, _) in families.items() if pattern.match(name)]
        if len(owners) != 1:
            print(f"cover points: {name} is not defined by the benches read", file=sys.stderr)
            status = 1
            continue
        members[owners[0]][name] = count

    points = [(name, counts.get(name, 0), "") for name in names]
    for text in families:
        found = members[text]
        detail = " ".join(f"{name}={count}" for name, count in sorted(found.items()))
        points.append((text, sum(found.values()), detail))

    hit = 0
    planned = 0
    for name, count, detail in sorted(points):
        if name in waivers:
            print(f"COVERPOINT {name} {count} waived ({waivers[name][1]})")
            if count:
                print(f"cover points: {name} is hit, so its waiver at {waivers[name][0]} can go")
            continue
        planned += 1
        hit += count > 0
        print(f"COVERPOINT {name} {count}" + (f" ({detail})" if detail else ""))
        if count == 0:
            print(f"cover points: {name} never hit (defined at {(names.get(name) or families[name][1])})",
                  file=sys.stderr)
            status = 1

    for name, (where, _) in waivers.items():
        if name not in names and name not in families:
            print(f"cover points: {where} waives {name}, which no bench defines", file=sys.stderr)
            status = 1

    print(f"FIGURE cover_points_hit {hit} of {planned}")
    print(f"cover points: {len(args.logs)} logs read, {len(waivers)} points waived")
    return status


if __name__ == "__main__":
    sys.exit(main())
