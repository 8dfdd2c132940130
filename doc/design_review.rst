Design review
=============

The architecture was reviewed against the requirements before design work,
by working concrete cases through it and keeping only the faults that a case
could show. A second review added six cases, and the changes to the
architecture made while the correction path and the skew loop were built went
through the same kind of review. Every finding is listed here with the fix and
what covers it. Every covering test named here is in the ci suite unless
the row says otherwise.

Severity is high when the case corrupts data, stops calibration or misses a
stated target, medium when it breaks a stated behaviour in a corner, and low
when it costs margin only.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Drift checked on Δt + 1024·code reads a routine trim move (code 28 to
       27, Δt +700 to −324) as 2048 LSBs of drift, so every move rolls back.
     - high
     - Drift is checked on the static skew Δt − 1024·code, which a move leaves
       unchanged.
     - plan_drift_static_skew and the guard unit testbench.
   * - An offset step of −(mean_m − mean_1)·2^−k_off grows a +2 LSB offset by
       12.5 % per block, because the level stage subtracts the offset.
     - high
     - The offset moves by +(mean_m − mean_1)·2^−k_off.
     - plan_offset_convergence.
   * - Even-k critical-frequency detectors read channel means, so an offset
       pattern [0, +6, 0, −6] freezes every block and nothing adapts.
     - high
     - In the offset phase the even-k detectors do not freeze the offset loop.
       The plausibility rule of case 4 of the second review extends this.
     - plan_offset_convergence.
   * - A factory load changed only the current set, so the next drift window
       rolled the bank back to zero forever.
     - high
     - A factory load and every entry into track write current, snapshot and
       window reference together.
     - plan_factory_load_track and the hold_factory cases against the
       model.
   * - Above about 0.47 fs the differentiator gain falls, the loop settles at
       residual/G and the trim rule toggles a code forever.
     - high
     - A move that reverses the previous move is blocked until a hold-off,
       acquire, load or rollback.
     - plan_reverse_move_k249_s00 to s03 pass. At 252/512 the acquire loop
       runs away before track (known failures plan_reverse_move_k252_*).
   * - An 18-bit integrator rounds a five-tone step to zero below a 16 LSB
       residual, which caps SFDR near 84 dB.
     - high
     - The loop state is 24 bits and the skew stage gets the rounded 18-bit Δt.
     - The ``est_*`` cases, whose loop-state reads are compared with the model.
   * - A 23-tap differentiator leaves the five-tone set near −84 dB for one
       channel and −75 dB for three aligned channels.
     - high
     - The M = 4 target build uses 31 taps. The 23-tap figure is reported
       beside it.
     - est_five_tone_m4 (31 taps) and est_five_tone_m4_t23. Both miss
       85 dB without the trim handoff, see the known issues.
   * - The M = 4 build is about 70,000 to 90,000 cells, past the 40,000-cell
       limit for one layout.
     - high
     - make pnr lays out the M = 4 target build unit by unit from one config
       and SDC.
     - make synth MTH_BUILD=m4 measured 237,939 cells, well past the
       architecture's estimate, so mth_correct and mth_deriv are past the limit themselves
       and make pnr has sub-unit tops. make pnr MTH_UNIT=mth_ingress,
       mth_guard_bank and mth_solve were run.
   * - With a rotation, a one-cycle gap zeroes samples of two aligned cycles
       that were marked valid.
     - medium
     - o_valid means every sample of the cycle came from a valid input cycle.
     - gaps_default against the model.
   * - Off gated the block timer and changes waited for a boundary, so off
       could only be left through reset.
     - medium
     - In off the timer stands at a boundary every cycle, so a mode write
       applies two cycles later.
     - regs_collisions_default.
   * - A configuration committed at the boundary between blocks j and j+1
       reached block j's end work.
     - medium
     - The block-end work uses the configuration latched with the block
       (the previous-block copy in ingress).
     - est_config_boundary against the model.
   * - A gain residual δ biases the skew estimate by about δ·cot(ω)/ω.
     - medium
     - The gain carries 22 fractional bits.
     - plan_gain_coupling.
   * - N = M·Γ⁻¹ applied without the 1/M makes the M = 16 loop diverge.
     - low
     - The full scaling, −(N·d)·2^(20 − k − log2 M)/R in Δt LSBs, is
       specified.
     - unit_xcorr_solve_m4, _m8 and _m16, est_single_tone_default and
       est_single_tone_m16.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Track used group 0 only. With M = 4 and a tone at fs/16 every channel's
       y² and every product repeat each cycle and never average, so the gain
       loop drives channel 4 towards 2.6 times its gain and the skew estimate
       is biased. No detector sees it.
     - high
     - The track window accumulates group 0 in its first half and group 1 in
       its second half. The two halves are a quarter period apart at every
       odd multiple of fs/(4M), so the constant terms cancel.
     - est_track_fs16_m4 (skew loop) and plan_gain_track_fs16 (gain loop).
   * - Whole-frame exclusion on overrange removes the phases where y(3) or
       y(4) peak but not their mirror images, so a clipping tone at zero skew
       biases d_1 and d_3 and the loop walks to a −53 dBc spur.
     - high
     - Each correlator has its own exclusion on y(m−1), y(m) and y(m+1), and
       R'ss on y(1) to y(3). The sets are symmetric, so zero skew gives zero
       d_m.
     - est_clip_zero_skew.
   * - A quiet input at start-up lets every phase end on zero steps or a
       timeout, so track starts uncalibrated and the drift limit then rolls
       back every real correction.
     - high
     - Only unfrozen blocks count towards settling and timeout. A timeout
       raises its flag and interrupt and stays in the phase. Track is entered
       only after all three loops have settled.
     - plan_quiet_start.
   * - An offset pattern that appears after a long hold freezes every loop,
       offset included, through the even-k detectors, and nothing clears it.
     - high
     - In every phase the offset loop keeps running under an even-k detection
       while every channel-mean difference is below a programmed largest
       plausible offset error. Above it the offset loop freezes too.
     - plan_offset_plausible.
   * - After a rollback, a window that is half hold and half adaptation stays
       under the drift limit and becomes the snapshot, so the snapshot walks
       away one step per pair of windows.
     - high
     - The drift window restarts when a hold ends and counts only blocks that
       adapt. The snapshot is updated only after a full window of them.
     - plan_snapshot_after_hold.
   * - A synchronous reset does not reach registers behind a closed clock
       gate, so o_trim_code and the bank can keep old values after reset.
     - high
     - Every clock-gate enable is forced high while i_rst_n is low, so one
       reset cycle reaches every register.
     - reset_x2_gated_m4 against the model, and the a_x2_gated assertion.

Review of the changed architecture
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - M = 4 with 31 taps has LAT = 22, so a legal lane delay of 3 puts a
       sample 25 cycles behind its input, past the 24-cycle limit.
     - high
     - Lane delays are clamped to DLY_MAX = min(3, 24 − LAT), which BUILD
       reports.
     - regs_dly_m4, bypass_dly3_m4 and bypass_align_m4.
   * - With per-correlator counts, channel 2 overrange in 60 % of the frames
       of an M = 8 block gives count ratios of 2.5, and a tone near 0.49 fs
       then has a loop eigenvalue of −1.46, so the skew loop diverges.
     - medium
     - The solver gives zero steps when the smallest count is below seven
       eighths of the largest, so the ratio stays within 8/7.
     - unit_xcorr_solve_m4, _m8 and _m16 (count balance cases).
   * - Bypass by identity coefficients made lvl of bypass cycles differ from
       the specification, so x' near a bypass-to-acquire boundary disagreed
       with the model by hundreds of LSBs.
     - medium
     - The specification defines offset 0 and gain 1.0 at the level stage and
       Δt = 0 at the skew stage for bypass cycles.
     - bypass_hold_boundary_default against the model.
   * - The cycle in which a factory load samples the FACT registers and the
       capture cycle were not given, so a FACT write in block cycle 318
       could be read either way.
     - medium
     - FACT is sampled in block cycle 318, and RB and IRQ_RAW.CAPT change at
       the end of cycle 319.
     - regs_collisions_default.
   * - Registered outputs still show traffic in the first cycle of a
       synchronous reset, which the interface text forbade.
     - medium
     - The interface states the outputs from the first reset edge on, and
       only o_pready follows i_rst_n directly.
     - reset_strict_default, reset_traffic_default and the a_reset_outputs
       assertion.
   * - It was not stated whether a commit uses the TRIM_LAT and x'' enable of
       the ending or the new block.
     - medium
     - The commit frame, the x'' enable and load and capture belong to the
       new block. Only μ and the estimation attribute come from the block
       that ended.
     - est_config_boundary and the ``commit_*`` cases against the model.
   * - The trim code direction was not stated, so the drift quantity could
       move on every move.
     - medium
     - A positive code delays sampling, a move of s codes changes Δt by
       +1024·s, and the static skew Δt − 1024·code is invariant.
     - plan_drift_static_skew and make formal (handoff with trim moves).
   * - Off was not carried per aligned cycle, so o_valid around a change into
       or out of off was undefined.
     - low
     - Aligned cycles of an off block are invalid, so o_valid follows the
       block's mode at the output latency.
     - regs_collisions_default and random_default against the model.
   * - At k = 15 a five-tone step rounds to zero below a residual of
       128 Δt LSBs, which leaves a spur near −75 dBc.
     - low
     - None. The default k is 6 and the five-tone figure is run at k = 6. The
       limit is listed among the known issues of the README.
     - Not run.
   * - STATUS.BMODE and CONFIG.X2EN reset values disagreed between the
       interface and the package.
     - low
     - BMODE resets to 1 (bypass) and X2EN is masked by DERIV2.
     - regs_reset_default.
   * - Coefficients change on the commit frame, not at a block boundary.
     - low
     - The specification states that coefficients change only on the commit
       frame in the settle interval, which is the property proved.
     - make formal (commit alignment at M = 4).
   * - The x'' term was added as +½Δt²·x''. The differentiator skips the
       centre sample, so x' and x'' are derivatives at the nominal instant,
       and the added term doubles the channel's own second-order error
       instead of cancelling it. Five tones with digital correction only
       settle at 2.4·10⁻³ T with the term against 1.5·10⁻³ T without it.
     - high
     - The term is subtracted, y = x − Δt·x' − ½Δt²·x'', which settles at
       1.3·10⁻³ T in the same model.
     - Every hold and estimation test compares the output with the model
       sample for sample, and the double-precision model runs the five-tone
       set.


Review of the calibration loops
-------------------------------

The rules for the gain and offset loops, the guard, the trim handoff and
power sequencing were reviewed the same way before their RTL was written.
The reviewer had only the requirements and the changed specification and
interface documents.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Whole-frame exclusion keeps frames whose peaks fall on the outer
       channels. A tone at 373/2048 fs driven 0.17 dB over range on M = 4
       keeps 53 % of the frames and settles channels 2 and 3 at a gain error
       of −13 %.
     - high
     - A clipped reason freezes offset and gain when N < L − L/64.
     - guard_overrange_burst (clipped reason in FREEZE_STAT).
   * - On M = 8 and 16 a −6 dBFS tone at 0.125 fs is an even-k detection
       with mean differences up to 32,768 output LSBs, inside the old
       OFS_PLAUS default of 0xFFFF, so the offset loop learned the tone and
       removed it in about 20 blocks.
     - high
     - OFS_PLAUS resets to 128 output LSBs, and the specification says why
       it must be small.
     - guard_tone_fs8 and plan_offset_plausible.
   * - DET_THR had an LSB of ρ = 1/128, while a critical-frequency tone of
       ρ = 10⁻³ already pulls the skew loop by 1.2·10⁻³ T (−68 dBc). At
       k = M the test was twice as sensitive.
     - high
     - DET_THR is 16 bits with an LSB of ρ = 2^−16, and E_M is halved.
     - guard_tone_fs8 and the model self-check of the detector energy.
   * - At M = 16 one complex MAC needs 256 products after the statistics
       are ready near block cycle 56, past DECIDE_CYCLE = 300. The solver's
       contract said COMMIT_CYCLE − 2.
     - high
     - The detectors use as many MAC lanes as M = 16 needs, and the solver
       and detectors assert completion by DECIDE_CYCLE.
     - The a_results_by_decide assertions in every M = 16 test.
   * - With every guard check off at reset, a constant input with settled
       offsets of [0, +1, −2, +1] output LSBs gives d = [0, −2(D+1)L, 0],
       and channels 2 and 4 walk to ±0.25 T in 16 blocks.
     - high
     - QUIET_THR resets to 256 output LSB² (about −63 dBFS of AC power), so
       a constant input freezes every loop.
     - guard_dc_mid_block and guard_zero_mid_block.
   * - The skew loop counted as settled on its step. With SETTLE_SKEW = 4096
       and a loop gain of 0.031 it settled at a residual of 3.9·10⁻³ T, and a
       step limit below the threshold made every clamped step look settled.
     - medium
     - Steps are scaled by the inverse step size before the compare, a clamp
       clears the skew count, and SETTLE_K = 0 acts as one.
     - est_five_tone_m4 (through the phases into track) and plan_quiet_start.
   * - With HOLD = 0, z_ref was rebased only when a hold ended, so after a
       rollback every later block rolled back again.
     - medium
     - A rollback sets z_ref to the snapshot's static skews and clears the
       window mark.
     - plan_snapshot_after_hold and the guard unit testbench.
   * - The trim logic shared the estimator's clock, so a factory load in
       hold or bypass did not clear its counters or its last move, and the
       move back to the loaded code was blocked as a reverse for ever.
     - medium
     - Trim runs on the guard's clock, which is open from DECIDE_CYCLE to
       COMMIT_CYCLE of every block.
     - plan_factory_load_track.
   * - TRIM_HOLDOFF reset to 255 (never), so after three −1 moves a drift
       reversal left 3072 Δt LSBs in the digital Δt for ever.
     - medium
     - TRIM_HOLDOFF resets to 16 adapting blocks.
     - plan_reverse_move_k249_s00 to s03.
   * - A factory load meeting a drift event, and CMD.CLR meeting a counter
       increment, had no stated outcome.
     - medium
     - Both are rows of the collision table of the interface specification.
     - regs_count_clear_m4 for CMD.CLR. No directed test meets a load with a
       drift event; the guard unit testbench's random blocks may, uncounted.
   * - KGAIN of 0 or 1 gives a gain loop gain of up to 4 or 2, which
       diverges or never shrinks.
     - low
     - A KGAIN write below 2 stores 2.
     - regs_loop_pstrb_default.
   * - Round half up gives the offset loop an asymmetric dead band of −2 to
       +1 output LSBs.
     - low
     - None. The band is 1/8 of an input LSB at 12 bits, and the quiet check
       now covers the constant-input case it fed.
     - Not needed.
   * - The 31-tap differentiator's gain spread over the five tones is 2.3 %,
       not under 1 %, which leaves spurs near −96 dBc for one channel and
       −87 dBc for three aligned channels.
     - low
     - None. The five-tone target is still met, with less margin.
     - est_five_tone_m4.

Closing the loops
-----------------

Running the closed loops over the sweep and the corner cases showed four
faults that no review had found. Each was fixed in the specification first
and then in the RTL and the model.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A single tone at 249/512 or 252/512 fs drives every trim code to an
       end stop and leaves 5 to 12 dB of SNDR, below bypass. The loop settles
       at Δt/g with a differentiator gain g of 0.3 to 0.5 there, so an
       acquire jump overshoots by 1/g, and with a jump at every block the
       analog path has a loop gain of μ·θ/sinθ, 2.2 at 249/512 and μ = 1/16.
     - high
     - A channel jumps only after ACQ_WAIT adapting blocks on its present
       code, and after its first reversal every jump is at most half its
       previous one. In track a second move back needs Δt two trim LSBs
       past the threshold. STEP_LIM resets to two trim LSBs per block.
     - sweep_ci_k249_s00 to s03 and plan_reverse_move_k252_s00 to s03, with
       the bypass check.
   * - A coherent single tone at 96, 112 or 224/512 fs keeps the gain loop
       in a limit cycle of about ±35 gain LSBs per block, so the largest
       scaled step never meets the gain threshold and acquire never reaches
       its skew phase.
     - high
     - Settling is judged by the mean scaled step over a window of SETTLE_K
       adapting commits, with a peak bound of 16 times the threshold.
     - plan_gain_settle_k096, plan_gain_settle_k112, plan_gain_settle_k224
       and plan_settle_moving_m4.
   * - With a whole-output-LSB offset, plant offsets at the worst rounding
       point leave errors of half an output LSB in the pattern that puts a
       spur at fs/4 of −80.5 dBc against one five-tone carrier, above the
       −85 dBc that the five-tone target needs.
     - high
     - The offset has four fractional bits and its loop six more.
     - est_five_tone_ofs_m4.
   * - The quiet check read channel 1 only, which in track sees one sample in
       2M. A tone at fs/16 on M = 4 whose samples on channel 1 fall on zero
       crossings made every track block quiet, so the tone was never
       calibrated in track.
     - medium
     - The check takes the mean AC power of every channel in each half.
     - est_track_fs16_m4 at the reset QUIET_THR and guard_quiet_fs16_m4.

Review of the loop closure changes
----------------------------------

The offset format, the quiet check and the settle windows were reviewed as
the plan was, by a reviewer who had only the requirements and the changed
specification and interface documents.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - At a gain of exactly 1.0 the level stage rounds xs − offset/16 the
       same way for every sample, so the offset's fraction never reaches the
       output. Plant offset differences of −25.4, 23.5 and −17.6 output LSBs
       leave errors of about half an output LSB and a spur at fs/4 of
       −86.8 dBc, and other differences reach −79.1 dBc.
     - high
     - The rounding constant of the level stage is a dither from a 32-bit
       LFSR, an odd number of 1/32 output LSB per lane and cycle.
     - plan_offset_gain_one_m4.
   * - The offset loop rests anywhere within 2^(k_off−1) offset LSBs, so at
       k_off = 4 the fs/4 spur bound is −80.5 dBc again.
     - medium
     - The offset loop keeps six more bits, and KOFF is limited to 6.
     - plan_offset_koff6_m4.
   * - The quiet check floored the mean before squaring it. A noisy DC input
       at 8192.8 output LSBs read 13132 LSB² of AC power and was not quiet,
       and at −8192.8 the bias went the other way.
     - high
     - The check compares Σ(N_h·Q − S²) with M·QUIET_THR·N_h² exactly.
     - guard_quiet_dc_noise_m4.
   * - The quiet check divided by 2^(l−1) whatever frames a gap removed, so
       one input gap on a DC input read 163440 LSB² and every loop adapted.
     - high
     - The check uses the half's own frame count N_h.
     - guard_quiet_gap_m4.
   * - SETTLE_K lowered below a window's running count ended the window
       never, which stalled the offset phase.
     - medium
     - A window ends at the first commit whose count is at or above K, and
       it is judged against the sum of the thresholds of its commits.
     - plan_settle_k_change_m4.
   * - A factory load inside the skew phase's window let the next window end
       on the unmeasured set, so acquire could enter track on it. A rollback
       and a change of mode carried stale partial sums the same way.
     - medium
     - A load or rollback commit counts in no window, and clears every
       window and settled flag. A change of mode clears every window.
     - plan_settle_load_m4.
   * - On M = 4 in acquire, a tone at 0.125 fs (odd k) is not quiet and the
       detectors reset off, so the reset configuration does not guard it.
     - medium
     - None in the design. The specification says DET_THR must be
       programmed, because the quiet check does not stand in for the
       detectors at odd k.
     - guard_tone_fs8 and guard_tone_fs8_default, which program DET_THR.
   * - Exact window sums need up to 48 bits per channel and loop, and
       SETTLE_CFG.K was still described as settled blocks in a row.
     - low
     - A design may limit each scaled step to ±(16·THR + 1) before adding
       it. The field is described as the window length.
     - Not needed.
   * - Eight rules could be read two ways: the step that is scaled, a load
       commit in a window, a timeout at a window end, acquire requested
       again in its offset phase, a threshold changed in mid-window, windows
       across a mode change, half counts under exclusion, and when a count
       reaches K.
     - medium
     - Each is now stated once in the specification (Freeze checks and
       Power sequencing).
     - The settle and quiet cases above.

Review of the trim handoff change
---------------------------------

The acquire jump rule, the track reverse rule and the new STEP_LIM reset
that removed the runaway above the differentiator band were reviewed the
same way, by a reviewer with only the requirements and the changed
specification and interface documents.

.. list-table::
   :header-rows: 1
   :widths: 40 8 32 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Channel 2 with a skew of 20 trim LSBs at 252/512 settles with trim
       off at Δt = 69.2, and trim is then enabled. The first jump is cut to
       −64 at the end stop, the next reading is taken while the loop still
       slews, and halving the last jump stops the code at −42 where −20 is
       right. At 23 taps the state saturates. The halving followed the last
       jump, not the interval that holds the skew.
     - high
     - WIDTH keeps the interval known to hold the skew (set by a reversal,
       reduced by a jump that did not reach it) and bounds each jump to
       half of it. A jump that an end stop cuts to zero restarts the wait.
     - trim_acquire_halve_k249_m4, trim_acquire_endstop_wait_m4 and
       trim_runaway_k252_s00 to s03.
   * - With skews of 9, 0 and 0 trim LSBs at 249/512, channel 2's jump of −18
       moves the readings of channels 3 and 4 by −2, and both jump +2 while
       their true skew is zero.
     - medium
     - A jump of any channel restarts every channel's wait.
     - trim_acquire_wait_m4.
   * - Above the band both codes next to the skew read \|Δt\| = d/(2g), so at
       g = 0.247 and a DAC step of 1.3 LSBs the reading is 2.63 trim LSBs,
       past the margin of 2.5, and a track code toggles every TRIM_HOLDOFF
       blocks for ever.
     - medium
     - After a move back no further move back is made until a move in the
       last direction. The margin is gone.
     - trim_track_latch_k249_m4.
   * - Above the band z moves by s·(1/g − 1) after a track move settles, so
       a drift limit of one trim LSB at 252/512 rolls back every move and
       raises ROLL every 13 estimation blocks.
     - medium
     - None. DRIFT_LIM is off at reset, and the specification states the
       bound below which it fights the track loop above the band.
     - Not covered by a test.
   * - Acquire stops at \|τ\| < g and track moves at \|τ\| > g/2, so above the
       band a channel can make one needless track move and one move back.
     - low
     - None. The move back is then the last reverse move the channel makes.
     - plan_reverse_move_k252_s00 to s03.
   * - At μ = 1/16 near fs/2 the step after a trim move is 2.7 trim LSBs and
       the reset STEP_LIM clamps it, which marks the settle and drift
       windows and raises CLAMP.
     - low
     - None. Stated in the specification.
     - Not covered by a test.
   * - The notes proposed a dithered stimulus and smaller skew sets to meet
       the sweep limit near fs/2, which would change the required stimulus.
     - high
     - The stimulus stays as required, and the sweep points that miss are
       listed as misses with their figures.
     - sweep_ci_k249_s00 to s03 and the full grid (make sweep).
   * - Six rules could be read two ways: SINCE after a blocked move, SINCE
       with trim off, the first track commit's COUNT, the end-stop flag of a
       jump cut to zero, which skew the handoff check compares, and the
       TRIM_STAT flags at a load or drift commit.
     - medium
     - Each is now stated once in the Trim handoff section.
     - The trim cases above.
