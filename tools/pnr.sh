#!/usr/bin/env bash
# Unit-by-unit layout with gatesyn and laypnr
set -u
cd "$(dirname "$0")/.."
root=$PWD
out=build/pnr
design_list=rtl/klt_isp.f
constraints=syn/klt_isp.sdc
config=syn/pnr/config.mk
cores=${NUM_CORES:-4}
default_units=(ingress hdr frontend shading tone green cdiff color tnr stats dma regs safety)
read -r -a units <<<"${PNR_UNITS:-${default_units[*]}}"
[[ $# -gt 0 ]] && units=("$@")

fail() {
  echo "FAIL: $*"
  exit 1
}

for tool in gatesyn laypnr eqcheck yosys; do
  command -v "$tool" >/dev/null || fail "$tool is not installed"
done

source tools/libs.sh

# Refuse a unit of the top level that has no wrapper or is not in the list
mapfile -t top_units < <(top_instances rtl/klt_isp.sv | awk '$3 != "-" { print $3 }')
[[ ${#top_units[@]} -gt 0 ]] || fail "rtl/klt_isp.sv instantiates no unit"
for unit in "${top_units[@]}"; do
  [[ -f "syn/pnr/klt_${unit}_pnr.sv" ]] || fail "rtl/klt_isp.sv instantiates $unit, which has no wrapper in syn/pnr/"
  [[ " ${default_units[*]} " == *" $unit "* ]] || fail "rtl/klt_isp.sv instantiates $unit, which the default unit list lacks"
done

# Refuse a wrapper that leaves a port of its unit open
check_wrapper() {
  local unit=$1 port missing=()
  while read -r port; do
    grep -qE "\.${port}[[:space:]]*\(" "syn/pnr/klt_${unit}_pnr.sv" || missing+=("$port")
  done < <(sed -n "/^module klt_${unit}\$/,/^);/p" "rtl/$unit/klt_$unit.sv" |
    grep -vE 'parameter|=|^module|import|^[[:space:]]*//|^[[:space:]]*[#()]' |
    sed -nE 's/.*[[:space:]]([A-Za-z_][A-Za-z0-9_]*),?[[:space:]]*$/\1/p')
  if [[ ${#missing[@]} -gt 0 ]]; then
    echo "pnr: $unit: the wrapper leaves these ports open: ${missing[*]}"
    return 1
  fi
}

# Synthesize one unit with its stages for the equivalence check
synthesize() {
  local unit=$1 top=klt_$1_pnr
  local dir=$out/$unit/synth
  rm -rf "$dir"
  mkdir -p "$dir"
  local sources
  mapfile -t sources < <(expand_list "$design_list")
  sources+=("syn/pnr/$top.sv")

  # Copy the sources, so that the reference of the equivalence check is
  # written from the same text while the tree moves on
  local source copies=()
  for source in "${sources[@]}"; do
    [[ -f "$source" ]] || fail "missing source $source"
    mkdir -p "$dir/src/$(dirname "$source")"
    cp "$source" "$dir/src/$source"
    copies+=("$dir/src/$source")
  done
  printf '%s\n' "${sources[@]}" >"$dir/sources.txt"
  {
    echo "set_thread_count $cores"
    for lib in "${libs[@]}"; do
      echo "read_liberty {$lib}"
    done
    echo "set_dont_use {${dont_use[*]}}"
    echo "set_design_rules -same_polarity"
    echo "set_memory_limit $memory_limit"
    echo "read_rtl -top $top {${copies[*]}}"
    echo "read_sdc $constraints"
    echo "synthesize -stages $dir/stages"
    echo "report_results > $dir/results.rpt"
    echo "write_netlist $dir/$top.v"
  } >"$dir/synth.tcl"
  echo "pnr: $unit: synthesis, log in $dir/synth.log"
  gatesyn "$dir/synth.tcl" >"$dir/synth.log" 2>&1 || return 1
  if grep -q 'SDC-002' "$dir/synth.log"; then
    grep 'SDC-002' "$dir/synth.log"
    return 1
  fi
  grep -o 'FLOW-040\] .*' "$dir/synth.log" | sed "s/^/pnr: $unit: /"
  [[ -s "$dir/$top.v" ]]
}

# Place and route one unit with the stock flow
layout() {
  local unit=$1 top=klt_$1_pnr
  local dir=$out/$unit
  rm -rf "$dir/flow"
  echo "pnr: $unit: layout on $cores cores, log in $dir/flow.log"
  local start
  start=$(date +%s)
  # The port delays refer to a virtual clock, which laypnr keeps aligned
  # with the clock tree from its step onwards
  make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/$config" \
    WORK_HOME="$root/$dir/flow" \
    DESIGN_NAME="$top" \
    SYNTH_NETLIST_FILES="$root/$dir/synth/$top.v" \
    OPENROAD_EXE="$(command -v laypnr)" \
    PRE_CTS_TCL="$root/tools/pnr_follow_tree.tcl" \
    POST_DETAIL_ROUTE_TCL="$root/tools/pnr_route_repair.tcl" \
    PRE_FINAL_REPORT_TCL="$root/tools/pnr_wiring.tcl" \
    NUM_CORES="$cores" \
    finish >"$dir/flow.log" 2>&1
  local rc=$?
  echo $(($(date +%s) - start)) >"$dir/runtime.txt"
  echo "pnr: $unit: layout ended with exit code $rc after $(cat "$dir/runtime.txt") s"
  return $rc
}

status=0
for unit in "${units[@]}"; do
  [[ -f "syn/pnr/klt_${unit}_pnr.sv" ]] || fail "no wrapper for unit $unit"
  rm -f "$out/$unit/runtime.txt" "$out/$unit/equivalence.txt"
  if ! check_wrapper "$unit" || ! synthesize "$unit"; then
    echo "pnr: $unit: FAIL, wrapper or synthesis ($out/$unit/synth/synth.log)"
    status=1
    continue
  fi
  if ! layout "$unit"; then
    echo "pnr: $unit: FAIL, layout ($out/$unit/flow.log)"
    tail -n 5 "$out/$unit/flow.log"
    status=1
    continue
  fi
  tools/eqcheck.sh "$unit" || status=1
done

# Judge every unit from the flow's reports
python3 syn/pnr/summary.py "$out" "${units[@]}" || status=1
[[ $status -eq 0 ]] || fail "layout of ${units[*]}"
echo "pnr: PASS, ${units[*]}"
