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

# Top-level tests: scenario regions tracks
mapfile -t tops < <(grep -v -e '^#' -e '^[[:space:]]*$' dv/top_tests.txt)
[ ${#tops[@]} -gt 0 ] || {
  echo "no tests in dv/top_tests.txt" >&2
  exit 1
}

# Track finder tests: scenario n_qpt n_phi n_stubs
mapfile -t tf_tops < <(grep -v -e '^#' -e '^[[:space:]]*$' dv/tf/tf_tests.txt)
[ ${#tf_tops[@]} -gt 0 ] || {
  echo "no tests in dv/tf/tf_tests.txt" >&2
  exit 1
}

# Calorimeter trigger tests: scenario n_eta n_core n_jets out_delay
mapfile -t calo_tops < <(grep -v -e '^#' -e '^[[:space:]]*$' dv/calo/calo_tests.txt)
[ ${#calo_tops[@]} -gt 0 ] || {
  echo "no tests in dv/calo/calo_tests.txt" >&2
  exit 1
}

# Sizes, most scenarios first
mapfile -t sizes < <(printf '%s\n' "${tops[@]}" | awk '{ print $2, $3 }' | sort | uniq -c | sort -k1,1nr -s |
  awk '{ print $2, $3 }')
mapfile -t tf_sizes < <(printf '%s\n' "${tf_tops[@]}" | awk '{ print $2, $3, $4 }' | sort | uniq -c |
  sort -k1,1nr -s | awk '{ print $2, $3, $4 }')
mapfile -t calo_sizes < <(printf '%s\n' "${calo_tops[@]}" | awk '{ print $2, $3, $4, $5 }' | sort | uniq -c |
  sort -k1,1nr -s | awk '{ print $2, $3, $4, $5 }')

# Top-level builds, each followed by its scenarios, then the units. The pool starts the first job that is
# ready, so the scenarios of a finished build go ahead of the jobs listed after them.
job_list() {
  if [[ $groups == *" top "* ]]; then
    for size in "${sizes[@]}"; do
      read -r regions tracks <<<"$size"
      build=build_r${regions}_t${tracks}
      echo "$build - dv/run_top.sh $regions $tracks"
      for test in "${tops[@]}"; do
        read -r name test_regions test_tracks <<<"$test"
        [ "$test_regions $test_tracks" != "$size" ] ||
          echo "${name}_r${regions}_t${tracks} $build dv/run_top.sh $regions $tracks $name"
      done
    done
  fi
  if [[ $groups == *" tf "* ]]; then
    for size in "${tf_sizes[@]}"; do
      read -r n_qpt n_phi n_stubs <<<"$size"
      tag=q${n_qpt}_p${n_phi}_s${n_stubs}
      echo "tf_build_$tag - dv/tf/run_tf.sh $n_qpt $n_phi $n_stubs"
      for test in "${tf_tops[@]}"; do
        read -r name test_qpt test_phi test_stubs <<<"$test"
        [ "$test_qpt $test_phi $test_stubs" != "$size" ] ||
          echo "tf_${name}_$tag tf_build_$tag dv/tf/run_tf.sh $n_qpt $n_phi $n_stubs $name"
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
      read -r n_eta n_core n_jets out_delay <<<"$size"
      tag=e${n_eta}_c${n_core}_j${n_jets}_d${out_delay}
      echo "calo_build_$tag - dv/calo/run_calo.sh $n_eta $n_core $n_jets $out_delay"
      for test in "${calo_tops[@]}"; do
        read -r name test_eta test_core test_jets test_delay <<<"$test"
        [ "$test_eta $test_core $test_jets $test_delay" != "$size" ] ||
          echo "calo_${name}_$tag calo_build_$tag dv/calo/run_calo.sh $n_eta $n_core $n_jets $out_delay $name"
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
