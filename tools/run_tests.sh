#!/usr/bin/env bash
# Test runner for the lists in dv/lists; the simulator is named only here
set -u
cd "$(dirname "$0")/.."
out=${TEST_OUT:-build/test}
filter=${1:-}
jobs=${JOBS:-$(nproc)}
generate=${TEST_GENERATE:-yes}
start=$SECONDS
mkdir -p "$out"

if [[ "$generate" != only ]] && ! command -v poppy >/dev/null; then
  echo "FAIL: the simulator is not installed"
  echo "0 passed, 1 failed"
  exit 1
fi

# Take the lists that TEST_LISTS names, the CI lists by default
# shellcheck disable=SC2206
lists=(${TEST_LISTS:-dv/lists/*.tests})
if [[ ! -e "${lists[0]}" ]]; then
  echo "FAIL: no test lists match ${TEST_LISTS:-dv/lists/*.tests}"
  echo "0 passed, 1 failed"
  exit 1
fi

# Strip comments and blank lines
lines="$out/all.$$.lines"
results="$out/results.$$.txt"
grep -hv '^\s*\(#\|$\)' "${lists[@]}" >"$lines"

# Run the generators side by side before the tests
gen_failed=0
if [[ "$generate" == no ]]; then
  echo "generators left to the caller (TEST_GENERATE=no)"
else
  awk -v f="$filter" '$1 == "gen" && (f == "" || $2 ~ f)' "$lines" >"$lines.gen"
  echo "generating $(wc -l <"$lines.gen") vector sets on $jobs jobs"
  tr '\n' '\0' <"$lines.gen" |
    xargs -0 -P "$jobs" -I{} bash -c '
      read -r _ name script rest <<<"$1"
      begin=$SECONDS
      if python3 $script $rest >"$0/gen_$name.log" 2>&1; then
        echo "generated $name ($((SECONDS - begin)) s)"
      else
        echo "FAIL generator $name ($0/gen_$name.log)"
      fi' "$out" {} | tee "$lines.genres"
  # Count a generator that printed no result as failed
  gen_failed=$(($(wc -l <"$lines.gen") - $(grep -c '^generated ' "$lines.genres")))
  rm -f "$lines.gen" "$lines.genres"
  echo "generators done after $((SECONDS - start)) s"
  if [[ "$generate" == only ]]; then
    rm -f "$lines"
    echo "generators: $gen_failed failed"
    [[ $gen_failed -eq 0 ]]
    exit
  fi
fi

# Start the tests of the whole design first, because they take longest
grep -E '^(sv|py)\s' "$lines" | awk -v f="$filter" 'f == "" || $2 ~ f' >"$lines.run"
: >"$lines.first"
: >"$lines.rest"
while read -r line; do
  read -r kind _ list _ <<<"$line"
  if [[ "$kind" == sv ]] && grep -q 'rtl/klt_isp_sim\.f' "$list" 2>/dev/null; then
    echo "$line" >>"$lines.first"
  else
    echo "$line" >>"$lines.rest"
  fi
done <"$lines.run"
cat "$lines.first" "$lines.rest" >"$lines.run"

# Run the tests in parallel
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
rm -f "$lines" "$lines.run" "$lines.first" "$lines.rest"
echo "known issues: $known failing as listed, $fixed listed but now passing"
echo "tests done after $((SECONDS - start)) s"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $total -gt 0 ]]
