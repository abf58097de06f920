#!/usr/bin/env bash
# Unit test of the linker or the pile-up weighting: run_unit.sh UNIT TRACKS REGIONS [SEED] (exit code is the result)
set -euo pipefail

if [ $# -lt 3 ] || [ $# -gt 4 ]; then
  echo "usage: $0 linker|puppi TRACKS REGIONS [SEED]" >&2
  exit 2
fi
unit=$1
tracks=$2
regions=$3
seed=${4:-1}

case $unit in
  linker | puppi) ;;
  *)
    echo "ERROR: unknown unit $unit" >&2
    exit 2
    ;;
esac

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
export TMPDIR=${TMPDIR:-/tmp}

build_root=${BUILD_DIR:-$root/build}
work=$build_root/unit/${unit}_r${regions}_t${tracks}
binary=$work/Vtb_$unit
prefix=$work/seed$seed
mkdir -p "$work"

# Stimulus and expected records
python3 "dv/unit/$unit/gen_$unit.py" --regions "$regions" --tracks "$tracks" --seed "$seed" --out "$prefix"
for file in "$prefix.stim" "$prefix.exp"; do
  if [ ! -s "$file" ]; then
    echo "ERROR: generator wrote no $file" >&2
    exit 1
  fi
done

# RTL and checker file lists, and the sources that make the build stale
rtl_f=rtl/dpf.f
chk_f=rtl/dpf_chk.f
for list in "$rtl_f" "$chk_f"; do
  if [ ! -f "$list" ]; then
    echo "ERROR: file list $list is missing" >&2
    exit 1
  fi
done
sources() {
  for list in "$rtl_f" "$chk_f"; do
    echo "$list"
    grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*[-+#]' -e '^[[:space:]]*//' "$list"
  done
  echo "dv/unit/$unit/tb_$unit.sv"
}

# Build once per unit and size, rebuilt when a source is newer than the binary
(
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
      --top-module "tb_$unit" \
      -GN_REGIONS="$regions" -GN_TRK="$tracks" \
      -f "$rtl_f" -f "$chk_f" "dv/unit/$unit/tb_$unit.sv" \
      --Mdir "$work/obj" -o "$binary" >"$work/build.log" 2>&1 || {
      cat "$work/build.log" >&2
      echo "ERROR: build failed, see $work/build.log" >&2
      exit 1
    }
  fi
) 9>"$work/.lock"

# Run
set +e
"$binary" +stim="$prefix.stim" +exp="$prefix.exp" +verilator+rand+reset+2 +verilator+seed+"$seed" 2>&1 |
  tee "$prefix.log"
status=${PIPESTATUS[0]}
set -e
echo "$unit r$regions t$tracks seed $seed: exit $status"
exit "$status"
