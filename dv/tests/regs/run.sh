#!/usr/bin/env bash
# Checks that sw/dpf_regs.h agrees with dpf_pkg
set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../../.." && pwd)
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

"${CC:-cc}" -std=c99 -Wall -Wextra -Werror -I"$root/sw" -o "$work/check_regs" "$here/check_regs.c"
"$work/check_regs" >"$work/header.txt"

verilator --binary --quiet -Wno-UNUSEDPARAM -Wno-WIDTHEXPAND --top-module dump_pkg -Mdir "$work/obj" \
  "$root/rtl/dpf_base_pkg.sv" "$root/rtl/dpf_tables_pkg.sv" "$root/rtl/dpf_pkg.sv" "$here/dump_pkg.sv" >"$work/build.log" 2>&1 ||
  {
    cat "$work/build.log"
    exit 1
  }
"$work/obj/Vdump_pkg" | grep -v -e '^- ' -e '^\$finish' >"$work/package.txt"

# An empty or truncated dump must not pass as a match
lines=$(wc -l <"$work/header.txt")
if [ "$lines" -lt 100 ]; then
  echo "FAIL: only $lines values printed from the header"
  exit 1
fi

if diff -u "$work/package.txt" "$work/header.txt"; then
  echo "PASS: $lines values of sw/dpf_regs.h match dpf_pkg"
else
  echo "FAIL: sw/dpf_regs.h differs from dpf_pkg"
  exit 1
fi
