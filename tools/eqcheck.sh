#!/usr/bin/env bash
# Routed netlist of one unit against its RTL with eqcheck
set -u
cd "$(dirname "$0")/.."
unit=${1:?usage: tools/eqcheck.sh UNIT}
top=klt_${unit}_pnr
dir=build/pnr/$unit
routed=$dir/flow/results/asap7/$top/base/6_final.v
stages=$dir/synth/stages
budget=${EQ_BUDGET_S:-1800}
result=$dir/equivalence.txt

fail() {
  echo "eq: $unit: FAIL, $*"
  echo "fail: $*" >"$result"
  exit 1
}

command -v eqcheck >/dev/null || fail "eqcheck is not installed"
[[ -s "$routed" ]] || fail "no routed netlist at $routed"
[[ -d "$stages" ]] || fail "no synthesis stages at $stages"
source tools/libs.sh

[[ -s "$dir/synth/sources.txt" ]] || fail "no copy of the synthesized sources in $dir/synth"
mapfile -t sources < <(sed "s|^|$dir/synth/src/|" "$dir/synth/sources.txt")

# Lay out the inputs one folder below the real working folder
work=$(realpath -m "$dir/eq")
rm -rf "$work"
mkdir -p "$work/in"
cp "$routed" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# Write the reference from the RTL
echo "eq: $unit: reference from the RTL"
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top "$top" "${lib_args[@]}" -o "$work/in/ref.v" \
  --findings "$work/in/ref.found" "${sources[@]}" >"$work/ref.log" 2>&1 ||
  fail "the reference was not written ($work/ref.log)"

# Refuse an undriven net, which the RTL never has and a stale wrapper can
if grep -qE '^undriven[[:space:]]' "$work/in/ref.found"; then
  grep -E '^undriven[[:space:]]' "$work/in/ref.found" | head -n 5
  fail "undriven nets in the reference ($work/in/ref.found)"
fi

# Let an x of the RTL take any value only where the findings show one
golden_x=free
if grep -qE '^(x|full_case|parallel_case)[[:space:]]' "$work/in/ref.found"; then
  golden_x=dont_care
  echo "eq: $unit: the RTL leaves values open, golden_x: dont_care"
  grep -E '^(x|full_case|parallel_case)[[:space:]]' "$work/in/ref.found" | head -n 5
fi

# Write the job
lib_list=$(printf "'%s', " "${libs[@]}")
cat >"$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $budget
report_json: report.json
log_file: eqcheck.log
EOF

# Prove the routed netlist
echo "eq: $unit: proving the routed netlist, log in $work/eqcheck.log"
start=$(date +%s)
(cd "$work" && eqcheck --config job.yaml >run.out 2>&1)
rc=$?
elapsed=$(($(date +%s) - start))
tail -n 3 "$work/run.out" | sed "s/^/eq: $unit: /"
[[ $rc -eq 0 ]] || fail "not proved (exit $rc after $elapsed s, $work/run.out)"
echo "pass, ${elapsed} s" >"$result"
echo "eq: $unit: PASS, routed netlist equal to the RTL in $elapsed s"
