#!/usr/bin/env bash
# Continuous-integration checks, stages side by side
set -u
cd "$(dirname "$0")/.."
out=${CHECK_OUT:-build/check}
rm -rf "$out"
mkdir -p "$out"
start=$SECONDS
stages=(lint test elab formal cpsnr mutants coverage)
export TIMEFORMAT='%R %U %S'

# Run one stage with its output in a log; keep its exit status and times
stage() {
  local name=$1
  shift
  echo "check: $name started at $((SECONDS - start)) s"
  { time "$@" >"$out/$name.log" 2>&1; } 2>"$out/$name.time"
  local rc=$?
  echo "$rc" >"$out/$name.rc"
  if [[ $rc -eq 0 ]]; then
    echo "check: $name passed at $((SECONDS - start)) s"
  else
    echo "check: $name FAILED at $((SECONDS - start)) s (exit $rc)"
  fi
  return "$rc"
}

# Skip a stage whose input failed, and count it as failed
skip() {
  local name=$1 why=$2
  echo "FAIL: not run, because $why" >"$out/$name.log"
  echo "0 0 0" >"$out/$name.time"
  echo 1 >"$out/$name.rc"
  echo "check: $name not run, because $why"
}

# Start the proofs and the short stages, which need no vectors
stage formal make --no-print-directory formal &
formal_pid=$!
(
  stage lint make --no-print-directory lint
  stage elab make --no-print-directory elab
  stage cpsnr make --no-print-directory cpsnr
) &
short_pid=$!

# Write the vectors once, for the tests, the mutants and the coverage runs.
# Each stage runs in a subshell of its own, so that its processor time holds
# none of the stages that end beside it.
(stage generate env TEST_GENERATE=only make --no-print-directory test)

# Run the tests and then the mutants beside the coverage builds and runs
(
  if stage test env TEST_GENERATE=no make --no-print-directory test; then
    stage mutants tools/run_mutants.sh
  else
    skip mutants "the test stage failed"
  fi
) &
test_pid=$!

# Lower the priority of the coverage builds, so that they fill the cores that the
# single-threaded proofs and the test tails leave idle instead of slowing them.
# The runs keep their priority, because their time limit counts wall time.
(stage coverage env COV_REUSE_VECTORS=1 COV_BUILD_NICE=10 make --no-print-directory coverage) &
coverage_pid=$!
wait "$test_pid" "$coverage_pid" "$short_pid" "$formal_pid"

# Print every log in stage order, then the table of results
failed=0
for name in generate "${stages[@]}"; do
  echo
  echo "==== $name ===="
  cat "$out/$name.log"
done
echo
echo "stage     result  wall s   user s    sys s"
for name in generate "${stages[@]}"; do
  rc=$(cat "$out/$name.rc" 2>/dev/null || echo missing)
  wall=0 user=0 sys=0
  [[ -s "$out/$name.time" ]] && read -r wall user sys <"$out/$name.time"
  if [[ "$rc" == 0 ]]; then
    result=pass
  else
    result=FAIL
    failed=$((failed + 1))
  fi
  printf '%-9s %-6s %7.0f %8.0f %8.0f\n' "$name" "$result" "${wall:-0}" "${user:-0}" "${sys:-0}"
done
cpu=$(cat "$out"/*.time | awk '{ sum += $2 + $3 } END { printf "%.0f", sum }')
echo "check: $((SECONDS - start)) s wall, $cpu s CPU"
echo "stages: $((${#stages[@]} + 1 - failed)) passed, $failed failed"
[[ $failed -eq 0 ]]
