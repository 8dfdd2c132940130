Formal proofs
=============

We prove the block timing and the coefficient handoff of the M = 4 target
build (IN_W = 12, TAPS = 31, DERIV2 = 1) with SymbiYosys. Each proof runs on
a small wrapper in dv/formal that instantiates the RTL units unchanged and
adds the properties, a few reference registers and the induction
invariants. Yosys reads the RTL with ``SYNTHESIS`` defined, so the units'
own concurrent assertions stay out of the proof, and the wrappers reach
internal registers by hierarchical reference.

Every proof is unbounded. The engine is smtbmc with yices in k-induction,
and the invariants that the induction step needs are proved as assertions
in the same run.

Running
-------

The formal target of the Makefile runs dv/formal/run_formal.sh. The script
runs the four proofs and then the random simulation described below, and
writes everything to build/formal. A proof passes only when its status is
PASS. A failed base case, an undecided induction step, a timeout (30
minutes per proof) or a crash fails the run, and so does a missing tool.

Wrappers
--------

==================  ==============================================  ===============
Wrapper             Units                                           Induction depth
==================  ==============================================  ===============
mth_formal_timer    mth_ingress                                     3
mth_formal_handoff  mth_ingress, mth_guard_bank                     3
mth_formal_bank     mth_guard_bank                                  2
mth_formal_commit   mth_ingress, mth_correct with its coefficient,  20
                    level and skew submodules
==================  ==============================================  ===============

The handoff wrapper connects ingress and the bank as the top does
(``i_commit`` from ``o_commit_req``, ``i_load`` from the block's load flag,
``i_adapt`` from the previous block's mode).

Inputs are free except for two assumptions. Reset is low in the first
cycle, and ``i_cfg_next.l_log2`` lies in 10 to 16, which the register file
guarantees by clamping. Reset can return at any later cycle. The block
configuration is free in every field, reserved mode codes included, and it
is held for a whole block by the block timer itself. The trim latency is
therefore any value from 0 to 127, fixed per block.

Cuts
~~~~

No property reads a sample value, so the wrappers tie the input samples and
the differentiator inputs of mth_correct to zero. Yosys then removes the
level and skew multipliers, the delay lines of the samples and the output
register, because they no longer drive anything the proof observes. The c2
squarer (one 18 × 18 multiplier at M = 4) stays in the commit model, since
it feeds the pending set.

In the commit wrapper the state bank is replaced by free set values and a
set-valid pulse one cycle after ``o_commit_req``. The bank proof shows that
``o_set_valid`` of the bank is exactly that pulse. The set values are free
in every cycle, which covers every set the bank can produce.

Properties
----------

Block cycles are counted by each wrapper from ``o_blk_wrap`` alone. An
invariant ties this count to the timer's own counter. Block frame f is
group f mod 2 of block cycle floor(f/2), and the commit frame is
2·COMMIT_CYCLE + TRIM_LAT = 640 + TRIM_LAT.

Commit only on the commit frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The level stage sees the marker with the ingress output. The skew stage
sees it SIDE_WAIT = 15 cycles later.

* The active set of the level stage (offset, gain) changes only in the
  cycle after the marker was at the level stage. The same holds for the
  active set of the skew stage (Δt, c2, x'' enable) and its marker.
* The operands that each lane takes from its stage (offset and gain, Δt, c2
  and the x'' enable) change only when the commit frame or the first frame
  after it is in the lane, or when bypass changes at a block boundary. With
  a group 0 marker every lane may change in the marker cycle. With a group 1
  marker the upper lanes may change in the marker cycle and the lower lanes
  one cycle later.
* A lane operand never changes on a frame that its group accumulates.
* The marker is at the level stage exactly when block frame 2a (group 0) or
  2a + 1 (group 1) of the ingress output is the commit frame, and at the
  skew stage exactly when that holds for block cycle a − 15.
* Neither marker falls on an accumulated frame or on the last window cycle.
* No new set loads in the cycle the marker is at the level stage, and the
  pending set, c2 included, is complete when the marker is at the skew
  stage.

Handoff alignment
~~~~~~~~~~~~~~~~~

* Outside reset, ``o_trim_code`` changes only in block cycle COMMIT_CYCLE
  (320).
* ``o_side.commit_g0`` is high exactly when block frame 2a is the commit
  frame and ``o_side.commit_g1`` exactly when block frame 2a + 1 is, for
  every trim latency.

State bank
~~~~~~~~~~

Here the live set is the offset, gain, Δt, loop state and code of every
channel.

* Without ``i_commit`` the live set is unchanged in the next cycle.
* At a commit with ``i_load`` the live set becomes the factory set of that
  cycle, with the loop state Δt·64, whatever ``i_adapt`` and the solver do.
* At a commit with both ``i_load`` and ``i_adapt`` low the live set is
  unchanged bit for bit.
* ``o_set_valid`` is ``i_commit`` of the previous cycle.
* ``o_trim_code`` is ``o_code`` of the previous cycle, and zero in every
  reset cycle.

Block timer progress
~~~~~~~~~~~~~~~~~~~~

* A boundary comes at most G + 2^16 = 66 048 cycles after the previous one,
  or after reset.
* While the block mode is off, ``o_blk_wrap`` is high in every cycle.

Invariants
~~~~~~~~~~

The timer invariants are the same in every wrapper that holds ingress:

* the reference count equals the timer count (the gap count equals it plus
  one),
* the count never passes the last cycle of the block,
* outside off a boundary is flagged exactly in the last cycle, and in off
  the count is zero with the boundary flag high,
* LLOG of the current block lies in 10 to 16,
* ``o_commit_req`` is high exactly in block cycle COMMIT_CYCLE − 2.

The handoff proof adds that the trim code register equals the live code in
every block cycle except COMMIT_CYCLE − 1. The commit proof needs no
invariant on the sideband delay line or the squarer control, because an
induction depth of 20 covers the 15 cycles of the delay line and the set
loading.

Results
-------

The proofs were run with Yosys 0.69, SBY 0.68 and yices.

=============================  ==================  ===================  ==========
Property                       Wrapper             Result               Time
=============================  ==================  ===================  ==========
commit only on commit frame    mth_formal_commit   proved, unbounded    about 30 s
handoff alignment              mth_formal_handoff  proved, unbounded    about 1 s
state bank                     mth_formal_bank     proved, unbounded    about 1 s
block timer progress           mth_formal_timer    proved, unbounded    about 1 s
=============================  ==================  ===================  ==========

To check that the properties are not vacuous, we ran each proof once
against a changed copy of the RTL in build/formal. None of the changes
passed, and each was stopped by the property it targets:

=====================================================  ========================
Change                                                 Stopped by
=====================================================  ========================
lower lanes of the level stage switch on a group 1     level lane operands
marker
commit frame one cycle late                            group 1 marker frame
adaptation at a commit with ``i_adapt`` low            frozen bank
track block one cycle longer                           boundary gap
skew active set also loaded on accumulated frames      skew active set
=====================================================  ========================

These runs are not part of the formal target, and the changed copies were
not kept, so they cannot be repeated from the repository as it stands.

Random simulation
-----------------

Every wrapper also holds its properties as concurrent SVA (with ``|->``,
``|=>``, ``$past`` and ``$stable``) under ``VERILATOR``. The testbench
mth_formal_tb drives all four wrappers with random stimulus for 2 000 000
cycles (seed 1) in Verilator with assertions on, so the units' own
assertions run as well. It draws every mode, LLOG from 10 to 16, every
trim latency, input gaps, loads and rare resets, and it keeps the solver
steps out of the commit cycle and the reference channel's step at zero, as
the bank expects. The run fails if any of the following never occurs: a
marker at the level stage, a group 1 marker at the skew stage, a trim code
change, a gap of exactly G + 2^16, a cycle in off, a bank load, a frozen
commit and an adapting commit.

Verilator 5.052 gives every iteration of a generate loop the ``$past`` of
the first iteration, so the lane properties are written once over the
vector of all lanes.

Not proved
----------

* Builds other than M = 4. The wrappers take M as a parameter, but only the
  target build is run.
* The arithmetic of the bank: the loop state sum with saturation, the
  rounding to Δt and the use of a solver result only once. The proofs show
  only when the live set may change, not the adapted value.
* The c2 values and the rotation of the pending Δt set. The commit proof
  shows that the set is complete at the skew marker, not that its values
  are right.
* Any datapath value (level, x', x'', y), the estimator and the register
  file. They are covered by the simulation tests.
* The wiring of mth_top. The wrappers connect the units as the top does, but
  they do not instantiate it.
* The bank's environment rules, a solver result never in the commit cycle
  and a zero step for channel 1. The proofs leave both free.
* The guard, trim and power sequencing rules, which are not built yet.
