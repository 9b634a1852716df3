#!/usr/bin/env bash
# Line and branch coverage with Verilator
set -u
cd "$(dirname "$0")/.."

# Build one testbench: verilate, then compile under the job server of the plan
if [[ "${1:-}" == --build ]]; then
  dir=$2 list=$3 top=$4
  shift 4
  mkdir -p "$dir"
  rm -rf "$dir/obj"
  start=$SECONDS
  # Compile without optimization, because the models are built once per run
  # and most of their runs are short
  niceness=${COV_BUILD_NICE:-0}
  TIMEFORMAT='%U %S'
  { time {
    nice -n "$niceness" verilator "$@" --top-module "$top" -f "$list" --Mdir "$dir/obj" -o sim \
      >"$dir/build.log" 2>&1 &&
      nice -n "$niceness" make -C "$dir/obj" -f "V$top.mk" OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
        >>"$dir/build.log" 2>&1
  }; } 2>"$dir/cpu"
  rc=$?
  cpu=$(awk '{ printf "%.0f", $1 + $2 }' "$dir/cpu")
  if [[ $rc -eq 0 ]]; then
    echo "BUILT $list $top ($((SECONDS - start)) s, $cpu s CPU)" | tee "$dir/result"
  else
    echo "FAIL build $list $top: $(grep -m1 -E '%Error|error:' "$dir/build.log")" | tee "$dir/result"
  fi
  exit 0
fi

# Run one test line on its build
if [[ "${1:-}" == --run ]]; then
  out=$2 limit=$3 build=$4
  kind=$5 name=$6 list=$7 top=$8 seed=$9 init=${10}
  shift 11
  dir="$out/run/$name"
  log="$dir/sim.log"
  rm -rf "$dir"
  mkdir -p "$dir"
  report() { echo "$1" | tee "$dir/result"; }
  if [[ "$kind" != sv ]]; then
    report "FAIL $name (not an sv line)"
    exit 0
  fi
  if [[ ! -x "$build/obj/sim" ]]; then
    report "FAIL $name (no Verilator build of $list $top)"
    exit 0
  fi
  reset=0
  if [[ "$init" == rand:* ]]; then
    reset=2
  elif [[ "$init" != x ]]; then
    report "FAIL $name (bad INIT field '$init')"
    exit 0
  fi
  start=$SECONDS
  TIMEFORMAT='%U %S'
  { time timeout "$limit" "$build/obj/sim" "+verilator+seed+$seed" \
    "+verilator+rand+reset+$reset" "+verilator+coverage+file+$dir/coverage.dat" "$@" \
    >"$log" 2>&1; } 2>"$dir/cpu"
  rc=$?
  took="$((SECONDS - start)) s, $(awk '{ printf "%.0f", $1 + $2 }' "$dir/cpu") s CPU"
  if [[ $rc -eq 0 ]] && grep -qx 'PASS' "$log" && [[ -s "$dir/coverage.dat" ]]; then
    report "PASS $name ($took)"
  elif [[ $rc -eq 124 ]]; then
    report "FAIL $name (time-out after ${limit}s, $log)"
  else
    report "FAIL $name (exit $rc, $log: $(grep -m1 -E '%Error|%Fatal|Error|error' "$log"))"
  fi
  exit 0
fi

out=${COV_OUT:-build/cov}
subset=${COV_TESTS:-}
if [[ -n "$subset" && -z "${COV_OUT:-}" ]]; then
  out=build/cov-subset
fi
jobs=${JOBS:-$(nproc)}
limit=${COV_TIME_LIMIT:-5400}

# Verilate each testbench with cover points counted per instance
vflags=(--cc --exe --main --timing --assert --coverage-line --coverage-user
  --coverage-per-instance --x-initial unique -Wno-fatal -Wno-lint -Wno-style)
start=$(date +%s)
rm -rf "$out/run"
rm -f "$out"/build/*/result
mkdir -p "$out/build" "$out/run" "$out/gen"

for tool in verilator verilator_coverage python3 make; do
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

# Collect the generators and the passing sv tests, less the tests that the
# coverage runs leave out (COV_ALL=1 runs them too, to choose that list again)
left_out=dv/coverage/left_out.txt
: >"$out/skip.txt"
if [[ "${COV_ALL:-0}" != 1 ]]; then
  if [[ ! -s "$left_out" ]]; then
    echo "FAIL: $left_out is missing or empty"
    exit 1
  fi
  grep -v -e '^\s*#' -e '^\s*$' "$left_out" | awk '{print $1}' >"$out/skip.txt"
fi
grep -hv '^\s*\(#\|$\)' "${lists[@]}" >"$out/all.lines"
awk '$1 == "gen"' "$out/all.lines" >"$out/gen.lines"
awk -v f="$subset" 'FILENAME == ARGV[1] { skip[$1] = 1; next }
  $1 == "sv" && $7 == "pass" && !($2 in skip) && (f == "" || $2 ~ f)' \
  "$out/skip.txt" "$out/all.lines" >"$out/tests.lines"
awk -v f="$subset" '$1 == "sv" && $7 != "pass" && (f == "" || $2 ~ f) {print $2 " (" $7 ")"}' \
  "$out/all.lines" >"$out/left_out.txt"
unknown=$(awk 'NR == FNR { named[$2] = 1; next } !($1 in named)' "$out/all.lines" "$out/skip.txt")
if [[ -n "$unknown" ]]; then
  echo "FAIL: $left_out names tests that no list holds: $(echo $unknown)"
  exit 1
fi
if [[ ! -s "$out/tests.lines" ]]; then
  if [[ -n "$subset" ]]; then
    echo "FAIL: no sv test marked pass matches COV_TESTS='$subset'"
  else
    echo "FAIL: no sv test is marked pass"
  fi
  exit 1
fi

# Name a build folder after its list and top
build_name() {
  echo "${1}_$2" | tr '/.' '__'
}

# Order the builds by the number of source files, largest first
count_sources() {
  local list=$1 line count=0
  while read -r line; do
    line=${line%%//*}
    line=${line#"${line%%[![:space:]]*}"}
    line=${line%"${line##*[![:space:]]}"}
    if [[ "$line" == "-f "* ]]; then
      count=$((count + $(count_sources "${line#-f }")))
    elif [[ -n "$line" && "$line" != [-+]* ]]; then
      count=$((count + 1))
    fi
  done <"$list"
  echo "$count"
}
awk '{print $3 " " $4}' "$out/tests.lines" | sort -u | while read -r list top; do
  echo "$(count_sources "$list") $list $top"
done | sort -k1,1nr -k2,2 | awk '{print $2 " " $3}' >"$out/pairs.lines"

# Give a subset with no top-level run a model of the whole design, run for no
# time, as its list of points
inventory_top=klt_top_tb
inventory_model=
if ! awk -v top="$inventory_top" '$4 == top { found = 1 } END { exit !found }' "$out/tests.lines"; then
  inventory_model="$out/inventory.f"
  printf '%s\n' '-f rtl/klt_isp_sim.f' '-f rtl/klt_isp_chk.f' >"$inventory_model"
  echo "$inventory_model klt_isp" >>"$out/pairs.lines"
fi
echo "coverage: $(wc -l <"$out/tests.lines") tests on $(wc -l <"$out/pairs.lines") builds, $jobs jobs," \
  "$(wc -l <"$out/skip.txt") tests left out by $left_out"
if [[ -n "$subset" ]]; then
  echo "coverage: subset COV_TESTS='$subset', written to $out"
fi

# Run the generators beside the builds, unless this run's test stage has just written them
gen_pid=
: >"$out/gen.results"
if [[ "${COV_REUSE_VECTORS:-0}" == 1 ]]; then
  echo "coverage: using the vectors that the test stage of this run wrote"
else
  (
    tr '\n' '\0' <"$out/gen.lines" |
      xargs -0 -P "$jobs" -I{} bash -c '
        read -r _ name script rest <<<"$1"
        if python3 $script $rest >"$0/gen/$name.log" 2>&1; then
          echo "GEN $name"
        else
          echo "FAIL generator $name ($0/gen/$name.log)"
        fi' "$out" {} >"$out/gen.results"
  ) &
  gen_pid=$!
fi

# Order the tests by the size of their vectors, largest first, so that the
# longest runs start as soon as their builds are done instead of last
longest_first() {
  local line vec size
  while read -r line; do
    vec=$(grep -o '+VEC=[^ ]*' <<<"$line" | head -1)
    vec=${vec#+VEC=}
    size=0
    if [[ -n "$vec" && -d "$vec" ]]; then
      size=$(du -sk "$vec" | cut -f1)
    fi
    printf '%s\t%s\n' "$size" "$line"
  done | sort -s -t$'\t' -k1,1nr | cut -f2-
}

# Write a makefile: every build, then every test, each as soon as its build is done
plan="$out/plan.mk"
gen_wait=
rm -f "$out/gen.done"
{
  echo "all:"
  echo ".PHONY: all"
  if [[ -n "$gen_pid" ]]; then
    gen_wait="$out/gen.done"
    printf '%s:\n\t@while kill -0 %s 2>/dev/null; do sleep 2; done; touch $@\n' "$gen_wait" "$gen_pid"
  fi
  while read -r list top; do
    dir="$out/build/$(build_name "$list" "$top")"
    printf '%s/result:\n\t+@scripts/coverage.sh --build %s %s %s %s\n' \
      "$dir" "$dir" "$list" "$top" "${vflags[*]}"
    echo "all: $dir/result"
  done <"$out/pairs.lines"
  longest_first <"$out/tests.lines" | while read -r line; do
    read -r _ test list top _ <<<"$line"
    dir="$out/build/$(build_name "$list" "$top")"
    printf '%s/run/%s/result: %s/result %s\n\t@scripts/coverage.sh --run %s %s %s %s\n' \
      "$out" "$test" "$dir" "$gen_wait" "$out" "$limit" "$dir" "$line"
    echo "all: $out/run/$test/result"
  done
} >"$plan"

echo "coverage: building and running"
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory -k -j "$jobs" -f "$plan" all
if [[ -n "$gen_pid" ]]; then
  wait "$gen_pid"
  silent=$(($(wc -l <"$out/gen.lines") - $(grep -c -e '^GEN ' -e '^FAIL ' "$out/gen.results")))
  if [[ $silent -ne 0 ]]; then
    echo "FAIL generators: $silent printed no result" >>"$out/gen.results"
  fi
  cat "$out/gen.results"
fi

# Gather the results in build order
: >"$out/build.results"
: >"$out/run.results"
while read -r list top; do
  dir="$out/build/$(build_name "$list" "$top")"
  if [[ -s "$dir/result" ]]; then
    cat "$dir/result" >>"$out/build.results"
  else
    echo "FAIL build $list $top (not run)" >>"$out/build.results"
  fi
done <"$out/pairs.lines"
while read -r _ test _; do
  if [[ -s "$out/run/$test/result" ]]; then
    cat "$out/run/$test/result" >>"$out/run.results"
  else
    echo "FAIL $test (not run)" >>"$out/run.results"
  fi
done <"$out/tests.lines"

# Take the points of the whole design and its checkers from a passing run of
# the top-level model, with its counts zeroed in the report
rm -f "$out/inventory.dat"
inventory_failed=1
if [[ -n "$inventory_model" ]]; then
  inventory="$out/build/$(build_name "$inventory_model" klt_isp)"
  if [[ -x "$inventory/obj/sim" ]] && timeout 120 "$inventory/obj/sim" \
    "+verilator+coverage+file+$out/inventory.dat" >"$out/inventory.log" 2>&1; then
    inventory_failed=0
  fi
else
  inventory_run=$(awk -v top="$inventory_top" '$4 == top {print $2}' "$out/tests.lines" |
    while read -r name; do
      if grep -q "^PASS $name " "$out/run.results"; then
        echo "$name"
        break
      fi
    done)
  if [[ -n "$inventory_run" ]]; then
    cp "$out/run/$inventory_run/coverage.dat" "$out/inventory.dat" && inventory_failed=0
  fi
fi
[[ -s "$out/inventory.dat" ]] || inventory_failed=1
echo "coverage: builds and runs done after $(($(date +%s) - start)) s;" \
  "builds $(grep -ho '[0-9]* s CPU' "$out"/build/*/result | awk '{ s += $1 } END { print s + 0 }') s CPU," \
  "runs $(grep -ho '[0-9]* s CPU' "$out"/run/*/result | awk '{ s += $1 } END { print s + 0 }') s CPU"

# Merge and report; a subset is judged on its runs alone, against no target
target=90
if [[ -n "$subset" ]]; then
  target=0
fi
args=(--inventory "$out/inventory.dat" --exclusions dv/coverage/exclusions.txt
  --design rtl/klt_isp.f --checkers rtl/klt_isp_chk.f --out "$out" --target "$target")
for dat in "$out"/run/*/coverage.dat; do
  name=$(basename "$(dirname "$dat")")
  grep -q "^PASS $name " "$out/run.results" && args+=(--data "$dat")
done
python3 scripts/coverage_report.py "${args[@]}" >"$out/report.txt" 2>&1
report=$?
if [[ -n "$subset" ]]; then
  echo "coverage of a subset: $(wc -l <"$out/tests.lines") tests matching '$subset' only;" \
    "these are not the coverage figures of the design"
  grep -v '^target 0% met' "$out/report.txt"
  # Pass a subset whose only failures are missed cover points, which a subset may miss
  failed_lines=$(grep -c '^FAIL' "$out/report.txt")
  other_lines=$(grep '^FAIL' "$out/report.txt" | grep -cv '^FAIL: cover point .* was not hit$')
  if [[ $report -ne 0 && $failed_lines -gt 0 && $other_lines -eq 0 ]]; then
    echo "coverage: the $failed_lines missed cover points above do not fail a subset"
    report=0
  fi
else
  cat "$out/report.txt"
fi

# Gather the failures
failures=$(cat "$out/build.results" "$out/gen.results" "$out/run.results" | grep -c '^FAIL')
failures=$((failures + inventory_failed))
if [[ -s "$out/left_out.txt" ]]; then
  echo "tests left out because their lists do not mark them pass:"
  sed 's/^/  /' "$out/left_out.txt"
fi
if [[ $failures -gt 0 ]]; then
  echo "failures of the coverage run:"
  cat "$out/build.results" "$out/gen.results" "$out/run.results" | grep '^FAIL' | sed 's/^/  /'
  [[ $inventory_failed -eq 0 ]] || echo "  FAIL inventory: no passing run of $inventory_top or of the whole design"
fi
if [[ $report -ne 0 ]]; then
  echo "coverage: the report failed ($out/report.txt)"
fi
echo "coverage: $(grep -c '^PASS' "$out/run.results") tests passed, $failures failures, $(($(date +%s) - start)) s"
[[ $failures -eq 0 && $report -eq 0 ]]
