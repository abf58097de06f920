#!/usr/bin/env bash
# Unit test: run_unit.sh BENCH REGIONS TRACKS, exit code is the result
set -euo pipefail
cd "$(dirname "$0")/../.."

if [ $# -ne 3 ]; then
  echo "usage: $0 BENCH REGIONS TRACKS" >&2
  exit 2
fi
bench=$1
regions=$2
tracks=$3
bench_dir=dv/unit/$bench
if [ ! -f "$bench_dir/tb_$bench.sv" ] || [ ! -f "$bench_dir/gen_$bench.py" ]; then
  echo "ERROR: no bench $bench_dir/tb_$bench.sv with generator gen_$bench.py" >&2
  exit 2
fi

size=r${regions}_t${tracks}
work=$(realpath -m "${BUILD_DIR:-build}")/unit/${bench}_$size
prefix=$work/test
mkdir -p "$work"

# A bench with more sources than its testbench lists them all in its own files.f
sources=("$bench_dir/tb_$bench.sv")
[ ! -f "$bench_dir/files.f" ] || sources=(-f "$bench_dir/files.f")

# Compiled with -Og like the top levels, since the commit engine's bench runs for a minute at -O0
SIM_OPT=${SIM_OPT:--Og} dv/build_sim.sh "$work" "tb_$bench" -GN_REGIONS="$regions" -GN_TRK="$tracks" \
  -f rtl/dpf.f -f rtl/dpf_chk.f "${sources[@]}"

# The commit engine's generator takes no track count and writes one data file
arguments=(--regions "$regions" --seed 1 --out "$prefix")
[ "$bench" = commit ] || arguments+=(--tracks "$tracks")
rm -f "$prefix".*
python3 "$bench_dir/gen_$bench.py" "${arguments[@]}"
plusargs=()
for kind in stim exp data; do
  [ ! -s "$prefix.$kind" ] || plusargs+=("+$kind=$prefix.$kind")
done
[ ${#plusargs[@]} -gt 0 ] || {
  echo "ERROR: gen_$bench.py wrote no stimulus under $prefix" >&2
  exit 1
}

status=0
"$work/Vtb_$bench" "${plusargs[@]}" +verilator+rand+reset+2 +verilator+seed+1 2>&1 | tee "$prefix.log" ||
  status=${PIPESTATUS[0]}
echo "$bench r$regions t$tracks: exit $status"
exit $status
