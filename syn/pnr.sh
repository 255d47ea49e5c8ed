#!/usr/bin/env bash
# Lay out units with the OpenROAD flow and check routing and timing at both corners
#
# usage: syn/pnr.sh [UNIT [NAME=VALUE ...]]
#   syn/pnr.sh                      every unit of the list below, one after the other
#   syn/pnr.sh ekt_select MPAR=8    one unit
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/pnr
cores=${PNR_CORES:-2}

# The whole ekt_top is far past what the flow routes here, so every unit with
# logic is laid out on its own, at MPAR=8 where it stays near 40,000 cells.
# The lane is laid out whole at MPAR=4, with its clock gates, and its
# algebraic and emit stages also at MPAR=8. The select and receive stages
# clock most of their registers from their gate, and laid out without it they
# get two unbalanced clock trees that the design never has, so they are laid
# out only inside the lane. The iteration control is laid out at MPAR=4, with
# one word check at MPAR=8 standing for its eight. Ingress is past 40,000
# cells at MPAR=4 and is laid out at MPAR=2. Egress with its soft band buffer
# and packer is 82,618 cells at MPAR=4 and 58,762 at MPAR=2, so it is laid
# out at MPAR=2, the smallest size the block allows. Both have four engines.
# With the cube path the encoder is about 96,000 cells, past what the
# detailed router fits in 24 GB, so its column, cube and output units are
# laid out on their own and the encoder's own input and queue logic is in no
# layout.
units=(
  "ekt_lane MPAR=4"
  "ekt_algebraic MPAR=8"
  "ekt_emit MPAR=8"
  "ekt_sequencer MPAR=8"
  "ekt_rprime_stage MPAR=8"
  "ekt_lane_steer MPAR=8"
  "ekt_word_check MPAR=8"
  "ekt_iteration_control MPAR=4"
  "ekt_receive_feed MPAR=8"
  "ekt_emit_feed MPAR=8"
  "ekt_write_back MPAR=8"
  "ekt_alpha_adapt MPAR=8"
  "ekt_frame_store MPAR=8"
  "ekt_ingress NENG=4 MPAR=2"
  "ekt_egress NENG=4 MPAR=2"
  "ekt_csr NENG=4 MPAR=8"
  "ekt_enc_columns"
  "ekt_enc_cube"
  "ekt_enc_output"
)

# abc hangs with a dumb terminal and a long TMPDIR
export TMPDIR=/tmp TERM=xterm

# The flow buffers the reset net like any other high-fanout net, so make pnr
# times rst_n as an ordinary input.
export EKT_TIME_RESET=1

layout() {
  unit=$1
  shift
  unit_params=""
  variant=default
  for param in "$@"; do
    [[ $param =~ ^[A-Z_]+=[0-9]+$ ]] || { echo "parameter $param is not NAME=VALUE" >&2; return 2; }
  done
  if [ $# -gt 0 ]; then
    unit_params=$(printf '%s ' "$@" | tr '=' ' ')
    variant=$(printf '%s_' "$@" | tr 'A-Z=' 'a-z_' | sed 's/_$//')
  fi
  local logs=$work/logs/asap7/$unit/$variant
  local results=$work/results/asap7/$unit/$variant
  local reports=$work/reports/asap7/$unit/$variant
  local out=$work/$unit/$variant
  local flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
    UNIT="$unit" UNIT_PARAMS="$unit_params" FLOW_VARIANT="$variant" NUM_CORES="$cores")
  mkdir -p "$out"

  echo "$unit $* on ASAP7 at 2,222 ps, corners WC and BC"

  # Up to the final report, which extracts parasitics. The GDS is not needed.
  # A layout that is up to date keeps the run time of the run that made it.
  if ! "${flow[@]}" -q "$logs/6_report.log" >/dev/null 2>&1; then
    /usr/bin/time -v -o "$out/time.log" "${flow[@]}" "$logs/6_report.log" >"$out/flow.log" 2>&1 || {
      echo "layout of $unit $* failed, see $out/flow.log" >&2
      tail -n 5 "$out/flow.log" >&2 || true
      return 1
    }
  fi

  local corner libs
  for corner in WC BC; do
    libs=$("${flow[@]}" -s print-${corner}_LIB_FILES | sed -n "s/^${corner}_LIB_FILES: //p")
    [ -n "$libs" ] || { echo "$corner libraries not found" >&2; return 1; }
    EKT_CORNER=$corner EKT_LIBS="$libs" EKT_RESULTS="$results" EKT_PATHS="$out/paths_$corner.rpt" \
      openroad -no_init -no_splash -exit "$root/syn/pnr_sta.tcl" >"$out/sta_$corner.log" 2>&1 || {
      echo "$corner timing of the routed $unit failed, see $out/sta_$corner.log" >&2
      return 1
    }
  done

  python3 "$root/syn/pnr_report.py" "$out/sta_WC.log" "$out/sta_BC.log" "$reports/5_route_drc.rpt" \
    "$logs/5_2_route.log" "$out/time.log"
}

if [ $# -gt 0 ]; then
  layout "$@"
  exit
fi

failed=0
for entry in "${units[@]}"; do
  # shellcheck disable=SC2086
  layout $entry || failed=1
done
exit $failed
