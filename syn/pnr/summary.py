"""Unit layout summary from the flow's reports"""

import re
import sys
from pathlib import Path

# Period of the specified 333 MHz clock in ps, rounded down
CLOCK_PERIOD = 3000.0
SECTIONS = [("max", "WC"), ("min", "WC"), ("max", "BC"), ("min", "BC")]
HEADER = re.compile(
    r"^((max|min)_delay/(setup|hold) group \S+|Required Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$"
)
ENDPOINT = re.compile(r"^(\S+) \(\S+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
THROUGH = re.compile(r"^path (\S+) (\S+) (\S+) (\S+)$")
GAP = re.compile(
    r"^Warning: There (?:is|are) (\d+) (input ports? missing set_input_delay|"
    r"output ports? missing set_output_delay|unconstrained endpoints?)\.$"
)
GAP_LABELS = {
    "input": "input ports without both delays",
    "output": "output ports without both delays",
    "unconstrained": "unconstrained endpoints",
}
MACRO = re.compile(r"^\s*fake(ram|regfile)\w*\s+\S")


class ReportError(Exception):
    pass


def read_slack(text, path, number):
    if text == "none":
        return None
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"{path}:{number}: unparsed slack {text}") from None


def read_unit_report(path):
    """Cells, worst slack per delay and corner, unrouted nets, port-to-port paths
    and the ports and endpoints that the constraints leave untimed"""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    figures = {"slack": {}, "violated": set(), "clocks": {}, "paths": []}
    section = None
    gap = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = " ".join(raw.split())
        if not line:
            continue
        if line == "constraints":
            figures["gaps"] = {}
            section = "constraints"
            continue
        if section == "constraints":
            found = GAP.match(line)
            if found:
                gap = found.group(2).split()[0]
                figures["gaps"][gap] = (int(found.group(1)), [])
            elif gap and raw.startswith("  ") and len(raw.split()) == 1:
                figures["gaps"][gap][1].append(line)
            else:
                raise ReportError(f"{path}:{number}: unparsed line: {line}")
            continue
        found = re.match(r"^(cells|unrouted|through) (\d+)$", line)
        if found:
            figures[found.group(1)] = int(found.group(2))
            section = None
            continue
        found = re.match(r"^clock (\S+) (\S+)$", line)
        if found:
            try:
                figures["clocks"][found.group(1)] = float(found.group(2))
            except ValueError:
                raise ReportError(f"{path}:{number}: unparsed period {found.group(2)}") from None
            section = None
            continue
        found = re.match(r"^section (max|min) (WC|BC)$", line)
        if found:
            section = (found.group(1), found.group(2))
            figures["slack"].setdefault(section, None)
            continue
        if section and HEADER.match(line):
            continue
        found = THROUGH.match(line)
        if found:
            start, end = found.group(1), found.group(2)
            setup = read_slack(found.group(3), path, number)
            hold = read_slack(found.group(4), path, number)
            figures["paths"].append((start, end, setup, hold))
            section = None
            continue
        found = ENDPOINT.match(line)
        if section and found:
            slack = float(found.group(4))
            worst = figures["slack"][section]
            figures["slack"][section] = slack if worst is None else min(worst, slack)
            # Take a miss from its tag, because one under 0.05 ps prints as 0.0
            if found.group(5) == "VIOLATED":
                figures["violated"].add(section)
            continue
        raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for key in ("cells", "unrouted", "through", "gaps"):
        if key not in figures:
            raise ReportError(f"{path}: no {'constraints' if key == 'gaps' else key} line")
    for gap, (count, names) in figures["gaps"].items():
        if count != len(names):
            raise ReportError(f"{path}: {count} {GAP_LABELS[gap]} counted, {len(names)} listed")
    if len(figures["paths"]) != figures["through"]:
        raise ReportError(f"{path}: {figures['through']} port-to-port paths counted, {len(figures['paths'])} listed")
    if figures["clocks"].get("clk") is None:
        raise ReportError(f"{path}: no period of the clock clk")
    for section in SECTIONS:
        if figures["slack"].get(section) is None:
            raise ReportError(f"{path}: no path in section {' '.join(section)}")
    return figures


def count_drc(reports, logs):
    """Violations left by the router, from its report and its last count"""
    report = reports / "5_route_drc.rpt"
    if not report.is_file():
        raise ReportError(f"missing {report}")
    listed = sum(1 for line in report.read_text().splitlines() if line.startswith("violation type:"))
    log = logs / "5_2_route.log"
    if not log.is_file():
        raise ReportError(f"missing {log}")
    counts = re.findall(r"Number of violations = (\d+)\.", log.read_text())
    if not counts:
        raise ReportError(f"{log}: no count of violations")
    if int(counts[-1]) != listed:
        raise ReportError(f"{report} lists {listed} violations, the route log ends with {counts[-1]}")
    return listed


def count_wiring(reports):
    """Opens, dead ends, rings and joints of the routed wires"""
    report = reports / "6_wiring.rpt"
    line = read_first_line(report)
    found = re.match(r"^wiring (\d+)$", line)
    if not found:
        raise ReportError(f"{report}: unparsed line: {line}")
    return int(found.group(1))


def count_macros(netlist):
    """RAM macro instances of the routed netlist"""
    if not netlist.is_file():
        raise ReportError(f"missing {netlist}")
    return sum(1 for line in netlist.read_text().splitlines() if MACRO.match(line))


def read_first_line(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    text = path.read_text().strip()
    if not text:
        raise ReportError(f"{path} is empty")
    return text.splitlines()[0]


def route_note(out, unit):
    """The router's count, where a later report is missing"""
    top = f"klt_{unit}_pnr"
    flow = out / unit / "flow"
    try:
        drc = count_drc(flow / "reports" / "asap7" / top / "base", flow / "logs" / "asap7" / top / "base")
    except ReportError:
        return ""
    return f" (the router left {drc} DRC violations)"


def summarize(out, unit):
    top = f"klt_{unit}_pnr"
    flow = out / unit / "flow"
    reports = flow / "reports" / "asap7" / top / "base"
    logs = flow / "logs" / "asap7" / top / "base"
    figures = read_unit_report(reports / "6_unit.rpt")
    drc = count_drc(reports, logs)
    wiring = count_wiring(reports)
    macros = count_macros(flow / "results" / "asap7" / top / "base" / "6_final.v")
    runtime = read_first_line(out / unit / "runtime.txt")
    if not runtime.isdigit():
        raise ReportError(f"{out / unit / 'runtime.txt'}: unparsed line: {runtime}")
    equivalence = read_first_line(out / unit / "equivalence.txt")
    problems = []
    for clock, period in figures["clocks"].items():
        if period != CLOCK_PERIOD:
            problems.append(f"clock {clock} has a period of {period:g} ps, not {CLOCK_PERIOD:g} ps")
    for (delay, corner), slack in figures["slack"].items():
        kind = "setup" if delay == "max" else "hold"
        if slack < 0:
            problems.append(f"{kind} slack {slack} ps at {corner}")
        elif (delay, corner) in figures["violated"]:
            problems.append(f"{kind} slack below 0 ps at {corner}, printed as {slack}")
    if drc:
        problems.append(f"{drc} DRC violations")
    if figures["unrouted"]:
        problems.append(f"{figures['unrouted']} unrouted nets")
    if wiring:
        problems.append(f"{wiring} wiring faults (opens, dead ends, rings or joints)")
    for gap, (count, names) in figures["gaps"].items():
        shown = " ".join(names[:4]) + (" .." if count > 4 else "")
        problems.append(f"{count} {GAP_LABELS[gap]} ({shown})")
    if not equivalence.startswith("pass"):
        problems.append(f"equivalence {equivalence}")
    row = (
        f"{unit:9} {figures['cells']:>8} {macros:>7} {figures['slack'][('max', 'WC')]:>10.1f} "
        f"{figures['slack'][('min', 'BC')]:>10.1f} {drc:>5} {figures['unrouted']:>9} {wiring:>7} "
        f"{int(runtime):>8}  {equivalence.split(',')[0]}"
    )
    return row, problems, figures["paths"]


def worst(first, second):
    if first is None:
        return second
    if second is None:
        return first
    return min(first, second)


def group_paths(paths):
    """Port-to-port paths grouped by start and end bus"""
    groups = {}
    for start, end, setup, hold in paths:
        key = (re.sub(r"\[\d+\]", "[*]", start), re.sub(r"\[\d+\]", "[*]", end))
        count, worst_setup, worst_hold = groups.get(key, (0, None, None))
        groups[key] = (count + 1, worst(worst_setup, setup), worst(worst_hold, hold))
    return sorted(groups.items(), key=lambda item: (item[0][1], item[0][0]))


def slack_text(slack):
    return "-" if slack is None else f"{slack:.1f}"


def main():
    out = Path(sys.argv[1])
    units = sys.argv[2:]
    print(f"pnr: routed figures, setup at WC and hold at BC in ps, clock period {CLOCK_PERIOD:g} ps")
    print(f"{'unit':9} {'cells':>8} {'macros':>7} {'setup WC':>10} {'hold BC':>10} {'DRC':>5} {'unrouted':>9} "
          f"{'wiring':>7} {'time s':>8}  equivalence")
    failed = []
    through = {}
    for unit in units:
        try:
            row, problems, paths = summarize(out, unit)
        except ReportError as error:
            print(f"{unit:9} FAIL: {error}{route_note(out, unit)}")
            failed.append(unit)
            continue
        print(row + ("" if not problems else "  FAIL: " + ", ".join(problems)))
        if problems:
            failed.append(unit)
        through[unit] = paths

    # List the paths from an input port to an output port
    with_paths = [unit for unit, paths in through.items() if paths]
    print(f"pnr: {len(with_paths)} of {len(through)} units have paths from an input port to an "
          f"output port with no register between them")
    for unit in with_paths:
        groups = group_paths(through[unit])
        print(f"  {unit}: {len(through[unit])} port pairs in {len(groups)} groups, "
              f"worst setup slack at WC and hold slack at BC in ps")
        for (start, end), (count, setup, hold) in groups:
            pairs = "1 pair" if count == 1 else f"{count} pairs"
            print(f"    {start} -> {end}  {pairs}, setup {slack_text(setup)}, hold {slack_text(hold)}")
    if failed:
        print(f"pnr: {len(failed)} of {len(units)} units fail: {' '.join(failed)}")
        return 1
    print(f"pnr: all {len(units)} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
