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


CHECKER_RE = re.compile(r"^u_\w+_chk$")
HARNESS_RE = re.compile(r"^\w+\.h\.dut(\.|$)")
# A unit testbench that names its unit as the block does counts for that
# instance of the block
UNIT_TB_RE = re.compile(r"^tb_\w+\.(u_(?:ingress|frontend|shading|green|cdiff|color|stats|dma|"
                        r"regs|safety))(\.|$)")


def split_scope(path, label, hierarchy):
    # Name a cover point by its file and generate scope, and its instance by
    # the scope of the checker, with the top-level harness shown as klt_isp
    text = hierarchy.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
    parts = text.split(".")
    marks = [index for index, part in enumerate(parts) if CHECKER_RE.match(part)]
    if marks:
        inner = parts[marks[-1] + 1:]
        outer = ".".join(parts[:marks[-1]])
    else:
        inner = [label]
        outer = ".".join(parts[:-1])
    if not inner or inner[-1] != label:
        inner = [label]
    outer = HARNESS_RE.sub(lambda match: "klt_isp" + match.group(1), outer)
    outer = UNIT_TB_RE.sub(lambda match: "klt_isp." + match.group(1) + match.group(2), outer)
    return f"{path}:{'.'.join(inner)}", outer


def cover_points(hits, sources):
    # Sum each point over its tests, and keep the counts per instance
    points = defaultdict(int)
    per_instance = defaultdict(lambda: defaultdict(int))
    for (path, label, hierarchy), count in hits.items():
        if path not in sources and not path.startswith("dv/"):
            continue
        name, scope = split_scope(path, label, hierarchy)
        points[name] += count
        per_instance[name][scope] += count
    return points, per_instance


def read_cover_exclusions(path):
    # One point, or point@instance, and its reason on each line
    entries = {}
    if not os.path.isfile(path):
        return entries
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^(\S+)\s+(\S.*)$", line)
            if not match:
                sys.exit(f"FAIL: {path}:{number}: unparsed cover exclusion '{line}'")
            entries[match.group(1)] = {"reason": match.group(2), "where": number, "used": False}
    return entries


def cover_report(points, per_instance, entries):
    lines = []
    merged = [name for name in points if any("*" in scope for scope in per_instance[name])]
    if merged:
        lines.append("FAIL: cover points merged over instances, so the model was built "
                     "without --coverage-per-instance")
    missed = []
    for name in sorted(points):
        count = points[name]
        entry = entries.get(name)
        if entry:
            entry["used"] = True
        state = f"hit {count}" if count else "MISSED"
        if not count and entry:
            state = f"excluded: {entry['reason']}"
        elif not count:
            missed.append(name)
        lines.append(f"  {name} {state}")

        # List the instances inside the block of a point bound to several
        instances = sorted(scope for scope in per_instance[name] if scope.startswith("klt_isp."))
        if len(instances) > 1:
            for scope in instances:
                hit = per_instance[name][scope]
                key = f"{name}@{scope}"
                inside = entries.get(key)
                if inside:
                    inside["used"] = True
                text = f"hit {hit}" if hit else "MISSED"
                if not hit and inside:
                    text = f"excluded: {inside['reason']}"
                elif not hit:
                    missed.append(key)
                lines.append(f"      {scope} {text}")
    hit = sum(1 for count in points.values() if count)
    header = [f"cover points: {hit} hit, {len(points) - hit} missed, {len(points)} in all"]
    for name, entry in sorted(entries.items()):
        point, _, scope = name.partition("@")
        count = per_instance.get(point, {}).get(scope, 0) if scope else points.get(point, 0)
        if not entry["used"]:
            lines.append(f"FAIL: cover exclusion on line {entry['where']} matches no point ({name})")
        elif count:
            lines.append(f"FAIL: cover exclusion on line {entry['where']} names a point that "
                         f"was hit ({name}); remove it")
    for name in missed:
        lines.append(f"FAIL: cover point {name} was not hit")
    return header + lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", action="append", default=[])
    parser.add_argument("--inventory", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-exclusions")
    parser.add_argument("--design", required=True)
    parser.add_argument("--checkers", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, required=True)
    options = parser.parse_args()
    if options.cover_exclusions is None:
        options.cover_exclusions = os.path.join(os.path.dirname(options.exclusions),
                                                "cover_exclusions.txt")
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
    cover_hits = defaultdict(int)
    for fields, count in read_data(merged):
        path = os.path.normpath(fields["f"])
        kind = fields.get("page", "").split("/")[0]
        if kind == "v_user":
            cover_hits[(path, fields.get("o", ""), fields.get("h", ""))] += count
        key = (kind, path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        counts[key] += count
        spans[key] = span_lines(fields)

    # Count design lines and branches outside the exclusions
    line_state = {}
    branches = defaultdict(lambda: [0, 0])
    missed_branches = []
    for key, count in counts.items():
        kind, path, line, _, comment = key
        if kind == "v_user":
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

    # List the cover points of the testbenches and checkers, per instance
    points, per_instance = cover_points(cover_hits, design | checkers)
    cover_entries = read_cover_exclusions(options.cover_exclusions)
    report.append("")
    report += cover_report(points, per_instance, cover_entries)
    failed |= any(line.startswith("FAIL") for line in report)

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
