#!/usr/bin/env bash
# Test runner for the lists in dv/lists; the simulator is named only here
set -u
cd "$(dirname "$0")/.."
out=build/test
filter=${1:-}
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"

if ! command -v poppy >/dev/null; then
  echo "FAIL: the simulator is not installed"
  echo "0 passed, 1 failed"
  exit 1
fi

lists=(dv/lists/*.tests)
if [[ ! -e "${lists[0]}" ]]; then
  echo "FAIL: no test lists in dv/lists"
  echo "0 passed, 1 failed"
  exit 1
fi

# Strip comments and blank lines
grep -hv '^\s*\(#\|$\)' "${lists[@]}" >"$out/all.lines"

# Run generators first, in list order
gen_failed=0
while read -r kind name script rest; do
  [[ "$kind" == gen ]] || continue
  [[ -z "$filter" || "$name" =~ $filter ]] || continue
  echo "generate $name"
  # shellcheck disable=SC2086
  if ! python3 "$script" $rest >"$out/gen_$name.log" 2>&1; then
    echo "FAIL generator $name ($out/gen_$name.log)"
    gen_failed=$((gen_failed + 1))
  fi
done <"$out/all.lines"

# Run the tests in parallel
grep -E '^(sv|py)\s' "$out/all.lines" | awk -v f="$filter" 'f == "" || $2 ~ f' >"$out/run.lines"
total=$(wc -l <"$out/run.lines")
echo "running $total tests on $jobs jobs"
tr '\n' '\0' <"$out/run.lines" |
  xargs -0 -P "$jobs" -I{} bash -c 'tools/run_one.sh "$0" $1' "$out" {} |
  tee "$out/results.txt"

passed=$(grep -c '^PASS ' "$out/results.txt")
failed=$(grep -c '^FAIL ' "$out/results.txt")
known=$(grep -c '^KNOWN ' "$out/results.txt")
fixed=$(grep -c '^KNOWN-NOW-PASSES ' "$out/results.txt")
failed=$((failed + gen_failed))
echo "known issues: $known failing as listed, $fixed listed but now passing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $total -gt 0 ]]
