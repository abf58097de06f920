#!/usr/bin/env bash
# Yosys elaboration: no latch, combinational loop, undriven or multiply driven net
set -euo pipefail
cd "$(dirname "$0")/.."
out=${1:-build/elab}
mkdir -p "$out"
files=$(grep -v '^//' rtl/dpf.f | grep -v '^$' | tr '\n' ' ')
log="$out/elab.log"
if ! yosys -l "$log" -q -p "
  read_slang --top dpf_top ${files};
  hierarchy -check -top dpf_top;
  proc;
  flatten;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  check -assert -noinit -nolatches;
  tee -o $out/stat.txt stat;
"; then
  echo "elab: FAILED, see $log"
  exit 1
fi
grep -q "Found and reported 0 problems" "$log" || { echo "elab: check report missing"; exit 1; }
echo "elab: passed (no latch, loop, undriven or multiply driven net)"
