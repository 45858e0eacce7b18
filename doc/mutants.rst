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
line           line number in that file when the row was last placed
old text       the whole line as it stands, without indentation
new text       the same line with the fault in it
catching test  name of the test that kills it
status         drawing note, then the outcome or a waiver with its reason
anchor         for a line whose text stands more than once in its file, a
               nearby line that tells the copies apart, else empty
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
``--count``, and ``--files`` narrows a draw to some files of those units. A
draw across many files leaves the small ones without a row, so ``--per-file``
takes one line from every selected file instead, from the control lines and
the data lines in turn (files in sorted order, control first). A file without
a line of its turn gives one of the other kind. The script only appends rows.
It writes ``-`` as the catching test, which is filled in from the first run of
the row against every unit test of its unit.

Running
-------

``scripts/run_mutants.py`` copies the tree once per row to
``build/mutants/<id>/``, replaces the row's line there and runs tests in the
copy through ``scripts/run_tests.py``. Every test must pass on the unchanged
tree, or it does not count for the row. In CI that result comes from the test
run beside the mutants (``--baseline``, see Cost and the CI run). Otherwise
the test runs once on an unchanged copy (one per test file list,
``build/mutants/baseline_<list>/``), before the first mutant that needs it.
Either way the mutant builds find the unchanged objects in the shared ccache
folder and compile only the few files that Verilator writes differently.

Designers keep editing the RTL, so a row's line moves. The script looks for
the row's old text within 300 lines of its stored line and takes the one line
that holds it. Where the text stood on several lines of the file when the row
was drawn (a reset branch and a clear branch that load the same value, for
example), the anchor column names the nearest line that is unique in the file
and how far it was, such as ``above 2: req_q <= take_req;``. The row's line is
then the copy at exactly that distance from the anchor line. A row whose text
is gone, whose anchor line is gone or repeated, or whose copy is not at the
anchor's distance fails loudly as ``not-applied`` before anything builds. It
is never skipped and never moved to a line further away. After a merge,
``scripts/run_mutants.py --update-lines`` writes the lines it found back into
the table.

The copies share the job slots of the run. Under ``make -jN`` the script takes
its slots from make's jobserver, and otherwise it makes a jobserver of its own
with one slot per core it may run on, so ``taskset -c 0,1 make mutants-ci``
runs on two slots. Each copy holds its slots while it builds and runs its
tests. CPU and wall time of every row go to ``build/mutants/results.tsv``, and
the run ends with its wall time and its CPU time.

=============== =============================================================
Outcome         Meaning
=============== =============================================================
killed          a test failed, including by its cycle watchdog
survived        every test passed with the fault in place
build-error     the copy did not build, which is not a kill
timeout         a test ran past its time limit, which is not a kill
not-applied     the old text was not found at its line, see above
no-test         the row names no catching test
invalid         the test fails on the unchanged tree
waived          the row is waived, with its reason in the table
equivalent      the table says the mutant is equivalent to the original, or
                with ``--prove`` its proof passed in this run
proof-not-run   with ``--prove``, an equivalent row whose proof is marked
                ``# LONG`` with its reason, printed as "proof not run in CI"
no-proof        with ``--prove``, an equivalent row without a proof
proof-failed    ``--prove`` was given and the proof did not pass
pending         the row is in ``dv/mutants/pending.txt``, with its reason
=============== =============================================================

The run ends with the count of every outcome, for example ``66 rows: 50
killed, 2 waived, 0 proved equivalent, 3 proof not run in CI, 11 pending, 0 not
killed``. It fails if any row is not killed, waived, equivalent or pending.

===================== =======================================================
Option                Effect
===================== =======================================================
``--units a,b``       rows of these units (default every unit)
``--ids M001,M002``   only these rows
``--scope unit``      only rows whose catching test is a unit test, and the
                      waived and proved rows
``--scope top``       only rows whose catching test is a top-level test
``--all-tests``       every unit test of the row's unit, not only its
                      catching test (``dv/unit/<unit>/`` and
                      ``dv/unit/<unit>_*/``)
``--tests a,b``       with ``--all-tests``, these tests instead
``--stop-at-kill``    with ``--all-tests``, the catching test (or the first
                      test) alone, and the others only if the mutant
                      survived it
``--prove``           rows with a proof in ``dv/mutants/`` (``<id>.ys``,
                      or else ``<id>.eqy``) are proved, except proofs
                      marked ``# LONG``
``--pending FILE``    rows listed with their reason and not run
``--coverage``        copies built with the coverage counters of ``make test``
``--baseline FILE``   the results file of a test run beside this one, whose
                      results stand for the unchanged tree
``--jobs N``          slots of the run, unless make gives a jobserver
``--test-jobs N``     slots of each copy
``--opt-fast LEVEL``  g++ level of the generated model (``-O1``) in place of
                      ``-Os``, in the copies and the unchanged trees alike
``--update-lines``    write the lines where rows were found into the table
===================== =======================================================

The make targets are:

* ``make mutants`` runs every row, or those of ``MUTANT_UNITS=hash,axi``,
  against its catching test.
* ``make mutants-all`` runs the same rows against the unit tests of their unit
  with ``--stop-at-kill``, which is how the catching tests are found.
* ``make mutants-prove`` runs the proofs of the units in
  ``MUTANT_PROOF_UNITS``.
* ``make mutants-ci`` runs every row of the table with ``--coverage --prove``
  and the pending list. This is the CI run.

Equivalence proofs
------------------

A row proved equivalent has its proof in ``dv/mutants/<id>.ys``, a Yosys
script. The runner fills in the paths of the unchanged tree (gold) and of a
copy with the mutant (gate, ``build/mutants/<id>_proof/``) and runs it with
``yosys -q -s``, and the proof passes only when the script ends without an
error. Each script reads and flattens the two designs and pairs their signals
by name (``equiv_make``). Most scripts then prove the pairs one cone at a time
(``equiv_simple``), and some first merge the logic that is the same in both
(``equiv_struct``). An induction (``equiv_induct -seq 1``) proves all pairs
that are left together. These are the passes that the sat strategy of eqy runs
on each of its partitions, here applied to the whole design at once, which
saves the thousands of partitions that eqy made of the wide registers.
``equiv_status -assert`` fails the script if a single pair is left unproven,
and the script also stops if nothing was paired at all. For a large module or
one with a RAM in flops (qae_merge, qae_pagedec_parse, qae_pagedec_nullbuf)
the script pairs only registers and ports, which leaves far fewer cells to
prove. A proof may still be an eqy configuration (``<id>.eqy``), which the
runner uses when there is no script. The induction assumes that every paired
signal agrees in one cycle and shows that all of them agree in the next, so
the proof holds for two copies that start in the same state, which is what a
mutant and its original do after the same reset.

Some mutants change a value that its reader looks at only when a valid bit is
set. Such a mutant changes an output of its module, so a proof of the module
alone fails. For these rows, a small wrapper in ``dv/mutants/`` joins the
module to its reader as the parent does. The signals that carry the changed
value are listed in ``dv/mutants/<id>.blacklist`` and stay unpaired. The
wrapper adds a copy of each of them, masked by the condition under which it is
read (``proof_rec`` in ``qae_cmd_fetch_cpl`` keeps the error detail of the slot
record only in the check, reject and commit states, for example), and these
copies are paired in their place. The induction then shows that the masked
copies, every output and every other signal agree in every cycle.

To check that the method can fail, we ran the M008 proof once on a copy in
which a failing descriptor check reports another detail (``64'd3`` in place of
``64'd2``). ``equiv_induct`` left cells unproven and the script ended with an
error, as it should. The five Yosys proofs (M008, M022, M026, M035 and M052)
ran together in 523 s of CPU on two slots (``scripts/run_mutants.py --prove
--ids M008,M022,M026,M035,M052``), which gives the figures quoted below.

Rules
-----

* The first draw holds 30 rows, and half of them are in control logic. A
  second draw of ten rows covers qae_filter, qae_bloom, qae_spill, qae_part
  and qae_merge, which were built after the first. A third draw of six rows
  (M041 to M046) covers qae_rungen, qae_sort and the grace emitter. A fourth
  draw of 27 rows (M047 to M073, ``--per-file``) takes one line from every
  module written since the first draw that had no row:
  qae_cmd_grace, qae_cmd_grace_pairs, qae_filter, qae_hash_walk_dec,
  qae_hash_walk_pipe, qae_merge, qae_merge_fetch, qae_merge_window,
  qae_pagedec_refetch, qae_pagedec_rice_step, qae_part, qae_part_alloc,
  qae_part_stage, qae_rungen, qae_rungen_level, qae_rungen_write, qae_sort,
  qae_sort_write, qae_spill_beat_queue, qae_spill_cost, qae_spill_enc,
  qae_spill_fetch, qae_spill_parse and the grace glue (qae_grace_chunk,
  qae_grace_emit, qae_grace_route, qae_grace_skip). qae_spill itself only
  wires its parts and has no line to draw. A fifth draw of 13 rows (M074 to
  M086, ``--per-file``) takes one line from every file that the area rework
  of this release wrote anew or added: qae_hash_ins, qae_hash_rob,
  qae_merge_fetch, qae_merge_node, qae_pagedec_lane, qae_pagedec_nulls,
  qae_pagedec_rows, qae_pagedec_store, qae_rungen_bitonic,
  qae_rungen_buffer, qae_rungen_commute, qae_spill_pack and qae_top_gates
  (qae_pagedec_shift has no line of either kind). A sixth draw of 14 rows (M087 to
  M100, ``--per-file``) takes one line from every file that the second
  area round wrote anew or added: qae_hash_walk, qae_hash_walk_dec,
  qae_hash_walk_pipe, qae_hash_wset, qae_merge_fetch, qae_merge_node (its
  streaming mode), qae_merge_pool_free, qae_merge_pool_pick,
  qae_pagedec_lane, qae_rungen_level, qae_spill_code, qae_spill_cost,
  qae_spill_dec and qae_spill_parse. M092, in the streaming mode of the
  merge node, runs against the qae_rungen unit tests, because only the run
  generator's levels stream.
* Two rows left the table in the second area round because their lines are
  gone: M066 (``nonzero_d`` of qae_spill_cost, whose cost pipeline now
  weighs eight candidates) and M076 (the block busy flags of the old
  qae_merge_fetch rings). Both had been killed. M032 follows the rename of
  ``s2_tag_q`` to ``s1_tag_q`` in qae_spill_code with the same operator on
  the same expression, and the anchor of M036 follows the rename of
  ``s4_valid_q`` to ``s2_valid_q``.
* Four rows left the table in the release before because their lines are gone:
  M012 (the window key write of qae_hash_ins, whose keys moved into RAM
  copies), M037 (a line of the old qae_spill_pack), and M041 and M044 (lines
  of the old qae_rungen_bitonic). All four had been killed.
* Three rows left the table in earlier releases, and none of them had
  survived a run, so none has come back. M004 (``res_ready_o`` of qae_out, ``||`` made ``&&``)
  left before its first run, when the line was rewritten as qae_out gained
  its sort port. M019 (the line word count of qae_out, ``+ 1`` made ``- 1`` in
  a width cast) left after the first run, in which its copy did not build
  because Verilator stops on the width warning (``WIDTHEXPAND``) of the
  narrower cast. A lint run of the same change on this tree still gives that
  warning.
  M054 (``win_q <= win_d`` of qae_merge_window held) left before its first
  run, because the front stage and ring of the reworked merge window replaced
  that register. No row has been redrawn. One fault was rewritten: M030
  follows the rename of ``p3_ctx_q`` to ``p3_ctx`` in qae_hash_walk, with the
  same operator on the same expression.
* The table is committed before any run. Later draws only add rows.
* A row leaves the table only when its copy does not build or its line is
  gone from the RTL.
* A survivor gets a new test that kills it, or a proof with eqy, mcy or the
  Yosys equivalence passes that the mutant is equivalent to the original. A proved row has ``equivalent:``
  and the way it was proved in its status column.
* At most two rows may be waived. A waived row has ``waived:`` and the reason
  in its status column.
* Expected values of a test written to kill a mutant come from the unit's
  reference model or an independent computation, never from the design.

Cost and the CI run
-------------------

A row costs little to simulate: almost every catching test ends within a few
seconds of CPU time. What costs is the build. A copy runs Verilator again and
compiles every generated file that differs from the unchanged build, which
for most rows is a handful of files. Some mutants shift the numbering of
Verilator's temporaries and change most of what it writes, and then the copy
compiles nearly the whole model again (M044 in qae_rungen, M070 in the grace
chunk).

``.ci/run`` therefore builds no unchanged copies of its own. The test run
writes every result to ``build/ci_test_results.tsv`` as its test ends
(``QAE_TEST_RESULTS``), and ``make mutants-ci MUTANT_BASELINE=...`` takes
those results as the results on the unchanged tree. A row waits, without a
job slot, until the test run has passed its catching test, so its copy starts
after the test build it shares. The copies are built with the coverage
counters and the optimization of ``make test`` (``--coverage``), so every
generated file that the mutant leaves alone comes out of the compiler cache
that the test build filled. Two cases still run on an unchanged copy: a test
that the test run did not run, and a test of ``dv/mutants/watchdogs.txt``
whose run did not report a cycle count under its limit, because a copy runs
with that limit and the unchanged tree must be seen to pass with it.

Rows of ``dv/mutants/pending.txt`` are listed with their reason and not run.
A waived row is listed with its reason. A proved row runs its eqy proof in
the job slots of the run, unless the proof file carries a ``# LONG`` line with
the reason it is too slow for CI, and then the row is printed as "proof not
run in CI" with that reason. A proved row without a proof file fails the run.

These figures were measured on pieces, on the shared machine with a load
average of 10 to 22 on eight cores, with the cache filled by the test builds
or an earlier copy:

============================== ============================================
Copy                           CPU of the copy and its catching test
============================== ============================================
unchanged reduced engine       39 s build (Verilator and cache hits), 38 s
                               for three tests
M063, M071, M072, M073         49 to 74 s, of which about 50 s is the build
M070                           501 s, most of it a whole engine compile
M042, M045, M049, M064         7 to 9 s
============================== ============================================

Verilator takes about 1 GB for the engine and g++ about 250 MB per file, so
eight copies of the engine at once fit beside the test run.

A clean-clone run of ``.ci/run`` with an empty HOME, pinned to three cores
(``taskset``) of the shared machine at a load average of 14 to 21, passed in
4,809 s of wall time and 7,117 s of CPU. Its mutant run counted 55 killed, 2
waived, 3 proofs not run in CI and 10 pending rows, with none failing, in
1,930 s of CPU:

======================================== ========= ============
Rows                                     Rows      CPU
======================================== ========= ============
top level, reduced engine                5         743 s
qae_hash, qae_merge and qae_rungen       17        527 s
every other unit                         33        587 s
unchanged copies (watchdog tests)        7 tests   74 s
======================================== ========= ============

M070 alone took 494 s, M044 128 s and M053 123 s, and most other rows 4 to
70 s. In that run the test results reached the mutant run only after the last
test build, because the runner then wrote them with its printed lines. It now
writes each result when its test ends. The run was not repeated on two cores.

Rows that only the engine can catch
-----------------------------------

The grace glue (qae_grace_route, qae_grace_emit, qae_grace_chunk,
qae_grace_skip) has no unit testbench, the grace sequencers in qae_cmd are
idle in ``tb_cmd``, and qae_sort is instantiated only by the engine, so rows
M048, M063 and M070 to M073 name a top-level test. Every one of them runs on
the reduced engine build (``dv/top/tb_qae_top_reduced.f``), whose shortest
tests take 10 to 60 s of CPU and whose probe match bitmap holds 512 rows, so a
probe partition of 513 rows already takes two segments.

Each catching test has a cycle limit in ``dv/mutants/watchdogs.txt`` of about
five times its passing run, because the engine testbench allows 3,000,000
cycles by default, and a hung copy would reach its CPU time limit first, which
is no kill.

M063 stops the run generator flag of qae_sort from ever being set outside a
flush. ``sort_f64`` fails at once on the NoRunWriteAfterGen assertion. M071
swaps the build and probe sides of the grace emitter, and M073 turns the push
condition of the grace skip stage around, and ``join_grace_2x`` catches both.
M072 keeps the seek of a chunk reload from ever ending, so every beat after the
seek row is dropped. It survived ``join_grace_boundary``, whose chunks do not
seek, and ``join_grace_hot`` kills it. M070 drops the match term from the
probe match bitmap of the chunked join, and ``join_grace_hot`` catches it too.

M048 turns the step of the segment end in qae_cmd_grace_pairs into a
subtraction. The segment end only decides which round is the last, while the
segment start keeps its own count. With 512-row segments the ends run 512, 0
and then past every row count, so a partition of two segments takes one extra
round with no probe rows in it and gives the right results, and one of three
segments takes exactly the right rounds. The row survived
``join_segcase_past`` (513 rows) and ``join_segcase_many`` (1,031 rows). A
probe partition of four or more segments (over 1,536 rows on the reduced
build) loses its rows past the third segment. ``join_segcase_four`` was
written for it: its hot probe partition of 2,100 rows takes five segments,
and with the fault the left outer, full outer, anti, NOT IN and semi jobs
lose the 564 rows past row 1,536 against the reference model and both
oracles, while the unchanged tree passes.

Results
-------

The rows below show the outcome recorded in the table. "This release" marks
the rows that were run during this release, against the unit tests of their
unit with ``--stop-at-kill`` (the three qae_cmd rows against all 15 tests of
``tb_cmd``), and the rows proved here. The rows marked "earlier" keep the
outcome of their last run, from before the hash, merge and grace rework of
this release. Their lines still hold their old text on this tree, which the
runner checks before every run, but they have not been run again. Rows with
no outcome have not been run yet.

====== ========= ================= =============== ======================== =============
Row    Unit      Operator          Outcome         Catching test            Last run
====== ========= ================= =============== ======================== =============
M001   hash      invert-condition  killed          hash_smoke               earlier
M002   hash      invert-condition  killed          hash_smoke               earlier
M003   cmd       invert-condition  killed          cmd_jobs                 earlier
M005   cmd       one-to-zero       killed          cmd_cpl_full             earlier
M006   hash      invert-condition  killed          hash_smoke               earlier
M007   out       drop-term         killed          out_pair                 earlier
M008   cmd       zeros-to-ones     equivalent                               this release
M009   out       zeros-to-ones     killed          out_pair                 earlier
M010   pagedec   invert-condition  killed          pagedec_err_mode3        earlier
M011   cmd       drop-term         killed          cmd_align_lowest         earlier
M013   hash      zeros-to-ones     killed          hash_smoke               earlier
M014   cmd       invert-condition  killed          cmd_regs                 earlier
M015   cmd       drop-term         killed          cmd_regs                 earlier
M016   pagedec   eq-to-ne          killed          pagedec_err_mode3        earlier
M017   axi       drop-term         killed          axi_wr_err               earlier
M018   keynorm   zeros-to-ones     waived          keynorm_directed         earlier
M020   hash      zero-to-one       killed          hash_smoke               earlier
M021   hash      one-to-zero       killed          hash_smoke               earlier
M022   pagedec   zeros-to-ones     equivalent                               this release
M023   cmd       zero-to-one       killed          cmd_regs                 earlier
M024   axi       one-to-zero       killed          axi_abort                earlier
M025   cmd       and-to-or         killed          cmd_regs                 earlier
M026   pagedec   zero-to-one       equivalent                               this release
M027   cmd       zero-to-one       killed          cmd_jobs                 earlier
M028   hash      lt-to-le          killed          hash_inner_backpressure  earlier
M029   pagedec   zeros-to-ones     equivalent                               this release
M030   hash      and-to-or         killed          hash_smoke               earlier
M031   part      invert-condition  killed          part_every_partition     earlier
M032   spill     and-to-or         killed          spill_enc_random         earlier
M033   merge     plus-to-minus     killed          merge_random             earlier
M034   part      invert-condition  killed          part_random              earlier
M035   filter    minus-to-plus     equivalent                               this release
M036   spill     zeros-to-ones     killed          spill_flush              earlier
M038   merge     plus-to-minus     killed          merge_64_runs            earlier
M039   bloom     one-to-zero       killed          bloom_jobs               earlier
M040   spill     one-to-zero       killed          spill_roundtrip          earlier
M042   sort      invert-condition  killed          sort_pass_final          this release
M043   rungen    invert-condition  killed          rungen_random            this release
M045   sort      plus-to-minus     killed          sort_pass_carry          this release
M046   rungen    drop-not          killed          rungen_random            this release
M047   cmd       zero-to-one       equivalent                               this release
M048   cmd       plus-to-minus     killed          join_segcase_four        this release
M049   filter    invert-condition  killed          filter_types             this release
M050   hash      and-to-or         open                                     this release
M051   hash      zero-to-one       killed          hash_flush_build         this release
M052   merge     one-to-zero       equivalent                               this release
M053   merge     invert-condition  killed          merge_random             this release
M055   pagedec   drop-term         open                                     this release
M056   pagedec   minus-to-plus     killed          pagedec_types_modes      this release
M057   part      invert-condition  killed          part_random              this release
M058   part      zero-to-one       killed          part_overflow            this release
M059   part      zeros-to-ones     killed          part_random              this release
M060   rungen    or-to-and         killed          rungen_stop              this release
M061   rungen    eq-to-ne          open                                     this release
M062   rungen    zeros-to-ones     killed          rungen_random            this release
M063   sort      invert-condition  killed          sort_f64                 this release
M064   sort      one-to-zero       killed          sort_pass_multi          this release
M065   spill     zeros-to-ones     killed          spill_flush              this release
M066   spill     zero-to-one       killed          spill_enc_random         this release
M067   spill     minus-to-plus     killed          spill_enc_random         this release
M068   spill     zeros-to-ones     killed          spill_enc_random         this release
M069   spill     invert-condition  killed          spill_reload_regions_s20 this release
M070   top       drop-term         killed          join_grace_hot           this release
M071   top       invert-condition  killed          join_grace_2x            this release
M072   top       one-to-zero       killed          join_grace_hot           this release
M073   top       ne-to-eq          killed          join_grace_2x            this release
M074   hash      one-to-zero       killed          hash_smoke               this release
M075   hash      eq-to-ne          killed          hash_smoke               this release
M076   merge     zeros-to-ones     killed          merge_random             this release
M077   merge     minus-to-plus     killed          merge_random             this release
M078   pagedec   zero-to-one       killed          pagedec_types_modes      this release
M079   pagedec   zeros-to-ones     equivalent                               this release
M080   pagedec   one-to-zero       killed          pagedec_types_modes      this release
M081   pagedec   minus-to-plus     killed          pagedec_types_modes      this release
M082   rungen    invert-condition  killed          rungen_random            this release
M083   rungen    drop-term         killed          rungen_random            this release
M084   rungen    invert-condition  killed          rungen_random            this release
M085   spill     zeros-to-ones     open                                     this release
M086   top       drop-not          killed          join_grace_2x            this release
====== ========= ================= =============== ======================== =============

M061 turns ``turn_left == RecW'(1)`` into ``!=`` in a branch condition of
the output side of qae_rungen_level. It was killed by ``rungen_dup_keys`` and
``rungen_stop`` on the ``PushFits`` assertion before the level buffers
became banks of one-port RAM in this release. On the new buffers it
survived all nine ``tb_rungen`` tests, in the CI run and in a run of every
test, and it is open.

M085 sets the remainders of the open group of qae_spill_pack to all ones in
a flush. A flush also clears the open bit, the remainders are read only
while a group is open, and every opening of a group loads them, so we expect
it to be equivalent. It survived the 24 ``tb_spill`` tests. A Yosys proof
with the remainders masked by the open bit (``M085.ys``) was started and
spent most of its time on the bits of the tail RAM model, and the row is
open until it finishes.

M079 sets the default of ``placed`` in qae_pagedec_nulls to all ones. The
variable is assigned again before its only read, in the branch that takes an
entry, so it survived all 41 ``tb_pagedec`` tests. ``M079.ys`` proves the
whole module equivalent to its copy (493 paired cells, about a second of
CPU), and the same script fails on a copy whose insert shift is cut to two
bits, as a check that it can fail.

M045 turns the carry into the high half of the second scratch half of a sort
pass into a borrow. It survived the five ``tb_sort_pass`` tests, whose scratch
bases only sometimes put the second half past a 2^21-line (128 MB) boundary.
``sort_pass_carry`` places four jobs just below that boundary so that every
second half starts past it, and kills the row.

M029 sets the default position of a page header event in qae_pagedec_parse to
all ones. The position reaches only qae_pagedec_check, which registers the
event every cycle and reads the position only when the event is valid, so it
survived all 38 ``tb_pagedec`` tests. ``M029.eqy`` proves the parser and the
checker together (``dv/mutants/qae_pagedec_parse_check.sv``) with the event
position, its valid bit, the checker's event register and its header check
left unmatched. The proof passed with all 2,357 partitions proved, in 2,900 s
of wall time and 1,312 s of CPU on the loaded machine
(``scripts/run_mutants.py --prove --ids M029``), which is too long for CI. The
parser's main combinational block assigns the event position, so the mutant
changes the structure of every signal of that block, and each of them has to
be proved through the 1,160-bit windows and their shifters. A Yosys script
with only registers, ports and the masked copies paired, as for M026 (below),
left 74 pairs of the checker's error location unproven after 156 s of CPU, and
we have not found which invariant it lacks there, so the row keeps its eqy
proof.

M008 sets the default error detail of the descriptor check to all ones. Every
failing check writes its own detail, so only a descriptor that passes keeps
the default. Its record goes to the completion writer only from the reject
state, so the default never reaches memory, and the row survived all 15
``tb_cmd`` tests. ``M008.ys`` proves the descriptor fetch with its check and
the completion writer together (``dv/mutants/qae_cmd_fetch_cpl.sv``). The
check's detail, the slot record and the completion writer's choice between a
job record and a rejection stay unpaired, and the wrapper's masked copies of
the detail and the record take their place. The proof passed in 103 s of CPU
(``scripts/run_mutants.py --prove --ids M008``).

M047 makes the grace sequencer of qae_cmd raise ``done_o`` in the cycle after
a flush or a counter clear. It survived the 15 ``tb_cmd`` tests, in which the
grace sequencer stays idle. The job sequencer reads that signal only in its
grace state, and it is never in that state in the cycle after ``flush_o`` or
``cnt_clear_o``. It sets ``flush_o`` when it enters the flush state and clears
it when it leaves for the completion request state, and it sets
``cnt_clear_o`` only for the first cycle of the initial state.

``M047.ys`` proves the two sequencers equivalent to their copy, joined as in
qae_cmd (``dv/mutants/qae_cmd_seq_grace.sv``). The done pulse stays unpaired,
and its copy masked with ``grace_o`` is paired in its place. The masked copy
holds only with the argument above, which the wrapper states as
``proof_invariant`` over the encoding of ``state_q`` (a valid state,
``flush_o`` set exactly in the flush state, ``cnt_clear_o`` only in the
initial state). The script proves that invariant on each copy alone by
induction (``sat -tempinduct``). The cone proofs (``equiv_simple``) run
without it and leave the masked pulse and the state of the job sequencer to
``equiv_induct -set-assumes``, which takes the invariant as an assumption. The
completion take of the job sequencer is ``cpl_valid_o`` gated by a free input,
because qae_cmd_cpl takes a job record only while it is offered (its
``job_take_o`` is ``CplIdle && !fault_i && job_valid_i``, and qae_cmd drives
``job_valid_i`` from ``cpl_valid_o``). Every other input is free. The proof
passed in 27 s of CPU (``scripts/run_mutants.py --prove --ids M047``). As a
control, the same script on a copy whose grace sequencer holds ``done_o`` high
outside a flush (the default of the normal branch set to one) left the masked
pulse unproven and ended with an error, in 28 s of CPU.

An earlier search with sby (``abc pdr``) over qae_cmd_seq alone had found a
trace in which ``flush_o`` stays set into the next job, and this document
took it for a fault of qae_cmd_seq. That trace needs the completion take in
the same cycle as a hard error (an abort) in the completion request state.
qae_cmd_seq holds ``cpl_valid_o`` low in that cycle, so qae_cmd never gives
the take then, and the trace cannot occur in the engine.

The rows that had never run (M043, M050 to M053, M055, M060 to M062 and M064
to M069) were run in this release against every unit test of their unit with
``--stop-at-kill`` at -O0. M060 fails ``rungen_stop`` (the unit stays active
after the stop), M061 fails ``rungen_dup_keys`` and ``rungen_stop`` on the
``PushFits`` assertion of qae_rungen_level, and M062 fails ``rungen_random``
(a burst without its last beat). M069 fails ``spill_reload_regions_s20``, in
which a reloaded record comes back wrong, and that test passes on the
unchanged tree. The rerun of M001 to M040 against their catching tests after
the hash, merge and grace rework has not been done, so those rows keep their
earlier outcome.

M050 turns ``kind == WalkProbe && cfg_i.emit_unmatched_probe`` into an ``||``
in the end branch of the hash walk decoder (qae_hash_walk_dec), which a walk
reaches through ``ReqEnd`` with no entry to read. The group it sends then
carries the synthetic flag with a count of zero for a scan walk, or for a
probe walk when unmatched probes are not emitted. A scan walk never takes that
branch, because qae_hash_scan hands a bucket to a lane at its head key, and
only a walk that starts with a directory read can find an empty bucket. A
probe walk that finds its bucket empty sends one group at ring position zero,
marked done, and nothing else, so its slot never holds a result. The reorder
buffer reads the flag twice. It keeps a synthetic group out of the result
RAMs, which a count of zero already does, and it sets the synthetic bit of the
slot, which gives every result released from the slot a null build row and a
zero payload. The slot releases nothing, so no valid result changes, and an
inner join whose probe finds an empty bucket still gives no result.

The bit does reach the result port. An output lane without a result takes the
head slot of the release decision as its source, so in a beat released while
the empty slot is the head, the lanes whose valid bit is clear carry the null
build row and a zero payload in place of stale RAM data. We printed every lane
of every result beat of ``hash_smoke`` (an inner join) on the unchanged tree
and on a copy with the fault, with the print added to the testbench for that
run only. Of 116 beats, the two runs differed in 15 lanes without a result and
in no valid lane. Lanes are packed from lane 0 and every reader, both hash
unit testbenches included, ignores a lane whose valid bit is clear, so the row
survived all 76 hash unit tests (387 s of CPU for the copy). No test can kill
it without checking lanes whose contents are not defined.

A proof must therefore compare the result lanes masked by their valid bits,
and it needs two facts that an induction over paired signals does not carry.
The first is that ``ReqEnd`` is the first step of a walk, at ring position
zero, which is a property of the contexts, the request register and the
response pipeline of a lane together. The second is that no group reaches a
slot after its done group, which the reorder buffer only asserts
(``NoGroupAfterDone``). From a state in which both designs agree but a context
waits for its end step at a nonzero ring position, the mutant sets the bit of
a slot with results and changes a valid lane, so ``equiv_induct`` fails there
although no run can reach that state. We have not written a proof that carries
these invariants, and the row stays open as a known issue.

M052 holds ``fill_seen_q`` of qae_merge at zero. The register, like
``fill_last_q`` beside it, only feeds the ``OrderedAcrossBeats`` assertion, so
the mutant switches that check off and changes no signal that synthesis keeps.
It survived the 10 of the 11 ``tb_merge`` tests that counted (``merge_skew``
ran past its 300 s of CPU on the unchanged tree at -O0, which the run takes as
invalid, not as a pass). ``M052.ys`` proves qae_merge with four ways
equivalent to its copy, with only registers and ports paired, so the proof has
one cell per register bit. It passed in 102 s of CPU (``scripts/run_mutants.py
--prove --ids M052``). The register does not depend on the number of ways, so
we proved a four-way tree rather than the 64-way one.

M055 drops ``|| req_ready_i`` from the issue condition of the bitmap refetch
in qae_pagedec_refetch, so a new line request waits one cycle after the
previous one is taken. Every request is still made and in the same order, so
the mutant changes only the timing of the refetch reads. The interface
specification states no rate for them, so no test can expect a figure, and
the two designs differ cycle by cycle, so no equivalence proof exists. The row
survived the 38 qae_pagedec unit tests and stays open as a known issue.

M043 inverts the end-of-job test of the run generator intake. Without a
cycle limit it passed ``rungen_random`` and hung the other ``tb_rungen``
tests until their wall-clock limit, which is no kill.
``dv/mutants/watchdogs.txt`` gives the ``tb_rungen`` tests of a mutant copy
about five times the cycles of a passing run. With that limit
``rungen_random`` stops at its watchdog after 60,001 cycles, which kills the
row (103 s of CPU for the copy and its test).

M035 turns ``total - 4`` into ``total + 4`` in the carry count of
qae_filter_pack. Both sides are three bits wide, and 4 and -4 are the same
number modulo 8. ``M035.ys`` proves the whole module equivalent to its copy in
36 s of CPU (``scripts/run_mutants.py --prove --ids M035``). Its earlier eqy
proof had one partition left after 50 minutes and is gone.

M026 sets the default of ``lane_ok0`` in qae_pagedec_parse to one. The
variable is assigned again in the block header state before it is read, and no
other state reads it. ``M026.ys`` proves the whole module equivalent to its
copy with only registers and ports paired, in 114 s of CPU
(``scripts/run_mutants.py --prove --ids M026``). With every named signal
paired, the same script had not finished after about 11 minutes of CPU, for
the reason given for M029. The eqy proof it replaces took about 40 minutes,
run by hand.

M018 sets the default null byte position of a key column to all ones instead
of zero. The default only survives when a nullable sort key column starts at
key byte 16 or later, and such a column does not fit in the key. Every other
configuration overwrites the default with a one-hot position or never uses
it because the column has no null byte. A row that meets a column that does
not fit already fails the ``KeyFits`` assertion. The table descriptor checks
of the interface specification end a sort whose key needs more than 16 bytes
with its null bytes counted (``ERR_KEY``, detail 4) before any page is read,
and check 5 rejects a join key over 16 bytes, so no job brings such a key to
qae_keynorm. The mutant is therefore equivalent for every job the engine
runs, but a proof of qae_keynorm alone would need that descriptor check as an
assumption, so we waived the row.

M022 sets the default read slot of qae_pagedec_nullbuf to all ones. The
default is used only in a cycle in which no column waits for a read, so the
ring RAM is not read, and the slot register that it loads is looked at only
after a read. No output of the module changes, but that register does, and a
proof must hold the 40.5 Kbit ring RAM. ``M022.ys`` proves the module with its
RAM (``dv/mutants/qae_pagedec_nullbuf_proof.sv``), with the read slot, the
read address and the slot register unpaired and the slot register masked by
its valid bit paired in their place. Only registers and ports are paired, so
every bit of the RAM is one small cell. The proof passed in 167 s of CPU
(``scripts/run_mutants.py --prove --ids M022``). The row was waived until this
proof, so M018 is now the only waived row.
