#!/usr/bin/env bash
# Draw one unit's share of the one-line RTL mutants and append them to the table
# Usage: scripts/draw_mutants.sh UNIT TEST [COUNT CLASS]
# COUNT draws replacements of class CLASS (control or data) for rows whose line is gone
set -eu
cd "$(dirname "$0")/.."
unit=$1
test=$2
table=dv/mutants/mutants.tsv

# Share of the 30 mutants per unit, by the planned size of each unit
declare -A share=(
  [ingress]=3 [frontend]=3 [shading]=3 [green]=4 [cdiff]=4
  [color]=3 [stats]=2 [dma]=4 [regs]=2 [safety]=2 [hdr]=3 [tone]=3 [tnr]=3
)
count=${share[$unit]:?unknown unit $unit}
replace=${3:-}
if [[ -n "$replace" ]]; then
  count=$replace
elif [[ -f "$table" ]] && cut -f2 "$table" | grep -qx "$unit"; then
  echo "draw: $unit already has its share in $table"
  exit 0
fi

# Operators: literal old text, new text, class
operators=(
  ' == | != |control'
  ' != | == |control'
  ' && | || |control'
  ' || | && |control'
  ' < | <= |control'
  ' >= | > |control'
  ' <= 1'"'"'b1;| <= 1'"'"'b0;|control'
  ' <= 1'"'"'b0;| <= 1'"'"'b1;|control'
  'if (|if (!|control'
  ' + | - |data'
  ' - | + |data'
  ' ^ | | |data'
  ' >> | << |data'
  '[0]|[1]|data'
)

mkdir -p build/mutants
candidates=build/mutants/candidates_$unit.txt
: >"$candidates"
for file in rtl/"$unit"/*.sv; do
  [[ "$file" == *_chk.sv || "$file" == *_bind.sv ]] && continue
  for op in "${operators[@]}"; do
    old=${op%%|*}
    rest=${op#*|}
    new=${rest%%|*}
    class=${rest#*|}
    grep -n -F -e "$old" "$file" | grep -v -E '^[0-9]+:[[:space:]]*//' | while IFS= read -r hit; do
      text=${hit#*:}
      text=${text#"${text%%[![:space:]]*}"}
      # Keep only hits that the stripped line itself holds; a loop bound past the
      # end of an array changes nothing in simulation, so loop headers are left out
      [[ "$text" == *"$old"* ]] || continue
      [[ "$text" == for\ \(* ]] && continue
      printf '%s\t%s\t%s\t%s\t%s\n' "$class" "$file" "${hit%%:*}" "$old" "$new"
    done >>"$candidates"
  done
done

# Leave out lines that already have a row
if [[ -f "$table" ]]; then
  awk -F'\t' '/^M/ { print $3 "\t" $4 }' "$table" >build/mutants/drawn.txt
  awk -F'\t' 'NR == FNR { drawn[$0] = 1; next } !(($2 "\t" $3) in drawn)' \
    build/mutants/drawn.txt "$candidates" >"$candidates.left"
  mv "$candidates.left" "$candidates"
fi

# Half of the share in control logic, drawn with a fixed seed
control=$(((count + 1) / 2))
data=$((count - control))
if [[ -n "$replace" ]]; then
  case ${4:?replacements need a class} in
    control) control=$count data=0 ;;
    data) control=0 data=$count ;;
    *) echo "draw: class must be control or data" >&2; exit 1 ;;
  esac
fi
last=$([[ -f "$table" ]] && awk -F'\t' '/^M/ { n = substr($1, 2) + 0; if (n > m) m = n } END { print m + 0 }' "$table" || echo 0)
next=$((last + 1))
seed_source() { yes "klt-$unit-mutants${replace:+-$next}" | head -c 65536; }
if [[ ! -f "$table" ]]; then
  echo "# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL by make mutants, never to the product" >"$table"
  printf 'id\tunit\tfile\tline\told\tnew\ttest\n' >>"$table"
fi
{
  grep "^control" "$candidates" | shuf -n "$control" --random-source=<(seed_source)
  grep "^data" "$candidates" | shuf -n "$data" --random-source=<(seed_source)
} | while IFS=$'\t' read -r class file line from to; do
  old=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
  new=$(python3 -c 'import sys; print(sys.argv[1].replace(sys.argv[2], sys.argv[3], 1))' "$old" "$from" "$to")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$old" "$new" "$test" >>"$table"
  next=$((next + 1))
done
echo "draw: $count mutants of $unit appended to $table"
