#!/usr/bin/env bash
# Verilator -Wall and slang on every shipped build of the decoder
set -u
cd "$(dirname "$0")/.."
mkdir -p build

# NENG MPAR LLR_WIDTH, and a define with the sources it needs
builds=("4 8 5" "1 2 5" "2 4 4" "3 8 6" "1 8 4" "4 2 6" "4 8 5 EKT_ASAP7_MACROS"
  "1 16 5" "2 16 6" "4 16 5 EKT_ASAP7_MACROS")
macro_model="dv/models/fakeregfile_128x64.v dv/models/fakeregfile_64x64.v"
status=0
for build in "${builds[@]}"; do
  read -r neng mpar q define <<<"$build"
  params="-GNENG=$neng -GMPAR=$mpar -GLLR_WIDTH=$q"
  tag="NENG=$neng MPAR=$mpar LLR_WIDTH=$q"
  verilator_extra=""
  slang_extra=""
  if [ -n "$define" ]; then
    verilator_extra="+define+$define $macro_model"
    slang_extra="-D $define $macro_model"
    tag="$tag $define"
  fi
  if verilator --lint-only -Wall -Irtl/include -F rtl/ekt_top.f $verilator_extra --top-module ekt_top $params \
      > build/lint-verilator.log 2>&1; then
    echo "verilator $tag: clean"
  else
    echo "verilator $tag: FAILED"
    cat build/lint-verilator.log
    status=1
  fi
  if slang -q -Irtl/include -F rtl/ekt_top.f $slang_extra --top ekt_top $params > build/lint-slang.log 2>&1 \
      && ! grep -q "warning:" build/lint-slang.log; then
    echo "slang $tag: clean"
  else
    echo "slang $tag: FAILED"
    cat build/lint-slang.log
    status=1
  fi
done
exit $status
