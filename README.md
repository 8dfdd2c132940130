# Matterhorn-TIADC

Matterhorn-TIADC is the background calibration subsystem of an 8-way, 12-bit
time-interleaved RF ADC. It corrects per-channel offset, gain and timing skew
on 16 samples per 320 MHz clock, and it estimates the skew with the
reduced-correlator method of the reference paper (A computationally
efficient, correlation-based background estimator of timing mismatches in
time-interleaved ADCs, Przegląd Elektrotechniczny, 2023). A hybrid loop hands
the bulk of each channel's skew to its analog trim DAC and keeps the fine
residual digital. The RTL is SystemVerilog for ASAP7.

This is release 1.0 of the block, and its ID register reads 0x4D54_4810.
No test case now ends more than 0.5 dB below its bypass quality, and the
runaway stop returns the skew loop to work without software. The sign-off
items listed first under Known issues remain open before tape-out.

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
  and a post-rollback hold. A runaway stop checks every channel's whole
  correction (trim code and Δt) relative to channel 1 against RUN_LIM, with
  trim moves on or off, writes zero relative correction, and stops the skew
  loop for a back-off length that doubles on repeated events, after which
  the loop adapts again by itself. The detectors are on from reset
  (DET_THR 1024).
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
  and solver run on one gated clock and the guard and trim on another. The
  estimator clock stays open through the block-end work of an estimation
  block whatever mode follows, off included.
- APB4 register file with shadow configuration committed at block boundaries,
  factory load and readback, status, counters and interrupt causes
  (write-one-to-clear, with enables), and a C register header
  (`sw/mth_regs.h`). The APB decode (mth_regs) and the configuration
  registers (mth_regs_config) are separate modules. RUN_CFG and STOP_STAT
  hold the runaway limit and stop lengths and show the stop, and the STOP
  cause tells a runaway from a drift rollback.

The design is described in `doc/`: the specification, the interface
specification (ports and registers), the microarchitecture, the design review,
the verification notes, the formal proofs and the mutation tests.

## Test command

```
make lint elab test formal coverage mutants MUTANT_UNITS=ci
```

`.ci/run` installs what it needs and runs these targets: lint and
elaboration of the five builds in parallel, the ci suite (`make test`), the
proofs (`make formal`), then `make coverage`, which merges the coverage data
that `make test` wrote, and the mutants of every unit listed
in `dv/mutants/ci_units.txt`. Each stage prints its wall and CPU time.
`make gls`, `make sweep`, `make power`, `make synth MTH_BUILD=<build>` and
`make pnr MTH_UNIT=<unit>` run outside CI. `make sweep` runs `MTH_JOBS`
points at a time (every core by default), and `MTH_SETS="s00 s01"` limits a
run to some skew sets, so the grid can be run over several sessions. Each
finished set is written to `dv/sweep/set_<set>.txt` with the RTL revision it
ran on, a set whose table is current is skipped (`MTH_RERUN=1` runs it
again), and `make sweep-summary` reports over the tables.

## Measured results

Each figure names the command that measured it. Synthesis and layout figures
are for the slow (WC) and fast (BC) ASAP7 corners at 320 MHz. Figures are
for release 1.0 unless a row names an earlier revision.

| Quantity | Target | Measured | Command |
|---|---|---|---|
| Latency, default build (M = 8, 23 taps) | at most 24 cycles | 20 cycles, 16 samples every cycle | `make test` (bypass_default) |
| Latency, M = 4 target build (31 taps) | at most 24 cycles | 22 cycles, lane delays limited to 2 | `make test` (bypass_m4, regs_dly_m4) |
| Five-tone SFDR in bypass, M = 4 | 26.4 dB within 1 dB | 26.43 dB | `make test` (sfdr_fivetone_m4) |
| Five-tone SFDR from reset, M = 4, 31 taps | 85 dB within 512 blocks | 89.03 dB at block 510, through the offset, gain and skew phases into track, 12 trim handoffs | `make test` (est_five_tone_m4) |
| Five-tone SFDR from reset, plant offsets at the worst rounding point of a whole-LSB offset | 85 dB within 512 blocks | 89.97 dB at block 510 | `make test` (est_five_tone_ofs_m4) |
| Worst offset spur against one five-tone carrier, M = 4 | at least 6 dB under −85 dBc | −98.5 dBc at fs/4 by calculation (k_off up to 6), against −80.5 dBc for a whole-LSB offset | specification, Level stage |
| Five-tone SFDR from reset, M = 4, 23 taps | reported | 81.84 dB at block 510 | `python3 dv/run_tests.py --suite full est_five_tone_m4_t23` |
| Single-tone sweep, CI subset (112 points on four skew sets) | within 3 dB of zero skew, never below bypass | 112 of 112 within (71.50 to 73.98 dB), 249/512 included, every point at least 11.44 dB above its bypass SNDR | `make test` (sweep_ci_*) |
| Single tones above the differentiator band from reset, 252/512 | no runaway, within 3 dB, not more than 0.5 dB below bypass | no end stop and no saturation on any set; 2 of 4 sets within 3 dB (73.17 and 73.40 dB), s01 62.07 dB, s03 24.91 dB (0.04 dB below bypass) | `make test` (trim_runaway_k252_*) |
| The same with 0.5 LSB of noise, set s07 | not more than 0.5 dB below bypass | runaway events, each followed by a stop and a new start from zero relative correction; the output ends at 23.11 dB, 0.01 dB below bypass | `python3 dv/run_tests.py --suite full trim_track_noise_k252_s07` |
| Code walk in track, 251/512, 0.5 LSB of noise, set s11, 120 track blocks | not more than 0.5 dB below bypass | 23.79 dB against a bypass of 23.80 dB (the earlier stop let the codes walk to 38 and 54 and end 11.4 dB below bypass in the double model) | `python3 dv/run_tests.py --suite full trim_track_noise_k251_s11` |
| Recovery without software: s07 at 252/512 stops in track, then the tone moves to 97/512 | within 3 dB of zero skew, no register write | 67.15 dB against a limit of 64.10 dB | `python3 dv/run_tests.py --suite full guard_stop_release_s07` |
| Double model, 20 sets at 249 to 252/512, with and without 0.5 LSB of noise, acquire then 120 track blocks | none more than 0.5 dB below bypass | none (worst s12 at 252/512, 0.30 dB below); no end stop and no saturation | `python3 dv/scripts/double_model.py --grid --k 249 250 251 252 --sets s00 … s19 --preset reverse --track-blocks 120 --noise 0` (and `--noise 0.5`) |
| Right-signed loops against the reset RUN_LIM (double model, 20 sets, 249 to 252/512, reset values) | no event on any shipped build | none with trim moves on (largest \|w\| 68.0, 76.0 and 105.0 trim LSBs against 88, 104 and 120 for 31, 23 and 15 taps); with trim moves off none on 31 and 23 taps (81.4 and 93.5), one set on 15 taps (126.2 against 120) | `python3 dv/scripts/double_model.py --grid --preset reset --run-rule off [--trim-off] --taps 31` (23, 15) |
| Acquire then track at 249 and 252/512 | within 3 dB, no code moved back | 7 of 8 within (72.60 to 74.88 dB), 252/512 s03 25.05 dB | `make test` (plan_reverse_move_*) |
| Single-tone sweep, full grid (252 frequencies), sets s00 to s03 on this revision | within 3 dB of zero skew, never below bypass | 937 of 940 judged points within, none below bypass; misses 252/512 on s01 (59.70 dB) and s03 (24.98 dB, 0.03 dB above bypass) and 56/512 on s02 (68.40 dB), see Known issues; 17 points of each set excluded as within two bins of a critical frequency; sets s04 to s19 not run | `make sweep MTH_SETS="s00 s01 s02 s03"`, `make sweep-summary` |
| Tone at a critical frequency from reset (fs/8 on M = 4, fs/16 on M = 8) | guard holds the last-good set | held, 46.09 and 72.23 dB, equal to bypass | `python3 dv/run_tests.py --suite full guard_fs8_acquire_reset_m4 guard_fs16_reset_default` |
| Gain settle at coherent tones 96, 112 and 224/512, reset thresholds | skew phase reached, within 3 dB | all three (94.34, 77.65 and 93.44 dB) | `make test` (plan_gain_settle_*) |
| Trim handoff, total applied skew | change within the DAC nonlinearity | within the bound at every handoff of every test that moves a code | `make test` (handoff check) |
| Cells, M = 4 target build | none stated | 354,399 on this revision (mth_correct 81,804, x' 60,646, x'' 63,304, mth_guard_det 39,382, mth_gainoff 28,180, mth_xcorr 23,616, mth_guard 18,175, mth_regs 13,968, mth_pwrseq 8,548); 346,863 on the first cut of release 1.0 and 309,682 before the width review of the correction path | `make synth MTH_BUILD=m4` |
| Worst setup slack before placement, M = 4 | ≥ 0 | +435.3 ps at WC, no failing endpoint | `make synth MTH_BUILD=m4` |
| Cells and setup slack before placement, default build, this revision | ≥ 0 | 568,629 cells, +380.0 ps at WC, no failing endpoint (548,778 cells on the first cut of release 1.0) | `make synth` |
| Gate level, M = 4 netlist of this revision from X | control outputs known after reset, one test | pass: reset from X, 47 valid bypass output cycles at LAT 22, ID, BUILD and CTRL reads | `make gls` |
| Layout, M = 4, one unit at a time | routed, no DRC, no negative slack | every unit below. The block is past 40,000 cells, so it is laid out unit by unit, and the skew stage and both differentiators as one lane each (eight lanes of each in the block). mth_guard, mth_pwrseq and mth_regs, which changed with the runaway stop, are laid out again on this revision, and mth_guard_det for the first time | `make pnr MTH_UNIT=<unit>` |
| mth_ingress (7,353 cells) | | 0 unrouted, 0 DRC; setup +1298.8 ps WC, +1590.3 ps BC; hold +69.3 ps WC, +7.6 ps BC | `make pnr MTH_UNIT=mth_ingress` |
| mth_correct_level (30,468 cells) | | 0 unrouted, 0 DRC; setup +669.2 ps WC, +1290.9 ps BC; hold +66.2 ps WC, +7.8 ps BC | `make pnr MTH_UNIT=mth_correct_level` |
| mth_correct_coef (3,694 cells) | | 0 unrouted, 0 DRC; setup +1411.0 ps WC, +1624.2 ps BC; hold +76.4 ps WC, +10.0 ps BC | `make pnr MTH_UNIT=mth_correct_coef` |
| mth_correct_skew_lane, one skew lane (5,502 cells) | | 0 unrouted, 0 DRC; setup +1250.0 ps WC, +1567.3 ps BC; hold +72.7 ps WC, +10.0 ps BC | `make pnr MTH_UNIT=mth_correct_skew_lane` |
| mth_deriv_lane, x' lane (8,300 cells) | | 0 unrouted, 0 DRC; setup +523.2 ps WC, +1230.1 ps BC; hold +78.7 ps WC, +11.7 ps BC | `make pnr MTH_UNIT=mth_deriv_lane` |
| mth_deriv_lane, x'' lane (`mth_deriv_lane_x2`) (7,933 cells) | | 0 unrouted, 0 DRC; setup +499.5 ps WC, +1224.4 ps BC; hold +92.6 ps WC, +18.1 ps BC | `make pnr MTH_UNIT=mth_deriv_lane_x2` |
| mth_xcorr (23,316 cells) | | 0 unrouted, 0 DRC; setup +1321.6 ps WC, +1696.4 ps BC; hold +63.3 ps WC, +8.4 ps BC | `make pnr MTH_UNIT=mth_xcorr` |
| mth_solve (7,948 cells) | | 0 unrouted, 0 DRC; setup +551.6 ps WC, +1269.8 ps BC; hold +68.5 ps WC, +7.1 ps BC | `make pnr MTH_UNIT=mth_solve` |
| mth_gainoff (28,351 cells) | | 0 unrouted, 0 DRC; setup +1171.0 ps WC, +1539.8 ps BC; hold +71.0 ps WC, +8.1 ps BC | `make pnr MTH_UNIT=mth_gainoff` |
| mth_guard_det (39,273 cells), on the RTL of release 1.0 (its own files are unchanged since) | | 0 unrouted, 0 DRC; setup +1188.8 ps WC, +1562.0 ps BC; hold +66.5 ps WC, +5.9 ps BC; 73 min alone on the machine | `make pnr MTH_UNIT=mth_guard_det` |
| mth_guard with its bank and stop (18,718 cells), this revision | | 0 unrouted, 0 DRC; setup +251.9 ps WC, +577.2 ps BC; hold +69.8 ps WC, +8.4 ps BC | `make pnr MTH_UNIT=mth_guard` |
| mth_trim (3,408 cells) | | 0 unrouted, 0 DRC; setup +1240.6 ps WC, +1563.5 ps BC; hold +69.2 ps WC, +8.3 ps BC | `make pnr MTH_UNIT=mth_trim` |
| mth_pwrseq with its settle windows (8,499 cells), this revision | | 0 unrouted, 0 DRC; setup +228.2 ps WC, +575.1 ps BC; hold +73.3 ps WC, +9.2 ps BC | `make pnr MTH_UNIT=mth_pwrseq` |
| mth_regs with its configuration and status parts (13,946 cells), this revision | | 0 unrouted, 0 DRC; setup +111.8 ps WC, +493.8 ps BC; hold +68.6 ps WC, +4.9 ps BC | `make pnr MTH_UNIT=mth_regs` |
| Formal, M = 4 | proofs complete | 8 proofs unbounded (timer, handoff with trim moves, bank, commit, exact rollback, frozen blocks and the runaway stop's write and counter, duty cycle, block-end order for every L with off blocks, track order) and the 2,000,000-cycle twin simulation clean, 446 s | `make formal` |
| Coverage of the RTL by the ci cases | 90 % of lines and branches | 97.2 % of lines, 98.1 % of branches, 21 of 21 cover points | `make coverage` |
| Mutants | every one killed, at most two waived | 65 rows: 61 killed, 4 proved equivalent (m37, m39 and m63 with eqy, m44 with mcy, each from any power-up state), none waived, 533 s | `make mutants MUTANT_UNITS=ci` |
| CI (`.ci/run`) | about 30 minutes | passed in one piece in 38 min 58 s in a fresh clone with an empty HOME, on 8 cores shared with one unit layout: lint and elab 57 s, test 1281 s (260 passed, 0 failed, 3 known failures), formal 446 s, coverage 9 s, mutants 533 s, the rest package installs. The commit it ran on differs from this one in the README only | `bash .ci/run` |
| Power in track at duty 1/16 | estimator, solver, guard and trim at most 10 % | not measured, see Known issues. Replayed units, earlier RTL: mth_xcorr 0.202 mW, mth_gainoff 0.254, mth_solve 0.047, mth_guard 0.116, mth_trim 0.022, mth_pwrseq 0.077; mth_guard_det routed but not replayed | `make power` |

## Known issues

Each line is a missed target, a failing test, a weakness or a check that is
not met. The tests that miss a figure run in every suite and are listed with
that figure in `dv/tests/known_failures.txt`, which excuses them for that
check only. The sign-off items come first: the power share, the full sweep grid and the
CI time keep release 1.0 from tape-out.

- The power share is not measured. mth_guard_det is now routed, but it and
  the level stage and 14 of the 16 differentiator lanes have not been
  replayed, and `make power` was not run on this revision. The replays of
  the earlier RTL give 0.719 mW for the estimator, solver, guard, trim and
  sequencer units other than mth_guard_det and 8.219 mW for the other 19
  instances replayed, a share of 8.0 % over what was replayed. The two x'
  lanes replayed draw about 1.05 mW each, so the lanes not replayed would
  lower the share further if they draw alike, and mth_guard_det would then
  have to draw more than about 1.8 mW (against 0.254 mW for mth_gainoff,
  28,351 cells) to reach 10 % (not measured). `make power` fails while a
  unit is missing, so these figures come from runs that named subsets of
  the layouts in POWER_PNR_DIR.
- The full sweep grid (`make sweep`, 252 frequencies with 20 sets) has
  tables on this RTL for the sets in `dv/sweep` only; `make sweep-summary`
  lists the sets present and missing. A set takes about 15 minutes on five
  cores, so the grid is run set by set, and a set whose table is on the
  current RTL is skipped. Of the sets run, 56/512 on s02 misses by 2.0 dB
  (68.40 dB against 70.40 dB) for a reason other than fs/2 or a critical
  frequency: the loop is still settling after its six trim handoffs when the
  record is taken 100 blocks after the skew phase starts, and the same case
  recorded 30 blocks later reaches 73.55 dB (run by hand from the generated
  case). 252/512 on s01 and s03 misses in the estimator's capture range
  (59.70 and 24.98 dB).
- Near fs/2 the estimator itself fails for large skew differences. At
  252/512 with the sweep's skews, trim_runaway_k252_s01 ends at 62.07 dB
  (limit 70.33 dB), and set s03, whose channels 2 and 3 differ by
  21.3 trim LSBs against a capture range of about 16 trim LSBs, ends at
  24.91 dB in trim_runaway_k252_s03 (0.04 dB below its bypass SNDR, inside
  the 0.5 dB margin) and 25.05 dB in plan_reverse_move_k252_s03. No code
  reaches an end stop and no state saturates in these cases. Two acquire
  rules were tried: the halving rule passed s01 and left s03 0.76 dB above
  bypass, which is the best figure, and the bracket rule that replaced it
  fixes a stall found by the design review but loses s01. The
  specification's notes under Loop gain above the differentiator band give
  the mechanism.
- A tone that stays above the differentiator band and reads the wrong sign
  runs away again after every stop, because the stop ends by itself. The
  stop length doubles up to STOP_HOLD·2^STOP_CAP (1,024 estimation blocks
  at reset), so the share of time spent running away falls to below 1/5,
  but during each run the output can fall below bypass: in the double model
  the second run of s07 at 252/512 falls to 16.5 dB before its event, and
  s12 with 0.5 LSB of noise ends 0.30 dB below bypass while its codes walk
  again. trim_track_noise_k252_s07 ends at 23.11 dB, 0.01 dB below its
  bypass SNDR (listed for its 3 dB limit).
- With 15 or 17 taps and trim moves off, a loop that reads the right sign
  can need nearly the whole state range at 252/512 (126.2 trim LSBs on
  set s12 in the double model against a RUN_LIM of 120), so the stop acts on
  it and leaves the output at its bypass quality. The reset RUN_LIM assumes
  relative skews of at most 0.04 T above the band, and software that owns
  the codes with trim moves off must keep them within the range the
  specification gives (design review I4).
- DET_THR resets to 1024, so from reset a tone at a critical frequency is
  frozen only when it holds more than 1/64 of the power. A tone of 10⁻³
  already pulls the skew loop by about 10⁻³ T, and software must lower
  DET_THR to guard it. In track each window half holds one group, so a tone
  at any critical frequency reads as quiet there and freezes every loop.
- The 23-tap M = 4 build reaches 81.84 dB on the five-tone set, below 85 dB,
  as the design review predicts for 23 taps. The target build has 31 taps.
- The block is 354,399 cells at M = 4, far above the architecture's
  estimate of 70,000 to 90,000. The width review of the correction path
  found that the formats need nearly every bit.
- `.ci/run` takes 39 minutes against a target of about 30, on a machine
  shared with one unit layout. The test suite uses about 6,000 CPU seconds
  and the mutants about 3,650, and the proofs run after the tests, because
  beside them a loaded machine once starved the order proof past its
  30-minute limit. It has not been measured on an idle machine.
- Above the differentiator band the settled Δt is τ/g, so the static skew
  moves by s·(1/g − 1) after a track move settles. A DRIFT_LIM below
  65536·(1/g − 1) rolls back such moves, a channel can make one needless
  track move after acquire, and at μ = 1/16 the reset STEP_LIM clamps the
  step after a move. After two reversals of a drift the digital Δt carries
  the rest, because a track code does not move back twice.
- Under persistent clipping (fewer than L − L/64 whole frames) the clipped
  reason freezes the offset loop in every block, so acquire stays in its
  offset phase. A frozen commit does not advance the phase counter, so
  neither the timeout flag nor the TOUT cause is set, and only a mode
  request leaves the phase (seq_clip_acquire_m4). est_clip_zero_skew runs
  in track for this reason.
- TRIM_LAT resets to zero, below the causal minimum of 2·(2 + max DLY)
  frames, so software must program it before it sets TRIM_EN. No test runs
  a TRIM_LAT below the minimum.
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
- Eight findings of the design review have no covering test (C9, D12, F8,
  G4, G6 and I4, and parts of D6 and F6), and the requirements map of the
  verification notes marks some requirements as not tested (idle logic
  kept from toggling, counters stopping at 0xFFFF, `i_test_mode`).
