Design review
=============

The plan was reviewed twice before any design work, each time by reviewers who
had no part in it and got only the requirements and the plan. They worked
concrete cases through it and reported only faults they could show. The
table keeps each failing case, its severity, what was changed, and the test
that covers it. A test named here is in the suite. Where the part is not built
yet, the rule is in the specification and the case is in the test plan.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Capacity 8 filled by rows A A B C D. A new key E and a younger A
       arrive together, E fails and the younger A commits, so the table is
       no prefix of the input and a restart repeats A or loses E.
     - high
     - Inserts take entries and commit in arrival order. The first failure
       squashes every younger insert before it writes, and the restart
       begins at the failed row.
     - ``join_cap`` (capacity boundary at the top level), and the qae_hash
       unit tests ``hash_boundary_pair`` and ``hash_v_boundary_pair``
   * - 2
     - A grace left outer join emits a null-key probe row in the histogram
       pass and again in the scatter pass. Bloom-rejected probe rows and
       null-key build rows under right outer do the same.
     - high
     - Histogram passes only count, and rows emitted at once are emitted in
       exactly one pass.
     - Bloom-rejected probe rows in one pass: the qae_hash unit tests
       ``hash_bloom_left``, ``hash_bloom_full``, ``hash_bloom_anti`` and
       ``hash_bloom_notin``. At the top level
       ``join_grace_bloom`` and ``join_grace_edges`` cover the grace
       passes, and both are still listed as known failures because they have
       not been seen to pass.
   * - 3
     - The partition writer cannot reach 90% of the write port: one 64-bit
       word per cycle from the packer, one buffer per partition, one decode
       lane.
     - high
     - The packer emits a whole beat per cycle, a pool of 16 spare buffers
       is swapped in on fill, and qae_pagedec has two four-value lanes.
     - two decode lanes: ``perf_pagedec_2col``. Packer at a beat per cycle:
       ``perf_spill_pack``. Spare buffers and the write bandwidth:
       ``perf_part_scatter_spill`` (qae_part with qae_spill, unit level).
   * - 4
     - Reload of a spilled partition parses one dense stream and decodes one
       record per cycle.
     - high
     - Every field of a group is its own block with its length in the group
       header, so four decoders run side by side.
     - ``perf_spill_reload`` and the round trips ``spill_roundtrip`` and
       ``spill_dec_options`` (qae_spill unit tests).
   * - 5
     - NaN keys: sqlite3 stores NaN as NULL and NumPy has NaN unequal to
       itself, so plain oracles disagree with the specification.
     - high
     - NaN stays a value that equals itself and orders above +infinity. The
       oracles encode keys by the specification's rules, and sqlite3 gets
       NaN as the text 'NaN'.
     - ``join_f64`` against the reference model and both oracles. The sort tests
       ``sort_edges`` and ``sort_f64`` order the same keys.
   * - 6
     - A prefetch of queue 5 gets DECERR while queue 2 runs. The error aborts
       queue 2's job and halts queue 2.
     - high
     - A prefetch belongs to its own queue and is charged there.
     - ``sys_bad_ring``, and ``cmd_prefetch`` in the qae_cmd unit
       testbench
   * - 7
     - A completion write returns SLVERR, and the job error path rewrites the
       slot forever or advances the tail over a stale record.
     - high
     - A completion write error is a device fault with its own register,
       interrupt cause and clear. The write is never retried.
     - ``sys_cpl_fault``, and ``cmd_fault`` in the qae_cmd unit testbench
   * - 8
     - Every key appears twice and four-entry stripes make a two-row key use
       five entries, so builds overflow early.
     - medium
     - Stripes grow 1, 2, then 4 entries.
     - ``join_every_key_twice_full``, ``join_single_key_chain`` and
       ``hash_v_twice_fit``
   * - 9
     - 32,768 rows of one key insert at about 0.25 rows per cycle because
       each waits for the previous write-back.
     - medium
     - Younger inserts of a key take the forwarded stripe state.
     - ``perf_build_single``
   * - 10
     - A 160-bit compare in three slices with one-step look-ahead lets a merge
       node decide every third cycle.
     - medium
     - Every merge node keeps as many candidates ahead as its comparator has
       stages (extended by the second review, case 5).
     - ``perf_merge_64`` and the qae_merge unit tests (``merge_*``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Right outer join with a full table. Row 32,768 has a new key and row
       32,769 a null key. The null row is emitted at once, the insert of row
       32,768 then fails, and the restart meets row 32,769 again and emits
       it twice.
     - high
     - Null-key build rows pass through the insert commit order and are
       emitted when they commit. Those after the failed row are squashed
       with it.
     - qae_hash unit test ``hash_v_null_after_boundary``. The restart
       from the failed row is covered by ``join_grace_boundary`` and
       ``join_grace_edges``.
   * - 2
     - Queue 2 (weight 2) holds jobs A and B and B is prefetched while A
       runs. A fails and queue 2 halts. Holding B stalls the engine although
       queue 5 has work.
     - high
     - A halting queue drops its prefetch, and the scheduler moves on. The
       descriptor is fetched again after the clear.
     - ``sys_halt_prefetch``
   * - 3
     - A descriptor that fails its checks is fetched again after every
       clear, and a transient fetch error can make a resubmitted job run
       twice.
     - high
     - ``HEAD`` also advances when the completion of a rejected or
       unfetchable descriptor is written.
     - ``sys_reject_ring``
   * - 4
     - Four key columns, four predicates and a payload need nine columns but
       the plan allowed eight.
     - medium
     - Nine columns per table.
     - ``pagedec_cols_9`` (qae_pagedec unit test) and
       ``filter_top_pred`` with four predicates at the top level.
   * - 5
     - Three candidates per input with three comparator stages give about
       1.5 merged records per cycle against the target of 1.8.
     - medium
     - Nodes that emit two records per cycle keep at least twice as many
       candidates per input as comparator stages.
     - ``perf_merge_64``

Review of the probe segments
----------------------------

The chunked grace join first kept one match bit per probe row of the
partition in a 32,768-bit RAM, so a larger probe partition ended the job.
The proposal to run the probe partition in segments of that size (every
chunk rebuilt once per segment) was reviewed by a reader who had no part in
it and got only the requirements, the architecture document and the
proposal. The cases worked through were probe partitions of 0, B, B + 1 and
3B + 5 rows under left outer, full outer, semi, anti and NOT IN with one and
three chunks, an abort in a later round, and a beat that straddles a segment
edge.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The segment count comes from the partition count, while the window
       numbers the results of a bitmap pass. If the two ever differ, rows
       past the last segment are dropped in every round with no error.
     - high
     - Assertions in qae_grace_chunk that a bitmap pass stays within the
       partition count and ends exactly at it.
     - ``ChunkRowsWithinPartition`` and ``ChunkRowsCounted``, checked in
       ``join_grace_hot`` and the segment cases ``join_segcase_at``,
       ``join_segcase_past`` and ``join_segcase_many`` (``make test-long``)
   * - 2
     - Segments multiply the reloads, but ``bytes_read`` of a grace join is
       only a lower bound, so a skipped or repeated reload is not seen by
       the model.
     - medium
     - The reload count per chunked pair is stated in the partitioning
       note. ``bytes_read`` stays a lower bound, because the coded size of
       a partition is not specified.
     - Not covered by a counter check. The reference model checks results
       and ``rows_in`` and ``rows_out`` exactly.
   * - 3
     - A test of segment edges at 32,768 rows runs for tens of minutes.
     - medium
     - The segment size is 512 rows at the reduced size, and a define sets
       it for a testbench build.
     - No test list uses the reduced build yet (see the README)
   * - 4
     - Cuts are found again in every round. A reload that returned rows in
       another order would move a cut and lose or repeat build rows in later
       rounds, which only the probe-side results would show.
     - medium
     - An assertion in the pair sequencer that every round makes as many
       cuts as round 0, at the same rows.
     - ``PairsSameCuts`` of ``qae_cmd_grace_pairs``, in the segment cases
   * - 5
     - A bitmap pass that set table match bits would spoil the scans of
       later changes without failing a test today.
     - low
     - Assertion that a bitmap pass never sets match bits.
     - ``PairsBitmapKeepsMatchBits``, in every chunked test

Review of the merge windows
---------------------------

The merge nodes kept whole 32-byte records in their candidate windows. The
proposal keeps only the key and the run bits in qae_merge, takes the rest of
each record from its run's prefetch buffer at the root, and keeps the row ID
in the nodes of qae_rungen. A reader who had no part in it got the
requirements, the architecture document and the proposal, and worked
through equal keys across all runs and inside one run, one run holding every
smallest key, a top-K cut inside a run, a fan-in below 64, 65 runs and two
records of one run at odd alignment.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Ties now order by run, then position. That equals the order by row
       ID only while lower runs hold lower row IDs, and nothing checked it.
     - medium
     - Assertions in the sort pass that output records with equal keys
       leave in rising row-ID order, within a beat and across beats.
     - ``RowOrderInBeat`` and ``RowOrderAcrossBeats``, in every sort test,
       and the oracles of ``sort_oracle``
   * - 2
     - A block stays busy until the root takes its last record, so one run
       can hold its whole ring inside the tree. The argument that this
       cannot deadlock was one line.
     - medium
     - The progress argument is written in the sort note, and a test runs
       skewed runs at the memory latency of the performance tests.
     - ``merge_skew``
   * - 3
     - A second record of one run can sit in the next block, which may not
       have arrived or may be about to be reused.
     - medium
     - The root takes a record only when its tail entry is present, and
       this is asserted.
     - ``TailPresent``, in the merge unit and sort tests
   * - 4
     - Flop figures were given for the full size only.
     - low
     - The sort note gives the reduced-size figures too.
     - not a test

Review of the clock gates
-------------------------

qae_sort and qae_spill now run on clocks that qae_top gates while they are
idle (Clock gating in the architecture document). A reader who had no part
in the change got the requirements, the architecture document with the new
section, and the port lists of the two units, and worked through a done
pulse on the last open edge, an error from a read response, a read response
that arrives after the busy report has dropped, a join after a sort, an
abort in the middle of a reload, and the random state of the enable latch
before reset.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The done pulse of qae_sort is a register. If the gate shut on the
       edge that set it, the pulse would stay high and qae_cmd would count
       a second end of the sort.
     - high
     - ``done_o`` is a term of the sort enable, so the edge that clears
       the pulse always passes.
     - every sort test, and ``sort_idle_quiet_a``
   * - 2
     - The error output of qae_spill is not a term of the enable, so it
       holds its value while the gate is shut.
     - none
     - No change. The error comes only with read data, which opens the
       gate, and it must stay visible until the flush, which opens the gate
       again and clears it.
     - ``sys_spill_err``
   * - 3
     - A read response can reach a unit whose busy report has already
       dropped (after an error, with reads still in flight). A shut gate
       would leave it in the read reorder buffer and block the other
       clients.
     - high
     - The read data valid of the client is a term of the enable, so the
       beat is taken on that edge.
     - ``sys_spill_err``, ``sys_merge_abort``
   * - 4
     - The enable latch starts at any value, so a gated unit can see extra
       edges before reset ends.
     - none
     - No change. The unit is held in its asynchronous reset, so an extra
       edge does nothing.
     - every test, with random initial state
   * - 5
     - ``sort_job`` holds from a sort until the next job starts, so the
       sort gate stays open while the engine is idle after a sort.
     - low
     - No change. It costs clock power only.
     - none
   * - 6
     - The enable is an OR of several unit outputs and of qae_axi read
       valids, and each ICG drives the whole clock tree of its unit. Neither
       the enable path nor the gated trees have been timed.
     - medium
     - Open. It goes into the next synthesis of the linked engine.
     - none yet
   * - 7
     - A reset comes while a read request of the merge is held by
       backpressure. The sort gate stays shut through the reset, so
       Verilator judges ``ReqHeld`` of qae_merge_fetch on the first edge
       after it, when the request is gone.
     - medium
     - Both enables also hold the gate open while the engine is in reset,
       so every assertion of a gated unit sees the reset on an edge.
     - ``sys_merge_abort``, ``sys_phase_reset``, ``sys_spill_reset``

Row 7 was found by ``sys_merge_abort`` after the review, not by the reader.

Review of the single-window decode lane
---------------------------------------

The decode lane of qae_pagedec (also four times in the reload decoder of
qae_spill) was redesigned around one bit window per lane, with the payloads
of its blocks laid end to end (Decode lanes in the page decoder design
note). A reader who had no part in it got the requirements, the
architecture document and the note, and worked through block switches, the
longest Rice group, a page that ends inside a group, stalls, and a clear or
reset in the middle of a block.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The note estimates the lane but not the unit. If the old lanes were
       about 500,000 cells each, the rest of qae_pagedec is about 220,000,
       and the unit lands well over its budget of 250,000 cells.
     - high
     - Not fixed. The unit maps to 756,417 standard cells with the new
       lanes (1,222,021 before) and to 702,686 with the head rings of the
       value stores and the 68-bit null expanders. The rest of the unit
       alone is then about 313,000 cells (nine value stores of 15,324
       each, the null expanders, the parser and the row assembler), so the
       budget cannot be met by the lanes. The figures by module are in the
       Timing document, and the miss is a known issue.
     - ``make synth SYNTH_TOP=qae_pagedec``
   * - 2
     - Bits past a block's end are the next block's payload. A Rice block
       whose payload is a word short finds a terminating one bit in the
       next block and decodes plausible values.
     - high
     - No change to the lane. The payload check compares the end of every
       group, summed over the block, with ``payload_words`` times 64, so a
       group that ends past the payload is reported whatever bits follow.
       A test with exactly that case was added.
     - ``pagedec_err_riceshort`` (new), ``pagedec_err_payloadrice``
   * - 3
     - A corrupt ``payload_words`` makes the rest of a last group larger
       than the window. The shift by that rest can wrap the fill count or
       stop the appends before the error is seen.
     - medium
     - Already in the lane, and now in the note: such a group issues when
       its own bits are in, the shift is clamped, the fill count saturates
       at zero, and the block's remaining lines are dropped. An assertion
       bounds the fill at 1,160 bits. A test pads a Rice payload to 32 words,
       which the header checks accept, and must end in the format error.
     - ``pagedec_err_ricelong`` (new), assertion ``fill_bound_a``
   * - 4
     - A clear in the middle of a block must also drop the group in the
       second stage and in the reconstruction, or it is written after the
       clear.
     - medium
     - No change. The clear resets the issue state with ``taps_ok``,
       ``pend`` and ``rest``, and the valid bits of both stages. The note
       now says so.
     - ``pagedec_flush_restart``, ``pagedec_reset_restart``,
       ``spill_flush``, ``spill_reset``
   * - 5
     - Short Rice blocks of one column could lose a cycle at every block
       switch to the late tap cut, which gives 3.2 values per cycle.
     - low
     - No change. A one-line block is appended long before its turn,
       because the window takes a line per cycle and a block takes four
       cycles. A column of short Rice blocks (a random walk, a few words
       per block) decodes at 3.914 rows per cycle, against 3.915 before.
     - ``perf_pagedec_rice1``
   * - 6
     - The append cuts a block's last line and shifts its first, which
       relies on a line shared by two blocks being pushed once for each.
     - low
     - The note says so again in the lane section.
     - every qae_pagedec and qae_spill unit test

Review of the word window and the quad turn
-------------------------------------------

The decode lane was cut for area without changing its behaviour in any
cycle (Area of a lane in the page decoder design note): the window moves by
whole words with a bit offset, a Rice tap is picked in two steps, and the
lanes write each quad already turned to its head ring position. A reader
who had no part in it got the requirements, the architecture document and
the note, and worked through passes over one table, a flush in the middle
of a Rice block, block starts inside a line and the window size. The line
FIFO in a RAM was added to the note after this review.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A column of 4n + 2 values is read again in a later pass, or by a
       second table. If the parser's value count restarted while the head
       ring's write pointer ran on, the first quad of the second read would
       land two entries off.
     - low
     - No change to the design. Every pass over a table is a new start of
       qae_pagedec, and the start clears the parser's contexts and the
       rings together. An assertion in every value store (``quad_turn_a``)
       now checks that each quad arrives turned to the ring position it is
       written at.
     - ``quad_turn_a`` in every qae_pagedec and engine test,
       ``join_grace_2x``, ``join_nulls``
   * - 2
     - A flush or reset in the middle of a Rice block with ``off`` = 40
       would leave the next job reading 40 bits off.
     - low
     - Already in the lane: reset, the clear and the emptied window of a
       too long block set ``off`` and the word count to zero. The note now
       says so.
     - ``pagedec_flush_restart``, ``pagedec_reset_restart``,
       ``spill_flush``, ``spill_reset``, ``sys_abort``
   * - 3
     - The note did not say where the leading words of a block's first line
       are dropped.
     - low
     - The line is still shifted down by ``start`` words (512 x 3) before it
       is placed. The note now says so, and the part is left out of the
       table because it did not change.
     - ``pagedec_small_pages``, ``join_pages``, ``join_page_codes``
   * - 4
     - 648 + 512 bits at an offset of 63 need 1,223 bits, more than the
       1,216 of 19 words.
     - low
     - The sizing argument in the note is now the rule that a line goes in
       while at most 11 words are kept, and 12 kept words hold at least 705
       bits at any offset.
     - ``perf_pagedec_rice1``
   * - 5
     - The estimated figures of the lane and the unit do not add up exactly.
     - low
     - Replaced by the figures measured after the change, in the Timing
       document.
     - ``make synth SYNTH_TOP=qae_pagedec``

Review of the spill packer
--------------------------

The packer of qae_spill was rebuilt around a word-level output shifter (see
the qae_spill design note, Packer). A reader who had no part in it got the
requirements, the architecture document and the note, and worked through
group ends on and off beat boundaries, partition switches, stalls of the
output, drains of the held tails and a flush or reset in mid-group.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The packer is about 56,000 cells, but the code stage (138,481) and
       the four cost pipelines (154,876) bring the encoder near 350,000, and
       four decode lanes of the page decoder add about 400,000 more, so the
       unit lands near 800,000 against its budget of 600,000.
     - high
     - The note now gives the reload rate the decoder must feed (3.6
       records per cycle, 14.4 values) and the lane count it needs (four).
       The unit total and the miss are in the note and the known issues.
     - ``perf_spill_reload``, and the synthesis of the encoder in the
       timing note
   * - 2
     - The ending group's beat fills exactly, and the next group of another
       partition fills its first beat in the same cycle, but only one beat
       leaves per cycle.
     - high
     - No fault. The second beat is tried only when the first is left
       partly filled, so a beat that fills exactly leaves alone and the
       next group starts in the next cycle. The note says so.
     - every word and ``last`` checked in ``spill_enc_random`` and
       ``perf_spill_pack_scatter``, and the cover point
       ``ExactEndBeforeSwitch``, hit in the coverage run of the qae_spill
       tests
   * - 3
     - Words of a source placed near the end of the beat wrap below the
       fill in a rotation of eight and are ORed over the first words.
     - medium
     - No fault. A source placed at fill p takes at most 8 - p words, so
       nothing wraps. The note says so, and an assertion checks that no two
       sources place a word at one position.
     - assertions ``PlacementsApart`` and ``BeatFillBound`` in every
       qae_spill test
   * - 4
     - The output ready stays low for many cycles while the code stage keeps
       writing six words per field per cycle.
     - medium
     - The stall level (28 words of 40) and the argument that the planner
       can always finish the head group are in the note.
     - ``spill_enc_stalls`` (ready low for 20 to 200 cycles), assertion
       ``QueueNoOverrun``
   * - 5
     - After a drain, the next group of a drained partition must start a
       fresh beat with no tail.
     - medium
     - A drain clears the partition's tail length, and a group takes its
       starting fill from the tail length as it enters the packer. The note
       says so.
     - ``spill_enc_drain``
   * - 6
     - A reset or flush between the plan cycle and the place cycle leaves
       claimed words, the group queue, tail lengths or the forward register
       behind.
     - low
     - No fault. Every control register of the packer, the claims and the
       tail lengths clear on a flush and on reset.
     - ``spill_flush``, ``spill_reset``, and the cover point
       ``FlushBetweenPlanAndPlace``, hit in the coverage run of the
       qae_spill tests

Review of the spill cut
-----------------------

The reload decoder of qae_spill went from four lanes to three shared by the
coded blocks, with blocks of depth zero filled without a lane, and the cost
pipelines now cost eight candidate options (see the qae_spill design note,
Exact option choice, Decoder and Reload rate and lanes). A reader who had no
part in it got the requirements, the architecture document and the note,
and worked through record shapes against the consumers, malformed headers,
flush and reset in mid-reload, a line shared by two blocks of one lane, the
code stage timing and small and full difference depths.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - A build record of a u64 and u16 key with a u16 payload has four
       coded fields and codes to about 19.5 bytes, so the port carries 3.3
       records per cycle while three lanes give 3.0. The lane count was
       argued from the port, not from the consumers.
     - medium
     - The note now argues from the consumers. Probe records carry no
       payload, so they have at most three coded fields and get four
       records per cycle. A build record with four coded fields needs two
       per cycle for the inserts and gets three. The plan's four records
       each way now holds for records of up to three coded fields.
     - ``perf_spill_reload_key`` (3.893), ``perf_spill_reload`` (3.893),
       ``perf_spill_reload_wide`` (2.174, at least 2)
   * - 2
     - A malformed header gives a block zero words with a mode that needs
       payload (bit-packed at width 5, constant, or Rice). A bypass on zero
       words would fill it with zeros and report nothing.
     - medium
     - Only bit-packed at depth zero skips the lanes. The other two
       bit-packed and constant cases fail the header checks, and a Rice
       block without payload goes to its lane, whose payload check reports
       it.
     - ``spill_dec_bad_zero``
   * - 3
     - A flush or reset in mid-reload leaves zero and fill bits set, and the
       next reload takes a quad as filled.
     - medium
     - No change to the design. Fill bits, zero bits and the lane of the
       next fourth block are cleared by a flush, a reset and every start,
       and quad counts are written before they are read. The note says so.
     - ``spill_flush``, ``spill_reset``, ``sys_spill_reset``
   * - 4
     - A line overlaps both blocks of the lane that holds two of one group,
       and a FIFO with one write port cannot take it twice.
     - low
     - No change. The page decoder lane has a second push input and a room
       check of two lines for this case. The note says so.
     - cover point ``LineTwiceToLane`` and assertion
       ``LineTwiceWithSpace``, in the qae_spill tests
   * - 5
     - The merged code stage compacts and appends in one cycle, and no path
       estimate was given.
     - low
     - The note gives the levels of the path. The whole unit was
       synthesized after the change (Timing, qae_spill).
     - ``make synth SYNTH_TOP=qae_spill``
   * - 6
     - Lane 0 of a later beat needs the raw lane-3 value of the beat before,
       which the narrowed code stage might drop.
     - low
     - No change. That value stays in its own register, as before, and the
       2,304 flops saved are net of it. The note says so.
     - ``spill_enc_random``, ``spill_cover_options``
   * - 7
     - With D below 5 a select at D - 5 wraps around, and with D = W the
       candidate k = W does not exist.
     - low
     - The selects give zero below column 0 and drop the candidates with k
       below zero or at W, as the note now says.
     - ``spill_enc_options`` and ``spill_cover_options``, which reach every
       Rice k from 0 to W - 2 and depth W in every field against the
       model's choice over all options
   * - 8
     - Blocks took the lanes in a turn that ran on across groups, so with
       two coded fields consecutive groups wrote one store from two lanes.
     - medium
     - The n-th coded block of a group takes lane n, and only a fourth
       block moves between lanes.
     - ``perf_spill_reload_key`` (2.782 before, 3.893 after)

Row 8 was found by measurement after the review, not by the reader.

Review of the run generator network and level buffers
-----------------------------------------------------

The bitonic network of qae_rungen became one streaming pipeline of ten
compare-exchange stages with commutators, and the level buffers became banks
of one-port RAM with rows of two words. A reader who had no part in the
notes got the requirements, the architecture document and the notes, and
worked through equal keys across runs, a read and a write meeting in one
bank, a level that catches up with its input, short and odd sequences,
bubbles between blocks, and the budget.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The unit stays far above its budget of 600,000 cells, because the
       18 merge nodes of the levels are unchanged. It maps to 1,861,922
       standard cells.
     - high
     - Open. The run generator note gives the cells of every part and
       names what must shrink (the level node, for example without the
       payload in its windows, or one node per level, and the write queues
       of the level buffers).
     - ``make synth SYNTH_TOP=qae_rungen``
   * - 2
     - Level L merges A with B while B streams in. B's newest word is even
       and waits in the gather register, and the level before might be held
       by level L, so B never arrives.
     - medium
     - The odd word needs no new page and the write queue drains within two
       cycles, so it is always taken. The argument is in the note, and the
       wait of a queued row is an assertion.
     - ``HeadWaitBounded``, in every rungen and sort test, with
       ``rungen_gaps`` for levels that catch up with their input
   * - 3
     - A sequence ends with an even word, and the other half of its row is
       junk. A sequence that follows at once, or a one-word sequence, might
       read it.
     - medium
     - No change. The reader reads only counted words and every sequence
       starts a page. Runs are powers of two from 16, so an odd-length
       sequence only ends a job.
     - ``rungen_small`` (1, 2, 17 and 33 records), ``rungen_short_last``,
       ``ReadAfterEven``
   * - 4
     - A commutator swaps on the word index and never swaps a bubble. That
       is correct only if the delayed lane always holds a word of the same
       block.
     - low
     - The argument (eight-word blocks, delays of at most four) is in the
       note, and it is an assertion.
     - ``SwapMeetsWord``, in every rungen and sort test
   * - 5
     - The network is not stable, and stability rests on rising row IDs.
     - low
     - The note says that row IDs are input positions and that later
       passes and top-K keep them.
     - ``rungen_dup_keys`` (equal keys, rising and shuffled row IDs),
       ``RowOrderInBeat`` and ``RowOrderAcrossBeats`` in the sort tests
   * - 6
     - The advance signal and the exchange selects fan out to about 16,500
       enabled flops, and their timing was not given.
     - low
     - The network was synthesized alone, and the note gives its slack.
     - ``make synth-one SYNTH_TOP=qae_rungen_bitonic``

Review of the merge node and the prefetch pool
----------------------------------------------

The merge node now compares its slices in one registered stage and combines
the slice bits in the pick, and inner one-pick nodes have windows of three.
The prefetch pool is planned to replace the fixed 1 KB rings. A reader who
had no part in either got the requirements, the architecture document and
the two notes in the sort note, and worked through a pool with every run
waiting, a run that ends inside a burst, top-K stopping mid-pass, equal keys
across runs, and abort and reset mid-merge. The pool has since been built,
and its rows name the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - The node is shared with the run generator, whose levels change with
       it. Its tests must pass on the new node, and the two notes must agree
       on the level node.
     - high
     - The level node keeps its ports and parameters and gets four lanes and
       a front of four (window of 12). The run generator note still gives
       the level's cells of before, until the level is synthesized again.
     - the nine ``tb_rungen`` tests, ``perf_rungen`` at 2.000
   * - 2
     - The nodes come to about 498,000 cells and the prefetch to 190,648, so
       the unit closes only if everything else fits in about 100,000. The
       whole unit's estimate was not given in one place.
     - high
     - The sort note now gives the whole unit, part by part. It maps to
       815,236 standard cells, over the 600,000 budget, and the part that is
       over is the 60 one-pick nodes, so the budget stays a known issue.
     - ``make synth SYNTH_TOP=qae_merge`` (timing note)
   * - 3
     - Blocks of the pool stay held while their records sit in node windows,
       up to about half the pool, which may leave too little for a run that
       supplies the output for a long stretch.
     - high
     - The pool note counts it. The windows pin at most 123 blocks, which
       leaves about 130, against the 25 to 50 that one drained run needs in
       flight.
     - ``perf_merge_ordered``, ``merge_skew``
   * - 4
     - With equal upper key slices across runs, every forecast ties, run 0
       wins every tie and the run that drains starves down to its share.
     - medium
     - Ties go first to the run with fewer blocks held, then to the lower
       run. While every upper key slice of the job is the same, the forecast
       uses the lower slice.
     - ``merge_pool`` (stacked runs behind a shared upper slice, and one key
       for all runs)
   * - 5
     - The look-ahead rule of the plan is met only because the slice bits
       are combined in the pick. The argument and the timing of the
       one-cycle paths were not written.
     - medium
     - The argument is in the sort note. The launch path is the one of
       before, and the pick path adds two gates. The architecture document
       is left to its owner.
     - ``merge_node_order``, and the worst slack of ``make synth``
   * - 6
     - A late beat of an aborted job could overwrite a block that the next
       job was just given.
     - medium
     - ``busy_o`` stays high until every read has returned, and the job
       sequencer starts the next job only after that, as it did with the
       rings.
     - ``merge_abort`` and ``merge_read_err`` (a new job in the cycle after
       ``busy_o`` falls), ``sys_merge_abort``
   * - 7
     - The pool note took the end of a run from two sources, the root's
       record count and the feeder's odd-length flag.
     - low
     - One source: the run's odd-length flag and its tail block with no
       lines left to request, for the feeder and the root alike, with a
       check-only record count behind the ``FeedTakesRest`` assertion.
     - ``FeedTakesRest`` in every merge test, ``merge_one_run``, and the
       runs of one record and odd counts in ``merge_pool``

Review of the built prefetch pool
---------------------------------

Before the pool was built its note changed: the pool is split into halves by
run parity, a run that holds fewer than two blocks goes first, a run may have
32 bursts in flight, and every RAM address is registered. A reader who had no
part in it got the requirements, the architecture document and the changed
note, and worked through an abort with bursts in flight, top-K in an extra
pass, bursts returning out of order, a burst at a 4 KB boundary, block reuse
at a short memory latency and the estimate.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - An abort with 20 bursts in flight, then a new job at once. The note
       said both that late beats are written into their blocks and that a
       flush drops the reads, and did not say what ends ``busy_o``.
     - question
     - ``busy_o`` falls when the count of lines requested and not returned
       reaches zero. A flush clears that count in the cycle in which qae_axi
       drops the reads, and an abort alone keeps taking the beats. The note
       says so. This is the rule the rings had.
     - ``merge_abort`` and ``merge_read_err`` (a new job in the cycle after
       ``busy_o`` falls), ``merge_flush``, ``sys_merge_abort``
   * - 2
     - Top-K in an extra pass stops a group with bursts in flight, and the
       next group starts from block 0, so a late beat could land in a block
       of the next group.
     - question
     - None needed. The pass sequencer starts the next group only when
       ``busy_o`` of the merge has fallen, which needs every read back.
     - ``sort_pass_topk``, ``sort_topk_runs``
   * - 3
     - Bursts of one run return out of order, so the key of the line that
       arrives last is not the run's furthest key and the forecast steps
       back.
     - question
     - The reach is set only by the burst of the run's newest block. An
       older burst that arrives later leaves it.
     - ``merge_skew``, whose read model returns due bursts in random order,
       and ``perf_merge_ordered``
   * - 4
     - The changed note no longer said that a burst stops at its 4 KB page,
       and a split burst would break the single beat counter.
     - question
     - The rule is kept and stated again. A burst is cut at the end of its
       page, and the ``ReqInPage`` assertion and the read model check it.
     - ``merge_uneven`` (run bases on random lines), every merge test
   * - 5
     - A block freed by the root is requested again and written before the
       tail read of its last record.
     - question
     - The tail address is registered in the cycle of the take and read at
       the next edge. The freed block can be handed out in the next cycle at
       the earliest, its request leaves a cycle later, and its first beat is
       written a cycle after it arrives, so the read comes first at any
       memory latency.
     - ``merge_pool_fast`` (one cycle of latency, no gaps)
   * - 6
     - The estimate of the pool left out the winner multiplexers of the tree
       and the hold multiplexers of the per-run fields, and the reader put
       it near 107,000 mapped cells, not 74,000.
     - gap
     - The reader was right. Mapped, the prefetch is 231,586 cells with its
       RAMs against 122,967 with the rings, and the tree is 63,174 of them.
       The note gives both.
     - ``make synth SYNTH_TOP=qae_merge`` (timing note)
   * - 7
     - The note gave the growth of the pool but not the unit's total after
       it, nor the cuts still to come.
     - question
     - Open. The unit maps to 1,026,188 standard cells against 815,236 with
       the rings and a budget of 600,000, and it stays on the known issues.
       The windows of the one-pick nodes are still the largest part, and the
       growth beyond the pool's own modules has not been traced.
     - ``make synth SYNTH_TOP=qae_merge`` (timing note)

Review of the hash area rework
------------------------------

qae_hash was over its cell budget, so its insert window was changed to
compare hashes and confirm on the key, and each reorder-buffer slot bank got
a fixed pair of walk lanes (Area rework, in the hash table design note). A
reader who had no part in it got the requirements, the architecture document
and the note, and worked through two inserts of one key in a cycle, a hash
match on different keys, a full window, overflow on the last insert and a
flush in mid-probe.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The note's own estimate after both changes is about 1,140,000 cells,
       over the budget of 800,000, and the remaining cuts were left for a
       later round.
     - high
     - Open. The reworked unit maps to 1,135,632 standard cells (Timing
       note, beside the budget and the earlier 1,354,949), and after the
       second round to 883,403, still over the budget and on the known
       issues with that figure.
       The further cuts the reader named (a shorter or RAM-based group FIFO
       per lane, the 16 to 1 bank data multiplexer of every lane, and write
       sets whose slots are tied to banks) are listed in the note.
     - ``make synth SYNTH_TOP=qae_hash``
   * - 2
     - Rows A B A D A where B has the hash of A. The second A meets B and
       walks late, and the third A must forward from a row whose walk has
       not started.
     - high
     - No change. Forwarding is resolved at commit in arrival order, and a
       row that forwards needs no walk of its own, so the third A waits for
       the second to commit and then takes its outcome like any other
       forward.
     - ``hash_v_same_hash``
   * - 3
     - A flush while late walks wait must drop them, and no row may compare
       against stale window keys afterwards.
     - high
     - No change. The flush clears every window valid, late flag and walk
       flag, and the compare only looks at slots whose valid is set, so the
       RAM copies are never read for a slot of an earlier job.
     - ``hash_v_same_hash_flush``, ``hash_flush_collide``, cover point
       ``FlushWhileLateWaits``
   * - 4
     - Hash matches on different keys are rare with random keys, so no test
       reaches the late walk. Two rows of one beat with one hash and
       different keys must still be told apart.
     - medium
     - Tests with many distinct keys of one 32-bit hash, built from the
       kernel of the CRC, and pairs of such keys in one beat. Their build
       falls to 0.012 rows per cycle, as the note says. The two rows of a
       pair are compared on the full key.
     - ``hash_v_same_hash``, ``hash_v_bank_storm``, ``hash_long_chains``
   * - 5
     - With lanes fixed by slot bank, a probe beat waits when both lanes of
       one slot bank are busy, for example with two hot-key walks in one
       pair.
     - medium
     - Measured. The figures of the unit testbenches and of the engine with
       the pairs are in the note, beside the target.
     - ``hash_v_full_rate``, ``hash_perf_skew``, ``perf_probe_skewed``
   * - 6
     - Overflow on the last insert when that row walks late.
     - low
     - No change. A late row commits like any other, so the boundary rule
       holds.
     - ``hash_v_same_hash`` (twelve keys of one hash at capacity 11),
       ``hash_overflow_last_collide``
   * - 7
     - Both rows of a pair have a candidate, and the two candidates lie in
       slots of the same parity. With one confirm copy per parity the
       second row could not read its candidate and walked late, so a build
       over 12 keys fell from 1.97 to 0.23 rows per cycle.
     - high
     - Each row of a pair has its own confirm copy, so only a candidate
       slot that a younger row has rewritten makes a row walk late.
     - ``hash_perf_few_keys`` (1.91 rows per cycle, checked against 1.8)

Row 7 was found by measurement after the review, not by the reader.


Review of the run generator with one node per level
---------------------------------------------------

Each merge level of qae_rungen now has one merge node that stays open across
pairs, where it had two nodes that took pairs in turn. Records carry the
parity of their pair, and a record of the next pair ranks above every record
of the current one. A reader who had no part in the note got the
requirements, the architecture document and the note, and worked through a
pair that ends on one side while the other holds the next pair, an abort
with two pairs open, a third pair, lone and one-record pairs, and the
budget.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - Pair 4 ends on B. B's window holds only its last record of pair 4,
       both sides have sent the end of pair 4, A holds records of pair 5
       and B's first word of pair 5 has not arrived. If the diagonal of
       that last record waited for B's next head, every boundary of sorted
       input would lose cycles.
     - medium
     - No change. A diagonal launched at depth k decides only its lanes 0 to
       k, because the others are never picked from. The diagonal of B's last
       record (depth 0) has one lane, which is decided, so the record is
       picked at once. Only the first pick of pair 5 waits for B's head,
       which any merge needs. Sorted input is now measured as well.
       Ascending keys run at 2.000 records per cycle. Descending keys run at
       1.986, the same as on the two-node levels, so that test is on the
       known list.
     - ``perf_rungen_sorted`` (ascending and descending keys), ``perf_rungen``
   * - 2
     - An abort or a reset while a level holds two open pairs, then a new
       sort. The note did not say what clears the node.
     - low
     - The note now says it. A clear and a reset return the node's window
       counts, ring, current parity and end counts and the level's pair
       contexts to zero. The RTL already did.
     - ``rungen_stop`` (flush, abort and reset in mid-job, each followed by
       a checked job), ``sys_run_err``
   * - 3
     - The level counts pair 4 done and starts pair 6, whose parity is that
       of pair 4, while the node still has pair 4 as its current pair.
     - medium
     - No change. The level and the node close a pair in the same cycle,
       the one that picks its last record, and a read of pair 6 reaches the
       node two cycles after the start at the earliest. A record of a third
       pair would arrive with the current parity after its side had sent
       the current end, which the new assertion ``ArrivalParity`` rejects.
     - ``ArrivalParity`` in every rungen and sort test
   * - 4
     - A lone pair or a pair of one record right after another pair, for
       example 257 records in runs of 256.
     - low
     - No change. Only a short last run has an odd number of sequences at a
       level, so a level has at most one lone pair per job, and it is the
       job's last. A next pair of one record is picked alone, as the note
       says.
     - ``rungen_small`` (17 and 33 records), ``rungen_short_last``
       (3 x 128 + 1 records), ``rungen_random``
   * - 5
     - The unit stays over its budget of 600,000 cells, and the estimate
       rests on a count scaled from one node.
     - high
     - Open. The whole unit was synthesized after the change and maps to
       1,079,249 standard cells, of which the nine nodes are 517,783
       against an estimate of about 495,000. The run generator note gives
       the cells by part and what is left.
     - ``make synth SYNTH_TOP=qae_rungen``

Review of the second hash area round
------------------------------------

The second round registered the write-set bank ports, picked stripe entries
by bank position, moved walk keys into one RAM per lane and shortened the
group FIFOs (Second area round, in the hash table design note). A reader
who had no part in it got the requirements, the architecture document and
the note, and worked through match bits under a right outer join, stripes
that wrap the bank positions, a key write beside a key read, the paths
left after the change and the group FIFO count.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Right outer probe. If a side write in the new bank register kept the
       lanes off the entry bank, every match bit set would cost a bank
       cycle and the probe rate would fall.
     - question
     - No change in the RTL. Only an entry write keeps the lanes off an
       entry bank, and the match bits go from the reorder buffer to the
       side port, which has no commit writes in a probe phase. The note
       now says so.
     - ``hash_v_right_outer``, ``hash_v_full_outer_bp``, ``hash_right``,
       ``hash_full``
   * - 2
     - A stripe that wraps the bank positions (two entries at 15 and 16,
       positions 3 and 0) leaves holes in bank order unless it is packed.
     - question
     - No change in the RTL. The lane packs the granted positions from
       result 0 as it packed stripe entries before. The note gives the
       wrapped example.
     - ``hash_v_inner_dups_bp``, ``hash_v_inner_dups_stall`` and
       ``hash_many_dups`` (keys of 2 to 40 rows, so stripes start at every
       bank position, with the result port stalled at random)
   * - 3
     - The dispatch writes the key of a new walk while the lane reads
       another slot's key for a compare. The wrapper and macro were not
       named.
     - question
     - No change in the RTL. The RAM is a qae_ram_1r1w (two
       fakeregfile_64x64 per lane, 16 in all), so a read and a write meet
       at different words. They never meet at one word, because a slot is
       reused only after its walk has ended. The note names both.
     - every probe test, ``hash_v_full_rate`` dispatches four walks per
       cycle
   * - 4
     - The pick of the write sets now ends in the new registers, and the
       grant still depends on the lanes' requests. The slack of both was
       not given.
     - question
     - Measured. With the picks in registers the unit meets the clock
       with 125.0 ps after the repair (-794.8 ps as mapped). The worst path
       runs from one lane's group FIFO count through an entry bank's lane
       arbiter into another lane's request register, and the picks are not
       among the worst paths (Timing note, unit results).
     - ``make synth SYNTH_TOP=qae_hash``
   * - 5
     - Eight entries less three responses in flight is five, not four.
     - question
     - The note now counts the request being made as well (three in
       flight, one asked for, so eight leave four and six leave two). The
       rate tests chose six.
     - ``hash_v_full_rate``, ``hash_perf_uniform``, ``hash_perf_skew``,
       ``perf_hash_chain_ready``, ``perf_probe_uniform``

Review of the value store hold register
---------------------------------------

Each value store of the page decoder now frees a quad's entry at its read,
and a quad that does not fit the head ring waits in a one-quad hold register
(Value stores and nulls in the page decoder design note). A reader who had
no part in it got the requirements and the note, and worked through page-end
quads of one to three values, beats of zero to four values, long stalls with
a held quad, a full and an empty store, reuse of a freed entry, flush and
start, the last values of a table, and two and nine columns. The reader also
ran a small model of the ring of its own, which lost no beat over 200,000
cycles with 30% nulls and 30% stalls.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The note kept the quad's value count with its store entry. A page's
       last quad of three values is read from entry 5 and held behind a
       stall, the parser reserves entry 5 for the next block, and the held
       quad would then be counted as four, so every later quad lands one
       entry off.
     - medium
     - No change to the design. The store copies the count into a register
       beside the RAM output at the read, and the hold register takes it
       with the data. The note now says that nothing of a quad is looked up
       in its entry after the read. With the 32-quad store and the lead of
       20 quads that came after this review, the entry of a held quad can
       no longer be reserved while the quad is held, and an assertion
       checks that.
     - ``held_entry_free_a``, ``quad_order_a`` and ``quad_turn_a`` in every
       qae_pagedec and engine test. With 16 quads, before the lead,
       ``pagedec_store_random`` and ``pagedec_store_fill`` reached the
       reuse and passed their row-by-row value check.
   * - 2
     - The store's area estimate still counted a 4:1 quad turn of 512 bits,
       which moved into the lanes.
     - low
     - The row is gone. The estimate is 13,500 cells against 15,903 mapped,
       and the difference has not been traced.
     - ``make synth SYNTH_TOP=qae_pagedec``
   * - 3
     - The unit figures of the note gave the stores of before.
     - low
     - Updated from the synthesis of this change.
     - ``make synth SYNTH_TOP=qae_pagedec``
   * - 4
     - The note said that the null expander's next beat always has its four
       bits. A page of one row gives an entry of one bit, so a beat of four
       rows waits a cycle.
     - low
     - The note now says that a page of one to three rows can cost a beat,
       which the rate bound of four cycles a page allows.
     - ``perf_pagedec_pages`` (pages of 1 to 4,096 rows, with nulls)


Review of the value store lead
------------------------------

The value stores of the page decoder grew from 16 to 32 quads, and a column
may hold at most 20 quads reserved (Value stores and nulls in the page
decoder design note). The spill reload decoder keeps stores of 16 quads and
takes the low four bits of a lane's quad number. A reader who had no part in
it got the requirements, the page decoder note and the reload part of the
spill note, and worked through two columns of 8-, 32- and 64-bit values at
a table start and in steady state, nine columns on two lanes, blocks of one
to three quads, the space test at 16, 17 and 20 quads, blocks that start at
quads 14, 15, 30 and 31, flush and start with reservations outstanding, and
the progress of the parser and the row assembler. No fault of values or
progress was found.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The note gave 20 quads as four queued blocks and one in decode, but
       the block in decode keeps its queue entry until its last group
       issues. At a table start with two columns of 32-bit values, the key
       column holds 16 quads when its fifth block is tested, so the block
       passes and goes to the other lane, where the payload column's first
       blocks wait behind it for up to about a dozen cycles.
     - low
     - The note and the package now give the reason for 20 as four queued
       blocks plus about one block's quads between issue and the store
       write. The spill at a start, or when the parser comes back to a
       column whose lane has emptied, costs about a dozen cycles once and
       was accepted. Values stay correct, because a reserved quad may land
       from either lane.
     - ``perf_pagedec_2col``, the ``perf_part_write`` tests of the engine
   * - 2
     - The throughput section still said that the parser runs at most a
       value store ahead of the rows.
     - low
     - It now gives the lead of 20 quads, and the cost of a nullable page
       was measured again (about 50 cycles).
     - ``perf_pagedec_pages``
   * - 3
     - The note gave two figures for the engine's write port, one from
       before the change.
     - low
     - The older one is marked as such, next to the new one.
     - ``perf_part_write``
