Design review
=============

The architecture was checked against the requirements before RTL was
written, by working concrete cases through it from the requirements and the
specification alone. Only faults that a case could show were kept. Every
later change to the architecture was checked the same way, and running the
closed loops found a few faults that no such check had found. We list every
finding once, in the table under Findings, with its failing case, severity,
fix and covering test.

Severity follows what the failing case does:

* high: wrong output data, a hang or a runaway
* medium: a missed figure or a loop that stalls
* low: documentation or margin only

A covering test is a case in dv/tests/cases, a unit testbench configuration
(``unit_CONFIGURATION``), one of the self-checks model_check and
regs_header_check, a proof of ``make formal`` or an RTL assertion. A check
that the harness makes in every case, such as the lockstep comparison with
the model or the handoff check, covers a finding only through the cases that
reach it, and the row names them. A budget or a sweep figure is covered by
a run of make synth, make pnr or make sweep outside CI, and its row says
which RTL it ran on. A test runs in the ci suite unless its row says
otherwise. Where nothing covers a finding the row says "none" and gives
the reason, and where the fix is none the Fix column says why.

Reviews
-------

First review
~~~~~~~~~~~~

The architecture was checked for ordinary operation, for limits, errors and
mode changes, and for its budgets. Its thirteen findings (A1 to A13) were
fixed in the architecture before design work started.

Second review
~~~~~~~~~~~~~

A second pass over the same architecture worked six more cases (B1 to B6).

Review of the changed architecture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The changes made while the correction path and the skew loop were built
were checked the same way (C1 to C12).

Review of the calibration loops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules for the gain and offset loops, the guard, the trim handoff and
power sequencing were checked before their RTL was written, from the
requirements and the changed specification and interface documents alone
(D1 to D13).

Closing the loops
~~~~~~~~~~~~~~~~~

Running the closed loops over the sweep and the corner cases showed four
faults that no check had found (E1 to E4). Each was fixed in the
specification first and then in the RTL and the model.

Review of the loop closure changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The offset format, the quiet check and the settle windows were checked the
same way, from the requirements and the changed specification and interface
documents alone (F1 to F9).

Review of the trim handoff change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The acquire jump rule, the track reverse rule and the new STEP_LIM reset
that removed the runaway above the differentiator band were checked the
same way, from the requirements and the changed specification and interface
documents alone (G1 to G8).

Release check
~~~~~~~~~~~~~

Cases added for the release run the corner cases from reset, with every
register that a case does not need left at its reset value, enter off at
the boundary after an estimation block, and drive a noisy tone above the
differentiator band. They showed three faults that no check had found
(H1 to H3). The rule that fixes H3 was written into the specification
first, then checked the same way as the architecture (H4 to H13), and
then put into the RTL and the model.

Review of the runaway stop change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stop was then specified again to fix H4 to H12: the whole correction
relative to channel 1 is checked with trim moves on or off, and a stop ends
after a back-off length. Cases were worked through it from the
requirements and the changed specification and interface documents alone
(I1 to I7), and the fixes went into the specification before the RTL and
the model were finished.

Review of the stop release
~~~~~~~~~~~~~~~~~~~~~~~~~~

The stop was changed again so that, with STOP_SIG not zero, it ends only
when a signature of the input changes. At the same time the acquire phase
counter was made to count frozen commits, and the trim latency got a floor.
Cases were worked through these changes from the requirements and the
changed specification and interface documents alone (J1 to J15). Running
the first top-level cases of the release showed one more fault that the
check had not found (J16), and a later case on the mirror frequency
showed a wrong sentence in the specification (J17).

Review of the quality check
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before its RTL was written, cases were worked through the quality check of
the runaway stop twice, each time from the requirements and the changed
specification alone. The first pass (K1 to K11) led to the two-in-a-row
rule, the level test and the clears at a drift event, and a study in the
double model then replaced the wait after an acquire jump by no check after
the first jump of a skew phase. The second pass over that version (L1 to
L8) led to the quality snapshot, the level count, the freeze of the skew
loop under clipping, the wait after limit events only and the clean count of
checked commits.

Probes of the release
~~~~~~~~~~~~~~~~~~~~~

Top-level cases written from the specification for the findings above, and
a second set of probes of the settled output against bypass, found five more
faults (M1 to M5). None of them is fixed in release 1.0.

A track window that alternates the groups cycle by cycle was tried on a copy
of the design and its model, and cases were worked through it from the
requirements and the changed specification alone. On the copy it kept the
bypass quality at fs/16 + fs/(32L) and fs/16 + fs/(16L) but lost 25 to 41 dB
between 0.1 and 17/16 fs/L from fs/16. The cases showed why. Each channel
is then sampled at 4M·i and 4M·i + 3M, so a sum is coherent wherever its
term lies at an odd multiple of fs/(4M) (first-order sums) or fs/(8M)
(squares and products):

* at 96/512 + 0.12·fs/L on M = 4 (L = 8192) no detector hits, and the
  offset loop learns channel means up to 171 LSB apart (−26.5 dBc spurs)
* at exactly 32, 96, 160 or 224/512 on M = 4, det_odd reads 12,877 to
  40,113 against a DET_THR of 1024, so every loop freezes on a tone that is
  not at a critical frequency
* at 16/512 (fs/(8M)) the gain statistics read Q_c/Q_1 of 1, 0.966, 0.875
  and 0.739, and the gain loop alone ends at 16 to 36 dB

No schedule of one group per cycle avoids such lines, and the window of one
group per half has none outside the critical frequencies and M1's lobes.
The change did not land. The fix we expect is a freeze of the gain and skew
loops in track when the per-half sums show a tone in M1's lobes.

Findings without a covering test
--------------------------------

Every finding names a covering test, and each named case, unit
configuration, proof and assertion exists. D12 is covered by model_check
alone, because the step that round half up adds at a tie is one loop-state
LSB, which no port or register shows. Several cases show a limit in a narrower
setting than the finding describes:

* est_five_tone_mu15_m4 (C9) starts from a loaded set near the settled
  point of the loop. At μ = 2^−15 the residual falls by 1/16384 a block,
  so a run from reset cannot settle in simulation (from 512 Δt LSBs the
  band is about 22,700 blocks away).
* guard_quality_k1_drift_default (K8) and guard_quality_pattern_m4
  (L8) set the residual through the plant's skews while STEP_LIM 1 holds
  the loop, and K8 runs on M = 8 only.
* guard_quality_phase_fs16_m4 (L4) is a known failure. The quality event
  behaves as the specification states, but in the same band the gain loop
  reads phase-dependent statistics, and the output falls far below its
  bypass quality.

The ci cases named in the table passed on the release RTL (rtl/ tree
bf0295e) in CI, the known failures within 1 dB of their listed figures. The
full-suite cases have no run on it. They ran last on tree 3d7b1a0, except
est_five_tone_m4_t23 (A7), guard_fs8_acquire_reset_m4 and
guard_fs16_reset_default (H2), which ran on tree ddb5746. The figures in
the rows of C9, G4, G6, I4, J12, K1, K6, K8, L4, L7, L8 and M1 to M5 were
measured on tree 3d7b1a0 with ``python3 dv/run_tests.py --suite full
NAME``, where NAME is the case that the row names.

Parts of three covered findings are not run. No case fills a settle window
of 255 commits (F8) or changes a settle threshold in mid-window (F9), and
three layout units have no layout with the present constraints (A8, see
the verification notes, Sign-off runs).

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 18 26 8 20 22

   * - Id
     - Finding
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - The guard checked drift on Δt + 1024·code, which every trim move
       changes.
     - A track move from code 28 to 27 takes Δt from +700 to −324 and reads as
       2048 LSBs of drift, so a drift limit under two trim LSBs rolls back
       every move and the move repeats for ever.
     - high
     - Drift is checked on the static skew Δt − 1024·code, which a move leaves
       unchanged.
     - plan_drift_static_skew (two moves under a limit of one trim LSB, no
       rollback) and unit_guard_m4, _m8 and _m16.
   * - A2
     - The offset step had the wrong sign for a level stage that subtracts the
       offset.
     - With a step of −(mean_m − mean_1)·2^−k_off, channel 2 with a +2 LSB
       offset and k_off = 3 grows its error by 12.5 % per block until the
       register saturates.
     - high
     - The offset moves by +(mean_m − mean_1)·2^−k_off.
     - plan_offset_convergence (plant offsets on every channel).
   * - A3
     - Offset differences between channels look like an even-k
       critical-frequency tone to the detectors.
     - On M = 4, offsets of [0, +6, 0, −6] LSB under a −40 dBFS tone put −10.7
       dB of the block energy at fs/4, so every block freezes and nothing
       adapts.
     - medium
     - An even-k detection does not freeze the offset loop while every
       channel-mean difference is plausible (B4, D2).
     - plan_offset_convergence (that pattern, through the offset and gain
       phases).
   * - A4
     - A factory load changed only the current set.
     - The next drift window compares the loaded set with the reference taken
       at reset and rolls the bank back to zero, and every later window does
       the same.
     - high
     - A factory load and every entry into track write the current set, the
       snapshot and the window reference together and restart the window.
     - plan_factory_load_track and guard_image_drift (loads in track with a
       drift limit, no rollback).
   * - A5
     - Above about 0.47 fs the low differentiator gain makes the track rule
       toggle a code.
     - The loop settles at residual/g. At 252/512 with a skew of 20.4 trim LSBs
       the code cycles between −21 and −20 every 8 blocks, and at 249/512 three
       of six skew sets toggle and lose 14 to 18 dB of SNDR.
     - high
     - A move that reverses the previous move waits for the hold-off, an
       acquire, a load or a rollback, and after one move back the next is
       blocked (G3).
     - plan_reverse_move_k249_s00 to s03 and plan_reverse_move_k252_s00 to s03
       with the reverse check, and trim_track_latch_k249_m4.
       plan_reverse_move_k252_s03 is a known failure on its SNDR (26.48 dB) and
       moves no code back.
   * - A6
     - An 18-bit Δt used as the loop integrator rounds small five-tone steps to
       zero.
     - At a loop gain of 0.031 per block the step is zero below a residual of
       16 LSBs, and residuals of [0, −16, +16, −16] leave an SFDR of 83.6 dB.
     - medium
     - The loop state is 24 bits, and the skew stage gets the rounded 18-bit
       Δt.
     - est_llog16_m4 (after two steps at μ = 2^−15 the loop states read 20,
       −41 and 31 loop-state LSBs, less than one Δt LSB, and match the model)
       and est_five_tone_m4 (89.03 dB).
   * - A7
     - A 23-tap differentiator is not accurate enough at 937/2048 fs for the
       five-tone target.
     - Its gain there is 4.5 to 6 % below its gain at the other tones, which
       leaves a spur near −84 dBc for one channel and −75 dBc for three aligned
       channels.
     - medium
     - The M = 4 target build uses 31 taps, and the 23-tap figure is reported
       beside it.
     - est_five_tone_m4 (31 taps, 89.03 dB) and est_five_tone_m4_t23 (full
       suite, 81.84 dB, a known failure).
   * - A8
     - The M = 4 build is too large for one layout.
     - About 40 multipliers, 16 differentiator instances and 8,000 to 10,000
       flops give 70,000 to 90,000 ASAP7 cells, past the 40,000-cell limit of
       one layout.
     - medium
     - make pnr lays out the M = 4 build unit by unit from one config and SDC,
       with sub-unit tops for units that are past the limit themselves.
     - Outside CI, make synth MTH_BUILD=m4 and make pnr MTH_UNIT=<unit> for
       every unit, whose figures the README gives. On the release RTL the
       M = 4 build has 375,815 cells, and 13 of the 14 layout units pass
       with the present constraints (mth_guard_det does not route).
   * - A9
     - o_valid did not account for samples that a gap zeroes after the
       rotation.
     - With ROT = 5 a one-cycle input gap puts zeroed samples into two aligned
       cycles, and a cycle with zeroed samples was marked valid.
     - high
     - o_valid means that every sample of the aligned cycle came from a valid
       input cycle, so a gap can cost two output cycles.
     - gaps_default against the model.
   * - A10
     - Off could be left only through reset.
     - Off gated the block timer while mode changes waited for a block
       boundary, so a CTRL write out of off never applied.
     - high
     - In off the timer stands at a boundary every cycle, so a mode write
       applies two cycles later.
     - regs_collisions_default and seq_off_acquire_m4.
   * - A11
     - A configuration committed at a block boundary reached the end-of-block
       work of the block before it.
     - An L change from 2^16 to 2^10 at the boundary between blocks j and j+1
       made the offset step of block j 64 times too large.
     - high
     - The block-end work uses the configuration latched with the block (the
       previous-block copy in ingress).
     - est_config_boundary and guard_config_mid_block against the model.
   * - A12
     - A gain residual biases the skew estimate by about δ·cot(ω)/ω.
     - At 3/512 fs half an LSB of a 14-bit gain fraction moves channel 3 by
       0.023 T (11 trim codes) and costs about 4 dB of SNDR.
     - medium
     - The gain carries 22 fractional bits.
     - plan_gain_coupling (low-frequency points with gain mismatch, every loop
       state within 0.002 T).
   * - A13
     - The solver applied N = M·Γ⁻¹ without the 1/M.
     - At M = 16 with a tone at 0.45 fs and μ = 1/64 the loop gain is 2.3
       instead of 0.14, and the loop diverges.
     - high
     - The full scaling, −(N·d)·2^(20 − k − log2 M)/R in Δt LSBs, is specified.
     - unit_xcorr_solve_m4, _m8 and _m16, est_single_tone_default and
       est_single_tone_m16.
   * - B1
     - Track used group 0 only, which gives no averaging at odd multiples of
       fs/(4M).
     - With M = 4 and a tone at fs/16 every channel's y² and every product
       repeat each cycle, so the gain loop drives channel 4 towards 2.6 times
       its gain and the skew estimate is biased. No detector sees it.
     - high
     - The track window takes group 0 in its first half and group 1 in its
       second. The halves are a quarter period apart at these frequencies, so
       the constant terms cancel.
     - est_track_fs16_m4 (skew loop) and plan_gain_track_fs16 (gain loop).
   * - B2
     - Whole-frame exclusion on overrange is not symmetric for the correlators.
     - A clipping tone at zero skew loses the frames where y(3) or y(4) peak
       but not their mirror images, which biases d_1 and d_3, and the loop
       walks to a −53 dBc spur.
     - high
     - Each correlator excludes on its own y(m−1), y(m) and y(m+1), and R'ss on
       y(1) to y(3). The sets are symmetric, so zero skew gives zero d_m.
     - est_clip_zero_skew and est_overrange_gaps.
   * - B3
     - A quiet start let acquire pass every phase uncalibrated.
     - With a quiet input at start-up every phase ends on zero steps or a
       timeout, so track starts uncalibrated and the drift limit then rolls
       back every real correction.
     - medium
     - Only unfrozen blocks count towards settling and timeout. A timeout
       raises its flag and interrupt and stays in the phase, and track is
       entered only after all three loops have settled. The timeout count
       was later changed by J10 and now takes frozen commits too.
     - plan_quiet_start.
   * - B4
     - An offset pattern that appears late freezes every loop for good.
     - After a long hold an offset pattern freezes every loop, the offset loop
       included, through the even-k detectors, and nothing clears it.
     - medium
     - In every phase the offset loop keeps running under an even-k detection
       while every channel-mean difference is below OFS_PLAUS. Above it the
       offset loop freezes too.
     - plan_offset_plausible.
   * - B5
     - A drift window that mixes hold and adaptation lets the snapshot walk.
     - After a rollback a window that is half hold and half adaptation stays
       under the drift limit and becomes the snapshot, so the snapshot walks
       away one step per pair of windows.
     - high
     - The drift window restarts when a hold ends and counts only adapting
       blocks. The snapshot is updated only after a full window of them.
     - plan_snapshot_after_hold.
   * - B6
     - A synchronous reset did not reach registers behind a closed clock gate.
     - A reset while a gate is closed leaves o_trim_code and the bank at their
       old values.
     - high
     - Every clock-gate enable is forced high while i_rst_n is low, so one
       reset cycle reaches every register.
     - reset_x2_gated_m4 and reset_short_default against the model, and the
       a_reset_outputs assertion.
   * - C1
     - A legal lane delay could break the 24-cycle latency limit.
     - M = 4 with 31 taps has LAT = 22, so a lane delay of 3 puts a sample 25
       cycles behind its input.
     - medium
     - Lane delays are clamped to DLY_MAX = min(3, 24 − LAT), which BUILD
       reports.
     - regs_dly_m4, bypass_dly3_m4 and bypass_align_m4.
   * - C2
     - Unequal correlator counts change the loop gain of each channel.
     - Channel 2 overrange in 60 % of the frames of an M = 8 block gives count
       ratios of 2.5, and a tone near 0.49 fs then has a loop eigenvalue of
       −1.46, so the skew loop diverges.
     - high
     - The solver gives zero steps when the smallest count is below seven
       eighths of the largest, which keeps the ratio within 8/7.
     - unit_xcorr_solve_m4, _m8 and _m16 (counts on both sides of seven
       eighths).
   * - C3
     - Bypass by identity coefficients made the level-stage output of bypass
       cycles differ from the specification.
     - Near a boundary between bypass and acquire, x' disagreed with the model
       by hundreds of LSBs.
     - high
     - The specification defines offset 0 and gain 1.0 at the level stage and
       Δt = 0 at the skew stage for bypass cycles.
     - bypass_hold_boundary_default against the model.
   * - C4
     - The cycles in which a factory load samples FACT and a capture lands were
       not given.
     - A FACT write in block cycle 318 of a load block could be read either
       way.
     - low
     - FACT is sampled in block cycle 318, and RB and IRQ_RAW.CAPT change at
       the end of cycle 319.
     - regs_fact_edge_default (writes with access phases in cycles 317 and 318)
       and regs_collisions_default.
   * - C5
     - Registered outputs were not defined in the first cycle of a reset.
     - Registered outputs still show traffic in the first cycle of a
       synchronous reset, which the interface text forbade.
     - low
     - The interface states the outputs from the first reset edge on, and only
       o_pready follows i_rst_n directly.
     - reset_strict_default, reset_traffic_default, and the a_reset_outputs and
       a_pready_in_reset assertions.
   * - C6
     - The block whose TRIM_LAT and x'' enable a commit uses was not stated.
     - A configuration committed at the boundary before a commit could place
       the commit frame with either TRIM_LAT.
     - low
     - The commit frame, the x'' enable, load and capture belong to the new
       block. Only μ and the estimation attribute come from the block that
       ended.
     - est_config_boundary, the ``commit_*`` cases, and random_default and
       random_m4_1 to _3, whose random CONFIG and CMD writes are compared with
       the model.
   * - C7
     - The direction of the trim code was not stated.
     - With the opposite convention a move changes Δt − 1024·code by two trim
       LSBs, so the drift quantity moves at every move.
     - low
     - A positive code delays sampling, a move of s codes changes Δt by
       +1024·s, and the static skew Δt − 1024·code is invariant.
     - plan_drift_static_skew, the ``commit_*`` cases (code 40 with Δt 40·1024,
       every output sample close to the ideal one) and the handoff alignment
       proof.
   * - C8
     - Off was not carried per aligned cycle.
     - o_valid around a change into or out of off was undefined.
     - low
     - Aligned cycles of an off block are invalid, so o_valid follows the
       block's mode at the output latency.
     - regs_collisions_default and random_default against the model.
   * - C9
     - At μ = 2^−15 a five-tone step rounds to zero below a residual of about
       128 Δt LSBs.
     - The five-tone set at k = 15 would leave a spur near −75 dBc (an
       estimate, not measured).
     - medium
     - None. The default k is 6, and the five-tone figure is measured at k = 6.
       The limit is among the known issues of the README.
     - est_five_tone_mu15_m4 (full suite): the plant of est_five_tone_m4
       loaded with that case's final set and 120 Δt LSBs more on channel 3.
       At μ = 2^−15 channels 2 and 4 keep their states bit for bit, channel
       3 moves by 7 loop-state LSBs in 30 blocks, and the SFDR is 74.94 dB.
       At 512 Δt LSBs the state moves by two loop-state LSBs a block, so
       the residual falls by 1/16384 a block and reaching the band would
       take about 22,700 blocks. No run from reset is made.
   * - C10
     - The reset values of STATUS.BMODE and CONFIG.X2EN disagreed between the
       interface and the package.
     - A read after reset returns a value that the interface does not give.
     - low
     - BMODE resets to 1 (bypass), and X2EN is masked by DERIV2.
     - regs_reset_default.
   * - C11
     - The specification let coefficients change at a block boundary, while the
       design changes them on the commit frame.
     - A reader expects new coefficients from block cycle 0, and they arrive on
       block frame 640 + TRIM_LAT.
     - low
     - The specification states that coefficients change only on the commit
       frame in the settle interval, which is the property proved.
     - The commit-frame proof of make formal (M = 4).
   * - C12
     - The x'' term was added where it must be subtracted.
     - The differentiator skips the centre sample, so x' and x'' are
       derivatives at the nominal instant, and +½Δt²·x'' doubles the channel's
       own second-order error. Five tones with digital correction only settle
       at 2.4·10⁻³ T with the term and 1.5·10⁻³ T without it.
     - high
     - The term is subtracted, y = x − Δt·x' − ½Δt²·x'', which settles at
       1.3·10⁻³ T in the same model.
     - est_five_tone_m4 (x'' on, 89.03 dB), and every hold and estimation case
       compares the output with the model sample for sample.
   * - D1
     - Whole-frame exclusion keeps biased frames for the gain and offset loops
       under clipping.
     - A tone at 373/2048 fs driven 0.17 dB over range on M = 4 keeps 53 % of
       the frames, those whose peaks fall on the outer channels, and settles
       channels 2 and 3 at a gain error of −13 %.
     - high
     - A clipped reason freezes offset and gain when N < L − L/64.
     - guard_overrange_burst (clipped reason in FREEZE_STAT).
   * - D2
     - The OFS_PLAUS default let the offset loop learn a tone.
     - On M = 8 and 16 a −6 dBFS tone at 0.125 fs is an even-k detection with
       mean differences up to 32,768 output LSBs, inside the old default of
       0xFFFF, so the offset loop removed the tone in about 20 blocks.
     - high
     - OFS_PLAUS resets to 128 output LSBs, and the specification says why it
       must be small.
     - guard_tone_fs8_default (fs/8 on eight channels freezes the offset loop),
       plan_offset_plausible and regs_reset_default.
   * - D3
     - DET_THR was too coarse for tones that already pull the skew loop.
     - DET_THR had an LSB of ρ = 1/128, while a critical-frequency tone of ρ =
       10⁻³ pulls the skew loop by 1.2·10⁻³ T (−68 dBc). At k = M the test was
       twice as sensitive.
     - high
     - DET_THR is 16 bits with an LSB of ρ = 2^−16, and E_M is halved.
     - guard_tone_fs8, unit_guard_det_m4, _m8 and _m16, and the detector energy
       checks of model_check.
   * - D4
     - One complex MAC cannot finish the M = 16 detectors before the decision.
     - At M = 16 the detectors need 256 products after the statistics are ready
       near block cycle 56, which ends past DECIDE_CYCLE = 300. The solver's
       contract said COMMIT_CYCLE − 2.
     - high
     - The detectors use as many MAC lanes as M = 16 needs, and the solver and
       detectors must finish by DECIDE_CYCLE.
     - The a_results_by_decide assertion in est_single_tone_m16, the one M = 16
       case that estimates, and the block-end order proof at M = 4.
   * - D5
     - With every guard check off at reset, a constant input makes the skew
       loop run away.
     - A constant input with settled offsets of [0, +1, −2, +1] output LSBs
       gives d = [0, −2(D+1)L, 0], and channels 2 and 4 walk to ±0.25 T in 16
       blocks.
     - high
     - QUIET_THR resets to 256 output LSB² (about −63 dBFS of AC power), so a
       constant input freezes every loop.
     - guard_quiet_dc_m4 (at the reset QUIET_THR), and guard_dc_mid_block and
       guard_zero_mid_block (a DC or zero input in mid-block with QUIET_THR
       raised, every loop frozen).
   * - D6
     - The skew loop was judged settled on its raw step.
     - With SETTLE_SKEW = 4096 and a loop gain of 0.031 the loop settled at a
       residual of 3.9·10⁻³ T, and a step limit below the threshold made every
       clamped step look settled.
     - medium
     - Steps are scaled by the inverse step size before the compare, a clamped
       skew step marks the settle window (E2 replaced the count by the window),
       and SETTLE_K = 0 acts as one.
     - est_five_tone_m4 and plan_quiet_start for the scaled steps,
       seq_settle_clamp_m4 for the clamp mark and seq_settle_k_zero_m4 for
       SETTLE_K = 0.
   * - D7
     - With HOLD = 0 the drift reference was never rebased after a rollback.
     - With HOLD = 0, z_ref was rebased only when a hold ended, so after one
       rollback every later block rolled back again.
     - medium
     - A rollback sets z_ref to the snapshot's static skews and clears the
       window mark.
     - unit_guard_m4, _m8 and _m16 (HOLD from 0 to 4 in most random blocks,
       rollbacks against an independent model). plan_snapshot_after_hold runs
       with HOLD 8.
   * - D8
     - The trim unit missed factory loads made in hold or bypass.
     - Trim shared the estimator's clock, so a factory load in hold or bypass
       cleared neither its counters nor its last move, and the move back to the
       loaded code was blocked as a reverse.
     - medium
     - Trim runs on the guard's clock, which is open from DECIDE_CYCLE to
       COMMIT_CYCLE of every block.
     - trim_load_hold_reverse_m4 (a load in hold, then three moves against the
       last move before it) and plan_factory_load_track.
   * - D9
     - TRIM_HOLDOFF reset to 255, which blocks every move back.
     - After three −1 moves a drift reversal left 3072 Δt LSBs in the digital
       Δt for ever.
     - medium
     - TRIM_HOLDOFF resets to 16 adapting blocks.
     - trim_track_latch_k249_m4 (TRIM_CFG at reset, a move back after 16
       blocks) and regs_reset_default.
   * - D10
     - Two register collisions had no stated outcome.
     - A factory load meeting a drift event at one commit, and CMD.CLR meeting
       a counter increment in one cycle.
     - low
     - Both are rows of the collision table of the interface specification.
     - guard_load_drift_m4 for the load and regs_count_clear_m4 for CMD.CLR.
   * - D11
     - KGAIN of 0 or 1 makes the gain loop unstable.
     - KGAIN of 0 or 1 gives a gain loop gain of up to 4 or 2, which diverges
       or never shrinks.
     - high
     - A KGAIN write below 2 stores 2.
     - regs_loop_pstrb_default.
   * - D12
     - Round half up gives the offset loop an asymmetric dead band.
     - A residual offset from −2 to +1 output LSBs gives a zero step.
     - low
     - None. The band is 1/8 of an input LSB at 12 bits, and the quiet check
       now covers the constant-input case it fed.
     - model_check (the offset step rounds +3.5 to 4 and −3.5 to −3). No
       top-level case can show it. The figures of this row are those of the
       whole-LSB offset format that E3 replaced. In the present format the
       zero-step band runs from −2^(k_off − 11) to just under 2^(k_off − 11)
       output LSBs, and a tie at its upper end gives a step of one
       loop-state LSB (2^−10 output LSB). The applied offset and RB_OFFSET
       are the state rounded to 2^−4 output LSB, so no port or register
       shows that step.
   * - D13
     - The gain spread of the 31-tap differentiator over the five tones is 2.3
       %, not under 1 %.
     - One channel leaves spurs near −96 dBc and three aligned channels near
       −87 dBc.
     - low
     - None. The five-tone target is still met, with less margin.
     - est_five_tone_m4.
   * - E1
     - Single tones near fs/2 drove the trim codes to their end stops.
     - A tone at 249/512 or 252/512 fs leaves 5 to 12 dB of SNDR, below bypass.
       The loop settles at Δt/g with g of 0.3 to 0.5 there, so an acquire jump
       overshoots by 1/g, and with a jump at every block the analog path has a
       loop gain of μ·θ/sinθ, 2.2 at 249/512 and μ = 1/16.
     - high
     - A channel jumps only after ACQ_WAIT adapting blocks on its present code,
       its jumps are bounded by the interval that holds the skew (G1), a track
       code moves back at most once (G3), and STEP_LIM resets to two trim LSBs
       per block.
     - sweep_ci_k249_s00 to s03, trim_runaway_k252_s00 to s03 and
       plan_reverse_move_k252_s00 to s03, with the bypass check. No
       trim_runaway_k252 case reaches an end stop. trim_runaway_k252_s01 (62.07
       dB), trim_runaway_k252_s03 (24.91 dB, 0.04 dB below bypass) and
       plan_reverse_move_k252_s03 (26.48 dB) are known failures.
   * - E2
     - A coherent tone keeps the gain loop in a limit cycle that never meets
       the threshold.
     - At 96, 112 or 224/512 fs the gain loop moves by about ±35 gain LSBs per
       block, so the largest scaled step never meets the gain threshold and
       acquire never reaches its skew phase.
     - medium
     - Settling is judged by the mean scaled step over a window of SETTLE_K
       adapting commits, with a peak bound of 16 times the threshold.
     - plan_gain_settle_k096, _k112 and _k224, plan_settle_moving_m4 and
       plan_settle_peak_m4.
   * - E3
     - A whole-output-LSB offset leaves a spur above the five-tone target.
     - Plant offsets at the worst rounding point leave errors of half an output
       LSB in the pattern that puts a spur at fs/4 of −80.5 dBc against one
       five-tone carrier, above the −85 dBc that the target needs.
     - medium
     - The offset has four fractional bits and its loop six more.
     - est_five_tone_ofs_m4 (89.97 dB).
   * - E4
     - The quiet check read channel 1 only.
     - In track channel 1 sees one sample in 2M. A tone at fs/16 on M = 4 whose
       channel 1 samples fall on zero crossings made every track block quiet,
       so the tone was never calibrated in track.
     - medium
     - The check takes the mean AC power of every channel in each half.
     - est_track_fs16_m4 at the reset QUIET_THR and guard_quiet_fs16_m4.
   * - F1
     - At a gain of exactly 1.0 the fraction of the offset never reaches the
       output.
     - The level stage rounds xs − offset/16 the same way for every sample.
       Plant offset differences of −25.4, 23.5 and −17.6 output LSBs leave
       errors of about half an output LSB and a spur at fs/4 of −86.8 dBc, and
       other differences reach −79.1 dBc.
     - medium
     - The rounding constant of the level stage is a dither from a 32-bit LFSR,
       an odd number of 1/32 output LSB per lane and cycle.
     - plan_offset_koff6_m4 (every plant gain 1.0, the same offsets), and
       plan_offset_gain_one_m4 (full suite).
   * - F2
     - The offset loop rests anywhere within 2^(k_off−1) offset LSBs.
     - At k_off = 4 the bound on the fs/4 spur is −80.5 dBc again.
     - medium
     - The offset loop keeps six more bits, and KOFF is limited to 6.
     - plan_offset_koff6_m4 and regs_loop_pstrb_default (a KOFF above 6 stores
       6).
   * - F3
     - The quiet check floored the mean before squaring it.
     - A noisy DC input at 8192.8 output LSBs read 13132 LSB² of AC power and
       was not quiet, and at −8192.8 the bias went the other way.
     - high
     - The check compares Σ(N_h·Q − S²) with M·QUIET_THR·N_h² exactly.
     - guard_quiet_dc_noise_m4.
   * - F4
     - The quiet check assumed a full half of frames.
     - It divided by 2^(l−1) whatever frames a gap removed, so one input gap on
       a DC input read 163440 LSB² and every loop adapted.
     - high
     - The check uses the half's own frame count N_h.
     - guard_quiet_gap_m4.
   * - F5
     - Lowering SETTLE_K below the running count of a window stalled the
       window.
     - The window never ended, so the offset phase stalled.
     - medium
     - A window ends at the first commit whose count is at or above K, and it
       is judged against the sum of the thresholds of its commits.
     - plan_settle_k_change_m4 and seq_settle_restart_m4.
   * - F6
     - A load, a rollback or a change of mode left stale sums in the settle
       windows.
     - A factory load inside the window of the skew phase let the next window
       end on the unmeasured set, so acquire could enter track on it.
     - medium
     - A load or rollback commit counts in no window and clears every window
       and settled flag. A change of mode clears every window.
     - plan_settle_load_m4 and seq_settle_restart_m4 for the load, and
       seq_settle_clear_m4 for a change of mode, a drift event and a runaway
       event in the acquire skew phase.
   * - F7
     - The reset configuration does not guard a tone at an odd-k critical
       frequency in acquire.
     - On M = 4 in acquire a tone at 0.125 fs (k = 1) is not quiet, and the
       detectors are off at reset, so the tone pulls the loops.
     - high
     - None in the design at first. The specification said that DET_THR
       must be programmed, because the quiet check does not stand in for the
       detectors at odd k. The reset value changed later (H2).
     - guard_tone_fs8 (DET_THR programmed, every loop freezes).
   * - F8
     - Exact window sums need wide adders, and SETTLE_CFG.K was still described
       as settled blocks in a row.
     - The sums need up to 48 bits per channel and loop.
     - low
     - A design may limit each scaled step to ±(16·THR + 1) before adding it.
       The field is described as the window length.
     - plan_settle_peak_m4 (nearly every gain step past the peak bound) and
       plan_settle_moving_m4 (steps up to the bound), whose settled flags
       are compared with the model's exact sums. No case fills a window of
       255 commits, which sets the sum widths of the microarchitecture.
   * - F9
     - Eight settle and quiet rules could be read two ways.
     - The step that is scaled, a load commit in a window, a timeout at a
       window end, acquire requested again in its offset phase, a threshold
       changed in mid-window, windows across a change of mode, half counts
       under exclusion, and when a count reaches K.
     - low
     - Each is stated once in the specification (Freeze checks and Power
       sequencing).
     - seq_settle_restart_m4, seq_timeout_m4, seq_request_collision_m4,
       plan_settle_k_change_m4, plan_settle_load_m4, seq_settle_clear_m4 (a
       change of mode in mid-window) and guard_quiet_gap_m4 against the
       model. No case changes a threshold in mid-window.
   * - G1
     - Halving the last jump does not bound the acquire jumps above the band.
     - Channel 2 with a skew of 20 trim LSBs at 252/512 settles with trim off
       at Δt = 69.2, and trim is then enabled. The first jump is cut to −64 at
       the end stop, the next reading is taken while the loop still slews, and
       halving the last jump stops the code at −42 where −20 is right. At 23
       taps the state saturates.
     - high
     - WIDTH keeps the interval known to hold the skew (set by a reversal,
       reduced by a jump that did not reach it) and bounds each jump to half of
       it. A jump that an end stop cuts to zero restarts the wait.
     - trim_acquire_halve_k249_m4, trim_acquire_endstop_wait_m4 and
       trim_runaway_k252_s00 to s03.
   * - G2
     - A jump of one channel moves the readings of the others.
     - With skews of 9, 0 and 0 trim LSBs at 249/512, the jump of −18 on
       channel 2 moves the readings of channels 3 and 4 by −2, and both jump +2
       while their skew is zero.
     - medium
     - A jump of any channel restarts the wait of every channel.
     - trim_acquire_wait_m4.
   * - G3
     - Above the band a track code toggles past any margin.
     - Both codes next to the skew read \|Δt\| = d/(2g), so at g = 0.247 and a
       DAC step of 1.3 LSBs the reading is 2.63 trim LSBs, past the margin of
       2.5, and a code toggles every TRIM_HOLDOFF blocks for ever.
     - high
     - After a move back no further move back is made until a move in the last
       direction. The margin is gone.
     - trim_track_latch_k249_m4.
   * - G4
     - Above the band the drift limit fights the track loop.
     - The static skew moves by s·(1/g − 1) after a track move settles, so a
       drift limit of one trim LSB at 252/512 rolls back every move and raises
       ROLL every 13 estimation blocks.
     - medium
     - None. DRIFT_LIM is off at reset, and the specification states the bound
       below which it fights the track loop above the band.
     - trim_track_drift_k252_s00 (full suite): set s00 at 252/512 with
       DRIFT_LIM of one trim LSB. The track moves at the fourth track commit
       are rolled back at the next one, and ROLL comes every 13 estimation
       blocks.
   * - G5
     - Acquire and track use different thresholds above the band.
     - Acquire stops at \|τ\| < g and track moves at \|τ\| > g/2, so a channel
       can make one needless track move and one move back.
     - low
     - None. The move back is then the last reverse move the channel makes.
     - trim_track_latch_k249_m4 (one move and one move back, then blocked).
   * - G6
     - The reset STEP_LIM clamps the step after a trim move near fs/2.
     - At μ = 1/16 near fs/2 the step after a trim move is 2.7 trim LSBs, which
       the reset STEP_LIM clamps, so the settle and drift windows are marked
       and CLAMP is raised.
     - low
     - None. The specification states it.
     - trim_track_clamp_k252_s00 (full suite): set s00 at 252/512 with
       μ = 1/16. The commit after the track moves of the fourth track
       commit clamps channels 2 and 3 (CLAMP_STAT, the CLAMP cause and
       COUNT0.CLMP), and the skew settle window that holds it ends
       unsettled. The drift window's mark is not read.
   * - G7
     - The notes proposed a change of the required stimulus near fs/2.
     - A dithered stimulus and smaller skew sets would meet the sweep limit
       near fs/2 while the design misses it for the required stimulus.
     - medium
     - The stimulus stays as required, and the sweep points that miss are
       listed as misses with their figures.
     - sweep_ci_k249_s00 to s03, and make sweep outside CI (the tables of
       sets s00 to s03 in dv/sweep, made on tree 3d7b1a0).
   * - G8
     - Six trim rules could be read two ways.
     - SINCE after a blocked move, SINCE with trim off, the COUNT of the first
       track commit, the end-stop flag of a jump cut to zero, which skew the
       handoff check compares, and the TRIM_STAT flags at a load or drift
       commit.
     - low
     - Each is stated once in the Trim handoff section of the specification.
     - trim_end_stop_m4, trim_acquire_endstop_wait_m4, trim_track_latch_k249_m4,
       trim_count_zero_m4 (track with trim moves off, then the first moves)
       and the handoff check of every case that moves a code.
   * - H1
     - Off closed the estimator clock before the last cycles of the window
       that it cut reached the tap.
     - With M = 4 and L = 1024, off requested at the boundary after an
       estimation block leaves about 18 window cycles short of the tap. Their
       partial sums stay in the accumulators, and RESULT_CNT of the first
       estimation block after off reads 2030 after track and 2012 after
       acquire, against 1024.
     - high
     - The sequencer keeps the estimator clock open for COMMIT_CYCLE + 1
       clock cycles after every estimation block, counted apart from the
       block timer, whatever the next mode. The specification states that
       the sums of a window cut by off are cleared and never used.
     - seq_off_block_end_m4, seq_off_acquire_end_m4, the order proof
       (a_clock_for_work, now with off blocks) and the assertion
       a_drain_open of mth_pwrseq.
   * - H2
     - A reset DET_THR of zero left a clean tone at a critical frequency
       unguarded.
     - With every register at reset, a tone at fs/8 on M = 4 (k = 1) in
       acquire ended at 7.66 dB against a bypass SNDR of 46.09 dB
       (guard_fs8_acquire_reset_m4), and a clean tone at fs/16 on M = 8 ended
       at 7.08 dB against 72.23 dB (guard_fs16_reset_default). Each channel
       samples the tone at its own fixed phase, so the gain loop equalized
       the channel powers.
     - high
     - DET_THR resets to 1024 (ρ = 1/64). A clean tone at any critical
       frequency reads about 2^16 and white noise 2^17/(M·L), as the
       specification gives under Freeze checks.
     - guard_fs8_acquire_reset_m4 and guard_fs16_reset_default (full suite),
       regs_reset_default, regs_reset_loops_m4, est_five_tone_m4,
       est_five_tone_ofs_m4 and the sweep_ci cases (no false freeze).
   * - H3
     - A skew loop that reads the wrong sign above the differentiator band
       runs away, and no rule of the handoff stops it.
     - trim_track_noise_k252_s07 (252/512 fs, 0.5 LSB of noise, set s07,
       μ = 1/32, 120 track blocks): channels 2 and 3 reach code −64 in
       acquire, the loop states of channels 3 and 4 saturate, channel 4 walks
       one code every four track blocks, and the output ends 15.6 dB below its
       bypass SNDR. The double model runs away on sets s07, s09 and s12 with
       this stimulus.
     - high
     - Runaway stop: a proposed loop state past RUN_LIM (96 trim LSBs) with
       TRIM_EN set writes zero skew to channels 2 to M and freezes the skew
       loop until the next acquire entry or factory load (SEQ_STATUS.STOP).
       The case ends at 23.11 dB on tree 3d7b1a0, 0.01 dB below bypass, and
       stays listed.
       A code can still reach an end stop before the stop acts, and a code
       that walks in track with a small Δt is not stopped (double model,
       251/512, set s11 with noise, 11.4 dB below bypass). The stop was later
       specified again to fix H4 to H12.
     - trim_track_noise_k252_s07 (full suite) and unit_guard_m4, _m8 and
       _m16 (runaway events, the stop and its clears).
   * - H4
     - The runaway stop latches, so skew calibration stays off after the tone
       leaves the band.
     - Set s07 at 252/512 stops in track, then the input moves to 97/512. STOP
       clears only at reset, a factory load or an acquire entry, so the loop
       stays frozen and the output stays near 31 dB against 65 to 74 dB with a
       running loop. IRQ_EN resets to zero, so no interrupt tells software.
     - high
     - A stop lasts STOP_HOLD·2^exp estimation commits, the exponent doubling
       up to STOP_CAP and clearing after STOP_CLEAN clean commits, and the loop
       then adapts again from zero relative correction (I1, I5). With
       STOP_SIG not zero the stop now also waits for a change of the input
       (J1 to J16).
     - guard_stop_release_s07 (full suite, the failing case with the tone
       moved to 97/512 and no register write), regs_stop_length_m4 and
       unit_guard_m4, _m8 and _m16.
   * - H5
     - The stop is not checked with trim moves off, which is the reset state.
     - At 252/512 with TRIM_EN clear, sets s01 and s03 saturate the digital Δt
       (DTSAT) at μ = 1/64 and nothing fires.
     - high
     - The check runs at every commit in which the skew loop adapts. With
       TRIM_EN clear the event keeps the codes and writes the zero relative
       state, and a saturated proposed state is an event of its own (I2).
     - guard_stop_trim_off_k252_s01 and guard_stop_trim_off_k252_s03.
   * - H6
     - A stopped acquire never times out.
     - A runaway in the acquire skew phase freezes every later commit. The
       phase counter counts only adapting commits, so neither TSKEW nor TOUT is
       set and AUTO never enters track.
     - medium
     - A stopped commit advances the skew phase counter, and AUTO enters track
       when the offset and gain loops are settled and the skew loop is settled
       or stopped.
     - seq_stop_auto_track_m4 and seq_stop_timeout_m4.
   * - H7
     - The order of the stop and its clear at the first commit of an acquire
       entry is not stated.
     - Acquire requested from track, with the last track block proposing 97
       trim LSBs: that commit is both a runaway event and the acquire-entry
       commit that clears STOP.
     - medium
     - The event writes its set, sets the STOP cause and counts, and the
       acquire entry then clears the counter, the exponent and the clean count.
       The interface specification lists the collision.
     - seq_stop_acquire_entry_m4 and unit_guard_m4.
   * - H8
     - The stop can fire on a right-signed loop in the few-tap builds.
     - M = 8 with 15 taps at 252/512 (g = 0.193) with skews up to 20 trim LSBs
       settles channel 5 at 104 trim LSBs, past the fixed limit of 96, for
       example after a digital-only acquisition when software then sets
       TRIM_EN.
     - medium
     - RUN_LIM is a field of RUN_CFG whose reset depends on the taps, first
       about 1.1 times τ/g at 252/512 for a relative skew of 0.04 T and, after
       I3, about 1.24 times (120 for 15 taps, 104 for 23, 88 for 31).
     - guard_stop_right_sign_m8_t15, regs_reset_default and
       regs_stop_length_m4 (reset reads), and the header check.
   * - H9
     - A code walk or an end stop can escape the stop while Δt stays small.
     - 251/512, set s11 with 0.5 LSB of noise (double model): the codes walk to
       38 and 54 and the output ends 11.4 dB below bypass with no event. With
       STEP_LIM of one trim LSB and TRIM_COUNT 1 a wrong-signed channel walks
       to its end stop one code a commit.
     - medium
     - The check judges w_c, the static skew of each channel relative to
       channel 1, which a trim move leaves unchanged and a walk moves by one
       trim LSB a move.
     - guard_stop_code_walk_m4, trim_track_noise_k251_s11 (full suite) and
       unit_guard_m4.
   * - H10
     - Zero skew leaves channel 1's code, so the relative skew is not zero.
     - A factory load sets every code to −30. A runaway then writes code 0 to
       channels 2 to M while channel 1 keeps −30, a relative skew of 0.059 T,
       which puts the output near 21 dB, below bypass.
     - medium
     - With TRIM_EN set an event writes channel 1's code and loop state to
       channels 2 to M.
     - guard_stop_relative_m4 and unit_guard_m4.
   * - H11
     - The register outcomes at a runaway commit are not all stated.
     - A clamped step that takes state_p to 96.5 trim LSBs: CLAMP_STAT.CLAMP,
       COUNT0.CLMP, the CLAMP cause, FREEZE_STAT.ADAPT and COUNT1.MOVE are not
       given, nor STOP after a load that collides with the event.
     - low
     - The specification gives a table of the registers of a runaway commit,
       and the interface specification the collisions with a load and CMD.CLR.
     - regs_stop_commit_m4.
   * - H12
     - IRQ_RAW.ROLL does not tell a runaway from a drift rollback.
     - An acquire entry can clear STOP before the handler reads it, so a
       handler that sees ROLL cannot tell which event it was.
     - low
     - IRQ_RAW bit 9 (STOP) is set by a runaway event and ROLL by a drift
       event only, and STOP_STAT.RUNS counts the events.
     - regs_stop_irq_m4.
   * - H13
     - Two statements of the specification gave the Δt range without the stop.
     - The End stops and Track sections said Δt keeps the rest up to its
       saturation at ±128 trim LSBs.
     - low
     - Both sections now say that the runaway stop acts first, once the whole
       correction of a channel relative to channel 1 passes RUN_LIM. The
       first text gave ±96 trim LSBs with TRIM_EN set, which H5 and H8
       replaced.
     - guard_stop_code_walk_m4 (trim moves on) and
       guard_stop_trim_off_k252_s01 and _s03 (trim moves off), in which the
       stop acts and DTSAT is never set.
   * - I1
     - A slow runaway cleared the back-off exponent before it fired, so the
       stops never grew.
     - With the clean count raised at every adapting commit, a code that walks
       one LSB every four commits needs about 360 commits to pass a RUN_LIM of
       96, and the exponent clears at the 255th, so every stop lasts 64
       commits and the loop runs away more than 80 % of the time.
     - high
     - Only a commit with no code move and every \|w_c\| at or below half of
       RUN_LIM counts as clean, and any other adapting commit clears the
       count.
     - unit_guard_m4, _m8 and _m16 (directed clean-count checks) and
       regs_stop_length_m4.
   * - I2
     - With TRIM_EN clear and codes that software loaded apart, the state
       saturated before w_c reached RUN_LIM.
     - code_2 = +40 against code_1 = 0: channel 2's state stops at 2^23 − 1,
       where w_2 is 88 trim LSBs, below a RUN_LIM of 96, so no event occurs
       and the wrong correction stays.
     - high
     - A proposed state at its saturation is a runaway event too.
     - unit_guard_m4, _m8 and _m16.
   * - I3
     - A right-signed loop could pass the reset RUN_LIM on builds whose taps
       the table did not list.
     - The limits were chosen for 15, 23 and 31 taps. For 27 taps (g = 0.268)
       a relative skew of 0.04 T settles at 76.4 trim LSBs against 80.
     - medium
     - RUN_LIM resets by a table of every tap count from 15 to 31, about 1.1
       times τ/g, and the specification states the 0.04 T range it assumes.
     - regs_header_check (every tap count), regs_reset_default and
       guard_stop_right_sign_m8_t15.
   * - I4
     - With TRIM_EN clear, the zero relative write can itself saturate.
     - state_1 near +128 trim LSBs, code_1 = −64 and code_2 = +63: the written
       state clips and the next adapting commit fires again.
     - low
     - The specification states the range that software owning the codes must
       keep, and that outside it the stops repeat with their back-off.
     - guard_stop_range_repeat_m4: channel 1 loaded at code −64 with 100
       trim LSBs of state, channel 2 at code 63, TRIM_EN clear and STOP_SIG
       0. The zero relative write saturates channel 2 at 2^23 − 1 with no
       code moved, and the events come at the commits on track blocks 0, 3,
       8, 17 and 34, with stops of 2, 4, 8, 16 and 32 commits.
   * - I5
     - A stop could last longer than STOP_HOLD·2^STOP_CAP.
     - STOP_CAP lowered below the exponent, or events under a STOP_HOLD of
       zero raising the exponent, gave a stop of 1024 commits under a cap of
       128.
     - low
     - The stop takes STOP_HOLD·2^min(exp, STOP_CAP), and the exponent does
       not advance while STOP_HOLD is zero.
     - regs_stop_length_m4 and unit_guard_m4.
   * - I6
     - It was not stated whether a stopped commit that is also frozen for
       another reason advances the phase counter.
     - A quiet block during a stop in the acquire skew phase.
     - low
     - A stopped commit advances it whatever its other reasons.
     - seq_stop_timeout_m4.
   * - I7
     - The commit-time rule for STOP_STAT and CMD.CLR disagreed.
     - CMD.CLR in block cycle 100, and CMD.CLR in cycle 318 of a runaway commit.
     - low
     - CMD.CLR clears the counters and RUNS in its own cycle, and at the
       collision RUNS reads 1 while COUNT and EXP take the commit's values.
     - unit_regs_status_m4 and _m8 (CMD.CLR in the cycle of a runaway commit,
       and at the counters' limits) and regs_stop_length_m4 (CMD.CLR away
       from a commit clears RUNS).
   * - J1
     - The reference signature could come from a commit on another input
       than the one that ran away.
     - A stop of 8 commits in track with DUTY 0 on a tone at 301/4096 fs
       (σ = −86) skips its first stopped commit, and the next block is
       quiet. A tone at 97/512 fs (σ = 50) then arrives during the back-off,
       and its first signature commit becomes the reference, so the stop
       waits on the new input as if it were the one that ran away.
     - high
     - σ_ref is taken only at the first stopped commit after the event, whose
       block was measured wholly with the event's set. When that commit is
       not a signature commit the reference stays clear for the rest of the
       stop, and the stop ends at its counter.
     - guard_stop_wait_gap_m4 (the new tone during the back-off ends the stop
       at its counter, and after a gap past the back-off at its fourth
       block), guard_stop_wait_back_off_m4 (the reference from the first
       stopped commit with DUTY 0 and 1, none from later quiet commits, and a
       quiet first commit that leaves it clear), guard_stop_wait_quiet_m4 and
       unit_guard_m4, _m8 and _m16.
   * - J2
     - Persistent clipping leaves a stop without signature commits.
     - The clipped reason freezes only the offset and gain loops, so the skew
       loop can run away under persistent clipping. No stopped commit then
       reads σ, and a stop that waits for a change of σ never ends.
     - medium
     - A clipped block is not a signature commit, so the first stopped commit
       leaves the reference clear and the stop ends at its counter, as with
       STOP_SIG zero. The specification states it.
     - unit_guard_m4, _m8 and _m16 (a clipped first stopped commit, then the
       end at the counter), guard_stop_wait_back_off_m4 (the same with a
       quiet first commit) and guard_stop_wait_quiet_m4 (a clipped block
       counts no change). guard_stop_clip_m4 runs away under persistent
       clipping at the top level, and the counter ends the stop.
   * - J3
     - The log of the first proposal needed a divider or a wide search.
     - A log of \|R'ss\|/Q_1 as fine as the compare needs takes a divider or
       a wide search in every block, and the linear six-bit mantissa of the
       first text read a quarter-bin move at 252/512 (12/64 octave) as 8.2 to
       16.5 units.
     - low
     - λ(x) = 64·e + LOG[f], with e the position of the leading one, f the
       six bits below it and LOG a 64-entry constant table generated beside
       RECIP (rtl/mth_solve_tab_pkg.sv by scripts/gen_solve_tables.py).
       σ = λ(\|R'ss\|) − λ(Q_1) is within 3 units of 64·log2 of the ratio at
       any level.
     - unit_guard_m4, _m8 and _m16 (LOG against its definition, σ for every
       mantissa and over many levels), model_check (LOG, λ and σ against a
       double reference) and guard_stop_wait_level_m4 (σ at −86 to −84 over
       19 dB of level).
   * - J4
     - Noise of σ from block to block could end a stop on a stationary input.
     - White noise varies σ by 2 to 4 units from block to block at L = 1024.
       With the earlier reset STOP_SIG of 8 and one signature commit past it, a
       stop on a stationary noisy tone can end, and the loop then runs away
       again.
     - high
     - STOP_SIG resets to 16, and a change is four signature commits in a row
       past the reference. For a Gaussian spread of 4 units a false change
       then comes about once in 60,000 signature commits.
     - guard_stop_wait_stationary_s07 (full suite), regs_stop_wait_m4 (an
       unchanged tone keeps the stop waiting at COUNT 0),
       guard_stop_wait_run_m4 (four in a row, a quiet block keeps the count
       and a block of the old tone clears it) and unit_guard_m4, _m8 and
       _m16.
   * - J5
     - Slow drift of the analog skew moves σ near fs/2.
     - Near fs/2 a drift of about 0.7 trim LSB in r₃ − r₁ moves σ by 8 units,
       so over a long stop a slow drift passes STOP_SIG against a reference
       held from the event and ends the stop on a stationary tone.
     - medium
     - σ_ref takes σ at every signature commit within STOP_SIG of it, so the
       reference follows slow changes and only a larger step counts.
     - guard_stop_wait_glide_m4 (a tone that moves σ by 6 to 11 units a
       block, 72 in all, keeps the stop waiting, and a step then ends it) and
       unit_guard_m4, _m8 and _m16. No case drifts the plant skew itself.
   * - J6
     - A stop that ends in track fights a small drift limit.
     - With DRIFT_LIM set, the loop restarts from zero relative correction
       when the stop ends, so the static skew moves by up to the relative
       skew before the loop settles. A DRIFT_LIM below that rolls the loop
       back to the event's set at every window.
     - medium
     - None. DRIFT_LIM is off at reset, and the specification states the
       effect.
     - guard_stop_drift_lim_s07 (DRIFT_LIM of 4 trim LSBs set during a
       stop of set s07, which ends on a move to 97/512, after which the loop
       is rolled back and held every 14 blocks, 0.35 dB below its bypass
       SNDR)
   * - J7
     - STOP_SIG or RUN_LIM set to zero could leave a wait that never ends.
     - A stop waits at COUNT 0 on an unchanged tone, and software writes
       STOP_SIG 0 or RUN_LIM 0. Only a change of σ cleared the wait flag, so
       the skew loop stayed stopped with the release or the check turned off.
     - low
     - At a zero counter the wait flag clears and the stop ends when the
       block's STOP_SIG or RUN_LIM is zero.
     - regs_stop_wait_zero_m4 (both writes at COUNT 0, and STOP_SIG 0 during
       the back-off ending the stop at its counter) and unit_guard_m4, _m8
       and _m16.
   * - J8
     - The phase timeout text was ambiguous about which commits count.
     - A factory load or rollback commit in an acquire phase. One sentence
       advanced the phase counter at every commit after an estimation block,
       and another said that such a commit advances no phase counter.
     - low
     - The sentence now excepts a commit that takes a factory load or a
       rollback.
     - unit_pwrseq_m4 and _m8, and seq_clip_acquire_m4 (no count for a load
       commit or for the entry commit of an acquire request from acquire).
   * - J9
     - The compare that sets a phase timeout was ambiguous.
     - A counter held at 0xFFFF with TIMEOUT 0xFFFF, and a TIMEOUT lowered
       below the counter. The text set the flag when the counter reaches
       TIMEOUT, which a compare of at least TIMEOUT meets at every later
       commit in both cases.
     - low
     - The flag and the TIMEOUT cause are set at the commit whose increment
       takes the counter to TIMEOUT, when the loop is not settled after that
       commit's window. A saturated counter does not reach a TIMEOUT again,
       and a TIMEOUT lowered below the counter is not reached in that phase.
     - unit_pwrseq_m4 and _m8, seq_tout_quiet_m4 and seq_tout_det_m4 (the
       flag at the TIMEOUT-th counted commit and not at the one before).
   * - J10
     - Counting only unfrozen commits (B3) let a frozen acquire phase last
       for ever without a timeout.
     - Under persistent clipping every acquire commit freezes the offset loop
       as clipped, so the offset phase counter never advances and neither
       TOFS nor TOUT is raised. A quiet input or a critical-frequency tone
       does the same in any phase, and software is not told.
     - medium
     - Every acquire commit after an estimation block advances the phase
       counter, frozen ones included, except one that takes a factory load
       or a rollback and the first commit after an acquire entry. A timeout
       raises its flag and interrupt and stays in the phase, and track still
       needs all three loops settled.
     - seq_clip_acquire_m4 (clipped), seq_tout_quiet_m4 (quiet),
       seq_tout_det_m4 (det_odd) and plan_quiet_start.
   * - J11
     - The status of a stop that ends at its counter was not stated.
     - A stop with STOP_SIG zero. The text did not say whether STOP_STAT.WAIT
       sets at the event, or what SEQ_STATUS.STOP reads once the counter is
       zero.
     - low
     - The wait flag sets only when STOP_SIG and the new counter are both not
       zero, SEQ_STATUS.STOP shows a counter that is not zero or the wait
       flag, and RUN_CFG.SIG says that a stop with SIG zero ends at its
       counter.
     - regs_stop_length_m4 (every stop with STOP_SIG 0 and WAIT clear) and
       regs_stop_wait_m4 (its STOP_SIG 0 stop).
   * - J12
     - The I4 text did not cover a STOP_SIG other than zero.
     - state_1 near +128 trim LSBs, code_1 = −64 and code_2 = +63 with
       TRIM_EN clear and the reset STOP_SIG. The written state clips, and the
       text said that the next adapting commit fires again, while the stop
       now waits and no commit adapts on an unchanged input.
     - low
     - The specification states that with STOP_SIG not zero the loop waits at
       that set until the input changes.
     - guard_stop_range_wait_m4: the loads of guard_stop_range_repeat_m4
       with RUN_CFG at reset. After the one event the stop waits at COUNT 0
       with WAIT set on the unchanged tone, and when the tone moves from
       97/512 to 37/512 the fourth block ends the stop and the next adapting
       commit raises the second event, with a stop of 128 and WAIT.
   * - J13
     - The reference skipped the first stopped commit when its block had
       started before the event was committed.
     - In acquire, and in track with DUTY 0, the first stopped commit reports
       on the block in which the event was committed. The commit frame (at
       most block frame 767, cycle 383) comes before that block's window
       starts at cycle G = 512, so the block was measured wholly with the
       event's set, and the skip only moved the reference to a later commit,
       which can be on another input (J1).
     - low
     - The skip is removed.
     - guard_stop_wait_back_off_m4 and regs_stop_wait_m4 (the reference from
       the block in which the event was committed), and unit_guard_m4, _m8
       and _m16.
   * - J14
     - RUN_CFG.SIG and STOP_STAT.WAIT lacked reset values and access.
     - The register tables did not give them, so a reset read of RUN_CFG and
       a write to STOP_STAT had no expected value.
     - low
     - The register map gives SIG (bits 23:19, reset 16) and WAIT (bit 15,
       reset 0, read-only), and the register list and the CMD.CLR collision
       name WAIT.
     - regs_reset_default (RUN_CFG at reset, every RUN_CFG bit writable,
       STOP_STAT read-only) and regs_header_check.
   * - J15
     - The reset trim latency of zero was below the causal minimum.
     - With CONFIG.TLAT at its reset of 0 the commit frame is block frame 640,
       but a code change reaches the ingress output at least
       2·(2 + max DLY) frames after the code appears, 4 with every DLY zero.
       The digital Δt then changes at least four frames before the analog
       move lands, which no DAC can match.
     - medium
     - The block uses TRIM_LAT = max(CONFIG.TLAT, 2·(2 + max DLY)), so the
       reset latency is 4 frames and the reset commit frame is block frame
       644. CONFIG.TLAT reads back as written.
     - trim_tlat_zero_m4 (CONFIG.TLAT 0, a floor of 4) and
       trim_tlat_dly_default (CONFIG.TLAT 3 with a lane delay of 3, a floor
       of 10).
   * - J16
     - The level loops moved σ past a fixed reference on a stationary tone.
     - After an event of set s07 at 252/512 the gain loop settles again over
       about ten blocks and moves σ by 31 in steps of 12 and less. The steps
       add up past STOP_SIG, so against a reference held from the first
       stopped commit the stop ended on an unchanged tone.
     - high
     - The reference follows every step up to STOP_SIG (the fix of J5), so
       these steps are followed and the stop keeps waiting.
     - guard_stop_wait_stationary_s07 and guard_stop_release_s07 (both full
       suite).
   * - J17
     - The specification said that a tone within half a bin of the mirror
       4/512 keeps a stop waiting when \|r₃ − r₁\| is below about 1.4 trim
       LSB.
     - Set s09 (r₃ − r₁ = −1.21 trim LSB) waits at 252/512 with σ = −478.
       At 4/512 σ reads −492 and the stop waits, but at 30/4096, a quarter
       of a bin below the mirror, σ reads −505, past STOP_SIG, and the stop
       ends. Half a bin moves σ by about 22, which alone is past STOP_SIG.
     - low
     - The specification now says that the mirror itself keeps the stop
       waiting and that a tone off the mirror moves σ by about 46 units a
       bin, which can end the stop. The block and the model were right.
     - guard_stop_mirror_s09 and guard_stop_mirror_quarter_bin_s09.
   * - K1
     - A reference that follows the lowest figure locks onto block-to-block
       noise.
     - A noise-like input at L = 1024 with zero skew: V spreads by about
       4 units from block to block, V_ref follows the lowest V plus
       QUAL_LIM, and a check against it fires after some hundreds to
       thousands of blocks and throws a good calibration away.
     - medium
     - An event needs two checked commits over the limit in a row, or one
       at twice the limit. A later finding (L1) made any event go back to
       the best set, so a false event costs a pause and no calibration.
       The specification gives the false-event rates at L = 1024 and the
       reset L.
     - model_check and unit_guard_m4, _m8 and _m16 (two in a row and the
       single test), and guard_quality_noise_l1024_m4 (full suite): Gaussian
       noise at L = 1024 with zero skew and STOP_HOLD 0 gave 27 quality
       events in 5173 checked commits (1 in 192) over 5200 track blocks,
       within the case's bound of 8 to 32 for a rate of 1 in 260. The σ of V
       was 4.1 units.
   * - K2
     - The reference is not tied to the input frequency.
     - A loop settled at 252/512 (V = −427) and a tone that then moves to
       251/512 (V = −386) raise an event, and the calibration was thrown
       away for the back-off.
     - medium
     - See L1. The event now writes the best set, so the loop keeps its
       calibration and takes a new reference during the stop.
     - guard_quality_input_change_s07 (the move back from 252/512 to 97/512
       raises a quality event that returns to the calibrated set).
   * - K3
     - A change of the input level moves V.
     - A tone at 252/512 with 0.5 LSB of noise falling from −20 to −40 dBFS
       moves V from −427 to −352, because noise and offsets do not scale
       with Q_1.
     - medium
     - The level test: a block whose λ(Q_1) is more than 64 from the level
       at the reference is skipped, and the fourth in a row takes a new
       reference (changed again by L3).
     - guard_quality_level_m4.
   * - K4
     - U saturated at 48 bits.
     - M = 8, L = 2^16 and a tone at −1 dBFS reach 2^47, and V then reads
       low.
     - medium
     - U is 56 bits, which it cannot exceed (at most M·L·2^32 ≤ 2^52).
     - unit_xcorr_solve_m4, _m8 and _m16 (a U at its largest).
   * - K5
     - A window of ACQ_WAIT commits after an acquire jump is too short for
       a loop that reads the right sign above the band.
     - 252/512 with μ = 1/64, STEP_LIM 2 trim LSBs and ACQ_WAIT 16: the
       first jump overshoots to residuals of about 21 trim LSBs, and the
       loop recovers by at most 0.58 trim LSB a commit, so it is still
       worse than its reference at the first check and the bracket never
       finishes.
     - medium
     - No check after the first jump of an acquire skew phase, and the
       acquire skew phase is not held to the bypass quality. The check acts
       again from the first track commit against the reference from before
       the first jump.
     - guard_quality_right_sign_k249_s01 (no event with acquire jumps) and
       guard_quality_before_event_s07 (the event at the first track commit).
   * - K6
     - A drift rollback became a runaway stop.
     - DRIFT_LIM set and a stop that ends in track: the rollback returns to
       the event's set at every window, and against the improved reference
       each rolled-back block raised an event.
     - medium
     - A drift event clears the reference.
     - model_check, unit_guard_m4, _m8 and _m16, and
       guard_quality_drift_lim_s07 (full suite): after the stop of set s07
       ends on a tone at 240/512 with DRIFT_LIM 14 trim LSBs, the loop lowers
       the reference from −146 to −160 before the drift event, the blocks
       after the hold read −147 and −149, and no quality event follows. The
       rollback repeats every 17 blocks with ROLL only.
   * - K7
     - Clipping turned the check off while the skew loop went on.
     - A tone just over range at 252/512 on a wrong-signed set: clipping
       froze only the level loops, a clipped block was never checked, and
       the stop ended at its counter.
     - high
     - Clipping freezes the skew loop as well (see L2).
     - guard_stop_clip_m4 (no event under clipping, a limit event once the
       tone drops to half scale), seq_clip_acquire_m4 and
       guard_overrange_burst.
   * - K8
     - U weights slow skew patterns weakly.
     - U weights image k by 4·sin²(πk/M). Drifting from a bypass set along
       the k = 1 pattern, the last block before an event is 0.5 to 3.1 dB
       below bypass at M = 4, 2.0 to 3.4 dB at M = 8 and 5.5 to 7.5 dB at
       M = 16.
     - medium
     - None. The specification states the bound for each M, and the limit
       test stays the backstop.
     - guard_quality_k1_drift_default: on M = 8 at 252/512 the plant's
       skews drift from a bypass set by 0.001 T a block along the k = 1
       pattern while STEP_LIM 1 holds the loop, and the event comes at a
       block 2.65 dB below bypass. M = 16 is not run.
   * - K9
     - The text claimed that a second run ends after one adapting commit.
     - The first commit after a stop measures the stop's set and cannot
       fire. With STEP_LIM 2 trim LSBs a wrong-signed retry is caught after
       3 to 41 checks, depending on how many channels read the wrong sign.
     - low
     - The specification gives the real bound (at least one estimation
       interval, longer when the first wrong steps are small), and the
       README lists the windows that a retry loses.
     - guard_quality_retry_s07 (full suite).
   * - K10
     - QUAL_LIM 16 was said to be about 1.5 dB of U; it is 0.75 dB.
     - 16/64 octave of U is 10·log10(2^0.25) = 0.75 dB.
     - low
     - The text was corrected, and the reset value is now 8.
     - regs_reset_default (QUAL_CFG at reset).
   * - K11
     - A sentence still gave the old reset STOP_SIG.
     - The noise paragraph of Release said "the reset STOP_SIG of 16" when
       the first version reset it to 0.
     - low
     - Corrected. STOP_SIG resets to 16 again (L5).
     - regs_reset_default.
   * - L1
     - The check read any change of the input as a loss of quality.
     - The five-tone set with the tone at 937/2048 switched off moves V
       from 182 to 202 with the skew correct, and the event wrote zero
       relative correction, so the SFDR fell from about 85 dB to 26.4 dB
       for the back-off and the codes had to walk back.
     - medium
     - The guard keeps a quality snapshot, the set of the figure that last
       took or lowered the reference, and a quality event alone writes it.
       The output then goes back to the best set it had, which is a
       correction of the hardware whatever the input. A limit event still
       writes zero relative correction.
     - guard_quality_input_change_s07, model_check, unit_guard_m4, _m8 and
       _m16, and the guard proof of make formal (the set that a quality
       event alone writes).
   * - L2
     - Clipping and overrange bias V upward.
     - A tone at 252/512 rising 0.2 dB over range moves V by +41 while
       λ(Q_1) falls by 33, because the pairs that survive favour the low
       part of the envelope.
     - medium
     - A clipped block is not a quality block, and clipping freezes the
       skew loop as well, so no run goes unchecked under it.
     - guard_stop_clip_m4 and seq_clip_acquire_m4.
   * - L3
     - A level move re-based the reference at a degraded set.
     - Input whose level steps by more than 3 dB every few commits while a
       wrong-signed loop runs: every step took a new reference at the
       degraded figure, and the run reached RUN_LIM.
     - medium
     - A level move is skipped, and only the fourth in a row takes a new
       reference. Input whose level moves at least every fourth quality
       block leaves the check blind, which the specification states, and
       the limit test is the backstop.
     - guard_quality_level_m4 (three level moves, then the reference taken
       at the fourth).
   * - L4
     - In track V depends on the tone's phase near (2j+1)·fs/(4M).
     - M = 4, L = 1024, track, a tone at fs/16 + fs/(32L) with zero skew:
       V reads 231, 277, 314 and 221 in turn, because each half window
       holds one group.
     - medium
     - None in the hardware. Such an event now writes the best set (L1),
       so it costs a pause and no calibration. The band first stated,
       about ±0.2·fs/L, was too narrow (M1).
     - guard_quality_phase_fs16_m4, a known failure: V reads 231 and then
       285, and the quality event goes back to the zero set, but the gain
       loop, which the stop does not pause, reads the same phase-dependent
       statistics and swings the gains between 0.53 and 1.11, so the output
       falls to 15.89 dB against a bypass of 73.13 dB.
   * - L5
     - With QUAL_LIM 0 and STOP_SIG 0 a runaway repeats.
     - The first version reset STOP_SIG to 0, so with the check off every
       limit stop ended at its counter and the loop ran away again.
     - medium
     - STOP_SIG resets to 16 again, and only a stop after a limit event
       waits for a change of the input. A stop after a quality event alone
       ends at its counter.
     - guard_quality_off_s07 and guard_stop_wait_stationary_s07 (full
       suite).
   * - L6
     - The exponent never cleared for a loop that reads the right sign
       above the band.
     - TRIM_EN clear, 31 taps, 252/512, a relative skew of 20.48 trim LSBs:
       the loop settles at \|w\| = 71 trim LSBs, above RUN_LIM/2 = 44, so the
       clean count cleared at every commit.
     - medium
     - A checked commit that is not over also counts as clean.
     - model_check (a clean-count loop that clears the exponent with the
       check on and keeps it with the check off) and unit_guard_m4, _m8 and
       _m16.
   * - L7
     - The common DC moves V.
     - 252/512 at −12 dBFS with a common DC going from 2 to 6 LSB raises V
       by 30, because the offset loop removes only the differences to
       channel 1.
     - medium
     - None in the hardware. The event writes the best set (L1). The
       specification states it.
     - guard_quality_dc_move_m4: V rises by 30 when the common DC of a
       tone at 252/512 and −12 dBFS moves from 2 to 6 LSBs, the quality
       event goes back to the set of the first track block, and the output
       reads 63.53 dB against a bypass of 62.47 dB.
   * - L8
     - On M = 4 a set with the bypass figure can be 3 dB worse.
     - A bypass residual of pure k = 2 against one with k = 1 and 3 energy
       of 1.9 gives a lower V with an SNDR 2.8 dB below bypass.
     - low
     - The specification states the bound of 10·log10 2 on M = 4.
     - guard_quality_pattern_m4: with the loop held by STEP_LIM 1 the plant
       changes from a k = 2 residual to one at k = 1 and 3 with 1.9 times
       its energy, which reads 2 units lower V and 27.40 dB against 30.17 dB
       with no event, and a k = 2 residual of the same SNDR raises one.
   * - M1
     - In track a tone near (2j+1)·fs/(4M) pulls the gain and skew loops.
     - Each half of the track window holds one group, and a tone x·fs/L
       from fs/16 on M = 4 turns by 16πx between the halves, so the y² and
       product terms that cancel at fs/16 itself leave a pattern across the
       channels of relative size 2·sin²(8πx)/(16πx). Calibrated at 97/512
       and then moved to fs/16 + fs/(32L) in track at DUTY 4, the output
       reads 11.42 dB against a bypass of 37.75 dB.
     - high
     - None in release 1.0. The alternating window that was tried moves
       the loss to other offsets (see Probes of the release). HOLD keeps the
       calibration while such a tone is present.
     - guard_track_band_fs16_m4, guard_track_band_sweep_m4,
       guard_track_band_fs32_default and guard_track_band_kgain15_m4 (full
       suite) and guard_quality_phase_fs16_m4 (ci suite), known failures for
       their bypass margin, and guard_track_band_hold_m4 (full suite, hold
       keeps 72.04 dB).
   * - M2
     - Gains that the correction raises can freeze every loop for good.
     - After M1 has raised the gains of channels 2 to 4 to 1.20, 1.34 and
       1.19, a tone at 0.9 of full scale saturates the output, the clipped
       and quiet reasons freeze every loop with those gains, and the output
       stays at 21.11 dB against a bypass of 37.75 dB while the tone lasts.
     - high
     - None in release 1.0. Saturation that the correction causes should
       not count as clipping, or should roll the bank back to its snapshot.
     - guard_track_band_clip_m4 (full suite, a known failure for its bypass
       margin).
   * - M3
     - A strong tone that does not complete whole cycles in the window keeps
       acquire in its offset phase.
     - At L = 1024 a tone at 6209/32768 fs (97/512 fs + fs/32768) swings the
       offsets by about ±5.6 output LSB per block for over 100 blocks. At
       97/512 exactly, or at L = 8192, acquire reaches the skew phase.
     - medium
     - None in release 1.0. The offset phase times out as for any loop that
       does not settle (TOUT). At L = 8192 a tone that does not complete
       whole cycles holds it the same way (M4).
     - seq_offset_noncoherent_m4 (TOFS and TOUT at the 64th counted commit,
       then the next phase) and seq_offset_noncoherent_clean_m4, a known
       failure for its bypass margin (71.28 dB against 73.13 dB), both in
       the full suite.
   * - M4
     - The offset loop learns a tone's leakage into the channel means.
     - A tone that does not complete whole cycles at the channel rate leaves
       a beat of about A·sin(π·frac)/(L·sin πν) in each channel's mean, near
       k·fs/M roughly A/(π·M·x). At k_off 2 the offset step is a quarter of
       the mean difference, so the offsets follow it, and the detectors and
       the quality check do not see it. In track at DUTY 4 the windows start
       at the same tone phase and the bias integrates: 6657/32768 fs on M = 8
       from reset in track reads 57.66 dB against a bypass of 73.13 dB.
     - high
     - None in release 1.0. A freeze of the offset loop when the half sums
       S_c,0 and S_c,1 disagree is the fix we expect, because a real offset
       is the same in both halves and a beat is not.
     - est_track_plain_default, est_track_plain_duty0_default,
       est_track_plain_l8192_default, est_track_plain_m16,
       guard_near_fs4_acquire_m4, guard_near_fs4_acquire_l8192_m4,
       guard_near_fs4_track_m4 and guard_near_fs8_track_m4, in the full
       suite, each a known failure for its bypass margin.
   * - M5
     - M1's pattern reaches mid-band for tones off the grid of fs/(8L).
     - On M = 4 a tone at 3073/32768 fs keeps the offsets within 0.2 LSB,
       but the M1 pattern of about 1/(16πx) ≈ 6·10⁻⁴ moves the gains by up
       to 0.10 % and the skew states by up to 0.0010 T, and the output reads
       65.03 dB against a bypass of 73.13 dB.
     - high
     - None in release 1.0, the same as M1.
     - est_track_plain_m4 (full suite, a known failure for its bypass
       margin).
