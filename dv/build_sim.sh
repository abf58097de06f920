#!/usr/bin/env bash
# Verilator testbench build: build_sim.sh DIR TOP [VERILATOR_ARGUMENT...], binary DIR/VTOP
set -euo pipefail
cd "$(dirname "$0")/.."
dir=$(realpath -m "$1")
top=$2
shift 2
mkdir -p "$dir"

# Runs of one build share it, so they queue here
exec 9>"$dir/.lock"
flock 9

failed() {
  rm -f "$dir/V$top"
  tail -n 40 "$dir/build.log" >&2
  echo "ERROR: build failed, see $dir/build.log" >&2
  exit 1
}

# Verilator skips its run when the command and every input are unchanged, and make then finds nothing
# to do, so a build that is up to date costs well under a second
verilator --cc --exe --main --timing --assert -O2 \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  --top-module "$top" "$@" --Mdir "$dir/obj" -o "$dir/V$top" >"$dir/build.log" 2>&1 || failed

# The generated C++ is compiled without optimization: it builds several times faster and the tests are
# short, so the slower simulation costs less than the build would
make -C "$dir/obj" -f "V$top.mk" -j "${BUILD_JOBS:-$(nproc)}" OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
  >>"$dir/build.log" 2>&1 || failed
