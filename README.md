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
It is not ready for tape-out. The items listed first under Known issues
block it: the power share and the full sweep grid are not measured, not
every unit is laid out on this RTL, and above the differentiator band the
runaway stop still lets a wrong-signed skew loop take the output below its
bypass quality for a few estimation intervals (the window after acquire,
and each retry) before its quality check acts.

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
  and a hold after a drift event. A runaway stop with two tests. The
  quality check sums (y(m−1) + y(m))² over adjacent output samples, which
  near fs/2 holds the interleaving mismatch, compares log2 of that sum over
  channel 1's power with the best figure the run has seen, and at a loss of
  QUAL_LIM twice in a row (or twice that once) writes back the set of the
  best figure. The limit test checks every channel's whole correction (trim
  code and Δt) relative to channel 1 against RUN_LIM and writes zero
  relative correction. Either event stops the skew loop for a back-off
  length that doubles on repeated events. A stop after a quality event ends
  at its counter, and after a limit event it also waits until the input
  changes, which a signature of the input (log2 of \|R'ss\| over channel 1's
  power, from a 64-entry table) shows by moving past STOP_SIG in four
  commits in a row. The loop then adapts again by itself. Persistent
  clipping freezes the skew loop. The detectors are on from reset
  (DET_THR 1024).
- Trim handoff: acquire jumps of the whole integer part of Δt after every
  channel has waited for the loop to settle, bounded by the bracket that
  holds the skew once a jump has passed it, so the loop cannot run away above
  the differentiator band; one-LSB track moves after a programmed count, a
  reverse-move hold-off and a latch against toggling, end stops with flags,
  and the digital Δt dropping by 1024·s on exactly the frame where the
  analog change lands. The trim latency is never below the path through
  ingress, 2·(2 + max DLY) frames, whatever CONFIG.TLAT holds.
- Power sequencing: off, bypass, acquire (offset, gain, then skew phase, with
  automatic track entry once all three loops have settled, and a timeout
  flag and interrupt for a phase that does not settle), track with one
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

`.ci/run` installs what it needs and runs these targets. The proofs
(`make formal`) start first and run beside the rest: lint and elaboration
of the five builds in parallel, the ci suite (`make test`, longest tests
first by the CPU times in `dv/tests/durations.txt`), `make coverage`, which
merges the coverage data that `make test` wrote, and the mutants of every
unit listed in `dv/mutants/ci_units.txt`. Each stage prints its wall and
CPU time, and a failing stage or proof fails the run.
`make gls`, `make sweep`, `make power`, `make power-summary`,
`make synth MTH_BUILD=<build>` and `make pnr MTH_UNIT=<unit>` run outside
CI. `make sweep` runs `MTH_JOBS`
points at a time (every core by default), and `MTH_SETS="s00 s01"` limits a
run to some skew sets, so the grid can be run over several sessions. Each
finished set is written to `dv/sweep/set_<set>.txt` with the RTL revision it
ran on, a set whose table is current is skipped (`MTH_RERUN=1` runs it
again), and `make sweep-summary` reports over the tables.

## Measured results

Each figure names the command that measured it, and every figure was
measured on the RTL of release 1.0. A quantity that has not been measured on
it says so. The synthesis, gate-level, layout and power figures ran on
rtl/ tree ddb5746, which differs from the release RTL only in
mth_guard_stop.sv, where the stop's release condition moved into the block
that updates the reference to remove a combinational loop that the
elaboration check found. Yosys EQY proved the two versions of that module
equivalent, with every register matched and every partition proved by
SAT. Synthesis and layout figures are for the slow (WC) and fast (BC) ASAP7
corners at 320 MHz. The double-model rows run the algorithm's model, not
the RTL.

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
| The same with 0.5 LSB of noise, set s07 | not more than 0.5 dB below bypass | the loop reads the wrong sign and the runaway stop holds the output at 23.11 dB, 0.01 dB below bypass | `python3 dv/run_tests.py --suite full trim_track_noise_k252_s07` |
| The same set from acquire into track, the first 15 track windows | not more than 0.5 dB below bypass | missed for the first window only: 12.91 dB against a bypass of 23.12 dB, measured with the set that acquire left before the quality event at that commit (see Known issues); the 14 windows after it 23.11 to 23.12 dB. Before the quality check the output stayed at 11.68 to 12.91 dB until RUN_LIM acted 14 windows later | `make test` (guard_quality_before_event_s07, guard_stop_before_event_s07) |
| Tries on the same wrong-signed input, set s07, STOP_HOLD 4 | stop windows within 0.5 dB of bypass, try windows within the about 1.6 dB that the specification admits | stop windows 23.11 to 23.12 dB; try windows down to 21.63 dB (1.49 dB below bypass), each try ended by a quality event with the back-off doubled | `python3 dv/run_tests.py --suite full guard_quality_retry_s07` |
| A loop that reads the right sign above the band, with acquire jumps, 249/512, set s01, 0.5 LSB of noise | no quality event, within 3 dB of zero skew | no event, 67.00 dB | `make test` (guard_quality_right_sign_k249_s01) |
| Input changes in track: s07 calibrated at 97/512, then 252/512, then 97/512 again | every window at least bypass less 0.5 dB, calibration kept | at least 22.08 dB above bypass in every window; the move back raises a quality event that writes the best set, 53.46 dB against a bypass of 31.4 dB until the loop adapts again | `make test` (guard_quality_input_change_s07) |
| A level drop of 7 dB with a skew step at 251/512 | no quality event, the loop goes on | no event, the loop state within 10 % of τ/g 24 commits later | `make test` (guard_quality_level_m4) |
| Code walk in track, 251/512, 0.5 LSB of noise, set s11, 120 track blocks | not more than 0.5 dB below bypass | 24.21 dB against a bypass of 23.80 dB (the earlier stop let the codes walk to 38 and 54 and end 11.4 dB below bypass in the double model) | `python3 dv/run_tests.py --suite full trim_track_noise_k251_s11` |
| Recovery without software: s07 at 252/512 stops in track, then the tone moves to 97/512 | within 3 dB of zero skew, no register write | 67.14 dB against a limit of 64.10 dB | `python3 dv/run_tests.py --suite full guard_stop_release_s07` |
| A waiting stop after a limit event on inputs that do not end it: a tone that glides into the band (QUAL_LIM 0), the mirror 4/512 | the output at its bypass quality | 24.14 dB against a bypass of 24.14 dB after a glide from 252/512 to 224/512, 57.80 dB against 57.80 dB at 4/512; a quarter of a bin off the mirror ends the stop | `make test` (guard_stop_glide_band_s07, guard_stop_mirror_s09, guard_stop_mirror_quarter_bin_s09) |
| Double model with the limit test alone (QUAL_LIM 0), 20 sets at 249 to 252/512, with and without 0.5 LSB of noise, acquire then 120 track blocks | none more than 0.5 dB below bypass | none (worst s12 at 252/512, 0.30 dB below); no end stop and no saturation | `python3 dv/scripts/double_model.py --grid --k 249 250 251 252 --sets s00 … s19 --preset reverse --track-blocks 120 --qual-lim 0 --noise 0` (and `--noise 0.5`) |
| Right-signed loops against the reset RUN_LIM (double model, 20 sets, 249 to 252/512, reset values) | no event on any shipped build | none with trim moves on (largest \|w\| 68.0, 76.0 and 105.0 trim LSBs against 88, 104 and 120 for 31, 23 and 15 taps); with trim moves off none on 31 and 23 taps (81.4 and 93.5), one set on 15 taps (126.2 against 120) | `python3 dv/scripts/double_model.py --grid --preset reset --run-rule off --qual-lim 0 [--trim-off] --taps 31` (23, 15) |
| Acquire then track at 249 and 252/512 | within 3 dB, no code moved back | 7 of 8 within (72.60 to 74.88 dB), 252/512 s03 25.05 dB | `make test` (plan_reverse_move_*) |
| Single-tone sweep, full grid (252 frequencies, 20 sets) | within 3 dB of zero skew, never below bypass | not measured on the release RTL. The tables of sets s00 to s03 in `dv/sweep` were made on the RTL before the stop release, and sets s04 to s19 have not been run | `make sweep`, `make sweep-summary` |
| Tone at a critical frequency from reset (fs/8 on M = 4, fs/16 on M = 8) | guard holds the last-good set | held, 46.09 and 72.23 dB, equal to bypass | `python3 dv/run_tests.py --suite full guard_fs8_acquire_reset_m4 guard_fs16_reset_default` |
| A weak tone at fs/8 (1/200 of the power) beside a tone at 97/512, from reset | within 3 dB of zero skew | missed: 51.49 dB against a limit of 70.13 dB (15.63 dB above bypass), see Known issues | `make test` (guard_det_weak_fs8_m4) |
| Gain settle at coherent tones 96, 112 and 224/512, reset thresholds | skew phase reached, within 3 dB | all three (94.34, 77.65 and 93.44 dB) | `make test` (plan_gain_settle_*) |
| Trim handoff, total applied skew | change within the DAC nonlinearity | within the bound at every handoff of every test that moves a code | `make test` (handoff check) |
| Cells, M = 4 target build, on the RTL before the quality check | none stated | 359,298 (mth_correct 81,577, x' 67,350, x'' 60,600, mth_guard_det 39,159, mth_gainoff 28,180, mth_xcorr 23,093, mth_guard 19,830, mth_regs 14,090, mth_pwrseq 8,528, mth_solve 7,749, mth_ingress 5,900, mth_trim 3,233) | `make synth MTH_BUILD=m4` (table `syn/results/synth_m4.txt`) |
| Worst setup slack before placement, M = 4, on the RTL before the quality check | ≥ 0 | +438.5 ps at WC, no failing endpoint | `make synth MTH_BUILD=m4` |
| Cells and setup slack before placement, default build, on the RTL before the quality check | ≥ 0 | 571,313 cells, +371.1 ps at WC, no failing endpoint | `make synth` (table `syn/results/synth_default.txt`) |
| Gate level, M = 4 netlist from X, on the RTL before the quality check | control outputs known after reset, one test | pass: reset from X, 47 valid bypass output cycles at LAT 22, ID, BUILD and CTRL reads | `make gls` |
| Layout, M = 4, one unit at a time | routed, no DRC, no negative slack | met by every unit laid out on the release RTL (rows below, tables `syn/results/pnr_<unit>.txt`, each keyed on the unit as synthesis elaborates it). The block is past 40,000 cells, so it is laid out unit by unit, and the skew stage and both differentiators as one lane each (eight lanes of each in the block). Not laid out on this RTL: mth_guard (see Known issues) | `make pnr MTH_UNIT=<unit>` |
| mth_correct_level (30,468 cells) | | 0 unrouted, 0 DRC; setup +669.2 ps WC, +1290.9 ps BC; hold +66.2 ps WC, +7.8 ps BC | `make pnr MTH_UNIT=mth_correct_level` |
| mth_correct_coef (3,694 cells) | | 0 unrouted, 0 DRC; setup +1411.0 ps WC, +1624.2 ps BC; hold +76.4 ps WC, +10.0 ps BC | `make pnr MTH_UNIT=mth_correct_coef` |
| mth_correct_skew_lane (5,502 cells) | | 0 unrouted, 0 DRC; setup +1250.0 ps WC, +1567.3 ps BC; hold +72.7 ps WC, +10.0 ps BC | `make pnr MTH_UNIT=mth_correct_skew_lane` |
| mth_deriv_lane (8,300 cells) | | 0 unrouted, 0 DRC; setup +523.2 ps WC, +1230.1 ps BC; hold +78.7 ps WC, +11.7 ps BC | `make pnr MTH_UNIT=mth_deriv_lane` |
| mth_deriv_lane_x2 (7,933 cells) | | 0 unrouted, 0 DRC; setup +499.5 ps WC, +1224.4 ps BC; hold +92.6 ps WC, +18.1 ps BC | `make pnr MTH_UNIT=mth_deriv_lane_x2` |
| mth_solve (7,948 cells) | | 0 unrouted, 0 DRC; setup +551.6 ps WC, +1269.8 ps BC; hold +68.5 ps WC, +7.1 ps BC | `make pnr MTH_UNIT=mth_solve` |
| mth_guard_det (39,291 cells) | | 0 unrouted, 0 DRC; setup +1189.1 ps WC, +1563.0 ps BC; hold +65.1 ps WC, +5.2 ps BC; 40 minutes alone | `make pnr MTH_UNIT=mth_guard_det` |
| mth_regs with its configuration and status parts (14,229 cells) | | 0 unrouted, 0 DRC; setup +50.3 ps WC (+106.1 ps before QUAL_CFG), +481.6 ps BC; hold +70.9 ps WC, +9.2 ps BC | `make pnr MTH_UNIT=mth_regs` |
| mth_xcorr with the pair sum U (39,757 cells, 23,093 before U in the last synthesis of the block) | | 0 unrouted, 0 DRC; setup +1055.3 ps WC, +1481.1 ps BC; hold +69.2 ps WC, +8.2 ps BC | `make pnr MTH_UNIT=mth_xcorr` |
| mth_gainoff (28,389 cells) | | 0 unrouted, 0 DRC; setup +1322.4 ps WC, +1586.1 ps BC; hold +69.8 ps WC, +7.8 ps BC | `make pnr MTH_UNIT=mth_gainoff` |
| mth_trim (3,483 cells) | | 0 unrouted, 0 DRC; setup +1248.6 ps WC, +1566.5 ps BC; hold +64.8 ps WC, +7.8 ps BC | `make pnr MTH_UNIT=mth_trim` |
| mth_ingress (7,840 cells) | | 0 unrouted, 0 DRC; setup +1147.3 ps WC, +1536.8 ps BC; hold +70.2 ps WC, +5.4 ps BC | `make pnr MTH_UNIT=mth_ingress` |
| mth_pwrseq with its settle windows (8,465 cells) | | 0 unrouted, 0 DRC; setup +237.7 ps WC, +588.0 ps BC; hold +71.3 ps WC, +9.3 ps BC | `make pnr MTH_UNIT=mth_pwrseq` |
| Formal, M = 4 | proofs complete | 8 proofs unbounded (timer, handoff with trim moves, bank, commit, exact rollback, frozen blocks and the runaway stop's write and counter, duty cycle, block-end order for every L with off blocks, track order) and the 2,000,000-cycle twin simulation clean; the order proof took 684 s of its 1,800 s limit beside the other CI stages | `make formal` |
| Coverage of the RTL by the ci cases | 90 % of lines and branches | 97.4 % of lines, 98.3 % of branches, 46 of 46 cover points | `make coverage` |
| Mutants | every one killed, at most two waived | 71 rows: 66 killed, 5 proved equivalent (m37, m39 and m63 with eqy, m44 and m78 with mcy, each from any power-up state), none waived, 505 s | `make mutants MUTANT_UNITS=ci` |
| CI (`.ci/run`) | about 30 minutes | passed in one piece in 28 min 27 s in a fresh clone with an empty HOME, on an 8-core machine that was also running the layout of one unit: lint and elab 59 s, test 1,130 s (295 passed, 0 failed, 6 known failures), coverage 6 s, mutants 505 s, with the proofs (684 s) beside them from the start and the rest package installs. The commit it ran on (5f8f8f7) differs from the final one in README.md, doc/, two layout tables in syn/results and one comment of syn/pnr_table.py only | `bash .ci/run` |
| Power in track at duty 1/16 | estimator, solver, guard and trim at most 10 % | not measured: 3 of the 14 layout units are replayed (mth_guard 0.148 mW, mth_pwrseq 0.078 mW, mth_regs 1.043 mW, tables in `dv/power/results`), see Known issues | `make power`, `make power-summary` |

## Known issues

Each item is a missed target, a failing test, a weakness or a check that is
not met. The tests that miss a figure run in every suite and are listed with
that figure in `dv/tests/known_failures.txt`, which excuses them for that
check only. The first seven items keep release 1.0 from tape-out.

- The power share is not measured. `make power` replays a unit only from a
  layout whose recorded key equals the key of the unit as synthesis
  elaborates it now, and its tables are keyed on the rtl/ tree and the
  five-tone case. On the release RTL 13 of the 14 layout units are laid
  out (rows under Measured results), and no unit is replayed yet, so
  `make power` and `make power-summary` fail and name every unit.
- mth_guard, which the quality check changed most, is not laid out on the
  release RTL. Its layout on the RTL before it routed clean at +273.5 ps WC
  setup in about 42 minutes alone. mth_regs routed at +50.3 ps WC setup,
  down from +106.1 ps before QUAL_CFG, which leaves little margin. The pair
  sum U of the quality check grew mth_xcorr from 23,093 cells (synthesis
  before U) to 39,757 cells in its layout.
- The full sweep grid is not measured on the release RTL. The tables of
  sets s00 to s03 in `dv/sweep` were made on an earlier RTL, so `make sweep`
  runs them again, and sets s04 to s19 have not been run. A set takes about
  15 minutes on five cores. On that earlier RTL 937 of 940 judged points of
  s00 to s03 were within 3 dB and none was below bypass.
- Above the differentiator band the acquire skew phase is not held to the
  bypass quality. Acquire jumps overshoot at g < 1 whichever sign the loop
  reads, so the quality check makes no check after the first jump of a
  skew phase, and a wrong-signed loop is caught at the first track commit.
  The track window measured before that commit is below bypass: in
  guard_stop_before_event_s07 and guard_quality_before_event_s07 (252/512,
  set s07, 0.5 LSB of noise) it reads 12.91 dB against a bypass of
  23.12 dB, listed for that window, and the 14 windows after the event read
  23.11 to 23.12 dB (before the quality check they stayed at 11.68 to
  12.91 dB until RUN_LIM acted 14 windows later).
- A retry on an unchanged input that the loop reads with the wrong sign
  walks the same path again, and the quality check ends it after about ten
  adapting commits, because V rises by about 2 units a commit against a
  limit of 8 that must be passed twice. In guard_quality_retry_s07 (full
  suite) the try windows reach 1.49 dB below bypass, and in the double
  model a try leaves about six track windows more than 0.5 dB below bypass
  (s07 at 252/512, worst 1.34 dB below). The back-off doubles at every such
  event up to STOP_HOLD·2^STOP_CAP = 1024 estimation blocks between tries.
  In the double model a loop can also end acquire on a set whose figure is
  the best seen but whose SNDR is 0.44 dB below bypass (251/512, set s11,
  0.5 LSB of noise), and the quality snapshot then keeps it.
- The quality check is blind or raises needless events on some inputs, as
  the specification states: below fs/4 it catches little; input whose
  level moves by more than 3 dB at least every fourth quality block leaves
  it blind; on M = 4 a set with the bypass figure can be up to 3 dB worse,
  and on M = 8 and 16 a slow skew pattern is seen weakly (design review K8
  and L8); a tone that changes frequency, a moving common DC and, in track,
  a tone within about 0.2·fs/L of (2j+1)·fs/(4M) raise events that pause
  the loop at its best set; at L = 1024 on noise-like input the reset
  QUAL_LIM of 8 raises a false event about once in 260 checked commits.
  Where it is blind the limit test acts as before, and a stop after a limit
  event with STOP_SIG set waits for a change of the input: a tone that
  glides into the band by less than STOP_SIG per commit, or jumps to the
  mirror of its frequency, keeps that wait until software requests acquire
  (guard_stop_glide_band_s07, with QUAL_LIM 0, and guard_stop_mirror_s09).
- `make synth` (both builds) and `make gls` were not run on the release
  RTL. Their figures under Measured results are from the RTL before the
  quality check, which adds the pair sum U to mth_xcorr and the quality
  state and snapshot to mth_guard.
- Near fs/2 the estimator itself fails for large skew differences. At
  252/512 with the sweep's skews, trim_runaway_k252_s01 ends at 62.07 dB
  (limit 70.33 dB), and set s03, whose channels 2 and 3 differ by
  21.3 trim LSBs against a capture range of about 16 trim LSBs, ends at
  24.91 dB in trim_runaway_k252_s03 (0.04 dB below its bypass SNDR, inside
  the 0.5 dB margin) and 26.48 dB in plan_reverse_move_k252_s03, where the
  quality check returns to the set of its best figure (1.53 dB above
  bypass). No code reaches an end stop and no state saturates in these
  cases. Two acquire rules were tried: the halving rule passed s01 and left
  s03 0.76 dB above bypass, and the bracket rule that replaced it fixes a
  stall found by the design review but loses s01. The specification's notes
  under Loop gain above the differentiator band give the mechanism.
- trim_track_noise_k252_s07 ends at 23.11 dB against a bypass of 23.12 dB,
  listed for its 3 dB limit: its loop reads the wrong sign above the band,
  and the stop then holds the set it goes back to.
- DET_THR resets to 1024, so from reset a tone at a critical frequency is
  frozen only when it holds more than 1/64 of the power, and a weaker one
  pulls the skew loop by about ρ·T. In guard_det_weak_fs8_m4 a tone at fs/8
  with 1/200 of the power of a tone at 97/512 leaves residual relative
  skews of up to 2.1 trim LSBs and an SNDR of 51.49 dB against a limit of
  70.13 dB (15.63 dB above bypass). Software must lower DET_THR to guard
  such tones. In track each window half holds one group, so a tone at any
  critical frequency reads as quiet there and freezes every loop.
- With DRIFT_LIM set, a stop after a limit event that ends in track
  restarts the loop from zero relative correction, so the static skew
  moves by up to the relative skew, and a DRIFT_LIM below that rolls the
  loop back and holds it at every window. In guard_stop_drift_lim_s07
  (DRIFT_LIM 4 trim LSBs, QUAL_LIM 0) the rollback repeats every 14 blocks
  and the output in the hold is 31.07 dB against a bypass of 31.42 dB,
  because the rollback restores the event's gains. Only software that
  raises DRIFT_LIM or requests acquire ends it. DRIFT_LIM is off at reset.
- With 15 or 17 taps and trim moves off, a loop that reads the right sign
  can need nearly the whole state range at 252/512 (126.2 trim LSBs on
  set s12 in the double model against a RUN_LIM of 120), so the stop acts on
  it and leaves the output at its bypass quality. The reset RUN_LIM assumes
  relative skews of at most 0.04 T above the band, and software that owns
  the codes with trim moves off must keep them within the range the
  specification gives (design review I4).
- The 23-tap M = 4 build reaches 81.84 dB on the five-tone set, below 85 dB
  (est_five_tone_m4_t23),
  as the design review predicts for 23 taps. The target build has 31 taps.
- The block is 359,298 cells at M = 4, far above the architecture's
  estimate of 70,000 to 90,000. The width review of the correction path
  found that the formats need nearly every bit.
- Above the differentiator band the settled Δt is τ/g, so the static skew
  moves by s·(1/g − 1) after a track move settles. A DRIFT_LIM below
  65536·(1/g − 1) rolls back such moves, a channel can make one needless
  track move after acquire, and at μ = 1/16 the reset STEP_LIM clamps the
  step after a move. After two reversals of a drift the digital Δt carries
  the rest, because a track code does not move back twice.
- Under persistent clipping (fewer than L − L/64 whole frames) the clipped
  reason freezes the offset, gain and skew loops in every block, so acquire
  cannot leave its offset phase while the clipping lasts. The phase times out (TOFS and the TOUT interrupt) and continues
  (seq_clip_acquire_m4). The skew loop keeps the set it had before the
  clipping, so a loop that has never adapted (est_clip_zero_skew) stays at
  zero correction.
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
  arithmetic are not proved. The block-end order proof covers off blocks
  and took 684 s of its 1,800 s limit in the CI run.
- Some code repeats itself, as the `duplicates` tool shows: the stage
  counter and ready flag of the quality and signature pipelines in
  mth_guard_stop, the block-timer invariants of the formal wrappers and the
  proof of m78, the commit-record fields of the model and of the guard's
  unit bench, and the table-reading loops of `dv/power/unit_power.py` and
  `dv/scripts/sweep.py`. None of it was merged.
- Ten findings of the design review have no covering test (C9, D12, G4, G6,
  I4, J12, K8, L4, L7 and L8), each a limit, margin or blind spot that the
  specification states, two more (K1 and K6) are covered below the top
  level only, and
  the requirements map of the verification notes marks idle logic kept from
  toggling as not tested.
