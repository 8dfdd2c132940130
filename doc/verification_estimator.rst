Estimator verification
======================

The estimator is checked at three levels. A bit-accurate C++ model of the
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
integers before the 24-bit saturation.

Unit testbenches
----------------

``python3 dv/unit/run_unit.py`` builds and runs every configuration under
build/dv-est/unit, with assertions on and random initial values. A missing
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
                       shift in both directions; random blocks in acquire and
                       track windows with overrange, unclean cycles and
                       non-estimation blocks; y(0) pairing across cycles;
                       48-bit saturation and recovery; reset in mid-window;
                       ``o_blk_done`` within 40 cycles and ``o_done`` within
                       250 cycles. M = 4, 8 and 16
=====================  =========================================================

Quantization bound
------------------

The double model takes the same plant codes and the same coefficients as
real numbers (C_i/2^14) and computes y = x − Δt·x' + ½Δt²·x'' without
rounding or saturation. In each block it is run twice: once with the
bit-accurate Δt, which isolates the quantization of one block, and once as its
own closed loop.

The corrected sample differs from the double one by at most

    e = ½ + ½|Δt| + ½Δt²·(4 + 4.5g) + ½·max|x2|/2^21 + 2^−19

output LSBs, with Δt in T and g = Σ 2|C_i|/2^14. The terms are the rounding
of y, the rounding of x' times Δt, the rounding of x'' and its input shift, the
rounding of c2 and the floor of the x'' product. A correlator term
y(m)·(y(m+1) − y(m−1)) then moves by at most ``e·|y(m+1) − y(m−1)| + 2e·|y(m)| + 2e²``,
and the bound of d_m and of R'ss is the sum of that over the included
frames. The step bound adds the reciprocal table's relative error (1/128 plus
half an LSB of RECIP) and ½ LSB of the final rounding to the effect of those
sum bounds through N and R'ss. At convergence the loop state may differ from
the double loop by the one-block estimate error that the step bound implies
at μ = 1, plus ½ LSB of Δt.

The script checks every block against these bounds and fails when one is
exceeded. Measured worst cases (bit-accurate difference over bound):

==================================  =====  =====  =====  ===================
Stimulus                            d      R'ss   step   final Δt difference
==================================  =====  =====  =====  ===================
five-tone, M = 4, 31 taps, L 8192   0.038  0.021  0.49   6.1·10⁻⁶ T
single tone, M = 8, 23 taps         0.055  0.032  0.051  5.3·10⁻⁶ T
clipping tone, zero skew, M = 4     0.73    0.23   0.27   1.4·10⁻⁵ T
==================================  =====  =====  =====  ===================

The deterministic bound is loose, because the rounding errors are close to
independent and add as a random walk. The final Δt differences stay below
eight Δt LSBs (one LSB is 1.9·10⁻⁶ T). The script checks the d, R'ss and step
bounds in every block but only reports the final Δt difference.

The double model also shows that a clipping tone at zero skew does not leave
Δt near zero: both models walk to about 2.7·10⁻³ T within 60 blocks, so
est_clip_zero_skew is expected to fail its 256-LSB tolerance.

Top-level cases
---------------

The cases use the harness and the case format of the verification note. The
estimator model is compared with the RTL on every read of RESULT and RB
registers, so the explicit expected values in the cases come from the plant,
from the configuration (counts equal L) or from the double model.

==========================  =======  ===========================================
Case                        Build    Purpose
==========================  =======  ===========================================
est_five_tone_m4            m4       five tones of the reference paper, L 8192,
                                     μ 1/64, SFDR of 85 dB by block 510
est_single_tone_default     default  loop state after 80 steps against the
                                     double model
est_single_tone_m16         m16      the same on sixteen channels
est_config_boundary         m4       L and μ written mid-block; counts show that
                                     each block uses its own L
est_overrange_gaps          m4       overrange bursts on one channel and gaps
est_clip_zero_skew          m4       clipping tone at zero skew
est_reset_mid_block         m4       reset in the window, then estimation again
est_track_fs16_m4           m4       track window at 32/512 fs
sweep_ci_*                  m4       single-tone sweep subset
==========================  =======  ===========================================

The single-tone, gap and sweep cases run with L = 4096 or less and μ = 1/8 so
that a point converges in about 80 blocks and the suite fits its time budget.
The five-tone case keeps the full L and μ of the requirement.

The sweep subset takes every eighth k of k/512 fs from 1 to 249 with four
named skew sets (seeds 7100 to 7103, uniform in ±0.04 T on channels 2 to 4)
and skips points within two bins of j·fs/8. A point passes when its SNDR is
within 3 dB of the same build at zero skew. The zero-skew SNDR is computed by
the bit-accurate chain of double_model.py, which is exact for these records
because the quantization error of a k/512 tone repeats every 512 samples.
``python3 dv/scripts/sweep.py --write-ci`` regenerates the subset, and
``--full`` runs every k from 1 to 252 with 20 sets outside CI.

Status
------

Run so far: the deriv testbench in all nine configurations (pass), the
xcorr_solve testbench against the RTL (stops on an assertion of the solver at
the first start) and the double model on the stimuli above. The top-level
cases have not been run, because the harness is not in place yet. The sweep
cases need an ``sndr`` check in the harness.
