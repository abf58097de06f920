#!/usr/bin/env bash
# Unit testbenches of the linker, pile-up weighting, sorter and commit engine
set -uo pipefail
cd "$(dirname "$0")/.."
out=${1:-build/unit}
results=$out/results
mkdir -p "$results"
rm -f "$results"/*.status

# Tag, then the command of each job
jobs=(
  "linker_r6_t24 dv/unit/run_unit.sh linker 24 6"
  "linker_r9_t32 dv/unit/run_unit.sh linker 32 9"
  "linker_r4_t16 dv/unit/run_unit.sh linker 16 4"
  "puppi_r6_t24 dv/unit/run_unit.sh puppi 24 6"
  "puppi_r9_t16 dv/unit/run_unit.sh puppi 16 9"
  "sorter dv/unit/run_unit2.sh sorter"
  "commit dv/unit/run_unit2.sh commit"
)

run_job() {
  local tag=$1
  shift
  BUILD_DIR=$PWD/$(dirname "$out") SORTER_SIZES="6 24,9 32" "$@" >"$results/$tag.log" 2>&1
  echo $? >"$results/$tag.status"
  echo "unit $tag: exit $(cat "$results/$tag.status")"
}
export -f run_job
export out results

printf '%s\n' "${jobs[@]}" | xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c 'run_job "$@"' _
scripts/check_results.sh "$results"
