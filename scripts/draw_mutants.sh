#!/usr/bin/env bash
# Draw one unit's share of the one-line RTL mutants and append them to the table
# Usage: scripts/draw_mutants.sh UNIT TEST
set -eu
cd "$(dirname "$0")/.."
unit=$1
test=$2
table=dv/mutants/mutants.tsv

# Share of the 30 mutants per unit, by the planned size of each unit
declare -A share=(
  [ingress]=3 [frontend]=3 [shading]=3 [green]=4 [cdiff]=4
  [color]=3 [stats]=2 [dma]=4 [regs]=2 [safety]=2
)
count=${share[$unit]:?unknown unit $unit}
if [[ -f "$table" ]] && cut -f2 "$table" | grep -qx "$unit"; then
  echo "draw: $unit already has its share in $table"
  exit 0
fi

# Operators: pattern, replacement, class
operators=(
  'if (\(.*\))$|if (!(\1))|control'
  ' == | != |control'
  ' != | == |control'
  ' && | \|\| |control'
  ' \|\| | \&\& |control'
  ' < | <= |control'
  ' >= | > |control'
  "<= 1'b1;|<= 1'b0;|control"
  "<= 1'b0;|<= 1'b1;|control"
  ' + | - |data'
  ' - | + |data'
  ' \^ | | |data'
  ' >> | >> 1 + |data'
  '\[0\]|[1]|data'
)

mkdir -p build/mutants
candidates=build/mutants/candidates_$unit.txt
: >"$candidates"
for file in rtl/"$unit"/*.sv; do
  [[ "$file" == *_chk.sv || "$file" == *_bind.sv ]] && continue
  for op in "${operators[@]}"; do
    IFS='|' read -r pattern replacement class <<<"$op"
    grep -n -e "$pattern" "$file" | grep -v '^\s*[0-9]*:\s*//' | while IFS= read -r hit; do
      printf '%s\t%s\t%s\t%s\t%s\n' "$class" "$file" "${hit%%:*}" "$pattern" "$replacement"
    done >>"$candidates"
  done
done

# Half of the share in control logic, drawn with a fixed seed
control=$(((count + 1) / 2))
data=$((count - control))
seed_source() { yes "klt-$unit-mutants" | head -c 65536; }
next=$(($( [[ -f "$table" ]] && tail -n +2 "$table" | wc -l || echo 0) + 1))
[[ -f "$table" ]] || printf 'id\tunit\tfile\tline\told\tnew\ttest\n' >"$table"
{
  grep "^control" "$candidates" | shuf -n "$control" --random-source=<(seed_source)
  grep "^data" "$candidates" | shuf -n "$data" --random-source=<(seed_source)
} | while IFS=$'\t' read -r class file line pattern replacement; do
  old=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
  new=$(printf '%s\n' "$old" | sed "s|$pattern|$replacement|")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$old" "$new" "$test" >>"$table"
  next=$((next + 1))
done
echo "draw: $count mutants of $unit appended to $table"
