Matterhorn-TIADC microarchitecture
==================================

The top level, ``mth_top``, only connects units. Types and constants are in
``mth_pkg``. Every unit takes ``i_clk`` and the synchronous active-low reset
``i_rst_n``, except the differentiator, which holds only datapath registers.
Sample vectors are packed arrays with lane 0 in the low bits, and every value
in them is two's complement unless its format says otherwise.

Data flow
---------

::

  i_data ─► ingress ─► correct: level ─► deriv (x') ─► deriv (x'') ─┐
              │ block timer     │                 │                 │
              │                 └─────── correct: skew ◄────────────┘
              │                                   │ tap ─┬─► xcorr ──► solve ──────┐
              │                                   │      ├─► gainoff ──────────────┤
              │                                   │      └─► (gainoff sums) ─► guard_det
              ▼                                   ▼                                ▼
          pwrseq ◄─ regs ◄──── report ────── guard + bank ◄──── moves ───── trim
       (cfg_next, clock                          │ o_trim_code, coefficient sets
        enables)                                 ▼
                                              correct

xcorr, solve, gainoff and guard_det run on the estimator clock
(``o_est_en``), and guard, trim and the settle sums of pwrseq on the control
clock (``o_ctl_en``), each behind mth_clk_gate.

Units
-----

mth_ingress
~~~~~~~~~~~

Input register, lane delays, rotation, cycle valid and zeroing, and the block
timer. It latches ``i_cfg_next`` at every boundary edge into ``o_blk_cfg`` and
moves the old ``o_blk_cfg`` into ``o_prev_cfg``.

================  ===  ==============  ==========================================
Port              Dir  Type            Meaning
================  ===  ==============  ==========================================
i_valid           in   1               input cycle valid
i_data            in   LANES×IN_W      input samples
i_ovr             in   LANES           input overrange
i_cfg_next        in   mth_cfg_t       configuration for the next block
o_blk_wrap        out  1               this cycle is a boundary cycle
o_result_req      out  1               block cycle RESULT_CYCLE
o_commit_req      out  1               block cycle COMMIT_CYCLE − 2
o_blk_cfg         out  mth_cfg_t       configuration of the current block
o_prev_cfg        out  mth_cfg_t       configuration of the previous block
o_x               out  LANES×IN_W      aligned samples
o_ovr             out  LANES           overrange tags
o_side            out  mth_side_t      sideband of the aligned cycle
================  ===  ==============  ==========================================

``o_side.clean`` leaves ingress equal to ``o_side.valid``. The correct unit
widens it to the clean rule.

mth_correct
~~~~~~~~~~~

Level stage, the delay lines that align lvl, xd and the sideband with the
differentiator outputs, the clean rule, the skew stage, the estimator tap and
the output register. It holds the active and pending coefficient sets per lane
and computes c2 for the pending set.

================  ===  ==============  ==========================================
Port              Dir  Type            Meaning
================  ===  ==============  ==========================================
i_x, i_ovr        in   from ingress    aligned stream
i_side            in   mth_side_t      aligned sideband
o_level           out  LANES×LVL_W     lvl, to the x' differentiator
i_xd              in   LANES×XD_W      x', DLAT cycles after o_level
i_x2              in   LANES×XD_W      x'', DLAT cycles after i_xd
o_x2_busy         out  1               x'' stage clock enable
i_set_valid       in   1               a new set is on i_set_* this cycle
i_set_offset      in   M×OFS_W         per channel
i_set_gain        in   M×GAIN_W        per channel
i_set_dt          in   M×DT_W          per channel
i_set_x2_en       in   1               x'' enable of the new set
o_tap_y           out  LANES×OUT_W     estimator tap
o_tap_ovr         out  LANES           tap overrange or saturation
o_tap_side        out  mth_side_t      tap sideband
o_valid, o_data,  out  top ports       output register
o_ovr
================  ===  ==============  ==========================================

The level stage forms xs·2^4 − offset in 21 bits, because the offset
(OFS_W = 20) has four fractional bits, and multiplies it by the two 12-bit
halves of the gain. The rounding shift grows by four, and the stage keeps its
LEVEL_LAT = 3 cycles. The lane's dither r·2^21 takes the place of the fixed
rounding half in the final add.

The dither LFSR sits in mth_correct_level on the ungated clock, so it runs in
off as well. Samples that leave ingress in cycle t reach the final add in
cycle t + 2, where they need the state s_t. Rather than delay 4·LANES dither
bits by two cycles, we reset the register to the state two steps before 1
(the value 4), so it runs two states behind the sequence and the add reads
s_t directly. An assertion compares the register with a copy of the sequence
started at 1 and delayed by two cycles, and another checks that bypass
returns xs in every lane.

DLAT = NB + DERIV_PIPE. ``i_set_valid`` pulses in block cycle
COMMIT_CYCLE − 1, and the pending set must be complete, c2 included, before
the commit frame reaches each stage. ``o_x2_busy`` is high while either the
pending or the active set has the x'' stage enabled.

mth_correct_skew and mth_correct_skew_lane
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The skew stage keeps the active dt and c2 of each channel, the active x''
enable and the sideband pipe, and it instantiates one mth_correct_skew_lane
per lane as ``g_lane[s].u_lane``. The lane holds everything that works on its
sample: the choice of the pending or active dt and c2, the x' and negated
x'' input registers, the level and overrange delays, both products, the sum
with its rounding, the saturation and the result registers. The stage keeps
its SKEW_LAT = 4 cycles.

===============  ===  ======  ==================================================
Port             Dir  Type    Meaning
===============  ===  ======  ==================================================
i_bypass         in   1       bypass bit of the lane's sideband
i_commit         in   1       the commit frame is in this lane
i_active_dt      in   DT_W    active dt of the lane's channel
i_active_c2      in   C2_W    active c2 of the lane's channel
i_active_x2_en   in   1       active x'' enable
i_pending_dt     in   DT_W    pending dt of the lane's channel
i_pending_c2     in   C2_W    pending c2 of the lane's channel
i_pending_x2_en  in   1       pending x'' enable
i_level          in   LVL_W   lvl, aligned with i_xd
i_xd             in   XD_W    x'
i_x2             in   X2_W    x'', the low X2_W bits of the stage's i_x2
i_ovr            in   1       overrange tag
o_y              out  OUT_W   y, SKEW_LAT cycles after the inputs
o_ovr            out  1       overrange tag or saturation
===============  ===  ======  ==================================================

The lane has no reset, because it holds only datapath registers, and its
only parameter is DERIV2. A lane of the second frame (s ≥ M) also takes
the pending set when the commit falls on that frame. The skew stage forms
this into ``i_commit``, so every lane is the same module with the same
parameters, and one layout and one power replay serve all of them.

The whole stage is about 45,000 generic cells at M = 4, which is past the
40,000 cells of a unit layout, so we lay it out one lane at a time, as
mth_deriv is laid out as mth_deriv_lane. A lane is 5,593 generic Yosys cells
at M = 4. mth_correct_skew is not a layout unit, because a run of it would
contain all of its lanes. The logic outside the lanes (the active set, the
commit choice and the sideband pipe) is in no unit layout, and the unit
power sum leaves it out.

mth_deriv
~~~~~~~~~

A pure filter with DLAT cycles of latency: ``o_xd`` in cycle t is the
differentiator output for the samples that were on ``i_x`` in cycle t − DLAT.
Parameters are LANES, IN_W, IN_SHIFT and TAPS. With IN_SHIFT = s the input is
first rounded to floor((x + 2^(s−1)) / 2^s). Coefficients come from
``mth_deriv_coef_pkg``, which is generated.

=====  ===  ============  ===================
Port   Dir  Type          Meaning
=====  ===  ============  ===================
i_x    in   LANES×IN_W    samples
o_xd   out  LANES×XD_W    differentiator output
=====  ===  ============  ===================

mth_xcorr
~~~~~~~~~

The M correlators with their exclusion rule and counts, the pair power U
of the quality check, and the block registers. ``o_blk_done`` pulses once
the block registers hold a finished block, within 40 cycles after the last
window cycle passed the tap.

U needs 2M squares per cycle, which we add in the stages that the
correlators already have, so U reaches its accumulator in the same cycle as
the group sums and the last window cycle's copy sees every term:

=====  ============================  ==========================================
Stage  Correlators                   U
=====  ============================  ==========================================
tap    frame samples and bad flags   y(m−1) + y(m) of every pair, 17 bits
       registered
1      y(m) and y(m+1) − y(m−1)      squares, 33 bits, zero for a pair with a
                                     bad sample
2      products                      four partial sums of M/2 squares each
3      sum of the two groups         total of the four partial sums
4      accumulate and saturate       accumulate in 56 bits, saturating at
                                     2^55 − 1
=====  ============================  ==========================================

The pair sums put a 17-bit add in front of the tap register. The tap
samples come straight from the output register of the skew stage, so the
add has the whole cycle. U is a sum of squares, so its saturation needs
only the top bit of one 56-bit add. A block of 2^16 frames at M = 16 adds
at most 2^52, so U saturates only in a testbench that holds a window open
for longer than a block, and the unit bench does so to reach the
saturation.

============  ===  ==============  ==========================================
Port          Dir  Type            Meaning
============  ===  ==============  ==========================================
i_y           in   LANES×OUT_W     tap samples
i_ovr         in   LANES           tap overrange
i_side        in   mth_side_t      tap sideband
o_blk_done    out  1               block registers updated
o_d           out  (M−1)×ACC_W     d_1 in entry 0
o_r           out  ACC_W           R'ss
o_u           out  U_W (56)        U, never negative
o_cnt         out  M×CNT_W         counts of d_1 to d_{M−1}, then R'ss
============  ===  ==============  ==========================================

mth_solve
~~~~~~~~~

One time-shared datapath that steps through channels 2 to M. It starts on
``i_start`` and must finish before block cycle DECIDE_CYCLE in every
build.

============  ===  ==============  ==========================================
Port          Dir  Type            Meaning
============  ===  ==============  ==========================================
i_start       in   1               block registers are ready
i_d, i_r      in   from xcorr      block registers
i_cnt         in   from xcorr      included-frame counts
i_mu_k        in   MU_W            k of the block that ended
o_done        out  1               every step is on o_step
o_step        out  M×DT_STATE_W    step per channel, entry 0 is zero
============  ===  ==============  ==========================================

mth_gainoff
~~~~~~~~~~~

Gain and offset statistics of whole frames at the tap (S, A and Q per
channel and the frame count), their block registers, the first-half
snapshots, and the offset and gain proposals. The accumulators sit behind
operand registers that hold while the block is not accumulating.

The half sums have no accumulators of their own. When the first frame of
the window's second half reaches the linear accumulators, their running S_c
and the frame count are copied into the snapshot registers, and a cycle
later, when it reaches the square accumulators, so are the Q_c. The
snapshots therefore load once per estimation block and hold S_c,0, Q_c,0
and N_0. The second half is the block sum minus the snapshot, which
mth_guard_det forms. The offset step is in offset state LSBs (2^−10 output
LSB). S_c − S_1 is doubled, shifted by sh = l + k_off − 10 and halved with
rounding, so sh = 0 needs no path of its own.

==============  ===  ================  ==========================================
Port            Dir  Type              Meaning
==============  ===  ================  ==========================================
i_y, i_ovr      in   tap               tap samples and flags
i_side          in   mth_side_t        tap sideband
i_prev_cfg      in   mth_cfg_t         configuration of the block that ended
o_stat_done     out  1                 block registers updated, within 40 cycles
                                       after the last window cycle passed the tap
o_sum           out  M×STAT_SUM_W      S_c, channel 1 in entry 0
o_alt           out  M×STAT_SUM_W      A_c
o_sq            out  M×STAT_SQ_W       Q_c
o_frames        out  CNT_W             N
o_half_frames   out  CNT_W             N_0, whole frames of the first half
o_half_sum      out  M×STAT_SUM_W      S_c,0, channel 1 in entry 0
o_half_sq       out  M×STAT_SQ_W       Q_c,0
o_step_done     out  1                 proposals valid, before DECIDE_CYCLE
o_ofs_step      out  M×OFS_STEP_W      step_ofs_c, entry 0 zero
o_gain_step     out  M×GAIN_STEP_W     step_gain_c, entry 0 zero
==============  ===  ================  ==========================================

Block registers and proposals hold until the next ``o_stat_done``. The
snapshots hold until the middle of the next estimation window, more than G
cycles after ``o_stat_done``.

mth_guard_det
~~~~~~~~~~~~~

Freeze checks of one block: quiet input, the M critical-frequency
detectors, plausible offsets, low R'ss, frame balance and clipping. One
channel walk selects the statistics of a channel per cycle. Pass 0 serves
the offset check, the power sum and the first half of the quiet check, pass
1 the second half of the quiet check, and passes 1 to 4 the detector
rounds. The detectors sit in the submodule mth_guard_det_mac, where M/4
time-shared complex multiply-accumulate lanes with the constant twiddle
table form Re_k and Im_k, so the M² products of M = 16 finish 99 cycles
after ``i_start``, when ``o_done`` rises. The detector lanes run only when
DET_THR is not zero. It reads ``i_r`` and ``i_cnt`` from 4M cycles after
``i_start`` until ``o_done``, which holds because mth_xcorr's block
registers are updated in the same cycle as ``o_stat_done``.

The quiet check sits in the submodule mth_guard_det_quiet and is exact.
We test the rule of the specification in an equivalent form that needs
fewer products. With X_h = Σ_c Q_c,h − M·QUIET_THR·N_h, half h is quiet when
N_h is zero, when X_h is negative, or when N_h·X_h < Σ_c S_c,h². This is the
specification's inequality with both sides rearranged, so no rounding
enters.

The channel walk hands over one channel per cycle, the first half in pass 0
and the second in pass 1. The pipeline then runs as follows:

* The half sums are formed (the snapshot, or the block sum minus the
  snapshot). The 48-bit difference resolves its upper 24 bits a cycle after
  the lower ones, in the cycle that takes \|S_c,h\|.
* \|S_c,h\| is below 2^32, because a half holds at most 2^15 frames. Its upper
  and lower 16 bits give three 16×16 products, hi², hi·lo and lo², so
  S² = hi²·2^32 + hi·lo·2^17 + lo².
* Each half has its own accumulators for the three products
  (32 + log2 M bits each) and for Q_c,h (48 + log2 M bits). The pieces of S²
  are summed apart, so no add in the walk is wider than the Q sum.
* After the last channel of a half, X_h and Σhi²·2^32 + Σlo² are formed, and
  a cycle later Σhi·lo·2^17 is added.

Each half owns one serial multiplier (mth_guard_det_scale, 16-bit N_h times a
64-bit operand in four 16-bit chunks, with registered inputs and a registered
product). Its first run forms QUIET_THR·N_h and starts the cycle after
``i_start``, so it has ended before the half's sums are complete. Its second
run forms N_h·X_h and starts as soon as X_h is known. The compare with
Σ S_c,h² follows when that run ends. The cycles from ``i_start`` to the
quiet result are 2M + 14:

===  =================  ================
M    quiet result       ``o_done``
===  =================  ================
4    22                 33
8    30                 55
16   46                 99
===  =================  ================

The latency of ``o_done`` is set by the detectors, so the quiet check
leaves it unchanged.

For timing at 320 MHz every product has registered inputs and outputs, and
the wide adds stand alone between registers: the Q sum (52 bits at M = 16),
X_h (53 bits), the hi·lo add (51 bits) and the final compare (80 bits).
Every other add is at most 36 bits. With about 1.1 ns for a 32-bit add and
1.5 ns for a 16×16 product at the slow corner these paths are estimated well
inside the 3.125 ns period (an estimate, not a synthesis result). The operand
registers load only while QUIET_THR is not zero, the multipliers run only
then, and the frame counts load once at ``i_start``.

==============  ===  ================  ==========================================
Port            Dir  Type              Meaning
==============  ===  ================  ==========================================
i_start         in   1                 ``o_stat_done`` of mth_gainoff
i_sum ..        in   from mth_gainoff  o_sum, o_alt, o_sq, o_half_sum, o_half_sq
i_half_sq                              (M entries each)
i_frames        in   CNT_W             N of the same block (from mth_gainoff)
i_half_frames   in   CNT_W             N_0 of the same block (from mth_gainoff)
i_r             in   ACC_W             R'ss of the same block (from mth_xcorr)
i_cnt           in   M×CNT_W           correlator counts (from mth_xcorr)
i_prev_cfg      in   mth_cfg_t         configuration of the block that ended
o_done          out  1                 o_freeze and o_hits valid, before
                                       DECIDE_CYCLE
o_freeze        out  mth_freeze_t      reasons, hold always zero
o_hits          out  M                 hit_k in bit k−1
==============  ===  ================  ==========================================

The ports of mth_guard_det_mac:

==============  ===  ================  ==========================================
Port            Dir  Type              Meaning
==============  ===  ================  ==========================================
i_start         in   1                 clears the hits and the threshold
i_valid         in   1                 a channel's S_c and A_c are on i_sum,
                                       i_alt
i_round         in   2                 detector round, k = round · M/4 + lane + 1
i_chan          in   log2 M            channel of i_sum and i_alt
i_sum, i_alt    in   STAT_SUM_W each   S_c and A_c of the block
i_l_log2        in   LLOG_W            l of the block that ended
i_thr_start     in   1                 starts the threshold product
i_det_thr       in   DET_THR_W         DET_THR of the block that ended
i_power         in   STAT_SQ_W         P' = floor(Σ Q_c / 2^l)
o_hits          out  M                 hit_k in bit k−1, valid after the last
                                       o_hit_valid of the block
o_hit_valid     out  1                 an energy compare was written
o_busy          out  1                 a lane or squarer stage holds work
==============  ===  ================  ==========================================

``i_thr_start`` comes at walk tick M + 3, and the threshold must be ready
before the first energy reaches its compare (an assertion checks it).
``o_hit_valid`` and ``o_busy`` serve the assertions of mth_guard_det.

The ports of mth_guard_det_quiet:

==============  ===  ================  ==========================================
Port            Dir  Type              Meaning
==============  ===  ================  ==========================================
i_start         in   1                 loads N_0 and N_1 = N − N_0, clears the
                                       result
i_on            in   1                 QUIET_THR is not zero, from the cycle
                                       after ``i_start``
i_thr           in   QUIET_W           QUIET_THR of the block that ended
i_frames        in   CNT_W             N
i_half_frames   in   CNT_W             N_0
i_valid         in   1                 a channel's sums are on the inputs below
i_half          in   1                 window half of the channel
i_chan          in   log2 M            channel of the sums
i_sum, i_sq     in   from mth_gainoff  S_c and Q_c of the block
i_half_sum,     in   from mth_gainoff  S_c,0 and Q_c,0
i_half_sq
o_quiet         out  1                 either half is quiet, valid with o_done
o_done          out  1                 both halves are decided, until the next
                                       ``i_start``
o_busy          out  1                 a stage or a multiplier holds work
==============  ===  ================  ==========================================

mth_guard, mth_guard_bank and mth_guard_stop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

mth_guard decides each commit. At ``i_decide`` (block cycle DECIDE_CYCLE)
it combines the freeze reasons with the hold counter, the runaway stop and
the mode and phase of the block that ended, clamps the skew steps, forms
state_p and the drift and runaway checks, and hands the proposals to
mth_trim. In the commit cycle it applies the priority order through
mth_guard_bank, which holds the current set, the snapshot and z_ref, and
reports the outcome. Only mth_guard_bank writes the
coefficient state, and only in the commit cycle.

The offset loop state (OFS_STATE_W = 26, six bits below the offset) is what
the bank, the snapshot and a rollback keep, and a factory load sets it to
FACT_OFFSET·64. At each commit the bank also registers the applied offset,
floor((state + 32)/64) saturated to 20 bits, in the same way as Δt, so
``o_offset`` leaves a register.

==============  ===  ==================  ==========================================
Port            Dir  Type                Meaning
==============  ===  ==================  ==========================================
i_decide        in   1                   block cycle DECIDE_CYCLE
i_commit        in   1                   block cycle COMMIT_CYCLE − 2
i_blk_cfg       in   mth_cfg_t           current block (load, track_entry)
i_prev_cfg      in   mth_cfg_t           block that ended
i_step_valid    in   1                   solver done
i_step          in   M×DT_STATE_W        solver steps
i_stat_valid    in   1                   o_step_done of mth_gainoff
i_ofs_step,     in   from mth_gainoff    proposals
i_gain_step
i_det_valid     in   1                   o_done of mth_guard_det
i_freeze        in   mth_freeze_t        reasons
i_hits          in   M                   detector hits
i_rss           in   ACC_W               R'ss of the block that ended (o_r of
                                         mth_xcorr)
i_q1            in   STAT_SQ_W           Q_1 of the block that ended (o_sq[0] of
                                         mth_gainoff)
i_u             in   U_W                 U of the block that ended (o_u of
                                         mth_xcorr)
i_move_valid    in   1                   o_move_valid of mth_trim
i_move          in   M×MOVE_W            applied moves
i_end_stop,     in   M each              trim flags of this commit
i_reverse
i_jumped        in   1                   o_jumped of mth_trim
i_fact_*        in   per channel         factory registers
o_prop_valid    out  1                   proposals valid, at most 4 cycles after
                                         i_decide, held until the commit
o_prop_state    out  M×DT_STATE_W        state_p
o_skew_adapt    out  1                   the skew loop adapts at this commit (no
                                         load, no rollback)
o_rollback      out  1                   a drift or runaway event replaces the
                                         commit
o_set_valid     out  1                   pulses in block cycle COMMIT_CYCLE − 1
o_offset        out  M×OFS_W             applied offset, rounded from the state
o_gain          out  M×GAIN_W            current set
o_dt            out  M×DT_W              rounded from the loop state
o_dt_state      out  M×DT_STATE_W        loop state
o_code          out  M×TRIM_W            current codes
o_trim_code     out  M×TRIM_W            o_code one cycle later, zero in reset
o_report        out  mth_report_t        valid in the commit cycle
o_status        out  mth_guard_status_t  valid in the commit cycle; hold and stop
                                         are live
==============  ===  ==================  ==========================================

The report carries the largest applied offset step as an exact
OFS_STEP_W-bit magnitude, and the largest gain step as a 16-bit magnitude
that saturates at 65535. Its ``runaway`` flag marks an event that no
factory load replaced, and ``stopped`` an estimation commit that the stop
froze. ``o_status`` adds the stop counter, the wait flag, the exponent
and the quality flag for STOP_STAT. Its ``stop`` bit, which
SEQ_STATUS.STOP and mth_pwrseq read, is set while the counter is not zero
or the wait flag is set. Its ``dtsat`` field has a bit per channel whose
own nonzero step or trim move left its loop state at a limit in a commit
that writes the skew loop's update, and mth_regs_status ORs the bits into
the DTSAT cause. The ``sat`` field follows the state for CLAMP_STAT.SAT.

The runaway check and the stop sit in mth_guard_stop. The limit test runs in
the proposal stages beside the drift check, so its flag is registered with
the drift flag and both are ready with the proposals:

========================  ============================  ==========================================
Cycle after ``i_decide``  mth_guard                     mth_guard_stop
========================  ============================  ==========================================
1                         state_p and the step sizes    rel_c = state_1 + 65536·(code_c − code_1)
                                                        and the set an event would write
2                         distance from z_ref           w_c = state_p,c − rel_c, and whether
                                                        state_p,c is at its saturation
3                         drift compare                 w_c against ±65536·RUN_LIM and half of it,
                                                        the runaway flag
4                                                       the set of a quality event alone, from the
                                                        quality snapshot
========================  ============================  ==========================================

Channel 1's state is read from the bank and its proposal is never used,
because channel 1 takes no skew step. The code difference changes only the
state bits from 2^16 up, so rel_c needs a 9-bit add of those bits and the
two codes, and the low 16 bits pass through. Each limit test is one add
(RUN_LIM·2^16 − w_c and w_c + RUN_LIM·2^16, 27 bits) whose sign is the
answer, so no magnitude sits on the path.

The set an event writes is formed in the first stage from the live set:
channel 1's code and state with TRIM_EN set, and with TRIM_EN clear the
channel's own code and sat_24(rel_c). When the flags of stage 3 show a
quality event without the limit test, ``quality_write_r`` is set and in
stage 4 the same adders form the set again with the quality snapshot in
place of channel 1 (state_q,c and code_q,c, a 2:1 mux in front of each
add). The select is a register, so the mux adds no path to the flags, and
the commit comes at least eight cycles after ``i_decide`` (see the
signature pipeline below), so the set is in place well before it. The
bank and the snapshot change only at a commit, so the set is still the
live one when the event commits. The event writes it through the bank's
update path with the skew bit set, and the snapshot and z_ref take it. The
bank's rollback input carries drift events only.

=============  ==============  ================================================
Register       Bits            Contents
=============  ==============  ================================================
rel_r          (M−1) × 25      rel_c, not saturated
event_state_r  (M−1) × 24      loop state that an event writes
event_code_r   (M−1) × 7       code that an event writes
wide_r         (M−1) × 26      w_c
sat_r          M−1             state_p,c at −2^23 or 2^23 − 1
count_r        15              stop counter (STOP_STAT.COUNT)
exp_r          3               exponent (STOP_STAT.EXP)
clean_r        8               clean count, saturating at 255
=============  ==============  ================================================

The quality check sits in mth_guard_stop as well, and its event is ORed
into the runaway flag, so it takes every path of a limit event. The runaway
flag is registered three cycles after ``i_decide``, too early for the 56-bit
and 48-bit leading-one searches, mantissa shifts and LOG lookups of λ. V is
therefore formed from the statistics: its pipeline starts at ``i_stat_valid``
(``o_step_done`` of mth_gainoff), when U of mth_xcorr and Q_1 of
mth_gainoff are both in place. Both hold from the block end until the next
window closes, so they are read in place. In the top ``i_stat_valid``
comes by block cycle 50 in every build (LAT_MAX, the five cycles to the
block registers and the gain walk of at most 21 cycles).

================================  ==================================================
Cycle after ``i_stat_valid``      mth_guard_stop
================================  ==================================================
0                                 leading ones e of U and Q_1 and their zero tests
1                                 the six bits f below each leading one
2                                 LOG[f] of both
3                                 λ(U) and λ(Q_1) = 64·e + LOG[f]
4                                 V = λ(U) − λ(Q_1), 13 bits, and whether U and Q_1
                                  are both not zero
5                                 V − V_ref (14 bits), V + QUAL_LIM and
                                  λ(Q_1) − L_ref (13 bits)
6                                 V > V_ref + QUAL_LIM, V > V_ref + 2·QUAL_LIM,
                                  V + QUAL_LIM < V_ref and \|λ(Q_1) − L_ref\| > 64,
                                  as sign checks of one add each
================================  ==================================================

The flags are ready seven cycles after ``i_stat_valid``, so the statistics
must come at least four cycles before ``i_decide``. V_ref and L_ref change
only at a commit, so stage 5 reads the references that the commit will
use. λ is at most 64·56, and an elaboration check makes sure that
V + 2·QUAL_LIM fits 13 bits. Both limits are compared against V − V_ref in
14 bits, so no sum wraps.

mth_guard registers ``i_jumped`` (some channel's JSIGN is not zero) at
``i_decide`` and ANDs it with a block in the acquire skew phase. It passes
the skew bit of the allowed loops as ``i_skew_block``. A quality block is
a block with the skew loop allowed, no freeze reason but ofs_implausible
(``i_sig_clean``, which the signature commit reads as well), and U and
Q_1 not zero. U is at most 2^52 in a block, so it is not tested for its
saturation. The commit logic is formed from registered bits and the
reference state:

* ``level_move``, a quality block with the reference set and the level
  flag of stage 6 set, and ``level_take``, a level move with three level
  moves counted before it.
* ``checked``, a quality block that is no level move, with the skew loop
  running (``run.skew`` of ``i_decide``, before any event), the reference
  set, QUAL_LIM not zero and ``i_jumped`` clear.
* the quality event, ``checked`` and either the single compare or the
  over compare with the over flag set.

The quality snapshot holds the loop state and code of channels 2 to M. It
is written in the commit cycle from the bank's outputs, which still hold
the set that the block was measured with, whenever the reference is taken
or lowered (``qsnap_take``). It resets to zero like the bank's snapshot.
The level count needs two bits, because the fourth level move takes the
reference and clears it.

=================  ==========  ================================================
Register           Bits        Contents
=================  ==========  ================================================
quality_stage_r    6           quality pipeline stages
u_lead_r,          6 each      e and f of U, and as q_lead_r and q_frac_r of
u_frac_r                       Q_1
u_log_r            7           LOG[f] of U, and as q_log_r of Q_1
u_lambda_r         12          λ(U), and as q_lambda_r λ(Q_1)
u_zero_r           1           U is zero, and as q_zero_r Q_1 is zero
quality_r          13          V
quality_valid_r    1           U and Q_1 both not zero
quality_diff_r     14          V − V_ref
quality_bound_r    13          V + QUAL_LIM
level_diff_r       13          λ(Q_1) − L_ref
quality_over_r     1           V > V_ref + QUAL_LIM
quality_single_r   1           V > V_ref + 2·QUAL_LIM
quality_lower_r    1           V + QUAL_LIM < V_ref
level_moved_r      1           \|λ(Q_1) − L_ref\| > 64
qref_r             13          quality reference V_ref
lref_r             12          level reference L_ref
qref_valid_r       1           V_ref and L_ref are set
over_flag_r        1           the last checked commit was over
level_count_r      2           level moves in a row, 0 to 3
qsnap_state_r      (M−1) × 24  loop states of the quality snapshot
qsnap_code_r       (M−1) × 7   codes of the quality snapshot
flag_stage_r       1           stage 3 of the proposals, the runaway flags are
                               in place
quality_write_r    1           stage 4, a quality event alone forms its set
stop_qual_r        1           the last event came from the quality check
                               alone (STOP_STAT.QUAL)
=================  ==========  ================================================

The release on an input change also sits in mth_guard_stop. It reads the
block's R'ss from the register of mth_xcorr that feeds mth_guard_det,
which holds like U, and it takes λ(Q_1) from the quality pipeline, so
λ(Q_1) is formed once. The negation of R'ss, its leading-one search, the
mantissa shift and the LOG lookup need more stages than the proposals
have, so σ has a pipeline of its own, started by ``i_decide``:

========================  ==========================================================
Cycle after ``i_decide``  mth_guard_stop
========================  ==========================================================
0                         low half of \|R'ss\| and its carry
1                         high half of \|R'ss\|
2                         leading one e of \|R'ss\| and its zero test
3                         the six bits f of \|R'ss\|
4                         LOG[f] of \|R'ss\|
5                         σ = λ(\|R'ss\|) − λ(Q_1), 13 bits
6                         σ − σ_ref, 14 bits
7                         \|σ − σ_ref\| > STOP_SIG, as two sign checks
========================  ==========================================================

LOG is a 64-entry table of 7-bit values in mth_solve_tab_pkg, which
scripts/gen_solve_tables.py writes beside RECIP, and each lookup has a
stage of its own. LOG[f] is at most 64, so 64·e + LOG[f] is LOG[f] on the
low six bits and a 6-bit increment of e above them. For R'ss this add sits
in front of the subtract of stage 5, and for U and Q_1 it has stage 3 of
the quality pipeline. The mantissa shift is the solver's. The change flag
is ready eight cycles after ``i_decide``, ten cycles before the commit.
σ_ref changes only at a commit, so stage 6 always reads the reference that
the commit will use. An elaboration check ties the pipeline length to
DECIDE_CYCLE and COMMIT_CYCLE, and assertions check that the pipeline is
idle with its flag ready at every commit and that the quality pipeline has
ended before σ reads λ(Q_1).

==============  ==============  ================================================
Register        Bits            Contents
==============  ==============  ================================================
wait_r          1               wait flag (STOP_STAT.WAIT)
ref_r           13              reference signature σ_ref
ref_valid_r     1               a reference was taken at the first stopped commit
changes_r       3               change count, 0 to 4
first_r         1               no estimation commit since the event
sig_stage_r     7               signature pipeline stages
r_lo_r, r_hi_r  25 + 24         halves of \|R'ss\| and the carry between them
r_mag_r         48              \|R'ss\|
r_lead_r,       6 each          e and f of \|R'ss\|
r_frac_r
r_log_r         7               LOG[f] of \|R'ss\|
r_zero_r        1               \|R'ss\| is zero
sigma_r         13              σ
sigma_valid_r   1               \|R'ss\| and Q_1 both not zero
delta_r         14              σ − σ_ref
changed_r       1               \|σ − σ_ref\| > STOP_SIG
==============  ==============  ================================================

The stop state changes only in the commit cycle, in this order:

#. An estimation commit decrements a counter that is not zero.
#. A stopped commit is an estimation commit while the stop runs, and it is
   a signature commit when its block has no freeze reason but
   ofs_implausible and its \|R'ss\| and Q_1 are not zero. The first
   stopped commit after the event (``first_r``) sets the reference to σ and
   clears the change count when it is a signature commit, and leaves the
   reference clear when not. At a later signature commit with a reference,
   the change flag steps the count, which stops at 4, and keeps σ_ref.
   Without the flag the count clears and σ_ref takes σ.
#. At a stopped commit that leaves the counter at zero, the wait flag
   clears when the updated reference is clear, the updated count is 4, or
   the block's STOP_SIG or RUN_LIM is zero (``release_now``).
#. After a quality block, a level move steps the level count, and at the
   fourth the reference is taken. Any other quality block clears the count,
   and when no event occurs the reference is taken while it is clear or
   the commit is stopped. Otherwise a checked commit sets the over flag to
   the over compare and lowers V_ref to V + QUAL_LIM when that is below it,
   and the snapshot is taken with it. Taking the reference loads V_ref, L_ref
   and the snapshot, sets the reference and clears the over flag and the
   count. Commits after other blocks leave all of this alone.
#. An event loads the counter with STOP_HOLD shifted left by
   min(exp, STOP_CAP) and raises the exponent when STOP_HOLD is not zero.
   It sets the wait flag when the limit test fired and STOP_SIG and the new
   count are both not zero, clears the signature reference and the change
   count, and sets ``first_r``.
   STOP_STAT.QUAL takes the inverse of the limit test's flag, which still
   stands in the commit cycle, so it is set when the quality check fired
   alone.
   Otherwise, at a commit in which the skew loop adapts, the clean count
   steps when no code moves and either the half-limit test of stage 3
   passed or the commit is checked and not over, and clears when not. When
   the count is then at STOP_CLEAN or more, the exponent clears, so a
   STOP_CLEAN of zero clears it at every such commit.
#. A factory load or an acquire entry clears all of them.
#. Last of all, an event, a drift event (``i_drift``), a factory load or an
   acquire entry clears V_ref, L_ref, the over flag and the level count
   (``quality_clear``).

``first_r`` clears at every estimation commit, so idle blocks in track
with DUTY above zero leave it set and the next estimating block gives the
reference. A non-signature commit changes neither the reference nor the
count, so four changes in a row may have frozen commits between them. The
release reads only registered flags and the 3-bit count, so its path to
the wait flag is a few gates long.

The exponent is capped where it is used, so a STOP_CAP written below it
takes effect at the next stop. A 15-bit counter holds 255·2^7, and an
elaboration check ties STOP_CNT_W to BLOCKS_W and STOP_CAP_W. A running
stop is a freeze reason of the skew loop at ``i_decide``, so an event never
meets a running stop and the commit that ends the stop is itself frozen.
Assertions check both, and that the wait flag never sets with STOP_SIG zero
or away from an event, that the counter, the flag, the reference and the
change count change only at a commit, and that the flag never clears while
the counter is not zero. With STOP_SIG and RUN_LIM not zero the flag clears
only with no reference or a count of 4 (a load or an acquire entry aside).
Further assertions check that the count never exceeds 4 and is zero
without a reference, that a reference is set only at the first stopped
commit, and that a change keeps it.

For the quality check, assertions check the following:

* its pipeline has ended when the runaway flag is registered, and U, Q_1
  and QUAL_LIM hold while they are read
* the registered compares equal V against V_ref, QUAL_LIM and twice
  QUAL_LIM, and λ(Q_1) against L_ref and 64
* the references, the over flag, the level count and STOP_STAT.QUAL
  change only at a commit (STOP_STAT.QUAL only at an event), and a commit
  after a block that is no quality block changes none of them or the
  snapshot
* a quality event needs a checked commit, a clear reference, a level move
  or a jump is never checked, and a checked commit past twice the limit,
  or over the limit with the over flag set, raises the event
* every event, drift event, load and acquire entry clears the reference,
  a level move only counts and the fourth in a row takes the reference,
  V_ref follows V at a stopped commit and only falls otherwise, and the
  over flag changes only where the rule lets it
* the snapshot takes the set before the commit, only when the reference
  is taken or lowered, and holds otherwise
* at an event the set formed for the bank is the zero relative correction
  after the limit test and the snapshot's set after a quality event alone,
  both checked against arithmetic of their own
* a stop after a quality event alone never waits, and a checked commit
  that is not over counts as clean
* an event still stands in its commit cycle

The solver, gain and offset and detector results must all be valid at
``i_decide``, and ``i_move_valid`` must have pulsed before the commit.
Assertions check both.

mth_trim
~~~~~~~~

mth_trim decides the move of every channel 2 to M at each commit. It keeps
the per-channel state of the specification's trim handoff in flops that
reset to zero and change only in the commit cycle.

===================  ====  =====================  =================================
Register             Bits  Specification field    Written from
===================  ====  =====================  =================================
wait_r               8     WAIT                   held moves, at the commit
jump_made_r,         1, 1  JSIGN                  held move, at the commit
jump_down_r
last_jump_r          7     LASTJ                  held move, at the commit
bisect_r             1     BIS                    decide stage
width_r              7     WIDTH                  decide stage
count_r              8     COUNT                  decide stage
negative_r           1     CNEG                   decide stage
last_valid_r,        1, 1  LAST                   decide stage
last_down_r
since_r              8     SINCE                  decide stage
reversed_r           1     REVL                   decide stage
===================  ====  =====================  =================================

The work runs on the guard clock in four stages after the first cycle of
``i_prop_valid`` (block cycle DECIDE_CYCLE + 4), all channels in parallel:

#. Round. dt_p is rounded from state_p, and the block's class is latched as
   flags: jumps allowed, the waits count, the acquire state clears, the
   commit is replaced (load, drift or runaway event), track counting
   allowed, an idle track block, and a track entry.
#. Threshold. j = −trunc(dt_p/1024) and the compare of \|dt_p\| with
   TRIM_THR, as two parallel signed compares so that no negation sits on
   the path.
#. Decide. A jump is eligible when WAIT ≥ ACQ_WAIT and j ≠ 0. The bracket
   width is chosen from the sign of j, JSIGN and BIS: LASTJ for a reversal,
   WIDTH − LASTJ for a jump along JSIGN with BIS set, and WIDTH otherwise.
   Eligibility then only selects between it and the old WIDTH. With BIS
   set the jump is clamped to ±floor(WIDTH/2), again by two parallel
   compares. The track count, the reverse test (hold-off, TRIM_HOLDOFF = 255
   or REVL) and the next track fields are formed here, and all of it is
   held as pending values.
#. End stop. The code plus the step is clamped to −64 to 63, and the move,
   the end-stop and reverse flags are held for the guard until the commit.

``o_move_valid`` therefore pulses at block cycle DECIDE_CYCLE + 8, and the
guard's move stage is ready one cycle later, nine cycles before the commit.
In the commit cycle the track fields, BIS and WIDTH take their pending
values. JSIGN and LASTJ are formed from the held move, because they follow
the applied jump after the end stop. WAIT clears when any channel's held
move is not zero, one OR over the channels, or when the channel's own
end-stop flag is set, and counts up otherwise. In acquire the end-stop flag
needs a nonzero step, so with no move anywhere it marks an eligible jump
that the end stop cut to zero. The clear events of the specification are
the latched flags: a replaced commit clears every field, a commit outside
the skew phase clears the acquire fields, and an acquire commit forgets the
last track move.

The specification does not bound WIDTH − LASTJ from below. It can go
negative only when WIDTH is 1 or 0, where the clamp cuts every eligible
jump to zero and a further jump along JSIGN takes the same LASTJ again. We
stop WIDTH at zero there, which keeps the channel still.

We keep the channels parallel. A sequential walk over the channels would
take M − 1 cycles plus the pipeline, 19 cycles at M = 16, and the 14 cycles
from the proposals to the commit do not hold it. The state is 45 flops per
channel with 28 more for the pending track fields, BIS and WIDTH.

==============  ===  ================  ==========================================
Port            Dir  Type              Meaning
==============  ===  ================  ==========================================
i_commit        in   1                 block cycle COMMIT_CYCLE − 2
i_prop_valid    in   1                 from mth_guard
i_prop_state    in   M×DT_STATE_W      state_p
i_code          in   M×TRIM_W          current codes
i_skew_adapt    in   1                 the skew loop adapts at this commit
i_rollback      in   1                 a rollback replaces this commit
i_load          in   1                 a factory load replaces this commit
i_prev_cfg      in   mth_cfg_t         block that ended (mode, phase, est, loop)
o_move_valid    out  1                 pulses 4 cycles after the first
                                       cycle of i_prop_valid
o_move          out  M×MOVE_W          applied move s', held until the commit
o_end_stop      out  M                 the end-stop clamp shortened the move,
                                       to zero included
o_reverse       out  M                 a reverse move was blocked
o_jumped        out  1                 some channel's JSIGN is not zero
==============  ===  ================  ==========================================

``o_jumped`` is the OR of the per-channel flags that a jump of the
present skew phase sets, without a register. The acquire state changes
only in the commit cycle, so the value that the guard registers at
``i_decide`` is the state before the commit. The guard ANDs it with a block
in the acquire skew phase.

mth_pwrseq and mth_pwrseq_settle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

mth_pwrseq holds the mode and phase state, the duty counter, the settle
window counts, marks and flags, the phase counter and timeout flags, and
the clock enables of the estimator and of the guard and trim logic. It turns
the software configuration from mth_regs into the next block's
configuration. The window sums of each loop sit in an instance of
mth_pwrseq_settle on the control clock.

==============  ===  ================  ==========================================
Port            Dir  Type              Meaning
==============  ===  ================  ==========================================
i_ctl_clk       in   1                 control clock, for mth_pwrseq_settle
i_blk_wrap      in   1                 boundary cycle
i_decide,       in   1 each            block events
i_commit
i_blk_cfg       in   mth_cfg_t         current block
i_prev_cfg      in   mth_cfg_t         block that ended
i_cfg_sw        in   mth_cfg_t         software configuration; its mode is CTRL
i_mode_req      in   1                 a mode request is pending
i_report        in   mth_report_t      commit outcome
i_ofs_step      in   M×OFS_STEP_W      offset proposals (from mth_gainoff)
i_gain_step     in   M×GAIN_STEP_W     gain proposals (from mth_gainoff)
i_skew_step     in   M×DT_STATE_W      skew steps before the clamp (from
                                       mth_solve)
i_stop          in   1                 the guard's stop counter is not zero
                                       or its wait flag is set
o_cfg_next      out  mth_cfg_t         configuration of the next block
o_seq_status    out  mth_seq_status_t  status fields
o_timeout_set   out  1                 a phase timed out at this commit
o_track_set     out  1                 this boundary enters track by itself
o_est_en        out  1                 clock enable of xcorr, gainoff, guard_det
                                       and solve
o_ctl_en        out  1                 clock enable of guard, trim and the
                                       settle sums
==============  ===  ================  ==========================================

The settle decision of a commit must be ready in the commit cycle, because
the phase timeout reads the settled flag that the commit leaves. We do not
know in advance whether a loop adapts (a drift or runaway event can still
replace the commit), so each loop's sums and budget are computed into
candidates between ``i_decide`` and the commit and kept only when the loop
adapts. The steps are read from the proposal registers of mth_gainoff and
mth_solve, which hold from ``i_decide`` until after the commit. These are
the proposed steps, before the state saturates and before any trim move. The skew step is read
before the clamp rather than after it. A clamped step marks its window as
failed and the sums clear at the window end, so its value never decides
anything.

The sweep takes one channel per cycle, channel 2 in the ``i_decide`` cycle
and channel M a further M − 2 cycles on, in a three-stage pipeline:

1. The step of the channel is compared with floor(16·THR / 2^k), which sets
   the peak bit, and the step shifted left by k is registered (zero when the
   peak bit is set).
2. The candidate is the channel's sum, or zero when the window count is
   zero, plus the scaled step. It is written to the candidate bank.
3. The candidate's magnitude is compared with the candidate budget.

The candidate budget is registered at ``i_decide``. It is the window's
budget, or zero when the window count is zero, plus the THR of the block
that ended. The fits and peak outputs are complete M + 1 cycles after
``i_decide``, so block cycle 317 at M = 16 against the commit in block
cycle 318.

At the commit, mth_pwrseq counts the block for every loop that adapted,
provided the block that ended has the present mode and phase and the
present block is no acquire entry. The K of the block that ended decides
the window end, which is the first counted commit with a count (this one
included) at or above K. A K lowered in mid-window therefore ends the
window at the next counted commit. At the window end the settled flag is
set if every channel fits and neither the window's mark nor this commit's
peak bit (or clamp, for skew) is set, and the count and mark clear.
Otherwise the count steps, the mark collects the peak bit, and the
candidates become the sums and the budget. The phase timeout of the same
commit reads the new flag.

Three events restart every loop's window:

* an acquire entry, which also clears the settled and timeout flags and the
  phase counter,
* a commit that takes a factory load or a rollback (``i_report.load`` or
  ``i_report.rollback``), which also clears the settled flags, and which
  counts in no window and advances no phase counter,
* a boundary that changes the block mode, which keeps the flags.

In acquire, every commit after an estimation block of the present mode and
phase advances the phase counter, except at an acquire entry, a load or a
rollback. It does so whether the present phase's loop adapted or was frozen
by clipping, a quiet input, a detector or the runaway stop, so a phase whose
loop its input keeps frozen still times out. The counter stops at 0xFFFF.
For the runaway stop, the automatic track entry accepts ``i_stop`` as well
as the skew loop's settled flag, because a stopped loop never settles. With
AUTO set, the skew phase therefore enters track once the offset and gain
loops are settled again after the event.

The sums and the budget are neither reset nor cleared. A zero count makes
the sweep read them as zero, which is how a restart and a window end clear
them. Count and mark are on ``i_clk`` and only change at a commit or a
boundary, so the count that the sweep reads between ``i_decide`` and the
commit is the one the commit acts on.

===========  =====================================================================
Quantity     Width
===========  =====================================================================
Peak bound   THR_W + 4 bits, 16·THR
Scaled step  THR_W + 5 bits signed, exact whenever the peak bit is clear
Sum          THR_W + 13 bits signed, 29 for offset and gain, 37 for skew
Budget       THR_W + 8 bits, 24 for offset and gain, 32 for skew
===========  =====================================================================

A window holds at most 255 counted commits, because K is at most 255 and
the window ends at the first commit with a count at or above K. The budget
adds one THR per commit, so it is below 255·2^THR_W. The sum is exact while
the window has no peak. Every added step is then at most 16·THR of its own
commit in magnitude, so the sum is at most 16 times the budget, below
255·16·2^THR_W < 2^(THR_W+12), and fits THR_W + 13 bits with the sign. A
window with a peak fails whatever its sum, so a peaked step adds zero and
the decision equals the one on exact sums. THR_W is the width of the loop's
SETTLE field (16, 16 and 24 bits), so none of these widths depends on the
step width. The step widths follow OFS_STEP_W, GAIN_STEP_W and DT_STATE_W.
The offset step is in offset loop-state LSBs (26 bits once the offset loop
carries its six extra bits), and the peak comparison is made at the wider
of the step and the peak bound. Each stage holds one adder or comparator of
at most 37 bits, and the candidate copy is a register-to-register move.

``o_est_en`` is high in an estimation block and while the down counter
``drain_r`` is nonzero. The boundary that ends an estimation block loads it
with COMMIT_CYCLE + 1, and it then counts clock cycles, not block cycles.
We count apart from the block timer because off wraps the timer every cycle,
while the last window cycle reaches the tap about 18 cycles after the
boundary (M = 4). Outside off the enable falls after block cycle
COMMIT_CYCLE of the next block.

mth_regs
~~~~~~~~

The APB4 slave and the register map of the interface specification. It
applies the shadow configuration at ``i_blk_wrap`` and drives ``o_cfg_sw``,
the software part of the next block's configuration, with CTRL.MODE as its
mode and ``o_mode_req`` for a pending mode request. Status, counters and the
causes take ``i_report``, ``i_status`` and ``i_seq_status`` in the commit
cycle (``i_report.valid``), plus the sequencer's ``i_timeout_set`` and
``i_track_set``. The result registers are written at ``i_result_req`` when
``i_prev_est`` is high, from xcorr's block registers.

The register file is split in three modules. mth_regs keeps the APB side:
the address decode, the read mux, PSLVERR, the write strobes, ID, BUILD and
the block results. mth_regs_config holds the mode and command requests, the
shadow and active configuration, the factory and captured coefficient sets,
and it drives ``o_cfg_sw``, ``o_mode_req`` and the factory outputs.
mth_regs_status holds the status fields, the counters and the interrupt
causes. Both submodules hand their registers back as ready-made read words,
so every address compare stays in mth_regs and neither submodule sees the
APB signals.

The ports of mth_regs_config other than those it shares with mth_regs:

================  ===  =================  ======================================
Port              Dir  Type               Meaning
================  ===  =================  ======================================
i_mode_write      in   1                  CTRL write that strobes byte 0
i_mode            in   mth_mode_e         mode of that write
i_commit_req,     in   1 each             CMD.COMMIT, LOAD and CAPT, masked by
i_load_req,                               PSTRB
i_capture_req
i_config_write,   in   1 each             write strobes of CONFIG, ALIGN,
i_align_write,                            LANE_DLY0 and LANE_DLY1
i_dly0_write,
i_dly1_write
i_loop_write      in   1                  write to LOOP_CFG to TRIM_CFG
i_loop_index      in   log2 LOOP_WORDS    word index, 0 for LOOP_CFG
i_run_write       in   1                  write to RUN_CFG
i_qual_write      in   1                  write to QUAL_CFG
i_fact_write      in   1                  write to a FACT register of a built
                                          channel
i_channel         in   log2 MAX_M         channel index of the address
i_field           in   log2 COEF_FIELDS   0 offset, 1 gain, 2 Δt, 3 trim code
i_write_word      in   32                 read value with the strobed bytes of
                                          PWDATA merged in
i_blk_mode        in   mth_mode_e         mode of the current block, for
                                          STATUS.BMODE
i_capture         in   1                  capture served, ``i_set_valid`` with
                                          the block's capture flag
o_ctrl_word ..    out  32 each            CTRL, STATUS, BLOCK_COUNT, CONFIG,
o_dly1_word                               ALIGN, LANE_DLY0 and LANE_DLY1
o_loop_word       out  LOOP_WORDS×32      LOOP_CFG to TRIM_CFG
o_run_word        out  32                 RUN_CFG
o_qual_word       out  32                 QUAL_CFG
o_fact_word,      out  M×4×32             FACT and RB read words by channel
o_rb_word                                 and field
================  ===  =================  ======================================

``i_write_word`` comes from the read mux, which reads the words of
mth_regs_config. A write to a read-write register therefore leaves the
configuration registers, passes through the mux and the byte merge in
mth_regs and returns as next-state logic in the same cycle. The path ends at
registers, so it is not a combinational loop. LOOP_WORDS (11), COEF_FIELDS
(4) and the release numbers of ID are constants of mth_pkg.

RUN_CFG at 0x074 and QUAL_CFG at 0x07C are decoded apart from the loop
block, but mth_regs_config packs them as two more words after TRIM_CFG, so
they are shadowed, written and committed with the loop registers and reach
the guard in the block's loop configuration. QUAL_CFG holds QUAL_LIM in
bits 7:0, and its other bits read zero. LOOP_CFG_RESET of mth_pkg holds a
placeholder RUN_LIM, and mth_regs_config replaces it at reset with
``run_lim_reset(TAPS)``, so the reset value follows the build's taps as
the interface specification lists.

CONFIG.TLAT is stored and read back as written. mth_regs_config drives
``o_cfg_sw.trim_lat`` as max(TLAT, 2·(2 + max DLY)) over the built lanes of
the same configuration, the shadow one while a commit is pending and the
active one otherwise, and the block timer latches it with the rest of the
block's configuration at the boundary. The floor of the shadow set is
formed from the shadow registers rather than their next state, so it stays
off the APB write path, and the largest delay is one OR tree per delay
value. The active copy holds the floored value.

mth_regs_status forms STOP_STAT from the guard's stop counter, wait flag,
exponent and quality flag and its own RUNS counter, which counts the
report's ``runaway`` flag, stops at 255 and clears with CMD.CLR as COUNT0
and COUNT1 do. The STOP cause (IRQ_RAW bit 9) is set by the same flag, and
ROLL by a rollback without it, that is by a drift event only. Every word
from 0x000 to 0x07C is a register, so the scalar group has no reserved
word.

mth_clk_gate
~~~~~~~~~~~~

A latch-based clock gate. Its enable is forced high while ``i_rst_n`` is low
or ``i_test_mode`` is high.

Correction path widths
----------------------

The registers and adders of the differentiators, the skew stage and the c2
squarer are as wide as the range of their values, which follows from the
input range and the coefficient tables rather than from the port widths. The
ranges are:

* lvl is saturated to 18 bits and every value can occur.
* Σ\|C_i\| is at most 44,686 (31 taps), so \|x'\| ≤ 714,973 < 2^20 for every
  table, and 21 bits are needed.
* The x'' stage reads u = floor((x' + 4)/8), which lies within ±89,372 and
  fits 18 bits. Its pair differences reach 178,744, so \|x''\| ≤ 487,509 <
  2^19 and 20 bits suffice.
* dt covers the whole 18-bit range. At dt = −2^17, c2 is exactly 2^19, so c2
  keeps 20 unsigned bits.

mth_deriv computes the rounded-input range and mth_deriv_lane the result
range from the table at elaboration, so a shifted build (the x'' stage) is
narrower than the first stage. An elaboration check stops a build whose x''
range would not fit X2_W. The x'' output is sign-extended to XD_W at the
port, and the skew stage reads its low X2_W bits.

The widths are the same for every table. Per lane or per squarer:

=============================  ======================  ======================  ==========================================
Stage                          Before                  After                   Why
=============================  ======================  ======================  ==========================================
x' input and history           18                      18                      full lvl range
x' pair difference             19                      19                      difference of two 18-bit samples
x' sum and carry registers     2 × 35                  2 × 21 + 1              fraction reduced to its carry
x' final add                   35                      21                      the fraction carry enters as carry-in
x' output register             21                      21                      \|x'\| < 2^20
x'' input register             21                      21                      x' range
x'' rounded history            19                      18                      \|u\| ≤ 89,372
x'' pair difference            20                      19                      \|Δu\| ≤ 178,744
x'' sum and carry registers    2 × 35                  2 × 20 + 1              \|x''\| < 2^19, fraction to its carry
x'' final add                  35                      20                      as in the x' stage
x'' output register            21                      20                      \|x''\| < 2^19
skew x'' operand               21                      20                      \|x''\| < 2^19
skew dt·x' product             18×11 and 18×11         one 18×21               one multiplier, no second sign row
skew dt·x' registers           28 + 29                 38                      \|dt·x'\| < 2^37
skew c2·x'' product            20×10 and 21×11         one 21×20               c2 takes a zero sign bit once
skew c2·x'' registers          28 + 30                 37                      \|c2·x''\| < 2^38, two LSBs floored
skew sum registers             31 + 29                 20                      rounded sum, \|y before saturation\| < 2^19
skew last stage                32-bit add of three     saturation only         the level joins the sum stage
skew level pipeline            3 × 18                  2 × 18                  the level joins one stage earlier
c2 squarer                     35×35 signed multiply   17-bit folded squarer   each bit pair of \|dt\| enters once
c2 square register             35                      21                      no carry leaves the bits below 2^14
c2 rounding add                35                      21                      as the square register
=============================  ======================  ======================  ==========================================

The skew stage sums the two products and the level at full width with the
rounding half and keeps the bits from 2^19 up, which is the specification's
y before saturation, so no bit is dropped before the rounding. The x'' term is formed from −x'' (negated as x'' enters
the stage), so floor(c2·(−x'')/4) gives −ceil(c2·x''/4) by dropping two bits.

The squarer works on a = \|dt\| − 1 for negative dt (the bitwise complement)
and a = dt otherwise, so a has 17 bits. It sums a_i·2^(2i) and
a_i·a_j·2^(i+j+1) for i < j, about half the partial products of a
multiplier, and adds 2a + 1 when dt is negative. Because c2 adds 2^14 before
the shift by 15, no carry can leave bits 0 to 13, and c2 is
floor((square[34:14] + 1)/2).

In the differentiators every digit row is already as wide as the pair
difference, with the sign handled by the constant row, so the tree itself
has no bits to give back. The 14 fractional columns of its two output rows
only produce the carry into bit 14. They are added in the tree cycle, and
the carry-save register holds the result bits of both rows and that carry.
The tree cycle stays the longest of the differentiator.

Each stage keeps its cycle. The two whole products now share the second
skew cycle, with an 18×21 and a 21×20 multiplier in place of four half
products, which makes it the longest cycle of the skew stage.
