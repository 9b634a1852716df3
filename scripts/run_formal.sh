#!/usr/bin/env bash
# Run every SymbiYosys proof listed in formal/proofs.list, several at a time
set -u
cd "$(dirname "$0")/.."
out=${FORMAL_OUT:-build/formal}
mkdir -p "$out"
if [[ ! -s formal/proofs.list ]]; then
  echo "FAIL: formal/proofs.list is missing or empty"
  exit 1
fi

prove() {
  local proof=$1 out=$2 name
  name=$(basename "$proof" .sby)
  echo "prove $name"
  if timeout 2400 sby -f --prefix "$out/$name" "$proof" >"$out/$name.log" 2>&1 &&
    grep -q 'DONE (PASS' "$out/$name.log" &&
    ! grep -q 'DONE (\(FAIL\|ERROR\|UNKNOWN\|TIMEOUT\)' "$out/$name.log"; then
    echo "PASS $name ($(grep -o 'DONE (PASS.*' "$out/$name.log" | tail -n 1))"
  else
    echo "FAIL $name ($out/$name.log)"
  fi
}
export -f prove

grep -v -e '^\s*$' -e '^#' formal/proofs.list |
  xargs -P "${JOBS:-$(nproc)}" -I{} bash -c 'prove "$1" "$2"' _ {} "$out" |
  tee "$out/results.txt"
passed=$(grep -c '^PASS ' "$out/results.txt")
failed=$(grep -c '^FAIL ' "$out/results.txt")
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
