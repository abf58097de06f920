#!/usr/bin/env bash
# Mutant table runner: run_mutants.sh [OUT_DIR] [ID...] (exit code is the verdict)
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
export TMPDIR=${TMPDIR:-/tmp}

out=${1:-build/mutants}
shift $(($# > 0 ? 1 : 0))
mkdir -p "$out"
out=$(cd "$out" && pwd)
table=$root/${MUTANT_TABLE:-mutants/table.csv}
parallel=${MUTANT_JOBS:-4}
build_jobs=${BUILD_JOBS:-2}
limit=${MUTANT_TIMEOUT:-1800}
baseline=${MUTANT_BASELINE:-1}

rows=$(python3 scripts/apply_mutant.py list "$table" "$@") || exit 1
if [ -z "$rows" ]; then
  echo "ERROR: no rows in $table" >&2
  exit 1
fi

# A full run starts clean so that no old outcome is folded in
if [ $# -eq 0 ]; then
  find "$out" -mindepth 2 -maxdepth 2 -name outcome -delete
fi

# The baseline builds the unchanged testbenches, so it runs in the build folder of make test where one is
# given. Verilator finds the snapshot's sources identical to the ones that folder was built from, and the
# baseline then builds nothing.
base_build=$(realpath -m "${MUTANT_BASE_BUILD:-$out/base/build}")

# Test command of a table entry, run from the root of a copy: TEST BUILD_DIR
test_command() {
  case $1 in
    top:*) echo "dv/run_top.sh 6 24 ${1#top:}" ;;
    unit:*) echo "dv/unit/run_unit.sh ${1#unit:} 6 24" ;;
    tf:*) echo "dv/tf/run_tf.sh 16 32 64 ${1#tf:}" ;;
    tfunit:front) echo "dv/tf/unit/front/run.sh $2 16 32 64" ;;
    tfunit:fit) echo "dv/tf/unit/fit/run.sh $2 16 32" ;;
    calo:*) echo "dv/calo/run_calo.sh 32 8 12 199 ${1#calo:}" ;;
    *) return 1 ;;
  esac
}

# One job: KEY TEST COPY, where KEY is a mutant ID or base:TEST
run_one() {
  local key=$1 test=$2 copy=$3
  local dir=$out/${key//:/-}
  local log=$dir/test.log
  local start status result command build=$copy/build
  [[ $key != base:* ]] || build=$base_build
  start=$(date +%s)
  mkdir -p "$dir"
  rm -f "$dir/outcome"

  finish() {
    echo -e "$key\t$1\t$(($(date +%s) - start))" >"$dir/outcome"
    echo "$key $test: $1 ($(($(date +%s) - start)) s)"
    # A mutant's copy and builds are not needed after its verdict, only its logs
    if [[ $key != base:* ]]; then
      rm -rf "$copy/rtl" "$copy/dv" "$copy/build"
    fi
  }

  if [[ $key != base:* ]]; then
    rm -rf "$copy"
    mkdir -p "$copy"
    cp -a "$out/base/rtl" "$out/base/dv" "$copy/"
    python3 scripts/apply_mutant.py apply "$table" "$key" "$copy" >"$dir/apply.log" 2>&1
    status=$?
    if [ $status -eq 3 ]; then
      finish "line gone"
      return
    elif [ $status -ne 0 ]; then
      finish "error"
      return
    fi
  fi

  command=$(test_command "$test" "$build") || {
    echo "ERROR: unknown test $test" >"$log"
    finish "error"
    return
  }
  if [ ! -x "$copy/${command%% *}" ]; then
    echo "ERROR: ${command%% *} is missing" >"$log"
    finish "error"
    return
  fi

  # shellcheck disable=SC2086
  (cd "$copy" && BUILD_DIR=$build BUILD_JOBS=$build_jobs \
    timeout -k 60 "$limit" $command) >"$log" 2>&1
  status=$?

  # The unit benches of the track finder give their verdict by exit code alone
  if [[ $test == tfunit:* ]] && [ $status -ne 124 ] && [ $status -ne 137 ]; then
    echo "$test: exit $status" >>"$log"
  fi

  # A failing run after a good build is a kill, a build error or a time-out never is
  if grep -Eq '^ERROR: build (of [^ ]+ )?failed' "$log"; then
    result="no build"
  elif [ $status -eq 124 ] || [ $status -eq 137 ]; then
    result=timeout
  elif grep -Eq ': exit [1-9][0-9]*( \(|$)' "$log"; then
    result=failed
  elif [ $status -eq 0 ] && grep -Eq ': exit 0( \(|$)' "$log"; then
    result=passed
  else
    result=error
  fi
  if [[ $key != base:* ]]; then
    case $result in
      failed) result=killed ;;
      passed) result=survived ;;
    esac
  fi
  finish "$result"
}
export -f run_one test_command
export out table limit build_jobs base_build

# Snapshot of the design, so that an edit during the run reaches neither the baseline nor a mutant
rm -rf "$out/base"
mkdir -p "$out/base"
cp -a rtl dv "$out/base/"

# Job list: baseline of every test named by the rows, then the mutants.
# The baseline top tests share one build, so all but the first go last.
jobs=()
late=()
if [ "$baseline" = "1" ]; then
  first_top=1
  for test in $(cut -f2 <<<"$rows" | sort -u); do
    if [[ $test == top:* ]] && [ $first_top -eq 0 ]; then
      late+=("base:$test $test $out/base")
    else
      jobs+=("base:$test $test $out/base")
      [[ $test == top:* ]] && first_top=0
    fi
  done
fi
while IFS=$'\t' read -r id test; do
  jobs+=("$id $test $out/$id")
done <<<"$rows"
jobs+=("${late[@]}")

echo "running $(wc -l <<<"$rows") mutants, $parallel at a time, time-out $limit s"
printf '%s\n' "${jobs[@]}" | xargs -P "$parallel" -L 1 bash -c 'run_one "$@"' _

report_args=(--waivers "${MUTANT_WAIVERS:-mutants/waivers.csv}" --proved "${MUTANT_PROVED:-}")
[ "$baseline" = "1" ] || report_args+=(--no-baseline)
status=0
python3 scripts/apply_mutant.py report "$table" "$out" "${report_args[@]}" || status=$?
# The baseline's builds go too once the report is written
rm -rf "$out/base/build"
exit $status
