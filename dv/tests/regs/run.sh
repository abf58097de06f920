#!/usr/bin/env bash
# Checks that sw/dpf_regs.h agrees with dpf_pkg, sw/dpf_tf_regs.h with dpf_tf_pkg and sw/dpf_calo_regs.h with
# dpf_calo_pkg
set -euo pipefail

here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
root=$(cd "$here/../../.." && pwd)
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# check HEADER PROGRAM DUMP PACKAGE FILES...: the values printed by PROGRAM from HEADER must match those that the
# module DUMP prints from the package files
check() {
  local header=$1 program=$2 dump=$3 package=$4
  shift 4
  local dir=$work/${program%.c}
  local lines
  mkdir -p "$dir"

  "${CC:-cc}" -std=c99 -Wall -Wextra -Werror -I"$root/sw" -o "$dir/check" "$here/$program" || return 1
  "$dir/check" >"$dir/header.txt" || return 1

  verilator --binary --quiet -Wno-UNUSEDPARAM -Wno-WIDTHEXPAND --top-module "${dump%.sv}" -Mdir "$dir/obj" \
    "$@" "$here/$dump" >"$dir/build.log" 2>&1 ||
    {
      cat "$dir/build.log"
      return 1
    }
  "$dir/obj/V${dump%.sv}" | grep -v -e '^- ' -e '^\$finish' >"$dir/package.txt" || return 1

  # An empty or truncated dump must not pass as a match
  lines=$(wc -l <"$dir/header.txt")
  if [ "$lines" -lt 100 ]; then
    echo "FAIL: only $lines values printed from $header"
    return 1
  fi

  if diff -u "$dir/package.txt" "$dir/header.txt"; then
    echo "PASS: $lines values of $header match $package"
  else
    echo "FAIL: $header differs from $package"
    return 1
  fi
}

status=0
check sw/dpf_regs.h check_regs.c dump_pkg.sv dpf_pkg \
  "$root/rtl/dpf_base_pkg.sv" "$root/rtl/dpf_tables_pkg.sv" "$root/rtl/dpf_pkg.sv" || status=1
check sw/dpf_tf_regs.h check_tf_regs.c dump_tf_pkg.sv dpf_tf_pkg \
  "$root/rtl/dpf_base_pkg.sv" "$root/rtl/dpf_tf_tables_pkg.sv" "$root/rtl/dpf_tf_pkg.sv" || status=1
check sw/dpf_calo_regs.h check_calo_regs.c dump_calo_pkg.sv dpf_calo_pkg \
  "$root/rtl/dpf_base_pkg.sv" "$root/rtl/dpf_calo_tables_pkg.sv" "$root/rtl/dpf_calo_pkg.sv" || status=1
exit $status
