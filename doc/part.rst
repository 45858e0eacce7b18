qae_part design note
====================

qae_part splits one side of a grace join into 64 partitions in the job's
scratch region. A histogram pass counts the records of every partition, and
the unit then places one contiguous region per partition at the worst-case
coded size of its records. Scatter passes collect the records in staging
groups of 16 per partition, send every full group through the spill encoder
and gather the coded words in a 256-byte write-combining buffer per partition,
which leaves as one four-beat burst on write client ``WrPart`` when it is full.
At the end of a side, a flush writes the partial groups and buffers and fills
the partition directory that reload reads.

Records arrive as ``key_beat_t`` beats of up to four records. The partition of
a record at level L is hash bits [31-6L:26-6L], so level 0 uses bits [31:26]
and level 1 bits [25:20]. Records with ``key_null`` or ``bloom_miss`` set are
neither counted nor written, because those rows are handled at once by the
join.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``qae_part``
     - Command sequence, histogram and record counters, directory RAM and the
       count of spilled partitions.
   * - ``qae_part_count``
     - 64 counters that take up to four increments per cycle in any mix.
   * - ``qae_part_alloc``
     - Region placement, one partition per cycle through a four-stage
       pipeline, and the scratch limit check.
   * - ``qae_part_stage``
     - Record window, slot assignment, the 16 staging banks, group reads and
       the group queue in front of the encoder.
   * - ``qae_part_wcb``
     - Write-combining buffers, the spare pool, the drain queue and the write
       client.
   * - ``qae_part_pkg``
     - Sizes, the staging record, the drain entry and the directory entry.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Description
   * - ``flush_i``
     - in
     - Drops everything. Every control register, FIFO and the spare pool
       return to their reset state in the next cycle. Writes already handed
       to qae_axi are its own business (its abort).
   * - ``start_i``
     - in
     - Start of a job. Same as ``flush_i``, and also clears
       ``parts_spilled_o``. ``flush_i`` clears it too.
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``
     - in/out
     - One command (``part_cmd_t``). Ready only while no command runs.
   * - ``done_o``, ``status_o``
     - out
     - One-cycle pulse when the command has finished, with ``ErrNone`` or,
       after Allocate, ``ErrScratchOverflow``.
   * - ``alloc_end_o``
     - out
     - First byte after the last region placed by the latest Allocate.
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - in/out
     - Record beats (``key_beat_t``) of a histogram or scatter pass. A pass
       ends with the beat that carries ``eos``. Ready is low outside passes.
   * - ``enc_valid_o``, ``enc_ready_i``, ``enc_o``
     - out/in
     - Groups to the spill encoder (``spill_in_beat_t``), one to four beats
       each, ``last`` on the final beat.
   * - ``enc_idle_i``
     - in
     - The encoder holds no group. Used only by Flush.
   * - ``pack_valid_i``, ``pack_ready_o``, ``pack_i``
     - in/out
     - Coded words from the packer (``spill_out_beat_t``). Ready is low only
       while all 16 spare buffers are waiting to drain, and during the
       buffer walk of Flush.
   * - ``wr_req_*``, ``wr_data_*``
     - out/in
     - Write client ``WrPart`` of qae_axi.
   * - ``dir_req_i``, ``dir_level_i``, ``dir_side_i``, ``dir_part_i``
     - in
     - Directory read of one partition of side 0 or 1 at level 0 or 1.
   * - ``dir_valid_o``, ``dir_src_o``, ``dir_bytes_o``
     - out
     - The cycle after a request: the region as ``spill_src_t`` (base,
       64-byte lines covering the coded bytes, records) and the coded bytes.
   * - ``parts_spilled_o``
     - out
     - Non-empty partitions of every side flushed since the job started.

Commands
--------

A side is processed with the commands below, in this order. Histogram and
scatter passes may each be repeated, and the passes of a side must present
the same records in total. A side is flushed once, because a flushed
partition ends in a partial buffer and cannot be appended to.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Command
     - Action
   * - Clear
     - Starts a side at ``cmd_i.level``. Zeroes the histogram and record
       counters, the fill of every staging group and every buffer. Must not
       be given while a previous side is still flushing.
   * - Histogram
     - Counts the records of the input until ``eos``. Nothing is written and
       nothing is emitted. ``in_ready_o`` stays high.
   * - Allocate
     - Places the regions from ``region_base`` (rounded up to 256 bytes) in
       partition order and checks them against ``region_limit``. Takes about
       70 cycles.
   * - Scatter
     - Stages the records of the input until ``eos``. Groups and buffers
       that are not full stay open for the next pass.
   * - Flush
     - Sends every partial group to the encoder, waits until the encoder is
       idle, writes every partial buffer, and stores base, coded size and
       record count of every partition in the directory of ``cmd_i.level``
       and ``cmd_i.side``.
       ``done_o`` comes when every burst has been handed to qae_axi.

Write responses are not tracked here. The sequencer must wait for
``wr_idle_o[WrPart]`` of qae_axi before a phase reads the regions.

Regions
-------

A spilled group of n records is one header word followed by four blocks (key
bits [127:64], key bits [63:0], row ID and payload), each padded to whole
64-bit words. Because the encoder always takes the cheapest option and the
bit-packed option never exceeds the field width, a block of n values of W bits
is at most ceil(n W / 64) words. A group therefore takes at most
1 + 3n + ceil(n / 2) words, which is 57 words for 16 records.

Groups are cut only when they are full or at Flush, so a partition of r
records holds ceil(r / 16) groups. Summed over the groups, the coded size is at
most 28 r + 12 ceil(r / 16) bytes, and a region is that size rounded up to a
multiple of 256 bytes. For example, 17 records give at most 476 + 24 = 500
bytes, so the region is 512 bytes. An empty partition gets no space, and its
base equals the base of the next partition.

Allocate walks the partitions in order, one per cycle. It reads the count,
forms the two product terms, adds them and rounds to 256-byte blocks, and adds
the block count to the running end, so no stage holds more than one wide add.
After partition 63 it compares the end with ``region_limit`` rounded down to
256 bytes, and ``status_o`` is ``ErrScratchOverflow`` when the regions do not
fit. The regions are placed in either case, so firmware sees the same bases
when it retries with a larger region.

Scatter
-------

Records enter a 16-entry window, null keys and Bloom misses are dropped there,
and the survivors are packed. A beat is taken while the window holds at most
12 records. Each cycle, the up to four oldest records are given the next slots
of their partition's group (the fill of the partition plus the number of older
records of the same partition in that cycle). Slot k of every partition lives
in staging bank k, a one-read, one-write RAM of 64 records, so the records of
one partition always land in different banks, whatever their number.

The oldest records are taken in order, and the take ends at the first record
that would collide, which happens in these cases:

* it has the slot of an older record of another partition (a bank conflict)
* its slot is past 15, because an older record completes its group in the
  same cycle
* it would complete a second group in the cycle, or no group credit is left

With random partitions about 3.1 records are taken per cycle, and four per
cycle when all records go to one partition.

A group that completes is read from all 16 banks in the cycle of its last
writes. Those writes are forwarded into the read data in the next cycle,
because a bank returns undefined data on a read of the word it writes. The
partition can therefore take new records at slot 0 in the very next cycle.
The group goes into a queue of four groups, held as one RAM per beat of four
records, and leaves for the encoder one beat per cycle. A group credit is
taken when the group completes and returned when its last beat has been read,
so the queue never overflows.

Write combining
---------------

There are 80 buffers of 256 bytes. Each partition owns one, and 16 spares sit
in a pool. The buffers are stored as eight banks of 64-bit words (320 x 64
each), and word position p of a buffer is in bank p mod 8, so the up to eight
words of a packer beat, rotated by the partition's fill, always go to eight
different banks. A beat that fills its buffer puts its remaining words at the
start of a spare, the spare becomes the partition's buffer, and the full
buffer is queued with its burst address (region base plus 256 bytes for every
full buffer before it). The drain reads the four lines of the queue head, one
per cycle, and returns the buffer to the pool after its last read. Regions and
buffers are 256-byte aligned, so a burst never crosses 4 KB.

Flush writes each partial buffer as one burst of the lines that hold data.
The last line is written whole, with zero words after the coded end, so the
scratch bytes a job writes are always a multiple of 64 (the completion counts
strobed bytes). ``dir_bytes_o`` is still exactly the coded size. Reload reads
``lines`` whole lines and stops after ``records`` records. A
partial buffer is swapped for a spare like a full one, so the pool holds 16
buffers again once everything has drained.

Errors, flush and reset
-----------------------

The unit raises only ``ErrScratchOverflow``. A write that fails is reported by
qae_axi on its error port with client ``WrPart``, and the sequencer ends the
job. The unit itself finishes its current command normally in that case.
``flush_i`` drops every record in the window, the banks and the queues, and
the next job starts clean. RAM contents are never read before they are
written in a side, so neither a flush nor a reset needs to clear them.

A flush also ends the handshakes that are still waiting. The command
sequencer, the route FIFO in front of ``in_i`` and the spill packer drop
their valid in the cycle after the flush starts, and so do our encoder beat
and write request and data. qae_axi forgets a partial ``WrPart`` request in
the abort cycle that starts with the flush, so no half burst is left behind.
The handshake assertions are therefore off while the flush is high. Clear and
``start_i`` come only while the stage, the buffers and the packer input are
empty, so they never end a handshake.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``RecordsConserved``
     - Once the stage has drained and every fill is zero, the records taken
       equal the records sent to the encoder.
   * - ``RecordsNotInvented``
     - Never more records sent to the encoder than taken.
   * - ``PoolConserved``
     - Spares, queued and draining buffers and a queue entry in flight always
       make 16.
   * - ``BurstAligned``, ``BurstInPage``
     - Every burst starts on 256 bytes and ends inside its 4 KB page.
   * - ``OneWriterPerBank``
     - No staging bank is written twice in a cycle.
   * - ``TakeIsPrefix``
     - The records taken in a cycle are the oldest ones.
   * - ``ScatterWithinHistogram``
     - No partition receives more records than its histogram counted.
   * - ``ClearOnlyWhenEmpty``
     - Clear and ``start_i`` find the stage, the buffers and the packer input
       empty.
   * - handshakes
     - Command, input, encoder, packer and write client hold valid and data
       until taken. The input check is off while ``flush_i`` is high, and the
       others while the flush or a clear is high.

Verification
------------

The unit testbench (``dv/unit/part``) runs qae_part with the real qae_axi and
the AXI memory model of the qae_axi testbench, with a 100-cycle write
response latency (200 in the performance test) and 10% random deassertion of
AWREADY, WREADY and BVALID. The spill encoder is either a testbench model
(``tb_part_spill_model``, file list ``tb_part.f``) or, with
``TB_PART_SPILL_RTL`` defined, the real ``qae_spill_enc`` (file list
``tb_part_spill.f``). The model codes every block bit-packed at the depth of
its values, which is a legal coding but not the encoder's option choice, and
it can stall its input and vary the words per packer beat. Most tests use
the model. ``part_random_spill``, ``perf_part_scatter_spill`` and
``part_flush_held_spill`` run ``part_random``, ``perf_part_scatter`` and
``part_flush_held`` on ``tb_part_spill.f``.

``part_flush``, ``part_reset`` and ``part_flush_held`` stop a side on a
falling clock edge, where no driver of the testbench runs. At a rising edge a
driver that is about to be killed may already have assigned ``in_valid`` or
``cmd_valid``, and a second nonblocking assignment to the same signal in that
time step is not reliable in Verilator.

The testbench computes the partition of every record from its hash, the
expected region bases from the bound above, and, after the flush, reads every
region back from memory and decodes it by the block coding rules of the
interface specification (bit-packed, constant and DPCM plus Rice). Each
partition must decode to exactly its input records as a multiset, the coded
size must match the directory, every burst must lie in its partition's region
with each line written once, and the bytes after the coded end in the last
line of a region must read as zero. Functional tests add 5% null-key and Bloom-miss records,
random beat fill, 10% input gaps, 10% encoder stalls and random packer word
counts.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``part_random``, ``part_random_s2``
     - 20,000 records with random 16-byte keys
   * - ``part_one_partition``
     - 5,000 records in one partition, so every beat is four records of it
   * - ``part_one_record``
     - a single record
   * - ``part_group_edges``
     - partitions of 1, 15, 16, 17, 31, 32, 33, 48, 64 and 65 records,
       shuffled
   * - ``part_every_partition``
     - every partition at level 1, two passes per side, then a second side
       placed after the first, and the first side's directory read again
   * - ``part_overflow``
     - a region one byte short gives ``ErrScratchOverflow``, the exact size
       passes
   * - ``part_write_error``
     - SLVERR on 4 KB of the region is reported for ``WrPart``, and the unit
       still completes its flush
   * - ``part_flush``, ``part_reset``
     - a flush or a reset in mid-scatter, then a clean job
   * - ``part_flush_held``, ``part_flush_held_spill``
     - an eight-cycle flush with AWREADY and WREADY held low, once in the
       scatter while the command, the input, the encoder beat, the packer
       beat and the write data wait on their receivers, and once in the
       buffer walk of Flush while the command, the input, the write request
       and the write data wait, each followed by a clean job
   * - ``perf_part_scatter``
     - 65,536 records with random 8-byte keys and 8-byte payloads in full
       beats, then the same keys without payload

The performance figure is W beats over the cycles in which WREADY was
offered, counted while the scatter input streams. With random partitions the
stage takes about 3.1 records per cycle. The encoder model ends a beat at
every group, so a group of 16 records with 8-byte keys and payloads (about
37 words) leaves in five beats. qae_spill_enc holds the words of a group
past its last full beat until the next group of the same partition, so its
beats are full (0.875 packed beats per cycle against 0.957 for the model, at
about the same record rate).

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Figure
     - Encoder model
     - qae_spill_enc
     - Target
   * - 8-byte keys with 8-byte payloads
     - 0.974
     - 0.962
     - at least 0.90
   * - 8-byte keys alone
     - 0.580
     - 0.552
     - none, bounded by four records per cycle

Driving a grace join
--------------------

The job sequencer's grace states (``qae_cmd_grace``) drive the unit for a
join whose build side does not fit in the table. The key streams are routed
in qae_top by ``qae_grace_route``, which feeds qae_part from the table read
path after the Bloom filter or from the spill decoder, and qae_hash from the
table read path or the spill decoder. Every one of those inputs passes a
two-entry FIFO, so the muxes end in registers.

Build side
~~~~~~~~~~

The build phase inserts rows until qae_hash reports the table full at row F,
the first row that did not fit. Every row before F is in the table and no row
from F on is, so the table holds exactly the rows before F that have a key and
pass the predicates. We therefore clear the table at once and partition the
whole build table, read again, into side 0 at level 0. This costs a read of
the rows before F instead of a table dump, which at full size takes about
4,100 cycles even for a nearly empty table.

1. Clear with level 0 and side 0.
2. A histogram pass over the build table.
3. Allocate with ``region_base`` at ``scratch_base`` and ``region_limit`` at
   ``scratch_base`` + 64 ``scratch_lines``. ``ErrScratchOverflow`` ends the
   job.
4. A scatter pass over the build table, then Flush.

Null-key build rows from row F on are emitted under right and full outer
joins in the scatter pass only, by ``qae_grace_emit``, which sits beside the
unit on a copy of the stream and replaces the result stream of qae_hash
while the pass runs. Null-key rows before F were emitted by the build itself,
so the emitter compares row IDs with F. The first build read has already set
the Bloom filter for every row, because the filter sits in front of the table,
so the second reads set the same bits again and change nothing. A NOT IN join
that finds a null build key in the histogram pass stops there, so nothing is
written.

Probe side
~~~~~~~~~~

The probe table is partitioned into side 1 at level 0 in the same way: Clear,
a histogram pass, Allocate from ``alloc_end_o`` of the build side, a scatter
pass and Flush. Null-key probe rows and, with the Bloom filter on,
Bloom misses are dropped by the unit. The emitter writes them as unmatched
(left outer, full outer, anti, and Bloom misses under NOT IN) in the scatter
pass. Before any region is read back, the sequencer waits until
``wr_idle_o[WrPart]`` of qae_axi has stayed high for eight cycles.

Partition pairs
~~~~~~~~~~~~~~~

The pairs are joined in batches of neighbouring partitions. The sequencer
reads the directory entries of (level, side 0, p) and (level, side 1, p) for
p = first, first + 1 and so on, and adds a pair to the batch while the build
rows of the batch surely fit in the table. A key with n rows takes at most
1.6 n entries (five rows take a key entry and stripes of one, two and four),
so a build partition of r records is counted as r + ceil(r / 2) + ceil(r / 8)
entries, and the batch takes pairs while the sum stays within the table
capacity. The first pair of a batch is always taken, so a batch of one pair can
still fill the table, while a batch of two or more never does. For example, at
a capacity of 256 and build partitions of 8 records (13 entries counted), a
batch holds 19 pairs.

The build partitions of a batch are reloaded into the empty table back to back
as one build phase, and its probe partitions are then streamed against it as
one probe phase. ``qae_grace_route`` removes the eos of every reload except the
last one of a phase, so qae_hash sees a single stream. Right and full outer
joins then run the unmatched scan, and the table is cleared while the next
batch is planned. A partition without records is not reloaded unless it is the
last of its batch, because the last reload carries the eos. Because every key
lies in exactly one partition, the join of a batch equals the union of the joins
of its pairs. Reloaded records carry recomputed hashes and their original row
IDs and payloads, so results need no translation.

Phases follow each other as soon as qae_hash is done. The sequencer does not
wait for qae_out between phases, because results need no order and the job
sequencer waits for every phase's results before the completion.

A batch is skipped when it cannot give a result: no build and no probe
records, no probe records unless the join scans for unmatched build rows, or
no build records under inner, semi and right outer joins. A batch without build
records under the other joins still streams its probe partitions, whose rows
are then all unmatched. NOT IN needs no special case here, because a build
side with a null key never reaches the probe side.

Second level
~~~~~~~~~~~~

When the reload of a single build partition p fills the table, the table is
cleared and p is partitioned again at level 1 (hash bits [25:20]) into the
level-1 directories, which leaves the level-0 directories intact for the
partitions after p. The sequencer runs Clear with level 1 and side 0, a
histogram pass over the reload of build partition p, Allocate from the current
``alloc_end_o``, a scatter pass over the same reload and Flush. The probe
partition p follows as side 1 at level 1. The 64 level-1 pairs are then joined
in batches as above, and the walk continues with partition p + 1 at level 0.
Scratch space is never reused within a job, so level-1 regions lie after
everything placed before them.

Chunked join
~~~~~~~~~~~~

A level-1 build partition that still fills the table is joined in chunks. This
happens when one key has more rows than the table has entries, because a hot
key keeps its hash at every level. The first chunk is what the failed build
left in the table, which is exactly the records before the row that did not fit
(row F). A chunk is joined with the probe partition, the table is cleared, and
the next chunk is built from the same reload, in which the route drops every
record before the one with row ID F. Row IDs are unique within a partition, so
this finds the cut exactly. The last chunk is the one whose build does not fill
the table.

Two match states make the result exact, and each must cover the whole of the
other side. A build row is unmatched when no probe row of the partition matches
it, and its match bit in the table lives only while its chunk is loaded. A probe
row is unmatched when no chunk matches it, and its bit lives in a probe match
bitmap in ``qae_grace_chunk`` that holds ``ChunkBitmapRows`` rows. We
therefore cut the probe partition into segments of ``ChunkBitmapRows`` rows in
reload order and run one round of chunks per segment:

.. code-block:: text

   for each probe segment s
     for each chunk c
       build chunk c
       match pass over the whole probe partition      (round 0 only)
       bitmap pass, results of segment s kept
       scan of chunk c for unmatched build rows       (round 0 only)

The match pass is a probe with the join's own table configuration minus the
unmatched probe rows. It streams the whole probe partition, so when the scan of
chunk c runs, the match bits of chunk c have seen every probe row. Pairs and
unmatched build rows come only from round 0, so each appears once. The bitmap
pass is a probe with ``first_match_only`` and ``emit_unmatched_probe`` set,
which gives exactly one result per probe row in probe order. ``qae_grace_chunk``
counts these results, so result n belongs to probe row n of the partition, and
keeps only the rows of the current segment. The bit of a row records a match in
any chunk of the round so far. A semi join emits a matched row whose bit was
clear, and in the last chunk the other joins emit an unmatched row whose bit is
still clear. Every probe row lies in exactly one segment, so it is emitted at
most once. The first chunk of a round ignores the bits it reads, so the bitmap
needs no clear between rounds.

The opposite order, every segment inside each chunk, would keep the table match
bits but would need the probe bitmap to remember every probe row of the
partition across chunks, which is the limit we are avoiding.

.. list-table::
   :header-rows: 1
   :widths: 18 26 26 30

   * - Join
     - Pairs
     - Unmatched build rows
     - Probe rows
   * - inner
     - match passes of round 0
     - none
     - none
   * - left outer
     - match passes of round 0
     - none
     - unmatched, from the last chunk of the row's round
   * - right outer
     - match passes of round 0
     - scans of round 0
     - none
   * - full outer
     - match passes of round 0
     - scans of round 0
     - unmatched, from the last chunk of the row's round
   * - semi
     - none
     - none
     - from the first chunk of the round that matches the row
   * - anti, NOT IN
     - none
     - none
     - unmatched, from the last chunk of the row's round

Inner and right outer joins need no bitmap, so they always run one round. A
probe partition of P rows takes max(1, ceil(P / ``ChunkBitmapRows``)) rounds
under the other joins. P is the record count in the directory entry of the
probe partition. A chunked batch is always a single pair, and qae_part counts
exactly the records it writes, so P is also the number of records the reload
returns and the number of results of a bitmap pass. ``qae_grace_chunk`` gets P
and asserts that every bitmap pass ends exactly at it.

For example, with three chunks and a probe partition of 70,000 rows, a full
outer join runs three rounds. Round 0 builds three chunks and runs three match
passes, three bitmap passes and three scans, and rounds 1 and 2 each build the
three chunks again and run three bitmap passes. If no chunk matches the probe
row at position 40,000, the bitmap pass of the third chunk in round 1 emits it.

Every round rebuilds its chunks from the build reload. Chunk 0 is built without
a cut, and each later chunk is cut at the row recorded when the chunk before it
filled the table in the same round. The chunks come out the same in every round
for three reasons. The reload returns the records in partition order, because
qae_axi returns the data of a read client in request order and the decoder
parses the groups in order. Reloaded records go straight to qae_hash, past the
Bloom filter and the predicates. The capacity and the insert rules do not
change. An assertion in ``qae_cmd_grace_pairs`` compares the chunk count and the
sum of the cut row IDs of every round with those of round 0.

The spill decoder cannot start inside a partition, because groups have no
index, so every bitmap pass reads the whole probe partition and drops the
results outside its segment. A chunked pair with C chunks and S rounds reads
its build partition C x S times. It reads its probe partition C x (S + 1) times
under left and full outer joins, C x S times under semi, anti and NOT IN, and C
times under inner and right outer joins. ``bytes_read`` counts every one of
these reads. The specification gives ``bytes_read`` of a grace join only as a
lower bound, because a reload reads the coded size of its partition, which
depends on the encoder's option choice. A missing or repeated match or bitmap
pass changes the results and is caught there, but a repeated build alone would
show only in time and ``bytes_read``. No chunk or round writes scratch memory,
and ``parts_spilled`` counts the pair once, when it is planned.

An error or an abort in the middle of a round ends the job by the usual
sequence. The flush returns the sequencer to idle and resets the position
counter of ``qae_grace_chunk``. Results written so far stay in the output
region. The bitmap contents left behind do no harm, because the next round or
job starts with a first chunk.

``ChunkBitmapRows`` is a package parameter, 32,768 at full size and 512 at the
reduced size, so that tests of the reduced build reach segment edges with small
tables. A testbench build can also define ``QAE_CHUNK_BITMAP_ROWS`` to any power
of two of at least 8. Results do not depend on it.

The job sequencer counts the phases of a job in 16 bits, and a long chunked
join can pass 65,536 phases (round 0 adds four per chunk and every later round
two). It waits for qae_out by comparing the two counts for equality, which
works modulo 65,536, and its assertion compares their difference.
