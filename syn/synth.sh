#!/usr/bin/env bash
# Synthesize ekt_top with the OpenROAD flow part by part, link the parts and time the whole at the slow corner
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

# Every unit below the top that is instantiated more than once or is large at
# MPAR = 16 is a part of its own, synthesized once and a black box in the part
# above it. The linked netlist instantiates each part where the RTL does. The
# parts also keep the units that make pnr lays out, so that their ports can be
# timed in the assembled top.
top_boxes="ekt_engine ekt_frame_store ekt_ingress ekt_egress"
engine_boxes="ekt_lane ekt_sequencer ekt_rprime_stage ekt_lane_steer ekt_iteration_control"
engine_boxes+=" ekt_receive_feed ekt_emit_feed ekt_write_back ekt_alpha_adapt"
keep_top="ekt_csr@ekt_top.u_csr ekt_encoder@ekt_top.u_encoder ekt_enc_columns@ekt_top.u_encoder.u_columns"
keep_top+=" ekt_enc_cube@ekt_top.u_encoder.u_cube"
# The encoder's output gearbox is the 128-bit bit buffer at MPAR = 16
if [ "$mpar" -eq 16 ]; then
  keep_top+=" ekt_enc_output_wide@ekt_top.u_encoder.g_output.u_output"
else
  keep_top+=" ekt_enc_output@ekt_top.u_encoder.g_output.u_output"
fi
declare -A keep=(
  [ekt_lane]="ekt_receive@ekt_lane.u_receive ekt_algebraic@ekt_lane.u_algebraic"
)
keep[ekt_lane]+=" ekt_select@ekt_lane.u_select ekt_emit@ekt_lane.u_emit"
for ((lane = 0; lane < mpar; lane++)); do
  keep[ekt_iteration_control]+=" ekt_word_check@ekt_iteration_control.g_check[$lane].u_word_check"
done

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="${SYNTH_CORES:-4}")
declare -A part_variant
netlist_of() { echo "$work/results/asap7/$1/${part_variant[$1]}/1_2_yosys.v"; }
parts=()

# The parts run one after another. Another job on the machine can take the
# memory a large part needs, so with SYNTH_FREE_GB set each part waits until
# that many GB are available. A part is named by its parameters, so builds
# that differ only in NENG share the engine and the parts below it.
part() {
  local unit=$1 params=$2 blackbox=$3 keep=$4 flat=$5
  local name=${unit#ekt_}
  part_variant[$unit]=$(echo "$params" | awk '{ for (i = 1; i < NF; i += 2) printf "%s%s%s", (i > 1 ? "_" : ""), tolower($i), $(i + 1) }')
  local results=$work/results/asap7/$unit/${part_variant[$unit]}
  local settings="$params / $blackbox / $keep / $flat"
  mkdir -p "$out/$name"

  # The flow does not see a change of parameters, black boxes or kept units,
  # so a part last built with other settings is built again.
  if [ "$(cat "$results/part_settings" 2>/dev/null)" != "$settings" ]; then
    rm -f "$results/1_1_yosys_canonicalize.rtlil"
  fi

  while [ "$(free -g | awk '/^Mem:/ { print $7 }')" -lt "${SYNTH_FREE_GB:-0}" ]; do
    sleep 60
  done
  /usr/bin/time -v -o "$out/$name/time.log" \
    "${flow[@]}" UNIT="$unit" UNIT_PARAMS="$params" FLOW_VARIANT="${part_variant[$unit]}" EKT_BLACKBOXES="$blackbox" \
    EKT_KEEP="$keep" EKT_FLAT="$flat" "$(netlist_of "$unit")" >"$out/$name/flow.log" 2>&1 || {
    echo "synthesis of the $name part failed, see $out/$name/flow.log" >&2
    return 1
  }
  echo "$settings" >"$results/part_settings"
  parts+=("$name=$work/logs/asap7/$unit/${part_variant[$unit]}")
}

# Parameters of a black box, as the part above wrote them on every instance
# (all instances must agree). Slang lists the localparams as well, so only the
# names the unit declares as parameters are taken.
params_of() {
  local names
  names=$(sed -n 's/^ *parameter integer \([A-Z_0-9]*\) .*/\1/p' "$root/rtl/$2.v")
  awk -v unit="$2" -v names="$names" -v quote="'" '
    BEGIN { count = split(names, order, "\n") }
    $1 == unit && $2 == "#(" && NF == 2 { inside = 1; delete value; next }
    inside && $1 == ")" {
      inside = 0
      params = ""
      for (i = 1; i <= count; i++) {
        if (!(order[i] in value)) { bad = 1 }
        params = params " " order[i] " " value[order[i]]
      }
      sets[params] = 1
      next
    }
    inside {
      split($1, field, "[(" quote ")]")
      name = substr(field[1], 2)
      digits = substr(field[3], 2)
      base = substr(field[3], 1, 1)
      if (base == "s") { base = substr(digits, 1, 1); digits = substr(digits, 2) }
      number = 0
      for (i = 1; i <= length(digits); i++) {
        digit = substr(digits, i, 1)
        if (base == "b" && digit ~ /[01]/) { number = number * 2 + digit }
        else if (base == "d" && digit ~ /[0-9]/) { number = number * 10 + digit }
        else { bad = 1 }
      }
      value[name] = number
    }
    END {
      for (set in sets) { found++; params = set }
      if (bad || found != 1) { exit 1 }
      print substr(params, 2)
    }' "$(netlist_of "$1")" || {
    echo "the parameters of $2 in the ${1#ekt_} part are missing, differ or cannot be read" >&2
    return 1
  }
}

part ekt_top "NENG $neng MPAR $mpar LLR_WIDTH $llr_width" "$top_boxes" "$keep_top" 1
for unit in $top_boxes; do
  params=$(params_of ekt_top "$unit")
  boxes=""
  [ "$unit" = ekt_engine ] && boxes=$engine_boxes
  part "$unit" "$params" "$boxes" "" 1
done
for unit in $engine_boxes; do
  params=$(params_of ekt_engine "$unit")
  flat=1
  [ "$unit" = ekt_lane ] && flat=0
  part "$unit" "$params" "" "${keep[$unit]:-}" $flat
done

# Yosys writes the black boxes' parameters on their instances, which OpenSTA
# does not read. Each part was built with exactly those values, so they go.
netlist=$out/ekt_top_linked.v
for unit in ekt_top $top_boxes $engine_boxes; do
  cat "$(netlist_of "$unit")"
done | awk -v boxes="$top_boxes $engine_boxes" '
  BEGIN { split(boxes, list, " "); for (i in list) box[list[i]] = 1 }
  NF == 2 && $2 == "#(" && ($1 in box) { name = $1; skip = 1; next }
  skip && $1 == ")" { sub(/^ *\)/, "  " name); skip = 0 }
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
exec python3 "$root/syn/report.py" "$out/sta.log" "$out/sta.time" "${parts[@]}"
