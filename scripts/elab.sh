#!/usr/bin/env bash
# Yosys elaboration: no latch but the clock gate's, no loop, no undriven or multiply driven net
set -u
cd "$(dirname "$0")/.."
mkdir -p build
export TMPDIR=/tmp TERM=${TERM:-xterm}

latches='t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u'
gate_src='a:src=*ekt_clock_gate.v*'

# NENG MPAR LLR_WIDTH: the default size and one engine at MPAR = 16, because
# lint reads every shipped build
builds=("4 8 5" "1 16 5")
status=0
for build in "${builds[@]}"; do
  read -r neng mpar q <<<"$build"
  tag="NENG=$neng MPAR=$mpar LLR_WIDTH=$q"
  log=build/elab-$neng-$mpar-$q.log
  # read_slang flattens the design, so the clock gate's latches are told
  # apart by their source attribute.
  if yosys -q -l "$log" -p "
    read_slang -Irtl/include -F rtl/ekt_top.f --top ekt_top -GNENG=$neng -GMPAR=$mpar -GLLR_WIDTH=$q
    hierarchy -check -top ekt_top
    proc
    opt_clean
    select -assert-none $latches $gate_src %d
    select -assert-min 1 $latches $gate_src %i
    check -assert
  " > /dev/null 2>&1; then
    echo "elab $tag: clean"
  else
    echo "elab $tag: FAILED, see $log"
    grep -iE "error|warning|latch|loop|driver|undriven|assert" "$log" | head -40
    status=1
  fi
done
exit $status
