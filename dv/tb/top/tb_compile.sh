#!/usr/bin/env bash
# Compile a verilated testbench
#
# Usage: dv/tb/top/tb_compile.sh DIR PREFIX OPT JOBS
set -euo pipefail
dir="$1"
prefix="$2"
opt="$3"
jobs="$4"
cd "$dir"

# Find the files of the test coroutines of the initial blocks
files=$(grep -l "^VlCoroutine ${prefix}[A-Za-z0-9_]*___eval_initial__" ${prefix}*.cpp || true)
if [ -z "$files" ]; then
  echo "tb_compile: no test coroutine found in $dir"
  exit 1
fi

# Compile without optimization, and without the precompiled header of the other flags, the files that hold
# test coroutines and no function of the evaluation of each time step. The tests spend their time waiting on
# the clock, and their coroutines of tens of thousands of lines take several times longer at -O1. A file that
# also holds sequential blocks or the evaluation loop is compiled at OPT like the rest of the design.
slow=""
for file in $files; do
  if ! grep -qE "^[A-Za-z].* ${prefix}[A-Za-z0-9_]*___(nba|act|ico|eval_(body|nba|act|ico|phase|triggers|sample))" "$file"; then
    slow="$slow $file"
  fi
done
{
  echo "include ${prefix}.mk"
  for file in $slow; do
    echo "${file%.cpp}.o: override OPT_FAST := -O0"
    echo "${file%.cpp}.o: override VK_PCH_I_FAST := -include ${prefix}__pch.h"
  done
} > tb_compile.mk
echo "tb_compile: $(echo $slow | wc -w) test file(s) at -O0, the others at $opt and the runtime library at -O2, $jobs jobs"

# The runtime library is compiled at -O2, against -Os by default, because it holds the queries of assertion
# control that every assertion makes on every clock
env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f tb_compile.mk -j"$jobs" OPT_FAST="$opt" OPT_SLOW=-O0 OPT_GLOBAL=-O2
