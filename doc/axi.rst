qae_axi design note
===================

qae_axi is the engine's only AXI4 master. It takes read and write requests
from the units, cuts them at 4 KB boundaries, keeps up to 64 reads in flight
with one AXI ID each, and hands read data back to every client in the order it
asked for it. The merge prefetch is the exception, because it takes whole
bursts in the order they complete. On the write side it collects a whole burst before it puts the
address out, so W never stalls the interconnect. It also reports failed bursts,
drops a job's traffic on abort and counts the bytes the job clients move.

Structure
---------

.. code-block:: text

   read clients --> qae_rr_arb --> request queue --> split --> AR
                                                        |
                                                   slot = ARID
                                                        v
   R --> beat register --> qae_axi_rob (slot table, 256 x 512 RAM)
                                   |  ordered clients: allocation order
                                   |  RdMerge: whole bursts, completion order
                                   v
                             output queue --> read clients

   write clients --> qae_rr_arb --> request queue --> data intake
                                                         |
                                     8 burst slots, 32 x 576 RAM
                                                         |
                                 split, free ID --> AW   +--> W FIFO --> W
                                                               B --> ID table

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``qae_axi``
     - Top. Port enable after reset, the fixed AXI attributes and the three
       byte counters.
   * - ``qae_axi_rd``
     - Read arbitration, the two-entry request queue, the 4 KB split and the
       AR register.
   * - ``qae_axi_rob``
     - Slot table, R intake, reorder RAM, release logic, the four-entry
       output queue and the read error report.
   * - ``qae_axi_wr``
     - Write arbitration, request queue, data intake, burst buffer, AW issue
       with ID allocation, the W stream, B handling and the write error
       report.
   * - ``qae_axi_dropq``
     - Small queue whose entries carry an owner and can be marked dead in
       place by an abort. Used for both request queues and the read output
       queue.
   * - ``qae_axi_bytecnt``
     - 64-bit counter whose upper half takes the carry one cycle late.
   * - ``qae_axi_pkg``
     - Sizes, internal types and the split helpers.

Every AXI output comes from a flop. RREADY and BREADY follow the port enable
one cycle later and then stay high, because every read owns its buffer lines
before it is issued and every B is taken at once.

Reads
-----

A read request is one to four beats (``len`` is the beat count minus one) at a
64-byte aligned address, with an 8-bit tag that comes back on every beat. The
arbiter grants one client per cycle in round robin and the request goes into a
two-entry queue, so the client ready depends only on the queue fill and the
grant. The head of the queue is issued as one burst, or as two when it runs
past line 63 of its 4 KB page. Each burst takes the lowest idle slot of the
reorder buffer, and the slot number is its ARID. One burst can be issued per
cycle.

A slot holds four 512-bit lines in
the reorder RAM (``qae_ram_1r1w``, RdSlots x 4 words, 256 x 512 at full size
and 64 x 512 reduced) and, in flops, the client, tag, length, beats received,
a per-beat error bit and the first error response. The burst address goes into
a small RAM read only for error reports.

An R beat is registered, then written into line ``{rid, beats received}`` and
the count is incremented. Bursts may come back in any order and beats of
different IDs may be interleaved, because each beat finds its place from its
own ID.

Two queues of slot numbers decide the release order. The order queue takes
the slot of every burst of an ordered client when it is allocated, so its
head is the oldest ordered burst. The done queue takes the slot of a burst of
an unordered client (``RdUnordered`` in ``qae_axi_pkg``, which holds RdMerge)
when its last beat arrives. Each cycle the release logic reads one line. The
head of the order queue goes first whenever its next beat has arrived,
otherwise the head of the done queue is released, and only when the output
queue has room. The line is read with one cycle of RAM latency and pushed
with tag, ``last`` and ``err`` into the output queue. The count and the RAM
are written at the same edge, so a beat can be released the cycle after it
arrived without forwarding. After the slot's last beat has been read the
slot is idle again. The output queue presents one beat at a time to its
client and waits for that client's ready.

For example, if RdMerge has bursts in slots 3, 4 and 5 and slot 5 completes
first, slot 5 is released at once and becomes idle, while slot 3 still
waits for its beats. With one global order, slot 5 would have held its ID
until slot 3 was done.

``last`` is set on the final beat of the client's request, so the first burst
of a split request carries no ``last``. ``err`` is set on every beat whose
RRESP was SLVERR or DECERR, and the data of a failed burst is delivered like
any other.

Throughput
~~~~~~~~~~

With 64 slots of four beats, up to 256 beats are in flight. A slot is busy for
the memory latency, the return of its beats, the time it waits for its turn in
the release order and a few cycles of pipeline. At a latency of 200 cycles
that leaves room for one beat per cycle, as the figures under Verification
show. The wait for the release order matters when the memory returns bursts
in random order. Under the merge traffic (64 runs, 200 cycles of latency,
RVALID on 90% of cycles) a single global order kept about 5% of the R cycles
idle, with all 64 IDs held and many of them by bursts that were complete but
not yet the oldest. RdMerge is therefore released in completion order.

Ordering and the client rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Data of the ordered clients (RdCmd, RdPagedec and RdSpill) leaves in the
order in which their bursts were issued, and that order is the request order
of every one of them. RdMerge gets the beats of each burst back to back and in
order, bursts in any order, and must tell them apart by their tag. Its
requests must not cross 4 KB, because the two pieces of a split request
could come back in either order. A client that stops taking data holds up
every client behind it in the output queue. This is safe
because every read client must only request data it has room for. A client
must be able to take every beat of every request it has made without waiting
for anything else in the engine. Under this rule the output queue always
drains and the reorder buffer cannot deadlock.

Writes
------

A write request gives a 64-byte aligned address and one to four beats, and the
client then supplies exactly that many beats on its data port, with ``last``
on the final one. Requests are granted in round robin into a two-entry queue.
Data is taken only for the request at the head of that queue, so a client may
present data before its request is accepted, but the beats of one request
must not be mixed with those of another. Request and data of one burst move in
parallel with the data of the previous burst, so a client streaming
back-to-back bursts is never slowed by the request handshake.

The data goes into the slot at the tail of a ring of eight burst slots
(``qae_ram_1r1w``, 32 words of 512 data bits and 64 strobes). When the last
beat is written the slot is full. The issue stage takes full slots in order,
picks the lowest free write ID (a two-level search over the 64-bit busy mask)
and loads the AW register. A burst that crosses 4 KB gets two IDs and two AW
pieces in consecutive cycles. Behind the issue stage a reader streams the
beats of issued slots into a four-entry W FIFO, setting WLAST on the final
beat of each piece, so a split burst gets a WLAST at the page end as well. AW
is always loaded before the first W beat of its burst is read, and the W FIFO
is fed one beat per cycle, so W has no gaps once a burst has started.

Each B response frees its ID. The client of every ID is kept in flops and the
piece address in a small RAM for the error report. ``wr_idle_o`` of a client is
high when none of its requests is queued, buffered or waiting for a B.

Bursts across 4 KB
------------------

A burst of n beats starting at line p of its page (p is address bits [11:6])
crosses when p + n > 64, which is only possible for p of 61 and above. The
first piece then ends on line 63 and the second starts at the next page.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Request
     - First burst
     - Second burst
   * - 0x10F40, 4 beats
     - 0x10F40, ``len`` 2
     - 0x11000, ``len`` 0
   * - 0x10F80, 3 beats
     - 0x10F80, ``len`` 1
     - 0x11000, ``len`` 0
   * - 0x10FC0, 4 beats
     - 0x10FC0, ``len`` 0
     - 0x11000, ``len`` 2
   * - 0x10F00, 4 beats
     - 0x10F00, ``len`` 3
     - none

Errors
------

Every AXI burst whose response is SLVERR or DECERR gives one pulse on
``rd_err_valid_o`` or ``wr_err_valid_o`` with the client, the burst's own
address (for the second piece of a split, the page start), the response and
the tag. Write reports carry tag 0. A read burst with several failed beats
reports the response of the first failed beat, and the report comes three
cycles after its last beat. A write report comes three cycles after its B, and
the client's ``wr_idle_o`` rises no earlier than the report. A read report
always comes before the burst's last beat can reach the client, so it also
precedes ``rd_idle_o``.

Abort
-----

``abort_i`` acts on the job clients (every client but RdCmd and WrCmd).

* Every read of a job client in the engine is dropped. Queued requests are
  removed and never issued, and a split whose first piece is out loses its
  second piece. Outstanding bursts keep their slots until all their beats have
  returned, and their data is thrown away. Beats already in the output queue
  or the release stage are discarded.
* A request taken in the abort cycle is dropped too, and data handed over in
  the abort cycle counts as delivered.
* A failed read burst of a dropped request is reported only when its last
  beat was accepted at least two cycles before the abort cycle.
* Writes whose first AW piece is loaded (on the bus, or taken) complete
  normally, including their second piece. Every other job-client write is
  discarded, including a burst whose data has only partly arrived. The
  client is flushed with the job and starts again with a new request.
* RdCmd and WrCmd traffic is untouched.

``rd_idle_o`` of a job client rises once every dropped burst has returned.
A new job can issue reads at once. Data of an ordered client waits behind the
dropped slots in the order queue, and a dropped slot of RdMerge is freed
without release once its last beat has arrived.

Reset
-----

``rst_ni`` is asserted asynchronously and released synchronously by the
top-level synchronizer. Every control flop is reset, RAM contents are not. In
reset and in the first cycle after it no AXI valid or ready is driven and no
client port accepts a transfer (``enable_q`` gates every ready). A request held
valid from the cycle reset rises is taken in the next cycle. Outstanding
transactions are abandoned, so the memory system must be reset with the engine.

Byte counters
-------------

``bytes_rd_o`` counts 64 bytes for every beat handed to a job client,
``bytes_wr_o`` the strobed bytes of every W beat of a job client, a few cycles
after its handshake, and ``bytes_out_o`` those of the W beats of ``WrOut``
alone, from which qae_cmd takes the records written. Both clear on ``cnt_clear_i``. To keep the 64-bit add out
of one cycle, the upper 32 bits take a carry one cycle after the lower half
wraps. The counter keeps the upper half plus one beside it and outputs that
while the carry is pending, so both counters are exact in every cycle.

Assertions
----------

The RTL checks the AXI handshakes (valid held with a stable payload on AR, AW
and W), that no R or B arrives for an ID that is not outstanding, that no
slot is allocated twice or freed twice, that every reorder buffer beat is
released exactly once, that each ordered client's slots leave in allocation
order, that only complete slots of RdMerge are released and that no RdMerge
request needs a split, that
the W beat count of every AW piece is ``awlen`` + 1, that no burst crosses
4 KB and that the ports are closed in the first cycle after reset. Clients are
checked for held requests and data, aligned addresses and a correct
``last``.

Verification
------------

The unit testbench ``tb_qae_axi`` (dv/unit/axi) drives all seven client
ports with random valid and ready, and uses the AXI4 memory model of the
top-level testbench (``dv/tb/qae_axi_mem.sv``), which every testbench shares. The
model keeps sparse line storage, returns ready bursts in random order with
beats of different IDs interleaved, deasserts ARREADY, AWREADY and WREADY at
random, leaves random gaps on RVALID and BVALID, and injects SLVERR or DECERR
by address range or for the next n bursts. It checks every rule above on its
own (burst form, 4 KB, unique IDs, W beat counts, held payloads). The
scoreboard computes the expected split of every request independently, and it
checks the data, tag, ``last`` and ``err`` of every beat, in request order for
the ordered clients and burst by burst for RdMerge, whose reads the testbench
cuts at 4 KB itself as the merge prefetch does. It also checks every
issued burst against the requests, the memory image and write count of every
line, the error reports, idle and the byte counters.

The proofs of the reorder buffer (see Formal proofs) run it with every client
ordered, so the completion-order release of RdMerge is checked in simulation
only, by this testbench, by ``tb_merge_axi`` and by the top-level sort tests.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Contents
   * - ``axi_ooo``
     - Random reads on all clients and writes beside them, out-of-order and
       interleaved returns
   * - ``axi_split``
     - Every length at lines 58 to 65 around a 4 KB boundary, on every read
       and write client
   * - ``axi_backpressure``
     - 60 to 70 percent ready deassertion on every channel, 50 percent valid
       gaps, slow clients, then a counter clear
   * - ``axi_rd_err``, ``axi_wr_err``
     - SLVERR and DECERR by range (whole bursts, single beats, second pieces
       of splits) and by count, and a failed burst that is its client's last
   * - ``axi_abort``
     - Abort before any data has returned, and abort with job data queued in
       the engine and a write burst half taken. RdCmd keeps running and a new
       job starts before the dropped reads return.
   * - ``axi_reset``
     - Three resets in mid-traffic, each followed by requests held valid from
       the cycle reset rises
   * - ``perf_axi_*``
     - Rates below, with 200-cycle latency and 10 percent random deassertion
       of ARREADY, AWREADY and WREADY

The read figures are beats delivered over the cycles from the first request
to the last beat, with 2,048 four-beat requests. The write figure is W beats
over the cycles in which WREADY was offered, as in the partition bandwidth
target. The perf tests leave no gaps on RVALID and BVALID, because a gap
there is missing memory bandwidth rather than backpressure. In the 64-stream
test the reads of RdMerge are cut at 4 KB by the testbench, as the merge
prefetch cuts them. All fifteen tests of the testbench pass on the current
reorder buffer. The ranges over seeds 1 to 5 were measured before RdMerge was
released in completion order, and the current figures are for seed 1, which
the test list uses. The 64-stream figure rose from 0.918 to 0.940 on that
seed.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Earlier, seeds 1 to 5
     - Now, seed 1
     - Target
   * - ``perf_axi_rd_single`` (one client, sequential)
     - 0.949 to 0.954
     - 0.953
     - 0.90
   * - ``perf_axi_rd_64streams`` (RdMerge, 64 tags)
     - 0.910 to 0.920
     - 0.940
     - 0.90
   * - ``perf_axi_wr`` (WrPart)
     - 1.000
     - 1.000
     - 0.90
