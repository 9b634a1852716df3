#!/usr/bin/env bash
# Unit size by module with gatesyn
set -u
cd "$(dirname "$0")/.."
unit=${U:-${1:-}}
design_list=rtl/klt_isp.f
threads=${SYNTH_THREADS:-4}

fail() {
  echo "FAIL: $*"
  exit 1
}

[[ -n "$unit" ]] || fail "name a unit, for example U=regs"
top=klt_${unit}_pnr
wrapper=syn/pnr/$top.sv
[[ -f "$wrapper" ]] || fail "no wrapper $wrapper for unit $unit"
out=build/size/$unit
command -v gatesyn >/dev/null || fail "gatesyn is not installed"
source tools/libs.sh

mapfile -t sources < <(expand_list "$design_list")
sources+=("$wrapper")
for source in "${sources[@]}"; do
  [[ -f "$source" ]] || fail "missing source $source"
done

# Write the run script, with every module kept and no constraints
mkdir -p "$out"
rm -f "$out"/*.rpt "$out/size.log"
{
  echo "set_thread_count $threads"
  for lib in "${libs[@]}"; do
    echo "read_liberty {$lib}"
  done
  echo "set_dont_use {${dont_use[*]}}"
  echo "set_design_rules -same_polarity"
  echo "set_memory_limit $memory_limit"
  echo "set_keep_hierarchy -all"
  echo "read_rtl -top $top {${sources[*]}}"
  echo "synthesize"
  echo "report_results > $out/results.rpt"
  echo "report_cell_usage > $out/cells.rpt"
} >"$out/size.tcl"

# Run synthesis
echo "size: $unit ($top) from ${#sources[@]} files without timing, log in $out/size.log"
start=$(date +%s)
gatesyn "$out/size.tcl" >"$out/size.log" 2>&1
rc=$?
echo "size: gatesyn ended with exit code $rc after $(($(date +%s) - start)) s"
[[ $rc -eq 0 ]] || fail "synthesis of $unit did not complete ($out/size.log)"
for report in results.rpt cells.rpt; do
  [[ -s "$out/$report" ]] || fail "$out/$report is missing or empty"
done

# Count cells and registers by module
python3 - "$out" "$top" "$seq_lib" <<'EOF'
import re
import sys

out, top, seq_lib = sys.argv[1:]


def stop(message):
    print(f"FAIL: {message}")
    sys.exit(1)


# Take flops and latches from the sequential library
registers_of = set()
cell = None
for line in open(seq_lib):
    found = re.match(r"^\s*cell\s*\(\s*(\S+?)\s*\)", line)
    if found:
        cell = found.group(1)
    elif cell and re.match(r"^\s*(ff|latch)\s*\(", line):
        registers_of.add(cell)
if not registers_of:
    stop(f"no flop or latch found in {seq_lib}")

# Read the cell usage of each module
modules = {}
order = []
total = None
module = None
in_submodules = False
for number, raw in enumerate(open(f"{out}/cells.rpt"), 1):
    line = raw.strip()
    if not line:
        continue
    found = re.match(r"^=== (.+) ===$", line)
    if found:
        name = found.group(1)
        in_submodules = False
        if name == "design hierarchy":
            module = None
            total = {"cells": 0}
            continue
        module = {"cells": 0, "registers": 0, "macros": 0, "children": {}, "listed": None}
        modules[name] = module
        order.append(name)
        continue
    found = re.match(r"^(\d+)\s+(\S+)\s+(\S.*)$", line)
    if found:
        count, area, what = int(found.group(1)), found.group(2), found.group(3)
        target = module if module is not None else total
        if target is None:
            stop(f"cells.rpt:{number}: line outside a module: {line}")
        if what in ("ports", "port bits"):
            continue
        if what == "cells":
            target["listed"] = count
            in_submodules = False
            continue
        if what == "submodules":
            in_submodules = True
            continue
        if module is None:
            if what == "cells" or " " in what:
                stop(f"cells.rpt:{number}: unparsed line: {line}")
            total["cells"] += count
            continue
        if in_submodules:
            module["children"][what] = module["children"].get(what, 0) + count
            continue
        if " " in what:
            stop(f"cells.rpt:{number}: unparsed line: {line}")
        module["cells"] += count
        if what in registers_of:
            module["registers"] += count
        if what.startswith("fake"):
            module["macros"] += count
        continue
    if re.match(r"^(Chip area for (top )?module|of which used for sequential)", line):
        continue
    stop(f"cells.rpt:{number}: unparsed line: {line}")

if top not in modules:
    stop(f"cells.rpt has no section for {top}")
for name, module in modules.items():
    if module["listed"] is not None and module["listed"] != module["cells"]:
        stop(f"{name}: {module['cells']} cells listed, the report sums {module['listed']}")
    for child in module["children"]:
        if child not in modules:
            stop(f"{name}: submodule {child} has no section in cells.rpt")


# Add up each module with everything below it
def below(name, seen=()):
    if name in seen:
        stop(f"{name} instantiates itself")
    module = modules[name]
    cells, registers, macros = module["cells"], module["registers"], module["macros"]
    for child, count in module["children"].items():
        child_cells, child_registers, child_macros = below(child, seen + (name,))
        cells += count * child_cells
        registers += count * child_registers
        macros += count * child_macros
    return cells, registers, macros


# Count the instances of each module
instances = {name: 0 for name in modules}


def visit(name, count):
    instances[name] += count
    for child, child_count in modules[name]["children"].items():
        visit(child, count * child_count)


visit(top, 1)

# Check against the totals of synthesis
cells, registers, macros = below(top)
results = {}
for line in open(f"{out}/results.rpt"):
    found = re.match(r"^(cells|registers) (\d+)$", line.strip())
    if found:
        results[found.group(1)] = int(found.group(2))
for key in ("cells", "registers"):
    if key not in results:
        stop(f"no '{key}' line in results.rpt")
if total is None or total["cells"] != cells:
    stop(f"the hierarchy sums {cells} cells, the report's total is {total and total['cells']}")
if results["cells"] != cells:
    stop(f"the hierarchy sums {cells} cells, synthesis reports {results['cells']}")
if results["registers"] != registers:
    stop(f"the hierarchy sums {registers} registers, synthesis reports {results['registers']}")

# Merge the variants of a module (m__hash, m$1, m$v1) and print its own cells,
# summed over every instance and without its submodules
merged = {}
for name in order:
    if instances[name] == 0:
        continue
    base = re.sub(r"(__[0-9a-f]+)?(\$v?\d+)?$", "", name)
    row = merged.setdefault(base, [0, 0, 0, 0])
    module = modules[name]
    row[0] += instances[name]
    row[1] += instances[name] * module["cells"]
    row[2] += instances[name] * module["registers"]
    row[3] += instances[name] * module["macros"]
print(f"size: {top} by module, each summed over its instances without its submodules")
print(f"  {'module':28} {'instances':>9} {'cells':>9} {'registers':>9} {'macros':>6}")
for base, (count, module_cells, module_registers, module_macros) in sorted(
        merged.items(), key=lambda item: -item[1][1]):
    print(f"  {base:28} {count:>9} {module_cells:>9} {module_registers:>9} {module_macros:>6}")
print(f"size: {top} total {cells} cells, {registers} registers, {macros} macros")
EOF
