#!/usr/bin/env bash
# Five-tone activity run in track and the OpenSTA power report of the M = 4 netlist.
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
out=${POWER_DIR:-$root/build/power}
syn=${POWER_SYN_DIR:-$root/build/syn/m4}
case_file=${POWER_CASE:-$root/dv/tests/cases/est_five_tone_m4.case}
flist=$root/rtl/mth_m4.f
results=$syn/results/asap7/mth_top/base
period_ps=3125

fail() {
  echo "power: error: $*" >&2
  exit 1
}

# INPUTS
[ -n "${POWER_LIBS:-}" ] || fail "POWER_LIBS names no Liberty file"
for lib in $POWER_LIBS; do
  [ -f "$lib" ] || fail "no Liberty file $lib"
done
netlist=""
for name in 1_synth.v 1_2_yosys.v; do
  if [ -f "$results/$name" ]; then
    netlist=$results/$name
    break
  fi
done
[ -n "$netlist" ] || fail "no netlist in $results, run make synth MTH_BUILD=m4 first"
[ -f "$case_file" ] || fail "no case file $case_file"
param() { sed -n "s/^-G$1=\([0-9]*\).*/\1/p" "$flist"; }
m=$(param M)
in_w=$(param IN_W)
[ -n "$m" ] && [ -n "$in_w" ] || fail "$flist does not set M and IN_W"
mkdir -p "$out"

# SIMULATION BUILDS
# The flags of the test runner plus tracing, names with a leading underscore
# included. The SAIF build records the activity. The VCD build only gives the
# declared bit ranges, which the SAIF leaves out.
build() {
  local folder=$1
  shift
  echo "power: building $folder"
  mkdir -p "$folder"
  verilator --cc --exe --build -O3 --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style "$@" --trace-underscore \
    -F "$flist" --Mdir "$folder" -o power_tb -j 4 \
    -CFLAGS "-O1 -std=c++17 -DMTH_M=$m -DMTH_IN_W=$in_w -I$root/dv/tb -I$root/dv/plant" \
    "$root/dv/power/power_tb.cpp" "$root/dv/plant/mth_plant.cpp" >"$folder/build.log" 2>&1 ||
    fail "testbench build failed, see $folder/build.log"
}
build "$out/sim" --trace-saif
build "$out/vcd" --trace
"$out/vcd/power_tb" "$case_file" --declarations --trace "$out/declarations.vcd" >"$out/declarations.log" ||
  fail "declarations run failed, see $out/declarations.log"

# ACTIVITY
start=$(date +%s)
status=0
"$out/sim/power_tb" "$case_file" --trace "$out/five_tone.saif" >"$out/sim.log" || status=$?
cat "$out/sim.log"
[ $status -eq 0 ] && grep -qx PASS "$out/sim.log" || fail "activity run failed, see $out/sim.log"
cycles=$(sed -n 's/^METRIC window_cycles \([0-9]*\)$/\1/p' "$out/sim.log")
[ -n "$cycles" ] || fail "the activity run reported no window"
echo "power: simulation took $(($(date +%s) - start)) s"

python3 "$root/dv/power/saif_activity.py" "$out/five_tone.saif" --period-ps $period_ps \
  --cycles "$cycles" --declarations "$out/declarations.vcd" --out "$out/activity.txt"

# POWER
start=$(date +%s)
MTH_POWER_LIBS="$POWER_LIBS" MTH_POWER_NETLIST="$netlist" \
  MTH_POWER_SDC="$root/syn/constraints.sdc" MTH_POWER_ACTIVITY="$out/activity.txt" \
  MTH_POWER_SUMMARY="$out/summary.txt" \
  sta -no_init -no_splash -exit "$root/syn/power.tcl" >"$out/sta.log" 2>&1 ||
  fail "OpenSTA failed, see $out/sta.log"
[ -s "$out/summary.txt" ] || fail "OpenSTA wrote no summary, see $out/sta.log"
grep -q "^groups_share " "$out/summary.txt" || fail "summary has no group shares"
echo "power: OpenSTA took $(($(date +%s) - start)) s on $netlist"
cat "$out/summary.txt"
