Sort merge design note
======================

qae_merge reads up to 64 sorted runs of 32-byte sort records from scratch
memory and merges them into one sorted stream of two records per cycle for
qae_out. Records are ordered by their 16-byte normalized key, memory byte 0
first. Records with equal keys leave in run order, lower run first, and the
records of one run keep their order in the run. The reduced size merges
eight runs.

A job starts with a run setup of one run per cycle. The prefetch then fills
a pool of 1,024 lines shared by the runs through read client ``RdMerge``.
Only the keys go into the tree of two-way merge nodes. Every node adds its
side bit to the record, so the root knows which run each of its picks came
from, and takes the row ID, reserved word and payload from the head of that
run's blocks in the pool.
The root and the two nodes below it pick two records per cycle, every other
node one.

.. code-block:: text

   RdMerge --> key banks (even runs, odd runs) --> 64 leaf windows (keys)
          |                                                  |
          |       32 nodes, 16, 8, 4 (one key per cycle)     |
          |       2 nodes, root (two keys per cycle)         v
          +--> tail RAMs (two copies) --> record fetch <-- root picks (key, run)
                                               |
                                  top-K, output FIFO --> qae_out

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``qae_merge``
     - Job state, run setup, the tree, top-K, the record fetch stages, the
       output FIFO and the stream checks.
   * - ``qae_merge_fetch``
     - The pool's block lists, request issue, the two key banks and their
       feeders into the leaf windows, the tail RAMs and the run heads.
   * - ``qae_merge_pool_free``
     - The free blocks of one half of the pool.
   * - ``qae_merge_pool_pick``
     - The pipelined minimum that names the run of the next burst.
   * - ``qae_merge_node``
     - The window control of both inputs, the diagonal ring, the sliced
       comparators and the pick logic of one node.
   * - ``qae_merge_window``
     - One input window of a node, with its front stage and, in two-record
       nodes, the ring behind it.
   * - ``qae_merge_pkg``
     - Sizes, the link and tail types, and the key and record order
       functions.
   * - ``qae_sort``
     - The sort unit in ``qae_top``: run generation, the pass sequencer and
       the sharing of ``WrRun`` between them.
   * - ``qae_sort_pass``
     - Merge pass sequencer with its run table, ``qae_merge`` and the run
       writer.
   * - ``qae_sort_write``
     - Run writer of the extra merge passes.
   * - ``qae_sort_pkg``
     - The sort job configuration and the run size and fan-in rules.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Description
   * - ``start_i``, ``cfg_i``, ``run_table_i``
     - in
     - Start of a job (``merge_cfg_t``, ``merge_run_t`` per run). The
       configuration is taken in the start cycle, and the run table is read
       during the setup that follows, one run per cycle.
   * - ``flush_i``
     - in
     - Empties the unit at once. Outstanding reads must be dropped by
       qae_axi at the same time.
   * - ``abort_i``
     - in
     - Stops the job. No read is requested after the abort cycle except one
       already offered, the tree stops, and ``busy_o`` falls once every
       outstanding read has returned.
   * - ``rd_req_*``, ``rd_data_*``
     - out/in
     - Client ``RdMerge`` of qae_axi. Read data is always taken.
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - out/in
     - Sorted records (``sort_beat_t``), lanes packed from lane 0, eos on
       the last beat.
   * - ``busy_o``
     - out
     - High from the start until the eos beat has left and every read has
       returned, or after an abort or error until the reads have returned.
   * - ``err_o``
     - out
     - A read beat came back with ``err`` set. The job stops as on an
       abort. Sticky until the next start.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Meaning
   * - ``use_table``
     - Runs come from ``run_table_i`` (base and record count per run) when
       set. Otherwise run r starts at ``base`` + r x ``run_records`` x 32,
       every run holds ``run_records`` records and the last one holds what
       is left of ``records``.
   * - ``base``, ``run_records``, ``records``
     - Layout of uniform runs. ``run_records`` must be even so that every
       run starts on a 64-byte line.
   * - ``run_count``
     - Number of runs, up to 64 (8 reduced). Runs at and above it are empty.
   * - ``topk_en``, ``topk``
     - Stop after ``topk`` records. With ``topk`` of zero the stream is a
       single eos beat and no run is read.

Run bases in the table must be 64-byte aligned. A run with an odd record
count ends in a line whose upper half is ignored. Run setup takes 64 cycles
(8 reduced) whatever the run count, because empty runs must be closed in the
tree as well.

Prefetch
--------

The prefetch keeps 1,024 lines (1 KB per run on average) in a pool that is
handed out to the runs that need it. A fixed ring per run gave every run the
same 32 records per memory round trip, so when one run supplied the output
for a long stretch it ran dry every round trip while the other rings sat
full. ``merge_skew`` measured 0.14 records per cycle on 64 runs lying one
above the other with the rings.

Every line that arrives is split. Its two keys go to one of two
``qae_ram_1r1w`` key banks (512 x 256 bits each at full size), and the rest
of its two records (row ID, reserved word and payload, 256 bits) goes to
both copies of the tail RAM (1,024 x 256 bits each). The pool is cut into
256 blocks of four lines, and a block holds one burst. Block b keeps its
keys in key bank b[0] at line 4 x b[7:1] + l and its tails at line 4b + l of
both tail copies. The read tag is the block number (eight bits).

Even runs only take even blocks and odd runs odd ones, so the pool is two
halves of 128 blocks, one per key bank. Each bank then serves the leaves of
its own runs, as with the rings, and no leaf needs a multiplexer between the
banks. A single run can still use most of its half.

Each run keeps its blocks as a linked list. Per block we keep the next block
of its run, its last line, a done flag and the run that owns it. Per run we
keep the head block and record (for the root), the read block and line (for
the feeder), the tail block (for the next link), the next line address, the
lines left to request, the number of blocks it holds, the number of its
bursts in flight and its forecast key.

**Free blocks.** Each half hands out blocks 0 to 127 from a counter after a
start, and then from a free FIFO of 128 entries that the root's releases
refill, up to two per cycle. A start therefore needs no initialization pass,
and an abort leaves the counter and the FIFO to be reset at the next start.

**Guaranteed share.** A run that holds no block and has lines left to request
may always take a free block of its half. Any other run may take one only
while the free count of the half is larger than the number of such empty
runs in it plus two. The count of empty runs is registered, so it can be a
cycle old, and in that cycle at most two runs (one per root lane) can have
given back their last block, each adding a free block. The free count of a
half therefore never falls below its number of empty runs.

**Who gets the next burst.** Among the runs allowed to request, a run that
holds fewer than two blocks goes first. Among the others, the next burst
goes to the run whose fetched keys reach least far, because the merge takes
records in key order and that run will run dry first. Each run keeps a reach
key. When the newest burst of a run arrives, the reach becomes the upper
64-bit slice of the last key of its last line. Every request adds the span of
the run's last arrived burst, rounded down to a power of two, because the
keys in flight are not known yet. A run whose keys come in small steps
therefore keeps winning while it is drained, and a run whose last burst
spanned much of the key range falls behind after one request. While every
upper slice seen in the job is the same, the lower slice is used instead, so
that keys of up to eight bytes behind a constant first column still have a
forecast.

A run becomes a candidate for more than two blocks only once one of its
bursts has arrived, so a start hands out two blocks to every run and keeps
the rest of the pool for the runs that turn out to need it. A pipelined
minimum tree over the 64 runs (six levels, two registered stages) compares
the short-run bit, the reach and the blocks held, so equal reaches go to the
run that holds fewer blocks and then to the lower run. The second tie-break
matters when the keys of all runs agree in both slices for a while, because
otherwise run 0 would win every tie while another run drains down to its
share. The winner is rechecked against the current state when its request
is loaded, because the tree is two cycles old.

The draining run of an ordered input must have about 100 lines in flight to
cover the memory latency. A run may have at most 32 bursts (128 lines) in
flight, which covers one record per cycle, all that a lone run gets through
the one-pick nodes, and leaves the rest of its half to the runs that come
next. The two blocks of the first rule keep 16 records ready in every run,
which is what random runs need while another run is being filled.

**Blocks held by the tree.** A block stays held while any of its records sits
in a node window. The windows hold at most 32 x 2 x 4 + 28 x 2 x 3 + 3 x 2 x 8
= 472 records, which span at most 472 / 8 + 64 = 123 blocks, counting a
partly taken block at each end of every run. About 130 of the 256 blocks, 520
lines, are therefore left for prefetch in the worst case. One run drained at
one record per cycle needs 0.5 lines per cycle over 200 cycles, 100 lines (25
blocks) in flight, which fits in its half.

**Writing.** A burst is four lines, or fewer at the end of the run or of a
4 KB page, so qae_axi never splits it. qae_axi returns the bursts of RdMerge
whole and back to back, in the order they complete, so a single beat counter
gives the line of every beat within its burst. A beat is registered with its block, line and data,
and the RAMs are written from that register in the next cycle. Every write
address and write enable of the macros therefore comes straight from a
register. The last beat of a burst sets the block's done flag in the same
edge as its write.

**Feeding.** A block is fed only once all its lines have arrived. Each run has
a ready flag that says its read block is done. The flag is set when a block
is done and is its run's read block, and it is reloaded from the block's done
flag when the feeder moves the run to its next block, with a block finishing
in the same cycle forwarded. This keeps the feeder's choice to 64 flags,
without reading the block array at 64 places. The move happens in the cycle
after the block's last line was fed, from registers, so the lookup of the
next block is not in the same cycle as the feeder's choice, and the run is
not ready in between. Each bank has a feeder that
picks, in round robin, a run with a ready block and room in its leaf window
for one more record beside the records of the run already in the feeder
pipeline. The room counts the record that the leaf node takes in the same
cycle. The line goes whole when there is room for both records, and
otherwise as its first record, with the second following later. The chosen
line's address is registered, the keys are read in the next cycle and go
from the RAM output straight into the leaf window, with the end of the run
on its last record. The two banks can feed four records per cycle, twice the
rate of the root.

A line reaches the leaf window three cycles after the feeder has chosen it,
and a record can be picked only a cycle after it has entered the window,
because the node compares ahead. A record therefore holds its room in the
four-entry leaf window for at least four cycles. With whole lines and room
counted at the start of the cycle, a lone run was fed at about 0.67 records
per cycle. With the pick counted and single records, the window allows one
record per cycle.

**Release.** A block is freed when the root takes its last record. A run with
an odd count ends in a line with one record, so its last block is freed when
the root takes the first half of that block's last line. The block knows it
is the run's last one because it is the tail and the run has no lines left
to request, and the run's odd-length flag says the second half is empty. The
feeder uses the same two facts for the last line, so there is a single source
for the end of a run. A block holding a single record is always a run's last,
so the root can take two records of a run across at most one block boundary
per cycle.

This cannot deadlock. A node with at least one candidate on each input, or
an ended input, can always launch a comparison and pick, given room above it.
So if the tree stops while the output is taken, we can walk down from the
root along empty inputs that have not ended, and the walk ends at the leaf
window of some run r. Every window that can hold a record of r lies on that
walk, on the side we walked, so it is empty. Every record of r that was fed
has therefore been taken by the root, and every block of r that was fed whole
has been freed. So r either has a burst in flight, a done block to feed, or
no block at all, in which case the share gives it one.

Cases that the testbench must cover:

* Every run waiting with the pool empty. With 64 runs of 100 records and
  every block handed out, each empty run still gets its share.
* A run that ends inside a burst, on the first half of its last line, and a
  run of one record.
* Top-K stopping mid-pass with blocks held and bursts in flight. No block is
  released after the cut, busy falls when the reads have returned, and the
  next start resets the pool.
* Equal keys across runs, where the forecasts tie and the lower run wins.
* Abort and reset with bursts in flight. ``busy_o`` falls when the count of
  lines requested and not yet returned reaches zero. After an abort the
  beats still come and are written into their blocks, and the job sequencer
  starts the next job only after ``busy_o`` has fallen, so no late beat can
  land in a block of the next job. A flush clears the count in the cycle in
  which qae_axi drops the reads. The pass sequencer also waits for
  ``busy_o`` between the groups of a pass. The test is a new job in the
  cycle after ``busy_o`` falls.

Estimate, at the same 1.6 per counted cell. Per run 42 + 32 + 64 + 8 + 6 +
12 + 13 + 7 + 1 = 185 flops, 11,800 over 64 runs, with one shared address
adder and counter. Per block 7 + 2 + 1 + 5 = 15 bits, 3,800 flops, written at
one block per cycle and read at five places (the beat, two feeders and two
root lanes). The free FIFOs are 2 x 128 x 7 bits (1,800 flops) with two write
ports each. The minimum tree is 63 comparators of 73 bits and two stages of
registers (about 14,500 cells). The lookups of the feeders and the root lanes
and the owner read of the beat are about 8,500 multiplexer cells, and the
writes into the block array about 5,800. In all about 46,000 counted cells,
or 74,000 mapped, against about 25,000 counted for the per-run block state of
the rings, so the prefetch grows by about 30,000 mapped cells. The estimate
left out the hold multiplexers of the per-run fields and the winner
multiplexers of the tree. Mapped, the prefetch is 231,586 cells with its RAM
wrappers and macros against 122,967 with the rings, and the tree alone is
63,174 (timing note).

Merge nodes
-----------

A node merges inputs A and B. Each input is a window of candidates plus a
flag set when the input has ended. A candidate in the tree is the 16-byte key
and the run bits known so far. A node at the leaves keeps no run bits, and
each level above keeps one more, so the root's inputs carry five and the root
adds the sixth. Node n merges links 2n (A) and 2n + 1 (B), so A always holds
the lower runs, and a pick of A on equal keys is what makes equal keys leave
in run order.

A pick takes the smaller head, A on equal keys, and then the next pick
compares the winner's successor with the loser. Comparing 128 bits in one
cycle does not fit the clock, so the key is cut into two 64-bit slices (key
bytes 0 to 7 and 8 to 15). Both slices are compared side by side in the cycle
the comparison starts, and their result bits are registered. For the upper
slice we keep less-than and equal, and for the lowest slice only
less-or-equal, because A wins a full tie. A pick in the next cycle combines
the three bits of the comparison it needs (``lt_hi | eq_hi & le_lo``), which
is two gates. No comparator sits in the loop from one pick to the next, only
the selection of finished slice bits.

The comparator therefore has one registered stage, and the architecture's
rule that a node keeps as many candidates ahead as its comparator has stages
is met with room: a one-pick node keeps two and a two-pick node four. The
launch path (front multiplexer of up to four positions, the 64-bit compare
and the register) is the one the node had before, and the pick path grows by
the two gates of the combine.

The result of a comparison is usable one cycle after it starts, so we
compare ahead along the merge path by one pick. After k more picks the
heads will be A[i] and B[k-i] for some i from 0 to k. A diagonal of depth k
holds the comparison of A[d] with B[k-d] for every d from 0 to k. Each cycle
the node launches the next diagonal, relative to the current heads, once both
windows hold the candidates it needs (or the input has ended). Diagonals wait
in a small ring, oldest first. Each carries the number of picks from A since
it was launched, and when it reaches the front this number is the lane that
holds the comparison of the current heads.

For example, a one-record node keeps diagonals of depth 0 and 1. The depth-1
diagonal compares (A0, B1) and (A1, B0). If the pick in the launch cycle takes
A, the heads are then A1 and B0, and the next pick uses lane 1.

A node that picks one record per cycle has two lanes and looks two candidates
ahead on each input. A node that picks two records per cycle consumes two
diagonals per cycle, and its second pick reads the next diagonal at the lane
shifted by the first pick. It launches two diagonals per cycle, of depth up
to three, so it has four lanes and looks four candidates ahead. The ring has
two and four slots. Before this change the slice bits were combined in a
second registered stage, which cost a third lane in one-pick nodes and two
more in two-pick nodes, and a deeper window on each input.

Windows hold the look-ahead plus room for arrivals, so that a child can send
while the node picks. A child sends only when the parent window has room for
its candidates at the start of the cycle. The room is a parameter per node
kind:

.. list-table::
   :header-rows: 1
   :widths: 30 12 16 14 28

   * - Node
     - Lanes
     - Arrivals per cycle
     - Room
     - Window (front, ring)
   * - Leaf (32 nodes)
     - 2
     - 2, one line
     - 2
     - 4, none
   * - Inner one-pick (28 nodes)
     - 2
     - 1
     - 1
     - 3, none
   * - Two-pick (nodes 1 to 3)
     - 4
     - 1, or 2 at the root
     - 2 per pick
     - 4, 4
   * - Run generator level
     - 4
     - 2
     - 4 per pick
     - 4, 8

A one-pick child delivers at most one candidate per cycle, so the parent's
window takes arrivals only at its first free entry (``InPicks`` of 1) and has
no multiplexer for a second arrival. The leaves take a line of two keys from
the feeder, and the root takes up to two from each two-pick child. An inner
window of three still passes one record per cycle from a child that wins
every pick. The node starts a cycle with two candidates on that side, picks
one and receives one.

The node is shared with the run generator, where it compares the key and the
row ID in three slices (two with less-than and equal, the lowest with
less-or-equal) and carries the payload. The kept fields are packed side by
side into one window per input (key on top, then row ID, payload and run
bits), so a tree node holds no flop for a field it does not use.

A position beyond the last candidate of an ended input counts as larger than
any key. When both heads are beyond the end, the node sends the end of its
stream to its parent and stops. The ``NoEarlyDry`` assertion checks that a
pick never finds an input empty unless the input has ended, which is what the
launch condition guarantees.

Windows
-------

The front stage of a window holds the candidates that the comparators and
the picks read. It shifts by the records picked and refills behind them. In
a two-record node the rest of the room is a ring of four entries behind the
front that never moves. Even and odd entries of the ring form two banks, and
the two writes of a cycle and the two reads at the head always fall in
different banks. An arrival goes straight into the front when the ring is
empty and the front has room. One-record nodes have no ring. Reads of the
front are written as multiplexers over the positions that can occur (two for
a pick, at most four for a lane), so that synthesis never builds an index
over the whole window.

Cell estimate
-------------

We count from the widths and stages, with a flop or a 2:1 multiplexer bit as
one cell, 130 cells for a 64-bit magnitude comparator and 85 for a 64-bit
equality. A lane is then 345 cells (upper less-than and equal, lower
less-or-equal). By the same count the leaf node of before comes to 7,200
cells against the 11,597 it mapped to, so we scale every count by 1.6 for
mapping, buffering and control.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Block
     - Leaf
     - Inner one-pick
     - Two-pick
   * - Window flops
     - 2 x 4 x 128 = 1,024
     - 2 x 3 x 130 = 780
     - 2 x 8 x 133 = 2,128
   * - Window multiplexers
     - 3 per bit, 3,072
     - 2 per bit, 1,560
     - 4 per front bit, 1 per ring bit, ring read, 6,100
   * - Lanes
     - 2 x 345 = 690
     - 690
     - 2 x 4 x 345 = 2,760
   * - B operand and pick selection
     - 256
     - 260
     - 2,340
   * - Ring and control
     - 250
     - 250
     - 400
   * - Sum, times 1.6
     - 5,290, 8,500
     - 3,540, 5,700
     - 13,700, 22,000

Over the tree that gives 32 x 8,500 + 28 x 5,700 + 3 x 22,000 = 498,000 cells,
against about 806,000 for the nodes of before.

For the whole unit we also counted generic gates with Yosys alone (``synth``
on the module, no ASAP7 mapping, no repair), which takes a minute per node.
The scale from generic gates to mapped cells is taken from the figures of
before that were mapped with ``make synth``. The prefetch lost its per-run
adders and record counters (see Prefetch).

.. list-table::
   :header-rows: 1
   :widths: 30 16 16 12 26

   * - Part
     - Generic before
     - Generic now
     - Scale
     - Mapped, projected
   * - 32 leaves
     - 5,820 each
     - 4,226 each
     - 1.99
     - 269,000
   * - 28 inner one-pick nodes
     - 5,911 each
     - 3,730 each
     - 1.99
     - 208,000
   * - Nodes 2 and 3
     - 23,669 each
     - 17,284 each
     - 1.41
     - 49,000
   * - Root
     -
     -
     - 1.41
     - 29,000 (scaled from 40,058)
   * - Prefetch (``qae_merge_fetch``)
     - 82,197
     - 58,556
     - 2.32
     - 136,000
   * - Record fetch, top-K, output FIFO
     - about 11,000
     - about 11,000
     - 2.26
     - 25,000
   * - Unit
     - 517,648
     -
     -
     - 716,000, against 1,170,641

``make synth SYNTH_TOP=qae_merge`` then mapped the unit with the rings to
815,236 standard cells (timing note), more than projected, because a window
flop maps to about eight cells with its shift and hold multiplexers. So the
unit does not close on its 600,000 cells with this node. With the prefetch
pool it maps to 1,026,188 standard cells (timing note). The part that is over is the 60
one-pick nodes (574,340 cells), whose windows alone hold 54,500 flops (1,024
per leaf and 780 per inner node) and take 424,168 cells. Two lanes are the
least that one pick per cycle needs once the compare is registered, so
reaching the budget needs a different leaf level or windows that do not
shift, which we have not designed.

Record fetch at the root
------------------------

Every run's records leave the root in their order in the run, so the next
record the root takes from a run is always the one at the run's head. The
root's picks (keys, run indexes and lanes) are registered. In the next cycle
the prefetch looks up the head of each lane's run and registers the tail
address, so that the address net of the tail macros starts at a flop, and a
cycle later lane 0 reads copy 0 of the tail RAM and lane 1 reads copy 1. When
both lanes come from one run, lane 1 reads at the record after the head,
which is the other half of the same line or the first half of the next one,
possibly in the next block. Two copies cost 256 Kbit of RAM, but any two
records, of one run or of two runs in the same bank, can be read in one cycle
without a conflict. Each head moves on by the records its run gave in the
lookup cycle, and a head that leaves a block frees it. In the cycle after the
read the halves are selected, joined with their keys into sort records and
pushed into the output FIFO.

For example, if run 5's head is the second record of line 3 of block 18, and
the root picks two records of run 5, lane 0 reads line 3 of block 18 and
lane 1 the first line of the block that follows 18 in run 5's list. Block 18
goes back to the free FIFO of the odd half in the same cycle. It cannot be
written again before the read, because its next burst is requested at the
earliest in the following cycle and takes the memory latency to return.

The tail that a lane reads is always present. A record reaches the root only
after the feeder has read its line, which it does only once the whole block
has arrived, and the block is freed only once the root has taken its last
record. The ``TailPresent`` assertion checks that every tail read falls in a
held block whose lines have all arrived.

The root only picks when the FIFO has room for its beat and for the three
beats that may be in the fetch stages. Top-K and the end of the stream are
decided at the root, as before, and travel with the beat.

Order and stability
-------------------

A sort must be stable, so equal keys must leave in input order. Run
generation orders each run by key and then row ID, and qae_merge orders by key
and then run index, so the two agree as long as a lower run holds lower row
IDs. This holds for every pass of a sort:

* The page decoder numbers rows in input order, and the filter keeps the
  order, so run r of run generation holds input rows r x S to r x S + S - 1,
  all below the rows of run r + 1.
* An extra pass merges runs gF to gF + F - 1 of the table, in table order,
  into run g of the other half. Its rows are the rows of those runs, so the
  runs of the next pass hold rising, disjoint sets of rows as well.
* Top-K cuts every run to its first K records, a subset of its rows, and the
  cut of a merge of cut runs is the cut of the whole group.

The merge therefore never needs the row ID, and in a sort job its output is
ordered by key and then row ID, as the sort requires.

Rate
----

``perf_merge_64`` merged 64 runs of 8,192 random records (524,288 records)
at 1.877 records per cycle with the pool (1.895 with the rings), counted
from the start cycle to the eos beat, so the run setup and the first memory
latency are included. Its read model
returned whole bursts in request order with data on 95% of cycles, and the
write client of qae_out was ready 90% of the time. At 95% read data the port
itself allows 1.9, so the tree and the prefetch lose very little.

``perf_merge_axi`` runs the same merge through qae_axi and the shared AXI
memory model at 200 cycles of latency, with ARREADY, AWREADY and WREADY low
10% of the time and RVALID offered on 90% of cycles, as the engine test
``perf_merge_rate`` does. It counts records over the cycles from the first W
beat of the output to the last. With the rings it measured 1.797 to 1.799
records per cycle on seeds 1, 3, 12 and 207, against 1.8, and with the pool
1.782 on seed 12. The model offers at most 0.9 lines, so 1.8 records, per
cycle, and the testbench shows where the rest goes (seed 12):

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Item
     - Rings
     - Pool
   * - R beats before the first W beat
     - 385
     - 487
   * - Cycles with no read burst due in the memory, after the first W beat
     - about 210
     - 3,790
   * - Cycles from the last R beat to the last W beat
     - 626
     - 686
   * - Records that left the merge after the last R beat
     - 1,222
     - 1,345
   * - Cycles from the first W beat to the last
     - 291,405
     - 294,196

With the rings, R was busy on nearly every cycle that the model offered
while data came in, and the loss was the end of the job, when the rings
still held about 600 lines for the tree to drain. With the pool the memory
has no read due on about 3,600 more cycles, so fewer requests are in flight
at times, and we have not found when. A first start hands out only two
blocks per run until its first burst is back, which accounts for at most one
memory latency of it. Taking away the priority of runs that hold fewer than
two blocks gave 1.780, so that rule is not the cause.

Before this change qae_axi released every burst in allocation order, and the
same merge measured 1.707 at the engine. All 64 AXI IDs were then often held
by bursts that had their data but waited for an older one, and R was idle on
about 5% of the cycles it was offered.

``perf_merge_ordered`` (``make perf``) runs two sorts through the engine at
the timing of ``perf_merge_rate``, each of 64 runs of 512 records with u64
keys and row-ID output. In the first every run lies above the runs before
it, and in the second the runs take turns in streaks of 50 keys. Both are
checked against the reference model, and the rate is records over the cycles
from the first W beat of the output to the last. The target is 0.9 for each.
With the rings it measured 0.142 (32,768 records over 230,386 cycles) and
0.193 (169,437 cycles). With the pool it measures 0.488 (67,184 cycles) and
0.139 (235,429 cycles), so it stays a known issue. The results are correct in
both.

In the unit testbench (``merge_skew``, 200 cycles of latency, data on 80% of
cycles, due bursts returned in random order) the pool merges 64 stacked
runs of 400 at 0.80 records per cycle (25,600 records in 32,162 cycles), two
runs of 3,000 in streaks at 0.79 and 64 runs of 96 in streaks at 0.30. With
data on every cycle the stacked runs reach 0.89, and at four cycles of
latency 0.94, so the tree passes a lone run at nearly one record per cycle.
Why the engine loses half of that on stacked runs, and why runs in streaks
stay slow, has not been found. One suspect is runs that fetch past the end
of their streak before their keys show it, and hold those blocks until
their next turn.

Top-K and the end of a job
--------------------------

The root's picks go through the top-K count and the two fetch stages into
the output FIFO. The beat that reaches K records keeps only the records up to
K and carries eos. After the eos beat, or after an abort or a read error, no
more reads are requested and ``busy_o`` falls once every outstanding read has
returned and the fetch stages are empty. Beats already in the fetch stages at
an abort still reach the FIFO, and they continue the stream in order. The
data still in the tree is dropped at the next start. An abort or a read error
never produces an eos, so the job sequencer must end the stream itself.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``OrderedInBeat``, ``OrderedAcrossBeats``
     - Every record entering the output FIFO is at least the one before it,
       in key and then run index.
   * - ``NothingLostOrDoubled``
     - At eos the unit has sent exactly the configured records, or K of
       them under top-K, unless the job was stopped.
   * - ``OutHeld``, ``ReqHeld``
     - An offered beat or request stays unchanged until taken.
   * - ``OutOrdered``, ``PairOrdered`` (node)
     - Each node's output is ordered by key and then run bits.
   * - ``QueueHasRoom``
     - A beat leaving the fetch stages always finds room in the output FIFO.
   * - ``InFits``, ``NothingAfterLast``, ``NoEarlyDry`` (node)
     - Windows never overflow, nothing arrives after the end, and no pick
       finds an input empty before its end.
   * - ``LinesMatchRecords``, ``FeedDone``, ``ReadyIsDone`` (prefetch)
     - The lines requested and not yet fed, plus the lines not yet requested,
       match the records left. A line is fed only from a block whose lines
       have all arrived, and a run's ready flag says exactly that.
   * - ``FeedTakesRest`` (prefetch)
     - A feed never carries more records than the run has left, and it is
       marked as the run's last exactly when it carries the last one.
   * - ``BlocksAccounted``, ``ShareKept``, ``FlightBounded`` (prefetch)
     - Every block of a half is free or held by one of its runs, the free
       count of a half is never below its number of runs that hold no block
       and still have lines to request, and a run never has more than 32
       bursts in flight.
   * - ``TakeOnlyFed``, ``TakeLanesPacked``, ``TailPresent`` (prefetch)
     - The root never takes more records of a run than the feeder has given
       its leaf, lane 1 is only used with lane 0, and a tail is only read
       from a held block whose lines have all arrived.
   * - ``TakeOnlyFree``, ``GiveOnlyTaken`` (free list)
     - A block is handed out only when one is free, and no more blocks come
       back than were handed out.
   * - ``RowOrderInBeat``, ``RowOrderAcrossBeats`` (pass sequencer)
     - In every pass of a sort the merge output is ordered by key and then
       row ID, as argued under Order and stability.
   * - ``BeatTagIsBlock``, ``BeatExpected``, ``BeatInBlock``, ``ReqInPage``
     - Read data names a block of the pool that is still filling, its last
       beat comes on the block's last line, it was requested, and no request
       crosses 4 KB.

Sort jobs
---------

``qae_sort`` sits behind qae_keynorm in sort jobs, so key records skip the
Bloom filter and the hash table. The job sequencer gives it a start pulse
together with the page decoder's, and the sort unit reads the run size,
``fan_in``, ``topk`` and the scratch region from the job's descriptor. It
answers with ``done_o`` once the final merge has handed its eos beat to
qae_out. Run generation owns ``WrRun`` from the start until its own done
pulse, and the pass writer owns it from then on. In ``qae_top`` the client is
driven by the sort unit in sort jobs and by the partition writer otherwise.

.. code-block:: text

   qae_keynorm --> qae_rungen --WrRun--> scratch half A
                                             |
                      qae_sort_pass: run table per group of fan_in runs
                                             v
   RdMerge --> qae_merge --+--> qae_sort_write --WrRun--> other half
                           +--> qae_out (final pass)

The pass sequencer waits for run generation and then until ``WrRun`` has
been idle for four cycles, so every run write has its response. It then plans
a pass. With R runs of stride S records in the current half, a pass is the
final one when R is at most the fan-in F, or when K is zero. Otherwise it
merges runs gF to gF + F - 1 into run g of the other half at stride F * S,
waits for the writes again and starts the next pass with ceil(R / F) runs.
Before each merge we fill the run table, walking the records left in the
pass: run i holds min(S, left) records, cut at K, and starts at the half's
base plus i * S * 32. Because the cut at K of a merge of cut runs equals the
cut of the whole group, the lengths never depend on data, only on the record
count from run generation.

For example, 300 records in runs of 16 with F = 2 give 19 runs. The passes
write 10, 5, 3 and 2 runs, and the fifth merge is the final one, so every
record is written to scratch five times and read five times.

The run writer packs the merge output into lines of two records. A beat of
one record waits for the next one, and a run with an odd count ends in a line
with only its low 32 bytes strobed. Lines wait in an eight-line FIFO and leave
in bursts of four, the last burst of a run shorter. Its line address is split
into a 20-bit lower and a 22-bit upper part, and the upper part takes its
next value from a register that already holds it plus one.

A flush from the job sequencer empties run generation, the merge, the writer
and the sequencer at once. A read error stops the merge without an eos, and
the pass sequencer then waits for the flush that the job sequencer starts on
the error report. A write error reaches the job sequencer the same way.

Verification
------------

The testbench ``tb_merge`` (dv/unit/merge) builds the runs itself. It draws
records with unique row IDs in random order and keys of one of four kinds
(random, four values, a shared first half, or one key for all), deals them to
runs, sorts each run by key and row ID and lays the runs out in a memory
image. The expected stream is the testbench's own sort of all records by key,
run index and place in the run, cut at K. Because the row IDs are shuffled,
a merge that broke ties by row ID instead of run would fail on the cases with
repeated keys. The read model takes requests
with ready low 10% of the time and returns each burst 200 to 300 cycles later
(exactly 200 in the performance test), whole and in random order among the
bursts that are due, as qae_axi does for RdMerge. The data valid is dropped on
20% of cycles (5% in the performance test). The model checks that every
request reads lines of run data, that no line is read twice and that no
request crosses 4 KB. The output ready is low 10% of the time.

Every record that leaves is checked against both invariants. It must come
after the one before it in that order (the output is ordered), and it must be
the model's next record, key, row ID, payload and reserved word included,
with no row ID seen twice. At eos the count must equal the model's and every row ID
must have been seen (the output is a permutation of the input, cut at K). A
full job must also have read every line of every run.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Cases
   * - ``merge_random``
     - Six jobs of random keys (two of them with a shared first key half),
       runs of 16 to 120 records, two to eight runs, the last one short.
   * - ``merge_dup_keys``
     - 900 records over four key values, and 301 records of one key, so the
       order comes from the run indexes alone.
   * - ``merge_skew``
     - Skewed runs at 200 cycles of latency without jitter: 64 runs of 400
       where every run lies above the runs before it, so one run at a time
       supplies the whole output, two runs of 3,000 that take turns in
       streaks of 50 keys, and 64 runs of 96 that take turns in the same
       way. It prints the cycles of each case.
   * - ``merge_pool``
     - 64 runs of 100 random records, which must hand out a whole half of
       the pool at some point, the same runs with one key for all, runs of
       one record and of odd counts from a run table, and 64 stacked runs of
       200 whose keys share their upper slice. It prints the cycles of the
       last case.
   * - ``merge_one_run``
     - One run of 500 records, one run of one record, one run of two.
   * - ``merge_64_runs``
     - Exactly 64 runs (8 reduced) of 48 records, then 64 runs of 20 with
       the last one seven short.
   * - ``merge_uneven``
     - Run tables with runs of 0 to 150 records, short and odd runs, spread
       over memory with gaps, the last case with every way in use.
   * - ``merge_topk``
     - K of 0, 1, 37 (inside one run), 700 (across runs), 5,000 (more than
       the input) and exactly the input, over 16 runs of 100.
   * - ``merge_abort``, ``merge_read_err``
     - An abort at a random time, or a read error on a random line of a
       random run. No read request is taken after it except one already
       offered, what did come out is a prefix of the model's stream, and
       ``busy_o`` falls only after every read has returned. A clean job
       starts in the cycle after ``busy_o`` falls.
   * - ``merge_flush``
     - A flush or a reset at a random time in mid-stream, then a clean job.
       No port is active in reset, and no read data is taken in the first
       cycle after it.
   * - ``perf_merge_64``
     - 64 runs of 8,192 random records, row-ID output through qae_out with
       its write client ready low 10% of the time, read data in request
       order (``+in_order``). Every row ID written is checked against the
       model. It prints ``PERF perf_merge_64``, records per cycle from the
       start to the eos beat.

``tb_merge_axi`` (dv/unit/merge) connects qae_merge and qae_out to qae_axi
and the shared AXI memory model and runs ``perf_merge_axi``, the case of
``perf_merge_64`` with the timing of the engine test. It reads the row IDs back
from the model's memory and compares them with its own sort, and fails when
the rate is below 1.8, so it is listed as a known issue.

``tb_sort_pass`` (dv/unit/sort) tests the pass sequencer with qae_merge and
the run writer at the reduced size (eight ways). It numbers rows in input
order with random gaps, as the page decoder does, lays out the runs as run
generation leaves them, cut at K, plays the done pulse of run generation, and
serves reads and writes from one memory model with 40 cycles of latency, 10%
ready deassertion and 20% read data gaps. A write response comes 20 to 40
cycles after the last beat of its burst, and a read of a line whose write has
no response yet fails the test. The model computes the run lengths of every
pass itself, and each job must write exactly the run bytes and, without
top-K, read exactly the lines of every pass, while its output is checked
record by record against the testbench's own sort by key and row ID.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Cases
   * - ``sort_pass_final``
     - One final pass: eight runs, exactly the fan-in, one record, no
       records, and a fan-in field of zero.
   * - ``sort_pass_multi``
     - Fan-in 2 to 8 with up to five extra passes, four key values, one key
       for all, a last run of one record, odd counts, and scratch bases just
       below a carry of the lower address half.
   * - ``sort_pass_topk``
     - K of 1, 7, 33, the input size, above it and 0 over extra passes.
   * - ``sort_pass_flush``
     - A flush at a random time, then a clean job, six times.
   * - ``sort_pass_read_err``
     - A read error on a line of a pass: no eos, then the flush and a clean
       job, four times.

All five passed at the reduced size. One earlier full-size build ran
``sort_pass_final`` through all its checks, and the full size is otherwise
covered by the top-level sort tests.

With the prefetch pool, the unit tests were run at full size with the test
runner (``scripts/run_tests.py --jobs 2``). The thirteen tests of
``tb_merge`` passed, ``perf_merge_64`` at 1.877, and so did the six tests of
``tb_sort_pass`` and ``fv_sim_merge``. ``merge_skew`` took 32,162, 7,575 and
20,815 cycles for its three cases (178,359, 31,009 and 33,811 with the
rings). ``perf_merge_axi`` measured 1.782 against 1.8 and stays a known
issue.

On the engine, the reduced build passed ``sort_random``, ``sort_formats``,
``sort_topk``, ``sort_f64``, ``sort_nulls``, ``sort_pred``, ``sort_runs`` and
``sort_topk_runs``, and the full build passed ``sort_oracle``,
``sort_fan_in``, ``sort_edges``, ``sort_region``, ``sys_merge_abort``,
``sys_run_err``, ``sys_phase_abort`` and ``sys_phase_reset``. Under ``make
test-long`` the engine merge of 64 runs of 8,192 random records
(``perf_merge_rate``) measured 1.976 records per cycle (1.997 with the
rings), on the RTL before the count of empty runs became a tree of adders,
which leaves the logic as it was. The bounded proof ``merge_tree_order`` of ``make formal`` passed.

Before the node rework, ``make synth SYNTH_TOP=qae_merge`` mapped the unit
at full size to 1,462,505 cells with 128,711 flops and 193,797 square
microns, macros included. Most cells were the window multiplexers, and its
timing step was killed after 20 minutes at 6.6 GB, so no slack is claimed.
The nodes alone are compared under Windows.

Flops
-----

A window entry holds the key and the run bits, 128 to 133 bits, where it held
a whole 256-bit record before the keys-only change. Each lane keeps the slice
bits of its comparison (three bits for a key, five with the row ID). The
figures are computed from the parameters.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Flops of the 63 nodes (7 reduced)
     - One compare stage
     - Two compare stages
     - Whole records
   * - Windows, full size
     - 59.5 Kbit
     - 85.2 Kbit
     - 202.8 Kbit
   * - Slice registers, full size
     - 0.9 Kbit
     - 0.9 Kbit
     - 74.9 Kbit
   * - Windows, reduced size
     - 10.1 Kbit
     - 12.9 Kbit
     - 30.7 Kbit
   * - Slice registers, reduced size
     - 0.2 Kbit
     - 0.2 Kbit
     - 16.6 Kbit

The prefetch RAM grows from 512 Kbit to 768 Kbit at full size, because the
tails are kept twice. The reduced size has 96 Kbit, against 64 Kbit.

The pool keeps a 64-bit reach per run in flops (4,096 bits at full size),
because the minimum tree reads every run's reach in every cycle.

Known limits
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Limit
     - Reason
   * - Input in which one run supplies a long stretch of the output merges
       below the target of 0.9. Through the engine, ``perf_merge_ordered``
       measured 0.488 on stacked runs and 0.139 on runs in streaks of 50
       keys (see Rate).
     - Not found yet. A lone run passes the tree at nearly one record per
       cycle, and the unit testbench reaches 0.80 to 0.89 on stacked runs.
   * - When every key of a job agrees in both 64-bit slices for a while, the
       forecasts tie and the pool is shared by blocks held, as the rings
       shared it.
     - The forecast compares one slice, because a tree over the full keys
       would double its cells.
   * - The node windows are flops (see Flops).
     - The front of a window is read at several positions every cycle, and
       the ring is only a few entries deep, so neither fits a RAM.
   * - A line stays in its run's ring until the root has taken its records,
       so the records of a run inside the tree use part of its 1 KB ring.
     - The tails must wait for the root somewhere, and the ring is where they
       already are.
   * - The run setup always takes one cycle per way
     - Empty runs must be closed in the tree too.
   * - The run table is filled at one run every two cycles before each
       merge, so a pass with many small groups spends about 2 * ``fan_in`` + 64
       cycles per group on setup.
     - The run bases are 42-bit line addresses, added in two halves.
   * - The run writer requests a burst only once four lines are waiting or
       the run has ended, and at most one request waits at a time.
     - Extra passes are not rate critical. Their rate has not been measured.
