#!/usr/bin/env bash
# Full-rate runs of the top level
set -u
cd "$(dirname "$0")/.."
out=build/perf
list=dv/lists/perf.list
export TEST_TIME_LIMIT=${TEST_TIME_LIMIT:-3600}
mkdir -p "$out"

if [[ ! -f "$list" ]]; then
  echo "FAIL: $list is missing"
  exit 1
fi
grep -v '^\s*\(#\|$\)' "$list" >"$out/lines.txt"
start=$(date +%s)
failed=0

# Write the vectors
while read -r kind name script rest; do
  [[ "$kind" == gen ]] || continue
  echo "perf: generate $name"
  # shellcheck disable=SC2086
  if ! python3 "$script" $rest >"$out/gen_$name.log" 2>&1; then
    echo "FAIL generator $name ($out/gen_$name.log)"
    failed=$((failed + 1))
  fi
done <"$out/lines.txt"
echo "perf: vectors written after $(($(date +%s) - start)) s"

# Run the frames side by side, PERF_JOBS at a time on a shared machine
runs=$(grep -c '^sv\s' "$out/lines.txt")
if [[ $runs -eq 0 ]]; then
  echo "FAIL: $list lists no run"
  exit 1
fi
jobs=${PERF_JOBS:-$runs}
echo "perf: $runs runs, $jobs at a time, time limit $TEST_TIME_LIMIT s each"
grep '^sv\s' "$out/lines.txt" | tr '\n' '\0' |
  xargs -0 -P "$jobs" -I{} bash -c 'tools/run_one.sh "$0" $1' "$out" {} | tee "$out/results.txt"

# Print the figures of each run
for log in "$out"/perf_*.log; do
  [[ -f "$log" ]] || continue
  echo "perf: $(basename "$log" .log)"
  grep -E '^(figure|grant|commit|summary):' "$log" | sed 's/^/  /'
done

# Count a run without a PASS line as failed, whatever it printed
passed=$(grep -c '^PASS ' "$out/results.txt")
failed=$((failed + runs - passed))
echo "perf: wall time $(($(date +%s) - start)) s"
if [[ $failed -ne 0 ]]; then
  echo "perf: $failed failed"
  exit 1
fi
echo "perf: all runs pass"
