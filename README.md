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
                                                  |
                                                  +-> (qae_part <-> qae_spill)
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
  valid-bit packer and the reload decoder (qae_spill), the histogram, region
  allocation, 64-way scatter and write-combining buffers of grace
  partitioning (qae_part), and the 64-way merge tree with run prefetch and
  top-K (qae_merge). These three are tested in their unit testbenches only.

The in-memory joins run end to end, with predicates and the Bloom filter:
inner, left, right and full outer, semi, anti and NOT IN. The specification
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
New tests go into a group whose largest generated file stays below about
1.5 MB.

`make synth` (full size) and `make pnr` (reduced size) need the OpenROAD flow
in `FLOW_HOME`.

## Measured results

Each figure was measured with the memory model at 200-cycle latency and 10%
random deassertion of every ready it drives, unless the test says otherwise.
The unit figures come from unit testbenches, the engine figures from
`qae_top` driven by the firmware model.

| Figure | Measured | Target | Test (make target) |
| --- | --- | --- | --- |
| uniform probe rate, engine | 3.876 probes per cycle | at least 3.6 | `perf_probe_uniform` (`make perf`) |
| skewed probe rate, engine | 2.700 probes per cycle (uniform in the same run 3.861) | above half the uniform figure | `perf_probe_skewed` (`make perf`) |
| single-key build, engine | 2.000 rows per cycle | 2 inserts per cycle (test checks 1.8) | `perf_build_single` (`make perf`) |
| probe rate, qae_hash alone, 50% load | 3.948 probes per cycle | at least 3.6 | `hash_v_full_rate` (`make test`) |
| skewed probe rate, qae_hash alone | 2.655 probes per cycle | above 1.974 | `hash_v_full_rate` (`make test`) |
| unique-key inserts, qae_hash alone | 1.992 rows per cycle | 2 inserts per cycle (test checks 1.8) | `hash_v_full_rate` (`make test`) |
| single-key inserts, qae_hash alone | 1.999 rows per cycle | 2 inserts per cycle (test checks 1.8) | `hash_v_full_one_key` (`make test`) |
| AXI read, one stream | 0.953 of 64 B per cycle | at least 0.90 | `perf_axi_rd_single` (`make perf`) |
| AXI read, 64 streams | 0.915 of 64 B per cycle | at least 0.90 | `perf_axi_rd_64streams` (`make perf`) |
| AXI write | 1.000 of cycles with WREADY | at least 0.90 | `perf_axi_wr` (`make perf`) |
| page decode, one u64 column | 3.915 rows per cycle | at least 3.6 | `perf_pagedec_1col` (`make perf`) |
| page decode, two columns | 3.764 rows per cycle | at least 3.6 | `perf_pagedec_2col` (`make perf`) |
| result writer, 16-byte records | 3.982 results per cycle | at least 3.6 | `perf_out_rate` (`make perf`) |

The AXI, page decode and result writer figures are unit measurements without
memory backpressure beyond the stated ready deassertion. The merge rate and
the partition write bandwidth targets belong to units that are not built yet.

The build figures below come from a machine shared with other builds, at a
load average of 40 to 60 on 8 cores. The builds before and after the test
groups ran side by side there, so they compare with each other but not with
an idle machine.

| Figure | Measured | Target | Make target |
| --- | --- | --- | --- |
| CI run on 8 cores from a fresh clone | 17.6 minutes before the test groups. Not measured since on an idle machine. | ten minutes | `.ci/run` (`make lint`, `make elab`, `make test`) |
| CI run on 2 cores | not measured | | `.ci/run` |
| largest generated C++ file of a testbench | 7.5 MB (`tb_qae_top`) before, 1.9 MB after (`tb_qae_top` group 0) | | `make test` |
| g++ CPU time of the file that holds the test program, same load | more than 15.6 minutes before (7.5 MB, stopped unfinished), 1.5 minutes after (1.84 MB, `tb_qae_top` group 1) | | `make test` |
| `tb_qae_top` build under the same load | not finished after 122 minutes before (15.6 CPU-minutes in its 7.5 MB file at that point), 49 to 52 minutes after for each of groups 1 to 4, built side by side and with merged C++ files, which the runner no longer uses | | `make test` |

## Known issues

| Issue | Reason |
| --- | --- |
| qae_filter is not built. A descriptor with predicates ends with `ERR_UNSUPPORTED`. | later work of the build order |
| qae_bloom is not built. The `bloom` flag is accepted and has no effect on results. | later work of the build order |
| qae_part and qae_spill are not built, so there is no grace partitioning. A build side that does not fit ends the job with `ERR_TABLE_FULL`, and the partition bandwidth target (90%) is not measured. | next in the build order |
| qae_rungen and qae_merge are not built. Sort and top-K descriptors end with `ERR_UNSUPPORTED`, and the merge target (1.8 records per cycle) is not measured. | next in the build order |
| A probe whose matches exceed its reorder-buffer share streams about 1 result per cycle, not 4, because duplicate stripes are linked one at a time. | stripes would need links that skip ahead |
| The commit step of an insert pair in qae_hash (forwarding over the 64-entry window and two chained allocations) is one cycle and is probably longer than 2,780 ps. | not timed yet |
| qae_hash keeps its 64-entry insert window (keys 64 x 128 bits, entry bodies 64 x 111 bits) in flops because every entry is compared or written by up to eight lanes each cycle. | a register file by design, not a RAM |
| qae_pagedec buffers null bitmaps in a 648 Kbit RAM sized for 65,535-row pages. A page-row limit in the format would shrink it in proportion. | page format allows 65,535 rows |
| A single DPCM plus Rice block decodes at 4 values every 2 cycles in qae_pagedec. Full rate needs two Rice blocks in a lane. | the decoder alternates between two blocks |
| `make synth` of the full size did not finish ABC technology mapping of the flattened design in 27 minutes, so it now maps module by module (`SYNTH_HIERARCHICAL=1`). A full-size run of `make synth` had not reached the timing report when this was written, and no timing figures are claimed for `qae_top`. | qae_hash_ins, qae_hash_commit and qae_hash_rob keep multi-ported state in flop arrays read and written at several variable indices per cycle, about 850,000 2:1 muxes before optimization (`make synth-stat`, a W-bit N-way mux counted as W(N-1)), which ABC's speed script does not finish |
| `.ci/run` has not been timed on an idle machine since the test groups, so the ten-minute aim on 8 cores is not shown to be met, and the time on 2 cores is not known. Under load, the join-test build of `tb_qae_top`, the four `tb_cmd` and four `tb_qae_axi` builds and their 59 tests took 21 CPU-minutes (`make test`). Every group compiles the RTL model again. | only a shared machine at a load average of 40 to 60 was available |
| `make pnr` has not been run on `qae_top`. | synthesis comes first |
| Coverage, formal proofs and the mutant runs are not in CI yet. The 30-row mutant table is drawn (`dv/mutants/mutants.tsv`) and has not been run. | time |
