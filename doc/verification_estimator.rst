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
est_five_tone_m4            m4       five tones of the reference paper, L 8192,
                                     μ 1/64, SFDR of 85 dB by block 510
est_five_tone_m4_t23        m4_t23   the same on a 23-tap M = 4 build (full
                                     suite)
est_single_tone_default     default  loop state after 80 steps against the
                                     double model, within 3000 loop LSBs
est_single_tone_m16         m16      the same on sixteen channels, within 4000
est_config_boundary         m4       L and μ written mid-block; counts show that
                                     each block uses its own L
est_overrange_gaps          m4       overrange bursts on one channel and gaps
est_clip_zero_skew          m4       clipping tone at zero skew, loop state
                                     within 2048 loop LSBs of zero
est_reset_mid_block         m4       reset in the window, then estimation again
est_track_fs16_m4           m4       track window at 32/512 fs, loop state
                                     within 0.002 T of the plant skew
sweep_ci_*                  m4       single-tone sweep subset
==========================  =======  ===========================================

Every case resets with ``reset 2``. The single-tone, gap and sweep cases run
with L = 4096 or less and μ = 1/8 so that a point converges in about 80
blocks and the suite fits its time budget. The five-tone cases keep
L = 8192 and μ = 1/64 of the reference paper.

The clipping case allows 2048 loop LSBs (6.1·10⁻⁵ T). With this stimulus the
bit-accurate chain wanders within ±900 loop LSBs from block 20 on, while the
double chain stays within ±254, so a tighter limit would fail a design that
follows the specification exactly.

Sweep
-----

The sweep subset takes every eighth k of k/512 fs from 1 to 249 with four
named skew sets (seeds 7100 to 7103, uniform in ±0.04 T on channels 2 to 4)
and skips points within two bins of j·fs/8, which leaves 28 frequencies and
112 cases. A point passes when its SNDR over 4096 samples after 80 blocks is
within 3 dB of the same build at zero skew. The zero-skew SNDR is computed by
the bit-accurate chain of double_model.py with Δt = 0, which is exact for
these records because the quantization error of a k/512 tone repeats every 512
samples. It is 73.81 dB for every odd k.

``python3 dv/scripts/sweep.py --write-ci`` regenerates the subset.
``python3 dv/scripts/sweep.py --full`` writes every k from 1 to 252 with 20
sets under build/sweep and runs them through dv/run_tests.py with that
folder as its build folder. ``python3 dv/scripts/sweep.py --chain`` runs the
bit-accurate chain of double_model.py as a closed loop for 80 blocks on every
point of the subset and prints its SNDR over 4096 samples with the final Δt,
the reference and the residual skew. ``--k`` and ``--sets`` restrict the grid
of ``--full`` and ``--chain``.

Results
-------

The runs below were made on the RTL with the x'' term of the skew stage
negated lane by lane, and with the top-level model as it stood at the same
time. The machine was shared with other jobs (load average 15 to 25).

* ``python3 dv/run_tests.py -j 4 --build DIR`` with every est_* case except
  est_five_tone_m4_t23 and the 112 sweep_ci_* cases as test names. Every case
  ran to its end without a lockstep mismatch, so the RTL and the model agree
  on every output sample and every register read of these cases. Seven est_*
  cases pass. est_five_tone_m4 misses its SFDR target and 76 of the sweep
  cases miss theirs (see Known failures). The same command, repeated on a
  later working tree with a changed rtl/mth_top.sv, gave the same verdicts
  and figures.
* Settling. A copy of est_five_tone_m4 whose only change is a
  ``sfdr 8192 -200 200`` after every ``wait_boundary 10`` up to block 510 was
  run with the same command and ``--cases``. Its figure at block 510 equals
  that of est_five_tone_m4.
* ``python3 dv/run_tests.py --suite full est_five_tone_m4_t23`` on the m4_t23
  variant of the runner gave 47.60 dB at block 510. The settling figures of
  both five-tone rows come from copies of the cases with a ``sfdr`` check
  every ten blocks, which are not kept.
* ``python3 dv/scripts/sweep.py --chain`` gives the same verdict as the RTL
  on each of the 112 points. Its SNDR agrees with the RTL's within 0.1 dB up
  to k = 233 and within 5.3 dB at k = 241 and 249, where the loop does not
  settle.

===========================================  ==========================================
Measurement                                  Result
===========================================  ==========================================
five-tone SFDR, m4 (31 taps), block 510      47.01 dB (85 dB required)
five-tone SFDR, m4, settling                 peak 48.55 dB at block 100, within 0.1 dB
                                             of 47.01 dB from block 220 on
five-tone SFDR, m4_t23, block 510            47.60 dB (85 dB required)
five-tone SFDR, m4_t23, settling             peak 47.88 dB at block 130, within 0.1 dB
                                             of 47.60 dB from block 190 on
single tone, default, RB against double      largest difference 94 loop LSBs
                                             (3000 allowed)
single tone, m16, RB against double          largest difference 531 loop LSBs
                                             (4000 allowed)
track at 32/512 fs, m4                       RB 333231, −693557, 490776 against plant
                                             335544, −671089, 503316, largest error
                                             6.7·10⁻⁴ T (0.002 T allowed)
clipping tone at zero skew, m4               RB −672, 0, 672 (2048 allowed)
sweep subset                                 36 of 112 points pass, worst miss below
                                             0.46 fs 54.96 dB (k = 233, set s02)
===========================================  ==========================================

Known failures
--------------

The failures below are listed in dv/tests/known_failures.txt. None of them is
an RTL fault.

* Five-tone. With digital correction alone the five-tone set settles at a
  residual of about 1.3·10⁻³ T, which limits the SFDR to 47.01 dB at block
  510 on m4 and 47.60 dB on 23 taps. The 85 dB target rests on the trim
  handoff, which is not built.
* Sweep. 76 of the 112 points stay more than 3 dB below the zero-skew
  reference of 73.81 dB. The residual skew left by digital correction grows
  faster than linearly with the plant skew (see Double-precision model), so the
  misses grow with frequency and with the size of the set. Set s03, whose
  largest skew is 0.027 T, misses at all 28 frequencies and is the worst at
  22 of them. At k = 241 and 249 (0.47 and 0.49 fs, above the 0.46 fs band
  of the differentiator) the loop does not settle. The specification relies
  on the trim handoff for large skews.

===========  ===========  ===========  ======
k            lowest SNDR  highest      misses
                          SNDR
===========  ===========  ===========  ======
9 to 57      67.50 dB     73.22 dB     13
73 to 121    65.42 dB     73.22 dB     14
137 to 185   61.77 dB     72.78 dB     21
201 to 233   54.96 dB     69.88 dB     20
241, 249     11.05 dB     58.01 dB     8
===========  ===========  ===========  ======

CI cost
-------

``python3 dv/run_tests.py --suite ci -j 4 --build DIR`` from an empty folder
took 7 min 56 s of wall time with four jobs on the shared machine (load
average 9 to 20). The five variant builds took about 2.5 min of it, and
every ci test, the six ci unit configurations and model_check ran with 94
passed, 0 failed and 77 known failures. The longest test is
est_five_tone_m4 (about 2.4 million cycles). It took about 3 min inside the
suite, and its settling copy took 111 s when run on its own.

The 112 sweep cases alone (``python3 dv/run_tests.py -j 4 --build DIR`` with
their names) took 3 min 1 s of wall time and 592 s of CPU time, which is
about 75 s on eight free cores. The suite was not timed with eight jobs,
because the machine was shared.

Not run
-------

The full sweep was not run. ``python3 dv/scripts/sweep.py --full --k 1 105
--sets s03 s05`` was run to check the script. It skips k = 1 as critical,
and both points at k = 105 miss (65.42 and 65.69 dB). The full suite was not
run with these cases, only est_five_tone_m4_t23 from it as described under
Results. Of the unit testbenches only the six ci configurations ran, inside
the ci suite, and all passed.

The trim handoff, the guard and power sequencing are not built, so nothing
here tests them.
