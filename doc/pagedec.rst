qae_pagedec design note
=======================

qae_pagedec reads the page streams of up to nine columns of one table and
hands out decoded rows, four per beat. The page and block formats are those of
the interface specification (Tables, Column pages and Block coding). We fetch
every stream line once into a shared stream buffer, split the streams into
blocks in one parser, decode the blocks in two lanes of four values per cycle
and zip the columns back into rows together with their null bits.

Structure
---------

.. code-block:: text

   RdPagedec <-- qae_pagedec_fetch --> stream buffer (256 x 512)
                       ^                     |
                       |   qae_pagedec_refetch ---------------------+ late bitmap words
                       |            ^                               v
  qae_pagedec_check <-- qae_pagedec_parse --- null entries --> qae_pagedec_nullbuf
                                       |           |                          (9 x 64 x 72)
                       blocks, lines   |           |  reservations                 |
                                       v           v                               v
                     qae_pagedec_lane x 2    qae_pagedec_store x 9      qae_pagedec_nulls x 9
                     (+ qae_pagedec_recon)    (32 x 512 each)                       |
                                       |           ^                               |
                                       +-- quads --+                               |
                                                   |                               |
                                                   +----> qae_pagedec_rows <-------+
                                                                 |
                                                             row beats

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``qae_pagedec_fetch``
     - Line requests of one to four beats under per-column credit, and the
       writes of returning lines into the column's buffer region.
   * - ``qae_pagedec_parse``
     - Page headers, bitmap words and block headers of the active column,
       block dispatch to the lanes and value store reservations.
   * - ``qae_pagedec_check``
     - Every format check that does not need the decoded values, one to two
       cycles behind the parser, and the per-column done flags.
   * - ``qae_pagedec_lane``
     - Descriptor queue, payload line FIFO, the bit window, the issue stage
       and the second locate stage.
   * - ``qae_pagedec_rice_step``
     - One Rice code word step of the issue stage, instantiated four times
       per lane.
   * - ``qae_pagedec_recon``
     - Field extraction, zigzag inverse and DPCM reconstruction of a lane.
   * - ``qae_pagedec_store``
     - Value store of one column and its eight-value head ring.
   * - ``qae_pagedec_nullbuf``
     - Null entry rings of all columns in one RAM.
   * - ``qae_pagedec_refetch``
     - Second read of the bitmap words that a null ring does not take.
   * - ``qae_pagedec_nulls``
     - Null bit expander of one column.
   * - ``qae_pagedec_rows``
     - Row assembler and the row output register.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Description
   * - ``start_i``, ``cfg_i``
     - in
     - Start pulse and the table (``scan_cfg_t``). ``cfg_i`` must stay stable
       until ``done_o`` or a flush.
   * - ``rd_req_*``, ``rd_data_*``
     - out/in
     - Read client. ``rd_data_ready_o`` is always high.
   * - ``row_valid_o``, ``row_ready_i``, ``row_o``
     - out/in
     - Row beats (``row_beat_t``).
   * - ``rows_o``
     - out
     - Rows in the beat taken this cycle, 0 to 4.
   * - ``done_o``
     - out
     - One-cycle pulse when the eos beat is taken.
   * - ``err_o``, ``err_detail_o``
     - out
     - Page format error, sticky until ``start_i`` or ``flush_i``. The
       detail holds the column slot in [3:0] and the page number within the
       column in [47:16]. Bit 8 is left for qae_cmd to mark the probe table.

Fetch and the stream buffer
---------------------------

Each slot reads exactly the 64-byte lines that cover ``[addr, addr +
bytes)``, each once, in order. The only other reads are those of the bitmap
refetch described under Value stores and nulls. The 256-line stream buffer is cut into equal
regions, one per slot: 256 lines for one column, 128 for two, 64 for up to
four, 32 for up to eight and 16 for nine. A request of up to four lines is
issued only when the slot's region has room for all of them, counting lines
in flight, so returning data never waits. The read tag is ``{epoch, slot}``, and slot 15 marks a bitmap refetch.
The epoch steps at every start, and lines with another epoch, or more lines
than were asked for, are dropped. With 256 lines in flight one column keeps
its rate at the 200-cycle memory latency of the targets.

Parser
------

The parser works on one column at a time. It keeps a three-line window of the
active stream and a saved context for every column: state, word and line
position, page number, rows left, the next expected ``first_row``, values
left in the page, bitmap rows left and the page end. One item is handled per
cycle, namely two header words, one bitmap word or one block header. A block
header reserves the block's quads in the column's value store, hands a
descriptor to a lane and forwards the payload lines to it, one line per
cycle. When the payload ends inside a line, the next header is taken from the
same line in the same cycle, so header parsing costs no cycle of its own in
steady state.

A column is left for the next eligible one (round robin) when it waits for
memory, for value store space or for null ring space, but never in the middle
of a payload. A switch costs about two cycles to refill the window.

Even slots prefer lane 0 and odd slots lane 1. A block goes to the other lane
only when the preferred lane cannot take it. With two columns each lane then
serves one column, and both lanes rarely write one value store in the same
cycle. With one column, blocks spill over to the second lane when the first
one is backed up. The line that ends one block and starts the next is pushed
twice when both blocks go to one lane.

Decode lanes
------------

A lane decodes its blocks one after another from a single bit window. The
payloads of consecutive blocks are laid end to end in the window, so a block
switch is an ordinary shift and the lane issues one group of up to four
values per cycle across block and page boundaries. The lane has four parts:
a descriptor queue, a short line FIFO, the window with its append logic, and
the issue stage with the Rice taps.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Contents
   * - descriptor queue
     - Four block descriptors, read at two places: the block being appended
       and the block being issued. An entry is freed after its last group
       issues.
   * - line FIFO
     - Sixteen payload lines in a RAM behind the wrapper and two staged
       lines in flops in front of it. The append reads only the first
       staged line.
   * - window
     - 19 words (1,216 bits) with a word count and a bit offset ``off``.
       The head line is appended behind the kept words when at most 11
       words are kept after this cycle's shift.
   * - issue stage
     - The issued block's state (values left, bits left ``rest``, pending
       quotient bits ``pend``, the fixed shift of the next group) and four
       Rice taps of 17, 33, 49 and 65 bits.

**Append.** A block's lines come in order from the FIFO. The first line is
shifted down by ``start`` words and the last one is cut at the block's end
(``payload_words`` times 64 bits), so the next block's first line lands
exactly behind it. That relies on the parser, which pushes a line that ends
one block and starts the next for each of the two blocks. When both go to
one lane in one cycle (``line_push2_i``), the line is kept once and marked
to be taken twice. A block without payload lines is passed in one cycle.

The RAM has one cycle of read latency, so a line is read only when the two
stages can hold it next to the line still arriving, counting the line taken
in this cycle. That keeps one line per cycle moving. A push goes straight
to the first free stage when the RAM is empty and no read is on its way,
so a line can be used in the cycle after its push, as with the flop FIFO
of before.

Groups of fewer than 512 bits leave the FIFO waiting while the window is
full, and groups of four 128-bit values take one line per cycle, which is
what the parser can push.

Payload words enter the window whole and the window only ever moves by
whole words, so its fill is a word count. The bits in use start ``off``
bits (0 to 63) into the first word. A shift by ``a`` bits drops
``(off + a) / 64`` words and leaves ``(off + a) mod 64`` as the new
``off``, and every read of the window (the tap spans and the group view)
adds ``off`` to its position. For example, with ``off`` = 40 a group of
four 30-bit values drops two words and leaves ``off`` = 32. At a block's
end ``off`` returns to zero, because payloads end on word boundaries.
Reset, ``clear_i`` and the emptied window of a too long block (below) also
set ``off`` and the word count to zero. The window has 19 words because a
line goes in whenever at most 11 words are kept (see the 648 bits below).

**Issue.** Bit 0 of the window is the start of the current group less
``pend``. The window shifts once per cycle by an amount that comes from
registers only:

* A bit-packed group shifts by 4b and needs 4b bits (``count`` times b in
  the last group). Width zero needs none.
* A constant group shifts by nothing and needs W bits.
* A Rice group shifts by its fixed part plus the previous group's ``pend``,
  which gives the same stream position one cycle later, and needs 648 bits
  in the window.
* The last group of a block shifts by ``rest``, the bits from bit 0 to the
  end of the block. That skips the payload's zero fill, and the window then
  starts at the next block's first payload bit with ``pend`` zero.

A group also issues when the whole rest of its block is in the window, so a
short block never waits for lines it does not have. A last group whose
``rest`` is above 648 bits can only belong to a block whose payload is too
long, because a legal block has at most 575 bits left at its last group. It issues as soon as the window holds what the group needs, so that
the payload check below reports it instead of the lane waiting for lines
that do not fit. The shift is then clamped to 1,023 bits, and a shift past
the fill or, with ``off``, past 1,023 bits empties the window. The block's
remaining lines are taken from the FIFO and dropped. Legal groups shift by
at most 711 bits with ``off``, so the word drop needs only four steps.

Bits past a block's end are the next block's payload, not zeros, so a
malformed Rice block can find a terminating one bit there. That is caught
because the payload check compares the end of every group, summed over the
block, with ``payload_words`` times 64, whatever the bits behind it are.

For a Rice group, code word j of a non-first group starts at j(k + 1) plus
the quotients of the words before it, and each quotient is at most 16. The
lane therefore keeps four taps, taken at j(k + 1) and 17 + 16j bits wide (at
W + (j - 1)(k + 1) for the first group, whose slot 0 is the raw value). A
step searches its tap for the lowest one bit at every offset that the
incoming sum allows and moves the result by that offset. Sums are one-hot
(17, 33, 49 and 65 bits), so the four steps are AND-OR planes without
carries. The taps of the next group are cut from the registered window in
the same cycle:

* after a group that is not the block's last, at ``pend`` plus the fixed
  part plus j(k + 1), 64 bits wider than the tap, and the final one-hot sum
  selects the tap out of that span in two steps, first by its multiple of
  eight (nine ways) and then by the rest (eight ways), each step selected by
  an OR of the one-hot sum bits;
* after a block's last group, at ``rest`` plus the first-group offsets of
  the next block, when the next descriptor is there and its first 257 bits
  (or all of its payload) are in the window;
* otherwise from the current group start, in a cycle in which the group
  does not issue (``taps_ok`` clear). This costs one cycle only when a Rice
  block follows one whose last group issued before the new block's first
  bits had arrived.

The window and its fill never wait for the quotient sum, because the shift
uses the ``pend`` of the cycle before. The binary sums and the field
positions are formed one stage later, together with the Rice payload check.
The loop of one cycle is therefore the taps, the four one-hot steps and the
select of the next taps, as before, and every other input of the next state
comes from registers.

For example, with k = 3 a non-first group has taps at 0, 4, 8 and 12. If the
quotients are 2, 0, 5 and 1, the one-hot sums are at 2, 2, 7 and 8, the
fields start at 3, 7, 16 and 21, and the window drops 16 bits and keeps 8
pending.

The 648 bits are the worst case of 64 pending bits, 256 fixed bits and 64
quotient bits of a group and 257 bits for the next group's taps, 641 bits
rounded up. A line goes in whenever at most 11 words are kept, and a
window that keeps 12 words holds at least 705 bits whatever ``off`` is, so
a Rice block issues a group every cycle while lines arrive. After a block's
last group the span read for the next taps ends at most 64 + 383 + 257 =
704 bits into the window.

Stalls and errors. A stall of the quad output (``wr_ready_i`` low) holds
every register of the lane, and the line FIFO and descriptor queue still
take pushes while they have room. A format error found in a block leaves
the lane running on whatever follows, because the unit stops at its first
error and is flushed. ``clear_i`` and reset empty the queue, the FIFO and the
window, clear the issue state (with ``taps_ok``, ``pend`` and ``rest``) and
the valid bits of the second stage and of ``qae_pagedec_recon``, so no group
in flight is written after a clear. The window bits above the fill count
must be zero, since lines are ORed in, and the window is cleared with the
rest.

``qae_pagedec_recon`` then extracts the four fields with their quotients,
inverts the zigzag mapping of signed bit-packed values and of Rice
differences, forms the prefix sums of the four differences in two stages and
adds the running value of the context in a third. The quad is written
turned by the descriptor's ``rot``, the column's value count before the
block modulo 4, which the parser keeps per column (zero in the spill reload
decoder). Every group takes the same number of cycles, so quads of one lane
leave in issue order. A lane stalls only when the other lane writes the
same value store in the same cycle.

Area of a lane
~~~~~~~~~~~~~~

The lane of the last release mapped to 194,572 standard cells with line
FIFOs of four lines. Most of it was shifting at bit granularity: the window
moved by any number of bits every cycle, each line was placed at any bit
position, and each Rice tap was picked out of its span by a 65-way select.
The lane now keeps its behaviour in every cycle and does less of that work:

* The window moves by whole words, and the bit offset ``off`` is added to
  the positions of its readers (Decode lanes above).
* The head line is placed behind the kept words at one of 12 word positions
  (four steps) instead of one of 649 bit positions (eleven steps), and the
  end of a block's last line is cut by a word mask. The first line of a
  block is still shifted down by ``start`` words before that (512 x 3, the
  same as before, so it is not in the table).
* A tap is picked out of its span in two steps of nine and eight ways.
* Field 0 of a group starts at most 17 bits into the group and field 1 at
  most 161 bits, so their cuts take five and eight steps instead of nine.
* The field masks are ones shifted by the length, without a subtract.
* The turn of a quad to its head ring position moved from the nine value
  stores into the two lanes.
* The line FIFO is a RAM of 16 lines behind the wrapper (twelve
  ``fakeregfile_32x46`` macros, the same as for nine lines) with two staged
  lines in front. Its eight lines in flops were 4,096 flops with their
  write selects and an 8:1 read of 512 bits.

We count a two-input multiplexer, or an AND term of a select, as one unit:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Part
     - Before
     - Now
   * - window shift
     - 1,160 x 10 = 11,600
     - 1,216 x 4 = 4,864
   * - line placement
     - eleven steps from 513 to 1,160 bits, about 7,900
     - 576 + 704 + 960 + 1,216 = 3,456
   * - tap select
     - 164 x 65 = 10,660
     - (24 + 40 + 56 + 72) x 9 + 164 x 8 = 3,040
   * - field cut
     - 4 x 1,654 = 6,616
     - 666 + 1,271 + 2 x 1,654 = 5,245
   * - quad turn
     - none
     - 512 x 3 = 1,536
   * - line and field masks
     - a 512-bit and four 128-bit decrements
     - eight word enables, four shifted masks
   * - shifts and selects
     - about 36,800
     - about 18,100
   * - line FIFO
     - 4,096 flops and their write selects, 512 x 7 read
     - 1,024 flops, 512 x 5 stage selects

The flow maps one such unit to about 2.3 cells, so the shifts and selects
should lose about 43,000 cells per lane. The eight flop lines of the line
FIFO mapped to about 48,000 cells per lane (the lane grew by 24,126 cells
from four lines to eight), and the RAM with its staged lines leaves a few
thousand of them. Each value store should lose about 3,500 cells with its
turn.

``make synth SYNTH_TOP=qae_pagedec`` gives, by part (Timing document):

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Part
     - Eight flop lines
     - Now
   * - lane without spans, group view, Rice steps and reconstruction
     - 139,087
     - 54,397
   * - reconstruction with the field cut
     - 44,935
     - 36,711
   * - tap spans, group view, Rice steps
     - 34,672
     - 34,697
   * - lane
     - 218,694
     - 125,805
   * - value store
     - 15,312
     - 13,146
   * - qae_pagedec
     - 750,951
     - 545,468

The value stores now have a hold register and 32 quads (Value stores and
nulls), and the same target then gives 16,400 cells per store and 574,817
for the unit. The unit is more than twice its budget of 250,000 cells. The
two lanes were 251,663 cells in the run before, and their logic changed only
by a bit of quad number. The rest of the unit holds nine value stores of
16,400 (a head ring of 1,024 flops, four 8:1 row reads of 128 bits each and
a hold register of 512 flops), nine null expanders of 3,910, the parser
(45,466), the fetch with the bitmap refetch and its line FIFO (46,194), the
row assembler (23,382) and the checker, null rings and glue. The next cuts need other structures, not narrower ones. A row
assembler that gathers two or three columns per cycle from value RAMs banked
by value position would replace the nine heads and their 36 row reads, and a
lane that cuts its tap spans from the group view would drop most of the four
span shifters.

Value stores and nulls
----------------------

Each column has a 32-quad value store. Because quads are reserved at
dispatch, a lane never waits for space, and blocks of one column may be
decoded out of order by the two lanes. Quads are read back in order into a
head ring of eight values.

A column may hold at most 20 quads reserved, about what one lane holds
between dispatch and its store writes. That is four blocks in its
descriptor queue, where the block in decode keeps its entry until its last
group issues, and about one block's quads in the stages between issue and
the store write. The parser stays on a
column until the column has to wait, and the store's lead is usually what
makes it wait, so the lead sets how long the parser stays. With more than one
lane's worth, the parser hands the column's next block to the other lane
too, both lanes then write the same store and take turns at its one write
port, and the other column starves. With a lead of 24 or 28 quads the
scatter of a partitioning build (key and payload columns) fell to 0.71 to
0.77 of the write port. At the start of a table, or when the parser comes
back to a column whose lane has emptied, the fifth block still passes the
test while the lane's stages are empty and goes to the other lane. That
costs the other column up to about a dozen cycles once, and we accepted it.
The RAM maps to register file macros of 32 rows, so
the 32 quads cost only their flags over the 16 of before. The spill reload
decoder keeps stores of 16 quads in flops under a size of its own.

The head ring is written in place. A quad read from the RAM arrives already
turned by its lane, so slot i of the quad lands in entry i or i + 4, at the
next free entries, and values never move after that. For example, after a
page of 10 values the next block starts with ``rot`` = 2, and its first
value goes to slot 2 of its first quad. Row r of a beat reads the ring at
the read pointer plus the number of non-null rows before it, so each row
has one 8:1 select and the assembler only gates the value with the row's
null bit. The read pointer then steps by the values the beat took.

The RAM has one cycle of read latency, and its output is good only in the
cycle after the read. A read frees the quad's store entry at once, and the
quad's value count goes along in a register beside the RAM output, so
nothing of a quad is looked up in its entry after the read. When the quad
arrives, it is written into the ring if it fits beside the values that
this cycle's beat leaves. Otherwise it is caught in a one-quad hold register
and written from there in a later cycle, ahead of any newer quad. No read is
issued while a quad stays held, because the held quad fits in the next cycle
only if that beat takes values, and a quad arriving beside it would have
nowhere to go. So a quad is read when its entry is written, no quad stays
held after this cycle's beat, and the ring holds fewer than eight values after
this cycle's write. The parser sees the freed entry in the next cycle. A beat that takes four values leaves at most four, so a full
quad always fits and such a beat always empties the hold register. A quad
that does not fit leaves at least five values for the next beat, so the cycle
without a read costs no beat. Every beat of four non-null rows therefore
finds its values at any ring position. For example, after a page of 4,095
values the ring holds seven values at the start of each cycle: the beat takes
four, and the quad that arrives fills it to seven again. Only a partial quad
(the last of a page) can cost a beat.

No quad is read ahead of a ring that will be full in the next cycle, because
its next two beats have their values anyway. On a quad boundary with four
values taken every cycle, each quad that arrives fits, the hold register
stays empty and the column reads one quad a cycle.

We kept eight entries and added the hold register rather than grow the ring.
A read that must fit beside the quad in flight before the beat is known
needs 3 + 4 + 4 = 11 entries once three values are left over from a partial
quad, and with eight the column then falls to one beat every two cycles.
Twelve entries would cover that for about 5,600 cells more per store (512
flops with their hold select, and a 12:1 row read in place of 8:1), or
50,000 for the unit. The hold register is 512 flops with their load select
and a 2:1 select of 512 bits in front of the ring write, and it maps to
about 2,500 cells per store, or 22,700 for the unit. Because every read
frees its entry, the parser sees the whole lead off a quad boundary too.
That matters with two columns, whose rate is set by the parser switching
between them, as in the key and payload columns of a partitioning build.

We measured both changes alone on the partition write tests of the engine
(pages of 4,095 and 2,047 rows and of random row counts). The hold register
with the lead of 16 quads of before gave 0.904 to 0.928 of the write port,
and the lead of 20 quads without it 0.942 to 0.955. Both together give 0.941
to 0.957, and the random-page probe rate of one column keeps more of its
margin with the hold register (3.662 to 3.690 probes per cycle, against
3.623 to 3.648 without it).

Two slots of one whole quad each would drop the turn, but they can end up
holding one value each while the next beat needs three, and then the column
never moves (``pagedec_cols_2`` hangs that way). That is why the ring is
counted in values.

The expander of each column keeps 68 null bits. It takes the next ring entry
(up to 64 bits) when at most four bits are left after the cycle's beat, so a
waiting entry always fits and the insert shift has only the offsets 0 to 4.
The next beat then has its four bits unless the entry holds fewer than four
rows, as the bitmap word or run of a page of one to three rows does, and such
a page can cost a beat.

A page's bitmap comes before all of its values. Each column has a null ring
of 64 entries in a shared RAM, and an entry is a bitmap word with its row
count or a run of non-null rows for a page without a bitmap. The parser
pushes the first 64 bitmap words of a page into the ring, waiting for room
where needed. That is safe because the ring then still holds older pages'
words, whose rows need only values that were parsed already. From word 64 on
it would wait for rows that need the values behind the bitmap, so the parser
instead steps over the rest of the bitmap (still one word per cycle, for the
format checks) and hands its position to ``qae_pagedec_refetch``. The refetch
reads those words again one line at a time, as far as the ring has room, and
writes them into the ring in cycles the parser does not use. Until the last
one is written, the parser pushes nothing for that column, so the ring stays
in row order. The expander turns entries into a null bit queue from which the
assembler takes up to four bits per cycle.

The cut is at a fixed word, so the bytes read never depend on timing. A page
with a bitmap of more than 64 words (more than 4,096 rows) reads the lines
that hold its bitmap words 64 and up a second time. For a 65,535-row page
that is 120 lines, about one bit per row. We chose 64 entries so that pages of
up to 4,096 rows, which covers the page sizes of our unit and top-level
tests, keep the read-once rule, while the rings take 40.5 Kbit instead of the
648 Kbit that whole bitmaps of 65,535-row pages would need. Half the size
would double the second reads of large pages and make 4,096-row pages pay
them too.

Area of a value store
~~~~~~~~~~~~~~~~~~~~~

Counted as for a lane, with two cells for each two-input multiplexer, which
is about what the flow gives:

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - Part
     - Widths
     - Estimate
     - Mapped
   * - ring entries
     - 1,024 flops and their hold select
     - 3,100
     -
   * - row reads
     - 4 rows x 128 bits, 8:1
     - 7,200
     -
   * - hold register
     - 512 flops and their load select, 512 bits 2:1
     - 2,600
     -
   * - pointers, quad flags, control
     -
     - 600
     -
   * - store
     -
     - 13,500
     - 15,903

The head buffer of before shifted all eight entries by the values taken (an
8:1 select per bit) and inserted the quad at any of eight positions, and the
assembler read it again at up to four offsets per row. It mapped to 17,724
cells per store and about 1,900 per column in the assembler. The 68-bit null
expander maps to 3,910 cells against 5,606 for the 128-bit one.

Row assembler
-------------

A beat is built when every column has the null bits of the beat's rows and
the values of its non-null rows at its head. Row r of a beat gets the next
value of its column when its null bit is clear, and value 0 with
``is_null`` set otherwise. Values are the raw bits zero-extended, with
signed values back in two's complement in their low W bits. Slots at and
above ``num_cols`` carry value 0 and ``is_null`` 0. The beat with the last
row carries eos. It waits until every column has passed its stream end
checks, so ``done_o`` never follows a malformed table. A table of zero rows
gives one eos beat with no valid lane.

Format errors
-------------

Every check of the interface specification is made. The first error stops the
parser and the lanes, no new beat is formed, and ``err_o`` stays set until the
unit is flushed or started again. A beat that was already shown stays valid
until it is taken.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Check
     - Where
     - Page number reported
   * - magic, type, width of a ``bytes`` column, rows zero, bitmap on a
       column that is not nullable, values against rows, ``page_bytes`` not
       a whole number of words or below 16, ``first_row``, page rows above
       the rows left, page end beyond the stream
     - checker, one cycle after the header
     - the page
   * - values against the clear bits of the bitmap
     - checker, two cycles after the last bitmap word
     - the page
   * - mode 3, count against its place, b > W, constant or Rice with W > 64,
       k >= W, ``payload_words`` of a bit-packed or constant block, block or
       bitmap word past the page end
     - checker, one cycle after the header
     - the page
   * - page content against ``page_bytes``
     - checker, one cycle after the page end
     - the page
   * - quotient above 16, Rice payload words against the bits used
     - lane, second locate stage, one cycle after the group issues
     - the page
   * - stream longer than its pages, or more rows than the pages hold
     - checker, after the last page
     - number of pages read
   * - stream ending inside a page, or a page with more rows than are left
     - checker, one cycle after that page's header
     - the page

Flush, start and reset
----------------------

``flush_i`` and ``start_i`` clear all control state like a synchronous reset.
During a flush the unit drives no valid, issues no request and takes and
drops every read beat. A bitmap refetch in progress is dropped with the rest. A start is taken in the cycle after the flush falls.
Lines of the flushed job that arrive later carry the old epoch and are
dropped. RAM contents are never cleared, and nothing reads a RAM word before
writing it in the same job.

Sizes
-----

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Storage
     - Size
     - Organization
   * - stream buffer
     - 128 Kbit
     - 256 x 512, one read and one write port
   * - value stores
     - 144 Kbit
     - 9 x (32 x 512), one read and one write port
   * - null rings
     - 40.5 Kbit
     - 576 x 72, one read and one write port
   * - lane line FIFOs
     - 16 Kbit
     - 2 x (16 x 512), one read and one write port, and 2 x 2 staged
       lines in flops
   * - lane windows and Rice taps
     - about 2.7 Kbit flops
     - 2 lanes x (1,216 + 164)
   * - refetch lines
     - 1 Kbit flops
     - 2 lines
   * - head rings, null bits, stages
     - about 25 Kbit flops
     -

Throughput
----------

The lanes are sized for a row rate of min(4, 8 / columns). The unit
testbench measures it with the memory at 200 cycles of latency, 64 bytes per
cycle and no other backpressure, on 40,000 rows in pages of 1,024 rows.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - Test
     - Table
     - Rows per cycle
     - Target
   * - ``perf_pagedec_1col``
     - one ``u64`` column, bit-packed, 64-bit values
     - 3.915
     - 3.6
   * - ``perf_pagedec_2col``
     - two ``u64`` columns, bit-packed, 32-bit values
     - 3.906
     - 3.6
   * - ``perf_pagedec_rice1``
     - one ``u64`` column, every block DPCM plus Rice, a random walk
     - 3.914
     - 3.6

``perf_pagedec_pages`` checks the rate across page ends that leave the value
count off a multiple of four. It decodes one ``u64`` column of 32,760
uniform random values, bit-packed at 64 bits, in four tables: pages of 4,095
rows and pages of 1 to 4,096 rows, each without nulls and with 30% nulls.
A table may take rows / 4 cycles, plus 250 for the start, 4 for each page
and one for each bitmap word. The bitmap words are counted because the
parser takes one per cycle before the page's first block and runs at most a
column's lead of 20 quads ahead of the rows. A page of 4,095 rows with nulls
takes about 50 cycles more than one without (8,806 against 8,410 cycles for
eight pages).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Pages
     - Rows per cycle
     - Bound
   * - 4,095 rows
     - 3.895
     - 3.867
   * - 4,095 rows, nulls
     - 3.720
     - 3.646
   * - 1 to 4,096 rows
     - 3.891
     - 3.850
   * - 1 to 4,096 rows, nulls
     - 3.767
     - 3.628

The figures come from ``make perf`` (or ``make test``). With two columns the
parser switches column every few blocks, and the window refill after
each switch is what keeps the rate below 4. The word-granular window gives
the same figures as the bit-level one, and the line FIFOs in RAM raise the
two-column figure from 3.755 to 3.760. The store lead of 20 quads raises it
to 3.906, because the parser then stays longer on each column. In the
engine, the grace scatter of
``perf_part_write`` reached 0.935 of the write port with them (0.937 with
eight lines in flops), and 0.967 with the store lead of 20 quads and the
hold register.

Timing
------

The unit meets 2,780 ps at the ASAP7 slow corner after synthesis alone at
the full size (``make synth SYNTH_TOP=qae_pagedec``), with 22.4 ps of slack
before placement. The worst path runs from ``free_slot_o[0]`` of the parser
to the write pointer of the null bitmap buffer, and most of its delay is the
chain of buffers that ABC builds on the fanout of that flop. The worst path
that starts in a lane has 453.8 ps, and the lane alone has 454.4 ps on its
Rice issue loop. The figures are in the Unit results section of the Timing
document.

The Rice issue loop runs from the taps through the four one-hot steps (a
lowest-one search of 17 bits, then three AND-OR planes of up to 17 terms) to
the two-step select of the next taps. The data of that select (the window
shifted by the pending bits, the fixed group length and the tap offset, one
shifter per tap) comes from registers and is ready before the sum. The
window and fill updates depend only on registers and on the issue decision.

Verification
------------

The unit testbench (``dv/unit/pagedec``) has its own page encoder in SV
classes, written from the specification. It encodes every type and width with
the exact option choice and with forced bit-packed (minimal and full width),
constant and Rice blocks, and it injects each format error at a random page of
a random column. A read responder returns lines in request order after a
random latency with random gaps, and the row consumer applies random
backpressure. The scoreboard checks every row (values, nulls, row IDs), lane
packing, eos, ``rows_o`` and ``done_o``, and for an error the exact detail
value. Tests are listed in ``dv/unit/pagedec/tests.txt``: every type and mode,
1, 2, 5 and 9 columns, nulls, small and large pages, pages of up to 9,000
rows with bitmaps and a flush while their words are read again, zero rows,
flush and reset in mid-table followed by a new start, Rice blocks with a
fixed k up to 63 and quotients of up to 16 (``pagedec_rice_long``), the three
rates, the rate across page ends (``perf_pagedec_pages``) and one test per
format error, with a Rice payload one word short and
one padded to 32 words among them. The read responder checks that every line of a
stream is read once and that the second reads are exactly the lines holding
bitmap words 64 and up of each page.

Verilator lint with ``-Wall`` and slang are clean, and a Yosys elaboration
finds no latch, logic loop or undriven net.
