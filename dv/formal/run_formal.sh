#!/usr/bin/env bash
set -euo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${MTH_FORMAL_BUILD:-$root/build/formal}"
proofs=(${MTH_FORMAL_PROOFS:-timer handoff bank guard commit duty order entry})
sim_cycles="${MTH_FORMAL_CYCLES:-2000000}"
sim_seed="${MTH_FORMAL_SEED:-1}"

# Yosys abc hangs on a long TMPDIR.
export TMPDIR=/tmp

for tool in sby yosys yices-smt2 verilator; do
  if ! command -v "$tool" >/dev/null; then
    echo "error: $tool is not on PATH" >&2
    exit 1
  fi
done

mkdir -p "$build"
failed=0

# PROOFS
# Every proof runs at once, in the background, and is judged after the
# random simulation. Anything but PASS in the status file counts as a
# failure, which includes an undecided induction, a timeout and a crash.
pids=()
for proof in "${proofs[@]}"; do
  rm -rf "${build:?}/$proof"
  (cd "$root/dv/formal" && timeout 1800 sby -f "mth_formal_$proof.sby" -d "$build/$proof") \
    >"$build/$proof.log" 2>&1 &
  pids+=("$!")
done

# RANDOM SIMULATION
rtl=(mth_pkg mth_solve_tab_pkg mth_ingress mth_guard_bank mth_guard_stop mth_guard mth_trim mth_pwrseq_settle mth_pwrseq
  mth_correct_coef mth_correct_level mth_correct_skew_lane mth_correct_skew mth_correct
  mth_xcorr mth_solve mth_gainoff mth_guard_det_scale mth_guard_det_mac mth_guard_det_quiet mth_guard_det)
wrappers=(mth_formal_timer mth_formal_handoff mth_formal_bank mth_formal_guard mth_formal_commit
  mth_formal_duty mth_formal_order mth_formal_tb)
sources=()
for unit in "${rtl[@]}"; do sources+=("$root/rtl/$unit.sv"); done
for unit in "${wrappers[@]}"; do sources+=("$root/dv/formal/$unit.sv"); done

# The wrappers leave unit outputs and package constants unread and keep
# several modules per file, so those lint classes are off for this build only.
# VARHIDDEN is off because Verilator reports the loop index of the bank's
# assertion functions as hidden in this build, though the lint build is clean.
if verilator --binary --timing --assert -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-DECLFILENAME -Wno-PROCASSINIT \
  -Wno-VARHIDDEN -j 4 \
  -Mdir "$build/sim" --top-module mth_formal_tb \
  -GCYCLES="$sim_cycles" -GSEED="$sim_seed" "${sources[@]}" >"$build/sim_build.log" 2>&1 &&
  "$build/sim/Vmth_formal_tb" >"$build/sim.log" 2>&1; then
  grep -v '^-' "$build/sim.log"
  echo "simulation: PASS"
else
  failed=1
  tail -20 "$build/sim_build.log" "$build/sim.log" >&2 2>/dev/null || true
  echo "simulation: FAIL"
fi

# PROOF RESULTS
for index in "${!proofs[@]}"; do
  proof="${proofs[$index]}"
  wait "${pids[$index]}" || true
  status="$(cut -d' ' -f1 "$build/$proof/status" 2>/dev/null || echo ERROR)"
  echo "formal $proof: $status"
  if [[ "$status" != PASS ]]; then
    failed=1
    tail -20 "$build/$proof.log" >&2
  fi
done

exit "$failed"
