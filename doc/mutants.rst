Mutants
=======

A mutant is a deliberate one-line bug in the RTL that we use to check that the
tests notice it. These are test bugs, applied by a script to a private copy of
the tree under ``build/mutants/``. A mutant is never a parameter, a define or
any other switch in the product, and the RTL in the repository is never
edited.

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
catching test  name of the unit test that kills it
status         drawing note, then the outcome or a waiver with its reason
============== =============================================================

For example, row M039 turns ``ram_we[b] = 1'b1;`` into ``ram_we[b] = 1'b0;``
in qae_bloom, so a set bit is never written to the filter RAM, and names
``bloom_jobs`` as the test that catches it.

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

The units to draw from are given with ``--units`` and the number of rows with
``--count``, and ``--files`` narrows a draw to some files of those units. The
script only appends rows. It writes ``-`` as the catching test, which is
filled in from the first run of the row against every unit test of its unit.

Running
-------

``scripts/run_mutants.py`` copies the tree once per row to
``build/mutants/<id>/``, replaces the row's line there and runs tests in the
copy through ``scripts/run_tests.py``. Every test is first run on an
unchanged copy (one per test file list) and must pass there, or the row is
invalid. The copies share one ccache folder and every C++ object goes
through it. A mutant changes only a few of the files that Verilator writes,
so a copy that starts after its unchanged copy compiles only those.

The line of a row must still hold the row's old text. If it does not, the
script names the row and the line where the text now stands, and the run
fails before anything is built. A row is then moved to its new line by hand,
as long as the statement is the same.

=============== =============================================================
Outcome         Meaning
=============== =============================================================
killed          a test failed, including by its cycle watchdog
survived        every test passed with the fault in place
build-error     the copy did not build, which is not a kill
timeout         a test ran past its time limit, which is not a kill
not-applied     the old text was not found at that line
no-test         the row names no catching test
invalid         the test fails on the unchanged tree
not-unit        ``--unit-only`` was given and the catching test is not a
                unit test
waived          the row is waived, with its reason in the table
equivalent      the table says the mutant is equivalent to the original
proof-failed    ``--prove`` was given and the eqy proof did not pass
=============== =============================================================

The run ends with a line ``N killed, N waived or proved equivalent, N not
killed`` and fails if any row was not killed and is neither waived nor proved
equivalent. Outcomes are also written to ``build/mutants/results.tsv``.

The options choose what runs:

===================== =======================================================
Option                Effect
===================== =======================================================
``--units a,b``       rows of these units (default ``dv/mutants/units.txt``)
``--ids M001,M002``   only these rows
``--all-tests``       every unit test of the row's unit, not only its
                      catching test (``dv/unit/<unit>/`` and
                      ``dv/unit/<unit>_*/``)
``--unit-only``       a row whose catching test is not a unit test fails
``--prove``           rows marked equivalent are proved again with eqy
``--jobs N``          rows and unchanged copies run at once
``--test-jobs N``     build and test jobs inside each copy
``--wrap CMD``        command put in front of every test run, such as a
                      slot wrapper on a shared machine
===================== =======================================================

The make targets are:

* ``make mutants`` runs the rows of the units in ``dv/mutants/units.txt``, or
  those given as ``MUTANT_UNITS=hash,axi``, against their catching tests.
* ``make mutants-all`` runs the same rows against every unit test of their
  unit, which is how the catching tests are found.
* ``make mutants-prove`` proves the rows marked equivalent with eqy.
* ``make mutants-ci`` is the CI run described below.

Equivalence proofs
------------------

A row marked equivalent has a proof of its whole module in
``dv/mutants/<id>.eqy``. The script fills in the paths of the unchanged tree
(gold) and of the copy with the mutant (gate) and runs eqy. Registers are
matched by name, so each partition of the proof is the logic between matched
signals. The bit-level partitions of eqy number in the thousands for a module
with row-wide registers, so the proof groups them by signal. Most data
registers have no reset, so the sby strategy with its X-aware check is used.

Rules
-----

* The first draw holds 30 rows, and half of them are in control logic. A
  second draw of ten rows covers qae_filter, qae_bloom, qae_spill, qae_part
  and qae_merge, which were built after the first. A third draw of six rows
  (M041 to M046) covers qae_rungen, qae_sort and the grace emitter
  (``rtl/top/qae_grace_emit.sv``), which came later still. It left out the
  level buffer of qae_rungen, whose lines were about to move with the merge
  window rework, and shuf picked no line of the grace emitter. Row M004 has left the
  table because the line of qae_out it named was rewritten when qae_out
  gained its sort port, and row M019 left it because its copy of qae_out
  does not build.
* The table is committed before any run. Later draws only add rows.
* A row leaves the table only when its copy does not build or its line is
  gone from the RTL.
* A survivor gets a new test that kills it, or a proof with eqy or mcy that
  the mutant is equivalent to the original. A proved row has ``equivalent:``
  and the way it was proved in its status column.
* At most two rows may be waived. A waived row has ``waived:`` and the reason
  in its status column.
* Expected values of a test written to kill a mutant come from the unit's
  reference model or an independent computation, never from the design.

Unit mutants in CI
------------------

``make mutants-ci`` runs the rows of qae_filter, qae_keynorm, qae_bloom and
qae_out with ``--unit-only``, four copies at a time with two jobs each, so
every row is checked against a unit testbench and the run fails on a
survivor, a build error, a time-out or a row that cannot run. CI starts it
beside lint and elaboration. M035 and M018 are reported from the table and
not run there, because their eqy proof and their waiver do not change
between runs.

Every catching test has a cycle watchdog. Where the testbench default allows
far more cycles than the test needs, ``dv/mutants/watchdogs.txt`` gives the
copies a limit of about five times the cycles of a passing run, so a mutant
that hangs the design is caught by the watchdog, which counts as a kill,
long before the wall-clock limit, which does not.

From a clean clone, on a shared machine with a load average near 30 on its
eight cores, ``make mutants-ci`` took 12 minutes 43 seconds of wall time and
about four minutes of CPU time. Most of it went into the two unchanged
builds, which the mutant builds wait for so that they find the unchanged
objects in the cache. The three-minute aim has not yet been shown, and the
run has to be timed again on an idle machine.

The other units stay out of CI for now:

* The rows of qae_hash, qae_axi, qae_part, qae_spill and qae_merge need the
  larger unit builds (the hash rows three of them), which do not fit in three
  minutes from a clean clone.
* The qae_cmd and qae_axi testbenches are large builds that must share the
  machine slots of the top-level builds.
* qae_pagedec still has an open survivor (M029), and so has qae_cmd (M011).

Results
-------

The rows were run against the unit tests of their unit with
``--all-tests``. A row keeps the catching test it named before if that test
killed it, and otherwise names the quickest of the tests that did. M002 and
M006 were run against every qae_hash unit test, and the other hash rows
against the tests of ``tb_hash_smoke`` only. The qae_part rows were run
against the tests of ``tb_part.f``, and M032 to M034 keep the outcome of the
first run. The qae_cmd rows were run against ``cmd_regs``, ``cmd_errors``, ``cmd_checks``,
``cmd_cpl_full``, ``cmd_jobs``, ``cmd_cpl_order`` and ``cmd_prefetch``, and
the qae_axi rows against ``axi_wr_err``, ``perf_axi_wr`` and ``axi_abort``,
because each of their builds needs a slot of the shared machine.

After the rework of qae_hash (occupancy bits, window RAMs, the pair rule) and
the new lane copy of qae_pagedec, the rows of both units were run again
against their catching tests with
``scripts/run_mutants.py --units hash,pagedec --unit-only``
outside CI. Every hash row was killed by the test named below, M010 and M016
were killed by ``pagedec_err_mode3``, and M022, M026 and M029 kept their
outcomes. After the merge node became the one node of qae_merge and
qae_rungen, and after the grace rework of the spill decoder, the rows of
qae_merge, qae_part and qae_spill were run again the same way
(``--units part,spill`` and ``--ids M033,M038``), and each was killed by the
test named below.

====== ========= ================= ================ ==========================
Row    Unit      Operator          Outcome          Catching test
====== ========= ================= ================ ==========================
M001   hash      invert-condition  killed           hash_smoke
M002   hash      invert-condition  killed           hash_smoke
M003   cmd       invert-condition  killed           cmd_jobs
M005   cmd       one-to-zero       killed           cmd_cpl_full
M006   hash      invert-condition  killed           hash_smoke
M007   out       drop-term         killed           out_pair
M008   cmd       zeros-to-ones     not run
M009   out       zeros-to-ones     killed           out_pair
M010   pagedec   invert-condition  killed           pagedec_err_mode3
M011   cmd       drop-term         survived, open
M012   hash      invert-condition  killed           hash_smoke
M013   hash      zeros-to-ones     killed           hash_smoke
M014   cmd       invert-condition  killed           cmd_regs
M015   cmd       drop-term         killed           cmd_regs
M016   pagedec   eq-to-ne          killed           pagedec_err_mode3
M017   axi       drop-term         killed           axi_wr_err
M018   keynorm   zeros-to-ones     waived           keynorm_directed
M020   hash      zero-to-one       killed           hash_smoke
M021   hash      one-to-zero       killed           hash_smoke
M022   pagedec   zeros-to-ones     waived
M023   cmd       zero-to-one       killed           cmd_regs
M024   axi       one-to-zero       killed           axi_abort
M025   cmd       and-to-or         killed           cmd_regs
M026   pagedec   zero-to-one       equivalent
M027   cmd       zero-to-one       killed           cmd_jobs
M028   hash      lt-to-le          killed           hash_inner_backpressure
M029   pagedec   zeros-to-ones     survived, open
M030   hash      and-to-or         killed           hash_smoke
M031   part      invert-condition  killed           part_every_partition
M032   spill     and-to-or         killed           spill_enc_random
M033   merge     plus-to-minus     killed           merge_random
M034   part      invert-condition  killed           part_random
M035   filter    minus-to-plus     equivalent       filter_random
M036   spill     zeros-to-ones     killed           spill_flush
M037   spill     plus-to-minus     killed           spill_enc_random
M038   merge     plus-to-minus     killed           merge_64_runs
M039   bloom     one-to-zero       killed           bloom_jobs
M040   spill     one-to-zero       killed           spill_roundtrip
====== ========= ================= ================ ==========================

M035 turns ``total - 4`` into ``total + 4`` in the carry count of
qae_filter_pack. Both sides are three bits wide, and 4 and -4 are the same
number modulo 8, which Yosys proved for every ``total`` with ``sat -prove``
at the module's widths. The eqy proof of the whole module (``M035.eqy``)
matches every register of the original and the mutant by name and proves
each partition by k-induction with the X-aware check of sby. It has proved
22 of its 23 partitions and the base case of the last one, the wide
``packed_row_q`` register, whose induction step was still running when the
run was stopped after 50 minutes on a loaded machine. The proof runs under ``make mutants-prove`` and
not in CI.

M026 sets the default of ``lane_ok0`` in qae_pagedec_parse to one. The
variable is assigned again in the block header state before it is read, and
no other state reads it. The eqy proof of the whole module (``M026.eqy``)
passed, with all 78 partitions proved, in about 40 minutes on the loaded
machine. It was run with the same configuration by hand, with the two paths
filled in, and not yet through ``make mutants-prove``.

M018 sets the default null byte position of a key column to all ones instead
of zero. The default only survives when a nullable sort key column starts at
key byte 16 or later, and such a column does not fit in the key. Every other
configuration overwrites the default with a one-hot position or never uses
it because the column has no null byte. A row that meets a column that does
not fit already fails the ``KeyFits`` assertion, and the interface
specification has no descriptor that reaches qae_keynorm with such a key
today (sorts end with ``ERR_UNSUPPORTED``, and check 5 rejects a join key over
16 bytes). We therefore waived the row. The waiver must be looked at again
when sorts are built, because the specification does not yet say what
happens to a sort key whose null bytes take it past 16 bytes.

M022 sets the default read slot of qae_pagedec_nullbuf to all ones. The
default is used only in a cycle in which no column waits for a read, so the
ring RAM is not read, and the slot register that it loads is looked at only
after a read. No output of the module changes, but that register does, so a
proof must hold the ring RAM in the miter. We waived the row, which is the
second and last waiver.

M036 sets the held bits of qae_spill_code to all ones on a flush instead of
clearing them. It survived ``spill_enc_random`` and was killed by
``spill_flush``, which runs a stream after a flush. M038 survived
``merge_random`` and was then killed by ``merge_64_runs`` and
``merge_uneven``. Both rows now name the test that killed them.

The rows of qae_cmd and qae_axi were started last, because every build of
their testbenches waits for a slot of the shared machine. M003, M005, M014,
M015, M017, M023, M024, M025 and M027 were killed. M011 survived the seven qae_cmd tests it ran
against. Without the ``!align_fail_q`` term a second misaligned column in a
later beat overwrites the captured column, so the error detail names the
last misaligned column rather than the lowest, as the interface
specification requires. A column table with misaligned columns in two beats
should kill it, and that test is still to be written. M008 had not
finished, so it has no outcome yet. M030 (qae_hash) was
killed by the tests of ``tb_hash_smoke``.

M029 sets the default position of a page header event in qae_pagedec_parse
to all ones. The position reaches only qae_pagedec_check, which registers
the event every cycle but reads the position only when the event is valid,
so no test can kill the mutant. It stays open until an eqy proof covers the
parser and the checker together, with the checker's event register left
unmatched.
