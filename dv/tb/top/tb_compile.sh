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

# Find the test coroutines of the initial blocks
files=$(grep -l "^VlCoroutine ${prefix}___024root___eval_initial__" ${prefix}___024root__*.cpp || true)
if [ -z "$files" ]; then
  echo "tb_compile: no test coroutine found in $dir"
  exit 1
fi

# Compile them without optimization and without the precompiled header of the other flags. The inlined test tasks
# form one coroutine of over 100,000 lines, whose compile at -O1 did not end within an hour.
{
  echo "include ${prefix}.mk"
  for file in $files; do
    echo "${file%.cpp}.o: override OPT_FAST := -O0"
    echo "${file%.cpp}.o: override VK_PCH_I_FAST := -include ${prefix}__pch.h"
  done
} > tb_compile.mk
echo "tb_compile: $(echo $files | wc -w) test file(s) at -O0, the others at $opt, $jobs jobs"
env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f tb_compile.mk -j"$jobs" OPT_FAST="$opt" OPT_SLOW=-O0
