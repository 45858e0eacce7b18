# Marias-QAE

Marias-QAE is a hash-join and sort offload engine for computational-storage
controllers. Firmware places 64-byte job descriptors on eight rings, and the
engine reads column tables from host memory through a 512-bit AXI4 master,
joins them in a 32,768-entry on-chip hash table, writes the results back and
reports each job in a completion ring. It is written in SystemVerilog for one
clock near 360 MHz on ASAP7.

```
             AXI4-Lite                                    AXI4 512-bit
                 |                                             |
             qae_cmd  <---- descriptors, completions ---->  qae_axi
  (rings, WRR, checks, sequencers)                    (read ROB, writer)
                 | phase control                        |         ^
                 v                                      v         |
  qae_pagedec -> qae_filter -> qae_keynorm -> qae_bloom -> qae_hash -> qae_out
                                   |              |          ^
                                   |              |   reload |
                                   |              +-----> qae_part <-> qae_spill
                                   +-> qae_sort (qae_rungen -> runs -> qae_merge) -> qae_out
```

Every unit of the plan is built and wired into `qae_top`. The known issues
below say which features have not yet been seen to pass at the top level.

## What works

- Register slave, eight descriptor rings with weighted round robin,
  descriptor prefetch owned by its queue, descriptor checks, completion ring,
  interrupt, abort, per-queue error isolation and the device fault of a failed
  completion write (qae_cmd). A read of the low word of a 64-bit status value
  holds its high word for the next read, so a value is never torn. After
  every kind of error and after an abort, the completion and status counters
  follow the rules of Counters after an error in `doc/interface.rst`, and
  ROWS_OUT counts the records that the job's write bursts carried.
- AXI4 read engine with up to 64 outstanding 256-byte bursts, out-of-order
  and interleaved responses, a reorder buffer, 4 KB splits, SLVERR and DECERR
  reports, the write engine and byte counters that are exact in every cycle
  (qae_axi).
- Column page decoding of bit-packed, constant and DPCM plus Rice blocks with
  null bitmaps, and up to nine columns per table (qae_pagedec). Each of the
  two decode lanes keeps a 19-word window that moves by whole words with a
  bit offset, in which the payloads of its blocks lie end to end. It takes
  payload lines from a 16-line RAM and decodes four values per cycle from
  either coding. The value store of each column reads its next quad ahead of
  the beat, and a quad that does not fit its head ring yet waits in a hold
  register, so a column keeps four values per cycle across page ends whose
  value counts are not multiples of four. A column may run 20 quads ahead of
  the rows, one lane's worth. The null bitmap buffer is 40.5 Kbit.
- Up to four column predicates per table with SQL null rules, compacted into
  full beats at four rows per cycle (qae_filter).
- Order-preserving key normalization of one to four columns (integers,
  doubles with -0.0 and NaN rules, fixed-width bytes) and CRC-32C hashing
  (qae_keynorm).
- A 256 Kbit blocked Bloom filter with three bit positions per key, set at
  build and tested before probe. A rejected probe row is emitted at once as
  unmatched or dropped, as its join type says (qae_bloom).
- The hash table with duplicate stripes, two inserts or four probes per
  cycle, an exact capacity boundary, a probe reorder buffer, match bits, the
  scan for outer joins, and stripes that link to the four before them so a
  long chain streams four results per cycle. An occupancy bit per directory
  row lets the clear and the scan visit only rows that can hold a
  key, so an empty table clears in 2 cycles and scans in 4 (qae_hash). The
  insert window compares 32-bit hashes and confirms a candidate on the full
  key, and a probe or scan walk runs in one of two lanes fixed by its
  reorder-buffer slot. The write sets of the commit reach the entry banks
  through registers, and the walk keys sit in one RAM per lane.
- Join result records in all three formats, and sorted records in all three
  sort formats (qae_out).
- The spill encoder with exact option choice over each group of 16 from
  eight candidate options per field, a packer that compacts the coded words
  into beats with a word-level output shifter and holds each partition's
  tail, and a reload decoder whose three page decoder lanes take the blocks
  that carry payload words, while blocks of depth zero are filled without a
  lane (qae_spill). A reload of one 8-byte key column runs at 3.893 records
  per cycle and one of four coded fields at 2.174, which is as fast as the
  table inserts them (doc/spill.rst). Then the histogram,
  region allocation, 64-way scatter and write-combining buffers of grace
  partitioning (qae_part). When the table fills, the grace sequencer in
  qae_cmd clears the table, partitions the build table and the probe table
  into 64 pairs and joins runs of pairs that fit together as one batch, with
  a second level for a build partition that overflows again and a chunked
  join for one that still does not fit. The chunked join keeps a probe match
  bitmap of 32,768 rows and runs a larger probe partition in segments of
  that size, so no size of either side ends the job (doc/part.rst).
- Sorts: qae_rungen sorts blocks of 16 with a streaming bitonic network of
  ten compare-exchange stages at two records per cycle and merges them into
  runs in level buffers built from banks of one-port RAM, with one merge
  node per level that stays open across pairs of sequences. qae_sort merges
  up to 64 runs per pass with qae_merge, whose runs draw their prefetch
  lines from one shared pool of 1,024 lines, runs extra passes through
  scratch memory when there are more runs, and stops early for top-K
  (doc/rungen.rst, doc/sort.rst).
- Clock gates in front of qae_sort and qae_spill, which shut their clocks
  for whole jobs in which they have nothing to do (Clock gating in
  doc/architecture.rst). The gates and their enables sit in qae_top_gates.
  With `+ram_noise_own`, which gives every RAM model a noise generator of its
  own, a gated run and a run with the enables forced high give the same value
  on every engine port in every cycle (`sort_random` on the landed tree,
  `join_inner` and `join_grace_2x` before this release's unit reworks were
  merged).

The joins run end to end in memory, with the Bloom filter and with
predicates: inner, left, right and full outer, semi, anti and NOT IN. Sorts
run end to end with one to four key columns, descending columns, null
placement, predicates, top-K and all three output formats, in one pass or in
several. Grace joins of build sides of two and ten times the table size at a
small capacity pass for every join type (`join_grace_2x`, `join_grace_10x`),
with the Bloom filter (`join_grace_bloom`), at the scratch limits
(`join_grace_scratch`), against both oracles (`join_gracecase`), with the
boundary cases of the design review (`join_grace_boundary`), with the
stops and edges of the partitioning note (`join_grace_edges`), on -0.0,
+0.0 and NaN keys (`join_grace_f64`), and with one key of 32,768 build rows
and more, which takes the chunked join (`join_grace_hot`). Probe partitions
of one, two and three segments are joined on the reduced build, whose
segments hold 512 rows (`join_segcase_at`, `join_segcase_past`,
`join_segcase_many`), and the same cases at the full size run under
`make test-long`. With `scratch_lines` zero, a NOT IN join whose build side
fills the table ends with `ERR_TABLE_FULL`, wherever its null build key lies
(`join_notin_full`). An abort in the histogram, either scatter or the reload of a grace join,
and SLVERR or DECERR on its scratch writes and reloads, end the job by the
error sequence with the counters of a stopped job, and the next job on the
queue is correct (`sys_part_abort`, `sys_part_write_err`). The
specification is `doc/interface.rst`, and `doc/architecture.rst` explains the
design.

## Running the tests

```
make test      # every self-checking test, with assertions on and coverage counters
make coverage  # the same run as make test
make lint      # Verilator -Wall and slang on each shipped build
make elab      # Yosys elaboration: latches, loops, undriven and multiply driven nets
make perf      # the performance tests alone
make test-long # tests too long for CI (dv/top/long/long_tests.txt)
make elab-long # elaboration of the builds too large for CI (rtl/elab_long.txt)
```

The tools are Verilator 5.052, slang, Verible, Yosys with read_slang and
Python 3 with NumPy. `.ci/run` runs `make test` from a fresh clone, which
gives both the test results and the coverage figures, and beside it elab,
lint, `make formal` and every row of the mutant table (`make mutants-ci`),
one after another. The test run writes each result as its test ends, and the
mutant run takes those results as its results on the unchanged tree. Its
copies use the coverage counters and flags of the test builds, so every
unchanged object comes from the compiler cache. One jobserver with a slot per core that the run may use serves the
whole run: the test builds and runs, the mutant copies and the proofs take
their slots from it, so `taskset -c 0,1 .ci/run` runs two jobs at a time.
Lint and elab run one job per core they may use. A test's time limit
(`timeout=` in `tests.txt`, 300 s unless given) counts CPU seconds, with a
wall-clock limit eight times as long, so a loaded or small machine gives a
test the same limit as an idle one. A test that runs out of its limit fails,
and in a mutant run it is not a kill.

Most top-level tests run on `dv/top/tb_qae_top_reduced.f`, the engine
testbench at the reduced sizes of `qae_pkg` (2,048 table entries,
1,024-record runs, an 8-way merge tree, a 16 Kbit Bloom filter, 16 read slots
and a 512-row probe match bitmap). The full build keeps the tests that need
the full sizes: the performance tests, `join_single_key_chain`,
`join_every_key_twice_full`, `join_last_insert_full`, `join_grace_large`,
`join_random_large` and `join_long_bitmap` (build sides larger than the
reduced table), `sort_fan_in` (the 64-way tree), and `sort_edges`,
`sort_region`, `sort_oracle`, `sys_reserved_bits`, `sys_cpl_order`,
`sys_run_err` and `sys_merge_abort`, whose jobs or model counts assume the
full table, run size or tree. A test moves between the two by naming the
other list in `tests.txt`. The reduced model is still about 120 MB of C++
(119.8 MB with coverage counters in the CI run), because the spill coder,
qae_rungen and the page decoder do not shrink with the size set.

The segment cases of the chunked join run on the reduced build
(`join_segcase_at`, `join_segcase_past` and `join_segcase_many`), where their
probe partitions of 512, 513 and 1,031 rows take one, two and three segments.
`make cases` writes their cases for the 512-row bitmap into
`build/cases_reduced` (`gen_cases.py --bitmap-rows 512 --table-entries 2048`)
beside the full set in `build/cases`. The hot key of the chunked join runs
in CI as `join_grace_hot` with 2,048 rows of one key at a capacity of 512 on
the reduced build.

These tests run only under `make test-long`, because each takes longer than
CI can give it. CI keeps their paths at smaller sizes, and `perf_merge_64`
keeps the merge rate.

| Test | Last result |
| --- | --- |
| `sort_large` (500,000 rows, the two-column key of the firmware example) | passed in 668 s, 563,448 cycles |
| `join_grace_hot_full` (32,768 rows of one key and more) | passed in 862 s (575.7 s of CPU, 783,736 cycles), with the clock gates of qae_sort and qae_spill and the spill packer that holds tails |
| `perf_merge_rate` (64-way merge of 8,192-record runs through the engine) | 1.997 records per cycle (786 s, 550.0 s of CPU) |
| `join_segcase_at_full`, `join_segcase_past_full`, `join_segcase_many_full` | 20 to 40 minutes each; only the case of one segment exactly has passed, on the engine before the segment change |

Verilator inlines a module task into the initial block that calls it, so a
testbench with many tests ends in one C++ coroutine of several megabytes, and
g++ time grows faster than its size. The tests of `tb_qae_top` are therefore
methods of one class in the testbench, which Verilator emits as C++ functions
of their own. `scripts/run_tests.py` compiles a generated file holding more
than 256 KB of coroutine at -O0, as Verilator does its slow-path files, while
the RTL logic stays at -Os, and it cuts every generated function at 3,000
statements (`--output-split-cfuncs 3000`), because g++ at -Os spent more
than 780 s of CPU on one 2.6 MB function of the engine model. The largest
build compiles its biggest files first, long tests start first, and all
objects go through ccache (which `.ci/run` installs) in `build/ccache`.
`builds.tsv` and `results.tsv` in `build/test` give the time of every build
and test, and the run ends with its wall time and its CPU time.

A group of tests is one bit of the `QAE_TEST_GROUPS` define, and `tests.txt`
names the list of each test's group where a testbench has groups. Lists with
the same contents share one build, so every group list of `tb_qae_top`, which
names the full list, leads to the same full build.

A clean-clone run of `.ci/run` on the tree of two releases ago, pinned to two
cores (`taskset -c 0,1`, empty HOME, other builds on the remaining six
cores), took 77 minutes 54 seconds and 8,190 s of CPU, within the limit of
100 minutes on two cores. Its test run ended after 75 minutes, and it gave
379 passed, 0 failed and 3 known failures, with lint, elab and `make formal`
clean, and 91 mutant rows with 0 not killed.

A clean-clone run of this release's tree on 8 cores (empty HOME) took 36
minutes 47 seconds and 16,189 s of CPU, with a peak of 4.4 GB in one process.
It gave 399 passed, 0 failed and 3 known failures, with one unexpected pass
(`perf_hash_chain`), lint, elab and `make formal` clean, 99.2% of lines
(5,811 of 5,858) and branches (4,585 of 4,624), 494 of 503 cover points, and
91 mutant rows: 77 killed, 1 waived, 7 proved equivalent, 1 proof not run in
CI, 5 pending and 0 not killed (1,392 s of wall time, 5,143 s of CPU). A
synthesis ran beside it for its first 12 minutes. After the run, one cover
point of the value store that the final lead makes unreachable (a held quad
whose entry is written again) became the assertion `held_entry_free_a`, and
the page decoder unit tests and five engine tests were run again.

A clean-clone run of the final tree pinned to two cores (`taskset -c 0,1`,
empty HOME, nothing else running) passed in 1 hour 59 minutes 27 seconds and
12,524 s of CPU: 3,808 s in builds, 4,088 s in tests and 3,706 s in the
mutant run, with the same results and 494 of 502 cover points. That is over
the limit of 100 minutes on two cores (known issues). The six new partition
write tests take about 330 s of it.

`make sim-rate` measures the engine model on `join_inner`, `join_grace_2x`
and `sort_random` of the reduced build without coverage counters, one test
at a time, the fastest of three runs by CPU time (Simulation rate in
`doc/verification.rst`). Before the last release's area round it gave 5,538
cycles per CPU second over the three (7,196, 6,012 and 4,752), at a load
average of about 21 on 8 cores, and after it 5,329 (6,350, 5,432 and 4,939)
at a load average of about 15, so the smaller units did not make the model
faster. `doc/architecture.rst` compares three
tests with the gates working and forced open.

## Coverage

`make coverage` builds the tests in `build/coverage/test` with Verilator's
line coverage (`--coverage-line`, which also gives the branch points of each
`if` and `case`) and the cover points of the RTL and the testbench
(`--coverage-user`), runs them, merges their data with `verilator_coverage`
and writes `build/coverage/summary.txt`. It gives the line and branch figures
of every RTL unit (the folders of `rtl/`) and of the whole RTL, and then
every cover point of `rtl/` and `dv/` by name as hit or missed. A cover
property is named by its label, and a covergroup bin by its group, coverpoint
and bin. A point written in the sources that no test build reached is listed
as missed too. A line counts once, and a branch or cover point once per source
line and name, so a point in a module with many instances is covered when any
instance reaches it. Testbench files are left out of the line and branch
figures, and no RTL line or branch is excluded. Cover points that no test can
reach are listed with their reason in `dv/coverage/exclusions.txt`, and the
summary reports them as excluded. In a run of every test, an exclusion that
names no point fails the run. The run fails when a figure
cannot be produced (no data, a passing test without data, a tool error or an
unreadable data line), while a figure under 90% is printed and the run goes
on. `TESTS` selects tests as for `make test`.

The clean-clone run of this release on 8 cores (see Running the tests) gave
99.2% of the RTL's lines (5,807 of 5,851) and 99.2% of its branches (4,570
of 4,608)
over the tests that passed, and 493 of the 501 cover points, with 6 excluded
and 2 missed. Every unit is at 94.6% of lines or more (qae_filter is the
lowest). The `+ram_noise_own` generator of the RAM models (`qae_ram_noise`)
now runs in `lib_ram_1p_noise_own` and `lib_ram_1r1w_noise_own`, which check
that the models scramble their read data after a read, and the library is
at 100.0% of lines and 96.3% of branches. Verilator counts one line per
statement block, so these totals are coarse. The bit depths and Rice
parameters of spilled blocks are reached in the qae_spill unit testbench
(`spill_cover_options`), which counts the same points as the engine
testbench. The excluded points are the read-data stalls of qae_pagedec,
qae_spill and qae_sort and the stalls of the AXI R and B channels, whose
readies the engine never drops, and Rice parameter 63 of a spilled field,
which never codes shorter than 64-bit packing and loses the tie. Five points
missed two releases ago are reached by tests written for them from
the specification: `sys_tail_race` (`regs_tail_meets_head`),
`sys_page_depth` (`cp_page_depth_54`), `sys_grace_write_stall`
(`cp_stall_route_emit`), `sys_sort_out_stall` (`cp_stall_sort_out`) and
`sys_spill_code_stall` (`cp_stall_spill_code`). The missed points are `Full`
of the output line queue, which three more attempts at joins and sorts did
not reach because the intake keeps room for three lines in flight, and
`PoolHalfEmpty` of the new merge prefetch pool. Bit depth 54 of a page
block is reached in `join_page_codes` only on some data, because Rice can
win such a block, which is why `sys_page_depth` writes it bit-packed.

The counters are compiled into the test builds themselves, so CI builds
everything once. On the library testbench they made the C++ 40% larger
(4.1 to 5.8 MB) and the tests 11% slower. Two warnings appear only with the
counters and are waived in the coverage builds (see `scripts/run_tests.py`).

`make synth` (full size, or one unit with `SYNTH_TOP`) and `make pnr`
(reduced size) need the OpenROAD flow in `FLOW_HOME` and run outside CI.
`make synth` maps a unit again when a file of its hierarchy, a package, the
library or the flow configuration changes, and a run that fails or is
stopped leaves no `summary.txt`.
`doc/timing.rst` gives the unit results.

## Measured results

Each figure was measured with the memory model at 200-cycle latency and 10%
random deassertion of every ready it drives, unless the test says otherwise.
The unit figures come from unit testbenches, the engine figures from
`qae_top` driven by the firmware model.

| Figure | Measured | Target | Test (make target) |
| --- | --- | --- | --- |
| uniform probe rate, engine | 3.669 probes per cycle (3.693 in the last release, the same store cycle for cycle on 4,096-row pages, which seeds 201 to 205 spread over 3.669 to 3.708; 3.871 before the hash area rework) | at least 3.6 | `perf_probe_uniform` (`make perf`) |
| uniform probe rate with the Bloom filter on, engine | 3.698 probes per cycle | at least 3.6 | `perf_probe_bloom` (`make perf`) |
| skewed probe rate, engine | 3.409 probes per cycle (uniform in the same run 3.676) | above half the uniform figure | `perf_probe_skewed` (`make perf`) |
| probe of one key with 32,768 build rows, engine | 4.001 results per cycle after the first | at least 3.6 | `perf_probe_chain` (`make perf`) |
| single-key build, engine | 1.979 rows per cycle | 2 inserts per cycle (test checks 1.8) | `perf_build_single` (`make perf`) |
| partition writes of a grace join, engine | 0.967 of cycles with WREADY (0.936 in the last release) | at least 0.90 | `perf_part_write` (`make perf`) |
| uniform probe rate, engine, pages of 1 to 4,096 rows, from the first probe line due to the last result beat | 3.687 probes per cycle (3.671 in the last release) | at least 3.6 | `perf_probe_pages` (`make perf`) |
| the same with every page 4,095 rows | 3.644 probes per cycle (3.674 in the last release) | at least 3.6 | `perf_probe_pages_4095` (`make perf`) |
| partition writes of a grace join, engine, pages of 1 to 4,096 rows | 0.963 of cycles with WREADY (0.903 in the last release) | at least 0.90 | `perf_part_write_pages` (`make perf`) |
| partition writes of a grace join of 32,768 build rows at capacity 4,096, engine, every page 4,096, 4,095 and 2,047 rows, and pages of 1 to 4,096 rows on three seeds | 0.955, 0.945, 0.948, and 0.957, 0.947 and 0.947 of cycles with WREADY (0.933, 0.894, 0.894, and 0.909, 0.896 and 0.889 on the last release's design) | at least 0.90 | `perf_part_write_pages_4096`, `_4095`, `_2047`, `_random_1` to `_3` (`make perf`) |
| 64-way merge of random runs, row-ID output, engine | 1.976 records per cycle with the prefetch pool (1.997 with the rings before it), with RVALID offered on every cycle | at least 1.8 | `perf_merge_rate` (`make test-long`, run on the pool before its last change, which keeps the logic) |
| 64-way merge of random runs, row-ID output, qae_merge through qae_axi | 1.779 records per cycle on seed 12 in the CI run with the prefetch pool, 1.797 to 1.799 with the rings before it | at least 1.8 (missed, known issue) | `perf_merge_axi` (`make perf`) |
| merge of ordered input, 64 runs lying one above the other and 64 runs taking turns in streaks of 50 keys, engine | 0.488 and 0.139 records per cycle in the CI run with the prefetch pool (0.142 and 0.193 with the rings before it) | at least 0.9 (missed, known issue) | `perf_merge_ordered` (`make perf`) |
| AXI read, one stream | 0.953 of 64 B per cycle | at least 0.90 | `perf_axi_rd_single` (`make perf`) |
| AXI read, 64 streams | 0.940 of 64 B per cycle | at least 0.90 | `perf_axi_rd_64streams` (`make perf`) |
| AXI write | 1.000 of cycles with WREADY | at least 0.90 | `perf_axi_wr` (`make perf`) |
| page decode, one u64 column | 3.915 rows per cycle | at least 3.6 | `perf_pagedec_1col` (`make perf`) |
| page decode, one u64 column of Rice blocks | 3.914 rows per cycle | at least 3.6 | `perf_pagedec_rice1` (`make perf`) |
| page decode, two columns | 3.906 rows per cycle (3.760 in the last release) | at least 3.6 | `perf_pagedec_2col` (`make perf`) |
| page decode, one u64 column, pages of 4,095 rows and of 1 to 4,096 rows, without and with 30% nulls | 3.895, 3.720, 3.891 and 3.767 rows per cycle (2.252 on the first before the read ahead of the last release) | the rows over 4 plus page and bitmap overheads (3.867, 3.646, 3.850 and 3.628) | `perf_pagedec_pages` (`make perf`) |
| one value store alone, pages of 4,095 values, blocks of 15, 13, 3 and 16 values, and pages with 30% null rows | 3.998, 3.615 and 3.999 values per cycle (2.285, 2.292 and 3.297 before) | 3.9, 3.5 (one quad write per cycle caps it at 3.615) and 3.9 | `perf_pagedec_store_pages`, `_blocks`, `_nulls` (`make perf`) |
| filter, 50% selectivity | 4.000 input rows per cycle, output beats full | at least 3.6 | `perf_filter_rate` (`make perf`) |
| result writer, 16-byte records | 3.982 results per cycle | at least 3.6 | `perf_out_rate` (`make perf`) |
| partition writes, 8-byte keys and payloads, qae_part with qae_spill | 0.964 of cycles with WREADY (one-column side 0.556 in the unit run of the packer) | at least 0.90 | `perf_part_scatter_spill` (`make perf`) |
| 64-way merge of 8,192-record runs, qae_merge alone | 1.878 records per cycle | at least 1.8 | `perf_merge_64` (`make perf`) |
| sort input taken by qae_rungen alone, run write ready held high | 2.000 records per cycle | 2 | `perf_rungen` (`make perf`) |
| spill encoder and packer, runs of one partition | 3.650 records per cycle | at least 3.6 | `perf_spill_pack` (`make perf`) |
| spill encoder and packer, every group to another partition | 3.615 records per cycle | at least 3.6 | `perf_spill_pack_scatter` (`make perf`) |
| spill reload, random 8-byte keys | 3.893 records per cycle | at least 3.6 | `perf_spill_reload` (`make perf`) |
| spill reload, one 8-byte key column | 3.894 records per cycle | at least 3.6 | `perf_spill_reload_key` (`make perf`) |
| spill reload, four coded fields | 2.174 records per cycle | at least 2, the insert rate of the table | `perf_spill_reload_wide` (`make perf`) |
| sort input taken by qae_rungen alone, descending keys | 1.986 records per cycle | 2 (missed, known issue) | `perf_rungen_sorted` (`make perf`) |
| worst slack at 2,780 ps, ASAP7 slow corner, before placement, engine without qae_hash, qae_spill, qae_merge and qae_rungen | -230.2 ps (343 endpoints in the qae_pagedec lanes, measured before the lane change of `doc/timing.rst`) | at least 0 (missed) | `make -j2 synth SYNTH_SKIP="qae_hash qae_spill qae_merge qae_rungen"` (outside CI) |
| clock gate enables, qae_top_gates alone, before placement | +1,803.3 ps setup at the enable pin of the gate cell (slow corner), +166.6 ps hold (fast corner) | at least 0 | `make synth SYNTH_TOP=qae_top_gates` (outside CI) |

The AXI, page decode, filter, result writer, unit partition, qae_merge,
qae_rungen and spill figures are unit measurements. The unit partition
figure uses qae_axi and the shared memory model, and the qae_merge figure a
memory model at the read client port with 5% gaps in read data. The engine
tests' memory model also offers RVALID and BVALID on only 90% of cycles, which
is more than the targets ask. For the merge that alone caps the read side at
0.9 lines, or 1.8 records, per cycle, so `perf_merge_rate` offers RVALID on
every cycle and keeps the 10% ready deassertion. The merge through qae_axi in
its own testbench keeps the 90% RVALID and reached 1.797 to 1.800 with the
fixed prefetch rings and 1.779 with the pool (`perf_merge_axi`, known
issue). The one-column partition figure is bounded by the four-row
path, as the architecture notes.

## Area

The plan gives every large unit a budget of standard cells at full size as
`make synth` maps them, macros excluded (Area, in the architecture plan).
The last three releases reworked the five units that were over it, each in two
rounds or more, and this release changed only the value stores of qae_pagedec. Each figure comes from a synthesis of the unit alone at full
size, before placement, outside CI. Every unit now meets the clock alone,
and none of the five is within its budget.

| Unit | Budget | Before the rework | Earlier round | Now | Worst slack at 2,780 ps | Run |
| --- | --- | --- | --- | --- | --- | --- |
| qae_pagedec | 250,000 | 1,222,021 | 750,951 (with its eight-line FIFOs), then 545,468 and 547,441 in the last two releases | 574,817 (value stores of 16,400 cells with their hold registers and 32 quads) | +77.4 ps | `make synth SYNTH_TOP=qae_pagedec` |
| qae_spill | 600,000 | about 2.7 million | 1,415,292 (first whole-unit mapping, this release, not timed) | 855,119 (three lanes of 54,462 cells of their own) | +120.6 ps | `make synth SYNTH_TOP=qae_spill` |
| qae_hash | 800,000 | 1,354,949 | 1,135,632 (-1,107.9 ps) | 883,403 | +125.0 ps | `make synth SYNTH_TOP=qae_hash` |
| qae_rungen | 600,000 | 1,944,013 | 1,593,340 (with the merge node of the last release, synthesized this release) | 1,079,249 | +506.2 ps | `make synth SYNTH_TOP=qae_rungen` |
| qae_merge | 600,000 | 1,170,545 | 815,236 (-155.6 ps) | 1,026,188 (the prefetch pool takes 231,586) | +234.0 ps | `make synth SYNTH_TOP=qae_merge` |

The five units together are 4,391,220 standard cells, against 2,850,000 in
their budgets. `doc/timing.rst` gives the flops, macros and areas of each
run and the cells by module.

## Known issues

| Issue | Reason |
| --- | --- |
| The segment cases of the chunked join run in CI on the reduced build, with 512-row segments (`join_segcase_at`, `join_segcase_past`, `join_segcase_many`, all passed). At the full size they take 20 to 40 minutes each and run under `make test-long`, where only the case of one segment exactly has passed, on the engine before the segment change. | CI time |
| A chunked pair reads its build partition once per chunk and segment, and every bitmap pass reads the whole probe partition, because the spill reload cannot start inside a partition. `bytes_read` of a grace join is only bounded from below by the specification, so the reload count is not checked. | the coded size of a partition is not specified |
| The 64-way merge through qae_axi in its own testbench (`perf_merge_axi`, seed 12) measured 1.782 records per cycle with the shared prefetch pool of this release, against 1.797 to 1.799 with the fixed rings before it, with RVALID offered on 90% of cycles. With the pool the memory model had no read due on 3,790 cycles after the first W beat, against about 210 with the rings, and the cause has not been found. The engine figure with RVALID on every cycle is 1.976 with the pool (`perf_merge_rate`, `make test-long`), and the unit figure 1.877 (`perf_merge_64`). | the 90% RVALID of that memory model allows exactly 1.8, and the pool's read gaps are not explained |
| qae_rungen takes sort input at 2.000 records per cycle (`perf_rungen`) with the run write ready held high, and at 1.456 from start to done with write ready low on 10% of cycles, which can never reach 2 because a two-record write port under that backpressure carries at most 1.8. The test has no margin: one stall cycle fails it. Descending keys are taken at 1.986 (`perf_rungen_sorted`, new, on the known list), the same with the one streaming node per level of this release as with the two nodes before it, because the last pick of a pair waits for the other side's next head. The level buffers are banks of one-port RAM with rows of two words, whose macros take about 199,900 µm² against 88,700 µm² of the register files before, because one-port macros hold fewer bits per area and the small levels fill only part of theirs. The streaming mode of the merge node is checked by its assertions in simulation only, because the node proofs of `make formal` run the node without it. | the read-address net of 136 register-file macros failed the clock, and the one-port banks meet it with +506.2 ps |
| Ordered input merges at 0.488 records per cycle when each of 64 runs lies above the last and at 0.139 when runs take turns in streaks of 50 keys (`perf_merge_ordered`, engine, this release's CI run, on the known list), against 0.9, and gave 0.487 and 0.114 in the last release's CI run. The shared prefetch pool of `doc/sort.rst` is built (1,024 lines in blocks of four, one guaranteed block per run, the rest to the run whose fetched keys reach least far), and it took the first case from 0.142 but left the second below its old 0.193. The merge tree alone passes a lone run at 0.94 records per cycle, and the unit testbench reaches 0.80 to 0.89 on stacked runs. The results are correct. | runs fetch past the end of a streak before their keys show it and hold those blocks until their next turn, which is the suspect, not shown |
| `make synth` builds the engine from units synthesized one at a time and times the linked netlist at the slow corner (`doc/timing.rst`). The last linked run (-230.2 ps, 343 endpoints in the qae_pagedec lanes) had qae_hash, qae_spill, qae_merge and qae_rungen as black boxes and came before the lane changes of the last three releases, and it has not been run again. Each of the five reworked units now meets the clock alone (Area section), including qae_hash (+125.0 ps, with the write-set bank ports in registers) and qae_merge (+234.0 ps, every prefetch RAM address and enable from a register). The figures come before placement. | the full-size runs take up to an hour and up to 9.3 GB each, and this machine ran them beside the test builds |
| Every unit reworked for area is still over its budget after its second attempt or more (Area section), so each miss is listed here with its best figure. qae_pagedec (four attempts) is 574,817 cells: the two lanes 251,663 in the last release, nine value stores 147,600 (22,700 of them the hold registers of this release), fetch and refetch 46,194, parser 45,466; its next cut, a row assembler that reads banked value RAMs, is outlined in the page decoder note and not built. qae_spill (two) is 855,119: packer 121,406, code stage 136,562, cost pipelines 69,498, three lanes of 54,462 of their own, rest of the decoder about 94,000; the value stores of the decoder could move into RAM, designed and not built. qae_hash (two) is 883,403: walk lanes 230,379, reorder buffer 158,205, insert path 153,617, group FIFOs 110,704. qae_rungen (two) is 1,079,249: nine level nodes 517,783 (their windows 392,832), level buffers 262,278 (write queues 141,179); smaller node windows and shorter write queues each cost `perf_rungen` its 2.000. qae_merge (two for area, then the prefetch pool) is 1,026,188, of which the pool 231,586 and the windows of the 60 one-pick nodes about 424,000; the unit grew by 210,952 with the pool, more than its own modules explain, and the rest was not traced. | the designs of further cuts are not made, or did not keep the rates |
| Several units keep large state in flops: the key windows of the 63 merge nodes of qae_merge (59.5 Kbit), the windows of the 18 nodes of qae_rungen, the compare signatures of the qae_hash insert window, the bit windows of the page decode lanes and the spill field queues. The one-record merge nodes still shift their windows. Every flop array over 4,096 bits has its reason beside it in the RTL, and the qae_spill arrays are listed in `doc/spill.rst`. | the windows are read at several positions per cycle |
| The unit test `perf_hash_chain` drops the result ready on 10% of cycles, which caps it at about 3.6 results per cycle. It measured 3.594 in the last release's run and 3.623 in this release's, where it passed unexpectedly, and it stays on the known list, because its margin depends on the random ready pattern. | the engine figure `perf_probe_chain` (4.001) is the one that counts |
| The list of check 6 does not say that the payload column is a column of the build table, and nothing says what a probe-side predicate does in a sort, which reads no probe table. | found while check 6 was mended, and not yet changed |
| The Bloom filter keeps a key's three bits in one 64-bit word. Its false-positive rate at 32,768 keys is 0.0373 (`bloom_false_positives`), against 0.0306 for an unblocked filter of the same size and 0.0370 for the blocked one, which the test checks. | one access per row and bank |
| The flattened Yosys check of the reduced engine (`reduced`) runs only under `make elab-long`, outside CI. It passed there in 348 s with 4.7 GB. The full engine (`full`, 464 s), qae_rungen and qae_merge now elaborate in CI, since the merge nodes of both keep their windows in packed arrays, where the unpacked windows had made Yosys build memories with hundreds of ports. | it repeats the check of the full engine at smaller sizes |
| `.ci/run` from a clean clone of this release's tree took 1 hour 59 minutes 27 seconds on two cores and 12,524 s of CPU (3,808 s in builds, 4,088 s in tests, 3,706 s in the mutant run), over the limit of 100 minutes and just under the two hours past which a run never lands. The tree of two releases ago took 77 minutes 54 seconds and 8,190 s of CPU on two cores in an earlier session, and this release adds about 330 s of tests. How much of the rest comes from the changes of the last two releases and how much from the machine was not measured (an equivalence proof that took 27 s of CPU when it was written took 32 s alone today). On 8 cores the run takes 37 minutes. | the engine model simulates at about 5,300 to 5,500 cycles per CPU second (`make sim-rate`), every mutant copy rebuilds its testbench, and the two engine builds take about 1,600 s of CPU in a clean clone |
| `make pnr` takes the units of the reduced engine one at a time, because the engine is past 40,000 cells, and `syn/check_pnr.py` fails a unit on a missing report, an unrouted net, a router DRC violation or negative slack. qae_grace_emit passed it (15,412 cells, setup and hold slack +820.7 and +30.8 ps at the slow corner, +962.8 and +46.0 ps at the fast one, 192 minutes, `make pnr PNR_TOP=qae_grace_emit`), and `make gate-reset` passed on its routed netlist, before the port delays were taken from the clock at a flop of the unit. With port delays from the clock port, qae_grace_route failed hold on every input after clock tree synthesis. With the new delays it reached detailed routing with +291.2 ps setup and +47.3 ps hold slack after global routing, and detailed routing had not ended when this was written. No other unit has been placed, and the reduced engine netlist has not been simulated. This release started the layout of qae_grace_route again and stopped it in detailed routing after 45 minutes, at 8.5 GB, to leave memory for the syntheses of the reworked units. | detailed routing takes hours and several GB per unit on this machine |
| The merge nodes have bounded proofs with one-bit keys and two-record runs: one tree node at depth 12, the four-run tree at depth 13 and the run generator node at depth 12, all three now in `make formal` (33 s, 79 s and 34 s in the last runs). The hash reorder buffer takes its slot count as a parameter and is checked at 32 slots: its cover proof runs in `make formal`, and `make formal-faults` catches both of its planted faults. On the second hash area round its progress proof closed by k-induction in 676.1 s and its order proof in 654.2 s (undecided at 900 s before), both under `make formal-long`, and its slot proof was not run. Every partition buffer property is now proved by k-induction: buffer ownership, record rows and word placement take 35 s, 14 s and about 100 to 120 s of CPU alone, and their 17 planted faults are caught (`doc/formal.rst`). | the hash reorder buffer proofs take over ten minutes each, and pdr and k-induction did not close the merge node within 20 minutes |
| `make mutants-ci` runs every row of the mutant table in CI, unit and top-level rows alike, and ends with the count of every outcome. The proofs of M008, M022, M026, M035, M047, M052 and M079 are Yosys equivalence runs of 1 to 202 s of CPU and run in CI. M029 is proved by an eqy run of about 22 minutes of CPU, which CI prints as "proof not run in CI". M018 is the one waived row. Five rows are open and wait in `dv/mutants/pending.txt` with their reasons: M050 (synthetic flag of an empty walk group) changes only result lanes whose valid bit is clear and needs walk lane invariants that the Yosys induction does not carry, M055 (one cycle between refetch requests) changes only read timing, which the specification does not state, M061 (a branch condition of the qae_rungen level output) survived every qae_rungen test on the level buffers, M085 (remainders of qae_spill_pack set in a flush) is most likely equivalent but its proof has not finished, and M094 (the merge pool's pick valid for one cycle after a clear, new) survived the 13 qae_merge unit tests, and its run against three top-level tests was stopped unfinished. M066 and M076 left the table because the second area round removed their lines, and a sixth draw added M087 to M100 (`doc/mutants.rst`). | more than two rows are left after this release's attempts |
| Rows whose keys differ but share one 32-bit hash build one at a time in qae_hash, down to 0.012 rows per cycle when every row of a build shares one hash (`hash_v_same_hash`), because a row whose signature candidate holds another key walks only once every older row is written. Random keys meet this about once in 2^32 / 64 rows. The skewed probe rate of the full-size hash unit testbench, which fell from 3.980 to 3.447 when the lane dispatch was registered, is 3.757 after the second area round (`hash_v_full_rate`). Stall counts show that it was lost to a full reorder buffer, not to the lanes, and why the dispatch register fills the buffer was not measured. The figure also moves with the testbench's data by at least 0.24 probes per cycle: with `+ram_noise_own`, which keeps the data the same whatever the number of RAMs, the trees before and after the second round take the same 19,177 cycles, 3.417 skewed against 3.753 uniform (`doc/hash.rst`). | the insert window compares 32-bit signatures |
| The reload decoder of qae_spill has three page decoder lanes, where the plan gives four records per cycle each way. Records of up to three coded fields, which every probe record is, reload at the port rate (3.894 records per cycle for one 8-byte key column, `perf_spill_reload_key`), and records of four coded fields, which only build sides carry, at 2.174 (`perf_spill_reload_wide`), which is as fast as the table inserts them. The parser spends one cycle more per group, so records that code to more than about 12 bytes reload below the port rate (not measured). | a fourth lane of 54,418 cells would only serve the build side, whose inserts take two rows per cycle (spill design note) |
| The reference model counted the level-1 partitions of a build partition whose pair the grace sequencer never joins (no probe records and no scan of build rows), so `join_grace_edges` failed on some data sets of the second hash area round (64 partitions spilled against 70). The model now follows the rule, which `doc/interface.rst` (Table capacity) states. The data sets of the engine tests still depend on the number of RAMs in the design, because the RAM models draw their noise from the testbench's random stream unless `+ram_noise_own` is given. | the noise draws keep the last releases' data sets and test figures |
