#!/usr/bin/env bash
# ASAP7 layout of single units with the OpenROAD flow: pnr.sh WORK UNIT...
set -euo pipefail
cd "$(dirname "$0")/.."
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
if [ $# -lt 2 ]; then
  echo "usage: $0 WORK UNIT..." >&2
  exit 2
fi
work=$(realpath -m "$1")
shift
units=("$@")
export TMPDIR=/tmp

# One unit at a time, so the flow keeps to NUM_CORES
for unit in "${units[@]}"; do
  dir=$work/$unit
  mkdir -p "$dir"
  echo "pnr $unit: started $(date +%T), log in $dir/flow.log"
  rm -f "$dir/logs/asap7/$unit/base/pnr_check.log"
  touch "$dir/started"
  set +e
  /usr/bin/time -v -o "$dir/time.new" \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$dir" UNIT="$unit" \
    NUM_CORES="${NUM_CORES:-2}" >"$dir/flow.log" 2>&1
  status=$?
  set -e
  echo "pnr $unit: flow exit $status"

  # Run time and memory belong to the run that wrote the final report, so an up-to-date flow keeps them
  finish=$dir/logs/asap7/$unit/base/6_report.json
  if [ $status -ne 0 ] || [ ! -f "$dir/time.txt" ] || [ "$finish" -nt "$dir/started" ]; then
    mv "$dir/time.new" "$dir/time.txt"
  else
    rm "$dir/time.new"
  fi

  # Worst slack per corner and unrouted nets, which the flow's own reports do not give
  if [ $status -eq 0 ]; then
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$dir" UNIT="$unit" \
      RUN_SCRIPT="$PWD/syn/pnr_check.tcl" RUN_LOG_NAME_STEM=pnr_check run >"$dir/check.log" 2>&1 ||
      echo "pnr $unit: check failed, see $dir/check.log"
  fi
done

python3 syn/pnr_report.py "$work" "${units[@]}"
