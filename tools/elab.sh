#!/usr/bin/env bash
# Elaborate the shipped design in synthesis and refuse latches, loops,
# undriven and multiply driven nets
set -u
cd "$(dirname "$0")/.."
out=build/elab
mkdir -p "$out"
if ! command -v gatesyn >/dev/null; then
  echo "FAIL: synthesis is not installed"
  exit 1
fi
echo "elaborate klt_isp"
ours=()
for model in rtl/common/models/*.sv; do
  ours+=(--ours "$model")
done
gatesyn lint --top klt_isp --rules chip --no-latches "${ours[@]}" \
  --lists "$out/" -f rtl/klt_isp.f >"$out/elab.log" 2>&1
rc=$?
tail -n 20 "$out/elab.log"
if [[ $rc -ne 0 ]]; then
  echo "FAIL: elaboration refused the design (exit $rc, $out/elab.log)"
  exit 1
fi
if [[ -s "$out/latch.txt" ]]; then
  echo "FAIL: latches found ($out/latch.txt)"
  exit 1
fi
echo "elab: klt_isp elaborated with no latch, loop, undriven or multiply driven net"
