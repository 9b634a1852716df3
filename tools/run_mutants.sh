#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test
set -u
cd "$(dirname "$0")/.."
table=dv/mutants/mutants.tsv
out=${MUTANT_OUT:-build/mutants}

# Run one row of the table; print one result line
if [[ "${1:-}" == --one ]]; then
  IFS=$'\t' read -r id unit file line old new test <<<"$2"
  mapfile -t vector_dirs < <(grep -h '^gen ' dv/lists/*.tests |
    awk '{ for (i = 4; i <= NF; i++) if ($i ~ /^build\// && $i !~ /^build\/vectors/) print $i }' | sort -u)
  copy="$out/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv tools scripts Makefile "$copy"/
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [[ "$current" != "$old" ]]; then
    # Follow a line that moved, where the file holds it exactly once
    moved=$(grep -n -x -F -e "$old" <(sed 's/^[[:space:]]*//' "$copy/$file") | cut -d: -f1)
    if [[ $(wc -w <<<"$moved") -ne 1 ]]; then
      echo "GONE $id ($file no longer holds the drawn line at $line, nor exactly once elsewhere)"
      exit 0
    fi
    line=$moved
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
lines[line - 1] = lines[line - 1].replace(old, new)
open(path, 'w').write('\n'.join(lines))
PY
  spec=$(grep -h "^sv\s\+$test\s" dv/lists/*.tests | head -n 1)
  if [[ -z "$spec" ]]; then
    echo "FAIL $id (test $test is not in dv/lists)"
    exit 0
  fi
  read -r _ _ list top _ <<<"$spec"
  if ! (cd "$copy" && poppy elab -f "$list" --top "$top" >"elab.log" 2>&1); then
    echo "NOBUILD $id (the mutant does not build; the row leaves the table)"
    exit 0
  fi
  mkdir -p "$copy/build/run"
  # Share the generated vectors; folders outside build/vectors are linked one by one
  ln -s "$PWD/build/vectors" "$copy/build/vectors"
  for vectors in "${vector_dirs[@]}"; do
    mkdir -p "$copy/$(dirname "$vectors")"
    ln -s "$PWD/$vectors" "$copy/$vectors"
  done
  # shellcheck disable=SC2086
  result=$(cd "$copy" && TEST_TIME_LIMIT=900 TEST_CACHE= tools/run_one.sh build/run $spec 2>&1)
  took=${result##* (}
  took=${took%)}
  took=${took##*, }
  if [[ "$result" == *time-out* ]]; then
    echo "TIMEOUT $id (a wall-clock time-out is no kill)"
  elif [[ "$result" == FAIL* ]]; then
    echo "KILLED $id by $test ($took)"
  elif grep -q "^$id"$'\t' dv/mutants/equivalent.tsv 2>/dev/null; then
    if proof=$(scripts/prove_mutant_equivalent.sh "$id" 2>&1) && [[ "$proof" == *EQUIVALENT* ]]; then
      echo "$proof" | grep '^EQUIVALENT '
    elif [[ "$(echo "$proof" | tail -n 1)" == "NOT-PROVED $id "* ]]; then
      echo "$proof" | tail -n 1
    else
      echo "NOT-PROVED $id ($(echo "$proof" | tail -n 1))"
    fi
  elif grep -q "^$id"$'\t' dv/mutants/waived.tsv 2>/dev/null; then
    echo "WAIVED $id ($test still passes; reason in dv/mutants/waived.tsv)"
  else
    echo "SURVIVED $id ($test still passes)"
  fi
  exit 0
fi

jobs=${JOBS:-$(nproc)}
start=$SECONDS
mkdir -p "$out"
if [[ ! -d build/vectors ]]; then
  echo "FAIL: build/vectors is missing; run make test first"
  exit 1
fi
if [[ ! -s "$table" ]]; then
  echo "FAIL: $table is missing or empty"
  exit 1
fi

# Run the rows side by side, each in its own copy
grep -v -e '^id'$'\t' -e '^#' -e '^\s*$' "$table" |
  awk -F '\t' -v f="${MUTANT_IDS:-}" 'f == "" || $1 ~ f' >"$out/rows.txt"
if [[ -n "${MUTANT_IDS:-}" ]]; then
  echo "mutants: only the rows whose id matches MUTANT_IDS='$MUTANT_IDS'"
fi
echo "mutants: $(wc -l <"$out/rows.txt") rows on $jobs jobs"
tr '\n' '\0' <"$out/rows.txt" |
  xargs -0 -P "$jobs" -I{} tools/run_mutants.sh --one {} |
  tee "$out/results.txt"

rows=$(wc -l <"$out/rows.txt")
killed=$(grep -c '^KILLED ' "$out/results.txt")
waived=$(grep -c -e '^WAIVED ' -e '^EQUIVALENT ' "$out/results.txt")
survived=$(grep -c -e '^SURVIVED ' -e '^NOT-PROVED ' "$out/results.txt")
broken=$((rows - killed - waived - survived))
echo "mutants: $killed killed, $waived proved equivalent or waived, $survived survived," \
  "$broken not run, $((SECONDS - start)) s"
echo "$((killed + waived)) passed, $((survived + broken)) failed"
[[ $survived -eq 0 && $broken -eq 0 && $rows -gt 0 ]]
