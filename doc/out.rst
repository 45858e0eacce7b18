qae_out design note
===================

qae_out writes join results or sorted records into the output region of a
job as the records of the interface specification (Results). It takes up to
four join results or two sort records per cycle, packs them into 64-byte lines, collects the lines into bursts of up to four
beats and hands the bursts to qae_axi through write client ``WrOut``. It keeps
the region limit, counts the records that have been handed over and reports
the end of each result stream once its data has left.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``qae_out``
     - Intake and region limit, line assembly, burst bookkeeping, write data
       and the record count.
   * - ``qae_out_lineq``
     - Line queue of 16 lines in a one-read, one-write RAM with a two-line
       read-ahead FIFO.
   * - ``qae_out_pkg``
     - Sizes and the line type.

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
     - Start of a job. Loads the format, base and limit, zeroes the write
       position and clears ``err_o`` and ``rows_o``. ``cfg_i`` is only read
       in that cycle.
   * - ``res_valid_i``, ``res_ready_o``, ``res_i``
     - in/out
     - Result beats (``res_beat_t``) of a join job. ``res_ready_o`` depends
       on registers and on ``start_i`` and ``flush_i`` only, and it stays low
       in a sort job.
   * - ``sort_valid_i``, ``sort_ready_o``, ``sort_i``
     - in/out
     - Sort beats (``sort_beat_t``) of a sort job, from qae_merge. They share
       the intake with the result beats, and ``sort_ready_o`` stays low in a
       join job.
   * - ``wr_req_*``, ``wr_data_*``
     - out/in
     - Write client. A request is offered once all its lines are buffered.
       A line is offered once the request of its burst has been queued.
   * - ``done_o``
     - out
     - One-cycle pulse per eos beat, once every record before it has been
       handed to qae_axi and counted in ``rows_o``.
   * - ``err_o``
     - out
     - A result did not fit in the region. Sticky until ``start_i``.
   * - ``rows_o``
     - out
     - Records in the lines qae_axi has taken since ``start_i``.

Packing
-------

``cfg_i.sort_job`` selects the stream of the job, and ``cfg_i.sort_fmt`` the
record of a sort: the whole 32-byte record, a 16-byte record of row ID, a zero
word and the payload, or the 4-byte row ID. A record is one, two, four or
eight 32-bit words, and lane l of a beat always starts at word l times the
record size, so the intake places the results of
a beat without a compaction network. It keeps the first lanes of the beat up
to the number of records that still fit. The next stage rotates the packed
words to the write position in the open line and merges them under a word
mask. When the words reach the end of the line, the line goes to the line
queue with a strobe per word, and the rest of the beat starts the next line.
The base is 64-byte aligned and every record size divides 64, so a record
never straddles two lines. A full beat of two 32-byte sort records fills a
whole line.

For example, with 16-byte records and three records already in the open
line, a full beat puts its first record in words 12 to 15, the line leaves,
and the other three records fill words 0 to 11 of the next line.

Bursts
------

Lines are grouped by their distance from the base, lines 0 to 3 forming the
first group, 4 to 7 the second, and so on. A burst is closed when the last
line of a group is pushed, so a steady stream gives full 256-byte bursts at
the base and every 256 bytes after it. qae_axi splits a burst that crosses a
4 KB boundary. A closed burst goes into the request FIFO and its length into
a second FIFO for the data side, which marks the last line of each burst and
holds a line back until its burst is closed.

End of stream
-------------

After an eos beat is taken, the intake takes no more results until
``done_o``. One cycle after the eos beat has been merged, the open line is
pushed with strobes on exactly the words written so far, and the open burst
is closed even when it is short. ``done_o`` pulses once the line queue and
both FIFOs are empty and the last line has been counted, and the intake then
opens again.

The records after an eos continue at the next record address. When that
address is inside a line that was written in part, the line is written again
later with strobes on the new words only, so bytes already written are never
touched. A burst that starts at such a line still ends at its group boundary.

Region limit
------------

At ``start_i`` we load the number of whole records that fit, which is
``limit_bytes`` shifted right by the log of the record size. Each taken beat
lowers it by the records kept. The first result that does not fit sets
``err_o``, and later results are taken and dropped. Eos beats still give
``done_o``. Every strobed byte therefore lies in ``[base, base +
limit_bytes)``, and every burst ends at or before the line that holds the
last byte of the region.

The burst that holds the last line of the region is closed as soon as that
line is pushed, even when it is short. No later record can join it, and
waiting for the eos would keep the records that fit off the bus until the
phase ends. A job that overflows and is then stopped by another error would
lose them in the flush.

Buffering and rate
------------------

The line queue holds 16 lines (four bursts, 8,448 bits) in ``qae_ram_1r1w``
and reads ahead into a two-entry flop FIFO, so a line can leave every cycle
although the RAM answers a cycle late. The intake takes a beat only when the
line queue and both burst FIFOs have room for three more entries, which
covers the beat in the line stage, the new beat and the partial line of an
eos.

With qae_axi taking a request and a line whenever one is offered, the
testbench measured 3.98 results per cycle for 16-byte records over 8,000
results, counted from the first result taken to ``done_o``.

Record count
------------

``rows_o`` counts records as qae_axi takes their lines. The count of a line is
its number of strobed words shifted right by the log of the words per record,
and it is added in the cycle after the handshake. ``done_o`` waits for that
addition, so ``rows_o`` is exact when ``done_o`` pulses.

Start, flush and reset
----------------------

``start_i`` empties the unit and loads the job. ``flush_i`` empties it in the
same way but leaves ``err_o`` and ``rows_o`` alone, because qae_cmd reads
them for the completion record after an error. While ``flush_i`` is high no
request or line is offered and every result beat is taken and dropped. A
request that qae_axi took before the flush may still wait for lines that
will never come, so qae_axi must drop the unfinished writes of the job at the
same time, as it does on an abort. ``res_ready_o`` is low during reset and in
the first cycle after it.

Timing
------

A synthesis of the unit alone with the project flow (ASAP7, slow corner,
2,780 ps, 30% of the period on each port, no placement) met timing with a
worst slack of 916 ps, on the path from ``start_i`` to ``res_ready_o``. The
unit has 18,900 cells and about 2,700 flops, and the line queue maps to 12
register file macros of 32 x 46 bits. It was not placed or routed.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``ResInHeld``, ``SortInHeld``, ``ReqOutHeld``, ``DataOutHeld``
     - An offered beat or request that is not taken stays offered and
       unchanged, unless a flush comes.
   * - ``ResLanesPacked``, ``SortLanesPacked``
     - Lanes are packed from lane 0, and a beat without records carries eos.
   * - ``ReqInRegion``, ``ReqInGroup``
     - A burst lies inside the region and inside its group of four lines.
   * - ``BeatInBurst``, ``BurstFits``
     - A burst has at most four lines and its data never runs past its
       length.
   * - ``LinesHaveStrobes``, ``WholeRecords``
     - Every line offered has strobes, and they cover whole records.
   * - ``CloseHasRoom``, ``NoOverflow``
     - The burst FIFOs and the line queue never overflow.

Verification
------------

The testbench ``tb_out`` models the write client of qae_axi. It queues
requests as they are taken, takes lines only for the oldest request, checks
``last`` against the burst length and writes the strobed bytes into a memory
image. Every byte written must belong to a record that was taken and fits in
the region, must hold that record's byte as the specification lays it out,
and must be written once. At each ``done_o`` every record before its eos must
be in memory, ``rows_o`` must equal the count of records that fit and
``err_o`` must tell whether any did not. At the end of a job the memory image
holds exactly the records that fit. Bursts must be line aligned and stay in
the region and in their 256-byte group.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - ``out_pair``, ``out_pairpay``, ``out_rowid``
     - 40 jobs in each format, with one to four result streams per job,
       random lane counts, random gaps, random ready on both write channels,
       and bases near 4 KB boundaries and near the top of the address space.
   * - ``out_overflow``
     - In every format, regions of whole lines and of any size, including
       one smaller than a record, with results one below, exactly at and one
       above the number that fits, and more streams after an overflow.
   * - ``out_flush``
     - A flush or a reset in mid-traffic, then a clean job. Nothing is offered
       during a flush, no port is active in reset, and no result is taken in
       the first cycle after it.
   * - ``out_sort_record``, ``out_sort_rowpay``, ``out_sort_rowid``
     - 30 sort jobs in one format with one to four streams each, one or two
       records per beat, then 12 regions below, at and above the number of
       records that fit. Bytes are checked against the sort record layout,
       including the reserved word of a 32-byte record and the zero word of
       a 16-byte one.
   * - ``out_sort_mixed``
     - Join and sort jobs in turn, so the stream choice and the record size
       are taken afresh at every start.
   * - ``perf_out_rate``
     - Rate without backpressure in all three formats. It prints
       ``PERF perf_out_rate`` for 16-byte records and fails below 3.6 results
       per cycle.

All ten tests pass under the project test runner. Before the sort port was
added, the three join format tests, the overflow test and the flush test also
passed on eight further seeds. Five one-line faults put into a copy of the RTL (an
off-by-one region limit, partial line strobes kept after an eos, a short
burst left open, a wrong record count shift and an early ``done_o``) were
each caught.
