#!/usr/bin/env python3
"""Coverage figures per unit from Verilator coverage files."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

KEY_RE = re.compile(r"^C '(.*)' (\d+)$")


def read_list(path, seen=None):
    # Expand a -f list into its source files
    seen = seen if seen is not None else set()
    files = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                nested = line[3:].strip()
                if nested not in seen:
                    seen.add(nested)
                    files += read_list(nested, seen)
            elif not line.startswith(("-", "+")):
                files.append(os.path.normpath(line))
    return files


def parse_point(text):
    fields = {}
    for item in text.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def read_data(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = KEY_RE.match(line)
            if not match:
                sys.exit(f"FAIL: {path}:{number}: unparsed coverage line")
            points.append((parse_point(match.group(1)), int(match.group(2))))
    return points


def span_lines(fields):
    # Expand the line list of a point, such as 32-33 or 46,51
    text = fields.get("S", fields["l"])
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    entries = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r'^(\S+)\s+(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(\S.*)$', line)
            if not match:
                sys.exit(f"FAIL: {path}:{number}: unparsed exclusion '{line}'")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            entries.append({"file": os.path.normpath(match.group(1)), "first": first,
                            "last": last, "text": match.group(4), "reason": match.group(5),
                            "where": number, "lines": 0, "branches": 0})
    return entries


def excluded(entries, path, line):
    for entry in entries:
        if entry["file"] == path and entry["first"] <= line <= entry["last"]:
            return entry
    return None


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", action="append", default=[])
    parser.add_argument("--inventory", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--checkers", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, required=True)
    options = parser.parse_args()
    failed = False

    design = set(read_list(options.design))
    checkers = set(read_list(options.checkers))
    entries = read_exclusions(options.exclusions)

    # Drop an exclusion whose first line no longer holds its text
    for entry in list(entries):
        source = []
        if os.path.isfile(entry["file"]):
            with open(entry["file"], encoding="latin-1") as handle:
                source = handle.read().split("\n")
        if entry["first"] > len(source) or entry["text"] not in source[entry["first"] - 1]:
            print(f"FAIL: exclusion on line {entry['where']} not applied, {entry['file']}:"
                  f"{entry['first']} does not hold \"{entry['text']}\"")
            entries.remove(entry)
            failed = True
    if not options.data:
        print("FAIL: no coverage data from a passing test")
        failed = True
    if not os.path.isfile(options.inventory):
        sys.exit(f"FAIL: no inventory data {options.inventory}")

    # Zero the inventory so that it adds points and never a hit
    zero = os.path.join(options.out, "inventory_zero.dat")
    with open(options.inventory, encoding="latin-1") as source, \
            open(zero, "w", encoding="latin-1") as target:
        for line in source:
            target.write(re.sub(r"' \d+$", "' 0", line))

    # Merge with verilator_coverage
    merged = os.path.join(options.out, "merged.dat")
    command = ["verilator_coverage", "--write", merged, zero] + options.data
    if subprocess.run(command).returncode != 0:
        sys.exit("FAIL: verilator_coverage could not merge the data")
    annotate = os.path.join(options.out, "annotate")
    subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1",
                    merged], stdout=subprocess.DEVNULL)
    print(f"merged {len(options.data)} coverage files into {merged}")

    # Sum each point over its instances and parameter sets
    counts = defaultdict(int)
    spans = {}
    for fields, count in read_data(merged):
        path = os.path.normpath(fields["f"])
        kind = fields.get("page", "").split("/")[0]
        key = (kind, path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        counts[key] += count
        spans[key] = span_lines(fields)

    # Count design lines and branches outside the exclusions
    line_state = {}
    branches = defaultdict(lambda: [0, 0])
    user = []
    missed_branches = []
    for key, count in counts.items():
        kind, path, line, _, comment = key
        if kind == "v_user":
            if path in design or path in checkers or path.startswith("dv/"):
                user.append((path, line, comment, count))
            continue
        if path not in design:
            continue
        if kind == "v_line":
            for number in spans[key]:
                entry = excluded(entries, path, number)
                if entry:
                    entry["lines"] += 1
                    continue
                previous = line_state.get((path, number), True)
                line_state[(path, number)] = previous and count > 0
        elif kind == "v_branch":
            entry = excluded(entries, path, line)
            if entry:
                entry["branches"] += 1
                continue
            branches[path][0] += count > 0
            if count == 0:
                missed_branches.append(key)
            branches[path][1] += 1

    # Write every missed line and branch
    missed_path = os.path.join(options.out, "missed.txt")
    with open(missed_path, "w") as handle:
        for path, number in sorted(key for key, hit in line_state.items() if not hit):
            handle.write(f"line {path}:{number}\n")
        for kind, path, line, column, comment in sorted(missed_branches):
            handle.write(f"branch {path}:{line}:{column} {comment}\n")

    lines = defaultdict(lambda: [0, 0])
    for (path, _), hit in line_state.items():
        lines[path][0] += hit
        lines[path][1] += 1

    # Report the exclusions
    applied = [entry for entry in entries if entry["lines"] or entry["branches"]]
    print(f"exclusions: {len(applied)} of {len(entries)} applied, "
          f"{sum(e['lines'] for e in entries)} line and "
          f"{sum(e['branches'] for e in entries)} branch points taken out")
    for entry in applied:
        print(f"  {entry['file']}:{entry['first']}-{entry['last']} {entry['text']}")
    for entry in entries:
        if not (entry["lines"] or entry["branches"]):
            print(f"FAIL: exclusion on line {entry['where']} matches no point "
                  f"({entry['file']} {entry['first']}-{entry['last']})")
            failed = True

    # Add up the figures per unit
    units = defaultdict(lambda: [0, 0, 0, 0])
    for path in set(lines) | set(branches):
        figures = units[unit_of(path)]
        figures[0] += lines[path][0]
        figures[1] += lines[path][1]
        figures[2] += branches[path][0]
        figures[3] += branches[path][1]
    rows = [(name, *units[name]) for name in sorted(units)]
    total = [sum(row[i] for row in rows) for i in range(1, 5)]
    report = [f"{'unit':<10} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}"]
    for name, line_hit, line_total, branch_hit, branch_total in rows + [("total", *total)]:
        report.append(f"{name:<10} {line_hit:>7}/{line_total:<7} "
                      f"{percent(line_hit, line_total):>7.1f} {branch_hit:>7}/{branch_total:<7} "
                      f"{percent(branch_hit, branch_total):>8.1f}")

    # List the cover points of the testbenches and checkers
    report.append("")
    report.append(f"cover points: {sum(1 for p in user if p[3])} hit, "
                  f"{sum(1 for p in user if not p[3])} missed")
    for path, line, comment, count in sorted(user):
        state = f"hit {count}" if count else "MISSED"
        report.append(f"  {path}:{line} {comment} {state}")

    # Name the files below the target
    report.append("")
    below = []
    for path in sorted(set(lines) | set(branches)):
        line_pct = percent(*lines[path]) if lines[path][1] else 100.0
        branch_pct = percent(*branches[path]) if branches[path][1] else 100.0
        if line_pct < options.target or branch_pct < options.target:
            below.append(f"  {path}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
    report.append(f"files below the target: {len(below)}")
    report += below

    text = "\n".join(report)
    print(text)
    with open(os.path.join(options.out, "summary.txt"), "w") as handle:
        handle.write(text + "\n")
    print(f"missed lines and branches in {missed_path}, annotated sources in {annotate}")

    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    if total[1] == 0 or total[3] == 0:
        print("FAIL: no design line or branch was counted")
        failed = True
    if line_pct < options.target or branch_pct < options.target:
        print(f"FAIL: target {options.target:.0f}% missed "
              f"(lines {line_pct:.1f}%, branches {branch_pct:.1f}%)")
        failed = True
    else:
        print(f"target {options.target:.0f}% met "
              f"(lines {line_pct:.1f}%, branches {branch_pct:.1f}%)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
