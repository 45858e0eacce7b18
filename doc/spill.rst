qae_spill design note
=====================

qae_spill codes the records of a grace join's partitions on their way to
scratch memory and decodes them again on reload. On the way out it takes
staging groups of up to 16 records of one partition, four records per beat,
codes every field of the group as one block of the page block coding, and
hands out dense 64-bit words, up to one 512-bit beat per cycle. On reload it
reads one or more partition regions back to back, decodes the four fields of
each group side by side and returns key records with their hashes, four per
beat. Regions added while a reload runs are requested as soon as the previous
region's requests are out, so a batch of small partitions pays the memory
latency once. The group
format is in the interface specification (Block coding and Spilled
partitions). DPCM followed by Rice coding follows "An Efficient VLSI
Architecture of Parallel Bit Plane Encoder Based on CCSDS IDC" (section 3.1,
DC encoder). The exact option choice by summing code lengths per option and
the output shifter that packs valid bits into 64-bit words follow the paper
on a high-speed CCSDS 122.0-B-1 compression architecture with region of
interest support (sections Initial encoding modules and Output Module).

Structure
---------

.. code-block:: text

   spill_in_beat_t --> input register --+--> beat queue (16) ----------------+
                                        |                                     v
                                        +--> qae_spill_cost x 4 --> header --> qae_spill_code
                                                                    FIFO (16)     |
                                                      four word queues, group info v
                                                                             qae_spill_pack --> spill_out_beat_t

   rd_req/rd_data <--> qae_spill_fetch --> qae_spill_parse --> qae_pagedec_lane x 3
                       (256 x 512 lines)    (headers, lines)        |
                                                                    v
                                              value stores (16 quads) --> CRC x 4 --> key_beat_t

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``qae_spill``
     - The encoder and the decoder side by side. They share only the flush.
   * - ``qae_spill_enc``
     - Input register, beat queue, the four cost pipelines, the header FIFO,
       the code stage and the packer.
   * - ``qae_spill_beat_queue``
     - The beat RAM with its read pointer and the two-beat output FIFO.
   * - ``qae_spill_cost``
     - Column counts of one field, the costs of the eight candidate options
       and their minimum.
   * - ``qae_spill_code``
     - Differences, code words, compaction of four code words into one chunk
       and the held bits of each field.
   * - ``qae_spill_pack``
     - Field queues, group queue, beat planner, beat assembly, tail RAM and
       output register.
   * - ``qae_spill_dec``
     - Decoder top: reader, parser, the three lanes, value stores, beat
       assembly and hashing.
   * - ``qae_spill_fetch``
     - Read requests, the 256-line buffer and the line FIFO.
   * - ``qae_spill_parse``
     - Group headers, format checks, lane descriptors and line dispatch.

The decoder borrows ``qae_pagedec_lane`` (with ``qae_pagedec_recon``) from
the page decoder and ``qae_keynorm_crc`` from the key normalizer, so both
units run one Rice decoder design and one hash.

Ports
-----

.. list-table:: qae_spill_enc
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Description
   * - ``flush_i``
     - in
     - Drops every beat, group and word inside, including a group that was
       half taken in.
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - in/out/in
     - Staging groups (``spill_in_beat_t``). A group is one to four beats,
       lanes packed from lane 0, only the beat with ``last`` may be partly
       filled, and every beat of a group has the same ``part``.
       ``in_ready_o`` depends only on the fill level of the beat queue.
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - out/in/out
     - Coded words (``spill_out_beat_t``), ``word[count-1:0]`` valid, all of
       one partition and in stream order per partition. Every beat holds
       eight words except a held tail written out on its own (see Code stage
       and packer). ``last`` is set when the beat's last word ends a group.
   * - ``idle_o``
     - out
     - No record, group, word or held tail is inside.

.. list-table:: qae_spill_dec
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Description
   * - ``flush_i``
     - in
     - Drops everything. Read data still in flight is dropped by its tag.
   * - ``start_i``, ``src_i``, ``more_i``
     - in
     - Start pulse and the first region (``spill_src_t``). ``start_i`` is
       only allowed while ``busy_o`` is low. The region is taken with the
       pulse. With ``more_i`` set, further regions follow through ``add_i``.
   * - ``add_i``, ``add_ready_o``
     - in/out
     - Adds a region, with ``src_i`` and ``more_i``, to the running reload.
       ``add_i`` is only allowed while ``add_ready_o`` is high, which needs a
       reload whose last region so far had ``more_i`` set and room in the two
       eight-entry region queues. The records of all regions leave as one
       stream in the order given, and the eos follows the first region given
       without ``more_i``.
   * - ``rd_req_*``, ``rd_data_*``
     - out/in
     - Read client (RdSpill), one to four lines per request, tag is the
       start epoch. ``rd_data_ready_o`` is always high.
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - out/in/out
     - Key records (``key_beat_t``) in region order, ``key_null`` and
       ``bloom_miss`` clear, eos on the last beat. A reload of zero records
       gives one eos beat with no valid lane.
   * - ``done_o``
     - out
     - One-cycle pulse when the eos beat is taken.
   * - ``busy_o``
     - out
     - High from ``start_i`` until the eos beat is taken and every requested
       line has returned and been consumed.
   * - ``err_o``
     - out
     - A read came back with an error, or a group broke a rule of the
       format. It stays set until the next start or flush.

Exact option choice
-------------------

Each field has its own cost pipeline, so the four blocks of a group are
chosen at the same time. The options are those of the page coding:
bit-packed (0), constant (1) and Rice with k from 0 to W - 1 (2 + k), which
is 66 options for a 64-bit field and 34 for the row ID.

Only six Rice parameters can win, and which six depends on the group. Let D
be the bit depth of the OR of the group's mapped differences. For k below
D - 5 the largest difference has a quotient of at least 32, so the option is
illegal. For k at or above D every quotient is zero and the cost
W + (n - 1)(k + 1) grows with k, so k = D beats every larger k. Between
them, from D - 4 up, every quotient is below 16 and the option is legal,
and only k = D - 5 can have a quotient above 16. The pipeline therefore
costs bit-packed, constant and Rice with k from D - 5 to D, in option
order, and takes the cheapest with ties to the lowest option number. That is the same choice as over all 66 options, because
every option left out is either illegal or dearer than one kept.

The quotient sum of the group at parameter k is the sum over bit columns
j >= k of c_j 2^(j-k), where c_j counts the differences with bit j set. For
the six candidates only the five columns below D contribute, so the sums
are c_(D-5) + 2 c_(D-4) + ... + 16 c_(D-1) and its shorter tails. When D is
below 5, the columns below zero count as zero and the candidates with k
below zero are dropped, and when D = W the candidate k = W is dropped. The
quotient flag of a column j tests only bits j to j + 4, because at k = D - 5
no difference has a bit above D - 1.

#. The input register splits the beat into fields, and the first stage forms
   the four differences (lane 0 of a later beat uses lane 3 of the beat
   before) and maps them with ``zz``.
#. The second stage adds the beat's bits of every column into the group's
   64 column counts (4 bits each, at most 15 differences), ORs the mapped
   differences and the raw values, and sets the quotient flag of every k at
   which a difference has a quotient above 16. A first beat restarts them.
#. On the group's last beat, D is found from the OR, the five counts below D
   and the quotient flag of D - 5 are selected, and the depth of the raw
   values gives the bit-packed width.
#. The next stage forms the six sums by Horner's rule and the costs: n * B
   for bit-packed, W for constant when every difference is zero, and
   W + sum + (n - 1)(k + 1) for Rice.
#. The last stage takes the minimum of the eight candidates with two
   four-way minimums and one compare, the earlier candidate winning a tie.

The header of a group is ready five cycles after its last beat. Until then
the beats wait in the beat queue, whose 16 entries cover the pipeline at
full rate. The header FIFO never fills, because each header in it still has
a beat in the beat queue. The pipeline of before kept a running sum for
every k and a minimum tree over all 66 options, which is 38,713 cells for a
64-bit field.

A queued beat is 908 bits (the four records, lane valid bits, partition,
first and last), so 16 of them are too large for flops and sit in a
one-read, one-write RAM. The RAM answers a cycle after the read, so the
queue reads ahead into a two-beat output FIFO whenever that FIFO has room
for the beat in flight, and the code stage still takes a beat every cycle.
The fill level that ``in_ready_o`` looks at counts the RAM, the read in
flight and the output FIFO together, which keeps the RAM from overflowing.
A beat now reaches the code stage three cycles after the input register
instead of one, which is still well ahead of its group header.

Code stage and packer
---------------------

The code stage takes a beat when the header of its group is at the head of
the header FIFO. It forms the differences again rather than storing them,
which halves the beat queue, and it keeps only the value that each lane will
code: the raw value for bit-packed and constant blocks and for the first
value of a group, the mapped difference m for Rice. The next stage gives
each lane its code word (the value itself, or q zero bits, a one and k bits
of m for Rice) and its length, at most 80 bits. In the third stage the four
code words of a field are shifted to their running offsets and ORed into one
chunk of up to 320 bits, which is the compaction of sparse valid bits into a
dense stream, and the chunk is appended to the field's held bits (up to 63)
at once. The whole words, at most six per cycle, go into the field's own
queue in the packer. The last beat of a group pads the held bits to a word.

Packer
------

The packer turns the four field queues back into one stream per partition,
the header and then the four blocks of every group, and hands it out in
beats of eight words that never mix partitions. It is built around the
output shifter of the paper on a high-speed CCSDS 122.0-B-1 compression
architecture with region of interest support (section Output Module). The
words of a beat are shifted together and ORed into a beat register at its
fill, a full register leaves as the output, and the words that do not fit
stay for the next beat. Here the unit of compaction is the word, because the
code stage has already packed the valid bits of each field into whole words.

Every cycle the planner fills one beat. Its sources, in stream order, are
the beat register (the words of the beat so far), the held tail of the
partition, the group header and the four field queues. Each field queue is
40 words in flops, stored as eight banks of five words by word index mod 8,
so the eight words after the read pointer always sit in eight different
banks. A source gives at most eight words, and a source placed at fill p
takes at most 8 - p, so its words reach their place in the beat through one
rotation by three levels and never wrap below the fill. The beat is the OR
of the placed sources. The planner decides in one cycle and the words are
read and placed in the next, and a field frees words only when they are
placed, so the code stage never overwrites a claimed word.

The code stage stalls as a whole when a field queue holds more than 28
words, which leaves room for the two pushes of up to six words that are
already on their way. A block never exceeds 20 words, so a queue above the
stall level holds the whole block of the head group, and the code stage has
finished that group in every field, because it writes the fields of a group
together. The planner can therefore always finish the head group, and a
stall of the output for any number of cycles cannot deadlock. With 32-word
queues the stall cut ``perf_spill_pack`` to 2.838 records per cycle,
because a field's words of the next group wait while the earlier blocks of
the current one leave.

A beat holds one partition, and a group seldom ends on a beat boundary.
When a group ends inside the beat, the planner goes on with the next group
in the same cycle:

* If the next group has the same partition, its header and blocks continue
  the same beat. With 64 groups of a partition in a row, every beat is
  full.
* If it has another partition, the words of the ended group, at most seven,
  are written to the tail RAM (64 entries of 448 bits, one per partition),
  and the next group starts a second beat with its own held tail from the
  tail RAM. Either beat that fills leaves, and the other stays in the beat
  register or the tail RAM.

For example, a group of 35 words of partition 5 that starts with a held
tail of 3 words gives 4 full beats and holds 6 words. If the next group is
of partition 9 with a held tail of 2, the cycle of the last 6 words also
sends partition 9's first beat (2 tail words, its header and 5 words of its
first block), so no output cycle is lost at the switch. Because the planner
would otherwise need two reads of one field in a cycle, the next group
stops at a field that the ending group still takes words from, and it
stops at the first group end, so three groups never meet in one cycle. Both
cases need groups shorter than a beat and cost at most a cycle. The second
beat is tried only when the first one is left partly filled, so at most one
beat fills in a cycle. A group that ends exactly on a beat boundary sends
that beat, and the next group starts in the next cycle with its own tail.
The next group also waits a cycle when the ending group read its own tail
in the same cycle, because the tail RAM has one read port.

The tail length of every partition sits in flops and is updated when a
group enters the packer, so each group carries the fill at which it starts.
The planner therefore never reads the table of tail lengths. The tail RAM
is read in the cycle of the plan and used in the next. A tail written in
the cycle it is read comes from a forward register, because the RAM
returns undefined data then.

Held tails, and a beat register that holds the end of a group, leave only
when the encoder holds nothing else. The packer then sends them one at a
time, each as a short beat with ``last`` set, the beat register first and
then the tails from the lowest partition up, one every second cycle,
because the next partition is picked from the tail lengths of the cycle
before. A drained partition has a tail length of zero again, so its next
group starts a fresh beat. ``idle_o`` stays low until all have left, so
the Flush of qae_part, which waits for the encoder to be idle, sees every
word. A flush drops them with the rest.

The cell estimate of the packer comes from its widths and stages. The
earlier packer gathered 12 words a cycle from six sources into a 48-word
output queue, read every field queue at 12 positions and wrote the output
queue at 12, which made it 592,138 cells. The note was written with
32-word field queues, and the table gives the 40 words that were built.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Block
     - Widths and stages
     - Cells
   * - field queues, storage
     - 4 x 40 x 64 flops with write enable
     - 20,500
   * - field queues, write rotation
     - 4 x 8 x 64 x 3 levels
     - 6,100
   * - field queues, read
     - 4 x 8 x 64 x (4 row select + 3 rotation) levels, and the mask
     - 16,600
   * - beat assembly
     - 2 beats x 512 bits x 7 sources, header and tail placement
     - 8,200
   * - beat register, output register, tail forward
     - 512 + 532 + 448 flops with their multiplexers
     - 4,500
   * - group queue
     - 8 x 100 flops, two read ports
     - 2,700
   * - planner
     - two chains of five sources of 5-bit adds and compares, tail lengths
       (64 x 3 flops) and the drain pick
     - 4,000
   * - total
     -
     - about 62,000

The tail RAM (64 x 448) is a macro, as before. The packer as built maps to
121,479 cells, of which 7 are the tail RAM macros, with 13,102 flops
(``make synth-one SYNTH_TOP=qae_spill_pack``, see Timing, qae_spill by
module). That is twice the estimate, which counted a flop with its enable
as two cells. The mapped netlist has no flop with an enable, so each of the
10,240 queue bits takes its hold multiplexer as separate gates beside its
bank select, and 11,376 of the cells are buffers. The cells were not broken
down by block. The packer is a fifth of the unit's budget of 600,000 cells.

Decoder
-------

The reader issues requests of up to four lines while the line buffer has
room for them, counting lines in flight, so 256 lines cover the 200-cycle
latency at one line per cycle. The parser works on one line per cycle. At a
group header it checks the header, hands a descriptor for each coded block
to a lane, reserves the group's quads in the value stores and pushes the
line to the lanes whose blocks overlap it. The following lines of the group
go to the lanes they overlap. A line that ends one group and starts the next
is handled once for each, which costs a cycle per group.

A bit-packed block of depth zero has no payload words and needs no lane. The
parser marks its quads filled with zeros when it reserves them. Every other
block goes to a lane, including a malformed Rice block without payload
words, whose lane reports it. Zero words in any other bit-packed or constant
block fail the header checks.

The n-th coded block of a group goes to lane n, so a field keeps its lane
from group to group and each value store has one writer in steady state. A
group has a fourth coded block only when every field is coded, and that
block, the payload, goes to a lane that moves on by one with every such
group, so the three lanes share the extra work. The lane then already has a
descriptor from this header and takes one per cycle, so the payload's
descriptor is handed over with the group's next line. Only when the payload
starts in the header line itself does the header take a second cycle,
because a lane must have a block's descriptor no later than its first line.
When a line overlaps two blocks of one lane, it is pushed to that lane twice
in the same cycle through the lane's second push input, which the page
decoder uses for the same case, and the parser checks room for two lines.

For example, a group of 16-byte keys with 8-byte payloads has key high
(words 1 to 16), key low (17 to 32), row ID (33) and payload (34 to 49). Its
header gives key high to lane 0, key low to lane 1 and the row ID to lane 2,
and the payload goes to lane 0 with the line of words 8 to 15. The next such
group sends its payload to lane 1.

A lane writes each quad into the store of its field, named by the
descriptor's slot field, at the reserved index. The payload store can see
two lanes at once when consecutive groups put their payloads on different
lanes, and a store takes one write per cycle, so the lower lane wins and the
other waits a cycle. Quads are reserved, so a waiting lane never needs a
store slot that another holds. When all four stores hold the next quad, it
becomes a beat. The record count of every quad is written by the parser at
reservation. The hashes are computed in two stages from the key on its way
into the first output register, so they leave with the record. The eos beat
is the one whose records reach the region's record count.

We first let the blocks take the lanes in a turn that ran on across groups.
With two coded fields the fields then moved between lanes, two lanes often
wrote one store, and the reload of one 8-byte key column fell to 2.782
records per cycle, against 3.893 with fixed lanes.

When the reader or the parser finds an error, or a lane reports one, the next
beat carries eos at once with no further records, and ``err_o`` is set. The
sequencer then flushes the unit as for any job error.

A flush, a reset and every start clear the fill bits, the zero bits and the
lane turn, so no quad of the next reload counts as filled. The quad counts
are written before they are read. Regions added to a running reload keep the
turn, because any lane will do.

Storage
-------

Arrays over 4,096 bits sit in RAMs behind the wrapper, which maps them to
macros in synthesis. The other arrays of the unit are flops. Most of them are
small FIFOs, and the larger ones are read or written at several positions in
one cycle, which a RAM port cannot do. Sizes are in bits.

.. list-table::
   :header-rows: 1
   :widths: 26 22 14 38

   * - Array
     - Module
     - Size
     - Kept as
   * - beat queue
     - ``qae_spill_beat_queue``
     - 16 x 908
     - RAM (14,528 bits)
   * - line buffer
     - ``qae_spill_fetch``
     - 256 x 512
     - RAM (131,072 bits)
   * - beat read-ahead FIFO
     - ``qae_spill_beat_queue``
     - 2 x 908
     - flops, holds the RAM output
   * - header FIFO
     - ``qae_spill_enc``
     - 16 x 64
     - flops, small FIFO
   * - group queue
     - ``qae_spill_pack``
     - 8 x 100
     - flops, small FIFO read at its first two entries
   * - field queues
     - ``qae_spill_pack``
     - 4 of 40 x 64
     - flops, eight banks each, every bank written and read at one word per
       cycle
   * - beat register
     - ``qae_spill_pack``
     - 512
     - flops, one beat
   * - tail RAM
     - ``qae_spill_pack``
     - 64 x 448
     - RAM (28,672 bits)
   * - tail lengths
     - ``qae_spill_pack``
     - 64 x 3
     - flops, read and written at the partition of every group as it
       enters
   * - value stores
     - ``qae_spill_dec``
     - 4 of 16 x 256
     - flops, each at the 4,096-bit limit (the row ID store uses 2,048 of
       them), written by one lane at any quad and read by quad for every beat
   * - fill bits, zero bits and quad counts
     - ``qae_spill_dec``
     - 64, 64 and 16 x 3
     - flops, all read every cycle
   * - region queues
     - ``qae_spill_fetch``, ``qae_spill_parse``
     - 8 x 80, 8 x 64
     - flops, small FIFOs
   * - line FIFO
     - ``qae_spill_fetch``
     - 3 x 512
     - flops, holds the RAM output
   * - lane line FIFOs
     - ``qae_pagedec_lane`` (three)
     - 8 x 512 each
     - flops, at the limit and read at two contexts' positions (see the page
       decoder note)

The field queues wrap at 40 with a compare and subtract. Because 40 is a
multiple of eight, the bank of a queue position is always its low three
bits.

Measured rates
--------------

.. list-table::
   :header-rows: 1
   :widths: 26 16 12 46

   * - Test
     - Measured
     - Target
     - Setup
   * - ``perf_spill_pack``
     - 3.648 records per cycle (7.979 words per cycle)
     - at least 3.6
     - 2,000 groups of 16 records, random 8-byte keys (key bits [63:0]
       zero), random payloads, consecutive row IDs, 64 groups per partition
       in a row, output always ready
   * - ``perf_spill_pack_scatter``
     - 3.614 records per cycle (7.906 words per cycle)
     - at least 3.6
     - as above, with a random partition for every group
   * - ``perf_spill_reload``
     - 3.893 records per cycle
     - at least 3.6
     - 2,000 groups of random 8-byte keys, consecutive row IDs and 16-bit
       payloads, 200-cycle memory latency, 10% of read request readies
       deasserted, output always ready
   * - ``perf_spill_reload_key``
     - 3.893 records per cycle
     - at least 3.6
     - as above, with no payload (two coded fields)
   * - ``perf_spill_reload_wide``
     - 2.174 records per cycle
     - at least 2
     - as above, with random 16-byte keys and 8-byte payloads (four coded
       fields)

Such a group of random keys and payloads codes to 35 words, so at eight words
per cycle it cannot go faster than 3.66 records per cycle. Before the tails
were held, a group of another partition ended in a beat of three words and
took five beats, which gave 3.204 records per cycle in the scatter test. The
scatter figure includes the held tails written out at the end of the run,
one short beat every second cycle for each of the 64 partitions (about 128
of its 8,900 cycles). The packer before this one gave 3.636 there, with
one drained tail per cycle.

The held tails once seemed to lower the engine's partition write figure
from 0.929 to 0.858 (``perf_part_write``). That came from the test's window,
which took the first run of W beats into scratch with no gap over 2,000 cycles
as the build side's scatter. With held tails the probe side began 1,967 cycles
after the build side ended, so the window took in that gap and the probe
side's beats. The test's probe side is now 16,384 rows, whose histogram pass
alone outlasts the gap limit, so the window ends with the build side.

Reload rate and lanes
---------------------

A reload feeds qae_hash, which inserts two records per cycle in the build
phase of a batch and probes four per cycle in its probe phase. The read port
brings one 64-byte line per cycle. A spilled record of the common case, one
key column of 8 bytes and no payload, codes to about 9 bytes (8 for the key
and about one for the DPCM row ID), so the port could carry about seven such
records per cycle and the probe rate is the limit. The decoder must
therefore deliver four records per cycle, or 64 / b records per cycle for
records that code to b bytes when b is above 16. ``perf_spill_reload``
checks at least 3.6, the probe target of the requirements.

A lane decodes four values of one block per cycle, so what a lane count
gives depends on how many fields of a record carry bits. The key sits
left-aligned, so a key of up to 8 bytes leaves the low key word zero, and a
side without payload leaves the payload zero. Such a field codes as a
bit-packed block of depth zero with no payload words, and the parser fills
it without a lane.

.. list-table::
   :header-rows: 1
   :widths: 30 10 12 12 10 12 14

   * - Record
     - Coded bytes
     - Port limit (records per cycle)
     - Needed (records per cycle)
     - Coded fields
     - Values per cycle
     - Lanes
   * - 8-byte key
     - 9
     - 7.1
     - 4
     - 2
     - 8
     - 2
   * - 8-byte key, 16-bit payload (``perf_spill_reload``)
     - 11
     - 5.8
     - 4
     - 3
     - 12
     - 3
   * - 8-byte key, 8-byte payload
     - 17
     - 3.8
     - 3.8
     - 3
     - 11.3
     - 3
   * - 16-byte key, 8-byte payload
     - 25
     - 2.6
     - 2.6
     - 4
     - 10.2
     - 3

The probe phase, which needs four records per cycle, reloads probe
records, and those carry no payload (a result takes the build row's
payload), so they have at most three coded fields and three lanes give them
four records per cycle. A build record can have four coded fields, for
example a 10-byte key of a u64 and a u16 column with a u16 payload, whose
low key word packs at depth 64 because the u16 sits in its top bits. Three
lanes then give three records per cycle, more than the two inserts per cycle
that the build phase takes. A scatter of a build partition one level deeper
is bounded by the write port first. Four lanes are therefore never needed,
and two would do for the build phase alone. ``perf_spill_reload_key`` (one
8-byte key column, at least 3.6) and ``perf_spill_reload_wide`` (16-byte
keys with 8-byte payloads, four coded fields, at least 2) check both ends.

The parser, not the lanes, limits records that code to more than about 12
bytes. It takes a line per cycle and spends one more cycle on the line where
a group ends and the next begins, so a group of 16-byte keys without payload
(about 34 words, five cycles) reloads at about three records per cycle,
below the 3.9 that the port would carry. This was not measured.

Area
----

The unit has a budget of 600,000 cells at full size, encoder and decoder
together. Before this change the whole unit mapped to 1,415,335 cells, 43 of
them RAM macros (``make synth SYNTH_TOP=qae_spill``, the first run of the
whole unit to finish). The encoder took 414,515 of them: the packer 121,471,
the code stage 138,483, the four cost pipelines 135,728 and the beat queue,
header FIFO and glue 18,833. Each of the four decode lanes took 218,749 with
its reconstruction, Rice steps and shifters, and the rest of the decoder
(reader, parser, value stores, hashes and output registers) 125,824.

The cut removes one lane and narrows the cost pipelines. The estimate below
is from widths and stages, counting a flop with its hold multiplexer as
three cells, a two-input multiplexer as two and any other gate as one. The
flow has mapped our earlier estimates up to twice as large, mostly in
buffers.

.. list-table:: Cost pipeline of a 64-bit field
   :header-rows: 1
   :widths: 34 46 20

   * - Block
     - Widths and stages
     - Cells
   * - differences
     - four 64-bit subtractors and zigzag maps, 390 flops
     - 3,400
   * - column counts
     - 64 x (popcount of 4, 4-bit add, restart), 256 flops
     - 3,500
   * - quotient flags
     - 64 k x 4 lanes x (5-bit quotient above 16), 64 flops
     - 1,900
   * - ORs of differences and values
     - 2 x 64 flops with restart
     - 600
   * - end of group
     - two 64-bit depth encoders, five 4-bit 64:1 selects, one flag select
     - 3,200
   * - costs
     - Horner sums, (n - 1)(k + 1) for six k, n x B, eight 18-bit
       candidates
     - 1,900
   * - minimum
     - two four-way nodes of 11-bit compares and one compare, one stage
     - 800
   * - pipeline
     -
     - about 15,300

The row ID pipeline is about half of that, so the four take about 54,000
cells against 135,728.

The code stage keeps only the value it will code (the raw value for
bit-packed blocks and the first value, the mapped difference for Rice) from
its first stage on, which removes the second stage and 2,304 flops (the raw
lane-3 value of every field stays in a register for the next beat, as
before), and it compacts the four code words and appends them to the held
bits in one stage, which removes the 1,280 flops of the chunk register. That is about
10,800 cells. The merged stage runs from the code words through the running
offsets (two 9-bit adds), the three placement shifts of the compaction
(eight levels) and the append shift (six levels) into the word registers,
about twenty levels of logic, where a cycle holds some forty.

In the decoder, the zero fill, the quad counts written by the parser and the
three-way write select in front of every value store add about 5,000 cells.

.. list-table:: The unit after the cut
   :header-rows: 1
   :widths: 44 28 28

   * - Part
     - Before
     - Estimate after
   * - ``qae_spill_pack``
     - 121,471
     - 121,471
   * - ``qae_spill_code``
     - 138,483
     - 127,700
   * - ``qae_spill_cost``, four instances
     - 135,728
     - 54,000
   * - rest of ``qae_spill_enc``
     - 18,833
     - 18,833
   * - decoder lanes
     - 4 x 218,749
     - 3 x 218,749
   * - rest of ``qae_spill_dec``
     - 125,824
     - 130,800
   * - unit
     - 1,415,335
     - about 1,110,000

The unit as built maps to 1,133,877 cells (``make synth
SYNTH_TOP=qae_spill``, worst slack 121.1 ps, Timing, qae_spill) with the
decode lane of before, and to 855,018 cells with the page decoder's new
lane (120.6 ps). The cost
pipelines came to 69,498 cells, above the estimate, and the code stage to
136,562, so the narrowing of the code stage saved only 1,921 cells against
the 10,800 estimated. Its flops went from 8,004 to 4,682 as planned, so the
merged stage must have mapped to more logic than the two stages before,
which we have not broken down. With today's lane the unit stays near twice
its budget. The encoder and the rest of the decoder now take 477,501 cells,
so the budget closes only if a lane comes down to about 41,000 cells. The
next cut of our own is the value stores, which could move into RAM behind the wrapper at 32
quads per field and take most of the rest of the decoder out of the count,
at the price of a read stage in front of the beat assembly.

Verification
------------

The unit testbench drives the encoder and compares every output word with a
model that codes the groups from the specification and computes every
option's cost by itself. The output streams of all partitions are then
written to a memory model and reloaded, and every record and both hashes
are compared. The memory returns bursts in order after a random or fixed
latency, and every ready the testbench drives is randomly deasserted.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``spill_enc_random``
     - 3,000 groups of random, zero, all-ones, alternating, sorted, constant
       and small values, group sizes 1 to 16, random partitions
   * - ``spill_enc_options``
     - groups drawn until the model picks every bit-packed depth 0 to W, the
       constant block and every Rice k from 0 to W - 2 in every field. Rice
       with k = W - 1 never wins, because each of its code words takes at
       least W bits, so it never beats bit-packing at depth W, and the tie
       goes to bit-packing. k = W - 2 wins only with mapped differences on
       both sides of 2^(W-2), which the sweep draws on purpose.
   * - ``spill_enc_stalls``
     - 1,500 random groups with the output ready held low for 20 to 200
       cycles at random points, then a round trip
   * - ``spill_enc_drain``
     - 60 rounds of 1 to 40 groups over eight partitions, each round run
       until the encoder is idle, so the held tails leave between rounds and
       later groups of a partition start after a drain, then a round trip
   * - ``spill_roundtrip``, ``spill_roundtrip_seed9``
     - 1,500 random groups through encoder, memory and decoder
   * - ``spill_roundtrip_short``
     - 800 groups of one to four records over four partitions
   * - ``spill_reload_regions``
     - 1,500 random groups, reloaded as runs of 1 to 13 neighbouring
       partitions (empty ones included), each run one start and adds at
       random gaps (back to back included) while the decoder runs, on nine
       seeds
   * - ``spill_dec_options``
     - the decoder alone on groups coded by the model with forced options:
       every bit-packed width from 0 to W and every Rice k from 0 to W - 1
   * - ``spill_flush``
     - a flush of the encoder and of the decoder in mid-traffic, then a
       clean round trip
   * - ``spill_dec_bad``
     - a header with mode 3 gives ``err_o`` and an early eos, and the next
       reload is correct
   * - ``spill_dec_bad_zero``
     - the same for a block of zero words that is bit-packed at width 5,
       constant, or Rice
   * - ``spill_reset``
     - a reset of the unit in mid-traffic of either side, then a round trip
       that starts in the first cycle after the reset

``spill_reload_regions`` runs on nine seeds (14 to 17 and 19 to 23). It
used to fail at some read timings, with the first group of a later region
decoded from another group's data and no error. The decoder was not at fault.
When the testbench added a region in the cycle right after the previous add,
it cleared ``add_i`` and set it again with two nonblocking assignments in one
time step, and in Verilator the clearing one won. That region never reached
the decoder, which then read the next region where the testbench expected the
lost one. The testbench now makes one assignment per time step and checks
that the decoder saw one add for every region of a batch after the first.

Later, seed 14 tripped the decoder assertion ``AddWhenReady`` in the builds
with split functions and coverage counters. The decoder was again not at
fault. The testbench read ``add_ready_o`` just after a rising edge, and
Verilator returns the value from before that edge there (a small bench with
a counter behind a ready flag shows it). After a back-to-back add that
filled a region queue, the testbench still saw room and added once more.
Whether a seed reaches a full queue depends on the read timing, so a change
anywhere in the unit could hide or expose it. The batches are now driven on
falling edges, where ``add_ready_o`` has settled, and seed 14 passes.

The qae_spill tests alone with coverage counters
(``scripts/run_tests.py --coverage --filter '^(spill_|perf_spill).*'``)
reach 100.0% of the 669 lines and 99.5% of the 398 branches of the unit,
and every cover point of the packer, the parser and the decoder is hit. SLVERR on reload reads and
formal proofs were not run on this unit.
