#!/usr/bin/env bash
# Synthesize one unit with Yosys and time it with OpenSTA at the ASAP7 RVT slow corner
#
# usage: syn/unit_timing.sh UNIT [NAME=VALUE ...] [-D DEFINE] [-b BLACKBOX_MODULE]
#   syn/unit_timing.sh ekt_lane MPAR=2
#   syn/unit_timing.sh ekt_frame_store -D EKT_ASAP7_MACROS
#   syn/unit_timing.sh ekt_engine -D EKT_ASAP7_MACROS -b ekt_lane
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
unit=$1
shift
params=()
defines=()
blackboxes=()
while [ $# -gt 0 ]; do
  case $1 in
    -D) defines+=("-D" "$2"); shift 2 ;;
    -b) blackboxes+=("$2"); shift 2 ;;
    *=*) params+=("-G" "$1"); shift ;;
    *) echo "unknown argument $1" >&2; exit 2 ;;
  esac
done

period=${PERIOD:-2220}
margin=${MARGIN:-320}
tag=$(echo "$unit ${params[*]:-} ${defines[*]:-} ${blackboxes[*]:-}" | tr -c 'A-Za-z0-9_=\n' '_' | tr -s _ | sed 's/_$//')
build=${BUILD_DIR:-$root/build/syn}
out=$build/$tag
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out" "$build/lib"

# Slow-corner RVT cells, unpacked once
libs=()
for group in SIMPLE INVBUF AO OA SEQ; do
  source=$(ls "$nldm"/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib* | head -n 1)
  target=$build/lib/$(basename "$source" .gz)
  [ -f "$target" ] || gunzip -c -f "$source" >"$target"
  libs+=("$target")
done
seq_lib=${libs[4]}
macro_libs="$nldm/fakeregfile_128x64.lib $nldm/fakeregfile_64x64.lib"
liberty_args=$(printf -- '-liberty %s ' "${libs[@]}")
liberty_reads=$(printf 'read_liberty -lib %s; ' "${libs[@]}" $macro_libs)

sources=$(cd "$root/rtl" && grep -h '\.v$' ekt_lane.f ekt_engine.f ekt_top.f | sort -u | sed "s|^|$root/rtl/|" | tr '\n' ' ')

# Black boxes need the hierarchy that read_slang otherwise flattens
blackbox_cmds=""
hierarchy_opt=""
for module in "${blackboxes[@]:-}"; do
  if [ -n "$module" ]; then
    blackbox_cmds+="blackbox ${module}*; "
    hierarchy_opt=--best-effort-hierarchy
  fi
done

# Without a driver and load abc leaves high-fanout nets unbuffered, so we
# give it the reference flow's values and cell exclusions.
printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' >"$out/abc.constr"
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

export TMPDIR=/tmp TERM=xterm
yosys -q -l "$out/yosys.log" -p "
  $liberty_reads
  read_slang $hierarchy_opt -I$root/rtl/include ${defines[*]:-} ${params[*]:-} --top $unit $sources
  hierarchy -top $unit
  $blackbox_cmds
  synth -flatten -top $unit
  dfflibmap -liberty $seq_lib
  abc -D $period -constr $out/abc.constr $dont_use $liberty_args
  opt_clean -purge
  rename -wire
  setundef -zero
  hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  splitnets -ports
  stat $liberty_args
  write_verilog -noattr $out/netlist.v
"

# The gated clock port of the lane units is timed as an ideal copy of clk
io_delay=$((period / 5))
cat >"$out/sta.tcl" <<TCL
foreach lib {${libs[*]} $macro_libs} { read_liberty \$lib }
read_verilog $out/netlist.v
link_design $unit
create_clock -name clk -period $period [get_ports -quiet {clk clk_gated}]
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]
puts "== all paths"
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 0
puts "== register to register"
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 0 \\
  -from [all_registers -clock_pins] -to [all_registers -data_pins]
report_wns -digits 0
report_tns -digits 0
TCL
sta -no_init -exit "$out/sta.tcl" >"$out/sta.log"

# One line a path: slack, arrival, start and end points
awk '/^Startpoint/ { start = $2 } /^Endpoint/ { end = $2 }
  /data arrival time/ && $1 > 0 { arrival = $1 }
  /slack/ { printf "%6d %6d  %s -> %s\n", $1, arrival, start, end }
  /^(==|wns|tns)/ { print }' "$out/sta.log"
grep -m 1 'Chip area' "$out/yosys.log" || true

# Pre-placement pass mark: the worst slack must cover wires and clock skew
worst=$(awk '/slack \(/ { if (worst == "" || $1 < worst) worst = $1 } END { print worst }' "$out/sta.log")
if [ -z "$worst" ]; then
  echo "$tag: no timed path" >&2
  exit 1
fi
if [ "$worst" -lt "$margin" ]; then
  echo "$tag: FAIL, worst slack $worst ps is below $margin ps"
  exit 1
fi
echo "$tag: PASS, worst slack $worst ps"
