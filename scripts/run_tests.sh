#!/usr/bin/env bash
# Self-checking tests in one job pool: run_tests.sh BUILD [GROUP...], groups unit, top, regs, model-test, weight, tf
# and calo
set -euo pipefail
cd "$(dirname "$0")/.."
build=$(realpath -m "${1:-build}")
shift $(($# > 0 ? 1 : 0))
groups=" ${*:-unit top regs model-test weight tf calo} "

# Unit benches: bench regions tracks
units=(
  "linker 9 32"
  "sorter 9 32"
  "linker 6 24"
  "puppi 6 24"
  "sorter 6 24"
  "puppi 9 16"
  "linker 4 16"
  "commit 6 24"
)

# Each list line is a scenario and its build, then optionally the build's ORBIT_BX. A line without it runs at
# the test orbit of 72, which the runners take by default, so its jobs keep their names and commands.
test_orbit=72

check_list() {
  local list=$1 fields=$2
  awk -v fields="$fields" -v list="$list" '
    !/^#/ && NF && (NF < fields || NF > fields + 1 || (NF > fields && $NF !~ /^[0-9]+$/)) {
      print list ":" NR ": expected " fields - 1 " build fields and an optional orbit" > "/dev/stderr"
      bad = 1
    }
    END { exit bad }' "$list"
}
check_list dv/top_tests.txt 3
check_list dv/tf/tf_tests.txt 4
check_list dv/calo/calo_tests.txt 5

# Runner with the orbit of a build, and the suffix of its job names
runner() {
  local script=$1 orbit=$2
  if [ "$orbit" = "$test_orbit" ]; then
    echo "$script"
  else
    echo "env ORBIT_BX=$orbit $script"
  fi
}
suffix() {
  [ "$1" = "$test_orbit" ] || echo "_o$1"
}

# Top-level tests: scenario regions tracks [orbit]
mapfile -t tops < <(grep -v -e '^#' -e '^[[:space:]]*$' dv/top_tests.txt)
[ ${#tops[@]} -gt 0 ] || {
  echo "no tests in dv/top_tests.txt" >&2
  exit 1
}

# Track finder tests: scenario n_qpt n_phi n_stubs [orbit]
mapfile -t tf_tops < <(grep -v -e '^#' -e '^[[:space:]]*$' dv/tf/tf_tests.txt)
[ ${#tf_tops[@]} -gt 0 ] || {
  echo "no tests in dv/tf/tf_tests.txt" >&2
  exit 1
}

# Calorimeter trigger tests: scenario n_eta n_core n_jets out_delay [orbit]
mapfile -t calo_tops < <(grep -v -e '^#' -e '^[[:space:]]*$' dv/calo/calo_tests.txt)
[ ${#calo_tops[@]} -gt 0 ] || {
  echo "no tests in dv/calo/calo_tests.txt" >&2
  exit 1
}

# Sizes with their orbit, most scenarios first
mapfile -t sizes < <(printf '%s\n' "${tops[@]}" |
  awk -v orbit="$test_orbit" '{ print $2, $3, (NF > 3 ? $4 : orbit) }' | sort | uniq -c | sort -k1,1nr -s |
  awk '{ print $2, $3, $4 }')
mapfile -t tf_sizes < <(printf '%s\n' "${tf_tops[@]}" |
  awk -v orbit="$test_orbit" '{ print $2, $3, $4, (NF > 4 ? $5 : orbit) }' | sort | uniq -c | sort -k1,1nr -s |
  awk '{ print $2, $3, $4, $5 }')
mapfile -t calo_sizes < <(printf '%s\n' "${calo_tops[@]}" |
  awk -v orbit="$test_orbit" '{ print $2, $3, $4, $5, (NF > 5 ? $6 : orbit) }' | sort | uniq -c | sort -k1,1nr -s |
  awk '{ print $2, $3, $4, $5, $6 }')

# Top-level builds, each followed by its scenarios, then the units. The pool starts the first job that is
# ready, so the scenarios of a finished build go ahead of the jobs listed after them.
job_list() {
  if [[ $groups == *" top "* ]]; then
    for size in "${sizes[@]}"; do
      read -r regions tracks orbit <<<"$size"
      tag=r${regions}_t${tracks}$(suffix "$orbit")
      run=$(runner dv/run_top.sh "$orbit")
      echo "build_$tag - $run $regions $tracks"
      for test in "${tops[@]}"; do
        read -r name test_regions test_tracks test_orbit_bx <<<"$test"
        [ "$test_regions $test_tracks ${test_orbit_bx:-$test_orbit}" != "$size" ] ||
          echo "${name}_$tag build_$tag $run $regions $tracks $name"
      done
    done
  fi
  if [[ $groups == *" tf "* ]]; then
    for size in "${tf_sizes[@]}"; do
      read -r n_qpt n_phi n_stubs orbit <<<"$size"
      tag=q${n_qpt}_p${n_phi}_s${n_stubs}$(suffix "$orbit")
      run=$(runner dv/tf/run_tf.sh "$orbit")
      echo "tf_build_$tag - $run $n_qpt $n_phi $n_stubs"
      for test in "${tf_tops[@]}"; do
        read -r name test_qpt test_phi test_stubs test_orbit_bx <<<"$test"
        [ "$test_qpt $test_phi $test_stubs ${test_orbit_bx:-$test_orbit}" != "$size" ] ||
          echo "tf_${name}_$tag tf_build_$tag $run $n_qpt $n_phi $n_stubs $name"
      done
    done
    for size in "16 32 64" "8 64 16"; do
      read -r n_qpt n_phi n_stubs <<<"$size"
      echo "tf_unit_front_q${n_qpt}_p${n_phi}_s${n_stubs} - dv/tf/unit/front/run.sh $build $n_qpt $n_phi $n_stubs"
    done
    for size in "16 32" "32 16"; do
      read -r n_qpt n_phi <<<"$size"
      echo "tf_unit_fit_q${n_qpt}_p${n_phi} - dv/tf/unit/fit/run.sh $build $n_qpt $n_phi"
    done
    echo "tf_chain - dv/tf/chain/run_chain.sh"
    echo "tf_model_test - python3 -m unittest discover -s dv/tf/model"
    echo "tf_accuracy - python3 dv/tf/model/tf_accuracy.py"
  fi
  if [[ $groups == *" calo "* ]]; then
    for size in "${calo_sizes[@]}"; do
      read -r n_eta n_core n_jets out_delay orbit <<<"$size"
      tag=e${n_eta}_c${n_core}_j${n_jets}_d${out_delay}$(suffix "$orbit")
      run=$(runner dv/calo/run_calo.sh "$orbit")
      echo "calo_build_$tag - $run $n_eta $n_core $n_jets $out_delay"
      for test in "${calo_tops[@]}"; do
        read -r name test_eta test_core test_jets test_delay test_orbit_bx <<<"$test"
        [ "$test_eta $test_core $test_jets $test_delay ${test_orbit_bx:-$test_orbit}" != "$size" ] ||
          echo "calo_${name}_$tag calo_build_$tag $run $n_eta $n_core $n_jets $out_delay $name"
      done
    done
    echo "calo_chain - dv/calo/chain/run_chain.sh chain"
    echo "calo_chain_particles - dv/calo/chain/run_chain.sh particles"
    # The pool splits a job line on spaces without removing quotes, so the pattern goes unquoted
    echo "calo_model_test - python3 -m unittest discover -s dv/calo/model -p test_calo_*.py"
    echo "calo_accuracy - python3 dv/calo/model/calo_accuracy.py"
  fi
  if [[ $groups == *" unit "* ]]; then
    for unit in "${units[@]}"; do
      read -r bench regions tracks <<<"$unit"
      echo "${bench}_r${regions}_t${tracks} - dv/unit/run_unit.sh $bench $regions $tracks"
    done
    for size in default small; do
      echo "sort_rank_$size - dv/unit/sort_stages/run.sh rank $size"
      echo "sort_merge_$size - dv/unit/sort_stages/run.sh merge $size"
    done
  fi
  for target in regs model-test weight; do
    [[ $groups != *" $target "* ]] || echo "$target - make --no-print-directory $target"
  done
}

job_list | BUILD_DIR=$build BUILD_JOBS=1 scripts/run_jobs.sh "$build/results/test"
