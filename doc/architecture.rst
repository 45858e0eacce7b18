Marias-QAE architecture
=======================

The engine runs one job at a time through a single streaming data path on one
clock. qae_cmd fetches descriptors from eight rings, sequences the phases of a
job and writes its completion. qae_axi carries every memory access of the
block. Rows flow from qae_pagedec through qae_filter, qae_keynorm and
qae_bloom into qae_hash, and join results leave through qae_out. A build side
that does not fit is partitioned by qae_part and qae_spill into scratch
memory and joined partition by partition, and a sort goes from qae_keynorm
into qae_sort, which holds qae_rungen and qae_merge.

.. code-block:: text

               AXI4-Lite                                   AXI4 512-bit
                   |                                            |
               qae_cmd  <---- descriptors, completions ---->  qae_axi
     (rings, WRR, checks, sequencer)                    (read ROB, writer)
                   | phase control                        |         ^
                   v                                      v         |
     qae_pagedec -> qae_filter -> qae_keynorm -> qae_bloom -> qae_hash -> qae_out
                                      |              |
                                      |              +-> qae_part <-> qae_spill
                                      +-> qae_rungen -> qae_merge -> qae_out

   qae_rungen and qae_merge sit inside qae_sort, which also holds the pass
   sequencer and the writer of extra merge passes.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 60 24

   * - Unit
     - Job
     - Rate per cycle
   * - qae_cmd
     - registers, rings, weighted round robin, descriptor prefetch and
       checks, job sequencer, completion writer, interrupt, abort and error
       isolation
     - one job at a time
   * - qae_axi
     - read engine with up to 64 outstanding bursts and a reorder buffer,
       write engine, 4 KB splits, error reports, byte counters
     - 64 B read and 64 B write
   * - qae_pagedec
     - page parsing, three block modes, null expansion, row assembly over up
       to nine columns
     - two lanes of 4 values
   * - qae_keynorm
     - order-preserving normalization to 16 bytes, CRC-32C hash
     - 4 rows
   * - qae_hash
     - table, inserts, probes, reorder buffer, match bits, table scan
     - 2 inserts or 4 probes
   * - qae_filter
     - up to four column predicates, compaction into full beats
     - 4 rows
   * - qae_bloom
     - 256 Kbit blocked Bloom filter, set at build, tested before probe
     - 4 rows
   * - qae_part
     - histogram, region allocation, 64-way scatter, write-combining buffers
     - 4 records
   * - qae_spill
     - spill encoder with exact option choice, valid-bit packer, reload
       decoder
     - 4 records
   * - qae_sort
     - qae_rungen (bitonic blocks of 16, runs of 8,192), qae_merge (64-way
       tree), pass sequencer and writer of extra merge passes
     - 2 records
   * - qae_out
     - join results and sorted records to 256-byte write bursts
     - 4 results or 2 records

Streams between units are valid/ready with four lanes per beat, packed from
lane 0, and an end-of-stream marker on the last beat of a phase. The types sit
in ``qae_pkg``. Every data path unit has a ``flush_i`` input with which qae_cmd
empties it when a job ends early.

Sizes come in two sets chosen by the ``QAE_REDUCED`` define: the full set
(32,768 table entries, 64 outstanding reads) and a reduced set (2,048 entries,
16 outstanding reads) that ``make pnr`` lays out. Both come from the same RTL.

Clock gating
------------

Two large units sit idle for whole jobs, so qae_top puts each of them behind
its own qae_clk_gate. Both gates and their enables sit in qae_top_gates, a
small module of qae_top, so that they can be synthesized and timed alone.
qae_sort is idle during joins, and qae_spill works only while a grace join
scatters or reloads partitions. The gate is a latch and an
AND gate in simulation and the ASAP7 ICG cell in synthesis. Every other unit
runs on the free clock.

The enable of a gate is the OR of three groups of terms. The first says that
the unit is needed (its phase, or its own busy report). The second holds every
command and input beat that can reach the unit, and the third every output
beat it can offer.

.. list-table::
   :header-rows: 1
   :widths: 12 28 30 30

   * - Unit
     - Phase and busy
     - Commands and input beats
     - Output beats
   * - qae_sort
     - ``sort_job`` of the output configuration, ``busy_o``
     - flush, sort start, RdMerge read data
     - RdMerge read requests, WrRun requests and data, sorted records,
       ``done_o``
   * - qae_spill
     - encoder not idle (``enc_idle_o`` low), decoder ``busy_o``
     - flush, encoder input beat, reload start and add, RdSpill read data
     - RdSpill read requests, packer output, reload keys

The latch takes the enable while the clock is low, so an edge passes exactly
when the enable was set in the cycle before it. The edge at which a unit
samples a command or a beat is therefore never gated, because that command
or beat is itself a term of the enable. An output beat holds the gate open
until the unit sees the ready that takes it, and the registered ``done_o``
of qae_sort holds it open for the edge that clears the pulse. For example,
a join that follows a sort clears ``sort_job`` at its start, and the sort
gate closes once qae_sort has nothing left in flight. It opens again for the
flush of an aborted job and for the next sort start.

Both gates are also open while the engine is held in reset. The reset is
asynchronous and needs no clock, but Verilator tests the ``disable iff`` of
an assertion only on clock edges. With the gate shut through a reset, an
assertion that was waiting for its next edge is judged on the first edge
after reset, against state that the reset has cleared. This is how
``sys_merge_abort`` tripped ``ReqHeld`` of qae_merge_fetch: a read request of
the merge was held by backpressure when the test reset the engine, and the
next sort opened the gate with the request gone. Under the language standard
the reset disables the check wherever it falls, so the assertion was right
and the gate was changed. An edge in reset costs nothing, because every
control register of both units is held in its asynchronous reset.

The enable is not registered. Its terms are already register outputs or
short decodes of unit state, and a copy one cycle late would close the gate
on the edge that takes a start or a flush. The SDC needs no new line, because
the ICG cell propagates the clock and the timer checks the enable against the
cell's own setup and hold arcs. Timed alone before placement, each enable
meets that setup with about 1,800 ps to spare from inputs at the port budget
(Timing, Unit results). There is no scan chain, so the test enable of both
gates is tied low.

Assertions in qae_top check the busy reports on which the enable does not
rely. Outside its phase and busy report, qae_sort gets no read data and
offers no beat or done pulse, qae_spill gets no read data or reload add and
offers no beat, and a sort start comes only in a sort job.

Verilator 5.052 computes the gated clock before it runs the flops on it, and
flops on either clock take the values from before the edge. Verilator 5
ignores the old ``clock_enable`` hint (Verilator Control Files), so the build
needs no option for the gates. The always_ff blocks of a gated unit run only
on the edges that the gate lets through. The engine testbench therefore runs
much faster wherever a unit is gated. The figures below are cycles per CPU
second of the same tests in one build of the full engine, once with the
gates working and once with both enables forced high from the testbench.
Both runs were made on a heavily loaded machine, so only their ratio carries
over. The tests that normally run on the reduced build were run on the full
one here.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Test
     - Forced open
     - Gated
     - Ratio
   * - ``join_inner``
     - 1,375
     - 4,796
     - 3.5
   * - ``join_grace_2x``
     - 1,314
     - 2,829
     - 2.2
   * - ``sort_random``
     - 1,145
     - 1,511
     - 1.3

The two runs of a test did not take the same number of cycles
(``sort_random`` 67,877 gated and 74,985 forced open, ``join_inner`` 14,870
and 14,814). The gates are not the cause. The behavioural RAM models
scramble their output with ``$urandom`` on every clock edge without a read,
and a RAM behind a shut gate sees no edges, so it draws fewer numbers. The
testbench draws its memory timing and its test data from the same stream,
so every draw after the first shut edge changes. Two testbench options
show it. ``+gates_open`` forces both enables of qae_top_gates high, and
``+port_trace=FILE`` writes every port of the engine at every rising edge.
With ``+ram_noise_own`` each RAM model takes its noise from a generator of
its own and draws nothing from ``$urandom``.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Test (reduced build)
     - Default noise, gated and open
     - First difference
     - Own noise, gated and open
   * - ``sort_random``
     - 55,949 and 58,943 cycles
     - ARREADY in cycle 13
     - 65,941 cycles, traces identical
   * - ``join_inner``
     - 16,825 and 16,985 cycles
     - AWREADY in cycle 42
     - 16,939 cycles, traces identical
   * - ``join_grace_2x``
     - 82,016 and 81,921 cycles
     - AWREADY in cycle 36
     - 82,353 cycles, traces identical

With the default noise the first difference is always a ready of the memory
model, in a cycle in which every output of the engine was still the same in
both runs. With the RAM models off the shared stream, the gated and the
forced-open run give the same value on every port in every cycle, including
the whole grace join with its spill phases. The option is off by default,
so that the random streams of the existing tests stay as they were.

The gates do not slow the engine down. ``perf_part_write``, which runs the
spill encoder through a whole grace scatter, gave 0.936 of the cycles with
WREADY (18,467 W beats over 19,727 cycles) with the gates working and 0.929
(the same beats over 19,877 cycles) with them forced open, and
``sys_merge_abort`` passed in the same build.

qae_hash and qae_part stay on the free clock for now. Neither has an idle
report at its ports, and for qae_hash such a report would have to cover the
walk lanes, the commit RAMs and the reorder buffer. qae_hash is also cleared
at the start of every job, sorts included.

Decisions that differ from the first plan
-----------------------------------------

Each of these was taken for the reason given. The second review of the plan
found the first four.

Nine columns per table
   A job may read four key columns, four predicate columns and a payload
   column, so qae_pagedec has nine column contexts and the row carries nine
   value slots. Eight would have refused a legal job.

Head advance of rejected descriptors
   ``HEAD`` also advances when the completion of a descriptor that was
   rejected or could not be fetched is written. Otherwise a bad descriptor
   would be fetched again after every clear, and a descriptor whose fetch
   failed once could run twice after firmware resubmitted it.

Prefetch of a halted queue
   A queue that halts drops its prefetched descriptor, and the scheduler
   picks another queue. Holding it would either break the halt or leave the
   engine idle while other queues have work.

Null-key build rows in insert order
   Null-key build rows pass through the insert commit order of qae_hash and
   are emitted when their position commits. A row after a full-table boundary
   is squashed with the inserts and met again by the restart, so it is emitted
   exactly once.

Merge look-ahead
   A merge node that emits two records per cycle keeps at least twice as many
   candidates per input as its comparator has stages. With only as many
   candidates as stages, random runs reach about 1.5 records per cycle against
   a target of 1.8. qae_merge keeps this rule (doc/sort.rst).

Bounded Rice quotient
   A Rice option is legal only when every quotient of its block is at most 16.
   A code word is then at most 80 bits, four code words fit a 320-bit window,
   and a decoder lane takes a fixed number of pipeline stages. The encoder's
   exact choice runs over the legal options only. Because costs grow quickly
   below the block's bit depth minus five, the bound rarely changes the choice.

Client reads of at most one burst
   A read client asks for one to four beats at a time and steps its own
   addresses. This keeps the reorder-buffer credit rule simple (a client asks
   only for what it has room for) and lets qae_axi deal only with 4 KB splits.

Per-queue status at completion
   The per-queue counters are written when a job completes and hold the values
   of its completion record. Updating them live would need a snapshot scheme
   for every 64-bit counter of eight queues, and firmware polls the completion
   ring for progress anyway.

Links to four older stripes
   The first entry of every duplicate stripe names the four stripes before
   it, and the oldest reorder-buffer slot has a stream buffer of 32 results
   beside its eight columns. A walk learns a stripe's links four cycles after
   it asks for the stripe, so with one link a probe of a long duplicate chain
   read one stripe every four cycles, about one result per cycle. With four
   links the walk of the oldest probe keeps four stripes in flight and emits
   four results per cycle. The insert path carries the three older links of
   a key with its stripe state, and an insert walk that finds a key with
   stripes takes one more step to read them.

Build side read again at the boundary
   When the table fills at row F, the table holds exactly the build rows
   before F, so we clear it and partition the whole build table read again,
   instead of scanning the table contents into the partitions. The second
   read costs the page reads of the rows before F, while a scan of the table
   contents needs its own route into qae_part and, before the directory had
   occupancy bits, read every directory row. No row is lost, because the
   table and the second read hold the same rows (doc/part.rst).

One hash for the Bloom filter
   The first plan gave the Bloom filter a second CRC-32C of the key with
   another seed. Over the same 16 bytes that is the first CRC XOR a constant,
   so it adds no independent bits, and the key record carries only the one
   hash. The filter takes the word and its three bit positions from disjoint
   fields of that hash, as the interface specification gives them (Bloom
   filter).

Partition pairs in batches
   Neighbouring partition pairs whose build rows surely fit the table are
   reloaded and joined as one batch. Every key lies in exactly one partition,
   so the join of a batch is the union of the joins of its pairs, and the
   memory latency and the phase changes are paid once per batch instead of
   once per pair.

Chunk match bitmap on chip
   The probe-side match bitmap of a chunked join is a 32,768-bit RAM in
   qae_grace_chunk rather than a region of scratch memory, so a bitmap pass
   needs no extra reads and writes. A probe partition of more than 32,768
   rows under a join type that needs the bitmap is cut into segments of
   that size, and every build chunk is reloaded once per segment
   (doc/part.rst).

Merge reads in completion order
   qae_axi releases the read bursts of qae_merge whole and in the order they
   complete, while every other client still gets its data in request order.
   With one release order for all 64 IDs, bursts that had their data waited
   behind an older one, and the read channel idled on about 5% of the cycles
   the memory offered. The merge prefetch buffers tag each burst with its run
   and block, so they take bursts in any order (doc/axi.rst, doc/sort.rst).

References
----------

The block coding takes the DPCM plus Rice coding with exact option selection
and the OR-reduced bit depth from "An Efficient VLSI Architecture of Parallel
Bit Plane Encoder Based on CCSDS IDC" (sections 3.1, DC encoder, and 3.2.5,
Entropy Encoder Module). The compaction of sparse valid bits into a dense
64-bit stream comes from the output shifter of the high-speed CCSDS 122.0-B-1
image compression architecture with region-of-interest support (section
Output Module). Neither paper's wavelet transform or image format is used.
