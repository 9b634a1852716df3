#!/usr/bin/env bash
# Verible format check of the tracked SystemVerilog
set -u
cd "$(dirname "$0")/.."

if ! command -v verible-verilog-format >/dev/null; then
  echo "FAIL: verible-verilog-format is not installed"
  exit 1
fi

# List the tracked sources
mapfile -t files < <(git ls-files -- 'rtl/*.sv' 'rtl/*.svh' 'rtl/*.v' 'dv/*.sv' 'dv/*.svh' 'dv/*.v' \
  'formal/*.sv' 'formal/*.svh' 'formal/*.v' 'syn/*.sv' 'syn/*.svh' 'syn/*.v')
if [[ ${#files[@]} -eq 0 ]]; then
  echo "FAIL: git lists no SystemVerilog file"
  exit 1
fi
echo "lint: verible-verilog-format --verify on ${#files[@]} files"

# Check every file, then name those that differ
differ=()
for file in "${files[@]}"; do
  if ! verible-verilog-format --verify "$file" >/dev/null 2>&1; then
    differ+=("$file")
  fi
done
if [[ ${#differ[@]} -gt 0 ]]; then
  printf '  %s\n' "${differ[@]}"
  echo "FAIL: ${#differ[@]} files differ from the Verible format or do not parse (verible-verilog-format --inplace FILE)"
  exit 1
fi
echo "lint: every file keeps the Verible format"
