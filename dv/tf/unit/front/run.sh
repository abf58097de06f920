#!/usr/bin/env bash
# Front unit test: run.sh BUILD_DIR N_QPT N_PHI N_STUBS [--smoke], exit code is the result
set -uo pipefail
cd "$(dirname "$0")/../../../.."

if [ $# -lt 4 ]; then
  echo "usage: $0 BUILD_DIR N_QPT N_PHI N_STUBS [--smoke]" >&2
  exit 2
fi
build=$(realpath -m "$1")
qpt=$2
phi=$3
stubs=$4
smoke=${5:-}
bench=dv/tf/unit/front
work=$build/unit/front_q${qpt}_p${phi}_s${stubs}
prefix=$work/test
mkdir -p "$work"

result() {
  echo "$1 passed, $2 failed"
  exit "$3"
}

sources=()
while read -r file; do
  [ -n "$file" ] || continue
  sources+=("$file")
done <"$bench/files.f"

BUILD_JOBS=${BUILD_JOBS:-2} dv/build_sim.sh "$work" tb_front -GN_QPT="$qpt" -GN_PHI="$phi" -GN_STUBS="$stubs" \
  "${sources[@]}" || result 0 1 1

rm -f "$prefix".stim "$prefix".exp
arguments=(--qpt "$qpt" --phi "$phi" --stubs "$stubs" --seed "${SEED:-1}" --out "$prefix")
plusargs=("+stim=$prefix.stim")
if [ "$smoke" = --smoke ]; then
  arguments+=(--smoke)
  plusargs+=(+smoke)
else
  plusargs+=("+exp=$prefix.exp")
fi
python3 "$bench/gen_front.py" "${arguments[@]}" || result 0 1 1

status=0
"$work/Vtb_front" "${plusargs[@]}" +verilator+rand+reset+2 +verilator+seed+1 >"$prefix.log" 2>&1 || status=$?
grep -v "passed, .* failed" "$prefix.log" | tail -n 60
counts=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "$prefix.log" | tail -n 1)
if [ -z "$counts" ]; then
  result 0 1 1
fi
if [ "$status" -ne 0 ] && [[ $counts == *" 0 failed" ]]; then
  # An assertion or a fatal error after the last check still fails the run
  read -r passed _ <<<"$counts"
  result "$passed" 1 1
fi
echo "$counts"
exit "$status"
