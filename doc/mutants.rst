Mutants
=======

A mutant is a deliberate one-line bug in the RTL that we use to check that the
tests notice it. Each mutant is applied by a script to a private copy of the
tree under ``build/mutants/``. It is never a parameter, a define or any other
switch in the product, and the RTL in the repository is never edited.

The mutant table
----------------

All mutants live in one table, ``dv/mutants/mutants.tsv``, with one row per
mutant and tab-separated columns:

============== =============================================================
Column         Contents
============== =============================================================
id             ``M`` and a three-digit number, never reused
unit           RTL folder of the line (``hash`` for ``rtl/hash/``)
file           path from the repository root
line           line number in that file
old text       the whole line as it stands, without indentation
new text       the same line with the fault in it
catching test  name of the test in a ``tests.txt`` list that kills it
status         drawing note, then the outcome or a waiver with its reason
============== =============================================================

For example, a row may turn ``assign buf_write = push && !load_from_input;``
into ``assign buf_write = push && load_from_input;`` and name the FIFO test as
the one that catches it.

Drawing rows
------------

``scripts/draw_mutants.py`` picks the lines. It collects the lines of the unit
RTL (``rtl/<unit>/*.sv``, but not the library, the package or the include
folder) that assign a value or test a condition, leaving out reset branches
and simulation-only code. Each line is sorted as control logic (state,
enables, valid and ready, next-state, counters and every ``if`` condition) or
data path. Then ``shuf`` draws half of the rows from each group, reading its
random bits from a byte stream that is derived from a seed text. The seed
defaults to the number of rows already in the table, so a draw is repeatable,
and a later draw picks different lines.

The fault of each line comes from a fixed list of operators: ``==`` and ``!=``
swapped, ``&&`` and ``||`` swapped, ``+`` and ``-`` swapped, ``<`` made ``<=``,
``>`` and ``>=`` swapped, an ``if`` condition inverted, the last term of an
``&&`` or ``||`` chain dropped, a ``!`` dropped, ``1'b0`` and ``1'b1`` swapped,
``'0`` and ``'1`` swapped, ``^`` made ``|``, and a register held
(``x_q <= x_d`` made ``x_q <= x_q``). The script keeps the operators that
change the line and chooses one of them with the same seed.

The script only appends rows. It writes ``-`` as the catching test, which is
then filled in by hand.

Running
-------

``make mutants`` runs ``scripts/run_mutants.py``. It takes the rows whose unit
is listed in ``dv/mutants/units.txt`` (one unit per line), or the units given
as ``make mutants MUTANT_UNITS=hash,axi``. A unit is added to that list in the
change where its own tests first pass.

Every catching test is first run on an unchanged copy and must pass there. Then
each row is copied to ``build/mutants/<id>/``, its line is replaced, and its
catching test is run through ``scripts/run_tests.py`` in that copy.

=============== =============================================================
Outcome         Meaning
=============== =============================================================
killed          the test failed, including by its cycle watchdog
survived        the test passed with the fault in place
build-error     the copy did not build, which is not a kill
timeout         the test ran past its time limit, which is not a kill
not-applied     the old text was not found at that line
no-test         the row names no catching test
invalid         the catching test fails on the unchanged tree
=============== =============================================================

The run ends with a line ``N killed, N not killed`` and fails if any row that
is not waived was not killed. Outcomes are also written to
``build/mutants/results.tsv``.

Rules
-----

* The first draw holds 30 rows, and half of them are in control logic. A
  second draw of ten rows covers qae_filter, qae_bloom, qae_spill, qae_part
  and qae_merge, which were built after the first. Row M004 has left the
  table because the line of qae_out it named was rewritten when qae_out
  gained its sort port, and row M019 left it because its copy of qae_out
  does not build.

The first run of the enabled units, outside CI, killed M007, M009 and M031 to
M034. M018 (qae_keynorm) and M035 (qae_filter) survived and need new tests.
M036 to M040 had not run when it was stopped, and the rows of qae_cmd,
qae_axi, qae_pagedec and qae_hash have not been run. ``make mutants`` is not
part of CI yet.
* The table is committed before any run. Later draws only add rows.
* A row leaves the table only when its copy does not build or its line is
  gone from the RTL.
* A survivor gets a new test that kills it, or a proof with eqy or mcy that
  the mutant is equivalent to the original.
* At most two rows may be waived. A waived row has ``waived:`` and the reason
  in its status column.
