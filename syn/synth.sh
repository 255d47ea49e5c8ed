#!/usr/bin/env bash
# Synthesize ekt_top with the OpenROAD flow as lane, engine and top, link them and time the whole at the slow corner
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
mkdir -p "$out"

# abc hangs with a dumb terminal and a long TMPDIR
export TMPDIR=/tmp TERM=xterm

# The lane and the engine are each synthesized once and instantiated NENG x
# MPAR and NENG times by the linked netlist. Each part keeps the units that
# make pnr lays out, so that their ports can be timed in the assembled top.
keep_lane="ekt_receive@ekt_lane.u_receive ekt_algebraic@ekt_lane.u_algebraic"
keep_lane+=" ekt_select@ekt_lane.u_select ekt_emit@ekt_lane.u_emit"
keep_engine=""
for unit in sequencer rprime_stage lane_steer iteration_control receive_feed emit_feed write_back alpha_adapt; do
  keep_engine+=" ekt_$unit@ekt_engine.u_$unit"
done
for ((lane = 0; lane < mpar; lane++)); do
  keep_engine+=" ekt_word_check@ekt_engine.u_iteration_control.g_check[$lane].u_word_check"
done
keep_top="ekt_ingress@ekt_top.u_ingress ekt_egress@ekt_top.u_egress ekt_csr@ekt_top.u_csr"
keep_top+=" ekt_encoder@ekt_top.u_encoder ekt_enc_columns@ekt_top.u_encoder.u_columns"
keep_top+=" ekt_enc_output@ekt_top.u_encoder.u_output"
for ((engine = 0; engine < neng; engine++)); do
  keep_top+=" ekt_frame_store@ekt_top.g_engine[$engine].u_frame_store"
done

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="${SYNTH_CORES:-4}")

part() {
  local name=$1 unit=$2 params=$3 blackbox=$4 keep=$5
  local part_variant=${variant}_$name
  mkdir -p "$out/$name"
  /usr/bin/time -v -o "$out/$name/time.log" \
    "${flow[@]}" UNIT="$unit" UNIT_PARAMS="$params" FLOW_VARIANT="$part_variant" EKT_BLACKBOXES="$blackbox" \
    EKT_KEEP="$keep" "$work/results/asap7/$unit/$part_variant/1_2_yosys.v" >"$out/$name/flow.log" 2>&1 || {
    echo "synthesis of the $name part failed, see $out/$name/flow.log" >&2
    return 1
  }
}

# The three parts are independent, so they run side by side
part lane ekt_lane "MPAR $mpar LLR_WIDTH $llr_width" "" "$keep_lane" &
lane_job=$!
part engine ekt_engine "MPAR $mpar LLR_WIDTH $llr_width" ekt_lane "$keep_engine" &
engine_job=$!
part top ekt_top "NENG $neng MPAR $mpar LLR_WIDTH $llr_width" ekt_engine "$keep_top" &
top_job=$!
failed=0
for job in $lane_job $engine_job $top_job; do
  wait "$job" || failed=1
done
[ $failed -eq 0 ] || exit 1

# Yosys writes the black boxes' parameters on their instances, which OpenSTA
# does not read. Every part was built with the same values, so they go.
netlist=$out/ekt_top_linked.v
cat "$work/results/asap7/ekt_top/${variant}_top/1_2_yosys.v" \
  "$work/results/asap7/ekt_engine/${variant}_engine/1_2_yosys.v" \
  "$work/results/asap7/ekt_lane/${variant}_lane/1_2_yosys.v" |
  awk '/^ *(ekt_engine|ekt_lane) #\($/ { sub(/ #\($/, ""); name = $0; skip = 1; next }
       skip && /^ *\) / { sub(/^ *\)/, name); skip = 0 }
       !skip' >"$netlist"

# Slow-corner cells as the flow lists them, plus the macro
libs=$("${flow[@]}" -s UNIT=ekt_top print-WC_LIB_FILES | sed -n "s/^WC_LIB_FILES: //p")
[ -n "$libs" ] || { echo "no slow-corner libraries found" >&2; exit 1; }

/usr/bin/time -v -o "$out/sta.time" env EKT_LIBS="$libs" EKT_NETLIST="$netlist" \
  EKT_SDC="$root/syn/constraint.sdc" EKT_PATHS="$out/worst_paths.rpt" EKT_NENG="$neng" EKT_MPAR="$mpar" \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$out/sta.log" 2>&1 || {
  echo "OpenSTA failed, see $out/sta.log" >&2
  exit 1
}

echo "ekt_top NENG=$neng MPAR=$mpar LLR_WIDTH=$llr_width, ASAP7 slow corner, 2,222 ps"
logs=()
for part in lane:ekt_lane engine:ekt_engine top:ekt_top; do
  dir=$work/logs/asap7/${part#*:}/${variant}_${part%:*}
  logs+=("$dir/1_1_yosys_canonicalize.log" "$dir/1_2_yosys.log")
done
exec python3 "$root/syn/report.py" "$out/sta.log" "${logs[@]}" "$out/sta.time"
