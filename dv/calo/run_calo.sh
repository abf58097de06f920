#!/usr/bin/env bash
# Calorimeter trigger top-level tests: run_calo.sh N_ETA N_CORE N_JETS OUT_DELAY [SCENARIO...], exit code is the result
set -euo pipefail
cd "$(dirname "$0")/../.."

if [ $# -lt 4 ]; then
  echo "usage: $0 N_ETA N_CORE N_JETS OUT_DELAY [SCENARIO...]" >&2
  exit 2
fi
n_eta=$1
n_core=$2
n_jets=$3
out_delay=$4
shift 4
if ! [[ $n_eta =~ ^[0-9]+$ && $n_core =~ ^[0-9]+$ && $n_jets =~ ^[0-9]+$ && $out_delay =~ ^[0-9]+$ ]] ||
  [ "$n_eta" -lt 16 ] || [ "$n_eta" -gt 32 ] || [ $((n_eta % 2)) -ne 0 ] ||
  { [ "$n_core" -ne 4 ] && [ "$n_core" -ne 8 ]; } ||
  [ "$n_jets" -lt 4 ] || [ "$n_jets" -gt 16 ] ||
  [ "$out_delay" -lt 142 ] || [ "$out_delay" -gt 240 ]; then
  echo "ERROR: N_ETA must be even from 16 to 32, N_CORE 4 or 8, N_JETS 4 to 16 and OUT_DELAY 142 to 240" >&2
  exit 2
fi

orbit_bx=${ORBIT_BX:-72}
size=e${n_eta}_c${n_core}_j${n_jets}_d${out_delay}
if [ "$orbit_bx" -ne 72 ]; then
  size=${size}_o${orbit_bx}
fi
build_root=$(realpath -m "${BUILD_DIR:-build}")
binary=$build_root/calo/sim/$size/Vcalo_tb_top

# A gate-level netlist has none of the modules that the checkers bind to, so CHK_F may be set empty
chk_list=${CHK_F-rtl/dpf_calo_chk.f}

# -Og builds in little more time than -O0 and simulates several times faster, and a netlist stays at -O0
opt=-Og
[ -z "${RTL_F:-}" ] || opt=-O0
SIM_OPT=${SIM_OPT:-$opt} dv/build_sim.sh "$build_root/calo/sim/$size" calo_tb_top -GN_ETA="$n_eta" \
  -GN_CORE="$n_core" -GN_JETS="$n_jets" -GOUT_DELAY="$out_delay" -GORBIT_BX="$orbit_bx" \
  -f "${RTL_F:-rtl/dpf_calo.f}" ${chk_list:+-f "$chk_list"} -f dv/calo/tb/calo_tb.f

result=0
for name in "$@"; do
  out=$build_root/calo/tests/$size/$name
  rm -rf "$out"
  mkdir -p "$out"

  status=0
  start=$SECONDS
  python3 dv/calo/model/calo_gen.py --test "$name" --n-eta "$n_eta" --n-core "$n_core" --n-jets "$n_jets" \
    --out-delay "$out_delay" --orbit "$orbit_bx" --out "$out" || status=$?
  if [ $status -eq 0 ]; then
    "$binary" +stim="$out/$name.stim" +exp="$out/$name.exp" +verilator+rand+reset+2 +verilator+seed+1 \
      2>&1 | tee "$out/sim.log" || status=${PIPESTATUS[0]}
  fi
  echo "$name $size: exit $status ($((SECONDS - start)) s)"
  [ $status -eq 0 ] || result=1
done
exit $result
