#!/usr/bin/env bash
# Top-level tests over the shipped builds; known issues are reported but do not fail the run
set -uo pipefail
cd "$(dirname "$0")/.."
build=${1:-build}
results=$build/results/top
mkdir -p "$results"
rm -f "$results"/*.status

# One test a line: name regions tracks
mapfile -t matrix < <(grep -v -e '^#' -e '^[[:space:]]*$' dv/top_tests.txt)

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
