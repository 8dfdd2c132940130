Formal proofs
=============

We prove the block timing, the trim handoff, the commit rules of the guard
with its runaway stop and its state bank, the duty cycle of the sequencer,
the order of track entries and commits, and the arrival of the
block-end results before the decision for the M = 4 target
build (IN_W = 12, TAPS = 31, DERIV2 = 1) with SymbiYosys. Each proof runs on
a small wrapper in dv/formal that instantiates the RTL units unchanged and
adds the properties, a few reference registers and the induction
invariants. Yosys reads the RTL with ``SYNTHESIS`` defined, so the units'
own concurrent assertions stay out of the proof, and the wrappers reach
internal registers by hierarchical reference.

Every proof is unbounded. The engine is smtbmc with yices in k-induction,
and the invariants that the induction step needs are proved as assertions
in the same run. The order proof is the exception. Its properties span the
300 cycles from a boundary to the decision, which is past any practical
induction depth, so it runs abc pdr, which finds its own inductive
invariant.

Running
-------

The formal target of the Makefile runs dv/formal/run_formal.sh. The script
starts the eight proofs at once, runs the random simulation described below
while they work, and then collects the proof results. It writes everything
to build/formal, or to the folder named by ``MTH_FORMAL_BUILD``.
``MTH_FORMAL_PROOFS`` selects a subset of the proofs,
and ``MTH_FORMAL_CYCLES`` and ``MTH_FORMAL_SEED`` set the length and seed of
the simulation.

A proof passes only when its status is PASS. A failed base case, an
undecided induction step (status UNKNOWN), a timeout (30 minutes per proof)
or a crash fails the run, and so does a missing tool.

Wrappers
--------

==================  ==============================================  ===============
Wrapper             Units                                           Induction depth
==================  ==============================================  ===============
mth_formal_timer    mth_ingress                                     3
mth_formal_handoff  mth_ingress, mth_guard with mth_guard_bank      4
                    and mth_guard_stop, mth_trim
mth_formal_bank     mth_guard_bank                                  2
mth_formal_guard    mth_guard with mth_guard_bank and               2
                    mth_guard_stop
mth_formal_commit   mth_ingress, mth_correct with its coefficient,  20
                    level and skew submodules
mth_formal_duty     mth_pwrseq                                      8
mth_formal_entry    mth_ingress, mth_pwrseq                         8
mth_formal_order    mth_ingress, mth_correct, mth_xcorr,            none (pdr)
                    mth_solve, mth_gainoff, mth_guard_det,
                    mth_pwrseq
==================  ==============================================  ===============

The handoff wrapper connects ingress, guard and trim as the top does
(``i_decide`` and ``i_commit`` from the timer's requests, the block's load
flag, the ended block's configuration, and the trim moves, proposals and
codes between guard and trim). The solver steps, the gain and offset steps,
the freeze reasons, the detector hits and the factory set are free in every
cycle, and so are their valid strobes. Guard and trim run on the ungated
clock.

The entry wrapper connects ingress and the sequencer as the top does, so
the block events and the next block's configuration come from the block
timer and the sequencer. The software configuration, the mode request, the
guard report and the loop steps are free in every cycle.

In the guard, bank and duty wrappers every input is free in every cycle,
the block events included. Their proofs therefore hold for any order of
decisions, moves and commits, and for any block timer.

The order wrapper connects ingress, the correction path's sideband delay
and the estimator units as the top does, with each unit's done strobe
starting the next (correlators to solver, statistics to detectors). The
estimator takes free samples and overrange flags in every cycle instead of
the tap's, so its data covers every value the tap can deliver. Every unit
runs on the ungated clock. The wrapper also holds mth_pwrseq, which makes
each block's configuration from a free software configuration and a free
mode request as in the top, so every mode, off included, and every duty
cycle can follow any other. Its only assumptions are the reset and LLOG
assumptions of the wrappers below. The proof shows that the sequencer's
estimator clock enable is high whenever the estimator has work, so the
ungated units compute what the gated ones do.

Inputs of the timer, handoff, commit and entry wrappers are free except for two
assumptions. Reset is low in the first cycle, and ``i_cfg_next.l_log2``
(``i_cfg_sw.l_log2`` in the entry wrapper)
lies in 10 to 16, which the register file guarantees by clamping. Reset can
return at any later cycle. The block configuration is free in every field,
reserved mode codes included, and it is held for a whole block by the block
timer itself. The trim latency is therefore any value from 0 to 127, fixed
per block, so the proofs also cover latencies below the floor of
2·(2 + max DLY) that mth_regs_config applies. The other wrappers assume
only that reset is low in the first cycle.

Cuts
~~~~

No property reads a sample value, so the wrappers tie the input samples and
the differentiator inputs of mth_correct to zero. Yosys then removes the
level and skew multipliers, the delay lines of the samples and the output
register, because they no longer drive anything the proof observes. The c2
squarer (one 18 × 18 multiplier at M = 4) stays in the commit model, since
it feeds the pending set.

In the commit wrapper the guard is replaced by free set values and a
set-valid pulse one cycle after ``o_commit_req``. The handoff proof shows
that ``o_set_valid`` of the guard is exactly that pulse, and that the set
changes at no other time. The set values are free in every cycle, which
covers every set the guard can produce.

Properties
----------

Block cycles are counted by each wrapper from ``o_blk_wrap`` alone. An
invariant ties this count to the timer's own counter. Block frame f is
group f mod 2 of block cycle floor(f/2), and the commit frame is
2·COMMIT_CYCLE + TRIM_LAT = 640 + TRIM_LAT.

Handoff alignment
~~~~~~~~~~~~~~~~~

A channel's Δt reaches the skew stage exactly on the frame that arrives
TRIM_LAT frames after its new code appears on ``o_trim_code``. We prove this
in two parts. The handoff wrapper proves the guard side for factory loads,
rollbacks and trim moves alike:

* ``o_set_valid`` is ``o_commit_req`` of the previous cycle, and the code
  and Δt of the current set change only in the cycle after
  ``o_commit_req``.
* ``o_trim_code`` is the current code of the previous cycle, so it shows the
  committed code from block cycle COMMIT_CYCLE (320), and outside reset it
  changes in no other block cycle.
* ``o_side.commit_g0`` is high exactly when block frame 2a is the commit
  frame and ``o_side.commit_g1`` exactly when block frame 2a + 1 is, for
  every trim latency.
* At a commit that applies a skew update (no load, no rollback), every
  channel's loop state becomes sat_24(state_p + 65536·s'), where state_p is
  the guard's proposed state and s' is the code change of that commit. The
  Δt change by 1024·s' is therefore written together with the code change.
* A commit that a factory load, a drift event or a runaway event replaces
  leaves every per-channel field of the trim unit at zero.

The commit proof below shows that the skew stage takes the set of that
set-valid pulse exactly on the commit frame. The aligned frame that leaves
ingress in block cycle 320 is block frame 640, so the code change and the Δt
change meet on the commit frame.

Exact rollback
~~~~~~~~~~~~~~

The guard wrapper keeps its own copy of the snapshot. It copies offset,
gain, loop state and code of every channel from the outputs in the cycle
after each commit with a factory load or a snapshot take of the guard.

* At a commit with ``o_report.rollback``, no runaway event and no factory
  load, the current set becomes exactly the copy held before that commit.
* At a commit with a runaway event and no factory load, the current set
  becomes the one given under Runaway stop below, and the copy takes it.

The bank wrapper proves the same rule for the bank alone, with the copy
taken at every commit with ``i_load`` or ``i_snap_take``.

Runaway stop
~~~~~~~~~~~~

The guard wrapper also copies the current set and the ended block's
TRIM_EN in the first proposal stage, where mth_guard_stop forms the set
that an event writes. In the block-end order the copy is the set before
the event's commit.

* At a commit with a runaway event and no factory load, channel 1 and the
  offset and gain of every channel keep their values. Channels 2 to M take
  zero correction relative to channel 1 of the copy, that is channel 1's
  code and loop state with TRIM_EN set, and with TRIM_EN clear their own
  code and sat_24(state_1 + 65536·(code_c − code_1))
  (``a_runaway_relative``).
* The stop counter and the exponent change only at a commit
  (``a_stop_at_commit``).
* An estimation commit with the stop counter not zero, with no event, no
  factory load and no acquire entry, lowers the counter by exactly one
  (``a_stop_counts_down``). The statistics that the release signature reads
  (R'ss and Q_1) are free inputs of the harness.
* After a commit with a factory load or an acquire entry, the counter and
  the exponent are zero (``a_stop_cleared``).

No adaptation while frozen
~~~~~~~~~~~~~~~~~~~~~~~~~~

At each ``i_decide`` the guard wrapper records whether any loop is left to
adapt. It forms the allowed loops from the ended block's estimation
attribute, mode and phase, and the frozen loops from the freeze reasons,
with the hold and stop reasons taken from ``o_status``.

* At a commit whose last decision left no loop to adapt (every allowed
  loop frozen, no estimation block, or hold), and without a factory load or
  a rollback, offset, gain, loop state and code of every channel are
  unchanged bit for bit.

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

State bank
~~~~~~~~~~

Here the current set is the offset, gain, Δt, loop state and code of every
channel.

* Without ``i_commit`` the current set is unchanged in the next cycle.
* At a commit with ``i_load`` the current set becomes the factory set of
  that cycle, with the loop state Δt·64, whatever the other controls are.
* At a commit with ``i_rollback`` and without ``i_load`` the offset, gain,
  loop state and code become the snapshot copy held before the commit.
* At any other commit each loop takes its updated value when its
  ``i_update`` bit is set and keeps its value otherwise. The skew bit moves
  loop state and code together.
* Δt is always floor((state + 32)/64), saturated to 18 bits.
* ``o_set_valid`` is ``i_commit`` of the previous cycle.
* ``o_trim_code`` is ``o_code`` of the previous cycle, and zero in every
  reset cycle.

Block-end results before the decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The order wrapper keeps one flag per result, set by the done strobe of the
correlators (``o_blk_done``), the solver, the statistics (``o_stat_done``),
the gain and offset proposals (``o_step_done``) and the detectors, and
cleared at every boundary outside off. A run of off blocks thus counts as
part of the block after it. Because LLOG is free in 10 to 16 at every
boundary, the properties hold for every L from 2^10 to 2^16 and for any
sequence of block lengths and modes.

* When ``o_decide_req`` is high after an estimation block, every flag is
  set, so all five results of the block that ended are in place in block
  cycle DECIDE_CYCLE.
* No done strobe comes in block cycle DECIDE_CYCLE or later, so no result
  changes between the decision and the commit.
* No done strobe comes twice in one block.
* The solver is idle when the correlators finish, and the detectors are
  idle when the statistics finish, so no start is lost.
* The detectors read R'ss and the correlator counts (walk tick 4·M and
  later) only after the correlators have finished in the same block.
* The estimator clock enable is high while the tap carries a cycle of an
  estimation block, and from the last window cycle at the tap until each of
  the five results has arrived, whatever mode follows. With the earlier
  enable, which followed the estimation attribute of the previous block,
  pdr finds a counterexample to this property in frame 5 652 (after
  1 722 s), and the random simulation below fails it in cycle 109 582,
  because off closed the clock with the last window cycles still short of
  the tap.

The guard's proposals and the trim decision follow the decision by design.
The handoff proof places them (block cycles 304 to 318 and 308 to 318).

Block timer progress
~~~~~~~~~~~~~~~~~~~~

* A boundary comes at most G + 2^16 = 66 048 cycles after the previous one,
  or after reset.
* While the block mode is off, ``o_blk_wrap`` is high in every cycle.

Duty-cycle progress
~~~~~~~~~~~~~~~~~~~

The duty wrapper counts the consecutive track blocks that do not estimate,
taken from ``o_cfg_next`` at each boundary, and keeps the largest DUTY
among them.

* Such a block is at most block 2^n − 1 of its run, with n that largest
  DUTY, so an estimation block follows within 2^n track blocks.

Track order
~~~~~~~~~~~

The entry wrapper sets a flag at the first commit after reset whose block
(``o_blk_cfg``) has a track entry or a factory load, which is the order the
guard sees.

* While the flag is clear, the ended block (``o_prev_cfg``) is not in track.

The snapshot miter of mutant m44 assumes exactly this (Mutation testing,
Snapshot miter).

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

The handoff proof adds:

* ``o_decide_req`` is high exactly in block cycle DECIDE_CYCLE,
* the trim code register equals the current code in every block cycle
  except COMMIT_CYCLE − 1,
* the guard's proposal stages are busy exactly in block cycles 301 to 303,
  its proposals are valid in 304 to 318, and its moves are ready in 309 to
  318,
* the trim unit's stages are busy exactly in block cycles 305, 306, 307 and
  308, its held proposal flag in 305 to 319, and its decision is ready in
  308 to 318,
* in block cycles 309 to 318 the guard's pending state and code already
  meet, that is the pending state is sat_24(state_p + 65536·s') with s' the
  pending code change.
* in block cycles 305 to 318 the trim unit's replacement flag equals the
  block's load flag or the guard's rollback flag (drift or runaway), and
  with it set the acquire clear and the forget flags are high and the
  counting and idle flags low,
* in block cycles 307 to 318, with the replacement flag set, the trim unit's
  pending track fields are zero.

The entry proof repeats the timer invariants except the gap count, and
adds:

* ``o_commit_req`` is high exactly in block cycle COMMIT_CYCLE − 2 outside
  off,
* a track block that is not a track entry follows a track block,
* once the count of a track entry block is past COMMIT_CYCLE − 2, the flag
  is set.

The order proof repeats the timer invariants and the decide-cycle invariant
of the handoff proof, and pdr finds the rest.

The guard and bank proofs add that the wrapper's snapshot copy equals the
bank's snapshot registers. The guard proof also shows that a decision with
no loop left to adapt leaves every run flag of the guard low, that a
runaway flag is always a rollback flag, that the copy of the first
proposal stage has been taken whenever a later stage or the runaway flag
is busy (``a_base_taken``), that the set held for an event equals the
relative set formed from that copy (``a_event_set_matches``), and that a
DTSAT bit comes only from a commit that writes the skew loop's own update
and marks a channel whose state is then at a limit (``a_dtsat_update_only``,
``a_dtsat_at_limit``). The wrapper
drops the copy in the first cycle, so that the induction cannot start from
a copy the design never took. The duty
proof shows that the low DUTY bits of the sequencer's track index are at
least the length of the current run. The commit proof needs no invariant on
the sideband delay line or the squarer control, because an induction depth
of 20 covers the 15 cycles of the delay line and the set loading.

Results
-------

The proofs were run with Yosys 0.69, SBY 0.68 and Yices 2.7.0. ``make
formal`` passed on the release RTL (rtl/ tree bf0295e) in the ``bash
.ci/run`` of commit c25e2fa, where it started first and ran beside the
other stages on 8 cores. Every proof ended with status PASS, the random
simulation passed, and the target took 273 s of wall-clock time. That run
kept no time per proof. The times below are the SBY elapsed times of the
``bash .ci/run`` of commit 5f8f8f7 on tree 3d7b1a0, whose guard proof did
not yet have the two DTSAT properties.

=============================  ==================  ===================  ==========
Property                       Wrapper             Result               Time
=============================  ==================  ===================  ==========
handoff alignment              mth_formal_handoff  proved, unbounded    7 s
exact rollback                 mth_formal_guard    proved, unbounded    44 s
runaway stop                   mth_formal_guard    proved, unbounded    44 s
no adaptation while frozen     mth_formal_guard    proved, unbounded    44 s
commit only on commit frame    mth_formal_commit   proved, unbounded    40 s
duty-cycle progress            mth_formal_duty     proved, unbounded    2 s
state bank                     mth_formal_bank     proved, unbounded    17 s
block timer progress           mth_formal_timer    proved, unbounded    0 s
block-end results by decision  mth_formal_order    proved, unbounded    684 s
track order                    mth_formal_entry    proved, unbounded    2 s
=============================  ==================  ===================  ==========

The three guard rows are one SBY run. The order proof is the only one
proved by abc pdr, and every other proof passed by k-induction.

The order proof is the longest and sets the time of the target. The script
allows 30 minutes (1800 s) per proof. On earlier RTL the order proof took
up to 1 264 s, so the margin depends on the load of the machine.

To check that the new properties are not vacuous, we ran the proofs once
against changed copies of the RTL in the build folder. None of the changes
passed. Each ended with an induction step that failed on the property or
invariant listed, so the status was UNKNOWN:

=====================================================  ========================
Change                                                 Stopped by
=====================================================  ========================
pending state does not take the trim move              pending move invariant
pending code moves the wrong way                       pending move invariant
trim code register loaded in the commit cycle          trim code cycle, trim
                                                       code follows code
rollback keeps the current code                        guard exact rollback
rollback keeps the current loop state                  bank exact rollback,
                                                       Δt rounding
frames reason does not freeze the skew loop            idle decision invariant
track entry only on a request from off (mth_pwrseq)    track follows track
=====================================================  ========================

These runs are not part of the formal target, and the changed copies are
not in the repository, so they cannot be repeated from it as it stands.

Random simulation
-----------------

Every wrapper but the entry wrapper also holds its properties as concurrent SVA (with ``|->``,
``|=>``, ``$past`` and ``$stable``) under ``VERILATOR``, and the clocked
assertions and invariants run there as well. The testbench mth_formal_tb
drives seven wrappers with random stimulus in Verilator with assertions
on, so the units' own assertions run too. Each wrapper gets the event order
its units expect:

* The timer, handoff and commit wrappers share a random block configuration
  with every mode, LLOG from 10 to 16 and every trim latency, input gaps and
  rare resets. The handoff results arrive once per block in block cycle
  100, and a track entry never follows a track block.
* The guard wrapper runs a 40-cycle round of results, decision, trim move
  and commit, with moves inside the code range.
* The bank wrapper gets free controls, with a rollback never together with
  a load or a snapshot take.
* The order wrapper gets the timer's configuration as its software
  configuration, with the mode set to off in half the cycles of an
  estimation block, a mode request in half the cycles, and random samples
  and overrange flags from its own random stream.
* The duty wrapper gets random boundaries and mode requests, with its block
  configuration taken from the sequencer at each boundary. Its decide and
  commit inputs stay low, because the sequencer's enable assertions expect
  the block timer's spacing of those events.

Reference channel steps and moves are zero throughout. The run fails if any
of the following never occurs: a marker at the level stage, a group 1 marker
at the skew stage, a trim code change, a committed trim move that changes a
code, a gap of exactly G + 2^16, a cycle in off, a bank load, rollback and
update, a guard rollback, a guard commit with no loop left to adapt, an
adapting guard commit, a non-estimating track block, a decision after
an estimation block in the order wrapper and an estimation block followed by
off in the order wrapper.

The entry wrapper has no concurrent forms and is not in the testbench. When
we added it, the commits after a track block stayed too rare to count and
the stimulus of the other wrappers changed, so that the timer's longest gap
no longer occurred, and we left it out.

The run of 2 000 000 cycles with seed 1 in the ``bash .ci/run`` of commit
5f8f8f7 on tree 3d7b1a0 passed with no assertion failure, in 37 s of
Verilator wall time. It saw 358 level markers, 177 group 1 skew markers, 52
trim code changes, 21 committed trim moves, 37 cycles in off, 45 102 bank
loads, 63 927 bank rollbacks and 132 279 bank updates, 3 995 guard
rollbacks, 26 336 commits with no loop left to adapt, 16 552 adapting
commits, 142 decisions after an estimation block and 45 estimation blocks
followed by off in the order wrapper.

Note that Verilator reseeds its one generator on every ``$random`` call
with a seed variable, so the order wrapper's samples do not come from a
stream of their own, and the mode choices of the order wrapper use an
arithmetic generator to leave the other wrappers' stimulus unchanged.

Verilator 5.052 gives every iteration of a generate loop the ``$past`` of
the first iteration, so the lane properties are written once over the
vector of all lanes.

Not proved
----------

* Builds other than M = 4. The wrappers take M as a parameter, but only the
  target build is run.
* Handoff alignment in one model. It is composed from the handoff and
  commit proofs, which meet at the set-valid pulse, and no wrapper holds
  guard and skew stage together.
* The clock gates. The order proof shows that the estimator clock enable is
  high while the estimator has work, but no wrapper holds a gate cell. Guard and trim run on the
  ungated clock in the proofs, so the proofs rely on the sequencer opening
  the guard clock from DECIDE_CYCLE to past the commit, which is checked
  only by the sequencer's own assertions in simulation.
* When the snapshot is taken. The rollback proof takes the moment of the
  copy from the guard's snapshot take, so it shows an exact restore but not
  the window, clamp and track entry rules that decide the moment.
* The arithmetic of the proposals: the step limit, the saturating sums of
  loop state, offset and gain, the drift check and its limit, and the trim
  decisions (jumps, counts, hold-off, reverse moves and end stops). The
  handoff proof shows only how a move, once made, lands in state and code.
* When a runaway event occurs and how long a stop lasts: the check of w_c
  against RUN_LIM, the saturation test, the back-off length, the exponent
  and its cap, the clean count, and the wait for a change of the input (the
  wait flag, the signature, its reference and the change count). The guard
  proof shows what an event writes and how the counter steps and clears, and
  the unit guard testbench checks the rest against its reference.
* The sequencer's stop rules (every frozen commit, a stopped one included,
  advancing the phase counter, and track entry with the skew loop stopped).
  The duty and entry proofs hold for any value of the stop input, which the
  order wrapper ties low, but no property names these rules.
* The c2 values and the rotation of the pending Δt set. The commit proof
  shows that the set is complete at the skew marker, not that its values
  are right.
* Any datapath value (level, x', x'', y), the estimator and the register
  file. Only the simulation tests check them, through the lockstep
  comparison with the model.
* The wiring of mth_top. The wrappers connect the units as the top does, but
  they do not instantiate it.
* The results of a window that off cuts. The order proof shows that they
  arrive under an open clock, not their values. They are computed with the
  configuration of the off block, which is the previous one unless software
  committed a new one with the change to off, and they are never used.
