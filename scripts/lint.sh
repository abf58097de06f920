#!/usr/bin/env bash
# Verilator -Wall and slang on every shipped build, builds in parallel
set -uo pipefail
cd "$(dirname "$0")/.."
files=$(grep -v '^//' rtl/dpf.f | grep -v '^$')
chk=$(grep -v '^//' rtl/dpf_chk.f | grep -v '^$')
out=build/lint
mkdir -p "$out"

lint_one() {
  local name=$1 regions=$2 tracks=$3 status=0
  verilator --lint-only -Wall --timing --top-module dpf_top \
    -GN_REGIONS="$regions" -GN_TRK="$tracks" $files $chk >"$out/$name.verilator.log" 2>&1 || status=1
  slang --quiet --top dpf_top -G N_REGIONS="$regions" -G N_TRK="$tracks" $files $chk \
    >"$out/$name.slang.log" 2>&1 || status=1
  if [ $status -ne 0 ]; then
    cat "$out/$name.verilator.log" "$out/$name.slang.log"
    echo "lint ${name} (N_REGIONS=${regions} N_TRK=${tracks}): FAILED"
  else
    echo "lint ${name} (N_REGIONS=${regions} N_TRK=${tracks}): clean"
  fi
  return $status
}

pids=()
for spec in "$@"; do
  IFS=: read -r name regions tracks <<<"$spec"
  lint_one "$name" "$regions" "$tracks" &
  pids+=($!)
done
status=0
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
exit $status
