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

# Test builds use a short orbit unless ORBIT_BX is given
orbit_bx=${ORBIT_BX:-72}
if ! [[ $orbit_bx =~ ^[0-9]+$ ]] || [ "$orbit_bx" -lt 12 ] || [ "$orbit_bx" -gt 4095 ]; then
  echo "ERROR: ORBIT_BX must be 12 to 4095" >&2
  exit 2
fi
size=r${regions}_t${tracks}
if [ "$orbit_bx" -ne 72 ]; then
  size=${size}_o${orbit_bx}
fi
build_root=$(realpath -m "${BUILD_DIR:-build}")
binary=$build_root/sim/$size/Vdpf_tb_top

# A gate-level netlist has none of the modules that the checkers bind to, so CHK_F may be set empty
rtl_list=${RTL_F:-rtl/dpf.f}
chk_list=${CHK_F-rtl/dpf_chk.f}
# A top level is compiled with -Og, which builds in little more time than -O0 but simulates several times
# faster. A netlist stays at -O0, where it compiles fastest.
opt=-Og
[ -z "${RTL_F:-}" ] || opt=-O0
SIM_OPT=${SIM_OPT:-$opt} dv/build_sim.sh "$build_root/sim/$size" dpf_tb_top -GN_REGIONS="$regions" \
  -GN_TRK="$tracks" -GORBIT_BX="$orbit_bx" -f "$rtl_list" ${chk_list:+-f "$chk_list"} -f dv/tb/dpf_tb.f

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
