Matterhorn-TIADC specification
==============================

Matterhorn-TIADC sits between the deserialized sub-ADC lanes of an M-way
time-interleaved ADC and the downstream DDC. It runs on one clock (``i_clk``,
320 MHz) and carries LANES = 2M samples per cycle, so every channel gives two
samples per cycle. The correction path runs every cycle and never stalls. The
estimator watches the corrected stream in blocks, and between blocks it forms
new per-channel coefficients and hands them to the correction path and to the
trim DACs on one known frame.

This document defines the arithmetic and timing that the reference model
follows. Ports and registers are in the Matterhorn-TIADC interface
specification.

Build parameters
----------------

=========  =======  ==================  ==========================================
Parameter  Default  Supported           Meaning
=========  =======  ==================  ==========================================
M          8        4, 8, 16            sub-ADC channels
IN_W       12       12 to 14            input sample width
TAPS       23       odd, 15 to 31       differentiator length
DERIV2     1        0, 1                second derivative stage built
=========  =======  ==================  ==========================================

LANES = 2M and HALF = (TAPS − 1)/2. NB = ceil(HALF/LANES) is the number of
cycles of history and look-ahead that the differentiator needs.

Terms
-----

* A frame is M consecutive samples, channel 1 first.
* The aligned stream is the output of ingress. Aligned cycle a carries frame 2a
  on lanes 0 to M−1 (group 0) and frame 2a+1 on lanes M to 2M−1 (group 1), so
  lane s holds channel (s mod M) + 1. Sample s of aligned cycle a is sample
  n = LANES·a + s of the aggregate stream.
* T = Ts/M is the aggregate sample period.
* Rounding means round half up, that is floor(v + ½). A shift right is
  arithmetic (floor). sat_w(v) clamps v to the w-bit two's complement range.

Number formats
--------------

==============================  ==================================================
Quantity                        Format
==============================  ==================================================
Δt (dt)                         18-bit signed, LSB 2^−19 T, range ±0.25 T
Skew loop state                 24-bit signed, LSB 2^−25 T (Δt plus six bits)
c2 = ½Δt²                       20-bit unsigned, LSB 2^−24 T²
Trim code                       7-bit signed, nominal LSB T/512 (1024 Δt LSBs)
Level-stage sample (lvl)        18-bit signed, output LSB
Differentiator output (xd, x2)  21-bit signed
Gain                            24-bit unsigned, 1.0 = 2^22
Offset                          20-bit signed, LSB 2^−4 output LSB
Offset loop state               26-bit signed, LSB 2^−10 output LSB (offset plus six bits)
Corrected sample (y)            16-bit signed
Correlator and R'ss sums        48-bit signed, saturating
μ, L                            2^−k with k 0 to 15, 2^l with l 10 to 16
==============================  ==================================================

Correction datapath
-------------------

Ingress
~~~~~~~

The input is registered. Each input lane l is then delayed by DLY[l] cycles
(0 to 3) and rotated, so aligned lane s takes delayed input lane
(s + ROT) mod LANES. A sample on input lane l in input cycle c therefore
appears on the aligned stream in cycle c + 2 + DLY[l] on lane
(l − ROT) mod LANES, where cycle numbers are clock cycles.

An aligned cycle is valid when every one of its samples came from an input
cycle with ``i_valid`` high and its block is not in off. In an invalid aligned cycle every sample and
overrange tag is forced to zero. With nonzero delays a one-cycle input gap can
make two aligned cycles invalid. The overrange tag of a sample is its
``i_ovr`` bit.

Level stage
~~~~~~~~~~~

Per lane, with the offset and gain of the lane's channel, or with offset 0
and gain 1.0 in a bypass cycle::

    xs  = x · 2^(16 − IN_W)
    lvl = sat_18( floor( ((xs · 2^4 − offset) · gain + r · 2^21) / 2^26 ) )

The rounding constant r is a dither, an odd number from 1 to 31 that changes
from lane to lane and from cycle to cycle. Without it the four fractional
bits of the offset would never reach the output at a gain of exactly 1.0,
because xs is a whole number and the rounding of xs − offset/16 is then the
same for every sample. With r spread evenly over the 16 odd values, the mean
of lvl is (xs·2^4 − offset)·gain/2^26 exactly, and the added noise is at most
1/12 output LSB², against 21.3 output LSB² of quantization noise of a
12-bit input. At offset 0 and gain 1.0 (bypass) lvl = xs for every r.

The dither comes from a 32-bit Galois LFSR s with the polynomial
x^32 + x^22 + x^2 + x + 1. In the first cycle with ``i_rst_n`` high s is 1,
and in every later clock cycle, off included, it becomes
(s >> 1) XOR (0x8020_0003 when bit 0 of s is set, else 0). Lane l of the
aligned cycle that leaves ingress in a cycle with LFSR state s takes::

    u_l = 8·s[(l + 24) mod 32] + 4·s[(l + 16) mod 32] + 2·s[(l + 8) mod 32] + s[l]
    r_l = 2·u_l + 1

Offset resolution. Let e_c be the residual offset error of channel c against
channel 1, so e_1 = 0 and \|e_c\| ≤ e for a largest residual e. The errors
repeat every M samples and put a spur at k·fs/M of amplitude 2·\|E_k\|, or
\|E_k\| at fs/2, where E_k = (1/M)·Σ_c e_c·e^(−j2πk(c−1)/M). For M = 4 this
gives::

    fs/4:  2·|E_1| = ½ · sqrt( (e_1 − e_3)² + (e_2 − e_4)² )  ≤ (√5/2) · e = 1.118 e
    fs/2:  |E_2|   = ¼ · |e_1 − e_2 + e_3 − e_4|              ≤ (3/4) · e  = 0.75 e

The fs/4 bound is reached with e_3 = ±e and e_2 = −e_4 = ±e. The offset loop
stops once its step rounds to zero, which leaves up to 2^(k_off−1) state LSBs
(1/32 output LSB at k_off = 6), and the rounding of the applied offset adds
up to half an offset LSB (another 1/32 output LSB). So e is 1/16 output LSB.
The old format, a 16-bit offset in whole output LSBs, left e at half an
output LSB. The five-tone case (est_five_tone_m4) drives five tones of
0.18 FS each on a 12-bit input, so one tone has an amplitude of
0.18 · 2^15 = 5898 output LSBs. Against that carrier the worst spurs are:

================================  ===========  ===========
Largest residual e                fs/4         fs/2
================================  ===========  ===========
1/2 output LSB (old format)       −80.5 dBc    −83.9 dBc
1/16 output LSB (this format)     −98.5 dBc    −102.0 dBc
================================  ===========  ===========

The target is a worst spur at least 6 dB under −85 dBc, that is at or below
−91 dBc. The old format missed it by 10.5 dB at fs/4, and the present one
meets it with 7.5 dB to spare.

The old format reached its fs/4 worst case when the plant offsets of
channels 2 to 4, less the offset of channel 1, lay half an output LSB
(1/32 input LSB) away from a whole output LSB, with channels 2 and 4
rounding in opposite directions. For example, with the five-tone case's
offset of 0.37 input LSB on channel 1, plant offsets of −1.2175, 1.83875
and −0.73 input LSBs put the differences at −25.4, 23.5 and −17.6 output
LSBs. The loop then leaves errors of −0.4, −0.5 (or +0.5) and +0.4 output
LSB, and the fs/4 spur is at −81.9 dBc. The input noise moves an exact half
either way from block to block, so channels 2 and 4 are kept 0.1 output LSB
inside the half. With the present format and the reset k_off of 2, the dead
band is 2 state LSBs, so only the rounding of the applied offset is left.
The differences are −406.4, 376 and −281.6 offset LSBs, the errors are
0.025 output LSB or less, and the fs/4 spur is at −107.5 dBc.

Differentiator
~~~~~~~~~~~~~~

The differentiator is an antisymmetric FIR across the aggregate stream with
integer coefficients C_i (i = 1 to HALF) that carry DERIV_CF = 14 fractional
bits::

    xd[n] = floor( (Σ_i C_i · (lvl[n+i] − lvl[n−i]) + 2^13) / 2^14 )

The sum never leaves 21 bits, because Σ 2|C_i| < 2^17 for every table. The
coefficient tables are listed in the document Differentiator coefficients. They are designed
for 0 to 0.46 fs and their accuracy is given there.

When DERIV2 = 1 the same filter is applied to u[n] = floor((xd[n] + 4) / 8)
and gives x2[n]. The samples n ± i reach across cycles, including invalid
ones, whose samples are the level stage's response to zero input.

Skew stage
~~~~~~~~~~

Per lane, with the Δt (dt) and c2 of the lane's channel::

    c2  = floor( (dt² + 2^14) / 2^15 )
    sum = lvl · 2^19 − dt · xd − ceil( c2 · x2 / 4 )
    y   = sat_16( floor( (sum + 2^18) / 2^19 ) )

The second-order term is subtracted. The differentiator does not use the
centre sample, so xd and x2 estimate the derivatives at the nominal instant
nT, not at the skewed instant nT + Δt. Expanding x = s(nT + Δt) about nT then
gives s(nT) ≈ x − Δt·x' − ½Δt²·x''. The form x − Δt·x' + ½Δt²·x'' holds only
for derivatives taken at the skewed instant, which is the case when every
channel carries the same Δt. The subtracted term then leaves Δt²·x''. With
channel 1 as the reference at Δt = 0 that case does not arise in calibration,
but it does after a factory load of equal skews. On the five-tone set with
digital correction alone, the double-precision model of the algorithm
(``dv/scripts/double_model.py --five-tone``, 250 blocks) settles at a largest
residual of 2.4·10⁻³ T with the added term, 1.5·10⁻³ T with no term
(``--deriv2 0``) and 1.3·10⁻³ T with the subtracted term.

In a bypass cycle dt and c2 are taken as zero, so y = lvl = xs. The x2 term
is zero when the x'' stage is disabled or not built. The x''
enable, like Δt, c2, offset and gain, changes on the commit frame. The
estimator tap is y with its ``o_ovr`` flag ahead of the output register. The
estimator reads it only in estimation blocks. ``o_ovr`` is
the sample's overrange tag or a saturation in the level or skew stage. In
bypass no saturation can occur, so ``o_ovr`` is the overrange tag. When an output cycle is not
valid, its ``o_data`` and ``o_ovr`` are zero.

Latency
~~~~~~~

Latency is fixed per build and does not depend on mode::

    LAT = 2 + 3 + (NB + 4) · (1 + DERIV2) + 4 + 1

=================  ====  ======  ===
Build              NB    DERIV2  LAT
=================  ====  ======  ===
M = 8, 23 taps     1     1       20
M = 4, 31 taps     2     1       22
M = 16, 31 taps    1     1       20
M = 4, 15 taps     1     0       15
=================  ====  ======  ===

A sample on input lane l in input cycle c leaves on ``o_data`` lane
(l − ROT) mod LANES in cycle c + LAT + DLY[l]. The latency limit of 24 cycles
covers the lane delay, so a build accepts lane delays only up to
DLY_MAX = min(3, 24 − LAT). DLY_MAX is 2 for the M = 4 builds with NB = 2 and
3 for the others.

Clean cycles
~~~~~~~~~~~~

Aligned cycle a is clean when aligned cycles a − W to a + W are all valid,
where W = NB · (1 + DERIV2). The estimator uses only samples of clean cycles,
because x' and x'' of other samples mix in zeroed input.

Blocks
------

The block timer in ingress counts block cycles at the aligned stream. A block
is a settle interval of G = 512 cycles followed by an accumulation window.

Block cycles are clock cycles. The first cycle with ``i_rst_n`` high is block
cycle 0 of the first block, in the reset mode (bypass).

=======================  =======================================================
Block cycle              Event
=======================  =======================================================
0                        first cycle of the block, its configuration fixed
RESULT_CYCLE = 63        previous block's results stored at the end of the cycle
DECIDE_CYCLE = 300       every block-end proposal is ready
COMMIT_CYCLE − 2 = 318   coefficient state, status and causes written at the end of the cycle
COMMIT_CYCLE = 320       ``o_trim_code`` and the RB registers show the commit set
G = 512                  first cycle of the accumulation window
G + WIN − 1              last cycle of the block (the boundary cycle)
=======================  =======================================================

The window is WIN = L/2 cycles with both groups accumulated, except in track,
where it is L cycles with group 0 accumulated in its first half and group 1 in
its second half. Either way every channel gets L frames per window, so the
included-frame counts never exceed 2^16. At (2j+1)·fs/(4M) the two halves
are a quarter period apart, so their y² and product terms cancel. Note that
a tone x·fs/L away turns by 4πMx between the halves, so the cancellation
fails near these frequencies, and the terms that remain pull the gain and
skew loops in track (design review M1). Only estimation blocks (every acquire
block, and one track block in 2^DUTY) accumulate and mark their last window
cycle. Other blocks have the same
length but leave the estimator idle.

The commit frame of a block is block frame 2·COMMIT_CYCLE + TRIM_LAT, with
the TRIM_LAT of the current block, where
block frame f is the frame in group (f mod 2) of block cycle floor(f/2). The
block's commit set takes effect at the level stage and at the skew stage on
exactly that frame, group 1 included. A trim DAC model that applies a new code
TRIM_LAT frames after the aligned frame that leaves ingress in the cycle the
code first appears therefore lands its change on the commit frame. Because
TRIM_LAT counts from the ingress output, it must cover the DAC and sub-ADC
latency plus the path through ingress, which is at least 2·(2 + max DLY)
frames. A latency below that can match no DAC, so the block uses
TRIM_LAT = max(CONFIG.TLAT, 2·(2 + max DLY)), with the largest lane delay
of the block's configuration; CONFIG.TLAT reads back as written, and the
latency in use is not readable. At reset (every DLY zero) TRIM_LAT is 4
frames, so the reset commit frame is block frame 644, in group 0. The floor
is even, so a CONFIG.TLAT below it moves an odd commit frame into group 0.
Software programs CONFIG.TLAT to the DAC's latency plus that of the path
through ingress. The commit frame is at most block frame 640 + 127 = 767,
which is cycle 383, before the accumulation window starts at G = 512.

Coefficients change only on the commit frame, which lies in the settle
interval, so every accumulation window is measured with one coefficient set.
In this sense coefficient sets are committed only at block boundaries, and
this is the property that the commit proof states.

The configuration that software committed, and a mode change, apply at a block
boundary. The block's configuration is latched at the boundary and holds for
the whole block, from block cycle 0 (the lane delays and the rotation
included). The block-end work of block j is done in the settle interval
of block j+1 with block j's μ and estimation attribute. The commit frame, the
x'' enable and the load and capture requests belong to block j+1. In off the timer stands at a
boundary every cycle, so leaving off starts block cycle 0 two cycles after the
APB access phase that wrote the mode.

A block in off has no settle interval. When off follows an estimation block,
the last cycles of its window still pass the estimator tap, and the sums of
that window are copied into the block registers and cleared as in any other
mode. They are
never stored or committed, because off has no RESULT_CYCLE or COMMIT_CYCLE
and the block after off reports on off. The first estimation block after off
therefore starts from cleared sums, and its counts are at most L.

Estimator
---------

Correlators
~~~~~~~~~~~

For every accumulated frame, with y(1) to y(M) the frame's corrected samples
at the estimator tap and y(0) channel M of the frame before it::

    P_m = y(m) · (y(m+1) − y(m−1))      m = 1 to M−1
    R   = y(1) · (y(3) − y(1))

A sample is bad when its tap overrange flag is set or its cycle is not clean.
After reset the cycle before the first tap cycle counts as bad.
P_m of a frame is accumulated only when y(m−1), y(m) and y(m+1) are all good,
and R only when y(1), y(2) and y(3) are. Each of the M sums has its own
included-frame count. The unit also sums, for the quality check of the
runaway stop::

    U = Σ_{m=1}^{M} (y(m−1) + y(m))²

where a pair's term enters only when both of its samples are good. U is
56 bits wide, saturates, and has no count of its own. The sums are 48-bit and saturate. When both groups of a
cycle are accumulated the cycle's two terms are added to the sum at once
before saturation.

When the last window cycle passes the tap the sums and counts are copied into
block registers (d_1 to d_{M−1}, R'ss, U and the counts) and cleared. At the end
of block cycle RESULT_CYCLE of the next block they are stored in the result
registers, if the block that ended was an estimation block (acquire or
track).

Solver
~~~~~~

N = M·Γ⁻¹, where Γ is built by the cyclic-shift rule of the reference paper
with channel 1 as the reference. N has integer entries. For M = 4::

    N = [ -1  2  1 ]        Γ⁻¹ = N / 4
        [ -2  0  2 ]
        [ -3 -2 -1 ]

For channel c (2 to M), with row c−1 of N and μ = 2^−k of the block::

    num_c    = Σ_m N[c−1][m] · d_m
    e        = position of the leading one of |R'ss|
    f        = the six bits of |R'ss| below the leading one (zero-filled)
    RECIP[f] = floor( 2^13 / (1 + (f + ½)/64) + ½ )
    sh       = 26 − k − log2(M) − 13 − e
    p        = −sign(R'ss) · num_c · RECIP[f]
    step_c   = sat_24( p · 2^sh )              when sh ≥ 0
    step_c   = sat_24( floor((p + 2^(−sh−1)) / 2^(−sh)) )   when sh < 0

With digital correction alone, x' is formed from uncorrected neighbours,
whose own skews enter it to first order. The loop then settles with a
residual that grows faster than linearly with the skew (about 1.3·10⁻³ T for
the five-tone set of the reference paper). The design therefore relies on the
trim handoff to keep the digital Δt within about one trim LSB, and the
five-tone target of 85 dB rests on it.

The step is in loop-state LSBs (2^−25 T). Every step is zero when the
smallest of the M included-frame counts is below the largest minus one eighth
of it (cnt_min < cnt_max − floor(cnt_max/8)). Unequal counts scale the loop
gain of each correlator's mode, and this rule keeps the ratio within 8/7. The solver starts once per
estimation block, so two starts are at least 1024 cycles apart. It is zero when R'ss is zero. The loop state
becomes sat_24(state + step_c) at the commit, and the Δt used by the skew
stage is sat_18(floor((state + 32) / 64)).

Calibration loops
-----------------

Every estimation block yields block statistics at the tap. In the settle
interval of the next block the solver, the gain and offset unit and the
guard's detectors turn them into proposals, which are ready by block cycle
DECIDE_CYCLE = 300. The guard and the trim unit then decide the commit set,
and the state bank takes it at the end of block cycle COMMIT_CYCLE − 2 = 318.
Every status bit, counter and interrupt cause that a commit changes is
updated on the same clock edge, so it reads back from block cycle 319. All
block-end work uses the configuration of the block that ended (its mode,
phase, estimation attribute and loop fields), latched with its sums.

Loops by mode and phase
~~~~~~~~~~~~~~~~~~~~~~~

A block's mode, acquire phase and estimation attribute are fixed at its
start. The loops that the commit of an estimation block may move are:

================  ===========================================
Block             Loops allowed to adapt
================  ===========================================
acquire, offset   offset
acquire, gain     offset, gain
acquire, skew     offset, gain, skew (with trim jumps)
track             offset, gain, skew (with trim track moves)
other modes       none (the block is not an estimation block)
================  ===========================================

The skew loop also needs a solver result that arrived after the previous
commit. A loop that is allowed and not frozen adapts. Channel 1 never
adapts and its trim code never moves.

Gain and offset statistics
~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame of an accumulated group is whole when every one of its M tap
samples is good (the rule of the correlators: no tap overrange flag and a
clean cycle). Only whole frames enter these sums, so every channel's sums
cover the same frames. For channel c and block frame parity g (0 for group
0, 1 for group 1)::

    S_c = Σ y_c            A_c = Σ (−1)^g · y_c          Q_c = Σ y_c²
    N   = number of whole frames

Every channel also has half sums S_c,h and Q_c,h, where h is 0 in the first
half of the accumulation window and 1 in the second (block cycles G to
G + WIN/2 − 1, then the rest), so S_c = S_c,0 + S_c,1 and Q_c = Q_c,0 + Q_c,1. The sums are exact (S and A 33-bit, Q 48-bit).
With l = log2 L of the block that ended, the proposals are::

    step_ofs_c  = sat_26( floor( (S_c − S_1 + 2^(sh−1)) / 2^sh ) ),   sh = l + k_off − 10 > 0
    step_ofs_c  = sat_26( S_c − S_1 )                                  sh = 0
    e           = position of the leading one of Q_1
    g_c         = Q_1 − Q_c
    step_gain_c = sat_25( floor( (g_c + 2^(s−1)) / 2^s ) )   when s = e + k_gain − 22 > 0
    step_gain_c = sat_25( g_c · 2^(−s) )                     when s ≤ 0

step_gain_c is zero when Q_1 is zero, and both steps of channel 1 are zero.
The level stage subtracts the offset, so a positive step_ofs moves a channel
whose mean is above channel 1's down. The step is in offset loop-state LSBs
(2^−10 output LSB). The offset loop state becomes sat_26(state + step_ofs),
and the offset that the level stage applies is
sat_20(floor((state + 32)/64)). The gain becomes
clamp(gain + step_gain, 0, 2^24 − 1). The six extra bits keep the loop's dead
band, 2^(k_off−1) state LSBs, below 1/32 output LSB for every k_off up to 6,
and k_off is limited to 6 for this reason.
Because Q_1/2^e lies in [1, 2), the gain loop gain per block lies between
2^(1 − k_gain) and 2^(2 − k_gain). Note that the divisor of the offset step is
L, not N, so excluded frames lower the loop gain a little.

Freeze checks
~~~~~~~~~~~~~

The guard reads the same statistics, the correlators' R'ss and counts, and
the block's configuration. A QUIET_THR, DET_THR or RSS_THR of zero turns its
check off.

* Quiet input. Let N_h be the number of whole frames in half h, the frames
  that enter the half sums. Half h is quiet when N_h is zero or::

      Σ_{c=1}^{M} ( N_h · Q_c,h − S_c,h² )  <  M · QUIET_THR · N_h²

  that is, when the mean over the channels of each channel's AC power in the
  half, (N_h·Q_c,h − S_c,h²)/N_h², is below QUIET_THR. The block is quiet when
  either half is quiet. The test is exact (N_h ≤ 2^15, and the terms fit
  67 bits at M = 16), so a DC input reads as quiet at any level and whatever
  frames a gap removes. Every channel counts, so a tone that one channel
  happens to sample at its zero crossings is not quiet (a tone at fs/16 on
  M = 4 in track, which channel 1 can see as zero, is the case that a check
  of channel 1 alone gets wrong). In track each half holds one group only, so
  every channel is sampled every 2M samples there, and a tone at any critical
  frequency reads as quiet. In acquire so does a tone at an even k.
* Critical frequencies. For k = 1 to M let V_c = A_c for odd k and S_c for
  even k, and V'_c = floor(V_c / 2^l). With the twiddle table
  TW[j] = round(256·cos(πj/16)), j = 0 to 31, and J = 16/M::

      Re_k = Σ_{c=0}^{M−1} V'_c · TW[(k·c·J) mod 32]
      Im_k = Σ_{c=0}^{M−1} V'_c · TW[(k·c·J + 24) mod 32]
      E_k  = Re_k² + Im_k²
      P'   = floor( (Σ_c Q_c) / 2^l )
      E'_k = E_k       for k < M,      E'_M = floor(E_M / 2)
      hit_k  when  E'_k > DET_THR · P' · 2^(log2 M − 1)

  Channel index c counts from 0 here. A tone at k·fs/(2M) holding a fraction
  ρ of the power gives E'_k ≈ ρ·P'·2^(15 + log2 M), so it is detected when ρ
  exceeds about DET_THR/2^16. The fine threshold matters because a tone of
  ρ = 10⁻³ at a critical frequency already pulls the skew loop by about
  10⁻³ T. det_odd is any hit at odd k and det_even any hit at even k.
  DET_THR resets to 1024 (ρ = 1/64), because the quiet check does not stand
  in for the detectors in acquire at odd k (a tone at 0.125 fs on M = 4 is
  k = 1, and every channel sees its full AC power there). The reset value
  sits between two readings of E'_k/(P'·2^(log2 M − 1)):

  - a clean tone at its own critical frequency reads about 2^16 (65,450 to
    65,630 for every k on M = 4, 8 and 16, the spread coming from the
    rounded twiddles)
  - white noise reads 2^17/(M·L) on average at each k, which is 32 for the
    shortest block on M = 4 (L = 1024), and the reading is exponentially
    distributed, so 1024 is reached with a probability of about e^−32 per
    block

  A tone that is not at a critical frequency reaches a detector only through
  the block sum of its beat against that frequency. For a tone three 512ths
  of fs from a critical frequency on M = 4 that is at most
  2^16/(L·sin(3π/128))², or 12 at L = 1024. A tone at k/512 fs completes
  whole cycles in every block and reads below 1. Software can lower DET_THR
  towards 66 (ρ = 10⁻³) when the block is long and the input is clean.
* Plausible offsets. ofs_implausible is set when ``|S_c − S_1| >
  OFS_PLAUS · 2^l`` for any channel, so an OFS_PLAUS of zero flags every
  nonzero mean difference.
* Low R'ss. rss_low is set when ``|R'ss| · 2^10 < RSS_THR · Q_1``.
* Frame balance. frames is set when the smallest of the M correlator counts
  is below the largest minus one eighth of it, or the largest is zero. This
  is the solver's own rule, so those steps are zero as well.
* Clipping. clipped is set when N < L − floor(L/64). Whole-frame exclusion
  keeps frames whose peaks fall on some channels and not on others, so under
  clipping the channels' Q are no longer comparable (a tone at 373/2048 fs
  driven 0.17 dB over range would settle channels 2 and 3 of M = 4 at a
  gain error of 13 %). The pairs that survive also favour the low part of a
  tone's envelope, which biases the correlators and the quality figure, so
  clipping freezes the skew loop as well.

============================  ==========================================
Reason                        Frozen loops
============================  ==========================================
quiet, det_odd, hold          offset, gain, skew
det_even                      gain, skew, and offset when ofs_implausible
clipped                       offset, gain, skew
rss_low, frames, stop         skew
============================  ==========================================

An even-k detection reads the channel means, so an offset mismatch looks
exactly like a tone at q·fs/M. The offset loop therefore keeps running under
it while every mean difference is plausible, in every phase. OFS_PLAUS must
be small (128 output LSBs by default), because on M = 8 and 16 a tone at
0.125 fs is an even-k detection, and with a large limit the offset loop would
learn that tone as offsets and remove it from the output. A frozen loop
keeps its state bit for bit, and a frozen skew loop moves no trim code and
counts no window block. The solver runs regardless and its steps are
dropped.

Step limit, drift and snapshot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the skew loop adapts, each channel's step is clamped to ±STEP_LIM
(loop-state LSBs, zero means no limit), and a clamp is flagged and counted.
STEP_LIM resets to 131072, two trim LSBs of Δt per block. Above the
differentiator band the loop gain of a tone grows without bound, and
without the limit the digital loop alone saturates there (see Loop gain above
the differentiator band). Below the band the limit does not act on the
five-tone set at μ = 1/64, whose largest step is 0.87 trim LSBs.
The proposed state is state_p = sat_24(state + step). Its static skew is
z = state_p − 65536·code (65536 loop-state LSBs are one trim LSB), which a
trim move leaves unchanged.

The guard keeps, per channel, a snapshot of offset loop state, gain, skew loop state and
code, and a window reference z_ref. A window counter counts track commits
in which the skew loop adapted. At such a commit:

1. If DRIFT_LIM is not zero and ``|z − z_ref| > DRIFT_LIM`` for any channel, a
   drift event rolls the whole bank back to the snapshot, bit for bit,
   instead of the normal update. The clamps of the rejected proposal are
   flagged and counted. z_ref takes the snapshot's static skews,
   the hold counter is set to HOLD, the window counter and mark are cleared,
   and the ROLL interrupt cause is set. Rebasing z_ref here keeps a zero HOLD
   from rolling back again at every later block.
2. Otherwise the window counter counts the block. A clamp marks the window.
   When the counter reaches WINDOW, the snapshot takes the new set if the
   window is unmarked, z_ref takes the new static skews, and the counter and
   mark clear.

While the hold counter is not zero, every estimation block is frozen with
reason hold, and its commit decrements the counter. The commit that brings
it to zero sets z_ref to the current static skews and restarts the window,
so a window never spans a hold. A factory load writes current set, snapshot
and z_ref together, clears the hold and restarts the window, and so does
the commit in the first block of every track entry (after its normal update). The drift
check runs in track only.

Runaway stop
^^^^^^^^^^^^

Above the differentiator band a loop that reads the wrong sign drives the
channel's correction away from its skew, in acquire through its jumps and
digital state, and in track as a code that walks one LSB every TRIM_COUNT
blocks while Δt stays small (see Loop gain above the differentiator band).
The guard judges each channel by its whole correction relative to
channel 1, and the output of the live set against the output of the set
that the run started from, and stops such a loop at zero relative
correction. The stop lasts a back-off length that doubles on repeated
events, and with STOP_SIG not zero it also waits for a change of the input
(see Release). The loop then adapts again by itself.

**Check.** At every commit in which the skew loop adapts, with TRIM_EN set
or clear, the guard forms for each channel c = 2 to M::

    w_c = (state_p,c − 65536·code_c) − (state_1 − 65536·code_1)

with the codes as they stand before the commit. w_c is the channel's static
skew relative to channel 1, so a trim move leaves it unchanged, and a code
that walks while Δt stays small moves it by one trim LSB a move. When
RUN_LIM is not zero, a runaway event occurs when, for any of channels 2
to M, ``|w_c| > 65536·RUN_LIM`` or the proposed state state_p,c lies at its
saturation (−2^23 or 2^23 − 1). RUN_LIM is in trim LSBs (field
RUN_CFG.LIM), and zero turns the check off.

A loop that reads the right sign settles at Δt = τ/g above the band, where
τ is the channel's skew relative to channel 1, and it reaches that value
before its first acquire jump, so \|w_c\| can reach τ/g with TRIM_EN set
or clear. With estimation noise and trim moves off it goes up to 1.15·τ/g
in the double model (81.4 trim LSBs with 31 taps on set s06 at 251/512 with
0.5 LSB of noise, and 93.5 with 23 taps on s12 at 252/512). The reset value
of RUN_LIM is therefore about 1.24 times the largest τ/g at 249 to 252/512
for a relative skew of 0.04 T (20.48 trim LSBs), the range of the sweep,
rounded up to a multiple of 8 and at most 120, and it depends on the
build's taps:

=====  =============  ======  =======
Taps   g at 252/512   τ/g     RUN_LIM
=====  =============  ======  =======
15     0.193          105.9   120
17     0.208          98.3    120
19     0.222          92.4    120
21     0.235          87.1    112
23     0.247          82.9    104
25     0.258          79.3    104
27     0.268          76.4    96
29     0.279          73.5    96
31     0.289          71.0    88
=====  =============  ======  =======

(g from the tap table by ``tone_gain`` of the double model, τ/g in trim
LSBs.) A larger relative skew above the band needs a larger RUN_LIM, up to
127. With 15 to 17 taps and TRIM_EN clear, a loop that reads the right sign
can need nearly the whole state range at 252/512 (126.2 trim LSBs with
15 taps on set s12 in the double model), so there the stop can act on it
and leave the output at its bypass quality. With trim moves on the largest
is 105.0 trim LSBs. The saturation test catches a loop whose state saturates below
RUN_LIM, which happens when channel 1's state or a code difference that
software loaded takes up part of the state's range.

**Quality check.** The limit test acts late. A loop that reads the wrong
sign takes the output well below its bypass quality long before its
correction passes RUN_LIM (10 to 11 dB below at 252/512 on set s07), because
RUN_LIM must clear the τ/g of loops that read the right sign. The quality
check judges the output itself. Near fs/2 adjacent samples nearly cancel,
so U of the correlator unit (see Correlators) holds the interleaving
mismatch of the output (the skew residuals, and any gain or offset
residual) on top of the tone's own leakage of 4·sin²(ε/2) of its power per
pair. The guard forms the quality figure::

    V = λ(U) − λ(Q_1)

in 1/64 octave, with λ of the Release paragraph. Lower is better. When V
rises the guard goes back to the best set it has seen, so a rise that comes
from the input rather than from the loop costs a pause of the loop and no
calibration.

A quality block is an estimation block in the acquire skew phase or in
track that has no freeze reason other than ofs_implausible (no quiet,
det_odd, det_even, rss_low, frames, clipped or hold), and whose U and Q_1
are not zero. The stop is not a freeze reason, so a stopped block can be a
quality block. Q_1 is the sum of the Gain and offset statistics, over whole
frames, and U follows the correlators' group rule, so in track each half of
the window holds one group. U cannot overflow its 56 bits (it is at most
M·L·2^32 ≤ 2^52). QUAL_LIM is a loop field of the block, latched with its
sums like RUN_LIM.

The guard keeps a reference V_ref, the level L_ref = λ(Q_1) taken with it,
a flag that tells whether the reference is set, an over flag, a count of
level moves (0 to 4), and a quality snapshot: the loop state and trim code
of channels 2 to M. V and V_ref are 13-bit signed, and V_ref + QUAL_LIM and
V_ref + 2·QUAL_LIM are formed without wrap. Taking the reference means:
V_ref takes V, L_ref takes λ(Q_1), the snapshot takes the set that the
block was measured with (the bank before the commit), the reference sets,
and the over flag and the level count clear. At a commit after a quality
block, in this order:

1. Level. With the reference set, a block with \|λ(Q_1) − L_ref\| > 64
   (the input level moved by more than 3 dB) is a level move. A level move
   increments the level count, and at 4 the reference is taken. Otherwise
   a level move changes nothing more at this commit (it is not checked and
   does not update the reference). A block that is not a level move clears
   the level count.
2. Check. A commit that is not a level move is checked when the skew loop
   adapts at it, the reference is set, QUAL_LIM is not zero, and its block
   is not in an acquire skew phase in which a jump has been made (acquire
   skew phase and some channel's JSIGN not zero, the acquire state before
   the commit, see Trim handoff). A checked commit is over when
   V > V_ref + QUAL_LIM. A quality event occurs at a checked commit when
   V > V_ref + 2·QUAL_LIM, or when it is over while the over flag is set.
   The over flag is kept across commits that are not checked, so two
   checked commits in a row need not be two blocks in a row.
3. Update, when no event occurs and the commit is not a level move. With
   the reference clear, or with the skew loop stopped at this commit, the
   reference is taken, so during a stop it follows the figure of the
   stop's set. Otherwise, at a checked commit, the over flag takes the
   commit's over, and when V + QUAL_LIM < V_ref, V_ref takes V + QUAL_LIM
   and the snapshot takes the set that the block was measured with.

Last of all, reset, a factory load, every runaway event, every drift event
and the commit in the first block of an acquire entry clear the reference,
the over flag and the level count. A track entry keeps them. Commits after
other blocks change none of this state.

The reference is therefore the figure of the set that the run started
from (the first quality block of an acquire skew phase or after a clear,
or the set of a stop, whose figure it follows while the loop is stopped),
lowered as the loop improves to QUAL_LIM above the best figure seen, and
the snapshot holds the set of the last figure that lowered it. A quality
event occurs when the output is worse than the reference by more than
2·QUAL_LIM at one checked commit, or by more than QUAL_LIM at two checked
commits in a row. Two in a row keep block-to-block noise of V (σ of about
4 units at L = 1024 on a noise-like input, about 1.4 at the reset L) from
raising events, and the single test at twice the limit ends a large loss
after one commit.

A quality event writes the snapshot (see Event) and starts a stop. On a
stationary input the snapshot's figure was at most the run's start figure,
so the output goes back to a quality at least as good as where the run
began, which is the bypass quality when the run began from a stop or from
zero correction. V also moves with the input: a tone that changes
frequency, a change of the common DC (which the offset loop does not
remove and which enters U four times as strongly as Q_1), and in track a
tone near (2j+1)·fs/(4M), whose V depends on its phase because each half
window holds one group (the band is the one of design review M1). Such a
rise raises a quality
event as well, and the loop then pauses at the best set it had and takes a
new reference during the stop. That set corrects the hardware, except that
above the band its digital part holds τ/g rather than τ: in
guard_quality_input_change_s07 a set taken at 252/512 gives 53.5 dB when
the tone returns to 97/512, against 31.4 dB in bypass, until the loop
adapts again after the stop. The level test keeps a change of the input
level, which moves the noise and offset parts of U against Q_1, from being
read as a change of quality, and takes a new reference when the new level
holds for four quality blocks. Input whose level moves by more than 3 dB
at least every fourth quality block therefore leaves the check blind, and
the limit test is the backstop there.

Below fs/4 U is dominated by the input itself and V hardly moves with the
skew, so the check catches little there, where the estimator reads the
right sign. U weights the skew pattern of image k by 4·sin²(πk/M), so a
pattern that changes slowly across the channels is seen weakly: on M = 4 a
set with the same V as the bypass set can be up to 3 dB (10·log10 2) worse,
and on M = 8 and 16 a loop that drifts along such a pattern can end some
dB below bypass before the check acts. The limit test stays the backstop
for every input.

Above the band an acquire jump overshoots at g < 1 (see Loop gain above the
differentiator band), and a loop that reads the right sign can need far more
adapting commits than ACQ_WAIT to settle again, because STEP_LIM bounds its
steps. The output then passes through figures well below its bypass quality
while the bracket converges, whichever sign the loop reads, so the check is
not made after the first jump of an acquire skew phase, and the acquire
skew phase is not held to the bypass quality. The check acts again from the
first track block, against the reference and snapshot as they stood before
the first jump, which a loop that settled before jumping has lowered to its
settled figure and set. A loop that ends acquire worse than that raises an
event in its first track commits and goes back to that set.

A step is judged on the block measured after it, so the wrong steps of a
run stay in place for at least one estimation interval (2^DUTY blocks each
in track) before the event replaces them, and longer when the first wrong
steps are small: STEP_LIM moves the digital correction by at most
g·STEP_LIM a commit above the band. QUAL_LIM is in 1/64 octave (field
QUAL_CFG.LIM), zero turns the check off, and it resets to 8, an eighth of
an octave of U. Above the band V moves by about 10 to 17 units for each dB
of output quality (double model, sets s07, s09 and s11 at 251 and
252/512), so the reset limit lets a run lose up to about 0.8 dB before it
is over and 1.6 dB at one commit. At the reset L the block-to-block spread
of V (about 1.4 units) gives no false event in 2·10^7 commits in the double
model. At L = 1024 on noise-like input the limit of 8 gives a false event
about once in 260 checked commits, which costs a pause and a return to the
best set, and software that runs such short blocks should raise it to 16
(about five in 2·10^7 commits for a Gaussian spread of 3.8 units).

**Event.** A runaway event (from the limit test or the quality check)
replaces the commit. No loop adapts. The offset loop states, the gains and
channel 1 keep their values. At a limit event channels 2 to M take zero
correction relative to channel 1:

* with TRIM_EN set, code_c = code_1 and state_c = state_1
* with TRIM_EN clear, the codes are kept and
  state_c = sat_24(state_1 + 65536·(code_c − code_1)), so no code moves
  while software owns the codes

At a quality event alone (the limit test did not fire) channels 2 to M take
the quality snapshot (state_q,c, code_q,c):

* with TRIM_EN set, code_c = code_q,c and state_c = state_q,c
* with TRIM_EN clear, the codes are kept and
  state_c = sat_24(state_q,c + 65536·(code_c − code_q,c))

With TRIM_EN clear, software that owns the codes must keep
65536·\|code_c − code_1\| + \|state_1\| below 2^23 − 65536·RUN_LIM.
Outside that range the written state saturates and the relative correction
is not zero. With STOP_SIG zero the next adapting commit then raises another
event and the stops repeat with their back-off, and otherwise the loop
waits at that set until the input changes.

The snapshot and z_ref take the new set, the window restarts and the trim
state clears, as for a drift event, but the hold counter is not set.
STOP_STAT.QUAL records which test raised the event: it sets when only the
quality check fired, and clears when the limit test fired. A
runaway event wins over a drift event at the same commit, and elsewhere in
this specification a rollback is either event. The event sets the STOP
cause (not ROLL), counts in COUNT1.ROLL and STOP_STAT.RUNS, and starts a
stop.

**Stop.** The guard keeps a stop counter, an exponent, a clean count, a
wait flag and a reference signature. At an event the counter takes
STOP_HOLD·2^min(exp, STOP_CAP), and then, when STOP_HOLD is not zero, the
exponent becomes min(exp + 1, STOP_CAP). The clean count clears, the wait
flag sets when the limit test raised the event and STOP_SIG and the new
counter are both not zero (a stop after a quality event alone never waits),
and the
reference and the change count are cleared. The skew loop is stopped while the counter is not
zero or the wait flag is set. Every commit after an estimation block
while it is stopped freezes the skew loop with reason stop, so no trim
code moves and the offset and gain loops go on, and decrements the counter
when the counter is not zero. When the stop ends the skew loop adapts
again, from the next commit after an estimation block on, from the set that
the event wrote.

**Release.** A loop that ran away on a stationary input runs away again
when it adapts again on the same input. A stop after a quality event ends
at its counter and the loop tries again by itself from the snapshot. The
quality check ends a second run on the same input after a few estimation
intervals (see Quality check), and the back-off doubles at every such
event, so the tries grow rarer, and no input keeps the loop stopped for
good. A stop after a limit event means that the check missed the run or is
off, and with STOP_SIG not zero it ends only when the input has changed. For
a block with \|R'ss\| and Q_1
(the power sum of channel 1) both not zero, the guard forms the signature::

    λ(x)   = 64·e + LOG[f]     e the position of the leading one of x, f the
                               six bits of x below it (zero-filled)
    LOG[f] = round( 64·log2(1 + (f + ½)/64) )       f = 0 to 63
    σ      = λ(|R'ss|) − λ(Q_1)

σ is log2(\|R'ss\|/Q_1) in 1/64 octave to within 3 units at any level, and
for one tone \|R'ss\|/Q_1 ≈ 2·sin²θ, so σ follows the frequency of the
input and not its level. LOG is a constant table like RECIP (LOG[0] = 1,
LOG[63] = 64). A stopped commit is a signature commit when its block has no
freeze reason other than ofs_implausible (no quiet, det_odd, det_even,
rss_low, frames, clipped or hold) and \|R'ss\| and Q_1 are not zero. The stop
keeps a reference σ_ref and a change count of 0 to 4.

At every stopped commit, after the counter is decremented, in this order:

1. At the first stopped commit after the event, σ_ref takes σ and the
   change count clears when the commit is a signature commit. When it is
   not, the reference stays clear for the rest of the stop. The block that
   this commit reports on was measured wholly with the event's set, because
   the commit frame (at most block frame 767, cycle 383) comes before the
   accumulation window starts at cycle G = 512.
2. At a later signature commit with the reference set, the change count
   increments (it stops at 4) when \|σ − σ_ref\| > STOP_SIG, and σ_ref is
   kept. Otherwise the count clears and σ_ref takes σ.
3. When the counter is zero, the wait flag clears and the stop ends if the
   reference is clear, the change count is 4, or the block's STOP_SIG or
   RUN_LIM is zero.

The commit that ends the stop is itself frozen, and the skew loop adapts
again from the next commit after an estimation block. With STOP_SIG zero at
the event the wait flag never sets, and the stop ends when the counter
reaches zero. A change of the input during the back-off length is counted
as well, so such a stop ends at the commit that takes the counter to zero.

The reference follows every step of σ up to STOP_SIG, and a change is four
signature commits in a row that differ from it by more. A step of σ from
a change of the input is large: a tone that moves from 252/512 to 97/512
changes σ by about 400, and one that moves by half a bin at 252/512 by
about 22. The level loops move σ by smaller steps near fs/2, where R'ss is
the small difference of two nearly equal terms: after an event of set s07
at 252/512 the gain loop settles again over about ten blocks and moves σ by
31 in steps of 12 and less, and the reference follows it. Thermal drift of
the analog skew also moves R'ss near fs/2 (8 units are about 0.7 trim LSB
of r₃ − r₁) and is followed in the same way. The spread of σ from block to
block of a stationary input is small: a coherent tone reads the same σ to
within the table's rounding, and white noise varies σ by 2 to 4 units at
L = 1024 and by under 1.5 units at the reset L of 8192. For a Gaussian
spread of 4 units a false change occurs about once in 60,000 signature
commits at a STOP_SIG of 16, and for 3 units none occurred in
1,000,000.

With STOP_SIG not zero, some inputs keep the stop longer than a user would
expect, and each leaves the output at its bypass quality. A tone that glides by less than STOP_SIG
per commit is followed, so one that glides from above the band into it
waits until the input changes faster or software requests acquire. σ is
symmetric about fs/4 as R'ss is, so a tone that jumps from 252/512 to its
mirror 4/512 does not end the stop when \|r₃ − r₁\| is below about
1.4 trim LSB. Near the mirror the tone's offset moves σ by about 46 units a
bin, which adds to the skew's part or cancels it, so a tone a quarter of a
bin off the mirror can end the stop or keep it waiting. Other inputs end it early, and the loop can then run
away again, stop again and double its back-off as under STOP_SIG zero.
Persistent clipping freezes the skew loop, so it cannot run away under
it. A level loop that moves σ by more
than STOP_SIG in four commits in a row ends the stop at its counter. With
DRIFT_LIM set, a stop that ends in track restarts the loop from zero
relative correction, so the static skew moves by up to the relative skew
before the loop settles, and a DRIFT_LIM below that rolls the loop back to
the event's set at every window (DRIFT_LIM is off at reset).

The exponent clears only after the loop has stayed well inside the limit
for a while. At a commit in which the skew loop adapts and no runaway or
drift event occurs, the clean count increments (it stops at 255) when no
code moves and every \|w_c\| is at or below 65536·RUN_LIM/2 or the commit
is a checked commit of the quality check that is not over, and clears
otherwise. When it is then at or above STOP_CLEAN, the exponent clears.
A code that walks moves at least once every TRIM_COUNT adapting commits,
so a walk never counts as clean, and neither does a slow digital run past half the limit that the
quality check does not pass. The second test lets a loop that reads the
right sign above the band, which can settle past half the limit (τ/g), clear
the exponent. With
STOP_SIG not zero, a tone that leaves the band changes σ, and the loop
adapts again after the fourth signature commit on the new input, or after
STOP_HOLD·2^STOP_CAP estimation blocks at most when the change came
earlier, and a tone that stays above it keeps its σ, so the loop stays
stopped at zero relative correction, which is the bypass quality of the
skew with the level errors corrected. At reset STOP_HOLD is 64, STOP_CAP 4,
STOP_CLEAN 255, STOP_SIG 16 and QUAL_LIM 8. A STOP_HOLD of zero gives no
stop, so the loop adapts again at the next commit.

Reset and a factory load clear the counter, the exponent, the clean
count, the wait flag, the signature reference and the quality reference, and so does the commit in the first
block of every acquire entry, after its own check: an event at that commit
writes its set, sets STOP and counts, and leaves the stop clear, so the new
acquire starts adapting at once. A track entry keeps them. The stop reason
has no bit in FREEZE_STAT.WHY. SEQ_STATUS.STOP shows a stopped loop (a
counter that is not zero or the wait flag), STOP_STAT shows the counter, the
wait flag and the exponent, and COUNT0.FRZ counts the commits that the stop
freezes.

In the acquire skew phase a stopped commit advances the phase counter,
as every frozen commit does, so the phase times out (TSKEW and the TOUT
cause) when the loop stays stopped.
Automatic track entry takes a stopped skew loop as well as a settled one
(see Power sequencing), because a stopped loop cannot settle and staying in
acquire would only repeat its jumps.

The interface specification lists the registers of a runaway commit.

A factory load at the same commit wins over the event, which then does not
occur, and clears the stop.

Zero relative correction is chosen over the snapshot because the snapshot
can already hold the runaway's own set. At 252/512 with 0.5 LSB of noise
the loops of sets s07, s09 and s12 run away in track, and a return to the
snapshot of track entry ends 6.4, 1.8 and 3.0 dB below the bypass SNDR in
the double model. With zero relative correction and the offset and gain
loops still running, the output is the bypass output with the level errors
corrected.

Trim handoff
~~~~~~~~~~~~

The trim unit decides at every commit a move s of the code of each channel
2 to M. Channel 1 never moves. A move is made only when TRIM_EN is set and
the skew loop adapts at the commit, and never at a commit that a factory load
or a rollback replaces. With state_p the proposed state of the Step limit
section (after the clamp to ±STEP_LIM)::

    dt_p = sat_18( floor((state_p + 32) / 64) )     proposed Δt, Δt LSBs
    j    = −trunc(dt_p / 1024)                       rounded toward zero, −127 to 128

so j is the whole number of trim LSBs (1024 Δt LSBs each) that would take
the channel's Δt to its fractional part. A positive dt_p is corrected by a
lower code.

Per-channel state
^^^^^^^^^^^^^^^^^

Every field is zero after reset.

=======  ====  ==========================================================
Field    Bits  Meaning
=======  ====  ==========================================================
WAIT     8     adapting commits of the present acquire skew phase since
               the later of the phase's start, the last jump of any
               channel and the channel's last jump that an end stop cut
               to zero, saturating at 255
JSIGN    2     direction of the channel's last jump of the present skew
               phase: 0 none, +1 or −1
LASTJ    7     \|s'\| of that jump, s' the applied jump
BIS      1     the channel's jumps are bounded: set by the first jump
               proposal opposite to JSIGN
WIDTH    7     width in codes of the interval known to hold the skew,
               valid while BIS is set
COUNT    8     consecutive counted track blocks with \|dt_p\| > TRIM_THR,
               at most max(TRIM_COUNT, 1)
CNEG     1     the counted dt_p were negative
LAST     2     direction of the channel's last track move: 0 none, +1 or −1
SINCE    8     adapting track blocks since that move, saturating at 255
REVL     1     that move was a reverse move
=======  ====  ==========================================================

WAIT, JSIGN, LASTJ, BIS and WIDTH are the acquire state, the other five the
track state. The block of a commit is the block that ended; its mode, phase,
estimation attribute and loop fields (TRIM_EN, ACQ_WAIT, TRIM_THR,
TRIM_COUNT, TRIM_HOLDOFF) are those latched with its sums.

Clear events
^^^^^^^^^^^^

At each commit, before the rules below:

* A commit that a factory load or a rollback replaces clears every field
  of every channel and moves nothing.
* A commit whose block is not in the acquire skew phase clears the acquire
  state. Acquire entry therefore starts every skew phase with WAIT = 0,
  JSIGN = 0 and BIS = 0, because the offset and gain phases come first.
* A commit whose block is an acquire block, in any phase, clears COUNT,
  LAST, SINCE and REVL (acquire forgets the last track move).
* A commit whose block is in bypass or hold clears COUNT and keeps LAST,
  SINCE and REVL.
* A commit whose block is a track block that does not estimate (the duty
  cycle's idle blocks) changes no track field.
* A commit whose block is an estimation track block in which the skew loop
  does not adapt (frozen for any reason) clears COUNT and keeps LAST, SINCE
  and REVL.
* The commit of the first track block after a track entry therefore starts
  from COUNT = 0, because the commit before it cleared COUNT, and it can
  count to 1.

Acquire skew phase
^^^^^^^^^^^^^^^^^^

At a commit whose block is in the acquire skew phase and in which the skew
loop adapts, for each channel, in this order:

1. The jump is eligible when TRIM_EN is set, WAIT ≥ ACQ_WAIT and j ≠ 0.
2. An eligible j with JSIGN ≠ 0 and sign(j) = −JSIGN is a reversal: the
   code has passed the skew, which lies between the channel's last two
   codes. A reversal sets BIS and WIDTH = LASTJ. An eligible j in the
   direction of JSIGN while BIS is set sets WIDTH = max(WIDTH − LASTJ, 0),
   because the last jump did not reach the skew.
3. s = 0 when the jump is not eligible, s = j when it is and BIS is clear,
   and s = clamp(j, −floor(WIDTH/2), floor(WIDTH/2)) when it is and BIS is
   set (BIS and WIDTH as step 2 left them).
4. The end stop gives the applied jump s' (see End stops).
5. When s' ≠ 0: JSIGN = sign(s') and LASTJ = \|s'\|.
6. When any channel's s' is not zero at this commit, every channel's WAIT
   becomes 0. Otherwise a channel whose eligible jump an end stop cut to
   zero sets its WAIT to 0, and every other channel's WAIT becomes
   min(WAIT + 1, 255), whether or not TRIM_EN is set.

At a skew-phase commit in which the skew loop does not adapt, the acquire
state keeps its value. Once BIS is set every jump is at most half the width
of the interval known to hold the skew, and that width at least halves at
every jump, so a channel makes at most seven more jumps in the phase and
stops when WIDTH is 1 or 0. The bracket does not depend on the size of the
readings, only on their sign, so it holds for any differentiator gain g > 0
as long as the loop has settled to the sign of its residual within
ACQ_WAIT blocks. Before BIS is set the jumps follow the settled loop in one
direction, as the earlier rule did, and with a differentiator gain near one
that is the whole handoff. A jump of one channel changes the residuals that
the others read at second order through the correlators (a residual of 8
trim LSBs on channel 2 at 249/512 moves channel 3's reading by −0.32 times
channel 2's own step), so every channel waits again after any jump. A jump
is never blocked as a reverse move and never sets the reverse flag.
ACQ_WAIT = 0 lets every channel jump at every adapting commit, and
STEP_LIM = 0 removes the bound on how far the loop moves between two jumps,
so both give up the protection above the band.

Track
^^^^^

At a commit whose block is an estimation track block in which the skew loop
adapts, for each channel, in this order, with T = max(TRIM_COUNT, 1):

1. SINCE = min(SINCE + 1, 255). The block being committed counts.
2. When TRIM_EN is clear, COUNT = 0 and nothing else changes (SINCE keeps
   the count of step 1).
3. When \|dt_p\| > TRIM_THR: COUNT = min(COUNT + 1, T) if COUNT > 0 and
   CNEG equals (dt_p < 0), otherwise COUNT = 1; then CNEG = (dt_p < 0).
   When \|dt_p\| ≤ TRIM_THR: COUNT = 0, and there is no move.
4. When COUNT = T the proposed move is m = −sign(dt_p). It is a reverse
   move when LAST ≠ 0 and m = −LAST.
5. A reverse move is blocked when TRIM_HOLDOFF = 255, when
   SINCE < TRIM_HOLDOFF, or when REVL is set. A blocked move sets the
   channel's reverse flag and leaves COUNT at T, and LAST, SINCE (as step 1
   left it) and REVL as they are, so a move blocked by the hold-off is made
   at the first commit that allows it.
6. Otherwise s = m, COUNT = 0, LAST = m, SINCE = 0, and REVL is set if the
   move is a reverse move and cleared if not. These hold even when an end
   stop shortens the move to zero, which still counts as the last move.

The hold-off keeps a channel from moving back soon after a move. REVL keeps
it from toggling between two codes for ever: after a move back, no further
move back is made until a move in the direction of the last one clears
REVL. A drift that reverses once is followed, and what a second reversal
leaves is carried by the digital Δt, up to the point where the whole
correction passes RUN_LIM and the runaway stop acts. Without
REVL a code toggles whenever g < 1 leaves both codes past the threshold,
which above the differentiator band is the rule (see Loop gain above the
differentiator band), and a margin on Δt does not stop it, because both
codes read \|Δt\| = d/(2g) for a DAC step d, which grows without bound as g
falls.

End stops
^^^^^^^^^

The new code is clamp(code + s, −64, 63) and the applied move is
s' = new code − code. A move that the clamp shortens, to zero included,
sets the channel's end-stop flag and the ENDSTOP cause. The end-stop and
reverse flags of TRIM_STAT describe the last commit after an estimation
block, so a commit that a factory load or a rollback replaces clears
them. The digital Δt keeps the rest, up to
the 24-bit state's saturation. A state at its saturation shows in the
channel's saturation flag, and the DTSAT cause is set when the channel's
nonzero applied step or trim move leaves the state there. The runaway stop acts
first, once a channel's whole correction relative to channel 1 passes
RUN_LIM, which lies below the saturation.

With the applied move s' the commit writes code + s' and
sat_24(state_p + 65536·s'). ``o_trim_code`` shows the new code from block
cycle COMMIT_CYCLE, and the new Δt takes effect on the commit frame, so the
total skew of the channel, its analog delay plus the applied Δt in units of
T, changes only by the DAC's error. Above the differentiator band the skew
that the correction removes at the tone is g·Δt, so there the effective
residual changes by (1 − g)·s' until the loop settles again. A rollback or a
factory load that changes a code lands the same way.

Loop gain above the differentiator band
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These notes explain the rules above and add none. The figures come from
``dv/scripts/double_model.py`` on the M = 4 build with 31 taps, at the
sweep's case parameters (L = 4096, μ = 1/16, 88 skew-phase blocks, TLAT and
INL as in sweep.py) unless stated. ``--before`` selects the earlier jump at
every block, ``--run-rule latch`` the earlier runaway stop, ``--grid`` runs
single tones on the sweep's skew sets, and ``--gain-probe`` measures the
gains of one block.

For one tone at θ = 2πf/fs of power P, with ε = π − θ, R'ss ≈ −2P·sin²θ and
the sensitivity of d to a residual skew goes as P·θ·sinθ, so the skew loop
gain is K = θ/sinθ times its low-frequency value. The differentiator gives
H(θ) = g·θ, so the skew stage corrects g·Δt of an analog skew τ, the loop
settles at Δt = τ/g and its own gain is μ·K·g. A trim move s changes τ and Δt
by the same s, which changes the residual τ − g·Δt by (1 − g)·s.

=====  =======  =======  ===========  ===========  =======  =============
k/512  θ/sinθ   K meas.  g, 31 taps   g meas.      K·g      g, 23 taps
=====  =======  =======  ===========  ===========  =======  =============
241    16.16    16.13    0.876        0.875        14.12    0.810
245    22.34    22.23    0.715        0.718        15.95    0.638
249    35.62    35.19    0.490        0.496        17.46    0.425
250    41.70    40.85    0.425        0.446        18.22    0.367
251    50.23    49.48    0.358        0.365        18.07    0.308
252    63.03    61.06    0.289        0.300        18.34    0.247
=====  =======  =======  ===========  ===========  =======  =============

(``--gain-probe --in-w 16``, probe of 10⁻³ T.) Four mechanisms act above
0.46 fs:

1. Differentiator gain. A jump −trunc(Δt) made on a settled loop moves the
   code by τ/g and leaves τ·(1 − 1/g): −1.04·τ at 249/512 and −2.47·τ at
   252/512 (−3.05·τ with 23 taps). On set s00 at 249/512 the first jump
   moved channel 2 by +17 codes where +9 was right. A per-channel wait alone
   (the loop re-settles before each jump, no halving) makes 23 to 27 jumps
   per point (three channels), 20 to 24 of them reversals, and ends at 45.5
   to 67.5 dB at 249/512 and 24.4 to 43.6 dB at 250 and 252/512.
2. R'ss normalization. With a jump at every block the analog path has the
   gain μ·K, 2.2 at μ = 1/16 and 249/512: channel 2 of s00 then moved +17,
   −16, +25, −33, +70 and −104 codes in six blocks, and the codes ran to the
   end stops (−52, −64 and 63 after 88 blocks). The digital path's gain μ·K·g rises from μ at low frequency to
   18.3·μ at 252/512 (1.15 at μ = 1/16), so the digital loop alone is stable
   at every frequency of the sweep only for μ ≤ 1/16; at μ = 1/8 it passes 2
   from about 246/512.
3. Residual skew in the statistics. R'ss and d are measured on a stream that
   still carries the residual skews r. R'ss ∝ 1 − cos(2ε − θ·(r₃ − r₁))
   collapses as r₃ − r₁ approaches 2ε/θ, and each d_m changes sign when an
   adjacent residual difference exceeds about ε/θ (8.1 trim LSBs at 252/512,
   14.4 at 249/512). On the uncorrected sets, R'ss falls to 0.19 of its
   zero-skew value (s01, 252/512), the first-block gain step/(μ·skew) of a
   channel ranges from 5.6 to 1206 against 61, and channel 3 of s03 has the
   wrong sign (−13.9 at 249/512, −254.7 at 252/512). With no trim move at
   all and no step limit the digital loop saturates (DTSAT) on s03 at
   249/512 and on s01 and s03 at 250 to 252/512 at μ = 1/16, and on s01 and
   s03 at 252/512 even at μ = 1/64. The step limit bounds it.
4. Coherent quantization. The estimate's bias from an undithered coherent
   tone grows with K. From zero plant skew, with no trim move, the loop ends
   (60 blocks) at 59.9 dB at 248/512, 66.95 dB at 250/512 and 70.1 dB at
   246/512 against 73.4 to 73.8 dB at Δt = 0. With 0.5 LSB of plant noise
   every k from 9 to 252 stays within 0.4 dB of its zero-skew figure.

The rules answer the first three. Every channel jumps only after ACQ_WAIT
adapting blocks since the last jump of any channel, which removes the analog
path's gain μ·K. Since g > 0, the sign of a settled Δt is the sign of the
skew, so a jump opposite to the last one means the code has passed the skew,
and from then on every jump is at most half the width of the interval known
to hold the skew: a bisection that converges for any g > 0 and, after the
first reversal, keeps a code within the jump before that reversal. REVL
stops a track code from toggling between two codes, which it can otherwise
do whenever g < 1, since both codes can then show \|Δt\| > TRIM_THR.
STEP_LIM bounds the digital loop. A jump cap that starts
at 64 and halves only on a reversal was tried: with a floor of one LSB the
codes at g < 1/2 keep toggling (249/512: last ten blocks as low as 52.7 dB),
and with a floor of zero a wrong-signed channel walks its code at the cap
(252/512, s09 with 0.5 LSB of noise: codes 16, 37 and −37 after 88 blocks).
A jump that cannot overshoot would need a fraction f of Δt below g; f = 1/2
still overshoots at g < 1/2 and diverges at g < 1/4 (23 taps, 252/512). The
drift limit runs in track only and is off at reset, which is why the
runaway stop is a rule of its own. Freezing the skew loop on a detector of
energy above the band would leave the bypass figure (25 to 34 dB at 249 to
252/512), and R'ss cannot serve as that detector: \|R'ss\|/Q_1 ≈ 2·sin²θ is
symmetric about fs/4, so a tone at 252/512 has the R'ss of one at 4/512.
Letting a clamp restart the wait delays the jumps near fs/2 (9 of 20 sets
within 3 dB at 249/512 become 7), and scaling the whole step vector instead
of clamping each channel gained nothing consistent.

Before and after this change (double model, final SNDR in dB; "runaway"
means an end stop or a saturated loop state; the zero-skew figure is 73.33
to 73.81 dB, and 67.0 to 67.2 dB with 0.5 LSB of noise):

=========================================  =====================  =====================
Stimulus                                   Before                 After
=========================================  =====================  =====================
CI sets, 249/512                           7.9 to 11.9, runaway   71.2 to 72.5
CI sets, 250/512                           4.9 to 12.3, runaway   53.0 to 68.6
CI sets, 252/512                           6.5 to 12.9, runaway   35.4 to 71.0
CI sets, 9, 97, 201, 241/512               67.1 to 73.6           65.4 to 73.6
CI sets, 0.5 LSB noise, 249 to 252/512     4.8 to 12.9, runaway   36.1 to 67.0 (9 of
                                                                  12 within 3 dB)
CI sets, μ = 1/32 then 41 track blocks     6.1 to 15.3 at 252,    40.9 to 70.7 at 252,
(TRIM_HOLDOFF 16)                          runaway; 68.8 to 72.7  69.6 to 71.4 at 249
                                           at 249
Reset values (μ = 1/64, L = 8192), 150     6.1 to 14.3 at 252,    58.7 to 71.0 at 252,
acquire and 100 track blocks               51.9 to 55.5 at 249    69.6 to 71.4 at 249
CI grid (every eighth k and 246, 247,      108 of 132 within,     115 of 132 within,
250 to 252), within 3 dB                   16 runaways            no runaway, none below
                                                                  bypass
20 sets, 249/250/251/252, within 3 dB      1/0/0/0, 76 of 80      9/1/5/1, no runaway,
                                           run away               2 below bypass at 252
20 sets, 0.5 LSB noise, same               1/0/0/0, 76 of 80      17/13/13/8, no
                                           run away               runaway, 3 below
                                                                  bypass at 252
Track, 0.5 LSB noise, μ = 1/32, 120        241: 43 moves, 95      241: 0 moves, 0 blocks
blocks, 20 sets: moves, and blocks below   blocks; 249: 109, 312  249: 0 moves, 0 blocks
3 dB, in the last 60 blocks, all sets
Five tones from reset, 214 acquire and     85.58 at the end,      85.34 at the end,
17 track blocks (SFDR)                     86.46 mean in track,   86.44 mean in track,
                                           ≥ 85 from block 207,   ≥ 85 from block 207,
                                           36 moves               20 moves
=========================================  =====================  =====================

Below the band the figures differ only where a jump lands just before the
record: on s01 at 97/512 the last jump came three blocks before it, and the
DAC's INL step had not settled (67.1 dB before, 65.4 dB after). The five-tone
run has no plant gain or offset error, unlike est_five_tone_m4. It has no
runaway event under either stop, since its largest \|w_c\| is 28.1 trim
LSBs, so the runaway stop leaves that row as it is.

What the rules do not give: near fs/2 the estimator itself limits the
result. At 250 to 252/512 an undithered tone ends below the 3 dB limit on
most sets (item 4), and sets whose largest adjacent skew difference is above
about 2ε/θ end at a false equilibrium of d (item 3; 252/512 with noise: 12 of
20 sets miss). A wrong-signed estimate drives the correction away from the
skew, in acquire through Δt and in track through a code that walks one LSB
every TRIM_COUNT blocks while Δt stays small. Without a runaway stop, at
252/512 with μ = 1/32, 48 acquire and 120 track blocks, sets s07 and s12
reach the state's saturation with and without noise, and s09 does with
0.5 LSB of noise. The runaway stop reads the whole correction w_c, which
both paths move alike, so it catches a walking code as well as a growing Δt.
The earlier stop read the loop state alone, with TRIM_EN set, and held zero
skew until the next acquire entry. At 251/512 with 0.5 LSB of noise it let
set s11 walk channels 3 and 4 to codes 38 and 54 and end at 12.4 dB, 11.4 dB
below bypass. The present check has its first event there in the 29th track
block, with codes 23, 15 and 33 and w_4 = −90 trim LSBs. Under the counter
stop (below) the loop starts again from zero correction after 64 stopped
blocks and ends at 23.85 dB against a bypass of 23.80 dB, with every code
at 4. The release rule keeps it stopped, with every code at 0, and it ends
at the bypass figure of 23.80 dB.

The table compares the earlier stop and the counter stop on the 20 sets at
the case parameters of trim_track_noise_k252_s07 (μ = 1/32, 48 acquire and 120
track blocks, every track block estimating, ``--preset reverse
--track-blocks 120``). SNDR figures are final and in dB. The zero-skew
figure is 73.33 to 73.81 dB, and 67.04 to 67.10 dB with 0.5 LSB of noise.

=========================================  =====================  =====================
Stimulus                                   Earlier stop           Counter stop
=========================================  =====================  =====================
249/250/251/252, within 3 dB               11/2/7/2               11/2/7/2
252/512, final SNDR                        23.1 to 72.0           22.8 to 72.0
Runaway events                             s07 and s12 at 252     s07 (two) and s12 at
                                                                  252
0.5 LSB noise, 249/250/251/252, within     20/20/19/16            20/20/19/16
3 dB
0.5 LSB noise, final SNDR at 251 and       12.4 to 67.2,          23.9 to 67.2,
252/512                                    22.4 to 67.1           22.8 to 67.1
0.5 LSB noise, more than 0.5 dB below      s11 at 251 (−11.4 dB)  none
bypass
0.5 LSB noise, runaway events              s07, s09 and s12 at    s11 at 251, s07 (two),
                                           252                    s09 and s12 at 252
End stops and DTSAT, with and without      none                   none
noise
=========================================  =====================  =====================

The counter stop is the present check with a stop that ends at its counter
(STOP_SIG zero). It acts sooner, at 88 trim LSBs of w_c rather than 96 of
the state. On s07 and s12 at 252/512 its first events come in blocks 58 and
77, against 63 and 90 for the earlier stop. It also lets the loop adapt
again, so a tone that stays above the band runs away again after each stop. On s07
at 252/512 the second run falls to 16.5 dB before its event in block 167,
the last of the run, and s12 ends 0.3 dB below bypass, with and without
noise, while its codes walk again. A stop acts only at RUN_LIM or at a
saturated state, so a slow run can still end below bypass. After 88 acquire
blocks at μ = 1/16 without noise, s07 and s12 end at 21.2 and 22.8 dB
(bypass 23.1 dB) with \|w_c\| at 45 and 46 trim LSBs, under either stop.
These sweep points are listed as misses.

The release rule removes the second runs. On the same grid with 400 track
blocks (``--preset reverse --track-blocks 400``, every block estimating),
every point without an event gives the same figures under both stops, and
the six points with one differ as follows (SNDR in dB):

=====================  =============  ================  ==============  ======
Point                  Release rule   Counter stop      Counter stop    Bypass
                       final          lowest after the  final
                                      first event
=====================  =============  ================  ==============  ======
s07 at 252             23.11          16.50             23.11           23.11
s12 at 252             23.11          15.51             23.11           23.11
s11 at 251, noise      23.80          23.79             23.85           23.80
s07 at 252, noise      23.11          16.49             23.11           23.11
s09 at 252, noise      22.41          22.40             66.79           22.41
s12 at 252, noise      23.10          15.49             23.10           23.11
=====================  =============  ================  ==============  ======

Under the release rule each of them has one event and stays at its bypass
quality. s09 with noise shows the price: its loop ran away once in acquire,
and when the counter stop lets it adapt again it settles at 66.79 dB with
no second event. The release rule holds it at 22.41 dB until the input
changes, and software that accepts second runs can set STOP_SIG to zero.
When s07 with noise moves to 97/512 in block 200, σ steps from −352 to +49
and the stop ends in block 203, at the fourth signature commit on the new
tone, and the output reaches 67.12 dB against 67.18 dB at zero skew.

RUN_LIM is set against the largest \|w_c\| of a loop that reads the right
sign, which is one with no end stop and no saturation whose final SNDR is
not below bypass. At the reset values (μ = 1/64, L = 8192, 150 acquire and
100 track blocks, ``--preset reset --run-rule off``) on the 20 sets at 249
to 252/512, with and without 0.5 LSB of noise, those largest values in trim
LSBs are:

=====  =======  =======================  =======================
Taps   RUN_LIM  TRIM_EN set              TRIM_EN clear
=====  =======  =======================  =======================
31     88       68.0 (s03 at 252)        81.4 (s06 at 251)
23     104      76.0 (s03 at 251, 252)   93.5 (s12 at 252)
15     120      105.0 (s12 at 252)       126.2 (s12 at 252)
=====  =======  =======================  =======================

With TRIM_EN set every value lies 15 trim LSBs or more below its limit.
With TRIM_EN clear the digital loop carries the whole τ/g, and the false
equilibrium of item 3 on top of it. With 31 and 23 taps these values are
still below the limit. At 15 taps such a loop passes RUN_LIM although it
ends above bypass, so the stop returns it to the bypass figure. On s12 at
252/512 it ends at 23.3 dB instead of 34.0 dB without noise and 34.3 dB
with 0.5 LSB of noise. At 15 taps no limit below the state's saturation at 128 trim LSBs
clears 126.2 by more than one trim LSB.

Three further effects of g < 1 are known and left as they are:

* The static skew z = state − 65536·code is unchanged at the commit of a
  track move, but after the loop settles again it has moved by
  s·(1/g − 1), 2.5 trim LSBs per move at 252/512. A drift limit below
  65536·(1/g − 1) therefore rolls back the moves of a tone above the band.
  DRIFT_LIM is off at reset.
* Acquire stops with \|Δt\| below one trim LSB, that is \|τ\| < g, while
  track moves at \|Δt\| > TRIM_THR, that is \|τ\| > g/2. Above the band a
  channel can therefore make one needless move and one move back after
  track entry.
* At μ = 1/16 the step that follows a trim move near fs/2 is about
  μ·K·(1 − g) = 2.7 trim LSBs, so the reset STEP_LIM of two trim LSBs
  clamps it. That marks the skew settle window and the drift window, and
  sets the CLAMP cause.

Commit order
~~~~~~~~~~~~

At the commit of a block, in this order of priority:

1. A factory load writes offset, gain, Δt and code of every channel from
   the factory registers, with the skew loop state set to Δt·64 and the offset
   loop state to offset·64, and writes the
   snapshot and z_ref the same way.
2. Otherwise a runaway event writes zero correction relative to channel 1
   to channels 2 to M (see Runaway stop), or a drift event restores the
   snapshot.
3. Otherwise every loop that adapts takes its step, and the trim moves are
   applied.
4. Otherwise the set is unchanged.

Power sequencing
----------------

The sequencer owns the block mode. CTRL.MODE written with byte 0 enabled is
a mode request (STATUS.MODEP), served at the next block boundary even when
it repeats the present mode. At a boundary, in this order:

1. A pending request sets the mode. A request for acquire starts the offset
   phase and clears the settle counters, settled flags, phase counter and
   timeout flags (acquire entry). A request for track from another mode is a
   track entry.
2. Otherwise, in acquire, the offset phase moves to the gain phase when the
   offset loop is settled, the gain phase to the skew phase when the gain
   loop is settled, and the skew phase enters track (a track entry, which
   sets the TRACK cause) when the AUTO of the block that ends is set, the
   offset and gain loops are settled and the skew loop is settled or
   stopped (SEQ_STATUS.STOP).
   The phase counter clears on every phase change.
3. The new block's estimation attribute is set in every acquire block, and
   in a track block when its index since the track entry is a multiple of
   2^DUTY, with the DUTY latched for the new block. Other modes never
   estimate.

Settling is judged over windows of commits in which the loop adapted. At
each commit after an estimation block, every loop that adapted takes each
channel's step as proposed (for the skew loop after the clamp, and before
any trim move and before the state saturates), multiplies it by the inverse
of its step size (2^k_off, 2^k_gain and 2^k of μ), adds the scaled step to
the channel's window sum, adds its threshold THR to the window budget B,
marks the window when any channel's scaled step has a magnitude above
16·THR or, for the skew loop, when a step was clamped, and counts the
commit. Step sizes, THR and K = max(SETTLE_K, 1) are those of the block that
ended, so a configuration change in mid-window applies from the next commit
on. The scaled step estimates the loop's residual, so the thresholds do not
depend on the step sizes. At the first commit at which the count is at or
above K, the window ends, and the loop's settled flag is set when the window
is unmarked and every channel's window sum has a magnitude at or below B
(the mean scaled step is at or below the mean THR), and cleared otherwise.
The count, the sums, the budget and the mark then clear and the next window
starts. The sums are exact (the model keeps them in 64 bits). A design may
limit each scaled step to ±(16·THR + 1) before it is added, because that
changes no decision.
The mean is used because a loop with a sign-data or a coarsely quantized
error settles into a limit cycle about its optimum. The gain loop on a
coherent single tone at 96/512 fs steps by up to ±35 gain LSBs per block,
which at k_gain = 3 is a scaled step of 280 against the gain threshold of
256, while its mean stays near zero. The peak bound keeps a loop that
swings widely from reading as settled. The
scaled step also carries the estimation noise divided by the step size, so
the skew threshold resets to 65536 loop-state LSBs (one trim LSB): a 0.5 FS
tone with half an LSB of noise moves the loop state by about 1,700 LSBs per
block at μ = 1/64, which a threshold of 4096 never lets settle. In acquire, every
commit after an estimation block, except one that takes a factory load or a
rollback, advances the phase counter, whether the present phase's loop
adapted or was frozen (for any reason, the runaway stop included). The
phase's timeout flag and the TOUT cause are set at the commit whose
increment takes the counter to TIMEOUT, when the phase's loop is not settled
after that commit's window. A TIMEOUT of zero never times out, the counter
stops at 0xFFFF and a saturated counter does not reach a TIMEOUT again, and
a TIMEOUT that software lowers below the counter is not reached in that
phase. The phase continues. A loop
that its input keeps frozen does not settle either, so a phase under
persistent clipping, a quiet input or a critical-frequency tone times out
and tells software so. Frozen commits count in no settle window, and idle
blocks count towards neither. Only commits of blocks in the present mode and
phase count, so the commit in the first block after an acquire entry, which
reports on the block before the entry, leaves the cleared counters as they
are. This holds even when the block before the entry was itself an acquire
block of the offset phase. A settled flag changes only at the end of one of
its loop's windows, at an acquire entry, and at a commit that takes a
factory load or a rollback. Such a commit counts in no window and advances
no phase counter, because the set it writes has not been measured. It
clears every loop's window and settled flag. A boundary that changes the
block mode clears every loop's window and keeps the flags. At a commit the
window is evaluated first, and the timeout check then reads the new settled
flag.

In bypass, hold and off the correlators, gain and offset statistics, solver
and detectors are gated. Their clock runs from the start of an estimation
block through the COMMIT_CYCLE + 1 clock cycles that follow its last cycle,
whatever the next mode. Outside off these are block cycles 0 to COMMIT_CYCLE
of the next block. In off the timer stands still, so the cycles are counted
apart from it. The guard and trim logic run on a second clock that is open
whenever the first one is, and also in block cycles DECIDE_CYCLE to
COMMIT_CYCLE of every block, so a factory load is served, and clears the
trim counters, in any mode but off. Apart from this, every unit is gated in
off. Every gate is open while ``i_rst_n`` is low or ``i_test_mode`` is high.

Reset
-----

Reset is synchronous and active low on ``i_rst_n``, which is also PRESETn.
Every clock gate is forced open while ``i_rst_n`` is low, so one cycle of
reset reaches every register. The reset values are given in the interface
specification.
