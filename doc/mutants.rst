Mutation testing
================

We measure the testbenches by planting deliberate bugs in the RTL and
checking that a test fails. Each bug (a mutant) changes one line and is
applied to a copy of the repository under ``build/mutants/<id>/``. The RTL in
``rtl/`` is never changed, and no mutant reaches the product.

The mutants are listed in ``dv/mutants/mutants.tsv``. The rows come from
the seeded draw below, so the set does not depend on which mutants a test
kills. Rows m73 to m78 were run before they were committed, and the draw
command under Drawing reproduces them exactly.

Table
-----

=========  ====================================================================
Column     Contents
=========  ====================================================================
id         ``m`` and a two-digit number, never reused
unit       the unit that owns the file
file       the RTL file, relative to the repository
line       the line of the old text in the present RTL
old        the line as it stands in the RTL, without indentation
new        the line with the fault
operator   the fault operator
class      ``control`` or ``data``
test       the test that is meant to catch the fault
=========  ====================================================================

The test column names a runner and a test. ``unit:<configuration>`` runs one
configuration of the unit testbenches, ``tests:<name>`` one test of the
block-level suite, ``proof:<sby file>`` an mcy run whose equivalence test
proves that SymbiYosys miter between the mutated module and the unchanged
one, renamed with the suffix ``_gold``, and
``eqy:<eqy file>`` an eqy equivalence run between the unchanged unit and the
mutated one.
``waived`` marks an equivalent mutant that could not be proved, and its
reason is given under Waivers. At most two rows are waived.

Drawing
-------

``python3 scripts/mutants.py draw`` adds 30 rows, 15 in control logic and 15
in data logic, spread as evenly as the candidates allow over the units
present. The candidates are the logic lines of the unit files. Packages,
generated tables and the top level are left out, and so are declarations,
loop headers, generate conditions, reset conditions, function bodies (mostly
constant tables built at elaboration), the cell-level branch of the clock
gate and the assertion blocks.

A line is control logic when one of its names contains a word for state, a
counter, an enable or a flag (for example ``state``, ``count``, ``en``,
``valid``, ``done``, ``req``, ``pending``, ``commit`` or ``mode``). Every
other line is data logic.

The lines of each class are put in order by ``shuf``, seeded with 20260412
through an AES keystream from ``openssl``, and taken in that order. The fault
is one of a fixed list of operators:

* ``invert_cond`` negates the condition of an ``if`` or a ``?:``
* ``swap_eq`` swaps ``==`` and ``!=``
* ``off_by_one`` adds one to a constant
* ``swap_add_sub`` swaps ``+`` and ``-``
* ``drop_term`` removes the last operand of a logical or bitwise expression
* ``bit_index`` moves a constant bit index by one
* ``swap_and_or`` swaps ``&&`` and ``||``, or ``&`` and ``|``
* ``stuck_enable`` drives a control signal to a constant

Of the operators that change a line, the one at position (line number mod
count) in this list is used, so a draw is repeatable.

A row leaves the table only when the mutant does not build or its line is
gone from the RTL. A later draw only adds rows.

The first draw took its 30 rows from all eight units: mth_clk_gate,
mth_correct, mth_deriv, mth_guard_bank, mth_ingress, mth_regs, mth_solve and
mth_xcorr. Rows m15 and m19 left when their lines in mth_solve were
rewritten, and a second draw (``--per-class 1``) added m31 and m32.

A third draw (``--seed 20261220 --per-class 12 --units mth_trim,mth_guard,
mth_guard_det,mth_gainoff,mth_pwrseq,mth_guard_bank``) added m33 to m56,
two control and two data rows for each of the new units and for the
reworked state bank. ``--units`` restricts the pool of a draw to the named
units. Rows m07 and m14 left the table because the rework of mth_guard_bank
removed their lines, and m09 because the estimation attribute in
mth_ingress now comes from the block configuration instead of the mode.

The level term of the skew stage was rewritten when the level moved into
the sum stage, and m29 now carries the new line with the same fault (the
rounding half plus one), since the line has the same role. The sum is now
formed at full width, so the fault adds 2^−19 of an output LSB instead of
2^−11 and changes about one sample in 2^19. hold_factory_default no longer
catches it, and its test is the skew unit testbench (unit:skew_m4), which
drives the rounding boundaries directly.

A fourth draw (``--seed 20270514 --per-class 3 --units mth_guard_det,
mth_correct,mth_gainoff``) added m57 to m62 from the units changed by the
exact quiet check, the 26-bit offset step and the narrower correction
stages:

=====  ==============  ==========================  =============================
Row    Unit            File                        Test
=====  ==============  ==========================  =============================
m57    mth_guard_det   mth_guard_det_quiet.sv      unit:guard_det_m4
m58    mth_correct     mth_correct.sv              tests:est_overrange_gaps
m59    mth_gainoff     mth_gainoff.sv              tests:plan_offset_convergence
m60    mth_guard_det   mth_guard_det_mac.sv        unit:guard_det_m4
m61    mth_gainoff     mth_gainoff.sv              unit:guard_det_m4
m62    mth_correct     mth_correct_skew_lane.sv    unit:skew_m4
=====  ==============  ==========================  =============================

When the skew stage was split into lanes, m29 and m62 moved to
mth_correct_skew_lane.sv with new line numbers and the same faults. The
line of m29 lost only the lane index ``[s]`` of the level pipe, because a
lane holds a single sample.

A fifth draw (``--seed 20270515 --per-class 2 --units mth_trim,mth_pwrseq``)
added m63 to m66 from the revised trim handoff and the settle windows:

=====  ==============  ==========================  ==============================
Row    Unit            File                        Test
=====  ==============  ==========================  ==============================
m63    mth_trim        mth_trim.sv                 eqy: mth_eqy_trim_last.eqy
m64    mth_pwrseq      mth_pwrseq.sv               tests:seq_settle_restart_m4
m65    mth_trim        mth_trim.sv                 tests:trim_track_latch_k249_m4
m66    mth_pwrseq      mth_pwrseq.sv               tests:plan_settle_peak_m4
=====  ==============  ==========================  ==============================

m63 holds the direction of a channel's last track move at one when acquire
clears it. The direction is read only while the channel has a last move, so
no port can show the fault, and the row runs the trim equivalence check. m66 drops the
peak mark of the gain window. The first test given to it
(plan_settle_moving_m4), and plan_settle_peak_m4 with gain thresholds of 16
and 8, did not catch it, because in those runs no window that the mark
failed would otherwise have settled. plan_settle_peak_m4 now sets the gain
threshold to 1, so nearly every gain step passes the peak bound.

m36 left the table at the same time. The valid chain it mutated
(``hq_valid_r``) was removed when the quiet check moved into
mth_guard_det_quiet, whose stages carry their own valid bits. The line of
m34 (``if (i_commit) begin`` in mth_guard_bank) now occurs twice, so it is
no longer found by its text alone. Its recorded line was moved to the
occurrence in the saturation flags, which is the one it was drawn from, and
the other rows of the changed units got their present line numbers.

A sixth draw took its rows from the lines that the runaway stop change
added or changed (``--seed 19 --per-class 3 --since 1be8e59``, where
``--since`` keeps only the rtl/ lines that ``git diff`` shows as added since
that revision). It added m67 to m72:

=====  ==============  ==========================  ==============================
Row    Unit            File                        Test
=====  ==============  ==========================  ==============================
m67    mth_guard       mth_guard_stop.sv           unit:guard_m4
m68    mth_pwrseq      mth_pwrseq.sv               tests:seq_clip_acquire_m4
m69    mth_regs        mth_regs_status.sv          tests:regs_stop_irq_m4
m70    mth_guard       mth_guard.sv                unit:guard_m4
m71    mth_regs        mth_regs_status.sv          tests:regs_stop_commit_m4
m72    mth_guard       mth_guard_stop.sv           unit:guard_m4
=====  ==============  ==========================  ==============================

The same change moved the lines of fifteen older rows, which got their
present line numbers. mth_guard_stop belongs to the mth_guard unit.

When the configuration registers of mth_regs moved into mth_regs_config, the
lines of m02, m23, m25 and m32 stayed in mth_regs.sv with the same text, and
those rows got their new line numbers. The unit column stays mth_regs, which
owns every mth_regs_* file.

A seventh draw took its rows from the lines of the stop release, which
added the wait flag and the reference signature to mth_guard_stop
(``--seed 21 --per-class 3 --since 05d73d5``). It added m73 to m78:

=====  ==============  ==========================  ==============================
Row    Unit            File                        Test
=====  ==============  ==========================  ==============================
m73    mth_guard       mth_guard_stop.sv           tests:regs_stop_wait_m4
m74    mth_guard       mth_guard_stop.sv           unit:guard_m4
m75    mth_guard       mth_guard_stop.sv           unit:guard_m4
m76    mth_guard       mth_guard_stop.sv           unit:guard_m4
m77    mth_guard       mth_guard_stop.sv           unit:guard_m4
m78    mth_guard       mth_guard_stop.sv           proof: mth_proof_guard_stop.sby
=====  ==============  ==========================  ==============================

m78 survived the guard unit testbench and is proved equivalent (Stop
miter, below). The changes since the sixth draw moved the lines of eleven
older rows (m05, m40, m42, m43, m47, m48, m67 and m69 to m72), which got
their present line numbers. Every row's line now holds its old text.

Running
-------

``make mutants`` runs every row, and ``make mutants MUTANT_UNITS=ci`` runs the
rows of the units listed in ``dv/mutants/ci_units.txt``. A unit is listed
once its own tests pass and each of its rows is killed, proved or waived.
One row runs per core (``-j`` changes this).

Every test named by the selected rows also runs on an unchanged copy, because
a kill only means something when the same test passes without the fault.
For each row the script copies the repository, finds the old text at its
line (or at its only occurrence in the file), replaces it and lints the copy
with Verilator. It then runs the row's test in the copy, which keeps its own
builds under ``build/mutants/<id>/build``. The known-failure list is emptied
in every copy, so a failing test always counts as failing. The outcome of
each row is written to ``build/mutants/results.tsv``. ``--build`` puts the
copies, the compiler cache and the results in another folder.

The baseline runs beside the rows instead of before them. A row whose test
does not pass on the unchanged copy is reported as ``bad-test`` once both
are done, whatever the mutant did. Proof rows start first, then the rows
that build the whole block, then the unit rows. A ``tests:`` row builds only
the variant of its own test, with two compile jobs and the generated model
at ``-O0`` (``run_tests.py --fast-build``). The runner runs a case named on
its command line whatever its suite, so the case of a row can be in the ci
or the full suite. When ccache is installed, every compile of
the copies goes through it with its cache in ``build/mutants/ccache``. The
paths under ``build/mutants`` are hashed relative to the build folder, so the
copies share the objects of the harness, the model and the Verilator runtime.

==========  ===================================================================
Outcome     Meaning
==========  ===================================================================
killed      the test failed, including by its cycle watchdog or an assertion
survived    the test passed
proved      the proof found the mutated module equal to the unchanged one
differs     the proof found a difference
waived      the row is waived, see Waivers
no-build    the copy did not lint or the test did not build
timeout     the test ran past 30 minutes of wall-clock time
gone        the old text is no longer in the file
no-test     the row has no runner
bad-test    the test does not pass on the unchanged RTL
==========  ===================================================================

Only ``killed``, ``proved`` and ``waived`` pass. The target fails unless every
row that it runs passes, and it fails when the selection is empty.

The ``differs`` outcome also covers a proof that does not elaborate, and
``no-build`` also covers a compiler that was stopped from outside. Neither
passes. A row is only dropped for a build failure after its log shows an
error in the mutated RTL, and the row is rerun otherwise.

Deliberate test bugs
--------------------

These are deliberate test bugs. They are applied to copies only and never
reach the RTL. The line numbers in the table are brought up to date when the
RTL of a unit changes, and the old text is found again when a line has moved
since.

Every row of ``dv/mutants/mutants.tsv`` is such a bug, with its old and new
text and its test.

Waivers and proofs
------------------

No row is waived. Two rows were waived before. m28 is now killed by the
assertion a_rounded (below), and m46 left the table when the half-sum
accumulators of mth_gainoff it mutated were removed.

Five rows are proved equivalent. These are deliberate test bugs like the
others, and the proofs show that no test can catch them. m37, m39 and m63 are
proved with eqy, and m44 and m78 with mcy.

Equivalence runs
~~~~~~~~~~~~~~~~

For an ``eqy:`` row the script writes the unchanged unit to
``build/gold/<file>`` in the copy, and eqy reads it and the mutated unit in
two Yosys sessions at M = 4, flattened. Registers whose names match in both
copies are cut points, and eqy proves every partition between cut points
equal. A register that is left unmatched stays inside each partition that
reads it, with the logic that loads it. Registers without reset start as x
in the unchanged copy and at any value in the mutated copy, and every
defined output of the unchanged copy must be met by the mutated one. Reset
is a free input in every cycle, so no reset assumption is made and every
power-up state of the mutant is covered.

Each partition is tried by k-induction (Yosys ``sat``, depth 5) and then by
abc pdr with a limit of 150 s. The script counts the row as proved only when
eqy ends with PASS, so an undecided partition or a timeout is a failure.

====  =======================  ==============================================
Row   eqy file                 Registers kept inside the partitions
====  =======================  ==============================================
m37   mth_eqy_guard_det.eqy    ``sel_cnt_r``, ``sel_valid_r``, ``sel_pass_r``
m39   mth_eqy_trim_jump.eqy    ``jump_en_r`` and the valid chain
                               ``prop_valid_q_r``, ``round_valid_r``,
                               ``threshold_valid_r``
m63   mth_eqy_trim_last.eqy    ``last_valid_r``, ``last_down_r`` and their
                               pending registers
====  =======================  ==============================================

* m37 loads the count operand outside the count pass as well. The operand
  is read only in the cycle after a walk step of that pass, which loads it
  in both copies.
* m39 changes the reset value of the acquire-jump enable. The enable is
  loaded at the start of every decision, two cycles before the decide stage
  reads it, and the valid chain is reset.
* m63 sets the direction of a forgotten track move. The direction is read
  only while the channel has a last move.

To show that the runs are not vacuous, we ran each eqy file once on a copy
with a real fault in place of the mutant. Every run ended with FAIL and
named partitions that differ:

=======================  ==========================================  ===========================
eqy file                 Fault                                       Partitions that differ
=======================  ==========================================  ===========================
mth_eqy_guard_det.eqy    count operand loaded in pass 3              2 of 207 (``cnt_min_r``,
                                                                     ``cnt_max_r``)
mth_eqy_trim_jump.eqy    trim enable dropped from the jump enable    7 of 105 (``step_r``,
                                                                     ``bisect_pending_r``,
                                                                     ``width_pending_r``)
mth_eqy_trim_last.eqy    direction of a track move inverted          11 of 105 (``step_r``,
                                                                     ``reverse_r``,
                                                                     ``count_pending_r`` and the
                                                                     pending since and reversed
                                                                     registers)
=======================  ==========================================  ===========================

Snapshot miter
~~~~~~~~~~~~~~

m44 (reset value of the snapshot state of mth_guard_bank) is proved with
mcy. The runner copies ``dv/mutants/proofs/mth_proof_guard_bank.mcy`` to
``build/mcy/config.mcy`` in the mutated copy and runs ``mcy init`` and
``mcy run``. The design of the project is the miter
``mth_proof_guard_bank``, read from the files of ``rtl/mth.f``, the unchanged
bank in ``build/gold`` and the miter source, so it follows the guard and its
submodules as they change. The fault of the row is already in ``rtl/``, and
the mutation list of the project holds only the ``none`` mutation.

The equivalence test of the project (``mth_mcy_equiv.sh``) writes the
mutated design with mcy's ``create_mutated.sh`` and proves
``mth_proof_guard_bank.sby`` on it by k-induction (smtbmc with yices, depth
3) with a limit of 900 s. A pass is tagged EQ, a failure NEQ, and a timeout
or an undecided proof UNDECIDED. The row is proved only when its mutation is
tagged EQ. The whole mcy run is stopped after 30 minutes, and the row is
then a timeout.

The miter runs one mth_guard with free inputs and the mutated bank, with the
unchanged bank beside it in lockstep, and compares every bank output from the
second cycle on. Reset is low in the first cycle, so every register of both
banks is reset. The registers of the guard that have no reset start at any
value, and since the two banks share the guard, both designs start from the
same state.

The miter sets a flag at the first commit with a track entry or a factory
load, and it assumes a_track_after_entry, which says that no block in track
ends while the flag is clear. The flag and the property are those of
mth_formal_entry, which proves the property for the sequencer and the block
timer as mth_top connects them (Formal proofs, Track order).

Four invariants make the comparison inductive, and they are proved with it:

* the guard's track decision (``track_r``) is set only after the flag,
* a drift rollback (``rollback_r`` without ``runaway_r``) is pending only
  after the flag,
* once the flag is set, the snapshot states of the two banks are equal,
* every other register of the two banks is equal.

abc pdr also proved the comparison without these invariants, in 110 s of
processor time before the runaway stop was added to the guard and in 655 s
after it. A repeat of the later run had not finished after 15 minutes, so
the row uses induction.

The row runs alone with::

  python3 scripts/mutants.py run --only m44 -j 2

Run that way, it was proved in 56 s of wall-clock time, 39 s of them in the
proof. The same flow was run three times with a change, and none of these
passed:

=====================================  ====================================
Change                                 Result
=====================================  ====================================
m51's fault in place of m44's          differs (induction fails)
m44 without a_track_after_entry        differs (induction fails)
m44 with a proof limit of 10 s         timeout
=====================================  ====================================

Since a depth of 3 leaves the base case short of both differences, we also
ran a bounded check of 14 steps on each. With m51's fault, a_same_outputs
fails at step 3. Without a_track_after_entry, and with the four invariants
taken out, a_same_outputs fails at step 8.

Stop miter
~~~~~~~~~~

m78 drops ``o_stop`` from ``stopped`` in mth_guard_stop, so every
estimation commit is handled as a commit of a stopped loop. The row is
proved with mcy in the same way as m44, with
``dv/mutants/proofs/mth_proof_guard_stop.mcy``, its SymbiYosys file and the
miter ``mth_proof_guard_stop``.

The fault acts only at an estimation commit while the stop is idle, that
is with the counter at zero and the wait flag clear. There the mutant may
take a reference signature, let it follow or count a change, and the
unchanged stop does none of these. The counter, the exponent, the clean
count and the wait flag take the same values in both, because the wait
flag is already clear. The stop starts again only at an event, and the
event clears the reference, its valid bit and the change count in both.
The one remaining path is the change flag (``changed_r``), which the
signature stages form from the reference after each decision. The block
timer puts the decision in block cycle DECIDE_CYCLE (300) and the commit in
block cycle COMMIT_CYCLE − 2 (318) of every block, so the flag read at a
commit was always formed after the previous commit.

The row therefore needs the block timer. With ``i_decide`` and
``i_commit`` free in every cycle, a commit can read a flag formed from the
reference that only the mutant took before the event, and the wait then
ends at a different commit. A bounded check of that miter (abc bmc3) finds
the wait flags apart at step 14, with a decision in every cycle and
commits in a row.

The miter runs the mutated stop and the unchanged one, renamed
``mth_guard_stop_gold``, on the same inputs at M = 4. Decision and commit
come from mth_ingress as mth_top connects them, and every other input is
free in every cycle, the block configuration included (LLOG is not
limited). Reset
is low in the first cycle and free after it. Both copies power up in the
same state, which can be any state, so the registers without reset (the
check operands and the signature stages) start at any value. The miter
compares every output of the two stops in every cycle.

In mth_top the guard runs on the gated control clock. mth_pwrseq opens it
while the estimator clock is on and from each decision until two cycles
after the commit (``decided_r``). The cycles it drops fall between a commit
and the next decision, where no signature stage is busy and no commit or
proposal strobe (``i_base``, ``i_diff``) comes, so the stop would only hold
its state in them. The miter therefore runs on the ungated clock, as the
handoff proof does.

These invariants make the comparison inductive, and they are proved with
it (k-induction, smtbmc with yices, depth 3, limit 900 s):

* the timer invariants of the handoff proof (Formal proofs, Invariants),
  counted from the boundary output, with the signature stages busy exactly
  in block cycles 301 to 307,
* every register of the two stops is equal except the reference, its valid
  bit, the change count, the signature difference (``delta_r``) and the
  change flag,
* while ``o_stop`` is high the reference, its valid bit and the change
  count are equal,
* while ``o_stop`` is high the difference is equal in block cycles 307 to
  318, and the change flag in 308 to 318.

The row was proved in 13 s of wall-clock time in a run of rows m73 to
m78. The same flow was run twice with a change, and neither passed:

=========================================  ===============================
Change                                     Result
=========================================  ===============================
m75's fault in place of m78's              differs (induction fails)
m78 with free decision and commit          differs (induction fails)
=========================================  ===============================

The second run left out the invariants that place the signature stages,
the difference and the change flag by block cycle, since they refer to the
timer.

A depth of 3 ends long before the first commit in block cycle 318, and
m75's fault needs a second commit, which comes at least 512 cycles after
the first. No bounded check with the timer reaches it in practice. abc
bmc3 on m75's fault got to step 76 in 27 minutes and was stopped.

An eqy run of the same pair came first. It kept the stop's control
registers, the signature difference and stages and the whole timer inside
the partitions, and abc pdr ran past its 600 s limit on the ``o_stop`` and
``o_stop_count`` partitions, so that run was dropped for the miter.

Rows killed by an assertion
~~~~~~~~~~~~~~~~~~~~~~~~~~~

m28 changes the rounding add of the x'' stage input (IN_SHIFT = 3) into a
subtraction. floor((x − 4)/8) is exactly floor((x + 4)/8) − 1, so every
history sample drops by 1, the pair differences cancel the offset and o_xd
does not change. The assertion a_rounded in mth_deriv checks every sample
that enters the history against floor(x/8) plus bit 2 of x, so the mutant
fails unit:deriv_l8_w21_s3_t31 at its first clock.

m04 (the clock gate output tied to the clock) does not change the outputs,
because the gate only stops the x'' stage while its enable is off and the
enable rises a full settle interval before the x'' term is used. It is killed
by the top-level assertion a_x2_gated, which requires the x'' stage output to
hold while its gate is closed. reset_x2_gated_m4 runs with the x'' stage
disabled, so the assertion fires in that test.

m59 sets the offset step of the reference channel (index 0), which must be
zero, to one LSB. It is killed at the first clock of
plan_offset_convergence by the assertion a_step0_zero of mth_gainoff,
which requires a zero step for that channel. The bias that the fault adds
to the steps of the other channels is not checked on its own.

Status
------

The table has 71 rows (m01 to m78 without m07, m09, m14, m15, m19, m36 and
m46), and every unit is listed in ``dv/mutants/ci_units.txt``.

``make mutants MUTANT_UNITS=ci`` ran every row on the release RTL (rtl/
tree bf0295e) in the ``bash .ci/run`` of commit c25e2fa, in a fresh clone
on 8 cores with ccache. 66 rows were killed and 5 proved (m37, m39 and m63
with eqy, m44 and m78 with mcy), and none survived or was waived. The
target took 358 s of wall-clock time. The times of the proved rows below
are of the ``bash .ci/run`` of commit 5f8f8f7 on tree 3d7b1a0:

=====  ==========  ========
Row    Result      Time
=====  ==========  ========
m37    proved      37.7 s
m39    proved      28.0 s
m44    proved      35.3 s
m63    proved      21.5 s
m78    proved      16.7 s
=====  ==========  ========

Not run: mutants of the top level, the packages and the generated tables,
and the unit-test configurations other than the ones named in the table.
