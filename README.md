# Matterhorn-TIADC

Matterhorn-TIADC is the background calibration subsystem of an 8-way, 12-bit
time-interleaved RF ADC. It corrects per-channel offset, gain and timing skew
on 16 samples per 320 MHz clock, and it estimates the skew with the
reduced-correlator method of the reference paper (A computationally
efficient, correlation-based background estimator of timing mismatches in
time-interleaved ADCs, Przegląd Elektrotechniczny, 2023). A hybrid loop hands
the bulk of each channel's skew to its analog trim DAC and keeps the fine
residual digital. The RTL is SystemVerilog for ASAP7.

```
 i_data ─► ingress ─► level ─► x' ─► x'' ─► skew ─► output reg ─► o_data
             │ block timer  (offset,        (Δt, c2)  │ estimator tap
             │               gain)                    ├──► xcorr ──► solve ───┐
             │                                        ├──► gainoff ───────────┤ proposals
             │                                        └──► guard_det ─────────┤ freeze reasons
             ▼                                                                ▼
           pwrseq ◄── regs (APB4) ◄── report ◄──── guard + state bank ◄──► trim
   (modes, phases, duty,                               │ commit set          │ o_trim_code
    clock enables)                                     ▼                     ▼
                                             level and skew stages      trim DACs
```

## Features

- Ingress with lane delays, rotation, the aligned-cycle valid rule and the
  block timer that marks accumulation windows, window halves, the decision
  cycle and the commit frame.
- Level stage ((x − offset)·gain) with an offset of four fractional bits and
  an LFSR dither of its rounding, a 15- to 31-tap CSD differentiator with no
  multipliers, an optional x'' stage behind a clock gate, and the skew stage
  x − Δt·x' − ½Δt²·x'', all at one fixed latency and with operand widths
  sized from the formats. Bypass runs through the same pipeline.
- M − 1 differenced correlators and R'ss with per-correlator exclusion, and a
  time-shared shift-add solver with the Γ⁻¹ of the cyclic-shift rule and a
  64-entry reciprocal table. A 24-bit skew loop state per channel.
- Offset and gain loops against channel 1 from whole-frame sums, with shift
  steps and a 26-bit offset loop state. Every loop is judged settled by the
  mean of its scaled steps over a window, so a loop that dithers about its
  optimum settles.
- Guard: freeze on quiet input (an exact test of the mean AC power of every
  channel in each window half), low R'ss, frame imbalance and clipping; M
  critical-frequency detectors with a time-shared twiddle MAC; a plausible
  offset rule under even-k detections; a skew step limit; a windowed drift
  limit on the static skew Δt − 1024·code; last-good snapshot, exact rollback
  and a post-rollback hold.
- Trim handoff: acquire jumps of the whole integer part of Δt after every
  channel has waited for the loop to settle, bounded by the bracket that
  holds the skew once a jump has passed it, so the loop cannot run away above
  the differentiator band; one-LSB track moves after a programmed count, a
  reverse-move hold-off and a latch against toggling, end stops with flags,
  and the digital Δt dropping by 1024·s on exactly the frame where the
  analog change lands.
- Power sequencing: off, bypass, acquire (offset, gain, then skew phase, with
  automatic track entry once all three loops have settled), track with one
  estimation block in 2^n, and hold. The correlators, statistics, detectors
  and solver run on one gated clock and the guard and trim on another.
- APB4 register file with shadow configuration committed at block boundaries,
  factory load and readback, status, counters and interrupt causes
  (write-one-to-clear, with enables), and a C register header
  (`sw/mth_regs.h`).

The design is described in `doc/`: the specification, the interface
specification (ports and registers), the microarchitecture, the design review,
the verification notes, the formal proofs and the mutation tests.

## Test command

```
make lint elab test formal coverage
```

`.ci/run` installs what it needs and runs this command, then the mutants of
the units listed in `dv/mutants/ci_units.txt` (every unit). `make gls`,
`make sweep`, `make power`, `make synth MTH_BUILD=<build>` and
`make pnr MTH_UNIT=<unit>` run outside CI. `make sweep` runs `MTH_JOBS`
points at a time (every core by default), and `MTH_SETS="s00 s01"` limits a
run to some skew sets, so the grid can be run over several sessions. Each
run is merged into `build/sweep/results.txt`, which names the sets run.

## Measured results

Each figure names the command that measured it. Synthesis and layout figures
are for the slow (WC) and fast (BC) ASAP7 corners at 320 MHz.

| Quantity | Target | Measured | Command |
|---|---|---|---|
| Latency, default build (M = 8, 23 taps) | at most 24 cycles | 20 cycles, 16 samples every cycle | `make test` (bypass_default) |
| Latency, M = 4 target build (31 taps) | at most 24 cycles | 22 cycles, lane delays limited to 2 | `make test` (bypass_m4, regs_dly_m4) |
| Five-tone SFDR in bypass, M = 4 | 26.4 dB within 1 dB | 26.43 dB | `make test` (sfdr_fivetone_m4) |
| Five-tone SFDR from reset, M = 4, 31 taps | 85 dB within 512 blocks | 89.03 dB at block 510, through the offset, gain and skew phases into track, 12 trim handoffs | `make test` (est_five_tone_m4) |
| Five-tone SFDR from reset, plant offsets at the worst rounding point of a whole-LSB offset | 85 dB within 512 blocks | 89.97 dB at block 510 | `make test` (est_five_tone_ofs_m4) |
| Worst offset spur against one five-tone carrier, M = 4 | at least 6 dB under −85 dBc | −98.5 dBc at fs/4 by calculation (k_off up to 6), against −80.5 dBc for a whole-LSB offset | specification, Level stage |
| Five-tone SFDR from reset, M = 4, 23 taps | reported | 81.84 dB at block 510 | `python3 dv/run_tests.py --suite full est_five_tone_m4_t23` |
| Single-tone sweep, CI subset (112 points on four skew sets) | within 3 dB of zero skew, never below bypass | 112 of 112 within (71.50 to 73.98 dB), 249/512 included, every point above its bypass SNDR | `make test` (sweep_ci_*) |
| Single tones above the differentiator band from reset, 252/512 | no runaway, within 3 dB, never below bypass | no end stop and no saturation on any set; 3 of 4 sets within 3 dB (73.17 to 73.40 dB), s03 24.91 dB, 0.04 dB below bypass | `make test` (trim_runaway_k252_*) |
| Acquire then track at 249 and 252/512 | within 3 dB, no code moved back | 7 of 8 within (72.47 to 74.88 dB), 252/512 s03 25.05 dB | `make test` (plan_reverse_move_*) |
| Single-tone sweep, full grid, set s00 (252 frequencies) | within 3 dB of zero skew, never below bypass | 235 of 235 points within (71.30 to 95.53 dB), 17 excluded as within two bins of a critical frequency, 249 to 252/512 included; sets s01 to s19 not run | `make sweep MTH_SETS=s00` |
| Gain settle at coherent tones 96, 112 and 224/512, reset thresholds | skew phase reached, within 3 dB | all three (94.34, 77.65 and 93.44 dB) | `make test` (plan_gain_settle_*) |
| Trim handoff, total applied skew | change within the DAC nonlinearity | within the bound at every handoff of every test that moves a code | `make test` (handoff check) |
| Cells of the changed correction units, M = 4, before → after the width review | none stated | mth_correct 77,319 → 74,734, mth_correct_skew 46,964 → 45,315, mth_correct_coef 2,379 → 1,476, mth_deriv (x') 70,002 → 69,639, mth_deriv (x'') 73,814 → 69,856, generic Yosys cells | Yosys `synth -flatten` per unit (see the microarchitecture, Correction path widths) |
| Cells and setup slack of the whole block | none stated, ≥ 0 | not measured on this revision (`make synth` was started and stopped before it finished) | `make synth MTH_BUILD=m4`, `make synth` |
| Layout, M = 4, current RTL | routed, no DRC, no negative slack | every unit below: 0 unrouted nets, 0 DRC, no negative setup or hold slack at WC and BC | `make pnr MTH_UNIT=<unit>` |
| mth_xcorr (23,316 cells) | | setup +1321.6 ps WC, +1696.4 ps BC; hold +63.3 ps WC, +8.4 ps BC | `make pnr MTH_UNIT=mth_xcorr` |
| mth_solve (7,948 cells) | | setup +551.6 ps WC, +1269.8 ps BC; hold +68.5 ps WC, +7.1 ps BC | `make pnr MTH_UNIT=mth_solve` |
| mth_ingress (7,314 cells) | | setup +1105.6 ps WC, +1511.1 ps BC; hold +70.9 ps WC, +6.9 ps BC | `make pnr MTH_UNIT=mth_ingress` |
| mth_deriv_lane, x' lane (8,300 cells) | | setup +523.2 ps WC, +1230.1 ps BC; hold +78.7 ps WC, +11.7 ps BC | `make pnr MTH_UNIT=mth_deriv_lane` |
| mth_correct_coef (3,694 cells) | | setup +1411.0 ps WC, +1624.2 ps BC; hold +76.4 ps WC, +10.0 ps BC | `make pnr MTH_UNIT=mth_correct_coef` |
| mth_pwrseq with its settle windows (8,078 cells) | | setup +238.2 ps WC, +589.2 ps BC; hold +68.0 ps WC, +7.7 ps BC | `make pnr MTH_UNIT=mth_pwrseq` |
| mth_trim (3,408 cells) | | setup +1240.6 ps WC, +1563.5 ps BC; hold +69.2 ps WC, +8.3 ps BC | `make pnr MTH_UNIT=mth_trim` |
| Gate level, M = 4 netlist from X | control outputs known after reset, one test | not run on this revision, because it needs the netlist of `make synth MTH_BUILD=m4` | `make gls` |
| Formal, M = 4 | proofs complete | 7 proofs unbounded (timer, handoff with trim moves, bank, commit, exact rollback and frozen blocks, duty cycle, block-end order for every L with off blocks and the estimator clock enable), 2,000,000-cycle twin simulation clean; after the estimator clock change the order proof was run on its own (1,264 s) and the other six and the simulation through the script | `make formal` |
| Coverage of the RTL by the ci cases | 90 % of lines and branches | 97.0 % of lines, 97.6 % of branches, 16 of 16 cover points | `make coverage` |
| Mutants | every one killed, at most two waived | 59 rows: 55 killed, 4 proved equivalent (m37, m39, m44, m63), none waived | `make mutants MUTANT_UNITS=ci` (every unit is listed) |
| CI (`.ci/run`) | about 30 minutes | 73 min 13 s in a fresh clone with an empty HOME on 8 cores, while a sweep set ran on 3 of them: 236 passed, 0 failed, 3 known failures; 7 proofs pass; coverage passes; 59 mutants pass (coverage took 20 min and the mutants 27 min) | `bash .ci/run` |
| Power in track at duty 1/16 | estimator, solver, guard and trim at most 10 % | not measured: the share needs every unit's routed netlist on the current RTL. Per routed unit with activity replayed into the netlist (earlier revisions of trim and pwrseq): mth_xcorr 0.2025 mW, mth_trim 0.0165 mW, mth_pwrseq 0.0411 mW | `make power` |

## Known issues

Each line is a missed target, a failing test, a weakness or a check that is
not met. The tests that miss a figure run in every suite and are listed with
that figure in `dv/tests/known_failures.txt`, which excuses them for that
check only.

- Near fs/2 the estimator itself fails for large skew differences. At
  252/512 with the sweep's skews, trim_runaway_k252_s01 ends at 62.07 dB
  (limit 70.33 dB), and set s03, whose channels 2 and 3 differ by
  21.3 trim LSBs against a capture range of about 16 trim LSBs, ends at
  24.91 dB in trim_runaway_k252_s03 (0.04 dB below its bypass SNDR) and
  25.05 dB in plan_reverse_move_k252_s03. No code reaches an end stop and no
  state saturates in these cases. With 0.5 LSB of plant noise, set s07 reads
  the wrong sign and its codes jump to −64 in acquire. The runaway stop then
  writes zero skew and stops the skew loop, so trim_track_noise_k252_s07
  ends at its bypass output, 23.11 dB against a bypass SNDR of 23.12 dB
  (listed). The stop acts when a loop state passes 96 trim LSBs, so a code
  can reach an end stop before it, and in the double model a slower run
  (sets s07 and s12 at 252/512 after 88 acquire blocks, no noise) still
  ends up to 1.9 dB below bypass. A code that walks in track with a small
  Δt is not stopped at all: at 251/512 with 0.5 LSB of noise, set s11 ends
  11.4 dB below bypass in the double model. A limit on the static skew
  instead of the loop state would catch both, but the end-stop cases
  (skews of 0.14 and 0.16 T) would then need it programmed off, and it was
  not done.
  Two acquire rules were tried: the halving rule passed s01 and left s03
  0.76 dB above bypass, which is the best figure, and the
  bracket rule that replaced it fixes a stall found by the design review but
  loses s01. Both misses are listed. The specification's notes under Loop
  gain above the differentiator band give the mechanism.
- The full sweep grid (`make sweep`, 252 frequencies with 20 sets) was run
  for set s00 only (235 of 235 within). Sets s01 to s19 were not run, because
  at about 25 s per point each set needs about half an hour on this machine;
  `MTH_SETS` runs them set by set.
- The 23-tap M = 4 build reaches 81.84 dB on the five-tone set, below 85 dB,
  as the design review predicts for 23 taps. The target build has 31 taps.
- The power target is not measured. `make power` replays each unit's port
  activity from the five-tone run in track at duty 1/16 into the unit's
  routed netlist and fails while any unit has no routed netlist, which is
  the case today. The x'' differentiator lanes are laid out as their own unit
  (`mth_deriv_lane_x2`), which has not been run.
- Not every unit is laid out on the present RTL: mth_correct_level, mth_correct_skew, the x'' lane
  (mth_deriv_lane_x2), mth_gainoff, mth_guard_det, mth_guard and mth_regs were
  started and stopped before they finished. mth_pwrseq has changed since its
  layout (the estimator clock enable after an estimation block), so its
  figures above are from the previous RTL. The block
  is laid out unit by unit because it is past 40,000 cells, and
  mth_correct_skew (about 45,000 cells) is itself past that limit.
- `make synth` for the M = 4 and default builds and `make gls` were not run
  to completion on this revision, so the block's cell count, its timing
  before placement and the gate-level reset check are from no present
  netlist. The unit layouts above are the timing figures of this revision.
- The operand widths of the correction path were reviewed against the
  formats. The formats need nearly every bit, so the M = 4 block shrank by
  only a few per cent, and it remains far above the architecture's estimate
  of 70,000 to 90,000 cells.
- The last CI run took 73 minutes against a target of about 30, with a
  sweep set running beside it. Coverage (20 minutes) and the mutants
  (27 minutes) dominate. Neither was made faster on this revision.
- mth_regs is about 663 lines of logic, past the team's guide of about 600.
- Above the differentiator band the settled Δt is τ/g, so the static skew
  moves by s·(1/g − 1) after a track move settles. A DRIFT_LIM below
  65536·(1/g − 1) rolls back such moves, a channel can make one needless
  track move after acquire, and at μ = 1/16 the reset STEP_LIM clamps the
  step after a move. After two reversals of a drift the digital Δt carries
  the rest, because a track code does not move back twice.
- DET_THR resets to 1024, so a tone at a critical frequency is frozen from
  reset only when it holds more than 1/64 of the power. A tone of 10⁻³
  already pulls the skew loop by about 10⁻³ T, and software must lower
  DET_THR to guard it. The reset value sits about 32 times above the mean
  reading of white noise at the shortest block on M = 4, and lower values
  raise the rate of false freezes there.
- In track each window half holds one group, so a tone at any critical
  frequency reads as quiet there and freezes every loop.
- Under persistent clipping (fewer than L − L/64 whole frames) the clipped
  reason freezes the offset loop in every block, so acquire stays in its
  offset phase. A frozen commit does not advance the phase counter, so
  neither the timeout flag nor the TOUT cause is set, and only a mode
  request leaves the phase (seq_clip_acquire_m4). est_clip_zero_skew runs
  in track for this reason.
- The second-order term is subtracted, y = x − Δt·x' − ½Δt²·x'', while the
  requirements write it with a plus. The differentiator gives derivatives at
  the nominal instant, for which the minus is right (see the Skew stage
  section of the specification).
- At μ = 2^−15 a five-tone step rounds to zero below a residual of about
  128 Δt LSBs, which by estimate (not measured) leaves a spur near −75 dBc.
- The CI sweep plant has no dither, so at low frequency and near fs/2 its
  coherent quantization biases the estimate.
- The 50 ps clock uncertainty also applies to hold, which costs hold buffers
  on the lane delay lines.
- The gate-level check (`make gls`) covers reset from X, bypass and APB reads
  of the M = 4 netlist at zero delay. Correcting modes and timing-annotated
  runs were not done.
- Formal proofs run at M = 4 only. The clock gate cells and the proposal
  arithmetic are not proved. The block-end order proof covers off blocks,
  but it took 1,264 s of its 1,800 s limit on a shared machine.
- Mutants m37, m39 and m63 are proved equivalent with eqy from any
  power-up state. m44 is still proved with a SymbiYosys miter (abc pdr),
  not with eqy or mcy. Its miter assumes the sequencer's track order, which
  the formal target now proves for the sequencer and the block timer.
