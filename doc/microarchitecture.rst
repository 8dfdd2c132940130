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
              │                                   │ tap ──► xcorr ──► solve
              ▼                                   ▼                      │
            regs ◄───────────── bank ◄────────────────────────────────────┘
                                 │ o_trim_code, coefficient sets ──► correct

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

DLAT = NB + DERIV_PIPE. ``i_set_valid`` pulses in block cycle
COMMIT_CYCLE − 1, and the pending set must be complete, c2 included, before
the commit frame reaches each stage. ``o_x2_busy`` is high while either the
pending or the active set has the x'' stage enabled.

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

The M correlators with their exclusion rule and counts, and the block
registers. ``o_blk_done`` pulses once the block registers hold a finished
block, within 40 cycles after the last window cycle passed the tap.

============  ===  ==============  ==========================================
Port          Dir  Type            Meaning
============  ===  ==============  ==========================================
i_y           in   LANES×OUT_W     tap samples
i_ovr         in   LANES           tap overrange
i_side        in   mth_side_t      tap sideband
o_blk_done    out  1               block registers updated
o_d           out  (M−1)×ACC_W     d_1 in entry 0
o_r           out  ACC_W           R'ss
o_cnt         out  M×CNT_W         counts of d_1 to d_{M−1}, then R'ss
============  ===  ==============  ==========================================

mth_solve
~~~~~~~~~

One time-shared datapath that steps through channels 2 to M. It starts on
``i_start`` and must finish before block cycle COMMIT_CYCLE − 2 in every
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

mth_guard_bank
~~~~~~~~~~~~~~

The coefficient state bank. It applies the priority order of the
specification at ``i_commit`` and drives the coefficient set and the trim
codes.

==============  ===  ==============  ==========================================
Port            Dir  Type            Meaning
==============  ===  ==============  ==========================================
i_commit        in   1               block cycle COMMIT_CYCLE − 2
i_load          in   1               this block serves a factory load
i_adapt         in   1               the previous block was an estimation block
i_step_valid    in   1               solver done pulse
i_step          in   M×DT_STATE_W    solver steps
i_fact_*        in   per channel     factory registers
o_set_valid     out  1               pulses in block cycle COMMIT_CYCLE − 1
o_offset        out  M×OFS_W         current set
o_gain          out  M×GAIN_W        current set
o_dt            out  M×DT_W          rounded from the loop state
o_dt_state      out  M×DT_STATE_W    loop state
o_code          out  M×TRIM_W        current codes
o_trim_code     out  M×TRIM_W        o_code one cycle later, zero in reset
==============  ===  ==============  ==========================================

A solver result is used by the next commit only if it arrived after the
previous commit.

mth_regs
~~~~~~~~

The APB4 slave and the register map of the interface specification. It
applies the shadow configuration and the mode request at ``i_blk_wrap``
and drives ``o_cfg_next``, the configuration that the next boundary makes
active. The result registers are written at ``i_result_req`` when
``i_prev_est`` is high, from xcorr's block registers.

mth_clk_gate
~~~~~~~~~~~~

A latch-based clock gate. Its enable is forced high while ``i_rst_n`` is low
or ``i_test_mode`` is high.
