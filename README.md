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
| Five-tone SFDR from reset, M = 4, 31 taps | 85 dB within 512 blocks | 86.08 dB at block 510, through the offset, gain and skew phases into track, 31 trim handoffs | `make test` (est_five_tone_m4) |
| Five-tone SFDR from reset, M = 4, 23 taps | reported | 81.65 dB at block 510 | `python3 dv/run_tests.py --suite full est_five_tone_m4_t23` |
| Single-tone sweep, CI subset (112 points) | within 3 dB of zero skew | 108 within (72.05 to 73.93 dB against 73.81 dB), 241/512 included; 249/512 misses on all four sets | `make test` (sweep_ci_*) |
| Single-tone sweep, full grid, one set | within 3 dB of zero skew | 228 of 235 points within (72.60 to 73.93 dB); misses at 96, 112 and 224/512 (skew phase not reached within 40 blocks) and 249 to 252/512 | `python3 dv/scripts/sweep.py --full --sets s04` |
| Trim handoff, total applied skew | change within the DAC nonlinearity | within the bound at every handoff of every test that moves a code | `make test` (handoff check) |
| Cells, M = 4 target build | none stated | 309,682 (correct 80,201, x' 55,462, x'' 58,010, gainoff 28,608, xcorr 23,475, guard_det 22,163, guard 13,686, regs 10,633, solve 7,709, ingress 5,581, trim 2,305, pwrseq 1,840) | `make synth MTH_BUILD=m4` |
| Worst setup slack before placement, M = 4 | ≥ 0 | +358.0 ps (APB read path) | `make synth MTH_BUILD=m4` |
| Cells, default build (M = 8, 23 taps) | none stated | 507,063 (correct 157,869, x'' 83,772, x' 71,222, gainoff 51,702, xcorr 45,573, guard_det 27,834, guard 27,563, regs 16,205, solve 10,178, ingress 7,888, trim 5,269, pwrseq 1,979) | `make synth` |
| Worst setup slack before placement, default | ≥ 0 | +367.5 ps (APB read path) | `make synth` |
| Layout of mth_correct_skew, M = 4 (49,114 cells) | routed, no DRC, no negative slack | 0 DRC, setup +1188.5 ps WC and +1555.4 ps BC, hold +66.8 ps WC and +7.3 ps BC | `make pnr MTH_UNIT=mth_correct_skew` |
| Layout of mth_gainoff, M = 4 (28,743 cells) | routed, no DRC, no negative slack | 0 DRC, setup +1350.2 ps WC and +1574.8 ps BC, hold +68.8 ps WC and +7.5 ps BC | `make pnr MTH_UNIT=mth_gainoff` |
| Layout of mth_guard with its bank, M = 4 (14,363 cells) | routed, no DRC, no negative slack | 0 DRC, setup +290.0 ps WC and +602.5 ps BC, hold +67.5 ps WC and +7.6 ps BC | `make pnr MTH_UNIT=mth_guard` |
| Layout of mth_ingress, mth_solve, M = 4, earlier revision | routed, no DRC, no negative slack | 0 DRC; setup +1185 ps and +551.6 ps WC; hold +7.6 ps and +7.1 ps BC | `make pnr MTH_UNIT=mth_ingress`, `mth_solve` |
| Gate level, M = 4 netlist from X | control outputs known after reset, one test | pass (reset, 48 bypass cycles, ID and BUILD reads), compile 46 s, simulation 149 s | `make gls` |
| Formal, M = 4 | proofs complete | 6 proofs unbounded (timer, handoff with trim moves, bank, commit, exact rollback and frozen blocks, duty cycle), 2,000,000-cycle twin simulation clean | `make formal` |
| Coverage of the RTL by the ci cases | 90 % of lines and branches | 100 % of lines (1155), 98.5 % of branches (648 of 658), 16 of 16 cover points | `make coverage` |
| Mutants | every one killed, at most two waived | 51 rows: 46 killed, 3 proved equivalent (m37, m39, m44), 2 waived (m28, m46) | `make mutants MUTANT_UNITS=ci` (every unit is listed) |
| CI (`.ci/run`) | about 30 minutes | 25 min 59 s in a fresh clone with an empty HOME on 8 cores: 203 passed, 0 failed, 8 known failures; coverage and 6 proofs pass; 51 mutants pass (46 killed, 3 proved, 2 waived) | `bash .ci/run` |
| Power in track at duty 1/16 | estimator, solver, guard and trim at most 10 % | 0.27 % of all-cell power (1.58 mW of 588 mW) and 1.45 % of flop power, first figure on the synthesized M = 4 netlist, not the routed one | `make power` |

## Known issues

Each line is a missed target, a failing test, a weakness or a check that is
not met. The tests that miss a figure run in every suite and are listed with
that figure in `dv/tests/known_failures.txt`, which excuses them for that
figure only.

- The single-tone sweep misses its 3 dB limit at 249/512 on all four CI
  sets (5.41 to 10.93 dB against 70.81 dB) and, in plan_reverse_move, at
  252/512 (5.87 to 11.59 dB). Both tones lie above the 0.46 fs band of the
  differentiator, and the skew loop runs away in acquire. Two settings were
  tried (μ = 1/16 in the sweep, 1/32 in the reverse-move cases, after 1/8
  was unstable at 241/512). At 249/512 acquire followed by track recovers to
  72.65 to 73.64 dB (plan_reverse_move_k249), which is the best figure; at
  252/512 nothing tried recovered. These are listed as missed. In the same
  cases the calibrated SNDR is also below the bypass SNDR of the run, which
  every sweep and reverse-move case now checks, and they are listed for that
  check too.
- The full sweep grid (`make sweep`, 252 frequencies with 20 sets) was not
  run, because at about 20 s per point it needs several hours on this
  machine. One set over the full frequency grid was run instead (see the
  results table).
- In the full frequency grid on set s04, 96, 112 and 224/512 (multiples of
  fs/32) miss because acquire never reaches its skew phase within the case's
  40 blocks. At these tones the gain loop steps by up to ±35 gain LSBs per
  block (a limit cycle of the undithered, coherent stimulus), which stays
  above the default gain settle threshold of 256 after scaling by 2^k_gain,
  so the gain phase never settles. Raising SETTLE_THR.GAIN avoids it; the
  default was not changed. 249 to 252/512 miss for the band reason above.
- The five-tone target is met with 0.3 LSB of plant noise as a dither and a
  record of 65536 samples. Without noise, 12-bit quantization of this tone set
  alone limits SFDR to 81.5 dB at zero skew. The limiting spur of the run is
  at fs/4 from the 1-LSB offset resolution (−86.1 dBc); by calculation the
  worst case of that spur is about −78 dBc, so the margin is small.
- The 23-tap M = 4 build reaches 81.65 dB on the five-tone set, below 85 dB,
  as the design review predicts for 23 taps. The target build has 31 taps.
- The power target asks for the routed netlist, which was not laid out as a
  whole. The first figure comes from the synthesized M = 4 netlist: the
  estimator, solver, guard and trim logic draw 0.27 % of block power with
  activity copied from an RTL simulation onto flops, inputs and named nets
  (99.5 % of flops annotated), and OpenSTA estimates every combinational pin.
  That estimate inflates the differentiators (about 565 of 588 mW), so the
  all-cell share is not a safe figure; on flops alone the share is 1.45 %. A
  gate-level activity run and the routed netlist are still needed.
- The M = 4 build is 309,682 cells against the architecture's estimate of
  70,000 to 90,000. mth_correct (80,201) and each differentiator (55,462 and
  58,010) are past the 40,000-cell limit of one layout. `make pnr` lays out
  units and sub-units one at a time. mth_correct_skew (49,114 cells) routed
  clean; mth_correct_level, mth_correct_coef, the differentiator lanes,
  mth_xcorr, mth_guard_det, mth_trim, mth_pwrseq and mth_regs were not laid
  out in this release, and the ingress and solver layouts are from an
  earlier revision. Operand widths of the correction path were not reviewed
  for excess bits.
- Quiet check in track: each window half holds one group only, so every
  channel is sampled every 2M samples there, and a tone at a critical
  frequency makes every track block quiet at the default QUIET_THR (in
  acquire, a tone at an even k). The check sums the AC power of every
  channel, so a tone that only channel 1 sees as zero (for example 32/512 fs
  on M = 4 at phase 0) is no longer quiet. est_track_fs16_m4 still sets
  QUIET_THR to 0.
- Under persistent clipping (fewer than L − L/64 whole frames) the clipped
  reason freezes the offset loop in every block, so acquire stays in its
  offset phase with its timeout flag set. est_clip_zero_skew runs in track
  for this reason.
- mth_regs is 663 lines of logic after the status part was split out, past
  the team's guide of about 600.
- The second-order term is subtracted, y = x − Δt·x' − ½Δt²·x'', while the
  requirements write it with a plus. The differentiator gives derivatives at
  the nominal instant, for which the minus is right (see the Skew stage
  section of the specification).
- At μ = 2^−15 a five-tone step rounds to zero below a residual of about
  128 Δt LSBs, which by estimate (not measured) leaves a spur near −75 dBc.
- The CI sweep plant has no dither, so at low frequency its coherent
  quantization biases the estimate.
- The 50 ps clock uncertainty also applies to hold, which costs hold buffers
  on the lane delay lines.
- The gate-level check (`make gls`) covers reset from X, bypass and APB reads
  of the M = 4 netlist at zero delay. Correcting modes and timing-annotated
  runs were not done.
- Formal proofs run at M = 4 only, and the clock gates, the proposal
  arithmetic and the order of block-end results are not proved.
- Mutants m28 and m46 are waived as equivalent, m28 by written argument and
  m46 by a Yosys equivalence proof run by hand outside the mutation script.
  m37, m39 and m44 are proved equivalent with SymbiYosys miters (abc pdr),
  not with eqy or mcy. m37 is proved only for a zero power-up state of
  registers without reset, and m44 only under the sequencer's block order,
  which is assumed, not proved.
