# Matterhorn-TIADC

Matterhorn-TIADC is the background calibration subsystem of an 8-way, 12-bit
time-interleaved RF ADC. It corrects per-channel offset, gain and timing skew
on 16 samples per 320 MHz clock, and it estimates the skew with the
reduced-correlator method of the reference paper (A computationally
efficient, correlation-based background estimator of timing mismatches in
time-interleaved ADCs, Przegląd Elektrotechniczny, 2023). The RTL is
SystemVerilog for ASAP7.

```
 i_data ─► ingress ─► level ─► x' ─► x'' ─► skew ─► output reg ─► o_data
             │ block timer   (offset,      (Δt, c2)   │ estimator tap
             │               gain)                    ▼
             │                                     xcorr ─► solve
             ▼                                                │ steps
           regs (APB4) ◄────────── state bank ◄───────────────┘
                                       │ coefficient sets, o_trim_code
                                       ▼
                               level and skew stages
```

## Features

- Ingress with lane delays, rotation, the aligned-cycle valid rule and the
  block timer that marks accumulation windows and the commit frame.
- Level stage ((x − offset)·gain), a 15- to 31-tap CSD differentiator with no
  multipliers, an optional x'' stage behind a clock gate, and the skew stage
  x − Δt·x' − ½Δt²·x'', all at one fixed latency. Bypass runs through the same
  pipeline.
- M − 1 differenced correlators and R'ss with per-correlator exclusion of
  overrange and unclean samples, and a time-shared shift-add solver with the
  Γ⁻¹ of the cyclic-shift rule and a 64-entry reciprocal table.
- A 24-bit skew loop state per channel, factory load, readback capture, and
  coefficient sets that change only on the commit frame.
- APB4 register file with shadow configuration, and a C register header
  (`sw/mth_regs.h`).

The design is described in `doc/`: the specification, the interface
specification (ports and registers), the microarchitecture, the design review,
the verification notes, the formal proofs and the mutation tests.

## Test command

```
make lint elab test
```

`.ci/run` installs what it needs and runs this command, then the mutants of
the units listed in `dv/mutants/ci_units.txt` (every unit at present).
`make formal`, `make gls`, `make sweep`, `make synth MTH_BUILD=<build>` and
`make pnr MTH_UNIT=<unit>` run outside CI.

## Measured results

Each figure names the command that measured it. Synthesis and layout figures
are for the slow (WC) and fast (BC) ASAP7 corners at 320 MHz.

| Quantity | Target | Measured | Command |
|---|---|---|---|
| Latency, default build (M = 8, 23 taps) | at most 24 cycles | 20 cycles, 16 samples every cycle | `make test` (bypass_default) |
| Latency, M = 4 target build (31 taps) | at most 24 cycles | 22 cycles, lane delays limited to 2 | `make test` (bypass_m4, regs_dly_m4) |
| Five-tone SFDR in bypass, M = 4 | 26.4 dB within 1 dB | 26.43 dB | `make test` (sfdr_fivetone_m4) |
| Five-tone SFDR after calibration, M = 4, 31 taps | 85 dB within 512 blocks | 47.01 dB at block 510, digital correction only | `make test` (est_five_tone_m4) |
| Five-tone SFDR after calibration, M = 4, 23 taps | reported | 47.60 dB at block 510, digital correction only | `python3 dv/run_tests.py --suite full est_five_tone_m4_t23` |
| Single-tone sweep, CI subset (112 points) | within 3 dB of zero skew | 36 of 112 within, worst 11.05 dB at 249/512 | `make test` (sweep_ci_*) |
| Cells, M = 4 target build | none stated | 237,939 | `make synth MTH_BUILD=m4` |
| Cells, default build | none stated | 389,768 | `make synth` |
| Worst setup slack before placement, M = 4 | ≥ 0 | +424.6 ps (APB read path) | `make synth MTH_BUILD=m4` |
| Worst setup slack before placement, default | ≥ 0 | +366.0 ps (APB read path) | `make synth` |
| Layout of mth_ingress, M = 4 (4,348 cells) | routed, no DRC, no negative slack | 0 DRC, setup +1185 ps WC, hold +68.4 ps WC and +7.6 ps BC | `make pnr MTH_UNIT=mth_ingress` |
| Layout of mth_guard_bank, M = 4 (3,614 cells) | routed, no DRC, no negative slack | 0 DRC, setup +542.3 ps WC, hold +71.6 ps WC and +8.6 ps BC | `make pnr MTH_UNIT=mth_guard_bank` |
| Layout of mth_solve, M = 4 (7,948 cells) | routed, no DRC, no negative slack | 0 DRC, setup +551.6 ps WC, hold +68.5 ps WC and +7.1 ps BC | `make pnr MTH_UNIT=mth_solve` |
| Gate level, M = 4 netlist from X | control outputs known after reset, one test | pass (reset, 48 bypass cycles, ID and BUILD reads) | `make gls` |
| Formal, M = 4 | proofs complete | 4 properties proved unbounded | `make formal` |
| Mutants | every one killed, at most two waived | 28 killed, 2 waived | `make mutants MUTANT_UNITS=ci` (every unit is listed) |
| CI (`.ci/run`: lint, elab, test, CI mutants) | about 10 minutes | 9 min 39 s on 8 cores, 94 passed, 0 failed, 77 known failures, 30 mutants killed or waived | `bash .ci/run` |
| Power in track at duty 1/16 | estimator logic at most 10 % | not measured | |

The default-build synthesis ran on an earlier revision of the RTL, before
the count-balance pipeline of the solver and the sign of the x'' term
changed, and was not remeasured. The M = 4 figures are from the current
RTL.

## Known issues

Each line is a missed target, a failing test or a feature not yet built.
The failing tests run in every suite and are listed with their figures in
`dv/tests/known_failures.txt`, so they do not fail CI.

- The trim handoff (mth_trim), the guard checks (freeze, critical-frequency
  detectors, step and drift limits, snapshot, rollback and the interrupt),
  the gain and offset loops (mth_gainoff), power sequencing (mth_pwrseq: the
  track duty cycle, start-up phases and the clock enables of the estimator)
  and their registers are not built. Their rules are in the specification
  and their tests in the planned tests of the verification note. Until then
  the trim codes change only on a factory load, acquire runs the skew loop in
  every block, and track runs every block.
- Five-tone SFDR after calibration is 47.01 dB (31 taps) and 47.60 dB
  (23 taps) against the 85 dB target. With digital correction alone the loop
  settles with a residual of about 1.3·10⁻³ T, because x' is formed from
  uncorrected neighbours. The target rests on the trim handoff.
- The single-tone sweep misses its 3 dB limit at 76 of the 112 CI points for
  the same reason, and at 241/512 and 249/512, above the differentiator's
  0.46 fs band, the loop does not settle. The full grid (`make sweep`) was
  not run.
- The power target was not measured. It needs power sequencing, layouts of
  every estimator unit and a VCD of the five-tone test.
- The M = 4 build is 237,939 cells against the architecture's estimate of
  70,000 to 90,000. mth_correct (81,004) and each differentiator (about
  56,000) are past the 40,000-cell limit of one layout, so `make pnr` has
  sub-unit tops for them, and none of those was laid out. The x'' stage uses
  the full-length filter, which a shorter one could replace.
- The default-build synthesis figures come from an earlier revision of the
  RTL.
- The second-order term is subtracted, y = x − Δt·x' − ½Δt²·x'', while the
  requirements write it with a plus. The differentiator gives derivatives at
  the nominal instant, for which the minus is right (see the Skew stage
  section of the specification).
- At μ = 2^−15 a five-tone step rounds to zero below a residual of about
  128 Δt LSBs, which by estimate (not measured) leaves a spur near −75 dBc.
  The default is μ = 1/64.
- Coverage is not set up, and the formal proofs (`make formal`) run outside
  CI. Every unit is in the CI mutant list, so all 30 mutants run in CI.
  Mutants m07 and m28 are waived as equivalent by written argument, not by
  proof.
- The CI sweep plant has no dither, so at low frequency its coherent
  quantization biases the estimate (9/512 fs, set s01: a residual of
  7.2·10⁻³ T at 12 bits against 2.9·10⁻³ T at 14 bits, from
  `dv/scripts/double_model.py` with `--in-w 12` and `--in-w 14`).
- The 50 ps clock uncertainty also applies to hold, which costs hold buffers
  on the lane delay lines (9 % of the ingress layout).
- The gate-level check (`make gls`) covers reset from X, bypass and APB reads
  of the M = 4 netlist at zero delay. Correcting modes and timing-annotated
  runs were not done.
