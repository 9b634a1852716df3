#!/usr/bin/env bash
# Line and branch coverage with Verilator
set -u
cd "$(dirname "$0")/.."
out=build/cov
jobs=${JOBS:-$(nproc)}
limit=${COV_TIME_LIMIT:-900}
# Compile the models without optimization, because the builds take minutes and the runs seconds
vflags=(--binary --timing --assert --coverage-line --coverage-user --x-initial unique
  -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
start=$(date +%s)
mkdir -p "$out/build" "$out/run" "$out/gen"

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL: $tool is not installed"
    exit 1
  fi
done
echo "coverage: $(verilator --version)"

lists=(dv/lists/*.tests)
if [[ ! -e "${lists[0]}" ]]; then
  echo "FAIL: no test lists in dv/lists"
  exit 1
fi

# Collect the generators and the passing sv tests
grep -hv '^\s*\(#\|$\)' "${lists[@]}" >"$out/all.lines"
awk '$1 == "gen"' "$out/all.lines" >"$out/gen.lines"
awk '$1 == "sv" && $7 == "pass"' "$out/all.lines" >"$out/tests.lines"
awk '$1 == "sv" && $7 != "pass" {print $2 " (" $7 ")"}' "$out/all.lines" >"$out/left_out.txt"
awk '{print $3 " " $4}' "$out/tests.lines" | sort -u >"$out/pairs.lines"
if [[ ! -s "$out/tests.lines" ]]; then
  echo "FAIL: no sv test is marked pass"
  exit 1
fi
echo "coverage: $(wc -l <"$out/tests.lines") tests on $(wc -l <"$out/pairs.lines") builds, $jobs jobs"

# Add the whole design with its checkers, run for no time, as the list of points
inventory_list="$out/inventory.f"
printf '%s\n' '-f rtl/klt_isp_sim.f' '-f rtl/klt_isp_chk.f' >"$inventory_list"
echo "$inventory_list klt_isp" >>"$out/pairs.lines"

build_one() {
  local out=$1 list=$2 top=$3
  shift 3
  local name
  name=$(echo "${list}_$top" | tr '/.' '__')
  local dir="$out/build/$name"
  mkdir -p "$dir"
  rm -f "$dir/obj/sim"
  if verilator "$@" -j 2 --top-module "$top" -f "$list" --Mdir "$dir/obj" -o sim \
    >"$dir/build.log" 2>&1; then
    echo "BUILT $list $top"
  else
    echo "FAIL build $list $top: $(grep -m1 -E '%Error|error:' "$dir/build.log")"
  fi
}
export -f build_one

# Run the generators beside the builds
(
  while read -r kind name script rest; do
    # shellcheck disable=SC2086
    if python3 "$script" $rest >"$out/gen/$name.log" 2>&1; then
      echo "GEN $name"
    else
      echo "FAIL generator $name ($out/gen/$name.log)"
    fi
  done <"$out/gen.lines" >"$out/gen.results"
) &
gen_pid=$!

echo "coverage: building"
tr '\n' '\0' <"$out/pairs.lines" |
  xargs -0 -P "$jobs" -I{} bash -c 'build_one "$0" $1 "${@:2}"' "$out" {} "${vflags[@]}" |
  tee "$out/build.results"
wait "$gen_pid"
cat "$out/gen.results"
echo "coverage: builds and generators done after $(($(date +%s) - start)) s"

run_one() {
  local out=$1 limit=$2
  local kind=$3 name=$4 list=$5 top=$6 seed=$7 init=$8
  shift 8
  shift
  local bname dir log
  bname=$(echo "${list}_$top" | tr '/.' '__')
  dir="$out/run/$name"
  log="$dir/sim.log"
  rm -rf "$dir"
  mkdir -p "$dir"
  if [[ ! -x "$out/build/$bname/obj/sim" ]]; then
    echo "FAIL $name (no Verilator build of $list $top)"
    return
  fi
  local reset=0
  if [[ "$init" == rand:* ]]; then
    reset=2
  elif [[ "$init" != x ]]; then
    echo "FAIL $name (bad INIT field '$init')"
    return
  fi
  timeout "$limit" "$out/build/$bname/obj/sim" "+verilator+seed+$seed" \
    "+verilator+rand+reset+$reset" "+verilator+coverage+file+$dir/coverage.dat" "$@" \
    >"$log" 2>&1
  local rc=$?
  if [[ $rc -eq 0 ]] && grep -qx 'PASS' "$log" && [[ -s "$dir/coverage.dat" ]]; then
    echo "PASS $name"
  elif [[ $rc -eq 124 ]]; then
    echo "FAIL $name (time-out after ${limit}s, $log)"
  else
    echo "FAIL $name (exit $rc, $log: $(grep -m1 -E '%Error|%Fatal|Error|error' "$log"))"
  fi
}
export -f run_one

# Run every passing test, and the design for no time
echo "coverage: running"
tr '\n' '\0' <"$out/tests.lines" |
  xargs -0 -P "$jobs" -I{} bash -c 'run_one "$0" "$1" $2' "$out" "$limit" {} |
  tee "$out/run.results"
inventory="$out/build/$(echo "${inventory_list}_klt_isp" | tr '/.' '__')"
rm -f "$out/inventory.dat"
if [[ -x "$inventory/obj/sim" ]]; then
  if ! timeout 120 "$inventory/obj/sim" "+verilator+coverage+file+$out/inventory.dat" \
    >"$out/inventory.log" 2>&1; then
    echo "FAIL inventory run ($out/inventory.log)"
  fi
fi
echo "coverage: runs done after $(($(date +%s) - start)) s"

# Merge and report
args=(--inventory "$out/inventory.dat" --exclusions dv/coverage/exclusions.txt
  --design rtl/klt_isp.f --checkers rtl/klt_isp_chk.f --out "$out" --target 90)
for dat in "$out"/run/*/coverage.dat; do
  name=$(basename "$(dirname "$dat")")
  grep -qx "PASS $name" "$out/run.results" && args+=(--data "$dat")
done
python3 scripts/coverage_report.py "${args[@]}"
report=$?

# Gather the failures
failures=$(cat "$out/build.results" "$out/gen.results" "$out/run.results" | grep -c '^FAIL')
if [[ ! -s "$out/inventory.dat" ]]; then failures=$((failures + 1)); fi
if [[ -s "$out/left_out.txt" ]]; then
  echo "tests left out because their lists do not mark them pass:"
  sed 's/^/  /' "$out/left_out.txt"
fi
if [[ $failures -gt 0 ]]; then
  echo "failures of the coverage run:"
  cat "$out/build.results" "$out/gen.results" "$out/run.results" | grep '^FAIL' | sed 's/^/  /'
  [[ -s "$out/inventory.dat" ]] || echo "  FAIL inventory run"
fi
echo "coverage: $(grep -c '^PASS' "$out/run.results") tests passed, $failures failures, $(($(date +%s) - start)) s"
[[ $failures -eq 0 && $report -eq 0 ]]
