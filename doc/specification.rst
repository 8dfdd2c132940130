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
Offset                          16-bit signed, output LSBs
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
    lvl = sat_18( floor( ((xs − offset) · gain + 2^21) / 2^22 ) )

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
COMMIT_CYCLE − 2 = 318   coefficient state written at the end of the cycle
COMMIT_CYCLE = 320       ``o_trim_code`` and the RB registers show the commit set
G = 512                  first cycle of the accumulation window
G + WIN − 1              last cycle of the block (the boundary cycle)
=======================  =======================================================

The window is WIN = L/2 cycles with both groups accumulated, except in track,
where it is L cycles with group 0 accumulated in its first half and group 1 in
its second half. Either way every channel gets L frames per window, so the
included-frame counts never exceed 2^16. Only estimation blocks (acquire and
track) accumulate and mark their last window cycle. Other blocks have the same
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
frames. Until the trim unit is built, codes change only on a factory load.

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
included-frame count. The sums are 48-bit and saturate. When both groups of a
cycle are accumulated the cycle's two terms are added to the sum at once
before saturation.

When the last window cycle passes the tap the sums and counts are copied into
block registers (d_1 to d_{M−1}, R'ss and the counts) and cleared. At the end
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

Coefficient state
~~~~~~~~~~~~~~~~~

Channel 1 is the reference and keeps its loaded values. At the commit of a
block, in this order of priority:

1. A factory load writes offset, gain, Δt and code of every channel from the
   factory registers, with the loop state set to Δt·64.
2. Otherwise, if the previous block was an estimation block (acquire or track)
   and its solver finished, every channel's loop state takes its step.
3. Otherwise the set is unchanged.

Rules for the guard, trim and power sequencing
----------------------------------------------

These units are not built yet. The rules below are fixed now because the
review cases in the design review depend on them.

* Phases of acquire count only unfrozen blocks towards settling and towards
  their timeout. A timeout raises its flag and interrupt and the phase
  continues. Track is entered only after the offset, gain and skew loops have
  all settled.
* Under an even-k critical-frequency detection the offset loop keeps running
  while every channel-mean difference is below a programmed largest plausible
  offset error, and freezes above it. This holds in every phase.
* The drift window restarts when a post-rollback hold ends and counts only
  blocks that adapt. The snapshot is updated only at the end of a full window
  of such blocks with no clamp and no drift event.
* A positive code delays the channel's sampling instant by T/512 per LSB. A
  move of s codes changes the digital Δt by +1024·s, so the static skew
  Δt − 1024·code does not change.
* Drift is checked on the static skew Δt − 1024·code. A factory load and every
  entry into track write current, snapshot and window reference together and
  restart the window.

Reset
-----

Reset is synchronous and active low on ``i_rst_n``, which is also PRESETn.
Every clock gate is forced open while ``i_rst_n`` is low, so one cycle of
reset reaches every register. The reset values are given in the interface
specification.
