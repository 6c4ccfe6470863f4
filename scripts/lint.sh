#!/usr/bin/env bash
# Usage: lint.sh FILELIST [TOP]
set -u

filelist=${1:?usage: lint.sh FILELIST [TOP]}
top=${2:-$(basename "$filelist" .f)}
waivers=rtl/lint/verilator.vlt
status=0

if [ ! -f "$filelist" ]; then
  echo "lint: file list $filelist not found"
  exit 1
fi

# VERILATOR
verilator_cmd=(verilator --lint-only -Wall --top-module "$top" "$waivers" -f "$filelist")
echo "lint: ${verilator_cmd[*]}"
if "${verilator_cmd[@]}"; then
  echo "lint: verilator clean"
else
  echo "lint: verilator FAILED"
  status=1
fi

# SLANG
slang_cmd=(slang --std 1364-2005 -Wextra -Werror --top "$top" -f "$filelist")
echo "lint: ${slang_cmd[*]}"
if "${slang_cmd[@]}"; then
  echo "lint: slang clean"
else
  echo "lint: slang FAILED"
  status=1
fi

if [ "$status" -ne 0 ]; then
  echo "lint: FAIL ($top)"
else
  echo "lint: PASS ($top)"
fi
exit "$status"
