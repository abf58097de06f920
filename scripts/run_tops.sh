#!/usr/bin/env bash
# Top-level tests over the shipped builds; known issues are reported but do not fail the run
set -uo pipefail
cd "$(dirname "$0")/.."
build=${1:-build}
results=$build/results/top
mkdir -p "$results"
rm -f "$results"/*.status

# name regions tracks
matrix=(
  "full_occupancy 6 24" "pileup 6 24" "empty 6 24" "halo_wrap 6 24" "ties 6 24" "link_errors 6 24"
  "id_learning 6 24" "timing_errors 6 24" "commits 6 24" "commit_races 6 24" "resets 6 24" "em_pileup 6 24"
  "full_occupancy 4 24" "pileup 4 24" "halo_wrap 4 24" "link_errors 4 24"
  "full_occupancy 5 24" "pileup 5 24" "halo_wrap 5 24"
  "full_occupancy 7 24" "pileup 7 24" "halo_wrap 7 24"
  "full_occupancy 8 24" "pileup 8 24" "halo_wrap 8 24"
  "full_occupancy 9 24" "pileup 9 24" "halo_wrap 9 24" "saturation 9 24" "resets 9 24" "link_errors 9 24"
  "full_occupancy 6 16" "pileup 6 16" "halo_wrap 6 16" "ties 6 16"
  "full_occupancy 6 32" "pileup 6 32" "halo_wrap 6 32" "ties 6 32" "commits 6 32"
)

run_one() {
  local name=$1 regions=$2 tracks=$3
  local tag="${name}_r${regions}_t${tracks}"
  local log="$results/$tag.log"
  BUILD_DIR=$PWD/$build BUILD_JOBS=2 dv/run_top.sh "$name" "$regions" "$tracks" >"$log" 2>&1
  echo $? >"$results/$tag.status"
  echo "top $tag: exit $(cat "$results/$tag.status")"
}
export -f run_one
export build results

# One build per size first, then the rest of the matrix
declare -A seen=()
first=()
rest=()
for entry in "${matrix[@]}"; do
  read -r name regions tracks <<<"$entry"
  if [ -z "${seen[$regions.$tracks]:-}" ]; then
    seen[$regions.$tracks]=1
    first+=("$entry")
  else
    rest+=("$entry")
  fi
done
printf '%s\n' "${first[@]}" | xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c 'run_one "$@"' _
printf '%s\n' "${rest[@]}" | xargs -P "${JOBS:-$(nproc)}" -L 1 bash -c 'run_one "$@"' _

scripts/check_results.sh "$results"
