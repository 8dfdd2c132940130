Mutation testing
================

We measure the testbenches by planting deliberate bugs in the RTL and
checking that a test fails. Each bug (a mutant) changes one line and is
applied to a copy of the repository under ``build/mutants/<id>/``. The RTL in
``rtl/`` is never changed, and no mutant reaches the product.

The mutants are listed in ``dv/mutants/mutants.tsv``, which is committed
before any of them is run.

Table
-----

=========  ====================================================================
Column     Contents
=========  ====================================================================
id         ``m`` and a two-digit number, never reused
unit       the unit that owns the file
file       the RTL file, relative to the repository
line       the line number when the row was drawn
old        the line as it stands in the RTL, without indentation
new        the line with the fault
operator   the fault operator
class      ``control`` or ``data``
test       the test that is meant to catch the fault
=========  ====================================================================

The test column names a runner and a test: ``unit:<configuration>`` runs one
configuration of the unit testbenches, and ``tests:<name>`` one test of the
block-level suite. It is filled in once the tests exist.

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

Running
-------

``make mutants`` runs every row, and ``make mutants MUTANT_UNITS=ci`` runs the
rows of the units listed in ``dv/mutants/ci_units.txt``. A unit is added to
that list once its own tests pass, and CI runs only those rows.

The script first runs every test named by the selected rows on an unchanged
copy, because a kill only means something when the same test passes without
the fault. For each row it then copies the repository, finds the old text at
its line (or at its only occurrence in the file), replaces it and lints the
copy with Verilator. It then runs the row's test against the copy.

==========  ===================================================================
Outcome     Meaning
==========  ===================================================================
killed      the test failed, including by its cycle watchdog
survived    the test passed
no-build    the copy did not lint or the test did not build
timeout     the test ran past 30 minutes of wall-clock time
gone        the old text is no longer in the file
no-test     the row has no test
known-fail  the test is on the known-failure list, so it cannot fail the run
bad-test    the test does not pass on the unchanged RTL
==========  ===================================================================

Only ``killed`` counts as a kill. The target fails unless every row that it
runs is killed.
