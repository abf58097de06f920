#!/usr/bin/env bash
# Line, branch and cover point coverage of the default build over every top-level scenario, then of the track
# finder in the folder tf below the output
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
export TMPDIR=${TMPDIR:-/tmp}

regions=6
tracks=24
orbit_bx=72
target=90
out=$(realpath -m "${1:-$root/build/coverage}")
sim_dir=$out/sim
binary=$sim_dir/Vdpf_tb_top
exclusions=dv/coverage/exclusions.txt
summary=$out/summary.txt

fail() {
  echo "ERROR: $*" >&2
  exit 1
}

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -f "$exclusions" ] || fail "$exclusions not found"

rm -rf "$out/tests" "$out/dat" "$summary"
mkdir -p "$sim_dir" "$out/tests" "$out/dat"

# Build, skipped when the binary is newer than every source
sources() {
  for list in rtl/dpf.f rtl/dpf_chk.f dv/tb/dpf_tb.f; do
    echo "$list"
    scripts/filelist.sh "$list"
  done
  echo dv/coverage/dpf_cover.sv
}

stale=0
if [ ! -x "$binary" ]; then
  stale=1
else
  for file in $(sources) "$0"; do
    [ "$file" -nt "$binary" ] && stale=1
  done
fi
if [ $stale -eq 1 ]; then
  echo "coverage: building r${regions}_t${tracks}"
  verilator --binary --timing --assert -O2 -j "${BUILD_JOBS:-0}" \
    -MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og" \
    --coverage-line --coverage-user \
    --x-assign unique --x-initial unique --timescale 1ns/1ps \
    --top-module dpf_tb_top \
    -GN_REGIONS="$regions" -GN_TRK="$tracks" -GORBIT_BX="$orbit_bx" \
    -f rtl/dpf.f -f rtl/dpf_chk.f dv/coverage/dpf_cover.sv -f dv/tb/dpf_tb.f \
    --Mdir "$sim_dir/obj" -o "$binary" >"$sim_dir/build.log" 2>&1 || {
    tail -n 40 "$sim_dir/build.log" >&2
    fail "build failed, see $sim_dir/build.log"
  }
  # The binary's time decides the next build, so the compiler's intermediate files are not kept
  rm -rf "$sim_dir/obj"
fi

# Scenarios
mapfile -t tests < <(python3 - <<'PY'
import sys
sys.path.insert(0, "dv/model")
import gen
print("\n".join(sorted(gen.SCENARIOS)))
PY
)
[ "${#tests[@]}" -gt 0 ] || fail "no scenarios found in dv/model/gen.py"

run_test() {
  local name=$1 dir=$out/tests/$1
  mkdir -p "$dir"
  if ! python3 dv/model/gen.py --test "$name" --regions "$regions" --tracks "$tracks" --out "$dir" \
    >"$dir/gen.log" 2>&1; then
    echo "coverage: $name generator failed, see $dir/gen.log"
    echo 1 >"$dir/status"
    return
  fi
  local stim=$dir/$name.stim exp=$dir/$name.exp
  if [ ! -f "$stim" ]; then
    stim=$dir.stim
    exp=$dir.exp
  fi
  "$binary" +stim="$stim" +exp="$exp" +verilator+rand+reset+2 +verilator+seed+1 \
    +verilator+coverage+file+"$out/dat/$name.dat" >"$dir/sim.log" 2>&1
  local status=$?
  if [ "$status" -eq 0 ] && [ ! -s "$out/dat/$name.dat" ]; then
    echo "coverage: $name wrote no coverage data" >>"$dir/sim.log"
    status=1
  fi
  echo "$status" >"$dir/status"
  echo "coverage: $name exit $status"
}
export -f run_test
export out regions tracks binary

printf '%s\n' "${tests[@]}" | xargs -P "${JOBS:-$(nproc)}" -I{} bash -c 'run_test {}'

failed=0
for name in "${tests[@]}"; do
  status=$(cat "$out/tests/$name/status" 2>/dev/null || echo missing)
  if [ "$status" != 0 ]; then
    echo "coverage: $name failed ($status), see $out/tests/$name/sim.log" >&2
    failed=1
  fi
done

# Merge
dats=("$out"/dat/*.dat)
[ -s "${dats[0]}" ] || fail "no coverage data"
verilator_coverage --write "$out/merged.dat" "${dats[@]}" >"$out/merge.log" 2>&1 ||
  fail "verilator_coverage merge failed, see $out/merge.log"

# Report
python3 dv/coverage/report.py --data "$out/merged.dat" --exclusions "$exclusions" --filelist rtl/dpf.f \
  --target "$target" --tests "${#tests[@]}" --failed-tests "$failed" --summary "$summary"
report=$?
cat "$summary"
if [ "$failed" -ne 0 ]; then
  echo "ERROR: a scenario failed, coverage is incomplete" >&2
  report=1
fi

# Track finder
echo
scripts/run_tf_coverage.sh "$out/tf" || report=1
exit "$report"
