Join verification
=================

Every join result of the engine is checked three ways. A transaction-level
reference model in SystemVerilog classes computes the expected completion and
result multiset of each job. For the generated cases, Python's sqlite3 and
NumPy compute the same join independently from the same tables, and the
engine's records must equal both. The model and the tests were written from
the interface specification without reading the RTL.

Reference model
---------------

``qae_ref_model`` (package ``qae_ref_pkg``) takes a ``qae_job`` and returns a
``qae_result`` with the status, the error detail, the records and the
counters. It works in the order the engine does.

1. Descriptor checks 1 to 5 run on the descriptor that the firmware model
   would write for the job, and check 6 on the table descriptors.
2. Rows that fail a predicate of their table are dropped before anything
   else and keep no part in the job, but they count in ``rows_in``. A
   predicate compares in the order of the normalized key (signed values
   signed, -0.0 equal to +0.0, NaN equal to itself above +infinity), and a
   null passes only IS NULL.
3. Build rows are normalized and inserted in input order. A new key takes one
   entry and its further rows fill stripes of 1, 2 and then 4 entries, so
   with capacity C the first row that needs an entry beyond C ends the job
   with ``ERR_TABLE_FULL`` and its row ID. Null-key rows take no entry.
4. Probe rows are matched by their 16-byte normalized key. The seven join
   types follow the result table of the specification, including null-key
   rows on either side and the three NOT IN cases.
5. A sort first checks its scratch region against the row count of the
   table descriptor, then orders the surviving rows by the 16-byte sort key
   and then the row ID, cuts the list at top-K and writes the fields of the
   chosen format.
6. ``rows_in``, ``rows_out``, ``parts_spilled``, ``bytes_read`` (the 64-byte
   lines covering each column stream read, once per column use) and
   ``bytes_written`` are derived. A NOT IN job whose build side holds a null
   key reads no probe column. The column uses are the key columns in key
   order, the payload column when ``payload_en`` is set, and one per
   predicate. The lines that hold bitmap words 64 and up of a nullable page
   are added once more for every
   use of the column. The page encoder records where those lines are.

The features that the specification still lists as not built (sort, top-K,
predicates, grace partitioning) each have a flag in the model. With the flag
clear the model follows the specification as it stands (``ERR_UNSUPPORTED``,
``ERR_TABLE_FULL``). A test of a feature sets the flag, so it expects the
finished feature and stays a known issue until the design has it. The rules
below for grace joins and sorts are the ones the designers build to in this
release. Where the specification does not carry them yet, the model follows
them as written here.

Grace joins
~~~~~~~~~~~

With grace partitioning, a full table no longer ends the job and the result
is that of an unlimited table. ``rows_in`` is exact, each input row counted
once however often the table is read. Every non-null build row that passes
the predicates lands in the level-0 partition of hash bits [31:26], and
``parts_spilled`` counts the partitions that receive a record. A level-0
partition that does not fit the capacity when it is reloaded is split at
level 1 by bits [25:20], and its non-empty level-1 partitions count too. The
probe side counts nothing.

Whether a reloaded partition overflows depends on its record order when the
rows fit the capacity but their whole stripes do not, because the last stripe
is cut at the top of the table. The flush order is the design's own, so in
that case ``parts_spilled`` is checked as a range, from the count without the
partition's level-1 split to the count with it. For example, three rows of
one key fit capacity 3 only when the third row's stripe of two is cut to one.
A NOT IN join with a null build key spills nothing, and its counters are
exact. ``parts_spilled`` and ``bytes_written`` are zero, and ``bytes_read``
is the build table once when the null key comes before the row that fills
the table and twice when it comes after, because the engine then sees it only
in the histogram pass.

The scratch region must hold the level-0 regions, each 28 bytes per record
plus 12 per group of 16 rounded up to 256 bytes, first for the build side and
then for the probe side. When no partition can overflow and the Bloom filter
is off, the model knows the whole need, and a smaller region ends the job with
``ERR_SCRATCH_OVERFLOW`` (detail free). A region smaller than the build side's
regions always does. This region rule comes from the qae_part design note and
is not yet in the specification.

``bytes_read`` is at least the figure of one pass over the inputs plus every
scratch line the memory model saw read. The scratch share of
``bytes_written`` (the figure less the result records) must be positive, a
multiple of 64, at most the scratch region, and equal to the bytes the memory
model saw strobed into the scratch region.
A join that spills nothing must strobe no byte into its scratch region.

Sorts
~~~~~

``capacity`` is the run size, a power of two from 16 to 8,192 (zero for
8,192, and 1,024 at the reduced size), and any other value ends the job with
``ERR_REGION`` (0). ``fan_in`` is the merge fan-in, zero for 64. With R runs
of the table's row count before predicates, the scratch region must hold the
rows as 32-byte records rounded up to lines, twice that when R is above the
fan-in, or the job ends with ``ERR_SCRATCH_OVERFLOW`` before it reads a page
or writes a line.

The surviving rows form runs of the run size in input order, each cut at
top-K. While more runs remain than the fan-in, a pass merges each group of
fan-in consecutive runs into one run, again cut at top-K, and the final pass
writes the output. ``bytes_written`` is the output plus 32 bytes for every
record written to any run, and, without top-K, ``bytes_read`` is the table
lines plus every line of every run read by every pass. For example, 40 rows
in runs of 16 at fan-in 2 give runs of 16, 16 and 8, one pass to runs of 32
and 8, and the final merge, so 40 run lines are read and 80 records are
written to runs. With top-K the merge may stop inside a run, so
``bytes_read`` is then a lower bound. ``parts_spilled`` is zero.

Every other counter is exact, and the queue's status registers (including
``PARTS``) must equal the completion.

The package also holds ``qae_wrr_model``, the scheduling order from a given
pointer and grant count, and ``reg_named_mask``, the named bits of every
register, which the system tests use.

The package also holds the key normalization for joins and sorts (sign flip,
double total order, bytes, null bytes and direction), the bitwise CRC-32C and
``same_multiset``. Records are brought to one canonical form before they are
compared, so a 4-byte record reads as (probe row, null row, zero payload) and a
format 0 record has a zero payload.

Every sort result is checked against two invariants computed from the input
table alone, besides its equality with the model and the oracles: the output
is a permutation of the rows that pass the predicates (with top-K, of the K
first, and no row left out orders before the last row written), and it is
ordered by normalized key and then row ID.

The self-test ``tb_qae_ref`` needs no design. It checks the model against
hand-worked values (the CRC-32C check value and two published vectors, every
normalization rule, descriptor checks with their details, every join type on a
five-row table, capacity boundaries, counters), against 400 keys normalized
and hashed in Python, and against both oracles on every generated case.

Oracles and cases
-----------------

Case specifications are small JSON files in ``dv/tests/cases``. A case gives
the join type, the key columns, the result format and either explicit rows or
a recipe: table sizes, seed, duplicate distribution (``unique``, ``each:N``,
``uniform``, ``single`` or ``hot:F``), null ratio, probe match ratio, special
doubles and page layout. A case may carry a hand-worked expectation, which
both oracles must reproduce.

A specification with a list of ``ops`` gives one case per join type, named
after the file and the type, and ``per_op`` overrides fields for single
types (semi, anti and NOT IN take format 0, and NOT IN drops its build
nulls). The probe recipe ``segment`` serves the chunked join. It finds the
build side's most frequent key and two more keys with the same hash bits
[31:20] (one also given ``twin_rows`` build rows, one absent from the build),
so all three share one partition at both levels. The probe side then holds
exactly ``segments`` times the bitmap size plus ``extra`` rows in that
partition, with hot-key rows on both sides of every segment boundary, and
``other_rows`` rows of other partitions and ``null_rows`` null keys mixed
in. The bitmap size is the ``--bitmap-rows`` option of the generator (32,768
by default), and the tests take the same figure as ``+bitmap_rows``.

``dv/oracle/gen_cases.py`` writes for each case into ``build/cases/<case>``
the tables (``case.txt``) and the two expected results
(``expected_sqlite.txt``, ``expected_numpy.txt``), and fails when the oracles
disagree with each other or with a hand-worked expectation. It is run from the
repository root.

.. code-block:: sh

   python3 dv/oracle/gen_cases.py --cases dv/tests/cases --out build/cases

The sqlite3 oracle states each join in SQL (``JOIN``, ``NOT EXISTS``, SQL's own
``NOT IN`` and ``UNION ALL`` for the outer joins) over typed values, on tables
first filtered by the predicates as a ``WHERE`` clause, and each sort as
``ORDER BY`` with ``ASC``/``DESC`` and ``NULLS FIRST``/``NULLS LAST`` per
column, then the row ID, and ``LIMIT`` for top-K. For ordering, unsigned
64-bit and ``bytes`` values go in as big-endian blobs. Doubles go
in with -0.0 as 0.0 and every NaN as the text ``'NaN'``, so NaN equals itself
and never equals a number. The NumPy oracle normalizes join keys to 16 bytes by
the specification's rules and joins with ``unique``, ``argsort`` and
``searchsorted``. It evaluates predicates on typed arrays and sorts with
``lexsort`` over per-column ranks from ``unique``, so it shares no key
comparison with the sqlite3 oracle. For sorts the generator also orders the
rows by the specification's 16-byte key encoding and fails when that order
differs from sqlite3's. A case with ``grace`` set ignores its capacity, as a
grace join does. The SV reader
``qae_ref_case`` loads both file kinds.

Join tests
----------

Join tests run in ``tb_qae_top`` through the firmware model on a memory with
200-cycle latency and 10% ready deassertion, rotating over the eight queues.
Each job's completion is compared with the reference model (status, detail,
``rows_in``, ``rows_out``, ``bytes_read``, ``bytes_written`` and the record
multiset) and with both oracle files, and the queue's status registers must
equal the completion. After ``ERR_OUT_OVERFLOW`` the records written must be a
sub-multiset of the expected ones and their count the number that fit, and no
byte outside the output region may change. ``join_<prefix>`` runs every
generated case whose name starts with the prefix.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Cases
   * - ``join_hand``
     - five-row tables worked by hand for all seven join types with null keys
       on both sides, empty build and probe sides, NOT IN with and without a
       null build key, and doubles (-0.0 against +0.0, NaN payloads, infinities)
   * - ``join_cap``
     - capacity one short of the build (table full on the last insert), an
       exact fit, the boundary pair (capacity 5 with rows A A B C D E A, and
       capacity 8 with A A A B C D E F G A), three rows of one key plus five
       keys in eight entries, and null rows that take no entry
   * - ``join_inner``
     - unique keys, duplicates, every key twice, payload types and a payload
       column that is also the key column
   * - ``join_nulls``, ``join_f64``
     - every join type with null keys on two-column keys, and with doubles
       including -0.0, +0.0 and several NaN payloads
   * - ``join_not_in``
     - NOT IN with a normal build, an empty build, a build with a null key and
       NaN keys
   * - ``join_type_i``, ``join_type_u``, ``join_type_f64``, ``join_type_bytes``
     - each integer type, doubles, and bytes keys of widths 1 to 16
   * - ``join_multi``
     - two to four key columns of mixed types filling up to 16 bytes
   * - ``join_outer``, ``join_semi``, ``join_anti``
     - outer, semi and anti joins over duplicate keys with nullable payloads
   * - ``join_out_overflow``
     - output regions of one to three lines for 8-, 16- and 4-byte records
   * - ``join_pages``
     - short pages and forced bit-packed, constant and Rice blocks
   * - ``join_rand_s1`` to ``join_rand_s4``
     - random joins of 1,500 and 2,000 rows on fixed seeds
   * - ``join_single_key_chain``
     - one key on all 32,768 entries (capacity 0), probed by an inner join, and
       emitted by the unmatched scan of a full outer join
   * - ``join_every_key_twice_full``
     - 16,384 keys of two rows each, filling the table exactly
   * - ``join_last_insert_full``
     - 32,769 unique non-null keys among null rows, full on the last insert,
       and the same build less its last row
   * - ``join_random_1`` to ``join_random_4``, ``join_random_large``
     - tables generated in the testbench on fixed seeds, with random join type,
       one to four key columns of any type, nulls, payload types, page sizes
       and block modes, checked against the reference model

Table sizes follow the package's table size, so the reduced build runs the
same tests at 2,048 entries.

Feature tests
-------------

These tests are written against the finished features. The ones whose
feature is not built are listed as known issues with the reason "feature not
built yet" and must pass once the feature is right.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Cases
   * - ``join_width_m1``
     - random joins whose columns of other types than ``bytes`` carry random
       ``width_m1`` values in the job descriptor, the table descriptors and
       the page headers, which must change nothing
   * - ``join_pred``, ``join_predcase``
     - every join type with one to four predicates on both tables, random and
       through both oracles (every operation, nulls, NaN and infinity
       constants, ``bytes`` columns)
   * - ``join_bloom``
     - every join type run with the Bloom filter off and on: both equal the
       model and each other
   * - ``join_grace_2x``, ``join_grace_10x``, ``join_grace_bloom``,
       ``join_gracecase``
     - build sides of 2, 4 and 10 times the capacity for every join type,
       with duplicates, a hot key and nulls, with and without the Bloom
       filter, and through both oracles
   * - ``join_grace_edges``
     - overflow on the last insert for every join type, three null-key build
       rows right after the overflow row under right and full outer, NOT IN
       with a null build key after the full row, before it, and without one
   * - ``join_grace_f64``
     - every join type at capacity 32 on double keys with -0.0, +0.0, NaNs
       of several bit patterns and infinities, through both oracles, so the
       special values go through spill coding and the rehash on reload
   * - ``join_segcase_at``, ``join_segcase_past``, ``join_segcase_many``,
       ``join_segcase_four``
     - chunked joins of every join type at capacity 128 whose hot probe
       partition holds exactly the bitmap size, one row more, and more than
       two bitmaps of rows (three segments), through both oracles. A case
       whose partition does not hold that count for ``+bitmap_rows`` fails.
       ``join_segcase_four`` holds four bitmaps of rows and 52 more (2,100
       rows in five segments on the reduced build), because a wrong step
       from one segment end to the next can still give the right rounds for
       two or three segments.
   * - ``join_grace_hot``
     - as many build rows of one key as the table has entries, at a quarter
       of the table (one partition at each level, then chunks), under inner,
       full outer, semi and anti joins, and under right outer without a
       match, and one row more on the full table. CI runs it on the reduced
       build (2,048 rows at capacity 512), and ``make test-long`` runs
       ``join_grace_hot_full`` with 32,768 rows at capacity 8,192.
   * - ``join_grace_boundary``
     - the boundary pair of the design review for every join type: at
       capacity 8, rows A A A B C D E fill the table with room left in the
       stripe of A, then a new key F and a younger A arrive together, and G
       follows
   * - ``join_grace_scratch``
     - inner, full outer and anti grace joins with a scratch region of
       exactly the level-0 need, and one line less (``ERR_SCRATCH_OVERFLOW``)
   * - ``join_long_bitmap``
     - inner, left and right outer joins over nullable pages of 5,000 to
       12,000 rows, whose bitmap lines past word 64 count twice in
       ``bytes_read``, with the key column also the payload column
   * - ``sort_random``, ``sort_formats``, ``sort_topk``, ``sort_pred``
     - one to four key columns of any type within 16 bytes with per-column
       direction and null placement, all three formats, top-K of 1 to beyond
       the row count, predicates
   * - ``sort_f64``, ``sort_nulls``
     - -0.0 and +0.0 tie and keep input order, every NaN sorts as one value
       above +infinity, and a null in a key column is ordered by its null byte
       under all four direction and placement choices (full records)
   * - ``sort_runs``
     - 24,676 rows, more than three runs, merged
   * - ``sort_oracle``
     - the generated sort cases, including one worked by hand, against
       sqlite3 and NumPy
   * - ``sort_fan_in``
     - runs of 16 and 32 set by ``capacity``: 64 runs in one pass, 65 runs at
       fan-in 64 (two passes), 65 runs at fan-in 8, 5 runs at fan-in 2 and
       132 runs at fan-in 64
   * - ``sort_topk_runs``
     - 300 rows in runs of 16 at fan-in 4: top-K of 1, 5 (below one run), 40
       (across runs), 299, 300 and zero
   * - ``sort_edges``
     - 3,000 rows of three keys in runs of 64 in all three formats
       (stability), one row, exactly one run of 256 and one row more, and
       doubles with -0.0, +0.0, NaN and nulls in runs of 16 under every
       direction and null placement
   * - ``sort_region``
     - run sizes 24, 8, 16,384 and 1,000 (``ERR_REGION``, nothing read or
       written), a run size of 8,192, and scratch regions of exactly the need
       and one line less for one pass and for several
       (``ERR_SCRATCH_OVERFLOW`` before any read or write)

Long tests
----------

Two tests simulate too long for CI and are listed in
``dv/top/long/tests.txt``. ``join_grace_large`` is a full outer grace join of
100,000 build rows (a tenth on one key, 2% nulls) against 40,000 probe rows on
the full table. ``sort_large`` is the sort of the firmware example, 500,000
rows keyed on the i32 column 4 descending with nulls last and then the u64
column 8 of a nine-column table, with (row ID, payload) output. Both wait for
their features, so their run time has not been measured.

Performance tests
-----------------

The performance tests use the same memory setting and check their results
like any join test. A rate counts rows accepted by the hash table
(``key_valid`` and ``key_ready``, times the number of valid lanes of ``key``)
in one phase of ``hash_phase``, divided by the cycles from the first to the
last such transfer. Each prints ``PERF <name> <value> target <op> <value>``
and passes only when its results are correct and the figure meets its target.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Setup
     - Target
   * - ``perf_probe_uniform``
     - 16,384 unique random u64 build keys, every key probed twice, 8-byte
       results
     - probe rate at least 3.6
   * - ``perf_probe_skewed``
     - as uniform, but one key on 10% of the build rows and every distinct key
       probed twice, run after the uniform case
     - probe rate above half the uniform figure
   * - ``perf_build_single``
     - 32,768 build rows of one key, semi join
     - build rate at least 1.8
   * - ``perf_probe_chain``
     - one probe of the key of 32,768 build rows, results per cycle from the
       first output W beat to the last
     - at least 3.6
   * - ``perf_probe_bloom``
     - the uniform setup with the Bloom filter on
     - probe rate at least 3.6
   * - ``perf_part_write``
     - grace join of 65,536 random 8-byte keys with 8-byte payloads, W beats
       over the cycles in which WREADY was offered, during the first run of
       partition writes (the build side's scatter)
     - at least 0.90
   * - ``perf_probe_pages``
     - the uniform setup with every key block bit-packed at 64 bits, pages of
       1 to 4,096 rows drawn at random for each table, and RVALID offered
       whenever a beat is due. The rate is the probe rows over the cycles
       from the first read of the probe key column plus the 200-cycle latency
       to the last W beat of the results, so it includes the decode at the
       start and the result writes at the end. The hash-table rate is printed
       with ``target none``.
     - at least 3.6
   * - ``perf_probe_pages_4095``
     - as ``perf_probe_pages`` with every page 4,095 rows
     - at least 3.6
   * - ``perf_part_write_pages``
     - ``perf_part_write`` with pages of 1 to 4,096 rows, drawn for each
       column on its own
     - at least 0.90
   * - ``perf_part_write_pages_4096``
     - grace join of 32,768 unique random u64 keys with u64 payloads at
       ``capacity`` 4,096 and ``fmt`` 1, and 2,048 probe rows that each equal
       a build key. Bit 63 is set in every key and payload, and every block is
       bit-packed at 64 bits. Every page holds 4,096 rows. The figure is W
       beats over the cycles with WREADY offered, from the first W beat into
       scratch to the last before a gap of more than 150 cycles. The test
       checks that this window is the build side's scatter. It must hold at
       least 8,192 beats (16 bytes of key and payload per row) and at most the
       build regions. The beats after it must lie between 256 (8 bytes of
       key per probe row) and the probe regions, and the first of them must
       come after the first data of the probe table.
     - at least 0.90
   * - ``perf_part_write_pages_4095``, ``perf_part_write_pages_2047``
     - ``perf_part_write_pages_4096`` with every page 4,095 or 2,047 rows,
       which end off a quad boundary
     - at least 0.90
   * - ``perf_part_write_pages_random_1`` to ``_3``
     - ``perf_part_write_pages_4096`` with pages of 1 to 4,096 rows, drawn
       for each column on its own, on three seeds
     - at least 0.90
   * - ``perf_merge_rate``
     - sort of 64 runs of 8,192 random u64 keys, row-ID output, records per
       cycle from the first output W beat to the last. It runs under ``make
       test-long``, and ``perf_merge_64`` measures the merge tree in CI.
     - at least 1.8

The uniform and skewed build rates are printed with ``target none``.

Current results
---------------

All reference model self-tests pass (``ref_features`` included, with the
hand-worked grace partitions, scratch needs, run passes and run sizes of this
release), and the two oracles agree with each other, with every hand-worked
expectation and, for sorts, with the order of the specification's key
encoding on all 128 generated cases. ``ref_cases`` finds the model equal to both oracles on every
case, the cases of predicates, grace joins and sorts included. The qae_axi
unit tests pass on the shared memory model with the figures of the unit
(0.953, 0.918 and 1.000 against 0.90).

The whole suite was then run on the integrated design with ``make test``, at
full size, with random initial state and assertions on. Every system and join
test passes, and so do ``sys_wrr_reset``, ``sys_reserved_bits``,
``join_width_m1`` and ``join_bloom``. The reduced size has not been run. The
figures of that run:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Figure
     - Value
     - Target
   * - uniform probe rate (``perf_probe_uniform``)
     - 3.882
     - at least 3.6
   * - uniform probe rate with the Bloom filter (``perf_probe_bloom``)
     - 3.882
     - at least 3.6
   * - skewed probe rate (``perf_probe_skewed``)
     - 3.491
     - above half the uniform figure (1.951)
   * - probe of a 32,768-row chain (``perf_probe_chain``)
     - 4.001
     - at least 3.6
   * - single-key build rate (``perf_build_single``)
     - 1.994
     - at least 1.8

Grace joins and sorts are wired into the engine, and the README's list of
known issues names the tests that still fail.

With the NOT IN stop rule in the model, the ``tb_qae_ref`` self-tests pass,
and these tests were run on the design and pass: ``join_hand``,
``join_not_in``, ``join_grace_edges`` (12 jobs), ``join_gracecase``,
``join_grace_boundary``, ``join_grace_f64`` and ``join_segcase_at`` (seven
jobs of 125,000 to 192,000 cycles each). ``join_segcase_past`` also passes
with cases generated for a bitmap of 512 rows, which today's engine joins as
ordinary chunked pairs. ``join_segcase_past`` and ``join_segcase_many`` at
32,768 rows were not run, and the rest of the suite was not run again.
