#!/usr/bin/env bash
# Prove with eqy that a drawn mutant leaves its module's function unchanged
# Usage: scripts/prove_mutant_equivalent.sh ID
set -u
cd "$(dirname "$0")/.."
id=$1
root=$PWD
row=$(grep -P "^$id\t" dv/mutants/mutants.tsv)
IFS=$'\t' read -r _ unit file line old new _ <<<"$row"
module=$(basename "$file" .sv)
work=build/mutants/eqy_$id
rm -rf "$work"
mkdir -p "$work"

# Build the gold and the mutated copy of the module's unit
mapfile -t library < <(grep -v '^\s*$' rtl/common/common.f)
sources=(rtl/common/models/*.sv rtl/common/klt_pkg.sv rtl/common/klt_*_if.sv "${library[@]}")
mapfile -t unit_files < <(grep -v '^\s*$' "rtl/$unit/$unit.f")
gold=()
gate=()
for source in "${unit_files[@]}"; do
  gold+=("$root/$source")
  if [[ "$source" == "$file" ]]; then
    python3 - "$source" "$line" "$old" "$new" "$work/gate.sv" <<'PY'
import sys
path, line, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
lines = open(path).read().split('\n')
# Follow a line that moved, where the file holds it exactly once
if lines[line - 1].strip() != old:
    found = [n for n, text in enumerate(lines, 1) if text.strip() == old]
    if len(found) != 1:
        sys.exit(f"{path} no longer holds the drawn line at {line}, nor exactly once elsewhere")
    line = found[0]
lines[line - 1] = lines[line - 1].replace(old, new)
open(out, 'w').write('\n'.join(lines))
PY
    gate+=("$root/$work/gate.sv")
  else
    gate+=("$root/$source")
  fi
done
common=()
for source in "${sources[@]}"; do
  common+=("$root/$source")
done

cat >"$work/job.eqy" <<EOF2
[gold]
read_slang --allow-toplevel-iface-ports ${common[*]} ${gold[*]} --top $module
prep -top $module

[gate]
read_slang --allow-toplevel-iface-ports ${common[*]} ${gate[*]} --top $module
prep -top $module

[strategy sat]
use sat
depth 5
EOF2
if (cd "$work" && timeout 1800 eqy -f job.eqy >eqy.log 2>&1) && grep -q 'DONE (PASS' "$work/eqy.log"; then
  echo "EQUIVALENT $id (eqy proved $module unchanged, $work/eqy.log)"
  exit 0
fi
echo "NOT-PROVED $id ($work/eqy.log)"
exit 1
