#!/usr/bin/env bash
# Rewrite rtl/dpf.f and rtl/dpf_chk.f from the files in rtl/
set -euo pipefail
cd "$(dirname "$0")/.."
{
  echo "// Dahlia-PF RTL, packages and interfaces first"
  echo rtl/dpf_tables_pkg.sv
  echo rtl/dpf_pkg.sv
  ls rtl/dpf_*_if.sv
  ls rtl/dpf_*.sv | grep -v -e '_if\.sv$' -e '_pkg\.sv$'
} >rtl/dpf.f
{
  echo "// Bound checker modules"
  ls rtl/chk/dpf_*_chk.sv
} >rtl/dpf_chk.f
