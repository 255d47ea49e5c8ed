#!/usr/bin/env bash
# Synthesize ekt_top with the OpenROAD flow and time the netlist at the slow corner
#
# usage: syn/synth.sh NENG MPAR LLR_WIDTH
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
neng=${1:-4}
mpar=${2:-8}
llr_width=${3:-5}
variant=n${neng}_m${mpar}_q${llr_width}
work=$root/build/orfs
out=$work/$variant
results=$work/results/asap7/ekt_top/$variant
mkdir -p "$out"

# abc hangs with a dumb terminal and a long TMPDIR
export TMPDIR=/tmp TERM=xterm

/usr/bin/time -v -o "$out/time.log" \
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" UNIT=ekt_top \
  NENG="$neng" MPAR="$mpar" LLR_WIDTH="$llr_width" NUM_CORES="${SYNTH_CORES:-4}" \
  synth >"$out/flow.log" 2>&1 || {
  echo "synthesis of $variant failed, see $out/flow.log" >&2
  tail -n 5 "$out/time.log" >&2 || true
  exit 1
}

# Slow-corner cells as the flow lists them, plus the macro
libs=$(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" UNIT=ekt_top \
  NENG="$neng" MPAR="$mpar" LLR_WIDTH="$llr_width" print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")
[ -n "$libs" ] || { echo "no slow-corner libraries found" >&2; exit 1; }

EKT_LIBS="$libs" EKT_NETLIST="$results/1_2_yosys.v" EKT_SDC="$root/syn/constraint.sdc" \
  EKT_PATHS="$out/worst_paths.rpt" \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$out/sta.log" 2>&1 || {
  echo "OpenSTA failed, see $out/sta.log" >&2
  exit 1
}

echo "ekt_top NENG=$neng MPAR=$mpar LLR_WIDTH=$llr_width, ASAP7 slow corner, 2,222 ps"
exec python3 "$root/syn/report.py" "$out/sta.log" "$work/logs/asap7/ekt_top/$variant/1_2_yosys.log"
