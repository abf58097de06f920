#!/usr/bin/env bash
# ASAP7 synthesis and slow-corner timing at 440 MHz of the full default build, or of the unit named by UNIT
set -euo pipefail
cd "$(dirname "$0")/.."
work=$(realpath -m "${1:-build/synth}")
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
export TMPDIR=/tmp
mkdir -p "$work"
start=$(date +%s)
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-$(nproc)}" synth 2>&1 | tee "$work/synth.log"
end=$(date +%s)
echo "synthesis wall time: $((end - start)) s" | tee "$work/runtime.txt"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$work" \
  OPENROAD_EXE="$(command -v openroad)" RUN_SCRIPT="$PWD/syn/sta.tcl" run 2>&1 | tee "$work/sta.log"
grep -q "^wns" "$work/sta.log" || { echo "synth: timing report missing"; exit 1; }
