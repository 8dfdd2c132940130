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
The release check found output that ends below its bypass quality for some
tones above the differentiator band, so the first items under Known issues
remain open before tape-out.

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
  and a post-rollback hold. A runaway stop writes zero skew and stops the
  skew loop when a proposed loop state passes 96 trim LSBs with trim moves
  on. The detectors are on from reset (DET_THR 1024).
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
  registers (mth_regs_config) are separate modules.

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
run is merged into `build/sweep/results.txt`, which names the sets run.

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
| Single tones above the differentiator band from reset, 252/512 | no runaway, within 3 dB, never below bypass | no end stop and no saturation on any set; 3 of 4 sets within 3 dB (73.17 to 73.40 dB), s01 62.07 dB, s03 24.91 dB (0.04 dB below bypass) | `make test` (trim_runaway_k252_*) |
| The same with 0.5 LSB of noise, set s07 | no runaway, never below bypass | the runaway stop acts and the output ends at 23.11 dB, 0.01 dB below bypass | `python3 dv/run_tests.py --suite full trim_track_noise_k252_s07` |
| Acquire then track at 249 and 252/512 | within 3 dB, no code moved back | 7 of 8 within (72.60 to 74.88 dB), 252/512 s03 25.05 dB | `make test` (plan_reverse_move_*) |
| Single-tone sweep, full grid, set s00 (252 frequencies), on the revision before the detector reset and the runaway stop | within 3 dB of zero skew, never below bypass | 235 of 235 points within (71.30 to 95.53 dB), 17 excluded as within two bins of a critical frequency; sets s01 to s19 not run | `make sweep MTH_SETS=s00` |
| Tone at a critical frequency from reset (fs/8 on M = 4, fs/16 on M = 8) | guard holds the last-good set | held, 46.09 and 72.23 dB, equal to bypass | `python3 dv/run_tests.py --suite full guard_fs8_acquire_reset_m4 guard_fs16_reset_default` |
| Gain settle at coherent tones 96, 112 and 224/512, reset thresholds | skew phase reached, within 3 dB | all three (94.34, 77.65 and 93.44 dB) | `make test` (plan_gain_settle_*) |
| Trim handoff, total applied skew | change within the DAC nonlinearity | within the bound at every handoff of every test that moves a code | `make test` (handoff check) |
| Cells, M = 4 target build, before and after the width review of the correction path | none stated | 309,682 → 346,863 in all (mth_correct 80,201 → 81,653, x' 55,462 → 61,614, x'' 58,010 → 58,504). The width review removed a few per cent from the correction units; the 20-bit offset with its dither, the exact quiet check and the settle windows added more | `make synth MTH_BUILD=m4` |
| Worst setup slack before placement, M = 4 | ≥ 0 | +385.3 ps (APB read path) | `make synth MTH_BUILD=m4` |
| Cells and setup slack, default build, revision before the register split, the detector reset and the runaway stop | ≥ 0 | 548,778 cells (507,063 before the width review and the loop closure), +352.8 ps | `make synth` |
| Gate level, M = 4 netlist from X | control outputs known after reset, one test | pass: reset from X, 48 bypass cycles at LAT 22, ID, BUILD and CTRL reads | `make gls` |
| Layout, M = 4, one unit at a time | routed, no DRC, no negative slack | every unit below except mth_guard_det. The block is past 40,000 cells, so it is laid out unit by unit, and the skew stage and both differentiators as one lane each (eight lanes of each in the block). Each unit's RTL is that of release 1.0 | `make pnr MTH_UNIT=<unit>` |
| mth_ingress (7,353 cells) | | 0 unrouted, 0 DRC; setup +1298.8 ps WC, +1590.3 ps BC; hold +69.3 ps WC, +7.6 ps BC | `make pnr MTH_UNIT=mth_ingress` |
| mth_correct_level (30,468 cells) | | 0 unrouted, 0 DRC; setup +669.2 ps WC, +1290.9 ps BC; hold +66.2 ps WC, +7.8 ps BC | `make pnr MTH_UNIT=mth_correct_level` |
| mth_correct_coef (3,694 cells) | | 0 unrouted, 0 DRC; setup +1411.0 ps WC, +1624.2 ps BC; hold +76.4 ps WC, +10.0 ps BC | `make pnr MTH_UNIT=mth_correct_coef` |
| mth_correct_skew_lane, one skew lane (5,502 cells) | | 0 unrouted, 0 DRC; setup +1250.0 ps WC, +1567.3 ps BC; hold +72.7 ps WC, +10.0 ps BC | `make pnr MTH_UNIT=mth_correct_skew_lane` |
| mth_deriv_lane, x' lane (8,300 cells) | | 0 unrouted, 0 DRC; setup +523.2 ps WC, +1230.1 ps BC; hold +78.7 ps WC, +11.7 ps BC | `make pnr MTH_UNIT=mth_deriv_lane` |
| mth_deriv_lane, x'' lane (`mth_deriv_lane_x2`) (7,933 cells) | | 0 unrouted, 0 DRC; setup +499.5 ps WC, +1224.4 ps BC; hold +92.6 ps WC, +18.1 ps BC | `make pnr MTH_UNIT=mth_deriv_lane_x2` |
| mth_xcorr (23,316 cells) | | 0 unrouted, 0 DRC; setup +1321.6 ps WC, +1696.4 ps BC; hold +63.3 ps WC, +8.4 ps BC | `make pnr MTH_UNIT=mth_xcorr` |
| mth_solve (7,948 cells) | | 0 unrouted, 0 DRC; setup +551.6 ps WC, +1269.8 ps BC; hold +68.5 ps WC, +7.1 ps BC | `make pnr MTH_UNIT=mth_solve` |
| mth_gainoff (28,351 cells) | | 0 unrouted, 0 DRC; setup +1171.0 ps WC, +1539.8 ps BC; hold +71.0 ps WC, +8.1 ps BC | `make pnr MTH_UNIT=mth_gainoff` |
| mth_guard_det | | not laid out, see Known issues | `make pnr MTH_UNIT=mth_guard_det` |
| mth_guard with its bank (16,497 cells) | | 0 unrouted, 0 DRC; setup +272.8 ps WC, +574.0 ps BC; hold +68.7 ps WC, +8.3 ps BC | `make pnr MTH_UNIT=mth_guard` |
| mth_trim (3,408 cells) | | 0 unrouted, 0 DRC; setup +1240.6 ps WC, +1563.5 ps BC; hold +69.2 ps WC, +8.3 ps BC | `make pnr MTH_UNIT=mth_trim` |
| mth_pwrseq with its settle windows (8,080 cells) | | 0 unrouted, 0 DRC; setup +329.3 ps WC, +632.3 ps BC; hold +72.9 ps WC, +9.4 ps BC | `make pnr MTH_UNIT=mth_pwrseq` |
| mth_regs (13,185 cells) | | 0 unrouted, 0 DRC; setup +97.5 ps WC, +469.6 ps BC; hold +70.7 ps WC, +9.0 ps BC | `make pnr MTH_UNIT=mth_regs` |
| Formal, M = 4 | proofs complete | 8 proofs unbounded (timer, handoff with trim moves, bank, commit, exact rollback and frozen blocks, duty cycle, block-end order for every L with off blocks, track order) and the 2,000,000-cycle twin simulation clean | `make formal` |
| Coverage of the RTL by the ci cases | 90 % of lines and branches | 97.1 % of lines, 98.0 % of branches, 17 of 17 cover points | `make coverage` |
| Mutants | every one killed, at most two waived | 59 rows: 55 killed, 4 proved equivalent (m37, m39 and m63 with eqy from any power-up state, m44 with a SymbiYosys miter), none waived, 495 s | `make mutants MUTANT_UNITS=ci` |
| CI (`.ci/run`) | about 30 minutes | 51 min 10 s over its stages in a fresh clone with an empty HOME, on 8 cores shared with layout and power jobs: lint and elab 80 s, test 1520 s (248 passed, 0 failed, 3 known failures), formal 968 s, coverage 7 s, mutants 495 s. The first run failed when the order proof, run beside the tests, passed its 30-minute limit; the second failed at coverage on the runaway cover point, which guard_runaway_load_m4 now hits, and its coverage and mutant stages were then run in the same clone | `bash .ci/run` |
| Power in track at duty 1/16 | estimator, solver, guard and trim at most 10 % | not measured, see Known issues. Replayed units: mth_xcorr 0.202 mW, mth_gainoff 0.254, mth_solve 0.047, mth_guard 0.116, mth_trim 0.022, mth_pwrseq 0.077; mth_guard_det not routed | `make power` |

## Known issues

Each line is a missed target, a failing test, a weakness or a check that is
not met. The tests that miss a figure run in every suite and are listed with
that figure in `dv/tests/known_failures.txt`, which excuses them for that
check only. The first three lines are the release check's findings of
output that ends below its bypass quality; they keep release 1.0 from
tape-out.

- Near fs/2 the estimator itself fails for large skew differences. At
  252/512 with the sweep's skews, trim_runaway_k252_s01 ends at 62.07 dB
  (limit 70.33 dB), and set s03, whose channels 2 and 3 differ by
  21.3 trim LSBs against a capture range of about 16 trim LSBs, ends at
  24.91 dB in trim_runaway_k252_s03 (0.04 dB below its bypass SNDR) and
  25.05 dB in plan_reverse_move_k252_s03. No code reaches an end stop and
  no state saturates in these cases. Two acquire rules were tried: the
  halving rule passed s01 and left s03 0.76 dB above bypass, which is the
  best figure, and the bracket rule that replaced it fixes a stall found by
  the design review but loses s01. The specification's notes under Loop
  gain above the differentiator band give the mechanism.
- With 0.5 LSB of plant noise, set s07 at 252/512 reads the wrong sign and
  its codes jump to −64 in acquire. The runaway stop then writes zero skew
  and stops the skew loop, so trim_track_noise_k252_s07 ends at 23.11 dB
  against a bypass SNDR of 23.12 dB (listed). The stop acts when a loop
  state passes 96 trim LSBs, so a code can reach an end stop before it, and
  in the double model a slower run (sets s07 and s12 at 252/512 after 88
  acquire blocks, no noise) still ends up to 1.9 dB below bypass. A code
  that walks in track with a small Δt is not stopped: at 251/512 with
  0.5 LSB of noise, set s11 ends 11.4 dB below bypass in the double model.
- The review of the runaway stop found faults that this revision does not
  fix (design review H4 to H12). The stop holds until reset, a factory load
  or an acquire entry, so skew calibration stays off after the tone leaves
  the band until software acts (H4), and IRQ_EN resets to zero. With trim
  moves off, the reset state, the check does not run and the digital Δt can
  still saturate above the band (H5). A stopped acquire never times out
  (H6). The order of the stop and its clear at an acquire entry is not
  stated (H7). The stop can fire on a right-signed loop in 15- and 17-tap
  builds (H8). A code walk escapes it (H9). Zero skew leaves channel 1's
  code, so channels 2 to M take code 0 even when channel 1's is not (H10).
- DET_THR resets to 1024, so from reset a tone at a critical frequency is
  frozen only when it holds more than 1/64 of the power. A tone of 10⁻³
  already pulls the skew loop by about 10⁻³ T, and software must lower
  DET_THR to guard it. In track each window half holds one group, so a tone
  at any critical frequency reads as quiet there and freezes every loop.
- mth_guard_det (39,087 cells) is not laid out. Both attempts on this
  revision were stopped by the machine running out of memory in detail
  routing, which needed about 11 GB beside the other jobs. The best figure:
  placement, clock tree and global routing complete, and the first
  optimization pass of detail routing at 70 % with 4,057 violations left.
  Laying it out as its detector MAC, quiet check and decision parts would
  halve the memory. Every other unit is routed clean.
- The power share is not measured. mth_guard_det has no routed netlist,
  and the replays of mth_correct_level and of 14 of the 16 differentiator
  lanes did not finish in this session. The replayed instances give 0.719 mW
  for the estimator, solver, guard, trim and sequencer units other than
  mth_guard_det and 8.219 mW for the other 19 instances, a share of 8.0 %
  over what was replayed. The two x' lanes replayed draw about 1.05 mW each,
  so the lanes not replayed would lower the share further if they draw
  alike, and mth_guard_det would then have to draw more than about 1.8 mW
  (against 0.254 mW for mth_gainoff, 28,351 cells) to reach 10 % (not
  measured). `make power` fails while a unit is missing, so these figures
  come from runs that named subsets of the layouts in POWER_PNR_DIR.
- The full sweep grid (`make sweep`, 252 frequencies with 20 sets) was run
  for set s00 only, on the revision before the detector reset and the
  runaway stop. Sets s01 to s19 were not run, because at about 25 s per
  point each set needs about half an hour on this machine; `MTH_SETS` runs
  them set by set.
- The 23-tap M = 4 build reaches 81.84 dB on the five-tone set, below 85 dB,
  as the design review predicts for 23 taps. The target build has 31 taps.
- The block is 346,863 cells at M = 4, far above the architecture's
  estimate of 70,000 to 90,000. The width review of the correction path
  found that the formats need nearly every bit.
- The default-build synthesis (548,778 cells, +352.8 ps) is from the
  revision before the register split, the detector reset and the runaway
  stop; it was not run again.
- The CI stages take 51 minutes against a target of about 30, on a machine
  shared with layout and power jobs. The test suite uses 5,776 CPU seconds,
  and the proofs run after it, because beside it a loaded machine starved
  the order proof past its 30-minute limit. No whole `.ci/run` passed on the
  final commit in one piece: the coverage and mutant stages of the second
  run were run on their own in the same clone after the runaway case was
  added.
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
- Mutants m37, m39 and m63 are proved equivalent with eqy from any
  power-up state. m44 is still proved with a SymbiYosys miter (abc pdr),
  not with eqy or mcy, because eqy did not decide the partition that holds
  the snapshot within its limit. Its miter assumes the sequencer's track
  order, which `make formal` proves (mth_formal_entry).
- Seven findings of the design review have no covering test (C9, D12, F8,
  G4 and G6, and parts of D6 and F6), and the requirements map of the
  verification notes marks some requirements as not tested (idle logic
  kept from toggling, counters stopping at 0xFFFF, `i_test_mode`).
