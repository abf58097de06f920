#!/usr/bin/env bash
# Yosys elaboration of the default build: no latch, combinational loop, undriven or multiply driven net
# elab.sh [OUT [TOP LIST...]], Dahlia-PF's dpf_top from rtl/dpf.f by default
set -euo pipefail
cd "$(dirname "$0")/.."
out=${1:-build/elab}
top=${2:-dpf_top}
shift $(($# > 2 ? 2 : $#))
log=$out/elab.log
mkdir -p "$out"
files=$(scripts/filelist.sh "$@" | tr '\n' ' ')

# A design that check cannot handle in 12 GB fails here rather than push the shared machine into swap
ulimit -v "${ELAB_MEMORY_KB:-12582912}"

# read_slang flattens the design, so check follows every loop across module boundaries. Arrays are read
# as flops rather than memories, and wide multiplexers are cut into 64-bit slices, because check spends
# time on each edge of a cell in proportion to the width of its ports and took minutes on the memory
# reads and multiplexers of the lane buffers. Neither step adds or removes a connection between two bits.
# Dead logic is kept, so check also sees problems that an optimizing flow would remove.
if ! yosys -l "$log" -q -p "
  read_slang --no-implicit-memories --top $top $files;
  hierarchy -check -top $top;
  proc -noopt;
  flatten;
  techmap -map scripts/elab_split.v t:\$mux t:\$bwmux %u t:\$buf %u r:WIDTH>64 %i;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  check -assert -noinit -nolatches;
"; then
  echo "elab: $top FAILED, see $log"
  exit 1
fi
grep -q "Found and reported 0 problems" "$log" || {
  echo "elab: check report missing from $log"
  exit 1
}
echo "elab: $top passed (no latch, loop, undriven or multiply driven net)"
