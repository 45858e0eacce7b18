Hash table unit
===============

qae_hash holds the build side of a join in an on-chip table and answers probes
against it. The table has TableEntries entries of 256 bits in sixteen
single-port entry banks, entry e in bank e[3:0], and a separate sixteen-bank
directory of DirBuckets bucket heads, bucket b in bank b[3:0]. Beside every
entry bank sits a narrow side RAM with one read and one write port. The bucket
of a key is hash[DirIdxW-1:0].

Everything that reads the table goes through walk lanes. A lane carries probes,
insert lookups and scan buckets along key chains and duplicate stripes. The
insert path puts build rows into the table two per cycle in arrival order, and
the reorder buffer puts probe and scan results back into probe order. This
note describes how the pieces fit, the formats in the RAMs, and why the queues
have the sizes they have.

::

                  key beats                                   res beats
                      |                                           ^
          +-----------+------------+                              |
          |                        |                        +-----+------+
     insert path             probe dispatch --- slots ----> |  reorder   |
   (window, commit,                |                        |   buffer   |
    allocator, writes)             |          scan -------> | 256 slots  |
          |   \                    |            |           +-----^------+
          |    walks               v            v                 | groups
          |     \----------->  walk lanes x8, 8 contexts each ----+
          |                     |                      |
          | writes first        | reads                | reads
          v                     v                      v
     16 entry banks + side RAMs              16 directory banks

Source files
------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Contents
   * - qae_hash_pkg.sv
     - sizes, entry formats and the types passed between the submodules
   * - qae_hash.sv
     - phase control, probe dispatch, lane dispatch, output FIFO, wiring
   * - qae_hash_walk.sv
     - one walk lane with its contexts, context selection and request
       registers
   * - qae_hash_walk_pipe.sv
     - response pipelines of a lane and the key compare
   * - qae_hash_walk_dec.sv
     - decision of a lane on an entry response (next step, stripe links,
       result group, insert walk result)
   * - qae_hash_bank.sv
     - one entry bank and its side RAM, with the lane arbiter
   * - qae_hash_dir.sv
     - the directory banks, their arbiters, the occupancy bits and the clear
       sweep
   * - qae_hash_ins.sv
     - insert window, key and bucket compare, walk dispatch, window RAMs
   * - qae_hash_commit.sv
     - three-stage commit of build rows, forwarding, null-key build results,
       build status
   * - qae_hash_alloc.sv
     - bump allocator
   * - qae_hash_wset.sv
     - write sets of committed inserts
   * - qae_hash_rob.sv
     - reorder buffer and the stream buffer of the oldest slot
   * - qae_hash_scan.sv
     - directory scan

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Meaning
   * - clk_i, rst_ni
     - in
     - clock and active-low asynchronous reset
   * - flush_i
     - in
     - level, clears all control state while high, takes and drops every key
       beat and drives no result
   * - clear_i
     - in
     - pulse at job start that empties the directory and resets the allocator
       and the build status
   * - ready_o
     - out
     - the clear sweep has finished and no phase runs
   * - start_i, phase_i, cfg_i
     - in
     - start of a build, probe or scan phase, with phase_i and cfg_i
       stable until done_o
   * - key_valid_i, key_ready_o, key_i
     - in/out
     - build or probe rows, four lanes per beat
   * - res_valid_o, res_ready_i, res_o
     - out/in
     - results, four lanes per beat, one beat with eos ends every phase
   * - done_o
     - out
     - pulse when the eos beat of the phase is taken
   * - full_o, full_row_o
     - out
     - an insert found no free entry, and its row ID, both held until clear_i
   * - build_rows_o, build_null_o
     - out
     - non-null rows inserted and whether a null-key row was committed, since
       clear_i

Table formats
-------------

Bit positions are given at full size (EntryIdxW = 15). In the reduced set the
index fields are 11 bits wide and the spare field grows.

.. list-table:: Key entry
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - key
     - 127:0
     - normalized key
   * - row
     - 159:128
     - row ID of the first row with this key
   * - payload
     - 223:160
     - its payload
   * - next
     - 238:224
     - next key of the bucket, the entry's own index at the end of the chain
   * - stripe
     - 253:239
     - newest duplicate stripe, the entry's own index when there is none
   * - spare
     - 255:254
     - zero

.. list-table:: Duplicate entry
   :header-rows: 1
   :widths: 20 15 65

   * - Field
     - Bits
     - Meaning
   * - row
     - 31:0
     - row ID
   * - payload
     - 95:32
     - payload
   * - link[0]
     - 113:96
     - the next older stripe (first entry of a stripe only)
   * - link[1] to link[3]
     - 167:114
     - the second, third and fourth older stripe (first entry of a stripe only)
   * - spare
     - 255:168
     - zero

A link is 18 bits: the first entry of the stripe in [14:0], its size minus
one in [16:15] and a valid bit in [17].

A directory entry is 16 bits, the head index in [14:0] and a valid bit in [15].
Beside the directory we keep one occupancy bit per directory row (DirRows =
1,024 bits at full size). A row's bit is set when the commit plans a
bucket-head write to any bank of that row and cleared when the clear sweep
clears the row, so a row whose bit is clear holds no valid head. Reset sets
every bit, because the RAM contents are unknown then. The side word of a key
entry is 5 bits: fill_m1 in [1:0] (rows in the newest stripe minus one),
size_m1 in [3:2] (entries of the newest stripe minus one) and the match bit in
[4]. Side words of duplicate entries are never written or read, so the entry
kind is implied by how a walk reached the entry and is not stored.

Duplicate stripes
~~~~~~~~~~~~~~~~~

The first row of a key lives in its key entry. Further rows go into stripes,
runs of consecutive entries allocated together and therefore in different
banks. The first stripe of a key has one entry, the second two, and every later
one four. The key entry points at the newest stripe, and only the newest stripe
can have free entries. A key with two rows uses exactly two entries, and one
key can fill the whole table (1 + 1 + 2 + 4 x 8,191 = 32,768), because at the
top of the table a stripe is cut to the entries that are left. A cut stripe is
always the newest one, since nothing can be allocated after it.

A row that finds room in the newest stripe writes its duplicate entry and the
fill in the side word. A row that finds the stripe full allocates the next
stripe, writes its first entry with the links to the four stripes before it,
and rewrites the key entry with the new stripe pointer. The key entry is
written whole, so the commit keeps the unchanging part of every key entry
(row, payload, next) at hand, which we call the key body. It also keeps the
three older links of the newest stripe, so that the next stripe can name four.

Four links are what a walk needs to keep four stripe reads in flight, because
a stripe's links come back four cycles after it was asked for. For a key with
stripes S1 (oldest) to S6, S6 names S5, S4, S3 and S2, and S5 names S4 to S1.
A walk reads S6 first, queues the four stripes it names, and from then on
every stripe it reads adds the one stripe four places further back (S5 adds
S1). Every stripe is read exactly once.

Walk lanes
----------

There are WalkLanes = 8 lanes with WalkCtx = 8 contexts each. A context holds
one walk: its kind, slot, key, current address and, for stripes, a queue of up
to four stripes still to read. Every cycle a lane presents at most one
directory read and one entry request. An entry request names a base entry and a
mask of up to four consecutive entries, so a stripe is read in one step and
each of the four banks grants its own entry. A partly granted stripe keeps its
remaining mask in the request register. Responses return at a fixed latency::

  cycle   g        g+1      g+2                   g+3
  entry   grant    RAM      bank register,        decide, next request
                            lane mux, key compare  may load at once
  dir     grant    RAM      bank register, decide

A walk that has just learned its next address loads the request register in
the same cycle when the register is free, so a chain step takes four cycles.
Otherwise it waits in its context and a round-robin pick among ready contexts
refills the register.

New walks reach a lane through a dispatch register of its own, one walk deep,
so a walk enters its context one cycle after its probe beat, scan row or
insert row was taken. The dispatch counts a lane as open when it has an idle
context, or two idle contexts while its register still holds a walk, because
that walk takes one of them in the next cycle. A probe or scan walk with
reorder-buffer slot s goes to lane s[1:0] or lane s[1:0] + 4, whichever is
open, and to the one not used last time when both are. The four walks of a
beat have slots in four different slot banks, so they never compete for a
lane. A probe beat is taken only when every row with a key finds one lane of
its pair open, and the scan may hand out as many walks as there are leading
slots whose pair has an open lane.

An entry request is presented only when the lane's group FIFO has room for one
group per response in flight, and a probe or scan request only when the walk's
slot has enough free result columns for what the step can return. A stripe
step needs one column per entry, a key step one.

A walk whose slot is not the oldest reads one stripe at a time into its own
columns. The walk of the oldest slot instead reads into the stream buffer of
the reorder buffer, and it may issue a stripe in every cycle as long as the
buffer has room for it. Its room is taken when the request is loaded and given
back when the results land, so the lane never asks for more than fits. With
four stripes in flight and a four-cycle step this is one stripe, four results,
per cycle. A walk that becomes the oldest in the middle of its stripes simply
switches from one to the other.

An insert walk that finds its key with stripes takes one more step and reads
the first entry of the newest stripe for its links. It reports the key entry
and then the links, and the row is ready to commit after the second report.

Banks serve one access per cycle. In an entry bank a commit write goes first
and then one lane, picked round robin. In a directory bank the clear sweep goes
first, then a commit write, then a scan read, then a lane. A side RAM takes one
write per cycle on its own port, from the commit during a build and from match
bit updates during a probe, and a write to the row being read is forwarded into
the read data.

Inserts
-------

Build rows enter two per cycle and take sequence numbers in arrival order. A
row sits in one of InsWindow = 64 window slots until it commits, so a new row
enters only when the row a window ahead of it has committed.

::

  I1  compare the hash with every row in the window (registered)
  I2  pick the youngest older row of the same hash and of the same bucket,
      read the candidate's key
  I3  confirm the candidate on the full key
  W   rows without an older row of their key are sent on a walk, in order
  ..  walk: directory read, then the key chain
  F   take the next two rows out of the window
  L   read the key state and bucket head of the older row they forward from
  R   resolve two rows in order: forward, allocate, form the writes
  S   write sets go out, entries first, bucket heads last

A row whose key appears earlier in the window takes that row's outcome and
never reads the table. The window finds that row by its hash and confirms it
on the key (Area rework). This is what lets 32,768 inserts of one key run
at two per cycle: every one of them forwards from the row before it. Any other row
walks its bucket, in the lane given by the low three bits of its window slot,
and waits in order while that lane has no free context. It may start only when
every row more than a window ahead of it has been written (the write gate), so
the walk sees every older row that the window compare cannot. Rows inside the
window that the walk may have missed never carry its key, and the one that
decides its bucket head is named by the bucket compare.

At commit each row gets its key state from the youngest older row of its key
(or from its walk) and its bucket head from the youngest older row of its
bucket (or from its walk). The commit is three stages deep. F reads the two
rows from the window RAMs and frees their slots. L reads the commit record of
the older row and notes whether that row is in the pair now resolving in R,
whose records are not written yet. R then takes the state from the first row
of its own pair, from the pair that resolved just before it (kept in R's own
registers), or from what L read, in that order.

The key records are read from RAM in the cycle F takes the pair, so a record
written in that same cycle is missed by the read. L therefore takes the key
state of a row from the outcome registers of the pair that committed one
cycle earlier when the slots match, and from the RAM otherwise. Bucket heads
are only 16 bits per slot and stay in flops. The only loop left in a cycle
is the allocator and the hand-over from the first row of a pair to the
second. A hot key still commits two rows per cycle because each pair takes
its state from the pair just ahead. Then:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Case
     - Entries
     - Writes
   * - new key
     - 1
     - key entry (next = bucket head), side word, bucket head
   * - room in the newest stripe
     - 0
     - duplicate entry, side word (fill)
   * - newest stripe full or none
     - 1, 2 or 4
     - first stripe entry with the older link, key entry, side word
   * - null key
     - 0
     - none, and the row is emitted as (null, row, payload) under emit_null_build

The allocator hands out entries in index order to both rows of a pair, the
second after the first. It decides grants on the count of free entries
saturated at 15, which decides a request of at most four entries exactly as
the full count would, and it keeps the pointer plus one to four in registers,
so the second row's base is a selection rather than an add.

F takes two rows at once only while at least 24 entries are free, and one row
per cycle otherwise. A pair reaches R behind at most two pairs, which use up
to 16 entries, so both rows of a pair always get their whole request. The
second row then takes the first row's outcome with the full grant, and its
allocation never waits for the first row's cut or failure. Only the last 24
entries of a table go in at one row per cycle.

The first row that needs an entry when none is left
marks the boundary. It and every younger row are squashed before they write,
even a row that needs no entry, full_o rises with the row's ID, and the rest of
the build input is taken and dropped until eos. So the table holds exactly the
rows before the failed one, and a null-key row after the boundary is neither
emitted nor counted.

The writes of a committed pair form a write set. Two write sets are held, and
they go to the banks ahead of every read. The younger set only uses a bank the
older set has nothing left for, and bucket heads go out only when no entry
write of their set or an older set is left, so a walker that finds a new head
also finds every key entry behind it. When both rows of a pair write the same
word (the same side word, key entry or bucket head), the younger row's copy
wins. The write gate counts a set as written when its last write has gone out.

Probes and the reorder buffer
-----------------------------

A probe beat takes one reorder-buffer slot per row, in lane order, and every row
with a key also takes a lane. Null-key rows finish at dispatch with one
(probe, null) result or none. So do rows that the Bloom filter rejected
(bloom_miss set, key not null): such a row cannot match, so it never reaches
the table and leaves in probe order through its slot. Build rows ignore the
flag. A probe walk reads the bucket head and the key
chain, stops at the first key match, and then reads one stripe per step.
Probes for other keys never touch a long stripe chain.

.. list-table:: Probe outcome by configuration
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Results
   * - match, emit_match
     - one per build row of the key
   * - match, first_match_only
     - one, with the key entry's row
   * - match, set_match_bits
     - match bit set through the side write port if it was clear
   * - no match, emit_unmatched_probe
     - (probe, null, 0)
   * - null key, keep_null_probe
     - (probe, null, 0)
   * - bloom_miss and key not null, emit_unmatched_probe
     - (probe, null, 0), without a walk

The buffer has RobSlots = 256 slots. Each slot has RobCols = 8 result columns
used as a ring. A walk writes results only into free columns of its own slot.
Release takes up to four results per cycle from the four oldest slots, in
order, and passes a slot only when its walk has finished and every result has
left. A probe with more than eight results therefore holds its walk until its
slot is the oldest and then streams.

The oldest slot also owns a stream buffer of StreamDepth = 32 results.
Groups marked for the stream go there instead of the slot's columns, and
release takes the oldest slot's column results first and then its stream
results, up to four per cycle in all. The order of results within one probe
is free, so mixing the two is allowed. The slot is passed only when both are
empty and its walk has finished.

Reorder buffer storage
~~~~~~~~~~~~~~~~~~~~~~

Slot s belongs to slot bank s[1:0], so the four oldest slots always lie in
four different banks. The results sit in 32 RAMs of 64 words, one for each
slot bank and column. Ring position p of slot s is kept in the RAM of bank
s[1:0] and column (p + s[4:2]) mod 8, at word s[7:2]. The rotation by s[4:2]
sends neighbouring slots of one bank to different RAMs. For example, a group
of three results at ring position 6 of slot 13 (bank 1, s[4:2] = 3) writes
columns 1, 2 and 3 of bank 1, all at word 3.

Every RAM takes at most one write and one read per cycle. The reads cannot
meet, because the results that one slot releases in a cycle lie in different
columns. The writes cannot meet, because a lane's group is granted only when
no valid group ahead of it in rotating order uses one of its RAMs, its side
bank or the stream buffer. This holds whether or not that other group is
granted itself, so now and then a lane waits a cycle that a greedy pick would
have spared it, but the grant takes a few gate levels instead of a chain of
eight decisions. Each lane turns its four results so that result i sits
at the RAM column modulo four, and each RAM then takes its word from the one
lane granted to it. Only lanes b and b + 4 serve slot bank b (Walk lanes), so
a RAM picks between two lanes and a slot control word has two lane writers
and one allocation. Every RAM is read in
every cycle in which a release can happen, at the word of its bank's old
slot, and one cycle later each of the four output lanes picks its result from
any of the 32 RAMs and four stream banks, since a beat can hold results of
four slots at any columns. The word of each bank's old slot is kept in a
register of its own, which steps on when that slot retires, so the read
addresses come straight from flops.

.. list-table::
   :header-rows: 1
   :widths: 24 26 24 26

   * - Storage
     - Size
     - Kind
     - Accesses per cycle
   * - results (row, payload)
     - 32 RAMs of 64 x 96 bits (192 Kbit)
     - two fakeregfile_64x64 macros per RAM
     - one write, one read per RAM
   * - stream buffer
     - 4 RAMs of 8 x 96 bits (3 Kbit)
     - flops behind the RAM wrapper
     - one write, one read per RAM
   * - probe row IDs
     - 4 RAMs of 64 x 32 bits (8 Kbit)
     - flops behind the RAM wrapper
     - one write at allocation, one read per RAM
   * - slot control
     - 256 x 6 bits (results written, done, synth)
     - flops
     - up to 4 allocations and 8 groups, one read per bank

The slot control stays in flops because the release decision needs the
counts of the four oldest slots in the cycle it makes the decision, and
because groups from eight lanes land in any slots. It is read at one word per
bank. Only the head slot can be partly released, because release moves past
a slot only when it retires, so one release count serves all 256 slots, and a
landing group writes its slot's result count without reading it. A slot's walk
runs in one lane, so two groups never land on one slot in the same cycle.

Match bits and scan
-------------------

A match bit lives in the side word of the key entry. It is cleared when the key
entry is allocated, so only the directory needs the clear sweep. The reorder
buffer writes a match bit one cycle after it grants the group that carries
it. A probe of the same key that reads the side word in between finds the
bit clear and writes the same word again, which does no harm, because during
a probe phase nothing else changes a side word. The sweep
visits only the rows whose occupancy bit is set, one row per cycle, and picks
the next occupied word of 32 rows with a priority encoder. The first clear
after reset sweeps all 1,024 rows, and a clear of an empty table takes two
cycles. A scan walks the occupancy bits the same way, reads one occupied row of
every directory bank at a time and hands each bucket with a valid head to a
lane as a walk with its own slot. The walk visits every key of the chain and,
when the key's match bit is clear or scan_unmatched_only is not set, emits
(null, row, payload) for the key entry and every stripe.

Sizes and why
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Parameter
     - Value
     - Reason
   * - WalkLanes
     - 8
     - four probes per cycle need about nine bank reads per cycle, and a lane
       presents one entry and one directory request per cycle
   * - WalkCtx
     - 8
     - a probe walks for 10 to 30 cycles, so about 40 walks are in flight
   * - GroupDepth
     - 6
     - the responses in flight (three), the one being asked for and two
       groups waiting on the reorder buffer. Eight gave the same unit rates,
       and five cost 0.05 probes per cycle in hash_perf_uniform
   * - RobSlots
     - 256
     - slots are held from dispatch until release, and chain tails of 30 cycles
       at four probes per cycle need well over 128 of them (128 gave 3.4
       probes per cycle, 256 gives 3.9)
   * - RobCols
     - 8
     - holds the results of a probe that is not the oldest (a key entry and a
       few stripes), and a probe with more waits until it is the oldest
   * - StreamDepth
     - 32
     - a stripe holds its room from the load of its request until release,
       about seven cycles, so four results per cycle need 28
   * - StripeLinks
     - 4
     - a stripe step takes four cycles, so four stripes in flight give one
       stripe per cycle
   * - InsWindow
     - 64
     - rows wait in order for the slowest walk, with walk tails near 30 cycles
       (32 gave 1.74 rows per cycle on a uniform build, 64 gives 1.99)

Only what is compared with every row each cycle stays in flops: the hash of
each slot (32 bits) and the slots of the older row of the same key and bucket
(14 bits). The key and bucket of each slot (142 bits) sit in three copies of
a RAM pair by slot parity, one read by the walk dispatch and one by the
confirm of each row of a pair. Everything the commit reads for two rows at a time is
in small RAMs behind the wrapper. The row itself (239 bits) sits in two RAMs
of 32 words, one per slot parity, since the two rows of a pair are in
consecutive slots. The walk results (163 bits with the key body, and 54 bits
of older links reported one step later) sit in two RAMs per lane of eight
words, because slot j only hears from lane j mod 8. The key records of the
commit (200 bits) take four RAMs of 32 words, one per slot parity for each of
the two rows that read them. Bucket heads stay in a 64 by 16 bit flop
array.

We looked at a smaller window. Its depth is set by the walk tails above, and
the three-stage commit does not add to it, because a row leaves the window
when F takes it. The key bodies in the walk results and in the key records
(111 bits of each word) exist only because a new stripe rewrites the key entry
whole. Moving the newest stripe pointer into the side RAM would make key
entries write-once and remove them, at the price of a side word of about 20
bits instead of 5. That change has not been made.

Timing
------

We synthesized qae_hash_commit on its own with Yosys and ABC against the
ASAP7 slow-corner RVT libraries at 2,780 ps, with ABC buffering and sizing but
no placement and no wires, so the figures are optimistic. With the
single-cycle commit, ABC did not finish mapping within 20 minutes. The
three-stage commit maps in about ten minutes on a loaded machine, and its
worst path is 3,331 ps, which does not fit. It runs from the write-set
registers through their bank arbitration, their ready signal and the advance
of the commit pipeline into the commit and its counters.

The ready signal must come from registers. Taking a new set only when one of
the two places is free at the start of the cycle cut the path but cost about
a tenth of the insert rate. The write sets therefore also take a new set when
the older set's remaining writes all use different banks. Such a set surely
leaves in this cycle, since it goes ahead of every other write and read. This
is what the RTL does now, and it keeps the insert rate at 1.99 rows per cycle
in both unit testbenches. In the earlier trial the same rule brought the worst
path of qae_hash_commit to 2,004 ps, ending at the directory write ports of
the write sets.

The other half of the timing problem is size. The window and the commit
records used to be flop arrays read and
written at several indices per cycle. An insert walk runs in the lane given by
the low bits of its window slot, so each window slot hears from exactly one
lane. The commit reads its rows, walk results and key records from small RAMs
(Inserts, Sizes and why), and the flop arrays left in the window hold only
what the window compare needs. The storage of the reorder buffer is described
under Reorder buffer storage.

We ran the flow on the commit with its new RAMs
(``make synth SYNTH_TOP=qae_hash_commit``, the full-size config, hierarchical
mapping, data pins only, before placement). It maps in about 20 minutes,
where the same run on the commit with the window read through flop arrays had
not finished mapping after 31 minutes. The result is 62,852 cells and
9,736 µm², of which the write sets take 34,522 cells and the key records 20
register-file macros (32 x 46). The worst register-to-register path is
2,518 ps against 2,744 ps required (226 ps of slack). It starts at the
lookup registers of the first row, runs through the first allocation, the
hand-over to the second row, the second allocation and the commit of the
second row, and ends at the pointer steps of the allocator. The module
outputs miss the flow's output budget of 834 ps by up to 37 ps (mark_o and
the null-key results), which inside qae_hash feed registers one level away.
That run predates the pair rule of the allocator, which takes the first
allocation out of the second row's path.

The reorder buffer was also run on its own (``qae_hash_rob`` in the unit
results of the Timing note). Its group grant first picked lanes greedily in
rotating order, a chain of eight decisions that missed the clock by more than
a nanosecond. The grant now lets a lane yield to every valid lane ahead of it
that shares a RAM, a side bank or the stream (Reorder buffer storage). The
release decision was then the worst path between registers, and about half of
it was the add that derived each bank's row from head_q and drove every RAM
read address. We therefore keep the rows in registers and register only the
raw outcome of the decision, and work out the RAM and column of each output
lane in the next cycle. After that every path between registers of the
buffer meets the clock. The paths that then still failed started at
group_i, which a unit run times from 834 ps into the cycle, while inside
qae_hash it comes from the output register of a lane's group FIFO.

Two more changes took the grant off the paths out of the buffer. The match
bit writes to the side RAMs go out of registers a cycle later (Match bits
and scan). The address and data of each result RAM and stream bank are
picked by rotating order alone, from the first valid lane that uses it,
and only the write enable waits for the grant. This is exact, because every
later lane that uses the same RAM yields to that first lane, so no other
lane can be granted it. With both, the buffer alone meets the clock after
the repair of slew and load, with 11.3 ps at the worst port and 46.4 ps at
the worst flop (Timing note, unit results).

Inside qae_hash the netlist as mapped missed the clock by 3,500.4 ps, on
paths of about 140 cells from head_q of the reorder buffer through the free
slot count, the scan and the lane dispatch into the context state of the
walk lanes. Three changes cut that path. The dispatch decision is
registered in front of each lane (Walk lanes), so a lane's context state is
loaded from flops. The dispatch ranks the open lanes from flops, so a walk
valid passes through one multiplexer level on its way to the dispatch
register. The scan ranks its pending buckets from flops in the same way,
so the lane and slot limits only gate the walk valids, where before they ran
through a chain of sixteen picks. After these changes and the area rework the unit was
synthesized whole (``make synth SYNTH_TOP=qae_hash``). It misses the clock
by 1,107.9 ps, and every one of the 5,000 worst endpoints is in a walk
lane, on paths of about 100 cells that start at the write sets. A write set
picks its bank writes by a priority chain over its eight slots, the entry
bank lets the commit write go first, and the lane steps its request register
on the grant in the same cycle. The second area round hands the banks the
write sets' choice from registers (Second area round). The unit then meets
the clock with 125.0 ps after the repair of slew and load (-794.8 ps as
mapped). Its worst path now runs from the group FIFO count of one lane
through that lane's entry request and an entry bank's lane arbiter into the
stream room register of another lane (68 cells), and 4,938 of the 5,000 worst
endpoints are in the lanes. The picks of the write sets now end in the bank
port registers and are not among the worst paths.

Area rework
-----------

The plan gives qae_hash 800,000 standard cells as ``make synth`` maps them,
macros excluded. The last full mapping gave 1,355,269 cells (Timing note). A
count of two-input gates before mapping (Yosys ``techmap`` on the full size,
no ABC) gives 778,872 for the same RTL, so the flow maps about 1.74 cells per
gate. The gates are spread like this:

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Block
     - Gates
     - Main part
   * - eight walk lanes
     - 235,000
     - group FIFO (8 x 423 bits) and the bank data mux of each lane
   * - reorder buffer with its flop RAMs
     - 161,000
     - result RAM write data, 32 RAMs x 96 bits x 8 lanes (49,000), slot
       control written from 12 places (18,000)
   * - insert path without commit
     - 162,000
     - window compare, 2 x 64 x 142 bits (37,000), window key writes and the
       walk key read of 2 x 142 bits from 64 slots (36,000), walk result
       RAMs in flops (40,000)
   * - write sets
     - 78,000
     - 16 bank write ports that pick among 8 write slots of 256 bits
   * - everything else
     - 143,000
     - directory, commit, scan, phase control

We make two changes in this round.

**Signature window.** The window compares the 32-bit hash of a row instead
of its 128-bit key. The bucket is the low 14 bits of the hash, so the bucket
compare is part of the same compare. The youngest older row with the same
hash (the candidate) is confirmed one stage later. Its key is read from the row's own
copy of the window keys in RAM and compared in full with the row's own key.
A row whose candidate has the same key forwards from it as before. A row
with no candidate walks as before, because no older row in the window can
hold its key. A row whose candidate holds another key (a signature match on
different keys) cannot tell whether a row further back holds its key, so it
takes a late walk. A late walk starts only once every older row has been
written, so it sees them all in the table. Such a row is slow but always
right. A row whose candidate slot is being rewritten by a new row in the
cycle of the key read is treated the same way, because the RAM read is then
undefined. That only happens when the candidate is 62 or 63 rows back. The
bucket forwarding is unchanged, since the bucket compare stays exact.

The two rows of one beat are still compared with each other on the full key.
The walks read their key and bucket from a RAM by slot parity, read one
cycle ahead at the slots the dispatch will offer next.

**Reorder buffer lanes by slot bank.** Slot s may only walk in lane s[1:0]
or lane s[1:0] + 4. The four slots of a beat lie in four slot banks, so each
walk has its own pair of lanes and the dispatch becomes a pick between two.
Every result RAM of slot bank b then takes its word from lanes b and b + 4
only, and every slot control word is written by two lanes and one
allocation. A probe beat is taken when every keyed row finds a lane open in
its pair. The scan gets the number of leading walks that find one.

.. list-table:: Estimate of the change, in two-input gates
   :header-rows: 1
   :widths: 44 18 18 20

   * - Part
     - Before
     - After
     - Sizing
   * - window compare flops
     - 9,100
     - 2,000
     - 64 x 142, then 64 x 32
   * - window compare
     - 37,000
     - 8,300
     - 2 x 64 x (XOR plus OR tree), 142 then 32 bits, and one 128-bit
       confirm per row
   * - window writes and walk key read
     - 36,000
     - 4,100
     - 2 writers per flop, then the walk key comes from RAM
   * - result RAM write data
     - 49,000
     - 6,100
     - 32 RAMs x 96 bits x 8, then 2 lanes
   * - slot control writes
     - 18,000
     - 4,600
     - 256 x 6 bits x 12, then 3 writers
   * - total of the unit
     - 778,900
     - 655,000
     -

The new RAMs are macros, three copies of a window key RAM pair of 32 x 142
bits (key and bucket), one read by the walk dispatch and one by the confirm
of each row of a pair. A first version had one confirm copy, where the
second row walked late whenever both candidates had the same slot parity.
That cut a build over 12 keys from 1.97 to 0.23 rows per cycle, so each row
got its own copy.
The same gate count of the reworked RTL gives 612,998 gates, against 778,872
before. The reorder buffer went from 161,681 to 85,936, the insert path
without the commit from 155,517 to 76,819 and the phase control and dispatch
from 32,166 to 20,728. At 1.74 cells per gate that is still about 1,070,000
cells, so the budget is not met. The mapped figure is in the Timing note.
What is left is mostly the eight walk lanes (237,742 gates) and the commit
with its write sets (104,341). The next cuts we see are these:

* the group FIFO of each lane (8 x 423 bits in flops) in a register file,
  or shorter where a lane does not stream,
* the 16 to 1 multiplexer that picks each lane's four entries out of the
  sixteen bank outputs (256 bits for the first entry, 96 for the others),
* write sets whose slots are tied to banks, so that a bank write port does
  not pick among eight 256-bit slots.

Second area round
-----------------

After the first round the unit maps to 1,135,632 cells and misses the clock
by 1,107.9 ps (Timing note). The same gate count as above now gives 613,236
gates, so the flow maps 1.85 cells per gate. By block:

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Block
     - Gates
     - Main part
   * - eight walk lanes
     - 237,900
     - contexts (18,704 flops), group FIFOs (27,200 flops), stripe select
       from the sixteen bank outputs
   * - write sets
     - 77,900
     - 16 bank ports that pick among 8 write slots of 256 bits
   * - reorder buffer
     - 85,900
     - probe row RAMs in flops (8,320 flops), stream buffer, release
   * - insert path with commit
     - 103,100
     - walk results in flops (15,624 flops), commit
   * - banks, directory, scan, phase control
     - 108,400
     - RAM wrapper glue, arbiters, lane dispatch

This round makes one timing change and three area changes.

**Write-set bank ports in registers.** A bank grants its lanes only in a
cycle without a commit write, and a lane steps its request register on that
grant. The write the bank sees today comes out of the priority chain of the
write sets in the same cycle, which is the path that fails. We register the
picks instead: each bank gets a write register for its entry, side and
directory port, loaded with this cycle's pick and written to the RAM in the
next cycle. An entry write in its register keeps the lanes off that entry
bank for the cycle, and a directory write keeps them off that directory
bank, as before. A side write has its own port and blocks nothing. The
match bits of a probe go to the same side port from the reorder buffer and
never pass through these registers, because a probe phase has no commit
writes. Every write moves by exactly one cycle, so the order
between writes is kept: entries still go before the bucket heads that point
at them. The performed pointer moves one cycle later too, so a walk that
passes the write gate still finds every older write in the RAM. The picks
themselves and ready_o are unchanged, so the insert rate is unchanged. Flush
and clear empty the registers, and the write sets count as empty only once
the registers are.

**Stripe entries by bank position.** A lane picks the four entries of a
stripe out of the sixteen bank outputs. Entry j of a request sits in bank
base + j, so its position j is a 16-to-1 multiplexer today. Bank b can only
hold the entry at position b[1:0] counted from an aligned base, so we keep
the entries in bank order instead: position q takes its row and payload from
bank {base[3:2] + (q < base[1:0]), q}, a 4-to-1 choice. Only the first
entry, whose key, links, next and stripe fields are read, keeps the
16-to-1 choice. The grant mask is turned into the same order, and the lane
packs the granted positions from result 0, as it packed the granted stripe
entries before, so the packing costs the same. For a stripe at entries 14
to 17, the results leave as 16, 17, 14, 15, and for a stripe of two at
entries 15 and 16 (positions 3 and 0) as 16, 15. The order of results within one
probe is free, so nothing outside the lane sees the difference.

**Keys of walks in lane RAMs.** Every context holds its walk's 128-bit key
in flops, and the dispatch register in front of each lane holds one more.
The key is read only at the key compare, once per entry response. We move
it into one RAM per lane, 64 words of 128 bits, addressed by slot[7:2]. A
probe or scan walk of slot s runs in lane s[1:0] or s[1:0] + 4, and an
insert walk of window slot s in lane s[2:0], so each slot of a lane has one
word and no two walks in flight share it. The dispatch writes the key in
the cycle it picks the lane, the lane reads it at the first stage of every
entry response and compares it at the second, as now. The RAM is a
qae_ram_1r1w, which maps to two fakeregfile_64x64 macros per lane (16 in
all, 3,745 µm²). The read for a compare and the write of a new walk's key
can meet in one cycle at different words, which its two ports allow. They
never meet at one word, because a slot is reused only after its walk has
ended. Scan walks compare no key.

**Group FIFOs of six.** A lane asks the banks only when its group FIFO has
room for every response in flight (at most three) and for the one it asks
for, so a FIFO of eight entries leaves four for groups that wait on the
reorder buffer, and one of six would leave two. We try six
and keep it only if the rate tests hold (hash_v_full_rate,
hash_perf_uniform, hash_perf_skew, perf_hash_chain_ready and the engine
probe tests). Otherwise it stays at eight. Six held, with the same figures
as eight in every unit rate test and the same cycle count in
hash_v_full_rate on one data set (Measured in the unit testbenches), so
the RTL now has six. Five cut hash_perf_uniform from 3.74 to 3.69 probes
per cycle, which leaves too little margin at the engine.

.. list-table:: Estimate of the round, in two-input gates
   :header-rows: 1
   :widths: 36 16 16 32

   * - Part
     - Before
     - After
     - Sizing
   * - write-set bank ports
     - 0
     - 5,000
     - 16 x (1 + 11 + 256 entry, 1 + 11 + 5 side, 1 + 10 + 16 directory)
       flops
   * - stripe select of the lanes
     - 65,300
     - 30,500
     - 8 lanes x (256 + 3 x 96) x 15 multiplexers, then 8 x (4 x 96 x 3
       + 158 x 15 + 96 x 3)
   * - walk keys
     - 16,400
     - 200
     - 8 lanes x (8 x 128 flops with enable, an 8-to-1 read of 128 bits,
       128 dispatch flops), then 8 RAMs of 64 x 128 in macros and their
       read addresses
   * - group FIFOs, if six hold
     - 62,100
     - 46,600
     - 8 lanes x 8 x 423 bits, then 6 x 423
   * - total of the unit
     - 613,200
     - 551,700
     -

At 1.85 cells per gate that is about 1,020,000 cells, so this round will not
reach the budget of 800,000 either. What would be left is mostly the lane
contexts without their keys (about 10,500 flops), the write sets (77,900
gates), the insert path with the commit (103,100) and the reorder buffer
(85,900). The next cuts we see are write-once key entries (the newest
stripe pointer in the side RAM, which removes the key bodies from the walk
results, the commit records and half of the write slots) and fewer stripe
queue places per context.

The unit was synthesized with the first three changes and group FIFOs of
eight (``make synth SYNTH_TOP=qae_hash``, Timing note). It maps to
1,044,763 standard cells, against 1,135,632 before, and meets the clock.
The mapped netlist showed what the gate count hides: the write sets are
168,739 cells, the largest block of the unit, though they hold only 7,408
flops. Each bank port picked its slot through a chain of eight
multiplexers written as a priority loop, and the flow maps that chain
slice by slice. A bank takes at most one slot in a cycle, so we now build
a one-hot slot select per bank from the same priority loop and form each
port as an AND-OR over the eight slots. That is the same function,
written so that it maps to about six cells per bit and bank, some 26,000
cells for the entry ports. With that and the group FIFOs of six the unit
maps to 883,403 standard cells and meets the clock with 125.0 ps (Timing
note). The write sets went from 168,739 to 41,281 cells and the group FIFOs
from 144,456 to 110,704. The unit is still 83,403 cells over its budget.
What is left is the walk lanes without their FIFOs (230,379 cells), the
reorder buffer with its flop RAMs (158,205), the insert path without the
commit (153,617), the group FIFOs, which map to more than five cells per
stored bit, and the entry banks with the reads of their eight RAM tiles
(91,765).

Phases, flush and clear
-----------------------

start_i begins a phase when the unit is idle. A build ends when its eos beat has
been taken, every row has committed and every write set has gone out. A probe
or scan ends when every slot has been released. The unit then sends one beat
with eos and no lanes on res_o, and done_o pulses when that beat is taken.

flush_i clears every control register, so walks, slots, windows and write sets
are dropped, and the unit is idle in the cycle after flush_i falls. RAM contents
are left as they are, and the next job clears the directory. clear_i must be
given with no phase running.

Measured in the unit testbenches
--------------------------------

These figures come from the tests named, with full key beats and the result
port always ready unless stated. The tb_hash_smoke tests are in our own
testbench, the hash_v tests in the independent one. Rates over the result
port count from the first result beat to the last. They were measured after
the area rework (signature window and lanes by slot bank).

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Setup
     - Result
     - Test
   * - uniform build, 16,384 distinct 8-byte keys
     - 1.98 rows per cycle
     - hash_perf_uniform
   * - 32,768 rows of one key (fills the table)
     - 1.99 rows per cycle
     - hash_one_key_full
   * - 4,000 rows over 12 keys
     - 1.91 rows per cycle (1.97 before the rework)
     - hash_perf_few_keys
   * - 600 rows over 40 distinct keys that share one 32-bit hash
     - 0.012 rows per cycle
     - hash_v_same_hash
   * - uniform probe at 50% load, one match per probe
     - 3.74 probes per cycle
     - hash_perf_uniform
   * - one key on 10% of build rows, each key probed once
     - 3.42 probes per cycle
     - hash_perf_skew
   * - one probe with 32,768 matches
     - 3.996 results per cycle
     - perf_hash_chain_ready
   * - same, result port ready in 90% of cycles
     - 3.594 results per cycle
     - perf_hash_chain
   * - uniform build and probe at 50% load
     - 1.991 rows and 3.743 probes per cycle
     - hash_v_full_rate
   * - one key on 10% of build rows
     - 3.652 probes per cycle
     - hash_v_full_rate
   * - 32,768 rows of one key
     - 1.997 rows per cycle
     - hash_v_full_one_key
   * - scan of an empty table
     - 4 cycles
     - hash_clear_empty
   * - scan of 12 keys
     - 39 cycles
     - hash_clear_sparse
   * - clear after reset, of an empty table, of 12 keys, of 3,000 keys
     - 1,026, 2, 9 and 904 cycles until ready_o
     - hash_clear_empty (first and second), hash_clear_sparse,
       hash_clear_loaded

After the second area round (group FIFOs of six, write-set ports as
AND-OR) the same tests gave:

.. list-table::
   :header-rows: 1
   :widths: 46 30 24

   * - Setup
     - Result
     - Test
   * - uniform build and probe at 50% load
     - 1.98 rows and 3.74 probes per cycle
     - hash_perf_uniform
   * - one key on 10% of build rows, each key probed once
     - 3.44 probes per cycle
     - hash_perf_skew
   * - 4,000 rows over 12 keys
     - 1.90 rows per cycle
     - hash_perf_few_keys
   * - 32,768 rows of one key
     - 1.99 rows per cycle
     - hash_one_key_full
   * - one probe with 32,768 matches
     - 3.996 results per cycle
     - perf_hash_chain_ready
   * - uniform build and probe, one key on 10% of rows
     - 1.984 rows, 3.745 probes, 3.757 skewed probes per cycle
     - hash_v_full_rate

The skewed figure of hash_v_full_rate comes from another data set than
before (see Skewed probe rate and the lane dispatch). The engine gave
perf_probe_uniform 3.678, perf_probe_skewed 3.397 with 3.685 uniform in the
same run, perf_probe_chain 4.000 and perf_build_single 1.982, on the RTL
before the write-set ports became an AND-OR.

Before the rework the same tests gave 3.90 uniform and 3.52 skewed probes
per cycle (hash_perf_uniform, hash_perf_skew), and 3.935 uniform and 3.447
skewed (hash_v_full_rate). The uniform rate fell because a probe beat now
waits when one slot bank has neither of its two lanes open, where before
any four open lanes of eight would do. The engine figures are in the
project's results (perf_probe_uniform 3.665, perf_probe_skewed 3.427 with
3.682 uniform in the same run, perf_probe_chain 4.001, perf_build_single
1.992).

The rows that share one hash are the worst case of the signature window.
Each of them walks late, so it waits until every older row is written and
then walks a bucket chain of 40 keys. Random keys share a 32-bit hash inside
one window with a chance of about 64 in 2^32 per row.

Before the occupancy bits, an empty table took 4,099 cycles to scan, the
scan of hash_stream_scan 4,099 against 1,000, and every clear took 1,024
cycles.

The setups with the result port ready in 90% of cycles for the uniform and
skewed probes were not rerun after the stripe links went in.

Skewed probe rate and the lane dispatch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The dispatch register cost the skewed probe of hash_v_full_rate about an
eighth of its rate (3.980 before, 3.447 after, on the same seed). We counted,
in a copy of the RTL with counters added, the probe-phase cycles in which a
probe beat was offered and not taken, split by what held it: too few free
reorder-buffer slots, or no lane for one of its walks.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - hash_v_full_rate, skewed probe
     - Probes per cycle
     - Held by slots (cycles)
     - Held by lanes (cycles)
   * - before the dispatch register
     - 3.980
     - 7
     - 12
   * - dispatch register, lanes by rank
     - 3.447
     - 2,112
     - 40
   * - lanes by slot bank
     - 3.661
     - 847
     - 610

So the lanes were not what held the skewed probe, as we first guessed. The
beats waited for reorder-buffer slots. Every probe of the hot key returns
1,638 results through the head slot at no more than four per cycle, and
every younger probe keeps its slot until the head has left, so the 256
slots fill whenever the head streams slower than the probes arrive. We
think the dispatch register slowed the stream, because the head's lane then
gives more of its one entry request per cycle to other walks, but we have
not measured the stream rate, so that part is not shown. The row for lanes
by slot bank was counted before each row of a pair got its own confirm
copy, which does not touch the probe path (3.652 probes per cycle in
the last run).

The skewed figure also depends on the data set. The RAM models scramble
their output in every cycle without a read and draw the noise from the
testbench's random stream, so a change that adds RAMs or moves reads also
changes the keys that hash_v_full_rate generates after its first phase.
With +ram_noise_own every RAM draws from its own generator and the data
no longer depend on the RTL. On that data set the tree before the second
area round and the tree after it take the same 19,177 cycles for the
skewed probe (3.417 probes per cycle, 3.753 uniform). In the default run
the same two trees give 3.652 and 3.492, on two different data sets. So
the skewed figure moves by at least 0.24 probes per cycle with the data
alone, which is as large as some of the changes we compared above. The
second round does not touch the lane dispatch, and the cause of the loss
to the dispatch register (the stream rate of the head slot) is still not
measured.

Limits
------

Only the oldest slot has the stream buffer, so a second probe with a long
chain waits behind the first with at most eight results written, and it
streams once it is the oldest.

Four stripes in flight cover a four-cycle step exactly. A stripe that loses a
bank to another lane returns in parts, and the cycle it loses is not made up,
so a chain probe running beside other walks streams somewhat below four
results per cycle.

A row whose hash matches an older row of another key in the window walks
late, only once every older row is written. Rows of many distinct keys with
one hash therefore build one at a time (0.012 rows per cycle in
hash_v_same_hash). Random keys meet this about once in 2^32 / 64 rows.

With the result port ready in 90% of cycles the unit cannot pass more than
3.6 results per cycle, so perf_hash_chain (target 3.6 at 90% ready) is listed
as a known failure, although it passes four results in almost every cycle in
which the port is ready.
