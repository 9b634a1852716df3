#!/usr/bin/env bash
# Run every SymbiYosys proof listed in formal/proofs.list
set -u
cd "$(dirname "$0")/.."
out=build/formal
mkdir -p "$out"
if [[ ! -s formal/proofs.list ]]; then
  echo "FAIL: formal/proofs.list is missing or empty"
  exit 1
fi
passed=0
failed=0
while read -r proof; do
  [[ -z "$proof" || "$proof" == \#* ]] && continue
  name=$(basename "$proof" .sby)
  echo "prove $name"
  if timeout 1200 sby -f -d "$out/$name" "$proof" >"$out/$name.log" 2>&1 &&
    grep -q 'DONE (PASS' "$out/$name.log"; then
    echo "PASS $name ($(grep -m1 -o 'DONE (PASS.*' "$out/$name.log"))"
    passed=$((passed + 1))
  else
    echo "FAIL $name ($out/$name.log)"
    failed=$((failed + 1))
  fi
done <formal/proofs.list
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
