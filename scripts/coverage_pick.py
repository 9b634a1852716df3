#!/usr/bin/env python3
"""Choose the tests that the coverage runs leave out, from a coverage run."""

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
PARTIAL_HEADER = """# Tests that the coverage runs leave out, written by scripts/coverage_pick.py
# from a coverage run that left out the tests of the earlier list. Those
# tests come first and were not run, so one of them may reach a point that no
# kept test reaches. Every line, branch and cover point that the tests of
# that run reached is reached by the tests that stay in, which were chosen by
# the processor time of each run and model, so each test named after them
# adds nothing to the figures. Every test still runs in make test.
"""


def cpu_of(path):
    match = CPU_RE.search(open(path).read()) if os.path.isfile(path) else None
    return int(match.group(1)) if match else None


def points_of(path, design, sources, scopes):
    # Name every point that the run hit, as the report counts it, and note
    # the instances of each cover point inside the block, hit or not
    points = set()
    for fields, count in read_data(path):
        source = os.path.normpath(fields["f"])
        kind = fields.get("page", "").split("/")[0]
        if kind == "v_user" and (source in sources or source.startswith("dv/")):
            name, scope = split_scope(source, fields.get("o", ""), fields.get("h", ""))
            if scope.startswith("klt_isp."):
                scopes.setdefault(name, set()).add(scope)
            if count:
                points.add(("cover", name, scope))
                points.add(("cover", name, ""))
        if not count:
            continue
        if kind == "v_user":
            continue
        elif source in design and kind == "v_line":
            points.update(("line", source, line) for line in span_lines(fields))
        elif source in design and kind == "v_branch":
            points.add(("branch", source, int(fields["l"]), fields.get("n", ""), fields.get("o", "")))
    return points


def cost_of(runs, builds, kept):
    return sum(runs[name]["cpu"] for name in kept) + sum(builds[model] for model in
                                                         {runs[name]["build"] for name in kept})


def choose(runs, builds, wanted, banned):
    # Take the run that adds most points per second, counting its model once
    allowed = [name for name in runs if runs[name]["build"] not in banned]
    missing = set(wanted)
    kept, built = [], set()
    while missing:
        def value(name):
            run = runs[name]
            cost = run["cpu"] + 1 + (0 if run["build"] in built else builds[run["build"]])
            return len(run["points"] & missing) / cost
        best = max((name for name in allowed if name not in kept), key=value, default=None)
        if best is None or not runs[best]["points"] & missing:
            return None
        kept.append(best)
        built.add(runs[best]["build"])
        missing -= runs[best]["points"]

    # Drop a kept run whose points the others reach, longest first
    for name in sorted(kept, key=lambda name: -runs[name]["cpu"]):
        others = set().union(*(runs[other]["points"] for other in kept if other != name))
        if runs[name]["points"] <= others:
            kept.remove(name)
    return kept


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/cov")
    parser.add_argument("--write", default="dv/coverage/left_out.txt")
    options = parser.parse_args()
    design = set(read_list("rtl/klt_isp.f"))
    sources = design | set(read_list("rtl/klt_isp_chk.f"))

    # Read every passing run with its model
    runs = {}
    scopes = {}
    for raw in open(os.path.join(options.out, "tests.lines")):
        fields = raw.split()
        name, build = fields[1], "_".join(fields[2:4]).replace("/", "_").replace(".", "_")
        result = os.path.join(options.out, "run", name, "result")
        if not os.path.isfile(result) or not open(result).read().startswith("PASS"):
            sys.exit(f"FAIL: {name} did not pass in {options.out}, so no choice is made")
        runs[name] = {"build": build, "cpu": cpu_of(result),
                      "points": points_of(os.path.join(options.out, "run", name, "coverage.dat"),
                                          design, sources, scopes)}
    builds = {run["build"]: cpu_of(os.path.join(options.out, "build", run["build"], "result")) or 0
              for run in runs.values()}
    print(f"read {len(runs)} runs on {len(builds)} models")

    # Keep the instances of a point only where the report counts them, for a
    # checker bound to several instances inside the block
    for run in runs.values():
        run["points"] = {point for point in run["points"] if point[0] != "cover" or not point[2]
                         or len(scopes.get(point[1], ())) > 1 and point[2] in scopes[point[1]]}

    wanted = set().union(*(run["points"] for run in runs.values()))
    kept = choose(runs, builds, wanted, set())

    # Try the choice again without each model in turn, and keep a cheaper one
    banned = set()
    improved = True
    while improved:
        improved = False
        for model in sorted({runs[name]["build"] for name in kept}):
            other = choose(runs, builds, wanted, banned | {model})
            if other and cost_of(runs, builds, other) < cost_of(runs, builds, kept):
                kept, improved = other, True
                banned.add(model)
                break

    left = sorted(name for name in runs if name not in kept)
    cpu = sum(runs[name]["cpu"] for name in kept)
    models = {runs[name]["build"] for name in kept}
    print(f"kept {len(kept)} runs ({cpu} s CPU) on {len(models)} models "
          f"({sum(builds[model] for model in models)} s CPU to build), left out {len(left)}")

    # Carry over the tests that the run itself left out, which it could not weigh
    skip = os.path.join(options.out, "skip.txt")
    earlier = sorted({line.split()[0] for line in open(skip) if line.strip()}) \
        if os.path.isfile(skip) else []
    with open(options.write, "w") as handle:
        if earlier:
            handle.write(PARTIAL_HEADER + "# Left out before this choice, not run\n")
            handle.writelines(f"{name}\n" for name in earlier)
            handle.write("# Left out by this choice\n")
            print(f"carried over {len(earlier)} tests that the run left out")
        else:
            handle.write(HEADER)
        handle.writelines(f"{name}\n" for name in left)
    print(f"wrote {options.write}")


if __name__ == "__main__":
    main()
