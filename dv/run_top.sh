#!/usr/bin/env bash
# Top-level test: run_top.sh NAME REGIONS TRACKS (exit code is the result)
set -euo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 NAME REGIONS TRACKS" >&2
  exit 2
fi
name=$1
regions=$2
tracks=$3

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
export TMPDIR=${TMPDIR:-/tmp}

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

# Overrides for bench bring-up and debug
build_root=${BUILD_DIR:-$root/build}
rtl_list=${RTL_F:-rtl/dpf.f}
# A gate-level netlist has none of the modules the checkers bind to, so CHK_F may be set empty
chk_list=${CHK_F-rtl/dpf_chk.f}
generator=${DPF_GEN:-python3 dv/model/gen.py}
seed=${SEED:-1}
sim_args=${SIM_ARGS:-}

build=r${regions}_t${tracks}
if [ "$orbit_bx" -ne 72 ]; then
  build=${build}_o${orbit_bx}
fi
test_out=$build_root/tests/$build/$name
sim_dir=$build_root/sim/$build
binary=$sim_dir/Vdpf_tb_top

# Test files
mkdir -p "$(dirname "$test_out")"
rm -f "$test_out.stim" "$test_out.exp" "$test_out/$name.stim" "$test_out/$name.exp"
$generator --test "$name" --regions "$regions" --tracks "$tracks" --orbit "$orbit_bx" --out "$test_out"
if [ -f "$test_out.stim" ] && [ -f "$test_out.exp" ]; then
  stim=$test_out.stim
  exp=$test_out.exp
elif [ -f "$test_out/$name.stim" ] && [ -f "$test_out/$name.exp" ]; then
  stim=$test_out/$name.stim
  exp=$test_out/$name.exp
else
  echo "ERROR: generator wrote no $name.stim and $name.exp under $test_out" >&2
  exit 1
fi

# Build once per size, rebuilt when a source is newer than the binary
sources() {
  for list in "$rtl_list" $chk_list dv/tb/dpf_tb.f; do
    echo "$list"
    grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*[-+#]' -e '^[[:space:]]*//' "$list"
  done
}

mkdir -p "$sim_dir"
(
  # Parallel runs of one size share the build, so they queue here
  flock 9
  stale=0
  if [ ! -x "$binary" ]; then
    stale=1
  else
    for file in $(sources) "$0"; do
      if [ "$file" -nt "$binary" ]; then
        stale=1
      fi
    done
  fi
  if [ $stale -eq 1 ]; then
    # The generated C++ is compiled without optimization: it builds several times faster and the tests
    # are short, so the slower simulation costs less than the build would.
    verilator --binary --timing --assert -O2 -j "${BUILD_JOBS:-0}" \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      --x-assign unique --x-initial unique --timescale 1ns/1ps \
      --top-module dpf_tb_top \
      -GN_REGIONS="$regions" -GN_TRK="$tracks" -GORBIT_BX="$orbit_bx" \
      -f "$rtl_list" ${chk_list:+-f "$chk_list"} -f dv/tb/dpf_tb.f \
      --Mdir "$sim_dir/obj" -o "$binary" >"$sim_dir/build.log" 2>&1 || {
      cat "$sim_dir/build.log" >&2
      echo "ERROR: build failed, see $sim_dir/build.log" >&2
      exit 1
    }
  fi
) 9>"$sim_dir/.lock"

# Run
set +e
# shellcheck disable=SC2086
"$binary" +stim="$stim" +exp="$exp" +verilator+rand+reset+2 +verilator+seed+"$seed" $sim_args 2>&1 |
  tee "$test_out.log"
status=${PIPESTATUS[0]}
set -e
echo "$name r$regions t$tracks: exit $status"
exit "$status"
