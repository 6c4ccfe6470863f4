#!/usr/bin/env bash
# Usage: elab.sh FILELIST OUTDIR [TOP]
set -u

filelist=${1:?usage: elab.sh FILELIST OUTDIR [TOP]}
outdir=${2:?usage: elab.sh FILELIST OUTDIR [TOP]}
top=${3:-$(basename "$filelist" .f)}
log=$outdir/elab.log
export TMPDIR=/tmp

if [ ! -f "$filelist" ]; then
  echo "elab: file list $filelist not found"
  exit 1
fi
mkdir -p "$outdir"

# YOSYS
commands="read_slang -f $filelist --top $top; hierarchy -check -top $top; script syn/elab.ys"
echo "elab: yosys -l $log -p \"$commands\""
yosys -q -l "$log" -p "$commands" > "$outdir/yosys.out" 2>&1
rc=$?

# SUMMARY
latches=$(awk '$2 ~ /^[$](dlatch|adlatch|dlatchsr|sr)$/ {n += $1} END {print n + 0}' "$log")
drivers=$(grep -c 'multiple conflicting drivers' "$log")
undriven=$(grep -c 'is used but has no driver' "$log")
loops=$(grep -c 'found logic loop' "$log")
cells=$(awk '$2 == "cells" && NF == 2 {n = $1} END {print (n == "" ? "unknown" : n)}' "$log")
echo "elab: top $top, cells $cells"
echo "elab: latches $latches, multiple drivers $drivers, undriven $undriven, loops $loops"

if [ "$rc" -ne 0 ] || [ "$latches" -ne 0 ] || [ "$drivers" -ne 0 ] ||
   [ "$undriven" -ne 0 ] || [ "$loops" -ne 0 ]; then
  grep -E 'ERROR|[$](a?dlatch|dlatchsr|sr)$|conflicting drivers|no driver|logic loop' "$log" | head -40
  echo "elab: FAIL (yosys exit $rc, log $log)"
  exit 1
fi
echo "elab: PASS"
