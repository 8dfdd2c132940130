# Matterhorn-TIADC

Matterhorn-TIADC is the background calibration block of an 8-way, 12-bit
time-interleaved RF ADC. It corrects per-channel offset, gain and timing skew
on 16 samples per 320 MHz clock, and it estimates the skew with the
reduced-correlator method of the reference paper (A computationally
efficient, correlation-based background estimator of timing mismatches in
time-interleaved ADCs, Przegląd Elektrotechniczny, 2023). A hybrid loop hands
the bulk of each channel's skew to its analog trim DAC and keeps the fine
residual digital. The RTL is SystemVerilog for ASAP7.

This is release 1.0 of the block, and its ID register reads 0x4D54_4810. It
is not ready for tape-out, because of the faults and the sign-off runs
listed first under Known issues.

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

- Ingress with lane delays, rotation, overrange tags and the block timer.
- Level stage (x − offset)·gain with dithered rounding, a 15- to 31-tap CSD
  differentiator, an optional x'' stage and the skew stage
  x − Δt·x' − ½Δt²·x'', all at one fixed latency, bypass included.
- M − 1 differenced correlators and R'ss, and a time-shared shift-add solver
  with a 64-entry reciprocal table.
- Offset and gain loops against channel 1 with shift steps.
- Guard freezes on quiet input, low R'ss, frame imbalance, clipping and
  critical-frequency tones, with step and drift limits and exact rollback.
- Runaway stop on each channel's whole correction (RUN_LIM) or on a loss of
  output quality (QUAL_LIM), with a doubling back-off.
- Trim handoff with bracketed acquire jumps, one-LSB track moves and end-stop
  flags, and Δt stepped on the frame where the analog change lands.
- Power sequencing through off, bypass, acquire, track (one estimation block
  in 2^n) and hold, with gated estimator and guard clocks.
- APB4 registers with shadow sets committed at block boundaries, factory
  load, status and interrupts, and the C header `sw/mth_regs.h`.

The design is described in `doc/`: the specification, the interface
specification, the microarchitecture, the design review, the verification
notes, the formal proofs and the mutation tests.

## Test command

```
make lint elab test formal coverage mutants MUTANT_UNITS=ci
```

`.ci/run` installs what it needs and runs these targets. The proofs run
beside the other stages, and a failing stage or proof fails the run.

`make gls`, `make sweep`, `make sweep-summary`, `make power`,
`make power-summary`, `make format-check`, `make synth MTH_BUILD=<build>` and
`make pnr MTH_UNIT=<unit>` run outside CI. `make sweep` runs `MTH_JOBS` points
at a time, `MTH_SETS="s00 s01"` limits it to some skew sets, and a set whose
table in `dv/sweep` is current is skipped unless `MTH_RERUN=1`.

## Measured results

The release RTL is rtl/ tree bf0295e. The block is past 40,000 cells, so it
is laid out at M = 4 one unit at a time from one config and SDC, with the
skew stage and both differentiators as one lane each. A figure from an
earlier tree names its tree. Tree 3d7b1a0 differs from bf0295e in the DTSAT
cause, the guard's DTSAT status field with its assertions and two cover
points, and two quality-limit assertions of mth_guard_stop that are limited
to estimation blocks. Every other figure is in the section "Release
figures" of the verification notes.

| Quantity | Target | Measured | Command |
|---|---|---|---|
| Latency, default build (M = 8, 23 taps) | at most 24 cycles | 20 cycles, 16 samples every cycle | `make test` (bypass_default) |
| Latency, M = 4 build (31 taps) | at most 24 cycles | 22 cycles, lane delays limited to 2 | `make test` (bypass_m4, regs_dly_m4) |
| Five-tone SFDR in bypass, M = 4 | 26.4 dB within 1 dB | 26.43 dB | `make test` (sfdr_fivetone_m4) |
| Five-tone SFDR from reset, M = 4, 31 taps | 85 dB within 512 blocks | 89.03 dB at block 510 | `make test` (est_five_tone_m4) |
| Single-tone sweep, CI subset (112 points on four skew sets) | within 3 dB of zero skew, never below bypass | 112 of 112 within (71.50 to 73.98 dB), 249/512 included, every point at least 11.44 dB above bypass | `make test` (sweep_ci_*) |
| Single-tone sweep, full grid (252 frequencies, 20 sets) | the same, misses listed | 8 of 20 sets (s00 to s07) on tree 3d7b1a0, none on bf0295e: 1,875 of 1,880 judged points within, none below bypass; misses at 252/512 on s01 and s03 and 251 and 252/512 on s07 (near fs/2, s07 held at its bypass SNDR by the stop) and 56/512 on s02 (a late acquire jump); s08 to s19 not run | `make sweep`, `make sweep-summary` |
| Power in track at duty 1/16 | estimator, solver, guard and trim at most 10 % | not measured, because mth_guard_det has no layout. The 13 other layout units sum to 27.223 mW, and the estimator, solver, mth_guard and trim take 1.213 mW of it (4.45 %). With 0.220 mW for mth_guard_det from its last replay, on tree 3d7b1a0 and the layout of the earlier constraints, the share would be 5.2 % | `make power`, `make power-summary` |
| 320 MHz at WC and BC after layout, M = 4 | every net routed, no DRC, no negative slack | met by 13 of the 14 layout units, worst WC setup +22.1 ps (mth_regs), worst BC hold +5.6 ps (mth_correct_level), no unclocked register or unconstrained endpoint; mth_guard_det does not route (see Known issues) | `make pnr MTH_UNIT=<unit>` (`syn/results/pnr_<unit>.txt`) |
| CI time | about 30 minutes | passed in 17 min 4 s on commit c25e2fa in a fresh clone with an empty HOME on 8 cores, beside one power replay (314 passed, 0 failed, 7 known failures; 8 proofs; 71 mutant rows, 66 killed and 5 proved) | `bash .ci/run` |
| Cells, M = 4 build | none stated | 375,815, with +419.0 ps WC setup slack before placement; the netlist passes `make gls` | `make synth MTH_BUILD=m4`, `make gls` |
| Cells, default build | none stated | 610,797, with +422.1 ps WC setup slack before placement | `make synth` |

## Known issues

A test that misses a figure stays in every suite and is listed with that
figure in `dv/tests/known_failures.txt`. The cases of the ci suite run in
`make test`, and the others with `python3 dv/run_tests.py --suite full NAME`.
The verification notes (Release figures) give the detail and the
double-model commands.

These keep release 1.0 from tape-out:

- In track a tone near an odd multiple of fs/(4M) pulls the gain and skew loops, 11.42 dB against a bypass of 37.75 dB a few fs/L beside fs/16 after a normal acquire (guard_track_band_fs16_m4, design review M1). HOLD is the workaround, and a window that alternates the groups each cycle was tried and moves the loss to other offsets.
- Gains raised that way saturate a strong tone, and the clipped reason then freezes every loop with them, 21.11 dB against 37.75 dB (guard_track_band_clip_m4, design review M2).
- The offset loop learns a tone's leakage into the channel means, in track for any tone off the coherent grid and in acquire near k·fs/M: 57.66 dB against a bypass of 73.13 dB at 6657/32768 fs on the default build (est_track_plain_default, design review M4).
- M1's pattern reaches mid-band for tones off the grid of fs/(8L), 65.03 dB against 73.13 dB at 3073/32768 fs on M = 4 (est_track_plain_m4, design review M5).
- mth_guard_det does not route with the present constraints, a miss after two attempts: after 10,312 and 11,279 hold buffers at its ports, global routing ends with 24 overflows at 45 % utilization and 32 at 35 %, all of the 35 % run within 11 µm of the left edge of the die, where its input nets enter. It has no layout and no power replay, so the power share has no figure.
- There is no layout or timing run of the assembled block. The unit constraints hold only if the top-level clock tree balances the branches behind the three clock gates against i_clk within the 50 ps uncertainty (an unbuffered gate would add 35 to 65 ps at the fast corner), and no script checks setup across the paths that pass through several units combinationally (ingress to guard to pwrseq and back to ingress).
- The full sweep grid is 8 of 20 sets, all on tree 3d7b1a0 (s08 to s19 not run), and every k/512 tone of the grid lies on a zero of the M1 pattern, so the grid does not see M1.

These are stated limitations:

- Above the differentiator band a wrong-signed loop leaves the first track window after acquire below bypass, 12.91 dB against 23.12 dB (guard_quality_before_event_s07, guard_stop_before_event_s07).
- A retry on an unchanged wrong-signed input takes its try windows down to 21.63 dB, 1.49 dB below bypass, on tree 3d7b1a0, before the quality check ends it (guard_quality_retry_s07).
- The quality check is blind or raises needless events on the inputs that the specification names under Runaway stop, and a waiting stop is kept by a glide into the band or a jump to the mirror (guard_stop_glide_band_s07, guard_stop_mirror_s09).
- With DRIFT_LIM below the relative skew, a stop that ends in track is rolled back and held at every window, 31.07 dB against a bypass of 31.42 dB until software raises DRIFT_LIM or requests acquire (guard_stop_drift_lim_s07).
- At the reset DET_THR of 1024 a critical-frequency tone with less than 1/64 of the power is not frozen, 51.49 dB against a limit of 70.13 dB (guard_det_weak_fs8_m4).
- Near fs/2 large skew differences exceed the estimator's capture range, 62.07 and 24.91 dB against 70.33 dB (trim_runaway_k252_s01, trim_runaway_k252_s03), 26.48 dB (plan_reverse_move_k252_s03) and 23.11 dB against a bypass of 23.12 dB on tree 3d7b1a0 (trim_track_noise_k252_s07).
- The 23-tap M = 4 build reaches 81.84 dB on the five-tone set, below 85 dB, on tree ddb5746 (est_five_tone_m4_t23). The target build has 31 taps.
- The M = 4 build is 375,815 cells, far above the architecture's estimate of 70,000 to 90,000.
- With 15 or 17 taps and trim moves off, a right-signed loop at 252/512 can pass RUN_LIM (126.2 against 120 trim LSBs in the double model) and is stopped at bypass quality.
- Above the band the settled Δt is τ/g, so a DRIFT_LIM below 65536·(1/g − 1) rolls back track moves and a channel can make one needless move after acquire.
- Persistent clipping freezes every loop, so acquire times out in its offset phase (seq_clip_acquire_m4), and a skew loop that never adapted stays at zero (est_clip_zero_skew).
- The second-order term is subtracted where the requirements write a plus, which is right for derivatives at the nominal instant (specification, Skew stage).
- At μ = 2^−15 a five-tone step rounds to zero below about 128 Δt LSBs: from a set 120 Δt LSBs off, the five-tone SFDR stays at 74.94 dB on tree 3d7b1a0 (est_five_tone_mu15_m4, design review C9).
- The CI sweep plant has no dither, so its coherent quantization biases the estimate at low frequency and near fs/2.
- The 50 ps clock uncertainty also applies to hold, and with the minimum input delay of 45 ps (20 ps behind a clock gate) every port that feeds a register takes hold buffers: 4,346 in mth_ingress, 6,847 in mth_regs, 11,279 in mth_guard_det. mth_regs and the three largest units are placed at 30 % and 35 % utilization to route them, and the buffers on the feed-through paths of mth_pwrseq, mth_guard and mth_regs leave their WC setup slack at +172.1, +68.8 and +22.1 ps.
- The minimum input delay applies unchanged at the slow corner, where it is conservative, and the clock gate's delay is not in the setup timing of any unit.
- `make gls` runs reset from X, bypass and APB reads at zero delay only, and the proofs run at M = 4 without the clock gates and the proposal arithmetic.
- A strong tone that does not complete whole cycles in the window keeps acquire in its offset phase until it times out (seq_offset_noncoherent_m4, design review M3).
- The clock gates are checked against the duty rule (seq_duty_gates_m4), and the operand isolation at the inputs of the gated units is not checked.
- The testbench fails a run with "applied_dt: frame outside the model's history" when a reset starts while the handoff check of a trim move is still pending, so cases that reset after a move wait for the check first (regs_dtsat_trim_m4, regs_dtsat_jump_m4).
- Some code repeats itself in mth_guard_stop, the formal wrappers, the models' commit records, the guard bench's track entry and two table readers, and none of it was merged.
