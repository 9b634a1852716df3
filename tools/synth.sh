#!/usr/bin/env bash
# Full-design synthesis and timing with gatesyn
set -u
cd "$(dirname "$0")/.."
out=build/synth
top=klt_isp
design_list=rtl/klt_isp.f
constraints=syn/klt_isp.sdc
threads=${SYNTH_THREADS:-$(nproc)}
mkdir -p "$out"

fail() {
  echo "FAIL: $*"
  exit 1
}

command -v gatesyn >/dev/null || fail "gatesyn is not installed"
[[ -f "$constraints" ]] || fail "no constraints at $constraints"

source tools/libs.sh
mapfile -t sources < <(expand_list "$design_list")
[[ ${#sources[@]} -gt 0 ]] || fail "no sources in $design_list"
for source in "${sources[@]}"; do
  [[ -f "$source" ]] || fail "missing source $source"
done
echo "synth: $top from ${#sources[@]} files, constraints $constraints, $threads threads"

# List the instances of the top level, by which the summary names units
top_instances "rtl/$top.sv" >"$out/instances.txt" || fail "cannot read the instances of rtl/$top.sv"
grep -qv ' -$' "$out/instances.txt" || fail "rtl/$top.sv instantiates no unit"

# Write the run script
script=$out/synth.tcl
{
  echo "set_thread_count $threads"
  for lib in "${libs[@]}"; do
    echo "read_liberty {$lib}"
  done
  echo "set_dont_use {${dont_use[*]}}"
  echo "set_design_rules -same_polarity"
  echo "set_memory_limit $memory_limit"
  echo "read_rtl -top $top {${sources[*]}}"
  echo "read_sdc $constraints"
  echo "set_max_fanout 24 [current_design]"
  # Aim at 80% of the period. gatesyn trades spare time for area, so without
  # an aim every path comes out just fast enough by its layout estimate, and
  # the timing by fan-out finds some of them short. The clock, the
  # constraints and both reported slacks stay at the full period.
  echo "set_layout_estimate -figures {pin_trees 4 aim 0.8}"
  echo "set_register_copies -max_fanout 32"
  echo "synthesize"
  echo "report_results > $out/results.rpt"
  echo "report_cell_usage > $out/cells.rpt"
  echo "report_memories > $out/memories.rpt"
  echo "report_estimate -path_count 4 > $out/estimate.rpt"
  echo "report_checks -path_count 10 -format end > $out/worst_ends.rpt"
  echo "report_checks -path_count 10 > $out/worst_paths.rpt"
  echo "report_checks -slack_max 0 -path_count 1000000 -format end > $out/failing_ends.rpt"
  echo "report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count 1000000 -format end > $out/through_ends.rpt"
  echo "set out $out"
  cat <<'EOF'

# Name a register or port by its bus, without bit, cell tag or pin
proc bus_name {name} {
  regsub {\$_[A-Za-z0-9_]+_/[A-Za-z]+$} $name {} name
  regsub {/[A-Za-z]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

# Group the failing endpoints by start and end bus
set groups [dict create]
set ends [open $out/failing_ends.rpt r]
while {[gets $ends line] >= 0} {
  if {$line eq "no path is found"} {
    continue
  }
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
    error "unparsed line in failing_ends.rpt: $line"
  }
  set key [list [bus_name $start] [bus_name $end]]
  if {[dict exists $groups $key]} {
    lassign [dict get $groups $key] worst count worst_end
    incr count
    if {$slack < $worst} {
      set worst $slack
      set worst_end $end
    }
    dict set groups $key [list $worst $count $worst_end]
  } else {
    dict set groups $key [list $slack 1 $end]
  }
}
close $ends

# Write one line and the worst path of each group
set rows {}
dict for {key value} $groups {
  lappend rows [concat $value $key]
}
set table [open $out/failing_groups.txt w]
close [open $out/failing_group_paths.rpt w]
foreach row [lsort -real -index 0 $rows] {
  lassign $row worst count worst_end start_bus end_bus
  puts $table "$worst $count $start_bus $end_bus"
  report_checks -to [list $worst_end] >> $out/failing_group_paths.rpt
}
close $table
EOF
  echo "write_netlist $out/$top.v"
} >"$script"

# Run synthesis
rm -f "$out"/*.rpt "$out"/failing_groups.txt "$out/$top.v" "$out/run.json" "$out/constraints.log"
echo "synth: running gatesyn, log in $out/synth.log"
start=$(date +%s)
gatesyn --run-record "$out/run.json" "$script" >"$out/synth.log" 2>&1
rc=$?
elapsed=$(($(date +%s) - start))
echo "synth: gatesyn ended with exit code $rc after $elapsed s"
grep -E '^(ERROR|Warning): ' "$out/synth.log" | cut -c1-160 | sort | uniq -c | sort -rn | head -n 20
[[ $rc -eq 0 ]] || fail "synthesis did not complete (exit $rc, $out/synth.log)"

# Refuse constraints that did not apply
if grep -q 'SDC-002' "$out/synth.log"; then
  grep 'SDC-002' "$out/synth.log"
  fail "a constraint did not apply ($out/synth.log)"
fi

# Check every report section
for report in results.rpt cells.rpt memories.rpt estimate.rpt worst_ends.rpt worst_paths.rpt \
  "$top.v"; do
  [[ -s "$out/$report" ]] || fail "$out/$report is missing or empty"
done
for report in failing_ends.rpt failing_groups.txt failing_group_paths.rpt through_ends.rpt; do
  [[ -f "$out/$report" ]] || fail "$out/$report is missing"
done

# Check the port delays and the endpoints of the netlist with laypnr's
# check_setup, because gatesyn times no hold and cannot see a missing minimum
# delay, and its report_checks takes -unconstrained without effect
command -v laypnr >/dev/null || fail "laypnr is not installed, so the constraints cannot be checked"
check=$out/constraints.tcl
{
  for lib in "${libs[@]}"; do
    echo "read_liberty {$lib}"
  done
  echo "read_verilog $out/$top.v"
  echo "link_design $top"
  echo "read_sdc $constraints"
  echo "check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints > $out/constraints.rpt"
  echo "set channel [open $out/clocks.rpt w]"
  echo 'foreach clock [all_clocks] {'
  echo '  puts $channel "clock [get_property $clock name] [get_property $clock period]"'
  echo '}'
  echo 'close $channel'
} >"$check"
echo "synth: checking the port delays, endpoints and clock periods with laypnr, log in $out/constraints.log"
laypnr -exit "$check" >"$out/constraints.log" 2>&1 || fail "the constraint check did not complete ($out/constraints.log)"
[[ -f "$out/constraints.rpt" ]] || fail "$out/constraints.rpt is missing"
[[ -s "$out/clocks.rpt" ]] || fail "$out/clocks.rpt is missing or empty"

# Summarize and judge the slack
python3 - "$out" "$elapsed" <<'EOF'
import re
import sys

out, elapsed = sys.argv[1], sys.argv[2]
# Period of the specified 333 MHz clock in ps, rounded down
period = 3000
ports = [
    ("s_axis_", "ingress"), ("m_axi_", "dma"), ("fault_", "safety"), ("irq", "safety"),
    ("p", "regs"),
]


def unit_of(name):
    if "." in name:
        head = name.split(".")[0]
        if head not in instances:
            stop(f"{name} lies in {head}, which is no instance of the top level")
        return instances[head]
    if "$" in name:
        return "top"
    for prefix, unit in ports:
        if name.startswith(prefix):
            return unit
    return "port"


def stop(message):
    print(f"FAIL: {message}")
    sys.exit(1)


# Name each instance of the top level by its unit, or by its module where
# it is no unit (the reset synchronizer)
instances = {}
for line in open(f"{out}/instances.txt"):
    instance, module, unit = line.split()
    instances[instance] = unit if unit != "-" else module.removeprefix("klt_")

# Read the results
figures = {}
for line in open(f"{out}/results.rpt"):
    found = re.match(r"^(cells|registers|area|worst slack|total negative slack) (\S+)$", line)
    if found:
        figures[found.group(1)] = found.group(2)
for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
    if key not in figures:
        stop(f"no '{key}' line in results.rpt")
log = open(f"{out}/synth.log").read()
estimate = re.search(r"\[FLOW-040\] (.*)", log)
if not estimate:
    stop("no FLOW-040 result note in synth.log")

missed = re.search(r"the clock of (\d+) ps is missed by (\d+) ps", estimate.group(1))
met = re.search(r"the clock of (\d+) ps is met with (\d+) ps to spare", estimate.group(1))
if missed:
    estimate_slack = -int(missed.group(2))
elif met:
    estimate_slack = int(met.group(2))
else:
    stop(f"unparsed FLOW-040 note: {estimate.group(1)}")

# Read the clock periods of the constraints
clocks = {}
for line in open(f"{out}/clocks.rpt"):
    found = re.match(r"^clock (\S+) ([0-9.]+)$", line.strip())
    if not found:
        stop(f"unparsed line in clocks.rpt: {line.strip()}")
    clocks[found.group(1)] = float(found.group(2))
if "clk" not in clocks:
    stop("clocks.rpt gives no period of the clock clk")

print(f"synth: results at the slow corner (ASAP7 RVT SS), clock period {period} ps")
print(f"  cells                 {figures['cells']}")
print(f"  registers             {figures['registers']}")
print(f"  area                  {figures['area']} um2")
print(f"  worst setup slack     {figures['worst slack']} ps (ideal clock, wires by fan-out)")
print(f"  total negative slack  {figures['total negative slack']} ps")
print(f"  layout estimate       {estimate_slack} ps slack (estimated wires, clock tree and port buffers)")

# List the ten worst endpoints
pattern = re.compile(r"^Endpoint (\S+), slack (\S+), from (\S+)$")
print("synth: ten worst endpoints")
print(f"  {'slack ps':>10}  {'unit':8}  start -> end")
rows = 0
for line in open(f"{out}/worst_ends.rpt"):
    if not line.strip() or line.startswith("#"):
        continue
    found = pattern.match(line.strip())
    if not found:
        stop(f"unparsed line in worst_ends.rpt: {line.strip()}")
    end, slack, start = found.groups()
    print(f"  {float(slack):10.1f}  {unit_of(end):8}  {start} -> {end}")
    rows += 1
if rows == 0:
    stop("worst_ends.rpt lists no endpoint")

# List the failing groups
failing = 0
groups = []
for line in open(f"{out}/failing_ends.rpt"):
    if line.strip() and not line.startswith("#") and line.strip() != "no path is found":
        failing += 1
for line in open(f"{out}/failing_groups.txt"):
    worst, count, start, end = line.split()
    groups.append((float(worst), int(count), start, end))
if failing and not groups:
    stop("failing endpoints were not grouped")
if failing:
    print(f"synth: {failing} failing endpoints in {len(groups)} groups, worst path of each in failing_group_paths.rpt")
    print(f"  {'worst ps':>10}  {'ends':>5}  {'unit':8}  start -> end")
    for worst, count, start, end in groups:
        print(f"  {worst:10.1f}  {count:5d}  {unit_of(end):8}  {start} -> {end}")

# List the outputs that an input port reaches with no register between them
through = {}
for line in open(f"{out}/through_ends.rpt"):
    line = line.strip()
    if not line or line.startswith("#") or line == "no path is found":
        continue
    found = pattern.match(line)
    if not found:
        stop(f"unparsed line in through_ends.rpt: {line}")
    end, slack, start = found.groups()
    key = (re.sub(r"\[\d+\]", "[*]", start), re.sub(r"\[\d+\]", "[*]", end))
    count, worst = through.get(key, (0, None))
    through[key] = (count + 1, float(slack) if worst is None else min(worst, float(slack)))
ends = sum(count for count, _ in through.values())
print(f"synth: {ends} output ports are reached from an input port with no register between them")
if ends:
    print(f"  {'worst ps':>10}  {'ends':>5}  start -> end")
for (start, end), (count, worst) in sorted(through.items(), key=lambda item: item[0][1]):
    print(f"  {worst:10.1f}  {count:5d}  {start} -> {end}")

# List the ports without both delays and the endpoints without a check
gap_pattern = re.compile(
    r"^Warning: There (?:is|are) (\d+) (input ports? missing set_input_delay|"
    r"output ports? missing set_output_delay|unconstrained endpoints?)\.$"
)
gap_labels = {
    "input": "input ports that lack a minimum or a maximum delay",
    "output": "output ports that lack a minimum or a maximum delay",
    "unconstrained": "endpoints without a timing check",
}
gaps = {}
kind = None
for line in open(f"{out}/constraints.rpt"):
    line = line.rstrip("\n")
    if not line.strip():
        continue
    found = gap_pattern.match(line)
    if found:
        kind = found.group(2).split()[0]
        gaps[kind] = (int(found.group(1)), [])
    elif kind and line.startswith("  ") and len(line.split()) == 1:
        gaps[kind][1].append(line.strip())
    else:
        stop(f"unparsed line in constraints.rpt: {line}")
for kind, (count, names) in gaps.items():
    if count != len(names):
        stop(f"constraints.rpt counts {count} {gap_labels[kind]} and lists {len(names)}")
if gaps:
    for kind, (count, names) in gaps.items():
        print(f"synth: {count} {gap_labels[kind]}")
        for name in names:
            print(f"  {name}")
else:
    print("synth: every port has a minimum and a maximum delay, and every endpoint is timed")

print(f"synth: synthesis took {elapsed} s")
if figures["worst slack"] == "none":
    stop("no path was timed")
problems = []
if float(figures["worst slack"]) < 0 or estimate_slack < 0:
    problems.append(f"setup slack {figures['worst slack']} ps, {estimate_slack} ps by the layout estimate, "
                    f"at the {period} ps clock")
if gaps:
    problems.append(f"the constraints leave ports or endpoints untimed ({out}/constraints.rpt)")
for clock, clock_period in sorted(clocks.items()):
    if clock_period != period:
        problems.append(f"the clock {clock} has a period of {clock_period:g} ps, not {period} ps")
if problems:
    stop(", and ".join(problems))
print(f"synth: PASS, every path meets the {period} ps clock, and every port and endpoint is constrained")
EOF
