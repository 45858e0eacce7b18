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
  (rings, WRR, checks, sequencer)                     (read ROB, writer)
                 | phase control                        |         ^
                 v                                      v         |
  qae_pagedec -> qae_filter -> qae_keynorm -> qae_bloom -> qae_hash -> qae_out
                                                  |          ^     | table dump
                                                  |   reload |     v
                                                  +-----> qae_part <-> qae_spill
                                                  +-> [qae_rungen] -> (qae_merge) -> qae_out
```

Units in brackets are not built yet. Units in parentheses are built and
tested on their own but are not wired into `qae_top` yet.

## What works

- Register slave, eight descriptor rings with weighted round robin,
  descriptor prefetch owned by its queue, descriptor checks, completion ring,
  interrupt, abort, per-queue error isolation and the device fault of a failed
  completion write (qae_cmd). A read of the low word of a 64-bit status value
  holds its high word for the next read, so a value is never torn.
- AXI4 read engine with up to 64 outstanding 256-byte bursts, out-of-order
  and interleaved responses, a reorder buffer, 4 KB splits, SLVERR and DECERR
  reports, the write engine and byte counters that are exact in every cycle
  (qae_axi).
- Column page decoding of bit-packed, constant and DPCM plus Rice blocks with
  null bitmaps, two decode lanes of four values per cycle from a single block
  of either coding, and up to nine columns per table (qae_pagedec). The null
  bitmap buffer is 40.5 Kbit.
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
  long chain streams four results per cycle (qae_hash).
- Join result records in all three formats, and sorted records in all three
  sort formats (qae_out).
- The spill encoder with exact option choice over each group of 16, the
  valid-bit packer and the reload decoder (qae_spill), and the histogram,
  region allocation, 64-way scatter and write-combining buffers of grace
  partitioning (qae_part). The grace sequencer in qae_cmd and the stream
  routing in qae_top join a build side that does not fit in the table by
  partitioning the table dump, the rest of the build table and the probe
  table into 64 pairs, with a second level for a build partition that
  overflows again.
- The 64-way merge tree with run prefetch and top-K (qae_merge), tested in
  its unit testbench only.

The in-memory joins run end to end, with the Bloom filter and with
predicates: inner, left, right and full outer, semi, anti and NOT IN. Two
predicate cases still disagree with the reference model (see the known
issues). The specification
is `doc/interface.rst`, and `doc/architecture.rst` explains the design.

## Running the tests

```
make test      # every self-checking test, with assertions on
make lint      # Verilator -Wall and slang on each shipped build
make elab      # Yosys elaboration: latches, loops, undriven and multiply driven nets
make perf      # the performance tests alone
```

The tools are Verilator 5.052, slang, Verible, Yosys with read_slang and
Python 3 with NumPy. `.ci/run` runs lint, elab and test from a fresh clone,
with lint and elab beside the test builds.

Verilator compiles every test that a testbench calls into one C++ coroutine,
and g++ takes about two minutes per megabyte of it. The large testbenches
(`tb_qae_top`, `tb_cmd` and `tb_qae_axi`) are therefore built once per group
of tests. A group is one bit of the `QAE_TEST_GROUPS` define, set in its own
file list (for example `dv/top/tb_qae_top_group3.f`), and `tests.txt` names
the list of each test's group. A test whose group is not compiled in fails.
The eleven groups of `tb_qae_top` still generate files of 4.6 to 12 MB, because
the environment classes and the test tasks of the feature and sort tests are
large, so a group takes 4 to 16 minutes to build.

`make synth` (full size) and `make pnr` (reduced size) need the OpenROAD flow
in `FLOW_HOME`.

## Measured results

Each figure was measured with the memory model at 200-cycle latency and 10%
random deassertion of every ready it drives, unless the test says otherwise.
The unit figures come from unit testbenches, the engine figures from
`qae_top` driven by the firmware model.

| Figure | Measured | Target | Test (make target) |
| --- | --- | --- | --- |
| uniform probe rate, engine | 3.882 probes per cycle | at least 3.6 | `perf_probe_uniform` (`make perf`) |
| uniform probe rate with the Bloom filter on, engine | 3.882 probes per cycle | at least 3.6 | `perf_probe_bloom` (`make perf`) |
| skewed probe rate, engine | 3.491 probes per cycle (uniform in the same run 3.902) | above half the uniform figure | `perf_probe_skewed` (`make perf`) |
| probe of one key with 32,768 build rows, engine | 4.001 results per cycle after the first | at least 3.6 | `perf_probe_chain` (`make perf`) |
| single-key build, engine | 1.994 rows per cycle | 2 inserts per cycle (test checks 1.8) | `perf_build_single` (`make perf`) |
| AXI read, one stream | 0.953 of 64 B per cycle | at least 0.90 | `perf_axi_rd_single` (`make perf`) |
| AXI read, 64 streams | 0.918 of 64 B per cycle | at least 0.90 | `perf_axi_rd_64streams` (`make perf`) |
| AXI write | 1.000 of cycles with WREADY | at least 0.90 | `perf_axi_wr` (`make perf`) |
| page decode, one u64 column | 3.915 rows per cycle | at least 3.6 | `perf_pagedec_1col` (`make perf`) |
| page decode, one u64 column of Rice blocks | 3.915 rows per cycle | at least 3.6 | `perf_pagedec_rice1` (`make perf`) |
| page decode, two columns | 3.764 rows per cycle | at least 3.6 | `perf_pagedec_2col` (`make perf`) |
| filter, 50% selectivity | 4.000 input rows per cycle, output beats full | at least 3.6 | `perf_filter_rate` (`make perf`) |
| result writer, 16-byte records | 3.982 results per cycle | at least 3.6 | `perf_out_rate` (`make perf`) |
| partition writes, 8-byte keys and payloads, qae_part with qae_spill | 0.947 of cycles with WREADY (one-column side 0.554) | at least 0.90 | `perf_part_scatter_spill` (`make perf`) |
| 64-way merge of 8,192-record runs, qae_merge alone | 1.893 records per cycle | at least 1.8 | `perf_merge_64` (`make perf`) |
| spill encoder and packer, runs of one partition | 3.648 records per cycle | at least 3.6 | `perf_spill_pack` (`make perf`) |
| spill reload, random 8-byte keys | 3.893 records per cycle | at least 3.6 | `perf_spill_reload` (`make perf`) |

The AXI, page decode, filter, result writer, partition, merge and spill
figures are unit measurements. The partition figure uses qae_axi and the
shared memory model. The merge figure uses a memory model at the read client
port with 5% gaps in read data, not qae_axi, whose 64-stream read figure
(0.918) would cap the merge near 1.84 records per cycle. The one-column
partition figure is bounded by the four-row path, as the architecture notes.

## Known issues

| Issue | Reason |
| --- | --- |
| Grace joins are wired but had not passed a top-level test when this release was cut, because the top-level testbench builds did not finish in time. The grace tests (`join_grace_2x`, `join_grace_10x`, `join_grace_bloom`, `join_grace_edges`, `join_gracecase`) and `perf_part_write` stay listed as known failures. | not yet run |
| A second-level build partition that still does not fit in the table ends the job with `ERR_TABLE_FULL`, which happens when one key has more rows than the table has entries. `join_grace_10x` (a hot key on 10% of 640 rows at capacity 64) is expected to hit this. | the chunked join with a probe-side match bitmap is not built |
| qae_rungen is not built and qae_merge is not wired, so sort and top-K descriptors end with `ERR_UNSUPPORTED`. The top-level sort tests and `perf_merge_rate` are listed as known failures. | next in the build order |
| Left outer and anti joins with four predicates write no rows where the reference model expects every surviving probe row as unmatched (`join_pred`), and the generated case `predcase_op_i8_le` ends with `ERR_OUT_OVERFLOW` where the model expects success (`join_predcase`). | design and model disagree, not yet traced |
| A prefetch rejected by its checks completes before the running job of its own queue, against the ring-order rule of the specification (`sys_cpl_order`). | not yet traced in qae_cmd |
| The counters of sort jobs are not counted, because those jobs do not run. | follows from the sort row above |
| The spill packer reaches 3.201 records per cycle when every group goes to another partition (`perf_spill_pack_scatter`), below 3.6. | a group of another partition ends in a partial beat, so it takes five beats |
| The insert commit of qae_hash is now three stages, but a synthesis of qae_hash alone (Yosys and ABC at the slow corner, no wires) still shows a 3,331 ps path from the write-set bank arbitration through its ready into the commit. | a fix that accepts a write set only when its banks are free was tried and not finished |
| `make synth` of the full size has not reached a timing report, so no worst slack is claimed. `make synth-stat` counts about 850,000 2:1 multiplexers before optimization in qae_hash_rob, qae_hash_ins and qae_hash_commit, which keep multi-ported state in flop arrays read and written at several indices per cycle. | these arrays must move to banked RAMs or narrower structures |
| None of the units added in this release has been synthesized: the Rice issue loop of qae_pagedec (about 24 logic levels by count), the spill packer gather, the qae_part slot assignment, the Bloom bank grant and the merge node windows are the suspects. | synthesis of the existing units comes first |
| Several units keep large state in flops: the 63 merge nodes' candidate windows, the 64-entry insert window of qae_hash (with the stripe links), the bit windows of the page decode lanes, the spill queues and the Bloom beat window (about 9 Kbit). | not yet moved behind the RAM wrapper |
| The unit test `perf_hash_chain` drops the result ready on 10% of cycles, which caps it at 3.6 results per cycle, and it measures 3.580. | the engine figure `perf_probe_chain` (4.001) is the one that counts |
| The Bloom filter keeps a key's three bits in one 64-bit word. Its false-positive rate at 32,768 keys is 0.0373 (`bloom_false_positives`), against 0.0306 for an unblocked filter of the same size and 0.0370 for the blocked one, which the test checks. | one access per row and bank |
| `hash2` of the key record is a CRC-32C of the same bytes with another seed, which is the first hash XOR a constant and adds no independent bits. The Bloom filter does not use it. | not yet replaced by an independent hash |
| The reference model does not count the second read of bitmap lines past word 64 of a nullable page in `bytes_read`. No top-level test uses such a page. | rule added to the specification in this release |
| `.ci/run` has not been timed on an idle machine. The top-level testbench is built in eleven groups, and each group took 4 to 16 minutes to build on 8 cores with other builds beside it, so the ten-minute aim is not met. | every group compiles the RTL model again, and the test tasks are inlined into one coroutine per build |
| `make pnr` has not been run on `qae_top`. | synthesis comes first |
| Coverage is not measured. The proofs of the hash reorder buffer are undecided, its stream buffer is outside the proofs, and the planted faults of the read reorder buffer make its proofs undecided rather than failing (`doc/formal.rst`). `make formal` is not in CI. | time |
| `make mutants` is not in CI. Its first run, outside CI, killed six rows. M018 (qae_keynorm) and M035 (qae_filter) survived and need new tests, five rows of the second draw had not run when it was stopped, and the rows of qae_cmd, qae_axi, qae_pagedec and qae_hash have not been run. | the run takes too long for the CI budget as the test builds stand |
