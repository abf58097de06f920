#!/usr/bin/env bash
# Yosys elaboration: no latch, combinational loop, undriven or multiply driven net
# The check runs per module, because on the flattened design it takes about ten minutes. A loop that crosses
# module boundaries is still caught by Verilator's UNOPTFLAT warning in the lint target.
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
