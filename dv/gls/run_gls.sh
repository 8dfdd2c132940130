#!/usr/bin/env bash
set -euo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
build="$root/build/gls"
netlist="${GLS_NETLIST:-$root/build/syn/m4/results/asap7/mth_top/base/1_2_yosys.v}"
limit="${GLS_TIMEOUT:-1200}"

for tool in iverilog vvp timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "error: $tool is not on PATH" >&2
    exit 1
  fi
done

if [[ -z "${FLOW_HOME:-}" ]]; then
  echo "error: FLOW_HOME is not set, so the ASAP7 cell models cannot be found" >&2
  exit 1
fi
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
models=("$cells"/*RVT*.v)
if [[ ! -f "${models[0]}" || ! -f "$cells/empty.v" ]]; then
  echo "error: no ASAP7 RVT cell models in $cells" >&2
  exit 1
fi

if [[ ! -f "$netlist" ]]; then
  echo "error: no netlist at $netlist" >&2
  echo "error: run make synth MTH_BUILD=m4 first, or set GLS_NETLIST" >&2
  exit 1
fi

mkdir -p "$build"
rm -f "$build/mth_gls.vvp" "$build/run.log"
echo "gls: netlist $netlist"

# COMPILE
# Icarus skips the specify blocks of the cell models with a few "sorry"
# messages, so the run is zero delay.
start=$SECONDS
if ! iverilog -g2012 -o "$build/mth_gls.vvp" -s mth_gls_tb "$root/dv/gls/mth_gls_tb.sv" \
  "$netlist" "${models[@]}" "$cells/empty.v" >"$build/compile.log" 2>&1; then
  tail -20 "$build/compile.log" >&2
  echo "gls: FAIL, compile error"
  exit 1
fi
compile_time=$((SECONDS - start))

# SIMULATION
start=$SECONDS
status=0
timeout "$limit" vvp -n "$build/mth_gls.vvp" >"$build/run.log" 2>&1 || status=$?
run_time=$((SECONDS - start))

grep '^gls:' "$build/run.log" || true
echo "gls: compile $compile_time s, simulation $run_time s"
if ((status == 124)); then
  echo "gls: FAIL, no result within $limit s"
  exit 1
fi
if ((status != 0)) || ! grep -qx 'gls: PASS' "$build/run.log"; then
  tail -5 "$build/run.log" >&2
  echo "gls: FAIL, exit status $status"
  exit 1
fi
