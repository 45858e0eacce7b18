Run generator design note
=========================

qae_rungen turns the sort input stream into sorted runs in scratch memory.
Key records from qae_keynorm are gathered into blocks of 16 and sorted by a
bitonic network. A chain of merge levels then doubles the length of the
sorted sequences at every level, from 16 records up to a whole run, and the
writer stores each finished run through write client ``WrRun`` as 32-byte
sort records. The level buffers are the scratchpad, so a run never leaves the
unit before it is complete.

Records are ordered by their 16-byte normalized key, most significant byte
first, and then by row ID, exactly as in qae_merge. Row IDs are unique within
a job, so the order is total and equal keys keep their input order.

.. code-block:: text

   key beats --> intake (blocks of 16) --> bitonic network --> words
                                                                |
      level 0 (16 + 16) --> level 1 (32 + 32) --> ... --> level 8 (4,096 + 4,096)
                                                                |
                                            top-K --> line and burst queues --> WrRun

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``qae_rungen``
     - Job state, the block serializer, the chain of levels and the level
       bypass for short runs.
   * - ``qae_rungen_intake``
     - A ring of two blocks that takes beats of up to four records, the
       record count and the block and run boundaries.
   * - ``qae_rungen_bitonic``
     - The 16-record bitonic network, ten exchange stages with one register
       each.
   * - ``qae_rungen_level``
     - One merge level: buffers A and B, two merge nodes that take pairs in
       turn, the readers and the output packer.
   * - ``qae_rungen_write``
     - Top-K, line addresses, burst forming and the request and data queues.
   * - ``qae_rungen_pkg``
     - Sizes, the block and word types, the buffer depth of each level and
       the bitonic stage tables.

The merge nodes are ``qae_merge_node`` of the merge tree, used unchanged with
two picks per cycle, and the record order is ``qae_merge_pkg::order_of``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Description
   * - ``start_i``, ``cfg_i``
     - in
     - Start of a job (``rungen_cfg_t``), taken in the start cycle. The unit
       must be idle.
   * - ``flush_i``, ``abort_i``
     - in
     - Both empty the unit at once. Nothing is requested or written after
       the cycle they are asserted in, and ``busy_o`` is low from the next
       cycle. qae_axi drops the client's unfinished burst on its own abort.
   * - ``key_valid_i``, ``key_ready_o``, ``key_i``
     - in/out
     - Sort input (``key_beat_t``), lanes packed from lane 0, eos on the last
       beat, which may have no valid lane. Only ``key``, ``row_id`` and
       ``payload`` are used.
   * - ``wr_req_*``, ``wr_data_*``
     - out/in
     - Write client ``WrRun`` of qae_axi (doc/axi.rst gives the protocol).
   * - ``done_o``
     - out
     - One-cycle pulse once the last beat of the last run has been handed to
       qae_axi, or once the eos beat of a job without records has been taken.
   * - ``busy_o``
     - out
     - High from the start until ``done_o``, a flush or an abort.
   * - ``records_o``
     - out
     - Records taken in this job.
   * - ``runs_o``
     - out
     - Runs finished in this job. A run under a top-K of zero writes nothing
       but is still counted.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Meaning
   * - ``base``
     - Address of run 0, 64-byte aligned. Run r starts at ``base`` + r x
       ``run_records`` x 32.
   * - ``run_records``
     - Records per run, a power of two from 16 to 8,192 (1,024 reduced). The
       last run holds what is left.
   * - ``topk_en``, ``topk``
     - Each run keeps only its first ``topk`` records. The stride between
       runs stays the same.

Memory layout
-------------

A record is a ``qae_pkg::sort_rec_t`` of 32 bytes, key in bytes 0 to 15 with
the most significant key byte in byte 0, row ID in bytes 16 to 19, a zero
reserved word and the payload in bytes 24 to 31. Two records share a 64-byte
line. A run of odd length ends with a line whose upper half is not written
(strobes on the lower 32 bytes only). Bursts hold one to four lines, start at
the run's next line and end early at a 4 KB boundary, at the end of the run
or where top-K cuts it. A burst request is queued only after its last line,
so qae_axi never waits for data.

For example, with ``base`` 0x1000, runs of 64 records and 150 input records,
run 0 is written at 0x1000 to 0x17FF, run 1 at 0x1800 to 0x1FFF, and run 2
holds 22 records at 0x2000 to 0x22BF.

Blocks and the bitonic network
------------------------------

The intake writes the records of a beat into a ring of 32 records, so a beat
may straddle two blocks. A full block waits until a later record or the end
of the stream arrives, because only then do we know whether it ends the job.
The block that ends a run (every ``run_records`` / 16 blocks) or the job is
marked, and a short last block is filled with pad records that sort above
every real one.

The network has ten exchange stages. Every stage register holds the block
together with the slice results of its own pairs, so a cycle combines three
slice results, swaps, and then compares the next stage's pairs in three 64-bit
slices side by side (pad and key bytes 0 to 7, key bytes 8 to 15, row ID). No
cycle holds a compare wider than 65 bits. The pipeline closes bubbles and
stalls from its output, where a serializer hands the block to level 0 as
eight words of two records, dropping the pads.

Merge levels
------------

Level l merges pairs of sequences of up to 16 x 2^l records. Sequences arrive
as words of two records, always starting a new word, and go to buffer A and
buffer B in turn. A sequence that ends a run has no partner, so it goes to A
and the next sequence goes to A again. Every sequence pushes a descriptor
(words, odd length, end of run, end of job) when its last word is written.

A pair starts once A holds a whole sequence. Its A descriptor is taken at the
start, and B is merged while it streams in, so a level never waits for the
whole of B. A sequence that ends a run is merged with an empty B and comes
out unchanged. The readers of A and B each read one word per cycle for the
oldest pair that still needs that side, and only when the node has room for
it. The node is ``qae_merge_node`` with two picks per cycle, which compares
eight candidates ahead on each input in three-cycle slice pipelines. It
starts empty for every pair, so it needs about six cycles after its first
words before the first pick. Two nodes take pairs in turn: while one
finishes a pair, the other fills its windows and launches its comparisons,
and its output waits until the first one's last record has left.

A packer collects the picks into words for the next level. It keeps one
record back until the node signals the end of the sequence, so the last word
always carries ``last``, with the pair's end-of-run and end-of-job flags.

Levels above the run size pass words straight through, so a job with runs of
16 records goes from the network to the writer directly. The last level's
output is always one whole run per sequence.

Each buffer holds exactly one whole sequence of its level. Because a merge
draws unevenly on its two inputs, a level stalls whenever the next A arrives
faster than the current A drains, and this is one of the reasons for the
missed rate (see below).

Rate
----

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Case
     - Records per cycle
     - Target
   * - ``perf_rungen``: four runs of 8,192 random records, input beats of
       four records without gaps, write ready low 10% of the time, from
       the start cycle to ``done_o``
     - 1.410
     - 2

The target of two records per cycle is not met. The limit is the merge at the
lowest levels, where a pair of 16-record blocks takes 16 cycles at two picks
per cycle, a pair boundary costs a cycle or two in the packer even with two
nodes, and buffers of exactly one sequence stall a level whenever the merge
draws unevenly on its inputs. With one node per level the same test measured
1.156 records per cycle. Note that write ready low 10% of the time caps any
writer at 1.8 records per cycle, so the test cannot show 2 even for a perfect
unit.

The figure includes the pipeline fill. The last run cannot leave before its
whole input has arrived, and the top level then still merges 4,096 plus
4,096 records, so a single run of 8,192 records takes about 1.13 times its
length in cycles from start to done.

RAMs
----

Each level has two ``qae_ram_1r1w`` buffers of 512-bit words (two records
per word).

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Size
     - Words per buffer, levels 0 to 8
     - Total
   * - Full (runs of 8,192)
     - 8, 16, 32, 64, 128, 256, 512, 1,024, 2,048
     - 8,176 words, 4.2 Mbit
   * - Reduced (runs of 1,024)
     - 8, 16, 32, 64, 128, 256 (levels 0 to 5)
     - 1,008 words, 0.52 Mbit

This is twice the 2 Mbit that the architecture gives for the scratchpad. A
single buffer of one sequence per level would be 2 Mbit, but because B is
merged while it streams in, A of the next pair must fit beside what is left of
the current A, so every level keeps two buffers.

End of a job, flush and abort
-----------------------------

The eos beat closes the last block, which carries the end of the job through
the levels to the writer. The writer pulses ``done_o`` once it has taken the
last word of the last run and both of its queues are empty. A job without
records pulses ``done_o`` right after its eos beat.

A flush, an abort and a start all clear every level, node, queue and counter
in one cycle. RAM contents are left as they are, because every buffer is
written before it is read.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``OutSorted`` (bitonic)
     - Every block out of the network is sorted, pads last.
   * - ``OutOrdered``, ``PairOrdered`` (node)
     - The output of every merge node is ordered.
   * - ``BlockHeld``, ``OutHeld``, ``ReqHeld``, ``DataHeld``
     - An offered block, word, request or line stays unchanged until taken,
       unless the unit is cleared.
   * - ``HoldBound``, ``FinishAfterDrain``, ``OtherNodeSilent``
     - The packer never overflows, a sequence ends only after the one before
       it has left, and the node whose turn it is not sends nothing.
   * - ``SequenceFits``, ``RunBoundaryOnBlock``, ``WholeRunsOut``
     - A sequence fits its level buffer, run boundaries fall on block
       boundaries, and the last level sends whole runs.
   * - ``NoPageCross``, ``LastEndsBurst``
     - A burst never crosses 4 KB, and a run's last line ends its burst.

Verification
------------

The testbench ``tb_rungen`` (dv/unit/rungen) drives key beats of one to four
records with random gaps and checks every write against a write-client model
that takes requests and data with ready low 10% of the time. The model checks
the burst rules (alignment, 4 KB, ``last`` on the final beat, strobes of a
whole or a lower half line) and that no record is written twice. When
``done_o`` pulses, the testbench cuts its own copy of the input into runs,
sorts each one and checks every run in memory against both invariants: it is
ordered, and it is a permutation of its input slice (with top-K, exactly the
slice's K smallest records). Every record is also compared with the model,
payload and reserved word included, and the counts of records written,
``records_o`` and ``runs_o`` must match. Keys are random, drawn from three
values, share their upper 96 bits, or are all equal. Row IDs rise with gaps or
come in random order.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Cases
   * - ``rungen_random``
     - Eight jobs of random size (1 to three runs and a bit) with random run
       sizes from 16 to 8,192.
   * - ``rungen_dup_keys``
     - Three key values, and one key for every record, with rising and with
       shuffled row IDs.
   * - ``rungen_small``
     - 1, 2, 3, 15, 16, 17, 31, 32 and 33 records, and a job without records.
   * - ``rungen_one_run``
     - Exactly one run of 8,192, of 64 and of 16 records.
   * - ``rungen_short_last``
     - Several runs with a short last run, including odd lengths.
   * - ``rungen_topk``
     - K of 0, 1, 5, 37, 63, 64 and 1,000 over runs of 64, and K of 21 with
       duplicate keys.
   * - ``rungen_gaps``
     - 40% input gaps, beats of random width, an empty eos beat after the
       last record, and write ready low half the time.
   * - ``rungen_stop``
     - A flush, an abort or a reset at a random time in mid-job, six times.
       Nothing may be offered afterwards, and a clean job follows each one.
   * - ``perf_rungen``
     - Four runs of 8,192 random records. Prints ``PERF perf_rungen`` and
       the pairs and busy cycles of every level.

All nine tests passed on this RTL at full size (runs of up to 8,192
records). They were built by hand with the Verilator options of the test
runner and run with its random initial state, but with seed 11 for every test
instead of the seeds in tests.txt, and not through the test runner itself,
whose build did not finish on the loaded machine. ``perf_rungen`` measured
1.410 records per cycle (32,768 records in 23,237 cycles). The reduced size
passed lint but was not simulated.

Known limits
------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Limit
     - Reason
   * - The rate is below the target of two records per cycle.
     - A pair boundary at the lowest levels costs cycles in the packer and
       in the buffers.
   * - The unit has not been synthesized, so no timing is claimed. The
       suspects are the ready chain through bypassed levels into the packer
       and node pick logic of the lowest used level, and the enables of the
       bitonic stage registers.
     - Not run.
   * - The bitonic stage registers (about 45 Kbit), the intake ring (about
       8 Kbit) and the windows and comparator stages of 18 merge nodes (about
       10 Kbit each) are flops.
     - The network and the node windows are read at every position each
       cycle.
   * - The scratchpad is 4.2 Mbit, not about 2 Mbit.
     - Two buffers per level, see RAMs.
