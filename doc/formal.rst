Formal proofs
=============

The two reorder buffers, the partition buffers of qae_part and the merge nodes
are checked with SymbiYosys where simulation is weakest: ordering, slot and
buffer ownership, nothing lost or duplicated, and the flush. The table below says
which properties are proved and which hold only to a bounded depth. Each harness in ``formal/`` plays
the neighbours of one block and follows a single tracked burst, probe, word or
record, picked freely by the solver when it enters. Every other item carries
in its data whether it is older or younger than the tracked one, or carries no
mark at all, so the order and the place of all traffic is checked against one
reference point without a model of every slot. Data words are cut to a few
bits (``QAE_FV_KEEP_BITS``, per record with ``QAE_FV_KEEP_STRIDE``) because the
properties only compare markers.

Yosys proves immediate assertions only, so the harness macros in
``formal/qae_fv.svh`` spell each implication out as a check of the current
state under ``FORMAL``. The same harnesses run in Verilator as concurrent SVA,
driven at random by ``dv/formal/tb_qae_fv.sv`` with a reference model of each
buffer (tests ``fv_sim_axi_rob``, ``fv_sim_hash_rob``, ``fv_sim_part_wcb``,
``fv_sim_part_stage`` and ``fv_sim_merge``).

Proofs
------

``make formal`` runs every proof except those marked ``LONG`` in a comment
at the top of their ``.sby`` file, which ``make formal-long`` runs. The merge
tree and run generator node proofs moved into ``make formal`` once the node
compared in one stage, because their bounded runs took 79 s and 34 s
there (101 s and 97 s beside other jobs). A proof
either passes or fails, and a time out or an undecided induction fails. The
rows marked as known issues carry the reason in a ``KNOWN`` comment at the top
of their ``.sby`` file and do not fail the run. A bounded proof holds for
every input sequence of its depth from reset and says nothing beyond it.
CI runs ``make formal``, which took 411 s with two jobs (373 s of
processor time) before the merge proofs were added. With ``merge_node_order``
and ``merge_cover`` it took 814 s with two jobs on a machine shared with other
jobs (load average 35 on eight cores), where the two merge runs took 272 s of
the 1,614 s that the 14 runs took together. On an idle machine the two add
about 40 s of wall time at two jobs, by the ratio of the other runs.

With the three partition buffer proofs by induction, ``make formal`` ran its
18 proofs in 934 s of wall time with two jobs and 464 s of processor time, on
the shared machine at a load average of about 23 on eight cores. The times
given below for the qae_axi reorder buffer and the partition buffers are the
wall times of that run. Run alone with one job, the
proofs took 14 s (``part_stage_row``), 35 s (``part_wcb_pool``), 98 s and
119 s in two runs (``part_wcb_place``) and 11 s (``axi_rob_slots``) of
processor time. ``part_wcb_place`` is the most expensive proof of ``make
formal``, and it stays just under the two minutes of processor time that we
allow a proof in CI. Taking the pool and request queue invariants, which
``part_wcb_pool`` and ``part_wcb_burst`` prove, as assumptions of the
placement proof halved its time to 57 s in a trial run. We kept them
asserted, so that a fault run of the placement proof still sees a broken pool
instead of assuming it away.

.. list-table::
   :header-rows: 1

   * - Proof
     - Properties
     - Engine and depth
     - Result
   * - ``axi_rob_order``
     - No beat of an older burst after the tracked one and none of a younger
       one before it, the tracked burst in beat order with its client, tag,
       last flag and error, each beat once
     - smtbmc bitwuzla, k-induction, k = 3
     - proved, 304.6 s
   * - ``axi_rob_slots``
     - No slot is handed out while its data is still owed, none is freed
       twice, and an empty buffer takes a new burst
     - smtbmc bitwuzla, k-induction, k = 2
     - proved, 82.6 s
   * - ``axi_rob_drain``
     - With every beat back and every client ready, some beat or burst moves
       on every cycle until the buffer is empty
     - smtbmc bitwuzla, k-induction, k = 3
     - proved, 70.7 s
   * - ``axi_rob_cover``
     - Out-of-order return, a four-beat tracked burst, a younger beat behind
       it, a dropped tracked burst and a full output queue are reachable
     - smtbmc yices, cover, depth 16
     - reached, 52.6 s
   * - ``hash_rob_order``
     - Results leave in probe order, the tracked probe's results in order and
       each once, beats packed from lane 0
     - smtbmc yices, k-induction, k = 1, 32 slots
     - known issue, undecided within 900 s (``make formal-long``)
   * - ``hash_rob_slots``
     - Slot, ring, bank row and stream invariants that the order proof
       assumes
     - abc pdr, 32 slots
     - known issue, ``InvSlotAny`` undecided, every other invariant proved
       (``make formal-long``)
   * - ``hash_rob_progress``
     - The head probe's results leave in the cycle after the decision
     - smtbmc yices, k-induction, k = 1, 32 slots
     - known issue, undecided within 900 s (``make formal-long``)
   * - ``hash_rob_cover``
     - A tracked probe streaming past its eight columns, a full beat that
       ends one probe and starts the next, and a synthetic result are
       reachable
     - smtbmc yices, cover, depth 10, 32 slots
     - reached, 21.2 s
   * - ``part_stage_flush``
     - After the flush walk no staging group holds a record
     - smtbmc yices, k-induction, k = 1
     - proved, 44.2 s
   * - ``part_stage_row``
     - A record is written only to its own partition's staging row
     - smtbmc bitwuzla, k-induction, k = 1
     - proved, 53.0 s
   * - ``part_stage_cover``
     - The tracked record reaches the encoder in a group of 16 and in a
       group that the flush sent
     - smtbmc yices, cover, depth 14
     - reached, 68.1 s
   * - ``part_wcb_flush``
     - After the flush walk every buffer that holds words has been queued
     - smtbmc yices, k-induction, k = 1
     - proved, 25.9 s
   * - ``part_wcb_burst``
     - Every burst starts on a 256-byte block, so with at most four beats it
       never crosses 4 KB
     - smtbmc yices, k-induction, k = 1
     - proved, 25.5 s
   * - ``part_wcb_pool``
     - Every buffer ID sits in exactly one place (a partition, the spare
       pool, the queue register, the drain queue or the burst being read),
       and the pool, queue and burst account for all 16 spares
     - smtbmc bitwuzla, k-induction, k = 1
     - proved, 99.7 s
   * - ``part_wcb_place``
     - The tracked word is written at its partition's base plus eight bytes
       per coded word ahead of it, in exactly one beat, and each burst has as
       many W beats as its length says
     - smtbmc bitwuzla, k-induction, k = 1
     - proved, 195.5 s
   * - ``part_wcb_cover``
     - The tracked word is written after a buffer swap and by a burst that
       the flush walk queued
     - smtbmc yices, cover, depth 15
     - reached, 50.1 s
   * - ``merge_node_order``
     - Every ``Merge`` property of one node as qae_merge builds its upper
       levels (two picks a cycle), with runs of up to two one-bit keys
     - abc bmc3 after scorr, bounded, depth 12
     - passed to depth 12
   * - ``merge_tree_order``
     - Every ``Merge`` property at each node of the four-run tree of
       qae_merge, with one record of a one-bit key on each leaf
     - abc bmc3 after scorr, bounded, depth 13
     - passed to depth 13 (``make formal``)
   * - ``merge_rungen_order``
     - Every ``Merge`` property of the run generator's node, with runs of up
       to two records, one-bit keys and one-bit row IDs
     - abc bmc3 after scorr, bounded, depth 12
     - passed to depth 12 (``make formal``)
   * - ``merge_cover``
     - A pair from one side of the root right after a pick from the other
       side, and the end of a job with a record on every leaf
     - smtbmc yices, cover, depth 12
     - reached at steps 6 and 8
   * - ``merge_rungen_cover``
     - The same for the run generator's node, with two records on each side
     - smtbmc yices, cover, depth 12
     - reached at steps 4 and 6 (``make formal``)

Planted faults
--------------

``make formal-faults`` applies each fault of ``formal/faults.txt`` to a copy of
the RTL and checks the properties of its proof as a bounded run from reset to
the depth given in the file, which must then end in a counterexample trace. An
undecided induction is not a catch, which is why the faults are not run in
prove mode. These are deliberate test bugs and never enter the product. A
proof may have several faults. The partition buffer proofs name in their
``.sby`` header the engine of their fault runs (``FAULT-ENGINE``, abc bmc3)
and a define that narrows the stimulus (``FAULT-DEFINE``, two partitions),
because a bounded run over all 64 partitions grows too fast. A counterexample
of the narrower harness is one of the full proof too. Even so, the faults of
``part_wcb_place`` took 189 s to 661 s each on the shared machine (load
average about 23 on eight cores), against the 900 s limit of a run, and the
slowest is the one-line burst, whose counterexample needs eight steps.

.. list-table::
   :header-rows: 1

   * - Proof
     - Fault
     - Depth
     - Result
   * - ``axi_rob_order``
     - the released beat may equal the received count
     - 12
     - caught (``SlotOwedBusy``)
   * - ``axi_rob_slots``
     - a dropped burst is skipped with the order queue empty
     - 12
     - caught (``SlotFreeBusy``)
   * - ``axi_rob_drain``
     - a slot counts as complete one beat late
     - 12
     - caught (``DrainStep``)
   * - ``hash_rob_order``
     - a done slot retires before all its results have left
     - 8
     - caught (``InvTrackedGone``)
   * - ``hash_rob_progress``
     - the release stops one slot early
     - 8
     - caught (``ProgressHead``)
   * - ``part_stage_flush``
     - the flush walk stops after partition 1
     - 8
     - caught (``FlushEmpties``)
   * - ``part_stage_row``
     - every bank write takes lane 0's partition
     - 5
     - caught (``StageOwnRow``)
   * - ``part_stage_row``
     - a record in the window takes the digit of the other partition level
     - 5
     - caught (``StageInvWindow``)
   * - ``part_wcb_flush``
     - the flush walk stops after partition 1
     - 8
     - caught (``FlushQueues``)
   * - ``part_wcb_burst``
     - the burst address is one byte off its block
     - 10
     - caught (``BurstBlock``)
   * - ``part_wcb_pool``
     - a full buffer is queued but stays with its partition
     - 7
     - caught (``PoolOnce``)
   * - ``part_wcb_place``
     - a flush burst zeroes the last coded word of its final line
     - 9
     - caught (``InvTrackOwner``)
   * - ``part_wcb_place``
     - a word is written to the bank of its index plus the fill, not minus
     - 8
     - caught (``InvTrackKept``)
   * - ``part_wcb_place``
     - a queued buffer names the block after its own
     - 8
     - caught (``InvTrackOwner``)
   * - ``part_wcb_place``
     - every write request asks for four beats
     - 8
     - caught (``InvTrackRequest``)
   * - ``part_wcb_place``
     - every burst reads all four lines of its buffer
     - 8
     - caught (``InvPortCount``)
   * - ``part_wcb_place``
     - a burst of one line has no last flag
     - 8
     - caught (``InvBeatRead``)
   * - ``part_wcb_place``
     - a burst starts reading at its second line
     - 8
     - caught (``InvBeatNext``, ``InvPortCount``)
   * - ``part_wcb_place``
     - the buffer read takes the line after the one it issues
     - 8
     - caught (``InvTrackBeatRead``)
   * - ``merge_node_order``
     - the second pick of a cycle reads the compare lane of the first pick
     - 12
     - caught (``MergePickBeats``)
   * - ``merge_tree_order``
     - a node drops both records of a link that carries two
     - 13
     - caught (``MergeEndAll``)
   * - ``merge_rungen_order``
     - a tie in an upper slice goes to side A whatever the lower slices,
       the row ID included, say
     - 12
     - caught (``MergePickBeats``)

Partition buffers
-----------------

The harnesses of qae_part take the staging groups (``qae_part_stage``) and the
write-combining buffers (``qae_part_wcb``) one at a time. The harness plays the
key stream or the packer and the encoder or the write port, and it starts the
flush the way the partition sequencer does, once the window is empty and with
no input after it. ``clear_i`` is held low because it repeats the reset.
The cover runs and the planted fault runs assume that records fall into two
partitions (``QAE_FV_PARTS``), while the proofs take every partition.

The staging banks and the buffer RAM keep one row in the proof model, which is
the tracked partition's row or the tracked word's row, and everything else in
them reads as free data. The tracked record and word carry a mark bit in their
payload and every other one carries none. The properties read marks only from
the kept row and from registers, where a mark can come only from the design.

Every partition buffer proof closes by k-induction at k = 1. The invariants
that the ownership and row proofs need were already in the harnesses (the
drain queue and spare pool pointers, ``InvPlace`` and the window and write
stage checks ``StageInv*``), but the bounded runs left them out. With them
asserted beside the properties, yices was still in the induction step of
either proof after five minutes on the shared machine, and abc pdr proved
every pool invariant except ``PoolOnce`` within three minutes and then made no
progress. bitwuzla closes the row proof in 14 s and the pool proof in 35 s of
processor time, so these proofs use bitwuzla.

The placement proof needed new invariants, which follow the tracked word
from the packer to the W port:

.. list-table::
   :header-rows: 1

   * - Invariant
     - Meaning
   * - ``InvTrackWrite``, ``InvTrackKept``, ``InvTrackRow``
     - The beat that carries the word writes it to the kept row of its bank,
       and no later write reaches that row and bank before its line is read
   * - ``InvTrackOwner``
     - Until its burst leaves the drain queue, the word's buffer belongs to
       the word's partition with the fill past the word, or waits in the queue
       register or the drain queue with the word's block and a length that
       covers it
   * - ``InvTrackActive``, ``InvTrackRequest``
     - Once popped, the buffer is being read with the word's line still ahead,
       and the burst's request waits in the request queue with the word's block
       and the burst's length
   * - ``InvTrackFlight``, ``InvTrackBeat``, ``InvTrackBeatRead``
     - Once its line is read, the word is in exactly one beat between the
       buffer read and the W port
   * - ``InvDataQueue``, ``InvPortCount``, ``InvBeatNext``, ``InvBeatQueued``,
       ``InvBeatRead``
     - The beats in flight are named by burst and line. The oldest is the one
       that the port counters expect, each later one follows it in burst
       order, the next line read follows the youngest, and every last flag
       matches its burst's length
   * - ``InvIdRange``
     - Every buffer ID in use is below 80

Planted faults reach ``InvTrackKept``, ``InvTrackOwner``,
``InvTrackRequest``, ``InvTrackBeatRead``, ``InvPortCount``, ``InvBeatNext``
and ``InvBeatRead``. The fault that we aimed at ``InvTrackWrite`` (the bank
of a word) tripped ``InvTrackKept`` first, and the one aimed at
``InvTrackActive`` (the first line of a burst) tripped ``InvBeatNext``.
``InvDataQueue`` would need four beats in flight against a stalled port,
about twelve steps from reset, which is past what a fault run affords. The
remaining invariants have no fault of their own.

The ownership part reuses the pool proof. The harness assumes that the
solver's picked buffer ID is the tracked word's buffer (``TrackPicksId``), so
``PoolOnce`` says that no other partition, spare or queue entry holds it. That
assumption only chooses which ID the pool properties look at, and they hold
for every ID.

The port counters of the harness are four bits wide, so they come back to
the tracked burst's number sixteen bursts later. ``PlaceWord`` and
``PlaceAddress`` therefore check the first W beat and the first request at
the tracked word's place, where the bounded run checked every one within its
depth. A second beat at that place can only come after sixteen bursts, which
the bounded run never reached either.

``StageOnce`` (the tracked record reaches the encoder once, in a group of its
own partition) is still checked only in simulation (``fv_sim_part_stage``),
as concurrent SVA beside a reference model of every record. It would need
invariants on the group queue and the encoder beats that the staging proofs
do not have yet.

Hash reorder buffer
-------------------

``qae_hash_rob`` takes its slot count from the parameter ``Slots``, which
defaults to ``RobSlots`` (256) of ``qae_hash_pkg``, so qae_hash and synthesis
build the same buffer as before. The proofs build it with 32 slots
(``-G Slots=32`` in each ``.sby`` file). That is the smallest count at which
the column turn of a slot, its bits 2 to 4, still comes from the slot number
and not from the wrap bit of the head pointer. The four release banks, the
eight columns of a slot and the stream buffer keep their sizes. The harness
ties the slot bits above the fifth to zero (``GroupSlotFits``).

Induction first failed on states that the old invariants allowed but no run
can reach: a bank row register that did not follow the head, a head count
left over in an empty ring, and a beat with the unused age code 3. The
invariants ``InvBankRow``, ``InvHeadRel``, ``InvStreamEmpty`` and the age
check in ``InvBeatLive`` close those. The stream buffer is still left out of
the proofs (``GroupInColumns``), so ``InvStreamEmpty`` holds only under that
rule.

With these invariants the proofs are still undecided. We ran them by hand on
the shared machine (load average about 40 on eight cores). k-induction of the
invariants alone, asserted for all 32 slots in one run, did not finish within
900 s with yices at k = 1 or at k = 3, nor within 1,200 s with bitwuzla at
k = 1. abc pdr on every property kept timing out on its outputs in frame 3
and was stopped after ten minutes. ``hash_rob_slots`` does better with abc
pdr. It proved ``InvRingUsed``, ``InvRingFree``, ``InvStreamEmpty`` and the
four ``InvBankRow`` checks within six minutes and ``InvHeadRel`` after twelve
(frame 20), but ``InvSlotAny`` was still open when the run reached its
1,200 s limit. The proofs therefore stay under ``make formal-long`` with
their ``KNOWN`` reason. The size change makes the planted faults cheap, though. At
32 slots both are caught as bounded runs of depth 8 from reset, the fault of
``hash_rob_order`` by ``InvTrackedGone`` in 282 s and the fault of
``hash_rob_progress`` by ``ProgressHead`` in 202 s. ``fv_sim_hash_rob`` runs
the same harness at the full 256 slots, with every property and invariant
as concurrent SVA.

Since every reorder-buffer slot bank is served by two fixed walk lanes, the
harness also assumes that a lane sends groups only for slots of its own bank
(``GroupLaneBank``), as the buffer itself asserts (``GroupInOwnBank``), and
the random harness of ``fv_sim_hash_rob`` picks slots the same way. We ran
the four proofs and both planted faults again after that change, beside
other jobs on the shared machine:

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Run
     - Result
     - Make target
   * - ``hash_rob_cover``
     - reached, 21.2 s
     - ``make formal``
   * - ``hash_rob_progress``
     - proved by k-induction (k = 1) in 659.5 s
     - ``make formal-long``
   * - ``hash_rob_order``
     - undecided at the 900 s limit
     - ``make formal-long``
   * - ``hash_rob_slots``
     - undecided at the 900 s limit, eight properties proved and
       ``InvSlotAny`` open
     - ``make formal-long``
   * - faults of ``hash_rob_order`` and ``hash_rob_progress``
     - caught at depth 8 by ``InvTrackedGone`` (25.5 s) and
       ``ProgressHead`` (13.0 s)
     - ``make formal-faults``

``hash_rob_progress`` keeps its ``KNOWN`` line for now, because one proof
in 659.5 s against a limit of 900 s on a loaded machine is too little margin
to count on.

Merge tree
----------

The merge harness (``qae_fv_merge``) is built in one of two ways. For the sort
merge it is the tree of qae_merge for four runs, made of ``qae_merge_node``
with the parameters that qae_merge gives each level (two picks a cycle, room
for two, the arrivals per cycle and the run tag bits of the level). For the run generator it is one
node set up the way ``qae_rungen_level`` sets it up (two picks, room for four,
the row ID compared after the key and the payload carried). The harness plays
the leaves, which send sorted runs into the room that their node offers, and
the consumer of the root, whose space is free on every cycle. The prefetch
(``qae_merge_fetch``) and the record fetch behind the root are not part of
the proof. The harness takes each node's parameters from the same functions of
``qae_merge_pkg`` that qae_merge uses (``tree_picks``, ``tree_room`` and
``tree_in_picks``), so the two cannot drift apart.

The proofs were run again after the node moved to one compare stage, with
the slice bits combined in the pick. ``merge_node_order`` passed to depth 12
in 33 s, ``merge_tree_order`` to depth 13 in 79 s and ``merge_rungen_order``
to depth 12 in 34 s, where the two long ones took 7 to 8 minutes on the node
of before, and the covers were reached two steps earlier than before.
Because the leaves drive their key bit in the last key byte, the proofs
exercise the lower slice's less-or-equal bit, and the upper slice's
less-than bit is checked only in simulation (``fv_sim_merge`` and the unit
tests).

Every node gets a port checker (``qae_fv_merge_check``). It counts the
records that enter each side and the picks that leave from each side, where
the side of a pick is the node's own bit of the run tag. It also keeps one
record of each side, at a position that the solver picks, so each property
below holds for every record of the stream.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``MergePickFed``
     - A pick is a record that has entered its side and not left yet
   * - ``MergePickSame``
     - The n-th pick from a side is the n-th record that entered it, with its
       key, run tag, row ID and payload
   * - ``MergePickWaits``
     - A node picks from one side only while the other side holds a record or
       has ended
   * - ``MergePickBeats``
     - A pick is not larger than the next record of the other side, and a
       pick from side B is smaller, because ties go to A. When both picks of
       a cycle come from one side, the second one is checked against the same
       record of the other side.
   * - ``MergeOrdered``
     - The output is ordered by the compared fields and then by the run tag
   * - ``MergeEndAll``, ``MergeEndOnce``
     - The end is signalled once, after both sides have ended and every
       record has left, and nothing follows it
   * - ``MergeOutFits``
     - A node never sends more than its parent has room for

Keys keep their full 128 bits, because ``KeyBytes`` of ``qae_pkg`` and
``SliceW`` of ``qae_merge_pkg`` are package constants and a node compares in
two or three 64-bit slices, so no parameter reaches a shorter key. The leaves
instead drive one bit of key, placed in the last key byte (the least
significant byte of the normalized key), and for the run generator one bit of
row ID, and the rest of every field is zero. The node registers that are never reset (the
candidate windows and the compare slices) start at zero in the proof
(``setundef -init``), which lets ABC's ``scorr`` remove every constant bit
before the bounded run. What the node would do with other contents in the
unused window entries is therefore checked only in simulation, where
Verilator starts every register at random. A leaf sends at most two records
(one in the tree), and ``clear_i`` is held low, because the clear takes the
same path as the reset and the testbench clears in mid-job. The reset is
asserted in the first cycle only.

In ``fv_sim_merge`` the testbench drives both harnesses at random, with up
to 120 records a job, three-bit keys (so that ties are common), ten-bit row
IDs, free root space and clears in mid-job. It compares the root's stream with a sorted copy
of the input, key then run for the tree and key then row ID for the run
generator, beside the checkers' concurrent assertions, whose tracked positions are
drawn once per run. The seed in the test list gives 349 jobs in 30,000
cycles.

The three order proofs are bounded. abc pdr on one node of the tree, with
two-bit keys and three records a side, stopped undecided after 120 s at frame
7, and k-induction was not tried, because it would need invariants on the
sorted contents of every window and on the compare results of every
diagonal. Bounded runs grow by about 1.6 times per cycle for one node and
2 times for the tree, so the depths are what fits a few minutes of run time.
The covers show that a whole job fits the depth. The tree's four records end
at step 10 in ``merge_cover`` and the run generator's four at step 8 in
``merge_rungen_cover``, so the bounded runs see a whole job with three or four
cycles of backpressure on top. A longer stall or a longer run is seen only in
simulation.
