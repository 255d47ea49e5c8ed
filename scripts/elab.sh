#!/usr/bin/env bash
# Yosys elaboration: no latch but the clock gate's, no loop, no undriven or multiply driven net
set -u
cd "$(dirname "$0")/.."
mkdir -p build
export TMPDIR=/tmp TERM=${TERM:-xterm}

# NENG MPAR LLR_WIDTH
builds=("4 8 5" "1 2 4")
status=0
for build in "${builds[@]}"; do
  read -r neng mpar q <<<"$build"
  tag="NENG=$neng MPAR=$mpar LLR_WIDTH=$q"
  log=build/elab-$neng-$mpar-$q.log
  yosys -q -l "$log" -p "
    read_slang -Irtl/include -F rtl/ekt_top.f --top ekt_top -GNENG=$neng -GMPAR=$mpar -GLLR_WIDTH=$q
    hierarchy -check -top ekt_top
    proc
    opt_clean
    tee -o build/elab-latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    check -assert
    flatten
    opt_clean
    check -assert
  " > /dev/null 2>&1
  rc=$?
  if [ $rc -ne 0 ]; then
    echo "elab $tag: FAILED (yosys exit $rc)"
    grep -iE "warning|error|found logic loop|multiple|undriven" "$log" | head -40
    status=1
    continue
  fi
  if [ ! -s build/elab-latches.txt ] && ! grep -q "select -list" "$log"; then
    echo "elab $tag: FAILED (latch report missing)"
    status=1
    continue
  fi
  # The clock gate's latch is the one intended latch.
  stray=$(grep -v '^$' build/elab-latches.txt | grep -v '^ekt_clock_gate/' || true)
  if [ -n "$stray" ]; then
    echo "elab $tag: FAILED, unintended latches:"
    echo "$stray"
    status=1
    continue
  fi
  gates=$(grep -c '^ekt_clock_gate/' build/elab-latches.txt || true)
  echo "elab $tag: clean (clock-gate latch cells: $gates)"
done
exit $status
