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

   key beats --> stage --> ring (2 blocks, RAM) --> bitonic pipeline --> words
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
     - Job state, the chain of levels and the level bypass for short runs.
   * - ``qae_rungen_intake``
     - A stage of six records that takes beats of up to four, the ring of
       two blocks in RAM, the record count, and the block and run
       boundaries.
   * - ``qae_rungen_bitonic``
     - The reader of the ring, the ten compare-exchange stages and the output
       queue, which drops the pads.
   * - ``qae_rungen_commute``
     - The commutator that pairs records j apart in one word, and puts them
       back.
   * - ``qae_rungen_level``
     - One merge level, with the page and sequence lists, one reader, one
       merge node that stays open across pairs, and the output packer.
   * - ``qae_rungen_buffer``
     - The pages of a level in banks of one-port RAM with rows of two words,
       the gather register, the write queue and the pair registers.
   * - ``qae_rungen_write``
     - Top-K, line addresses, burst forming and the request and data queues.
   * - ``qae_rungen_pkg``
     - Sizes, the word and descriptor types, the page size and the bitonic
       stage tables.

The record order is ``qae_merge_pkg::order_of``, and the levels use the merge
tree's node (``qae_merge_node``) with two picks per cycle and wider windows
(see Merge levels). Its windows and slice registers are packed arrays,
because Yosys turns unpacked ones into memories with hundreds of ports, and
the flattened check of a single node with two picks then takes about seven
minutes, against 3 s with packed arrays.

Unlike the merge tree, whose nodes keep only the key, a level's node keeps
the key and the row ID, which it compares, and the payload, which it carries
along. The reserved word is always zero here, so the node leaves it out and
the packer puts zero back. We keep the row ID in the compare for two reasons.
The unit orders by key and row ID whatever order the row IDs arrive in, and
the bitonic network is not stable, so it needs a unique tie-break in any
case. The payload stays in the node because a level's buffer has a single
read port, which feeds the nodes every cycle. Fetching the rest of each
record from the buffer at the output, as the merge tree does at its root,
would take two more reads per cycle (two records of either side, at any
alignment), so two more copies of every level buffer (2 x 4,632 words of 128
bits, 1.19 Mbit) and pages held until the output has passed them, to save
37 Kbit of flops.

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

Intake
------

Beats land in a stage of six records, and the stage writes one word of two
records per cycle into a ring of 16 words (two blocks) in a
``qae_ram_1r1w``. A beat of four is taken whenever it fits beside what the
stage keeps after this cycle's word, so full beats are taken every other
cycle, which is two records per cycle. Words never straddle a block, because
blocks start at every 16th record of the job.

Each block is announced to the network by a descriptor (records, end of run,
end of job) once its last word is in the ring. A full block is held back as
pending until the stage shows a later record or the eos beat has arrived,
because only then do we know whether it ends the job. An empty eos beat may
also come after the last records have left the stage, and the open block is
then announced as the last one. The block that ends a
run (every ``run_records`` / 16 blocks) or the job is marked. A short last
block simply has fewer records.

Bitonic network
---------------

The 16-record network has ten compare-exchange stages, and we run it as one
streaming pipeline that takes a word of two records per cycle and gives one
back. Every stage has a single compare-exchange unit on the two lanes of the
word, so the network has ten comparators where a network that holds whole
blocks needs 80. A block is eight words long in every stage, pads included,
so a new block can enter every eighth cycle, which is the rate of level 0.

A stage whose partners are j records apart (j of 2, 4 or 8) needs each pair
in one word. A commutator puts them there. It delays lane 1 by j/2 words,
swaps the lanes of the words whose index within the block has bit
log2(j/2) set, and then delays lane 0 by j/2 words. For j of 2 the words
(0,1) (2,3) (4,5) (6,7) come out as (0,2) (1,3) (4,6) (5,7). The same
commutator after the compare-exchange puts the records back in their
natural order, because the permutation is its own inverse. Stages with j of
1 compare the two lanes as they are. A record carries one direction bit
through the first commutator of its stage, taken from its position before
the stage (bit log2(k) of the position in a stage of group size k), so the
compare-exchange knows whether the pair sorts upwards or downwards without
working out the permutation.

Each compare-exchange takes two cycles. The first compares the three 64-bit
slices of the two lanes (pad and key bytes 0 to 7, key bytes 8 to 15, row ID)
and registers the records with the six slice results, and the second
combines the results and exchanges the lanes. No cycle holds a compare wider
than 65 bits.

The whole pipeline moves together on one advance signal, which is low only
while the two-word output queue is full, so a block never has a gap inside
it. Between blocks a bubble may enter, and the commutators stay correct
because their switches follow the word index carried beside the data and do
not swap bubbles. A word swaps only when its index has bit log2(j/2) set, so
it lies at least j/2 words into its block, and the delayed lane then holds a
word of the same block (a block is eight words and j/2 at most four). The reader starts a block in the cycle of the previous
block's last slot, so full-rate input leaves no bubbles at all. It reads the
block's words from the intake ring and makes up the words past the block's
count as pads, which sort above every real record. A word that comes back
from the ring in a cycle without an advance waits in a hold register.
The block's descriptor waits in a queue of eight, the most blocks the
pipeline can hold, and at the output the pad words are dropped. The
latency is 34 cycles.

Records are ordered on key and row ID, as everywhere in the unit. The network
is not stable by itself, and the row ID is what makes the order of equal
keys that of the input. Row IDs are positions in the input table, and
later merge passes and top-K keep them, so the order holds in every pass. Nothing
else of a record is needed by the order, but the payload stays with the key
and row ID in the pipeline. Gathering it at the output by an index would
need a store of every block in flight with two reads at any position per
cycle, and it saves only 64 of the 225 bits a record carries.

.. list-table:: Cell estimate of the network at full size
   :header-rows: 1
   :widths: 52 16 16 16

   * - Block
     - Flops
     - Cells
     - Today
   * - Compare registers, 10 stages of 2 x 225 bits and 6 slice bits
     - 4,560
     - 9,100
     -
   * - Commutator delays, 2 x (2 + 4 + 2 + 8 + 4 + 2) records of 225 bits
     - 9,900
     - 19,800
     -
   * - Commutator switches, 12 of 2 x 225 bits
     -
     - 5,400
     -
   * - Exchange multiplexers, 10 of 2 x 225 bits
     -
     - 4,500
     -
   * - Comparators, 10 of 161 bits in three slices
     -
     - 5,000
     -
   * - Hold register, output queue of two words, tags, reader, descriptors
     - 2,100
     - 5,000
     -
   * - Total
     - 16,560
     - about 49,000
     - 411,158 cells, 16,713 flops

A flop counts as two cells because every one of them has an enable. The
estimate leaves the two levels of buffers that the 450-bit advance and select
nets need to the mapper.

Merge levels
------------

Level l merges pairs of sequences of up to 16 x 2^l records. Sequences arrive
as words of two records, always starting a new word, and go to sides A and B
in turn. A sequence that ends a run has no partner, so it goes to A and the
next sequence goes to A again. Every sequence pushes a descriptor (words, odd
length, end of run, end of job) when its last word is written.

Both sides share one buffer of pages. A page is 16 words (8 at level 0, where
a sequence is 8 words), and every sequence starts a page of its own. The
writer takes the lowest free page from a map of free pages and appends its
number to the page list of its side. The reader returns a page to the map once
it has read the page's last word. A word reaches the buffer a cycle after
it is taken, from registers, because the lowest free page comes from a
search of the map in the take cycle. The word counts of the sides follow the
rows as the buffer writes them (see Level buffer), so the reader never reads
a word before it is in the RAM. A merge draws unevenly on its inputs, but
the level takes in one word per cycle and sends out one, so what it holds
stays close to one sequence however the draw goes. Each buffer therefore
holds one sequence of the level and four spare pages.

A pair starts once A holds a whole sequence and fewer than two pairs are
open. Its A descriptor is taken at the start, and B is merged while it
streams in, so a level never waits for the whole of B. A sequence that ends
a run is merged with an empty B and comes out unchanged. The buffer has one
read port, and each cycle the reader reads one word of either side, only into
room the node has left after the word arriving in this cycle. A side reads
its sequences in order, so a word of the next pair may follow the last word
of the current one on the same side. The pair whose output is due goes
first, and of two candidates the side with more room is read.

Each level has one node, ``qae_merge_node`` with two picks per cycle,
``Room`` set to 4, the row ID compared, the payload carried and ``Stream``
set. Its three slices (key bytes 0 to 7, key bytes 8 to 15 and the row ID)
are compared side by side and combined in the pick, so it compares four
candidates ahead on each input. Its windows hold 12 records per side, eight
more than the look-ahead, and those eight sit in a ring behind the front
stage (see the sort merge design note). The reader feeds one side per cycle
and its word reaches the node two cycles after the choice.

The node is never cleared between pairs. Two pairs can be open at once, the
one whose output is due (the current pair) and the next one, and every
record carries the parity of its pair in the node's run tag. A comparison
ranks both records before it compares their keys. A record of the current
pair has rank 0 and a record of the next pair rank 1, so the next pair only
starts to come out once the current one is empty, and no cycle is lost at
the boundary. For example, with A holding the last two records of pair 4 and
two records of pair 5, and B holding three records of pair 5, the next three
picks are the two of pair 4 and then whichever of A and B holds the smaller
first record of pair 5.

A side whose window is empty may still owe records of the current pair, so
every side counts the ends of sequences it has received for open pairs (0
to 2). A missing candidate ranks at least as high as that count. A diagonal
is only launched when every one of its lanes is decided, either by two
candidates that are both in the windows or by a missing one whose lowest
rank lies above the other's. For example, if B's window is empty and B has
sent the end of its current sequence, a record of the current pair on A
wins, but a record of the next pair waits for B's first record of the next
pair. The lane of the first pick of a new pair therefore waits for both
heads, which a merge needs in any case. The current pair closes once both
sides have sent its end and neither window starts with one of its records,
and the node then moves its current parity on and takes one end off each
count. A lone pair sends the end of its empty B once every earlier B word
has reached the node.

The level counts the records left in the current pair. It knows the length
of A at the start and adds that of B once the reader has read B's last word.
A cycle may pick the last record of one pair and the first of the next, and
the extra pick is taken off the next pair's count. The packer turns picks
into words, holding back one record between words, and queues them two
deep. A word never holds records of two pairs. When a record is held and a
pair has two records left, or when the next pair has a single record, only
one record is picked in that cycle, so no cycle makes more than one word.
The last word of a pair carries ``last`` with the pair's end-of-run and
end-of-job flags.

Levels above the run size pass words straight through, so a job with runs of
16 records goes from the network to the writer directly. The last level's
output is always one whole run per sequence.

Rate
----

The unit's rate is the rate at which it takes the sort input, that is the
records over the cycles from the start to the cycle in which the eos beat is
taken. Write
ready stays high for this figure. The write port takes two records per cycle
at most, so with ready low 10% of the time it caps any writer at 1.8 records
per cycle, and the last run can only be written after its last record has
arrived, so a start-to-done figure counts the drain of the last run as well.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Case
     - Records per cycle
     - Target
   * - ``perf_rungen``, four runs of 8,192 random records, input beats of
       four records without gaps, write ready high
     - 2.000 (32,768 records in 16,383 cycles)
     - 2

The test fails below two records per cycle. The intake takes a beat of four
every other cycle, so it has no slack, and a single cycle of stall anywhere
would show. In the run no level stalled its input.
The same job then runs again with write ready low 10% of the time and prints
its start-to-done rate for comparison, 1.456 records per cycle (1.460 with
the register-file buffers of the four-engine design). That figure is not a
target.
The last run drains for about 4,240 cycles after its last
record arrives, because every level still holds about half of its last pair
when its input ends and sends one word per cycle (2,048 cycles at level 8,
1,024 at level 7 and so on).

On the same test, the design with two buffers per level, one read port per
buffer, windows of 12 records and a ten-stage pipelined network measured
1.770 records per cycle, and 1.41 from start to done with write ready low 10%.

RAMs
----

The intake ring is one ``qae_ram_1r1w`` of 16 words. Each level keeps its
pages in banks of one-port RAM (``qae_ram_1p_bank``) with rows of two words
(1,024 bits), so a row is four ``fakeram7_256x256`` or ``fakeram7_64x256``
macros side by side. Even rows and odd rows sit in different banks, and each
half is cut into banks of at most 256 rows. Every bank has its own address
multiplexer, so no address net drives more than four macros, and a write
data bit drives one macro pin per bank.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Size
     - Words per level buffer, levels 0 to 8
     - Total
   * - Full (runs of 8,192)
     - 40, 80, 96, 128, 192, 320, 576, 1,088, 2,112
     - 4,632 words, 2.37 Mbit
   * - Reduced (runs of 1,024)
     - 40, 80, 96, 128, 192, 320 (levels 0 to 5)
     - 856 words, 0.44 Mbit

A level's buffer is one sequence of the level (8 x 2^l words) plus four spare
pages. The spare pages cover the partly read pages at the heads of A and B
and the partly written page of the sequence coming in, and they let a level
run a little behind its input without stopping it.

Level buffer
------------

A level writes one word and reads one word per cycle, and a one-port RAM of
words could do only one of the two. With rows of two words, the writes need
a RAM cycle every other cycle and so do the reads. In a single bank that
leaves no spare cycle at all, and in the first build of this buffer (one
bank per level) level 0 stalled its input 1,001 times in ``perf_rungen``.
With even and odd rows in different banks every bank is busy about half the
time.

Writes. An even word waits in a gather register until the odd word of its
row arrives, and the pair is then queued for the RAM. The last word of a
sequence is queued alone when it is even, and the other half of its row is
written with whatever the gather register holds. That half is never read,
because the reader reads only words that were counted as written and every
sequence starts a page of its own. The queue holds three rows. A queued row
is written in the first cycle in which no read uses its bank, and the word
count of its side follows that write, so the reader never sees a word that
is not yet in the RAM. A word that completes a row is taken only while the
queue has room for it after the row pushed in this cycle, which keeps the
pop (a function of the reader's choice) out of the level's ready. With two
rows level 0 still stalled 209 times, and with three it never stalls.

Reads. The reader reads the words of a side in order, so an even word is
always read before the odd word of its row. An even read takes the RAM and
keeps the odd half in the side's pair register, and the following odd read of
that side comes from the register. Reads have priority over queued writes
in their bank, because the nodes wait for them. A bank reads in one cycle
and gives its data in the next, as the old buffer did, so the reader and the
node see the same timing.

A read and a write meet in one bank when the queue's head row belongs to the
bank that an even read uses in that cycle, and the write then waits. Each
side alternates even and odd reads, so at most two even reads (one per
side) come in a row before both sides read an odd word, and the head waits
at most two cycles. The bound is an assertion (``HeadWaitBounded``).

A level may read the sequence it is still being given (side B streams in
while the pair is merged). If the newest word of B is even, it waits in the
gather register until the level before sends the odd word. That word always
gets in, because it needs no new page and the write queue drains within two
cycles, so B is held up only as long as the level before is.

.. list-table::
   :header-rows: 1
   :widths: 20 22 22 18 18

   * - Level
     - Rows
     - Banks
     - Macros
     - Before
   * - 0 to 4
     - 20, 40, 48, 64, 96
     - 2 of ``fakeram7_64x256``
     - 8 each
     - 8, 8, 8, 8, 16
   * - 5, 6
     - 160, 288
     - 2 of ``fakeram7_256x256``
     - 8 each
     - 24, 40
   * - 7
     - 544
     - 4 (2 x 256 and 2 x 16 rows)
     - 16
     - 72
   * - 8
     - 1,056
     - 6 (4 x 256 and 2 x 16 rows)
     - 24
     - 136
   * - Total
     -
     -
     - 96 (48 reduced)
     - 312 ``fakeregfile_128x64``

The one-port macros hold fewer bits per area than the register files, and
the small levels fill only 10 to 48 of the 64 rows of theirs, so the macros
of the levels take about 199,000 µm² against about 88,000 µm² before (macro
footprints, without halos). That is the price of the address nets, and it
is listed under Known limits.

.. list-table:: Cell estimate of the buffer logic of level 8
   :header-rows: 1
   :widths: 52 16 16 16

   * - Block
     - Flops
     - Cells
     - Today
   * - Gather register, one word
     - 512
     - 1,000
     -
   * - Write queue, three rows of 1,024 bits with row, side and count
     - 3,110
     - 6,200
     -
   * - Pair registers, one word per side
     - 1,024
     - 2,050
     -
   * - Read data multiplexer, six banks of 1,024 bits, and the output
       select between the RAM and a pair register
     -
     - 6,100
     -
   * - Bank address multiplexers and selects, 6 of 8 bits
     -
     - 150
     -
   * - Total
     - 4,650
     - about 15,500
     - a 17-way read multiplexer of 512 bits (about 8,000 cells) and 136
       macros on one address net

The smaller levels need the same registers and a two-way multiplexer, about
12,000 cells each, so the nine buffers take about 115,000 cells, about
80,000 more than the old ones.

The page lists are ``qae_fifo`` queues of page numbers, as deep as the level
has pages (132 pages of 8 bits at level 8), and the map of free pages has one
bit per page.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Flops (full size)
     - Bits
     - Before
   * - Bitonic pipeline, compare registers, commutator delays, hold
       register and output queue
     - about 16.6 Kbit
     - 16.7 Kbit in four block engines
   * - Intake stage, six records
     - 1.5 Kbit
     - 8 Kbit ring of 32 records
   * - Node windows, 9 nodes of 2 x 12 entries of 225 bits (key, row ID,
       payload, pair parity)
     - 48.6 Kbit
     - 129 Kbit with 16 entries per side
   * - Slice results of the node comparators, 9 nodes of 4 slots of 4 lanes
     - 0.4 Kbit
     - 75 Kbit with the operands carried from slice to slice
   * - Page lists and free maps, levels 0 to 8
     - about 4 Kbit
     - none
   * - Registered buffer writes, gather registers, write queues and pair
       registers, levels 0 to 8
     - about 33 Kbit
     - 4.7 Kbit of registered writes

Cut for the budget
------------------

The unit run gave 1,861,922 cells with two nodes per level, and the nodes
were 1,290,455 of them. We cut where the cells are. Each level now has one
node instead of two, kept open across pairs as described under Merge
levels, so nine nodes remain.

The node's cells come from its windows, its lanes and its selects. The
estimate counts widths times stages. A field in the window is 225 bits (key
128, row ID 32, payload 64 and the pair parity), and a compared candidate is
160 bits. We count a flop of the front at five cells (the flop and a
four-way select), a flop of the ring at three (the flop, its enable and the
shared write bus) and a compared bit at three. The same count gives about
40,300 cells for the node of the last unit run, which mapped to about 71,700
there, so the figures in the last column are scaled by 1.8.

.. list-table:: Cell estimate of one level node
   :header-rows: 1
   :widths: 52 16 16 16

   * - Block
     - Flops
     - Count
     - Scaled
   * - Front stage, 2 sides x 4 entries x 225 bits
     - 1,800
     - 9,000
     - 16,200
   * - Ring, 2 sides x 8 entries x 225 bits, and its two bank reads per side
     - 3,600
     - 13,500
     - 24,300
   * - Comparators, 2 diagonals x 4 lanes x 160 bits, and the ranks
     -
     - 3,900
     - 7,000
   * - B selects, 2 diagonals x (3 + 2 + 1) x 161 bits
     -
     - 1,900
     - 3,500
   * - Pick selects, 2 picks x 225 bits from four entries
     -
     - 1,400
     - 2,500
   * - Slice ring, counts, end counts, lane decisions
     - 100
     - 1,000
     - 1,800
   * - Total
     - 5,500
     - 30,700
     - about 55,000

Nine nodes come to about 495,000 cells. With the write queues (141,179),
the other buffer logic (121,099), the level logic (160,480, of which about
20,000 go with the second node), the network (97,862) and the rest (50,847),
the unit comes to about 1,046,000 cells, still over the budget of 600,000.
We weighed three more cuts.

* A ring of four records per side (``Room`` 2) takes 1,800 flops and about
  13,600 scaled cells off a node, about 122,000 in nine nodes, but the last
  node with four records of room lost about one cycle in 30. It is tried
  and kept only if ``perf_rungen`` stays at 2.000.
* Taking the payload out of the windows into an in-order queue per side
  keeps the same 768 bits per side in flops, and the queue's write decode
  and two read selects of twelve entries cost about as much as the front
  and ring selects they replace, so it saves nothing worth its control.
* Writing a row at once when its bank is free and keeping only one queued
  row would save about two thirds of the write queues (about 94,000
  cells). A queue of two rows already stalled level 0 209 times, so this
  needs a reader that yields to writes, which was not designed here.

The budget therefore stays open after this cut, and what remains is listed
under Area.

Area
----

The plan's budget for the unit is 600,000 cells at full size as ``make
synth`` maps them, macros excluded. With one node per level the unit maps
to 1,079,357 cells, of which 108 are macros, so 1,079,249 standard cells.
The same run on the two-node levels with the node of one compare stage gave
1,593,340, and the release started at 1,944,013. The unit is still over its
budget. The table gives where the cells sit (``make synth-one
SYNTH_TOP=qae_rungen``, see the timing note).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Part
     - Cells
     - Two nodes per level
     - Estimate
   * - Nine merge nodes with their windows (43,648 of the 57,531 cells of a
       node are its two windows)
     - 517,783
     - 1,021,868
     - about 495,000
   * - Nine level buffers, of which 141,179 in the write queues
     - 262,278
     - 262,278
     - unchanged
   * - Level logic (lists, readers, packers, output queues)
     - 150,489
     - 160,495
     - about 140,000
   * - Bitonic network with its commutators and queues
     - 97,863
     - 97,863
     - unchanged
   * - Intake, writer and the rest
     - 50,836
     - 50,836
     - unchanged

The nodes came within 5% of the estimate. What is left over the budget is
479,249 cells, and no single part covers it. A window maps to about eight
cells per bit (21,824 cells for 12 entries of 225 bits), so the windows
alone are 392,832 cells. The next cuts are a window whose entries do not
move, or a level that needs less look-ahead room, and a write path for
the buffers without the row queues. We tried two smaller changes on this
design and kept neither:

* Windows with four records of room per side (``Room`` 2) dropped
  ``perf_rungen`` to 1.939 records per cycle (523 input stalls at level 0).
* Write queues of two rows dropped it to 1.998 (25 input stalls at level 0).

A buffer of one-word lanes (word w in lane w mod 4, four lanes per level,
no gather or pair registers and a queue of words that writes up to two
per cycle) passed ``rungen_random`` but stalled level 0 570 times in
``perf_rungen`` with a queue of five words, for a reason we did not find,
so it is not in the unit.

Flush, abort and reset in mid-sort
----------------------------------

A clear drops the valid tags of every word in the bitonic pipeline, the hold
register, the descriptor queue and the output queue, and it empties the
write queue of every level. Data registers keep their contents and are never
used without a valid tag. The gather and pair registers need no tag, because
every sequence starts with an even word, which fills the gather register,
and every odd read follows the even read of its row. A row at the head of a
write queue may still be written in the clear cycle, which changes nothing
that is read later.

The merge node of every level is cleared with the level. Its window counts,
ring of diagonals, current parity and end counts return to zero, and so do
the level's pair contexts, so nothing of an aborted job's two open pairs
reaches the first pairs of the next job. A reset does the same.

End of a job, flush and abort
-----------------------------

The eos beat closes the last block, which carries the end of the job through
the levels to the writer. The writer pulses ``done_o`` once it has taken the
last word of the last run and both of its queues are empty. A job without
records pulses ``done_o`` right after its eos beat.

A flush, an abort and a start all clear every level, node, queue, page map
and counter in one cycle. RAM contents are left as they are, because every
word is written before it is read.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Property
   * - ``OutSorted`` (bitonic)
     - Every block leaving the pipeline is sorted, pads last.
   * - ``NoGapInBlock``, ``DescRoom`` (bitonic)
     - The words of a block enter the pipeline in consecutive advances, and a
       block starts only when its descriptor has room.
   * - ``SwapMeetsWord`` (commutator)
     - A word whose lanes swap always meets a word in the delayed lane, so no
       bubble sits inside a block.
   * - ``ReadAfterEven``, ``QueueRoom``, ``HeadWaitBounded`` (buffer)
     - An odd read follows the even read of its row on the same side, a row
       is queued only into room, and the head of the queue waits at most two
       cycles for its bank.
   * - ``OutOrdered``, ``PairOrdered`` (node)
     - The output of every merge node is ordered within each pair.
   * - ``ArrivalParity``, ``EndsBounded``, ``NoEarlyDry`` (node)
     - A side sends records of the current pair until it has sent that
       pair's end and records of the next pair after it, no side has more
       than two open ends, and every pick takes a record that is in its
       window. A record of a third pair would arrive with the current parity
       and fail ``ArrivalParity``.
   * - ``NextAfterEnd``, ``OneWordPerCycle``, ``NoNodeEnd`` (level)
     - A record of the next pair is picked only in the cycle in which the
       current pair ends, and then alone, and the packer never makes two
       words in one cycle.
   * - ``OutHeld``, ``ReqHeld``, ``DataHeld``
     - An offered word, request or line stays unchanged until taken, unless
       the unit is cleared.
   * - ``PickWithinPair``, ``OtherNodeSilent``, ``PushFits``
     - A node never picks past the end of its pair, the node whose output is
       not due sends nothing, and the packer only pushes into room.
   * - ``PageFree``, ``ReadHasPage``, ``PageListRoom``
     - A new page is only taken when one is free, and the reader only reads
       a side that has a page.
   * - ``SequenceFits``, ``RunBoundaryOnBlock``, ``WholeRunsOut``
     - A sequence fits its level, run boundaries fall on block boundaries,
       and the last level sends whole runs.
   * - ``AnnounceFits``, ``ReadOfWrittenWord``, ``LoadIntoLoading``
     - The intake never announces more blocks than it can queue, the ring is
       only read where it was written, and ring words only go to an engine
       that is loading.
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
       last record (also with 90% gaps, so it comes after the last records
       have left the intake stage), and write ready low half the time.
   * - ``rungen_stop``
     - A flush, an abort or a reset at a random time in mid-job, six times.
       Nothing may be offered afterwards, and a clean job follows each one.
   * - ``perf_rungen_sorted``
     - Four runs of 8,192 records in ascending order (equal keys, rising row
       IDs) and four in descending key order, each at two records per cycle
       with write ready high. Every merge then takes all of one side first,
       so each pair ends on one side while the other already holds records
       of the next pair.
   * - ``perf_rungen``
     - Four runs of 8,192 random records with write ready high, checked as
       above. Prints ``PERF perf_rungen``, the pairs, input stalls, output
       gaps and cycles without a read of every level, and then the
       start-to-done rate of the same job with write ready low 10% of the
       time, for comparison only.

The first nine tests pass on this RTL at full size through the test runner
(``scripts/run_tests.py --filter rungen``), with ``perf_rungen`` at 2.000
and no input stall at any level. ``perf_rungen_sorted`` measures 2.000 with
ascending keys and 1.986 with descending keys (124 input stalls at level
0), so it is on the known list. The two-node levels before this change gave
exactly the same figures on the same test.

The bounded proofs ``merge_rungen_order`` and ``merge_rungen_cover`` of
``make formal`` still take the level's node with ``Stream`` off, one pair
per job, and pass. The streaming form, with pairs back to back, is checked
only in simulation, by the node's and the level's assertions in every
rungen and sort test. The reduced size passes lint, and it is
simulated only inside the engine, by the sort tests of the reduced build
(``sort_random``, ``sort_formats``, ``sort_topk``, ``sort_topk_runs``,
``sort_f64``, ``sort_nulls``, ``sort_pred`` and ``sort_runs``), which pass
with the streaming network and the banked buffers.

The flattened Yosys check of ``rungen`` takes about 67 s of CPU time and
1.5 GB (``rungen_reduced`` 50 s and 1.1 GB), so both builds are checked by
``make elab`` in CI again. On a machine loaded to about four jobs per core the
same checks took 7.7 and 6.5 minutes of wall time.

Known limits
------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Limit
     - Reason
   * - The unit is over its budget of 600,000 cells with 1,079,249 standard
       cells (see Area), after two attempts. It meets the clock whole with
       506.2 ps of slack before placement.
     - The nine node windows map to about eight cells per bit, and the
       level buffers keep their row queues, because the cheaper write paths
       tried so far stall the input.
   * - The macros of the level buffers take about 199,000 µm², against about
       88,000 µm² in register files before.
     - Rows of two words in one-port macros with at most four macros on an
       address net. The small levels fill only part of their 64-row macros.
   * - The node windows (48.6 Kbit) and the comparators of nine merge nodes
       are flops, and the windows are deeper and wider than in the merge
       tree. A node with its two windows maps to 57,531 cells in the unit
       run.
     - Windows with four records of room per side cost 523 input stalls at
       level 0 in ``perf_rungen``. The row ID and payload stay in the
       windows for the reasons given under Structure.
   * - The scratchpad is 2.37 Mbit, above the plan's 2 Mbit.
     - One sequence per level plus four spare pages, which cover the partly
       read and written pages.
   * - ``perf_rungen`` has no margin, and one cycle of input stall fails it.
     - The intake takes exactly two records per cycle.
   * - Descending keys are taken at 1.986 records per cycle
       (``perf_rungen_sorted``, known), with input stalls at levels 0 to 3.
     - Not measured further. The two-node levels gave the same figure.
