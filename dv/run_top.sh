#!/usr/bin/env bash
# Top-level tests: run_top.sh REGIONS TRACKS [SCENARIO...], one build for the size, exit code is the result
set -euo pipefail
cd "$(dirname "$0")/.."

if [ $# -lt 2 ]; then
  echo "usage: $0 REGIONS TRACKS [SCENARIO...]" >&2
  exit 2
fi
regions=$1
tracks=$2
shift 2
if ! [[ $regions =~ ^[0-9]+$ && $tracks =~ ^[0-9]+$ ]] ||
  [ "$regions" -lt 4 ] || [ "$regions" -gt 9 ] || [ "$tracks" -lt 16 ] || [ "$tracks" -gt 32 ]; then
  echo "ERROR: REGIONS must be 4 to 9 and TRACKS 16 to 32" >&2
  exit 2
fi

# Test builds use a short orbit
orbit_bx=72
size=r${regions}_t${tracks}
build_root=$(realpath -m "${BUILD_DIR:-build}")
binary=$build_root/sim/$size/Vdpf_tb_top

dv/build_sim.sh "$build_root/sim/$size" dpf_tb_top -GN_REGIONS="$regions" -GN_TRK="$tracks" \
  -GORBIT_BX="$orbit_bx" -f rtl/dpf.f -f rtl/dpf_chk.f -f dv/tb/dpf_tb.f

result=0
for name in "$@"; do
  out=$build_root/tests/$size/$name
  rm -rf "$out"
  mkdir -p "$out"

  status=0
  python3 dv/model/gen.py --test "$name" --regions "$regions" --tracks "$tracks" --orbit "$orbit_bx" \
    --out "$out" || status=$?
  if [ $status -eq 0 ]; then
    "$binary" +stim="$out/$name.stim" +exp="$out/$name.exp" +verilator+rand+reset+2 +verilator+seed+1 \
      2>&1 | tee "$out/sim.log" || status=${PIPESTATUS[0]}
  fi
  echo "$name r$regions t$tracks: exit $status"
  [ $status -eq 0 ] || result=1
done
exit $result
