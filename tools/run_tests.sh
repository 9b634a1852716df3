#!/usr/bin/env bash
# Test runner for the lists in dv/lists; the simulator is named only here
set -u
cd "$(dirname "$0")/.."
out=${TEST_OUT:-build/test}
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
lines="$out/all.$$.lines"
results="$out/results.$$.txt"
grep -hv '^\s*\(#\|$\)' "${lists[@]}" >"$lines"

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
done <"$lines"

# Run the tests in parallel
grep -E '^(sv|py)\s' "$lines" | awk -v f="$filter" 'f == "" || $2 ~ f' >"$lines.run"
total=$(wc -l <"$lines.run")
echo "running $total tests on $jobs jobs"
tr '\n' '\0' <"$lines.run" |
  xargs -0 -P "$jobs" -I{} bash -c 'tools/run_one.sh "$0" $1' "$out" {} |
  tee "$results"

passed=$(grep -c '^PASS ' "$results")
failed=$(grep -c '^FAIL ' "$results")
known=$(grep -c '^KNOWN ' "$results")
fixed=$(grep -c '^KNOWN-NOW-PASSES ' "$results")
failed=$((failed + gen_failed))
rm -f "$lines" "$lines.run"
echo "known issues: $known failing as listed, $fixed listed but now passing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $total -gt 0 ]]
