#!/usr/bin/env bash
# Source files of .f lists, one a line: filelist.sh [LIST...] (rtl/dpf.f by default)
set -euo pipefail
cd "$(dirname "$0")/.."
[ $# -gt 0 ] || set -- rtl/dpf.f

for list in "$@"; do
  [ -f "$list" ] || {
    echo "filelist: no file list $list" >&2
    exit 1
  }
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=${line%"${line##*[![:space:]]}"}
    [ -n "$line" ] || continue

    # Options such as +incdir would be dropped by some callers, so a list must name files only
    if [[ $line == [-+]* ]] || [ ! -f "$line" ]; then
      echo "filelist: $list names $line, which is not a file" >&2
      exit 1
    fi
    echo "$line"
  done <"$list"
done
