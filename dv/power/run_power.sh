#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
out=${POWER_DIR:-$root/build/power}
pnr=${POWER_PNR_DIR:-$root/build/pnr}
case_file=${POWER_CASE:-$root/dv/tests/cases/est_five_tone_m4.case}
jobs=${POWER_JOBS:-4}
flist=$root/rtl/mth_m4.f
script=$root/dv/power/unit_power.py
results=$root/dv/power/results
command="make power"
[ "${POWER_SIM:-verilator}" = verilator ] || command+=" POWER_SIM=$POWER_SIM"
rerun=()
[ "${POWER_RERUN:-0}" = 1 ] && command+=" POWER_RERUN=1" && rerun=(--rerun)

fail() {
  echo "power: error: $*" >&2
  exit 1
}

# INPUTS
for tool in verilator iverilog vvp sta yosys make python3 git sha1sum; do
  command -v $tool >/dev/null || fail "$tool is not on PATH"
done
[ -n "${POWER_LIBS:-}" ] || fail "POWER_LIBS names no Liberty file"
for lib in $POWER_LIBS; do
  [ -f "$lib" ] || fail "no Liberty file $lib"
done
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set, so the ASAP7 cell models cannot be found"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v)
[ -f "${models[0]}" ] && [ -f "$cells/empty.v" ] || fail "no ASAP7 RVT cell models in $cells"
sequential=("$cells"/*SEQ_RVT*.v)
[ ${#sequential[@]} -eq 1 ] && [ -f "${sequential[0]}" ] ||
  fail "no single ASAP7 RVT sequential cell model file in $cells"
[ -f "$case_file" ] || fail "no case file $case_file"
param() { sed -n "s/^-G$1=\([0-9]*\).*/\1/p" "$flist"; }
m=$(param M)
in_w=$(param IN_W)
[ -n "$m" ] && [ -n "$in_w" ] || fail "$flist does not set M and IN_W"
mkdir -p "$out"

# UNITS TO REPLAY
# A layout is replayed only when the key it recorded is the current key of its
# elaborated unit. Its unit is skipped unless POWER_RERUN=1 when the table was
# made on the current rtl/ tree, case and layout key, with every instance
# counted. The plan line gives the reason.
revision=$(python3 "$script" revision)
echo "power: rtl/ tree $revision"
python3 "$script" plan --flist "$flist" --pnr "$pnr" --tables "$results" --revision "$revision" \
  --case "$case_file" "${rerun[@]}" >"$out/plan.txt" || fail "no plan of the units"
sed 's/^/power: /' "$out/plan.txt"
todo=$(awk '$2 == "replay" {print $1}' "$out/plan.txt")
summary() {
  python3 "$script" summary --flist "$flist" --tables "$results" --revision "$revision" \
    --command "$command" --out "$root/dv/power/summary.txt"
}
if [ -z "$todo" ]; then
  summary
  exit
fi

# RTL PORT TRACE
# Only the ports of the unit instances are traced. The trace depends on the
# rtl/ tree, the case and the testbench alone, so one with the same key is
# taken again.
rtl=$out/rtl
mkdir -p "$rtl"
python3 "$script" vlt --flist "$flist" --out "$out/ports.vlt"
key=$({
  echo "$revision"
  sha1sum "$case_file" "$root"/dv/power/power_tb.cpp "$root"/dv/plant/* "$root"/dv/tb/*.h "$out/ports.vlt"
} | sha1sum | cut -d ' ' -f 1)
if [ "$revision" != unknown ] && [ "$(cat "$rtl/key" 2>/dev/null)" = "$key" ] &&
  grep -qx PASS "$rtl/sim.log" && [ -s "$rtl/ports.vcd" ]; then
  echo "power: port trace of $rtl is current"
else
  rm -rf "$rtl"
  mkdir -p "$rtl"
  cp "$out/ports.vlt" "$rtl/ports.vlt"
  echo "power: building the RTL testbench"
  verilator --cc --exe --build -O3 --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style --trace "$rtl/ports.vlt" \
    -F "$flist" --Mdir "$rtl/obj" -o power_tb -j "$jobs" \
    -CFLAGS "-O1 -std=c++17 -DMTH_M=$m -DMTH_IN_W=$in_w -I$root/dv/tb -I$root/dv/plant" \
    "$root/dv/power/power_tb.cpp" "$root/dv/plant/mth_plant.cpp" >"$rtl/build.log" 2>&1 ||
    fail "testbench build failed, see $rtl/build.log"
  [ "$(python3 "$script" revision)" = "$revision" ] || fail "rtl/ changed during the RTL build"
  start=$SECONDS
  status=0
  "$rtl/obj/power_tb" "$case_file" --trace "$rtl/ports.vcd" >"$rtl/sim.log" || status=$?
  cat "$rtl/sim.log"
  [ $status -eq 0 ] && grep -qx PASS "$rtl/sim.log" || fail "RTL run failed, see $rtl/sim.log"
  echo "$key" >"$rtl/key"
  echo "power: RTL run took $((SECONDS - start)) s"
fi
metric() { sed -n "s/^METRIC $1 \([0-9]*\)$/\1/p" "$rtl/sim.log"; }
window_start=$(metric window_start)
window_cycles=$(metric window_cycles)
block=$(sed -n 's/^INFO .*track block \([0-9]*\) cycles$/\1/p' "$rtl/sim.log")
[ -n "$window_start" ] && [ -n "$window_cycles" ] && [ -n "$block" ] ||
  fail "the RTL run reported no window"

# STIMULUS PER INSTANCE
# Every input of a unit that drives a clock pin of its netlist is replayed as a
# clock, pulsed in the cycles where it pulsed in the RTL run.
units=$out/units
rm -rf "$units"
mkdir -p "$units"
start=$SECONDS
# shellcheck disable=SC2086
python3 "$script" stimulus --flist "$flist" --vcd "$rtl/ports.vcd" --pnr "$pnr" \
  --start "$window_start" --cycles "$window_cycles" --units $todo --out "$units" ||
  fail "no stimulus from $rtl/ports.vcd"
echo "power: stimulus took $((SECONDS - start)) s"

# REPLAY AND POWER
# One replay binary per layout unit, run once per instance of it. Verilator
# is the default because Icarus takes about 65 cycles per CPU second on a
# 23,000-cell unit, too slow for a 150,000-cycle replay. POWER_SIM=icarus
# gives the four-state run, in which an unknown output fails. Verilator
# needs --trace-underscore, or the cells and nets that synthesis named
# with a leading underscore get no activity. It also takes the plain flops
# from nonblocking models (unit_power.py cells), because with the altos_dff
# table a flop can load on the same edge as the flop that drives it. The
# instance VCD is removed once OpenSTA has read it, because a data path unit
# writes several GB. A failing instance leaves its reason for the unit's
# table, and the other units go on.
sim=${POWER_SIM:-verilator}
case $sim in
  verilator | icarus) ;;
  *) fail "POWER_SIM must be verilator or icarus" ;;
esac
if [ "$sim" = verilator ]; then
  python3 "$script" cells --library "${sequential[0]}" --out "$units/seq_cells.v" ||
    fail "no flop models for the Verilator replay"
  replay_models=("$units/seq_cells.v")
  for model in "${models[@]}"; do
    [ "$model" = "${sequential[0]}" ] || replay_models+=("$model")
  done
fi
while read -r name path unit state; do
  [ "$state" = present ] || continue
  [ -e "$units/$unit.build.log" ] && continue
  echo "power: building the $sim replay of $unit"
  netlist=$(cat "$units/$name/netlist")
  if [ "$sim" = verilator ]; then
    verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --trace --trace-underscore \
      --top replay_tb "$units/$name/replay_tb.v" "$netlist" "${replay_models[@]}" "$cells/empty.v" \
      -j "$jobs" --Mdir "$units/$unit.obj" -o "$units/$unit.replay" >"$units/$unit.build.log" 2>&1 ||
      echo "power: replay of $unit does not build, see $units/$unit.build.log"
  else
    iverilog -g2012 -o "$units/$unit.vvp" -s replay_tb "$units/$name/replay_tb.v" "$netlist" \
      "${models[@]}" "$cells/empty.v" >"$units/$unit.build.log" 2>&1 &&
      printf '#!/bin/sh\nexec vvp -n %s\n' "$units/$unit.vvp" >"$units/$unit.replay" &&
      chmod +x "$units/$unit.replay" ||
      echo "power: replay of $unit does not compile, see $units/$unit.build.log"
  fi
done <"$units/instances.txt"

replay() {
  local name=$1 unit=$2 folder=$units/$1
  cd "$folder"
  local start=$SECONDS
  if [ ! -x "$units/$unit.replay" ]; then
    echo "replay bench does not build" >reason.txt
    echo "power: $name has no replay bench"
    return 0
  fi
  if ! "$units/$unit.replay" >replay.log 2>&1 || ! grep -q '^replay: cycles' replay.log; then
    echo "replay failed" >reason.txt
    echo "power: $name replay failed, see $folder/replay.log"
    return 0
  fi
  if [ ! -s unit.vcd ]; then
    echo "replay wrote no VCD" >reason.txt
    echo "power: $name replay wrote no VCD"
    return 0
  fi
  local replay_time=$((SECONDS - start)) vcd_bytes
  vcd_bytes=$(stat -c %s unit.vcd)
  sed -n 's/^replay: \(.*\)$/\1/p' replay.log | tail -1 | xargs -n 2 >replay.fields
  local window pulses
  window=$(sed -n 's/^window //p' replay.fields)
  pulses=$(sed -n 's/^pulses //p' replay.fields)
  start=$SECONDS

  # The x'' lanes are a layout unit of their own built from mth_deriv_lane,
  # so OpenSTA links the module of the unit, not its name.
  local module
  module=$(python3 -c 'import sys; sys.path.insert(0, sys.argv[1]); import pnr_table; print(pnr_table.unit_module(sys.argv[2]))' "$root/syn" "$unit")
  MTH_POWER_LIBS="$POWER_LIBS" MTH_POWER_NETLIST="$(cat netlist)" MTH_POWER_UNIT="$module" \
    MTH_POWER_SDC="$root/syn/constraints.sdc" MTH_POWER_VCD="$folder/unit.vcd" \
    MTH_POWER_SCOPE=replay_tb/dut MTH_POWER_RESULT="$folder/power.part" \
    MTH_POWER_WINDOW="$window" MTH_POWER_PULSES="${pulses//[,=]/ }" \
    sta -no_init -no_splash -exit "$root/syn/power.tcl" >sta.log 2>&1 || {
    echo "OpenSTA failed" >reason.txt
    echo "power: $name OpenSTA failed, see $folder/sta.log"
    rm -f unit.vcd
    return 0
  }
  rm -f unit.vcd
  cat replay.fields >>power.part
  echo "vcd_bytes $vcd_bytes" >>power.part
  mv power.part power.txt
  echo "power: $name replay $replay_time s, OpenSTA $((SECONDS - start)) s"
}
export -f replay
export units root POWER_LIBS

start=$SECONDS
awk '$4 == "present" {print $1, $3}' "$units/instances.txt" |
  xargs -P "$jobs" -n 2 bash -c 'replay "$0" "$1"'
echo "power: replay and OpenSTA took $((SECONDS - start)) s"

# TABLES AND SUMMARY
# shellcheck disable=SC2086
python3 "$script" tables --flist "$flist" --work "$units" --units $todo --case "$case_file" \
  --start "$window_start" --cycles "$window_cycles" --block "$block" --revision "$revision" \
  --command "$command" --tables "$results" --pnr "$pnr" || fail "unit tables not written"
summary
