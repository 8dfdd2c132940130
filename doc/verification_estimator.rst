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

==========================  =======  ===========================================
Case                        Build    Purpose
==========================  =======  ===========================================
est_five_tone_m4            m4       five tones of the reference paper from
                                     reset through the offset, gain and skew
                                     phases into track, with plant gain and
                                     offset errors and a trim DAC with INL;
                                     SFDR of 85 dB by block 510
est_five_tone_m4_t23        m4_t23   the same on a 23-tap M = 4 build (full
                                     suite)
est_five_tone_ofs_m4        m4       the same with the plant offsets at the
                                     worst rounding point of a whole-LSB
                                     offset (an fs/4 spur at 81.9 dBc for that
                                     format); SFDR of 85 dB by block 510
est_single_tone_default     default  loop state after the skew phase against the
                                     double model, within 3000 loop LSBs
est_single_tone_m16         m16      the same on sixteen channels, within 4000
est_config_boundary         m4       L and μ written mid-block; counts show that
                                     each block uses its own L
est_overrange_gaps          m4       overrange bursts on one channel and gaps
est_clip_zero_skew          m4       clipping tone at zero skew in track, loop
                                     state within 2048 loop LSBs of zero
est_reset_mid_block         m4       reset in the window, then estimation again
est_track_fs16_m4           m4       track window at 32/512 fs at the reset
                                     QUIET_THR, with channel 1 on the zero
                                     crossings of group 0: no quiet freeze,
                                     and the loop state within 0.002 T of the
                                     plant skew
trim_end_stop_m4            m4       a plant skew past the code range on one
                                     channel: end stop, END cause, o_irq, and
                                     the digital Δt taking the rest
plan_reverse_move_k249_*,   m4       acquire then track at 249/512 and 252/512
plan_reverse_move_k252_*             fs on four skew sets, no track move
                                     reversing the previous one, SNDR within
                                     3 dB of zero skew
sweep_ci_*                  m4       single-tone sweep subset
==========================  =======  ===========================================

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

``python3 dv/scripts/sweep.py --write-ci`` regenerates the subset.
``python3 dv/scripts/sweep.py --full`` writes every k from 1 to 252 with 20
sets under build/sweep and runs them through dv/run_tests.py.
``python3 dv/scripts/sweep.py --chain`` runs the bit-accurate chain of
double_model.py, trim included, as a closed loop on the subset. ``--k`` and
``--sets`` restrict the grid of ``--full`` and ``--chain``.

Results
-------

``python3 dv/run_tests.py --suite ci -j 6 --build DIR`` on the RTL and model
of this release, on a machine shared with synthesis and layout runs, gave
197 passed, 0 failed and 8 known failures. Every case ran to its end without
a lockstep mismatch.

===========================================  ==========================================
Measurement                                  Result
===========================================  ==========================================
five-tone SFDR, m4 (31 taps), block 510      86.08 dB (85 dB required), 31 trim
                                             handoffs within the DAC bound
five-tone SFDR, m4_t23, block 510            81.65 dB (reported); the largest spur is
                                             the image of 937/2048 at fs/4 − f
sweep subset, 112 points                     108 within 3 dB (72.05 to 73.93 dB),
                                             241/512 included; 249/512 misses on all
                                             four sets (5.41 to 10.93 dB)
reverse moves at 249/512, four sets          72.65 to 73.64 dB, no code moved back
reverse moves at 252/512, four sets          5.87 to 11.59 dB (known failures)
single tone, default and m16                 within the double-model bound
track at 32/512 fs, m4                       RB 337868, −678149, 503671 against plant
                                             335544, −671089, 503316
clipping tone at zero skew, m4               RB −672, 0, 672 (2048 allowed)
trim end stop, m4                            channel 2 at code −64, END and o_irq as
                                             specified, loop state 1166011
===========================================  ==========================================

The five-tone run of the double model with trim (``double_model.py``, 500
blocks) settles at a residual of 2.8·10⁻⁵ T without noise and 3.5·10⁻⁶ T
with 0.3 LSB of noise, and the bit-accurate steps stay within 0.47 of their
stated bound.

Known failures
--------------

The failures below are listed in dv/tests/known_failures.txt with their
figures. None of them is a mismatch between the RTL and the model.

* est_five_tone_m4_t23 reaches 81.65 dB. The 23-tap differentiator's error
  near 0.46 fs leaves the image of the 937/2048 tone, as the design review
  predicts for 23 taps. The 31-tap target build meets 85 dB.
* sweep_ci_k249_s00 to s03 (5.41 to 10.93 dB). The tone at 0.486 fs lies
  above the 0.46 fs band of the differentiator, and the skew loop runs away
  in acquire at μ = 1/16. The chain of sweep.py shows the same.
* plan_reverse_move_k252_s00 to s03 (5.87 to 11.59 dB). At 0.492 fs the
  acquire loop runs away at μ = 1/32 and drives the codes to their end stops.
  No code moves back in track, which is the check the case was written for.
  At 249/512, acquire followed by track recovers (plan_reverse_move_k249).

CI cost
-------

The ci suite above took about 15 min of wall time at six jobs on the shared
machine, with est_five_tone_m4 the longest test (205 s). On an idle
eight-core machine it is expected to take less, which was not measured.

Not run
-------

The full sweep (``make sweep``, 252 frequencies with 20 sets) was not run;
at about 20 s per point it needs several hours. The chain of sweep.py ran on
56 points of the subset (k = 9 to 233) with the final settings.
