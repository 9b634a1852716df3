#!/usr/bin/env bash
# Synthesized netlist of the whole block in Poppy
set -u
cd "$(dirname "$0")/.."
out=build/gate
netlist=build/synth/klt_isp.v
list=dv/gate/klt_gate_tb.f
limit=${GATESIM_TIME_LIMIT:-3600}
threads=${GATESIM_THREADS:-2}

fail() {
  echo "FAIL: $*"
  exit 1
}

command -v poppy >/dev/null || fail "poppy is not installed"
[[ -n "${FLOW_HOME:-}" ]] || fail "FLOW_HOME is not set, so the ASAP7 cell models cannot be found"
[[ -s "$netlist" ]] || fail "no netlist at $netlist, run make synth first"

# Refuse a netlist older than the design it stands for
source tools/libs.sh
mapfile -t sources < <(expand_list rtl/klt_isp.f)
for source in "${sources[@]}"; do
  [[ "$source" -nt "$netlist" ]] && fail "$source is newer than $netlist, run make synth again"
done
mkdir -p "$out"

# Run one testbench on the netlist from unknown state, without cell delays
run() {
  local name=$1
  shift
  echo "gatesim: $name, log in $out/$name.log"
  local start
  start=$(date +%s)
  timeout "$limit" poppy sim -f "$list" -nospecify --threads "$threads" "$@" >"$out/$name.log" 2>&1
  local rc=$?
  local elapsed=$(($(date +%s) - start))
  grep -E '^(summary|reset):' "$out/$name.log" | sed "s/^/gatesim: $name: /"
  if [[ $rc -eq 0 ]] && grep -qx 'PASS' "$out/$name.log"; then
    echo "gatesim: $name: PASS in $elapsed s"
    return 0
  fi
  [[ $rc -eq 124 ]] && echo "gatesim: $name: time-out after $limit s"
  grep -E 'ERROR|Error|error' "$out/$name.log" | head -n 10
  echo "gatesim: $name: FAIL (exit $rc after $elapsed s)"
  return 1
}

# Write the top-level vectors from the reference model
echo "gatesim: vectors from the reference model"
python3 dv/top/gen_vectors.py "$out/vectors" >"$out/vectors.log" 2>&1 ||
  fail "the vectors were not written ($out/vectors.log)"

status=0
run reset_from_x --top klt_gate_reset_tb --seed 1 || status=1
run top_frames_nv12 --top klt_top_tb --seed 101 \
  +TEST=frames +VEC="$out/vectors/frames_nv12" +SEED=101 || status=1
[[ $status -eq 0 ]] || fail "gate-level simulation of $netlist"
echo "gatesim: PASS, $netlist leaves reset known and passes top_frames_nv12"
