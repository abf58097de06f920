#!/usr/bin/env bash
# Job pool: run_jobs.sh RESULTS, one job a line on stdin as TAG NEED COMMAND..., where NEED is a tag or -
set -uo pipefail
cd "$(dirname "$0")/.."
results=$1
jobs=${JOBS:-$(nproc)}
known=dv/known_issues.txt
mkdir -p "$results"
rm -f "$results"/*.status "$results"/*.log

run_job() {
  local tag=$1 need=$2 start=$SECONDS status
  shift 2
  if [ "$need" != - ] && [ "$(cat "$results/$need.status")" != 0 ]; then
    echo "not run because $need failed" >"$results/$tag.log"
    status="not run"
    echo "$tag: not run, $need failed"
  else
    "$@" >"$results/$tag.log" 2>&1
    status=$?
    echo "$tag: exit $status ($((SECONDS - start)) s)"
  fi

  # The scheduler starts the jobs that need this one when the file appears, so it must appear whole
  echo "$status" >"$results/$tag.status.new"
  mv "$results/$tag.status.new" "$results/$tag.status"
}

mapfile -t pending < <(grep -v '^[[:space:]]*$')
set -f
tags=()
for line in "${pending[@]}"; do
  tags+=("${line%% *}")
done

# Start the first job of the list whose NEED has finished, so a scenario goes ahead of any job listed
# after it once its build is done
running=0
while ((${#pending[@]})); do
  next=
  for i in "${!pending[@]}"; do
    read -r tag need _ <<<"${pending[i]}"
    if [ "$need" = - ] || [ -e "$results/$need.status" ]; then
      next=$i
      break
    fi
  done

  if [ -n "$next" ] && ((running < jobs)); then
    # shellcheck disable=SC2086
    run_job ${pending[next]} &
    unset "pending[next]"
    running=$((running + 1))
  elif ((running > 0)); then
    wait -n
    running=$((running - 1))
  else
    echo "no job can start, the rest need jobs that are not in the list"
    break
  fi
done
wait

# Verdict, where a failure listed in the known issues does not count
passed=0
failed=0
known_failed=0
for tag in "${tags[@]}"; do
  status=$(cat "$results/$tag.status" 2>/dev/null || echo "not run")
  if [ "$status" = 0 ]; then
    passed=$((passed + 1))
  elif grep -q "^$tag " "$known"; then
    known_failed=$((known_failed + 1))
    echo "known issue: $tag ($status), see $known"
  else
    failed=$((failed + 1))
    echo "FAILED: $tag ($status), log $results/$tag.log"
    tail -n 20 "$results/$tag.log" 2>/dev/null | sed 's/^/    /'
  fi
done
echo "$(basename "$results"): $passed passed, $failed failed, $known_failed known issues"
[ "$failed" -eq 0 ]
