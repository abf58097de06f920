#!/usr/bin/env bash
# Track finder line, branch and cover point coverage of the default build over its scenarios of the test list
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
export TMPDIR=${TMPDIR:-/tmp}

n_qpt=16
n_phi=32
n_stubs=64
orbit_bx=72
target=90
out=$(realpath -m "${1:-$root/build/coverage/tf}")
sim_dir=$out/sim
binary=$sim_dir/Vtf_tb_top
test_list=dv/tf/tf_tests.txt
cover_file=dv/coverage/tf_cover.sv
exclusions=dv/coverage/tf_exclusions.txt
summary=$out/summary.txt

fail() {
  echo "ERROR: $*" >&2
  exit 1
}

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
for file in "$test_list" "$cover_file" "$exclusions"; do
  [ -f "$file" ] || fail "$file not found"
done

rm -rf "$out/tests" "$out/dat" "$summary"
mkdir -p "$sim_dir" "$out/tests" "$out/dat"

# Build, skipped when the binary is newer than every source
sources() {
  for list in rtl/dpf_tf.f rtl/dpf_tf_chk.f dv/tf/tb/tf_tb.f; do
    echo "$list"
    scripts/filelist.sh "$list"
  done
  echo "$cover_file"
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
  echo "coverage: building q${n_qpt}_p${n_phi}_s${n_stubs}"
  verilator --binary --timing --assert -O2 -j "${BUILD_JOBS:-0}" \
    -MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og" \
    --coverage-line --coverage-user \
    --x-assign unique --x-initial unique --timescale 1ns/1ps \
    --top-module tf_tb_top \
    -GN_QPT="$n_qpt" -GN_PHI="$n_phi" -GN_STUBS="$n_stubs" -GORBIT_BX="$orbit_bx" \
    -f rtl/dpf_tf.f -f rtl/dpf_tf_chk.f "$cover_file" -f dv/tf/tb/tf_tb.f \
    --Mdir "$sim_dir/obj" -o "$binary" >"$sim_dir/build.log" 2>&1 || {
    tail -n 40 "$sim_dir/build.log" >&2
    fail "build failed, see $sim_dir/build.log"
  }
  rm -rf "$sim_dir/obj"
fi

# Scenarios of the default build
mapfile -t tests < <(awk -v size="$n_qpt $n_phi $n_stubs" -v orbit="$orbit_bx" \
  '!/^[[:space:]]*(#|$)/ && $2 " " $3 " " $4 == size && (NF < 5 ? 72 : $5) == orbit { print $1 }' "$test_list")
[ "${#tests[@]}" -gt 0 ] || fail "no scenario of q${n_qpt}_p${n_phi}_s${n_stubs} in $test_list"

run_test() {
  local name=$1 dir=$out/tests/$1
  mkdir -p "$dir"
  if ! python3 dv/tf/model/tf_gen.py --test "$name" --n-qpt "$n_qpt" --n-phi "$n_phi" --n-stubs "$n_stubs" \
    --orbit "$orbit_bx" --out "$dir" >"$dir/gen.log" 2>&1; then
    echo "coverage: $name generator failed, see $dir/gen.log"
    echo 1 >"$dir/status"
    return
  fi
  "$binary" +stim="$dir/$name.stim" +exp="$dir/$name.exp" +verilator+rand+reset+2 +verilator+seed+1 \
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
export out n_qpt n_phi n_stubs orbit_bx binary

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
python3 dv/coverage/report.py --data "$out/merged.dat" --exclusions "$exclusions" --filelist rtl/dpf_tf.f \
  --shared-filelist rtl/dpf.f --cover-file "$cover_file" \
  --title "Track finder coverage of the default build (N_QPT $n_qpt, N_PHI $n_phi, N_STUBS $n_stubs, ORBIT_BX $orbit_bx)" \
  --target "$target" --tests "${#tests[@]}" --failed-tests "$failed" --summary "$summary"
report=$?
cat "$summary"
if [ "$failed" -ne 0 ]; then
  fail "a scenario failed, coverage is incomplete"
fi
exit "$report"
