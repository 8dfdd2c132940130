Estimator verification
======================

A bit-accurate C++ model of the
correlators and the solver (dv/model/mth_est_model.*) is the reference for the
unit testbenches and for the top-level model. A double-precision model
(dv/scripts/double_model.py) runs the same algorithm without rounding and
bounds what quantization may change. Top-level cases under dv/tests/cases
(names starting with ``est_`` and ``sweep_``) run through the harness of the
verification note.

Bit-accurate model
------------------

The model follows the Correlators, Solver and Clean cycles sections of the
specification. N = M·Γ⁻¹ is computed as an exact rational inverse of Γ built
by the cyclic-shift rule of the reference paper, and the model refuses a
non-integer result. The product num·RECIP and the shift are done in 128-bit
integers before the 24-bit saturation. Every step is zero when the smallest
of the M included-frame counts is below cnt_max − floor(cnt_max/8), as the
Solver section requires.

Unit testbenches
----------------

``python3 dv/unit/run_unit.py`` builds and runs every configuration under
build/unit, with assertions on and random initial values. A missing
source or document row is a failure.

=====================  =========================================================
Testbench              Checks
=====================  =========================================================
deriv                  impulse on several lanes reads the table back and gives
                       DLAT = NB + DERIV_PIPE; random and full-scale streams are
                       bit-exact against the specification's formula with the
                       generated header; the header equals the document's table;
                       tones from 0.01 to 0.46 fs stay within the document's
                       largest relative error after its rounding allowance.
                       LANES 8, 16 and 32, TAPS 15 to 31, and the x'' stage
                       configuration (IN_W 21, IN_SHIFT 3)
xcorr_solve            Γ·N = M·I, and N for M = 4 equals four times the paper's
                       Γ⁻¹; column isolation gives the step signs and exact
                       ratios of N; scaling and rounding over μ, R'ss classes
                       (zero, ±1, tiny, large, saturated) and d classes with
                       sh ≥ 0 and sh < 0 both covered; ties of the rounding
                       shift in both directions; the count balance rule at and
                       just below seven eighths; random blocks in acquire and
                       track windows with overrange, unclean cycles and
                       non-estimation blocks; y(0) pairing across cycles;
                       48-bit saturation and recovery; reset in mid-window;
                       ``o_blk_done`` within 40 cycles and ``o_done`` within
                       250 cycles. M = 4, 8 and 16
=====================  =========================================================

Double-precision model
----------------------

double_model.py feeds the same plant codes to two chains. The bit-accurate
chain follows the specification (level stage at unity gain and zero offset,
both differentiators, the skew stage with the subtracted x'' term, the
correlators, the solver with its count rule and the loop state). The double
chain takes the coefficients as real numbers (C_i/2^14) and computes
y = x − Δt·x' − ½Δt²·x'' without rounding or saturation. In each block it is
run twice: once with the bit-accurate Δt, which isolates the quantization of
one block, and once as its own closed loop.

The corrected sample differs from the double one by at most

    e = ½ + ½|Δt| + ½Δt²·(4 + 4.5g) + ½·max|x2|/2^21 + 2^−19

output LSBs, with Δt in T and g = Σ 2|C_i|/2^14. The terms are the rounding
of y, the rounding of x' times Δt, the rounding of x'' and its input shift, the
rounding of c2 and the rounding of the x'' product. A correlator term
y(m)·(y(m+1) − y(m−1)) then moves by at most ``e·|y(m+1) − y(m−1)| + 2e·|y(m)| + 2e²``,
and the bound of d_m and of R'ss is the sum of that over the included
frames. The step bound adds the reciprocal table's relative error (1/128 plus
half an LSB of RECIP) and ½ LSB of the final rounding to the effect of those
sum bounds through N and R'ss.

The script checks the d, R'ss and step bounds in every block and fails when
one is exceeded. The final Δt difference between the chains is reported but
not checked, because the rounding errors are close to independent and add as
a random walk. Measured worst cases (bit-accurate difference over bound):

================================  ======  =====  =====  =====  ==========  ==========
Stimulus                          Blocks  d      R'ss   step   final Δt    residual
                                                               difference  (double)
================================  ======  =====  =====  =====  ==========  ==========
five-tone, M = 4, 31 taps         250     0.048  0.024  0.49   4.0·10⁻⁷ T  1.26·10⁻³ T
five-tone, M = 4, 23 taps         250     0.050  0.028  0.47   1.5·10⁻⁶ T  1.23·10⁻³ T
single tone, M = 8, 23 taps       80      0.076  0.029  0.051  2.7·10⁻⁶ T  1.44·10⁻³ T
single tone, M = 16, 31 taps      80      0.096  0.048  0.017  1.6·10⁻⁵ T  1.03·10⁻² T
track at 32/512 fs, M = 4         60      0.61   0.32   0.36   1.1·10⁻⁴ T  5.6·10⁻⁴ T
clipping tone, zero skew, M = 4   60      0.66   0      0.22   1.3·10⁻⁵ T  7.6·10⁻⁶ T
================================  ======  =====  =====  =====  ==========  ==========

The residual is the largest difference between Δt and the plant skew over
the channels at the end. It is a property of the algorithm with digital
correction alone. x' and x'' are formed from neighbours that carry their own
uncorrected skew, so the corrected sample keeps an error of second order in
the skews and the estimate settles next to the plant skew, not on it. On the
five-tone set the double model settles at 1.26·10⁻³ T, as the specification
states. On sixteen channels with one tone at 301/4096 fs the residual rises
across the channels to 1.03·10⁻² T on channel 7.

The residual grows faster than the skew. With the sweep's set s03 at 105/512
fs (``double_model.py --m 4 --taps 31 --llog 12 --mu-k 3 --blocks 80 --freq
0.205078125 --skew ...``) it is 0.69·10⁻⁴, 1.98·10⁻⁴ and 6.09·10⁻⁴ T with a
quarter, half and all of the set. Each doubling of the skews multiplies it by
about three, so it grows faster than linearly, though not quite as the
square. At low frequencies the
undithered plant quantization adds to it. With set s01 at 9/512 fs the same
command gives 7.15·10⁻³ T at IN_W 12 and 2.90·10⁻³ T with ``--in-w 14``.

Top-level cases
---------------

The cases use the harness and the case format of the verification note. The
estimator model is compared with the RTL on every read of RESULT and RB
registers, so the explicit expected values in the cases come from the plant,
from the configuration (counts equal L) or from the double model.

==============================  =======  ===========================================
Case                            Build    Purpose
==============================  =======  ===========================================
est_five_tone_m4                m4       five tones of the reference paper from
                                         reset through the offset, gain and skew
                                         phases into track, with plant gain and
                                         offset errors and a trim DAC with INL;
                                         SFDR of 85 dB by block 510
est_five_tone_m4_t23            m4_t23   the same on a 23-tap M = 4 build (full
                                         suite)
est_five_tone_ofs_m4            m4       the same with the plant offsets at the
                                         worst rounding point of a whole-LSB
                                         offset (an fs/4 spur at 81.9 dBc for that
                                         format); SFDR of 85 dB by block 510
est_single_tone_default         default  loop state after the skew phase against the
                                         double model, within 3000 loop LSBs
est_single_tone_m16             m16      the same on sixteen channels, within 4000
est_config_boundary             m4       L and μ written mid-block; counts show that
                                         each block uses its own L
est_llog16_m4                   m4       L = 2^16 in acquire and track, counts equal
                                         to L, two blocks at μ = 2^−15 and one at
                                         μ = 1 against the plant skew
est_overrange_gaps              m4       overrange bursts on one channel and gaps
est_clip_zero_skew              m4       clipping tone at zero skew in track, loop
                                         state within 2048 loop LSBs of zero
est_reset_mid_block             m4       reset in the window, then estimation again
est_track_fs16_m4               m4       track window at 32/512 fs at the reset
                                         QUIET_THR, with channel 1 on the zero
                                         crossings of group 0: no quiet freeze,
                                         and the loop state within 0.002 T of the
                                         plant skew
trim_end_stop_m4                m4       a plant skew past the code range on one
                                         channel: end stop, END cause, o_irq, and
                                         the digital Δt taking the rest
trim_acquire_endstop_wait_m4    m4       a factory code of 63 and a skew asking for
                                         more: every cut jump sets END and the
                                         cause and restarts its own wait, and a
                                         load clears TRIM_STAT
plan_reverse_move_k249_*,       m4       acquire then track at 249/512 and 252/512
plan_reverse_move_k252_*                 fs on four skew sets, no track move
                                         reversing the previous one, SNDR within
                                         3 dB of zero skew
trim_acquire_halve_k249_m4      m4       249/512 fs on set s00: codes after every
                                         jump against the model, reversals bounded
                                         by half the bracket width, no end stop or
                                         DTSAT
trim_acquire_wait_m4            m4       97/512 fs with ACQ_WAIT 4: channel 2 jumps
                                         every fifth block, and channel 3 waits
                                         again after channel 2's first jump
trim_track_latch_k249_m4        m4       249/512 fs, track at the reset TRIM_CFG:
                                         one move back after the hold-off, every
                                         later one blocked by REVL (TRIM_STAT.REV)
trim_runaway_k252_*             m4       252/512 fs on the four CI sets with every
                                         threshold, bound and count at reset: no
                                         end stop, no DTSAT, SNDR at most 0.5 dB
                                         below bypass
trim_track_noise_k252_s07       m4       252/512 fs with 0.5 LSB of noise on set
                                         s07, acquire then 120 track blocks at the
                                         reset TRIM_CFG and RUN_CFG: a runaway
                                         event (STOP cause, no ROLL or DTSAT)
                                         and the stop still waiting at the end,
                                         SNDR within 3 dB of the zero-skew figure
                                         with noise and at most 0.5 dB below
                                         bypass (full suite)
trim_track_noise_k251_s11       m4       the same at 251/512 fs on set s11, whose
                                         codes walk in track with a small Δt:
                                         SNDR at most 0.5 dB below bypass (full
                                         suite)
sweep_ci_*                      m4       single-tone sweep subset
==============================  =======  ===========================================

Every case resets with ``reset 2``. The single-tone, gap and sweep cases run
with L = 4096 or less so that a point converges within the suite's time
budget. The five-tone cases keep L = 8192 and μ = 1/64 of the reference
paper, add 0.3 LSB of plant noise and measure SFDR over 65536 samples. At
zero skew, undithered 12-bit quantization of this tone set alone leaves
spurs 81.5 dB below the tones, so the 85 dB figure needs the noise as a
dither. Every case whose codes move gives the plant a trim DAC model and is
checked by the handoff check of the verification note.

The clipping case allows 2048 loop LSBs (6.1·10⁻⁵ T). Under clipping the
clipped reason freezes the offset and gain loops in every block, so acquire
never leaves its offset phase, and the case runs in track.

Trim handoff
------------

The trim cases check the handoff rules of the specification through
``o_trim_code``, TRIM_STAT, COUNT1 and the END and DTSAT causes. Their
expected codes and counts come from the model. We also replayed the rules of
the Trim handoff section in a short script on the loop states and codes that
the model records at every commit, with the commits of factory loads named
to it, and the replay gave the same moves for every commit of the trim,
sweep_ci and plan_reverse_move cases (129 cases). The script sees codes
only, so the commits at which an end stop cuts a jump to zero were checked
against the TRIM_STAT reads of the cases.

==============================  =============================================
Rule                            Cases
==============================  =============================================
WAIT restarts after any jump    trim_acquire_wait_m4 (channel 3 held after
                                channel 2's jump), trim_acquire_halve_k249_m4
                                (every jump on the same commits)
WAIT restarts after a jump      trim_acquire_endstop_wait_m4, trim_end_stop_m4
cut to zero
BIS, LASTJ and WIDTH, jumps     trim_acquire_halve_k249_m4 (reversals with
bounded by the bracket          widths 16, 8 and 2, jumps clamped to 8, 4
                                and 1); WIDTH − LASTJ only in the sweep and
                                runaway cases above the band
END on a move shortened to      trim_acquire_endstop_wait_m4, trim_end_stop_m4
zero, TRIM_STAT cleared by a
load
REVL blocks a second move back  trim_track_latch_k249_m4
TRIM_HOLDOFF = 255              plan_reverse_move_k249_*, _k252_*
STEP_LIM reset                  regs_reset_default, regs_reset_loops_m4,
                                trim_runaway_k252_*, and every sweep case
No runaway above the band       trim_runaway_k252_*, trim_acquire_halve_k249_m4
==============================  =============================================

The runaway cases set only L, μ, the trim latency that the plant needs and
TRIM_EN. Their ``sndr`` line keeps the sweep's 3 dB limit, so a point that
misses it is listed for that figure alone, and the bypass check still
applies. In trim_track_latch_k249_m4 the blocked moves back have
\|dt_p\| of about 565 Δt LSBs, so the case does not tell the REVL rule from
the earlier rule with a margin of two trim LSBs. No case drives dt_p that
far after a move back.

The acquire rule leaves WIDTH open when a channel whose bracket has closed
(WIDTH 1) stays eligible: every such commit takes LASTJ off WIDTH again.
The model stops WIDTH at zero, which keeps every later jump of the channel
at zero, as the specification's note on at most seven jumps intends.

Sweep
-----

The sweep subset takes every eighth k of k/512 fs from 1 to 249 with four
named skew sets (seeds 7100 to 7103, uniform in ±0.04 T on channels 2 to 4)
and skips points within two bins of j·fs/8, which leaves 28 frequencies and
112 cases. Each point runs acquire with the trim handoff on (TLAT 12, an
INL table from the set's seed, μ = 1/16, L = 4096), waits for the skew phase
and then runs 100 skew blocks. A point passes when its SNDR over 4096
samples is within 3 dB of the same build at zero skew. The zero-skew SNDR
is computed by the bit-accurate chain of double_model.py with Δt = 0, which
is exact for these records because the quantization error of a k/512 tone
repeats every 512 samples.

An output made worse by calibration is a defect, so every sweep and
reverse-move case also measures its bypass SNDR. Right after
reset, still in bypass, the harness records 4096 output samples, checks each
one against the plant and the model, and measures their SNDR. The record
starts once the codes that ``o_trim_code`` showed during reset have left the
DAC model. The figure must be within 0.05 dB of the SNDR that sweep.py
computes from the plant formula with the set's skews, its INL table and
every code at zero. The final ``sndr`` line carries ``above_bypass``, so the
calibrated SNDR must also be no lower than the measured bypass SNDR. The
cases at 251 and 252/512 allow 0.5 dB below it (see Runaway stop).

``python3 dv/scripts/sweep.py --write-ci`` regenerates the subset.
``python3 dv/scripts/sweep.py --chain`` runs the bit-accurate chain of
double_model.py, trim included, as a closed loop on the subset.

Full grid
~~~~~~~~~

``make sweep`` runs the whole grid, every k from 1 to 252 with the 20 sets,
on the m4 build with the case parameters of the subset, and keeps one table
per set in dv/sweep (verification note, Full sweep). A point that fails for
any reason is a miss with its reason, never a skip. The reasons are an SNDR
below the 3 dB limit, an SNDR below bypass, a phase that never reached skew
(with the phase acquire was left in after the case's 40 blocks) and any
other failure of the run, such as a mismatch with the model, a crash or a
time-out, with the runner's text. The run fails when a judged point missed.

Results
-------

The measured figures of these cases are given in the requirements map of
the verification note, with the RTL revision each was measured on. On the
release RTL every ci case of this note ran in the ci suite of
``bash .ci/run`` with no mismatch between the RTL and the model, and every
one passed except the known failures below.

The five-tone run of the double model with trim (``double_model.py``, 500
blocks) settles at a residual of 2.8·10⁻⁵ T without noise and 3.5·10⁻⁶ T
with 0.3 LSB of noise, and the bit-accurate steps stay within 0.47 of their
stated bound.

Known failures
--------------

The failures below are listed in dv/tests/known_failures.txt with their
figures. None of them is a mismatch between the RTL and the model. The
figures of est_five_tone_m4_t23 and trim_track_noise_k252_s07 (full suite)
were measured on tree ddb5746, before the quality check changed
mth_guard_stop, mth_guard, mth_xcorr and the registers, and the others in
the CI run of the release RTL.

* est_five_tone_m4_t23 reaches 81.84 dB. The 23-tap differentiator's error
  near 0.46 fs leaves an image of the 937/2048 tone (now at 3fs/4 − f), as
  the design review predicts for 23 taps. The 31-tap target build meets
  85 dB.
* plan_reverse_move_k252_s03 (26.48 dB, 25.05 dB before the quality
  check) and trim_runaway_k252_s03 (24.91 dB). Set s03 has a skew difference of 21.3 trim LSBs between
  channels 2 and 3, past the estimator's capture range of about 2ε/θ
  (16.2 trim LSBs) at 252/512, so the loop ends at a false equilibrium of d
  (item 3 of the specification's notes on the loop gain above the
  differentiator band). The first jump takes channel 3, whose skew is
  +7.6 trim LSBs, to code +14 together with channel 2, so its bracket never
  holds its skew and the codes end at 5, 6 and −1. Neither case reaches an
  end stop or a saturated loop state. The reverse-move case stays 0.10 dB
  above its bypass SNDR, and the runaway case ends 0.04 dB below it, inside
  its bypass margin of 0.5 dB.
* trim_runaway_k252_s01 (62.07 dB, 34.51 dB above bypass). The first jumps
  (+18, −14 and +18 codes) leave residual differences between adjacent
  channels past ε/θ (8.1 trim LSBs), so channel 3 reads the wrong sign at
  code −14 and jumps on to −32. The bracket set by its reversal excludes its
  skew near code −9 and closes at −15, and the digital Δt carries the rest
  at a differentiator gain of 0.29.
* trim_track_noise_k252_s07 (full suite). With 0.5 LSB of noise set s07
  reads the wrong sign at 252/512, as the double model's grid predicts for
  it. The runaway stop returns the loop to zero relative correction at its
  event and keeps it stopped while the tone stays, so the case ends at
  23.11 dB against a bypass of 23.12 dB, far below its 3 dB figure.

The s01 and s03 cases passed under the rule with halving and a reverse margin
(s03 at 53.97 dB in plan_reverse_move_k252_s03, s01 within 3 dB), so the
bracket rule costs these two sets at 252/512 on the model. The double
model's CI sets at 252/512 end at 35.4 to 71.0 dB under the bracket rule
against 36.2 to 62.6 dB before, so the change is not a loss on every set.

Handoff rules on the model
~~~~~~~~~~~~~~~~~~~~~~~~~~

Under the revised handoff rule (the acquire wait after any jump, the
bracket, REVL without a margin) we ran 145 cases against the model alone, in
a harness build that takes the model's outputs in place of the RTL's (a
scratch build outside the repository): every trim, sweep_ci,
plan_reverse_move and five-tone case, and every other case whose plant has a
trim DAC (est_*, plan_*, commit_*, guard_tone_fs8, regs_irq_trim_m4 and
regs_reset_loops_m4). Apart from the listed figures every case passed.

===========================================  ==========================================
Measurement (model alone)                    Result
===========================================  ==========================================
sweep at 249/512, four sets                  72.87 to 73.46 dB
reverse moves at 249/512, four sets          72.60 to 73.62 dB
reverse moves at 252/512, four sets          73.29 to 74.88 dB on s00 to s02,
                                             26.48 dB on s03
runaway cases at 252/512, four sets          73.17 and 73.40 dB on s00 and s02,
                                             62.07 dB on s01, 24.91 dB on s03;
                                             no END, no DTSAT
five-tone SFDR, m4, block 510                89.03 dB
five-tone SFDR, m4_t23, block 510            81.84 dB
===========================================  ==========================================

The RTL has since followed the revised rule, and on the release RTL every
trim case ran in the ci suite with no mismatch with the model.

Runaway stop
------------

The runaway stop judges each channel's whole correction w_c relative to
channel 1, with trim moves on or off, and lets the loop adapt again once
the input has changed, or after a stop whose length doubles on repeated
events when STOP_SIG is zero. The double model's figures
for it, at the case parameters below, are those of the specification (Loop
gain above the differentiator band). The cases above the band are:

* trim_track_noise_k252_s07, where s07 runs away once and its stop waits
  on the unchanged tone
* guard_stop_wait_stationary_s07, the same stimulus with an earlier track
  entry, where the stop must still wait about four back-off lengths after
  its only event
* trim_track_noise_k251_s11, a code walk in track with a small Δt, which a
  check of the loop state alone does not see and the check of w_c stops
  within the track phase
* guard_stop_release_s07, the s07 stimulus followed by a tone inside the
  band, after which the stop must end and the loop reach the 3 dB figure
* guard_stop_glide_band_s07, the s07 stop followed by a tone that glides
  into the band in steps that the reference follows, where the stop must
  keep waiting at the bypass figure until a step to 97/512 ends it
* guard_stop_mirror_s09 and guard_stop_mirror_quarter_bin_s09, set s09
  stopped at 252/512, where a jump to the mirror 4/512 must keep the stop
  waiting, and a tone a quarter of a bin off the mirror, or the same jump
  with r₃ − r₁ of −3 trim LSB, must end it
* guard_stop_drift_lim_s07, the s07 stop with a DRIFT_LIM of 4 trim LSBs,
  where the loop that adapts again after a move to 97/512 must be rolled
  back to the event's set at every window
* guard_stop_trim_off_k252_s01 and _s03, with trim moves off and no step
  limit, where the check must act before the state saturates
* guard_stop_right_sign_m8_t15, a loop on 15 taps that reads the right
  sign and stays at τ/g with trim moves off, below the reset RUN_LIM of
  that build

The bypass margin of the 251 and 252/512 cases allows for a loop that a
stop returns to zero relative correction and that then ends just under its
bypass figure (s12 by 0.3 dB in the double model under a stop that ends
at its counter). The guard_stop cases above and the other stop cases are
described in the verification note.

Not run
-------

The full sweep has tables on the release RTL for the sets that the
verification note lists under Full sweep, and the other sets have not been
run on it. The chain of sweep.py ran on 56 points of the subset
(k = 9 to 233) with the final settings. Of the cases in the table of
Top-level cases only est_five_tone_m4_t23, trim_track_noise_k252_s07 and
trim_track_noise_k251_s11 were run on the release RTL. Of the guard_stop
cases under Runaway stop, guard_stop_trim_off_k252_s01, _s03 and
guard_stop_right_sign_m8_t15 were not run on it, and the others were
(verification note, Status).
