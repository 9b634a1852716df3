#!/usr/bin/env python3
"""Choose the tests that the coverage runs leave out, from a run of every test."""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from coverage_report import read_data, read_list, span_lines, split_scope  # noqa: E402

CPU_RE = re.compile(r"\((?:\d+ s, )?(\d+) s(?: CPU)?\)")
HEADER = """# Tests that the coverage runs leave out, written by scripts/coverage_pick.py
# from a coverage run of every test (COV_ALL=1 make coverage). Every line,
# branch and cover point that any test reached in that run is reached by the
# tests that stay in, which were chosen by the time each run and model took
# (processor time where the run recorded it), so each test named here adds
# nothing to the figures. Every test still runs in make test.
"""


def cpu_of(path):
    match = CPU_RE.search(open(path).read()) if os.path.isfile(path) else None
    return int(match.group(1)) if match else None


def points_of(path, design, sources):
    # Name every point that the run hit, as the report counts it
    points = set()
    for fields, count in read_data(path):
        if not count:
            continue
        source = os.path.normpath(fields["f"])
        kind = fields.get("page", "").split("/")[0]
        if kind == "v_user":
            if source in sources or source.startswith("dv/"):
                name, scope = split_scope(source, fields.get("o", ""), fields.get("h", ""))
                points.add(("cover", name, scope))
                points.add(("cover", name, ""))
        elif source in design and kind == "v_line":
            points.update(("line", source, line) for line in span_lines(fields))
        elif source in design and kind == "v_branch":
            points.add(("branch", source, int(fields["l"]), fields.get("n", ""), fields.get("o", "")))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/cov-all")
    parser.add_argument("--write", default="dv/coverage/left_out.txt")
    options = parser.parse_args()
    design = set(read_list("rtl/klt_isp.f"))
    sources = design | set(read_list("rtl/klt_isp_chk.f"))

    # Read every passing run with its model
    runs = {}
    for raw in open(os.path.join(options.out, "tests.lines")):
        fields = raw.split()
        name, build = fields[1], "_".join(fields[2:4]).replace("/", "_").replace(".", "_")
        result = os.path.join(options.out, "run", name, "result")
        if not os.path.isfile(result) or not open(result).read().startswith("PASS"):
            sys.exit(f"FAIL: {name} did not pass in {options.out}, so no choice is made")
        runs[name] = {"build": build, "cpu": cpu_of(result),
                      "points": points_of(os.path.join(options.out, "run", name, "coverage.dat"),
                                          design, sources)}
    builds = {run["build"]: cpu_of(os.path.join(options.out, "build", run["build"], "result")) or 0
              for run in runs.values()}
    print(f"read {len(runs)} runs on {len(builds)} models")

    # Take the run that adds most points per second, counting its model once
    wanted = set().union(*(run["points"] for run in runs.values()))
    kept, built = [], set()
    while wanted:
        def value(name):
            run = runs[name]
            cost = run["cpu"] + 1 + (0 if run["build"] in built else builds[run["build"]])
            return len(run["points"] & wanted) / cost
        best = max((name for name in runs if name not in kept), key=value)
        kept.append(best)
        built.add(runs[best]["build"])
        wanted -= runs[best]["points"]

    # Drop a kept run whose points the others reach, longest first
    for name in sorted(kept, key=lambda name: -runs[name]["cpu"]):
        others = set().union(*(runs[other]["points"] for other in kept if other != name))
        if runs[name]["points"] <= others:
            kept.remove(name)

    left = sorted(name for name in runs if name not in kept)
    cpu = sum(runs[name]["cpu"] for name in kept)
    models = {runs[name]["build"] for name in kept}
    print(f"kept {len(kept)} runs ({cpu} s CPU) on {len(models)} models "
          f"({sum(builds[model] for model in models)} s CPU to build), left out {len(left)}")
    with open(options.write, "w") as handle:
        handle.write(HEADER)
        handle.writelines(f"{name}\n" for name in left)
    print(f"wrote {options.write}")


if __name__ == "__main__":
    main()
