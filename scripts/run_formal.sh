#!/usr/bin/env bash
# SymbiYosys and eqy jobs in formal/ (all, or the ones named after OUT), every one must end in PASS
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=${TMPDIR:-/tmp}
out=$(realpath -m "${1:-$root/build/formal}")
shift $(($# > 0 ? 1 : 0))
limit=${FORMAL_TIMEOUT:-300}
# An eqy job runs its partitions one at a time, so that the formal step keeps to one core in CI
eqy_limit=${EQY_TIMEOUT:-1200}
summary=$out/summary.txt

for tool in sby eqy yosys yosys-abc; do
  command -v "$tool" >/dev/null || {
    echo "ERROR: $tool not found" >&2
    exit 1
  }
done

mkdir -p "$out"
rm -f "$summary"
if [ $# -gt 0 ]; then
  jobs=()
  for name in "$@"; do
    if [ -f "$root/formal/$name.eqy" ]; then
      jobs+=("$root/formal/$name.eqy")
    else
      jobs+=("$root/formal/$name.sby")
    fi
  done
else
  jobs=("$root"/formal/*.sby "$root"/formal/*.eqy)
fi
for job in "${jobs[@]}"; do
  [ -f "$job" ] || {
    echo "ERROR: no job $job" >&2
    exit 1
  }
done

failed=0
for job in "${jobs[@]}"; do
  start=$(date +%s)
  if [[ $job == *.eqy ]]; then
    # eqy jobs name their files from the repository root
    name=$(basename "$job" .eqy)
    mode=equiv
    depth=
    engine=$(awk '$1 == "engine" { $1 = ""; sub(/^ /, ""); print; exit }' "$job")
    (cd "$root" && timeout "$eqy_limit" eqy -f -j 1 -d "$out/$name" "$job") >"$out/$name.log" 2>&1
    status=$?
    # eqy leaves its result as a file named after it
    result=
    for word in PASS FAIL UNKNOWN ERROR TIMEOUT; do
      [ -f "$out/$name/$word" ] && result=$word
    done
  else
    name=$(basename "$job" .sby)
    mode=$(awk '$1 == "mode" { print $2 }' "$job")
    depth=$(awk '$1 == "depth" { print $2 }' "$job")
    engine=$(awk '/^\[engines\]/ { getline; print; exit }' "$job")
    (cd "$root/formal" && timeout "$limit" sby -f -d "$out/$name" "$job") >"$out/$name.log" 2>&1
    status=$?
    result=$(cat "$out/$name/status" 2>/dev/null | awk '{ print $1 }')
  fi
  seconds=$(($(date +%s) - start))
  [ "$status" -eq 124 ] && result=TIMEOUT
  [ -n "$result" ] || result=ERROR
  if [ "$status" -ne 0 ] || [ "$result" != PASS ]; then
    if grep -q "^formal_$name " "$root/dv/known_issues.txt"; then
      result="$result (known issue)"
    else
      failed=1
    fi
  fi
  line=$(printf '%-24s %-6s %-14s depth %-4s %-8s %4d s' "$name" "$mode" "$engine" "${depth:--}" "$result" "$seconds")
  echo "$line" | tee -a "$summary"
done

if [ "$failed" -ne 0 ]; then
  echo "ERROR: a formal job did not pass, see $out" >&2
  exit 1
fi
