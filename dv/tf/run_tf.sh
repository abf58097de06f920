#!/usr/bin/env bash
# Track finder top-level tests: run_tf.sh N_QPT N_PHI N_STUBS [SCENARIO...], exit code is the result
set -euo pipefail
cd "$(dirname "$0")/../.."

if [ $# -lt 3 ]; then
  echo "usage: $0 N_QPT N_PHI N_STUBS [SCENARIO...]" >&2
  exit 2
fi
n_qpt=$1
n_phi=$2
n_stubs=$3
shift 3
if ! [[ $n_qpt =~ ^[0-9]+$ && $n_phi =~ ^[0-9]+$ && $n_stubs =~ ^[0-9]+$ ]] ||
  [ "$n_qpt" -lt 8 ] || [ "$n_qpt" -gt 32 ] || [ $((n_qpt % 2)) -ne 0 ] ||
  [ "$n_phi" -lt 16 ] || [ "$n_phi" -gt 64 ] || [ $((n_phi & (n_phi - 1))) -ne 0 ] ||
  [ "$n_stubs" -lt 16 ] || [ "$n_stubs" -gt 64 ]; then
  echo "ERROR: N_QPT must be even from 8 to 32, N_PHI a power of two from 16 to 64 and N_STUBS 16 to 64" >&2
  exit 2
fi

orbit_bx=${ORBIT_BX:-72}
size=q${n_qpt}_p${n_phi}_s${n_stubs}
if [ "$orbit_bx" -ne 72 ]; then
  size=${size}_o${orbit_bx}
fi
build_root=$(realpath -m "${BUILD_DIR:-build}")
binary=$build_root/tf/sim/$size/Vtf_tb_top

# A gate-level netlist has none of the modules that the checkers bind to, so CHK_F may be set empty
chk_list=${CHK_F-rtl/dpf_tf_chk.f}

# A top level is compiled with -Og, which builds in little more time than -O0 but simulates several times
# faster. A netlist stays at -O0, where it compiles fastest.
opt=-Og
[ -z "${RTL_F:-}" ] || opt=-O0
SIM_OPT=${SIM_OPT:-$opt} dv/build_sim.sh "$build_root/tf/sim/$size" tf_tb_top -GN_QPT="$n_qpt" \
  -GN_PHI="$n_phi" -GN_STUBS="$n_stubs" -GORBIT_BX="$orbit_bx" -f "${RTL_F:-rtl/dpf_tf.f}" \
  ${chk_list:+-f "$chk_list"} -f dv/tf/tb/tf_tb.f

result=0
for name in "$@"; do
  out=$build_root/tf/tests/$size/$name
  rm -rf "$out"
  mkdir -p "$out"

  status=0
  start=$SECONDS
  python3 dv/tf/model/tf_gen.py --test "$name" --n-qpt "$n_qpt" --n-phi "$n_phi" --n-stubs "$n_stubs" \
    --orbit "$orbit_bx" --out "$out" || status=$?
  if [ $status -eq 0 ]; then
    "$binary" +stim="$out/$name.stim" +exp="$out/$name.exp" +verilator+rand+reset+2 +verilator+seed+1 \
      2>&1 | tee "$out/sim.log" || status=${PIPESTATUS[0]}
  fi
  echo "$name $size: exit $status ($((SECONDS - start)) s)"
  [ $status -eq 0 ] || result=1
done
exit $result
