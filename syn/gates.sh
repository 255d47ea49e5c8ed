#!/usr/bin/env bash
# Gate-level tests of the NENG=1 MPAR=2 netlist: top_smoke and a cube frame in Verilator, reset from X in Icarus
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
neng=1
mpar=2
llr_width=5
seed=${SEED:-1}
jobs=${JOBS:-2}
variant=n${neng}_m${mpar}_q${llr_width}
netlist=$root/build/orfs/$variant/ekt_top_linked.v
out=$root/build/gates
stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"
export TMPDIR=/tmp TERM=xterm
start=$(date +%s)

# Peak resident memory of a step from its /usr/bin/time -v log
peak() {
  awk '/Maximum resident set size/ {
    if ($NF >= 1048576) printf "%.1f GB", $NF / 1048576
    else printf "%d MB", $NF / 1024
  }' "$1"
}

# Synthesis and timing of the reduced size; a timing miss is reported there
# and does not stop the functional tests.
status=0
"$root/syn/synth.sh" $neng $mpar $llr_width || status=$?
if [ $status -ne 0 ] && [ $status -ne 3 ]; then
  echo "gates: synthesis failed" >&2
  exit 1
fi
synth_done=$(date +%s)

defines="-DEKT_NETLIST_NENG=$neng -DEKT_NETLIST_MPAR=$mpar -DEKT_NETLIST_LLR_WIDTH=$llr_width"

# Verilator cannot run the sequential primitives of the cell models, so we
# rebuild each cell from its Liberty function and flatten the netlist. Only
# the clock-gate cells have no function, and the netlist must not use them.
libs=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz \
  "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_2*.lib)
reads=$(for lib in $libs; do printf 'read_liberty -ignore_miss_func %s; ' "$lib"; done)
/usr/bin/time -v -o "$out/flatten.time" yosys -q -l "$out/flatten.log" -p "
  $reads
  read_liberty -lib $FLOW_HOME/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
  read_liberty -lib $FLOW_HOME/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib
  read_verilog $netlist
  hierarchy -top ekt_top
  select -assert-none t:ICG*
  rename ekt_top ekt_top_netlist
  flatten
  opt_clean
  write_verilog -noattr $out/ekt_top_functional.v
"

# Top-level tests against the flattened netlist. The C++ of a flat netlist
# takes hours to compile with optimization, and the tests are short, so we
# build at -O0.
# The netlist is flattened, so no checker binds into it. The scoreboard
# still needs the package that the coefficient checker fills, and leaves out
# its count of A updates in this build (EKT_NETLIST_NENG).
sources="$root/dv/sva/ekt_coef_pkg.sv"
sources+=" "$(sed -n 's|^\.\./\.\./\.\./||p; /^[a-z_]*\.sv$/p' "$root/dv/tb/top/files.f" | grep -v '^rtl/' | grep -v '\.f$' | sed "s|^|$root/dv/tb/top/|")
model=$(ls "$root"/dv/model/*.c | grep -v '_main\.c$')
/usr/bin/time -v -o "$out/verilator_build.time" \
  verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
  --x-assign unique --x-initial unique $defines \
  +incdir+"$root/rtl/include" +incdir+"$root/dv/tb/common" \
  -CFLAGS "-I$root/dv/model" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -Mdir "$out/verilator" --top-module tb_top -o sim \
  -GNENG=$neng -GMPAR=$mpar -GLLR_WIDTH=$llr_width \
  "$out/ekt_top_functional.v" "$root/dv/models/fakeregfile_128x64.v" "$root/dv/models/fakeregfile_64x64.v" \
  "$root/dv/tb/gates/ekt_top_netlist_shell.sv" $sources $model >"$out/verilator_build.log" 2>&1 || {
  echo "gates: Verilator build failed, see $out/verilator_build.log" >&2
  exit 1
}
build_done=$(date +%s)

# top_smoke, then top_3d_pslverr for the PSLVERR checks of the code 3
# profile rules and a noisy cube frame
netlist_test() {
  local test=$1
  local result=FAIL
  (cd "$out/verilator" && /usr/bin/time -v -o "$out/$test.time" \
    ./sim +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" +test="$test") \
    >"$out/$test.log" 2>&1 || true
  if grep -q '^TEST PASSED' "$out/$test.log" && ! grep -q 'TEST FAILED\|%Error' "$out/$test.log"; then
    result=PASS
  fi
  echo "$test on the netlist, seed $seed: $result ($out/$test.log)"
  [ $result = PASS ]
}
smoke=PASS
netlist_test top_smoke || smoke=FAIL
smoke_done=$(date +%s)
cube=PASS
netlist_test top_3d_pslverr || cube=FAIL
cube_done=$(date +%s)

# Reset from X with the ASAP7 cell models and our macro model
sed 's/^module ekt_top(/module ekt_top_netlist(/' "$netlist" >"$out/ekt_top_netlist.v"
/usr/bin/time -v -o "$out/iverilog.time" iverilog -g2005 -o "$out/reset_x.vvp" $defines -s tb_gates_reset \
  "$root/dv/tb/gates/tb_gates_reset.v" "$out/ekt_top_netlist.v" \
  "$root/dv/models/fakeregfile_128x64.v" "$root/dv/models/fakeregfile_64x64.v" "$stdcell"/*RVT*.v "$stdcell/empty.v" >"$out/iverilog.log" 2>&1 || {
  echo "gates: Icarus build failed, see $out/iverilog.log" >&2
  exit 1
}
/usr/bin/time -v -o "$out/reset_x.time" vvp -n "$out/reset_x.vvp" >"$out/reset_x.log" 2>&1 || true
grep '^checked output' "$out/reset_x.log" || true
reset_x=FAIL
if grep -q '^TEST PASSED' "$out/reset_x.log"; then
  reset_x=PASS
fi
echo "reset from X in Icarus: $reset_x ($out/reset_x.log)"
done=$(date +%s)

echo "run time: synthesis $((synth_done - start)) s, flattening and Verilator build $((build_done - synth_done)) s," \
  "top_smoke $((smoke_done - build_done)) s, top_3d_pslverr $((cube_done - smoke_done)) s, reset from X $((done - cube_done)) s"
echo "peak memory: flattening $(peak "$out/flatten.time"), Verilator build $(peak "$out/verilator_build.time")," \
  "top_smoke $(peak "$out/top_smoke.time"), top_3d_pslverr $(peak "$out/top_3d_pslverr.time")," \
  "Icarus build $(peak "$out/iverilog.time"), reset from X $(peak "$out/reset_x.time")"
[ $smoke = PASS ] && [ $cube = PASS ] && [ $reset_x = PASS ]
