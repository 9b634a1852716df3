#!/usr/bin/env bash
# Run one test line of a dv/lists file; print one result line
set -u
out=$1
shift
kind=$1
name=$2
log="$out/$name.log"
limit=${TEST_TIME_LIMIT:-900}
start=$SECONDS

case "$kind" in
  sv)
    list=$3 top=$4 seed=$5 init=$6 expect=$7
    shift 7
    # Run on one thread, because the runs go side by side, and share compiled
    # designs through a cache that the simulator keys on the sources
    args=(sim -f "$list" --top "$top" --seed "$seed" --threads 1 --build-threads 1)
    cache=${TEST_CACHE-$out/cache}
    [[ -n "$cache" ]] && args+=(--cache "$cache")
    if [[ "$init" == rand:* ]]; then
      args+=(--two-state="random:$seed" --two-state-module "${init#rand:}")
    elif [[ "$init" != x ]]; then
      echo "FAIL $name (bad INIT field '$init')"
      exit 0
    fi
    timeout "$limit" poppy "${args[@]}" "$@" >"$log" 2>&1
    rc=$?
    if [[ $rc -eq 0 ]] && grep -qx 'PASS' "$log"; then ok=1; else ok=0; fi
    ;;
  py)
    expect=$3
    shift 3
    timeout "$limit" python3 "$@" >"$log" 2>&1
    rc=$?
    if [[ $rc -eq 0 ]]; then ok=1; else ok=0; fi
    ;;
  *)
    echo "FAIL $name (unknown kind '$kind')"
    exit 0
    ;;
esac

if [[ $rc -eq 124 ]]; then why="time-out after ${limit}s"; else why="exit $rc"; fi
took="$((SECONDS - start)) s"
case "$expect" in
  pass)
    if [[ $ok -eq 1 ]]; then echo "PASS $name ($took)"; else echo "FAIL $name ($why, $log, $took)"; fi
    ;;
  known)
    if [[ $ok -eq 1 ]]; then echo "KNOWN-NOW-PASSES $name ($took)"; else echo "KNOWN $name ($why, $took)"; fi
    ;;
  *)
    echo "FAIL $name (bad EXPECT field '$expect')"
    ;;
esac
