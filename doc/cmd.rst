qae_cmd design note
===================

qae_cmd is the control unit of the engine. It holds the register file behind
the AXI4-Lite slave, picks the next descriptor from the eight rings, checks
it, runs the job through the data path and writes one completion record for
every descriptor it takes. Everything firmware can see is specified in the
interface specification. This note explains how the unit is built and which
readings of the specification we chose where it leaves room.

Structure
---------

.. code-block:: text

      AXI4-Lite
          |
     qae_cmd_axil --> qae_cmd_regs ---- queue state, events ----+
                          |                                     |
                     qae_cmd_sched (WRR)                        |
                          | grant                               |
                     qae_cmd_fetch --- qae_cmd_check (1 to 5)    |
                          |     \                                |
            RdCmd <-- qae_cmd_rdport    rejection                |
                          |              \                       |
                     qae_cmd_tbl (6)      qae_cmd_cpl --> WrCmd  |
                          |              /                       |
                     qae_cmd_seq --------  start, abort <--------+
                          |
                    data path units, qae_axi job control

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Contents
   * - ``qae_cmd_axil``
     - AXI4-Lite slave. One read and one write are held at a time, AW and W
       in either order. A write is committed the cycle after its last
       handshake and a read samples the register file the cycle after its AR
       handshake, so a read and a write accepted in one cycle return the old
       value. Ready outputs come from flops only and stay low in reset and in
       the first cycle after it.
   * - ``qae_cmd_regs``
     - Global and queue registers, per-queue status of the last completion,
       HEAD, TAIL, halt bits, CPL_TAIL and the fault registers. It applies
       the events of the other modules (job start, completion written or
       lost) in the same cycle as firmware writes, so a doorbell and a HEAD
       advance in one cycle both take effect.
   * - ``qae_cmd_sched``
     - Weighted round robin. It grants one queue whenever the fetch slot is
       empty, the engine is enabled and no device fault is latched.
   * - ``qae_cmd_fetch``
     - The fetch slot. It reads the granted descriptor, runs checks 1 to 5 in
       ``qae_cmd_check``, and then holds the descriptor until the sequencer
       can start it or hands a rejection to the completion writer.
   * - ``qae_cmd_rdport``
     - The RdCmd client, shared by the fetch slot and the table reader, with
       one request outstanding at a time. The table reader has priority.
   * - ``qae_cmd_tbl``
     - Reads one 256-byte table descriptor, runs check 6 on it and keeps the
       scan configuration of the build and the probe side.
   * - ``qae_cmd_seq``
     - The job sequencer with its phases, error latch and flush sequence.
   * - ``qae_cmd_cpl``
     - The completion writer with the slot reservation and the device fault.

Descriptor flow
---------------

The scheduler keeps a pointer and a count of the grants the pointed queue got
in its current turn. A queue has work when it is enabled, not halted, its HEAD
differs from its TAIL, and it is not the queue of a running job that has
already failed. At each grant the pointer stays if its queue has work and the
count is below its weight (zero counts as one), and otherwise it moves to the
next queue with work in index order, with a count of one. When no queue has
work the pointer and the count keep their values, so a queue that gets work
again before any other continues its turn.

The granted queue's HEAD is the ring index of the descriptor, and the slot
reads the line at base + 64 * HEAD. Because the slot is the only place a
descriptor waits before it starts, there is never more than one descriptor of
a queue in flight whose HEAD has not advanced, and a queue cannot be granted
twice for the same index.

A descriptor that passes checks 1 to 5 waits in the slot until the sequencer
is idle, the engine is enabled, no fault is latched and one completion ring
slot can be reserved. Then the job starts, HEAD advances and the queue's TAG
register takes the tag. A rejected descriptor, or one whose fetch failed,
waits for a free slot that is not reserved and goes to the completion writer.
HEAD advances when that completion write has ended.

The slot remembers the queue of the last job it started. A rejection of that
queue is not offered to the completion writer until the sequencer is idle
again, which is after the job's completion has been written, so the
completions of one queue stay in ring order. We take the start condition of
the slot (sequencer idle, engine enabled, no fault, a slot to reserve) as the
sign that the job has ended, because its other terms would hold the rejection
back anyway. If the job failed, its completion halts the queue in the same
edge and the slot drops the rejection, so the descriptor is fetched and
checked again after the clear. A rejection of another queue does not wait.

The slot drops its descriptor, without touching HEAD, in any cycle in which
its queue is halted or disabled before the job starts or the rejection write
is issued. A ring change needs the queue disabled, so it is covered by the
same test. A fetch that is still outstanding when this happens is marked and
thrown away when its data returns. An abort or an error of the running job
only acts on the sequencer and reaches the slot only through the halt of its
own queue, and RdCmd reads are never dropped by qae_axi.

Checks
------

Checks 1 to 5 take two cycles in ``qae_cmd_check``. The first stage registers
one flag per condition, and the second picks the first failing condition in
the order of the specification. Check 6 runs in ``qae_cmd_tbl`` while the
table descriptor streams in. Each beat is registered and then checked entry
by entry, the first misaligned column and the first column with a wrong row
count are kept, and the referenced key, payload and predicate columns are
captured. One cycle after the last beat the result is picked in this order:

#. read error (``ERR_READ_RESP``)
#. column count zero (detail 15)
#. a referenced column index not below the count, key columns in key order,
   then the payload column when ``payload_en`` is set, then the predicate
   columns of this side in predicate order (detail: the index)
#. a column below the count with a misaligned page stream (lowest column)
#. a column below the count whose row count differs from the table's
   (lowest column)
#. a payload column wider than 8 bytes or with a type code above 9
#. a predicate column of this side with a type code above 9 (the column of
   the first such predicate)
#. a key column whose type, or width for ``bytes``, differs from the
   descriptor (``ERR_KEY``, lowest key column)

The probe table adds 256 to every detail of check 6. The build table is read
and checked first, and the probe table is only read when the build table
passed.

Job sequencer
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - What happens
   * - ``SeqInit``
     - Pulses ``hash_clear_o``, ``out_start_o`` and ``cnt_clear_o``. The
       output configuration is already set at the start edge.
   * - ``SeqTblBuild``, ``SeqTblProbe``
     - Reads and checks the two table descriptors while the table clears.
   * - ``SeqClearWait``
     - Waits for ``hash_ready_i``.
   * - ``SeqBuildCfg``, ``SeqBuild``
     - Sets the build scan, keynorm and hash configuration, pulses
       ``pd_start_o`` and ``hash_start_o`` (``PhaseBuild``), and waits for
       both done pulses.
   * - ``SeqBuildEnd``
     - A NOT IN join with a null build key skips the probe. A full table
       starts the grace sequencer, or ends the job with ``ERR_TABLE_FULL``
       when the descriptor gives no scratch region. Otherwise the NOT IN
       probe keeps null probe keys only when the build inserted no row.
   * - ``SeqGrace``
     - The grace sequencer runs the rest of the join. We load the scan,
       filter, keynorm and Bloom configuration of the table it asks for with
       each of its table reads, and go to ``SeqDrain`` when it is done.
   * - ``SeqProbeCfg``, ``SeqProbe``
     - The same for the probe table, with ``payload_en`` clear.
   * - ``SeqScan``
     - Right and full outer joins only: ``PhaseScan`` and its done pulse.
   * - ``SeqDrain``
     - Waits until qae_out has pulsed done once for every hash phase and
       the job clients of qae_axi are idle.
   * - ``SeqFlush``
     - The error sequence, described below.
   * - ``SeqCplReq``, ``SeqCplWait``
     - Hands the record to the completion writer and waits for the write to
       end.

The hash configuration follows the join type as in the table below. The
capacity is the descriptor's, or the table size when it is zero.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Join
     - Flags set
   * - inner
     - ``emit_match``
   * - left outer
     - ``emit_match``, ``emit_unmatched_probe``, ``keep_null_probe``
   * - right outer
     - ``emit_match``, ``set_match_bits``, ``emit_null_build``,
       ``scan_unmatched_only``
   * - full outer
     - the union of left and right outer
   * - semi
     - ``first_match_only``
   * - anti
     - ``emit_unmatched_probe``, ``keep_null_probe``
   * - NOT IN
     - ``emit_unmatched_probe``, and ``keep_null_probe`` when the build
       inserted no row

Semi, anti and NOT IN joins write format 2 (probe row IDs) to qae_out. The
scan configuration puts the key columns in key order into slots 0 to
``key_cols_m1`` and the payload column after them, and a page error detail
maps the slot back to the table column.

Grace sequencer
---------------

``qae_cmd_grace`` drives qae_part, the spill decoder, qae_hash and the stream
routing of qae_top while the job sequencer sits in ``SeqGrace``. It follows
the sequence of the qae_part design note (Driving a grace join). After
``GrTableClear``, every side goes through ``GrPartClear``, a histogram pass,
``GrAlloc``, a scatter pass and ``GrFlush``, where a pass is one
``GrPassStart`` and ``GrPassWait`` for its source (the build table read
again for the level-0 build side, the probe table for the level-0 probe
side, and the reload of a level-0 partition at level 1). ``GrWrites`` waits
for the scratch write responses, and ``GrPairs`` then hands the level to
``qae_cmd_grace_pairs``. ``GrReloadErr`` ends a job whose reload found a
broken group.

``qae_cmd_grace_pairs`` plans runs of neighbouring pairs into batches
(``PrPlanBuild``, ``PrPlanProbe``, ``PrPlanCheck``, ``PrPlanDone``), loads
the reload directory of a batch (``PrLoadDir``), and runs its build, probe
and scan phases (``PrLoadStart``, ``PrLoadWait``, ``PrScan``). A pair that
fills the table on its own goes back to ``qae_cmd_grace`` for a level-1
split, and a level-1 pair that fills it again is joined in chunks
(``PrChunkNext``), one round of chunks for every probe segment, as the
partitioning note describes.

The phases whose results go to qae_out (a reloaded build, probe or scan, and
the scatter passes of the two tables, whose null-key and Bloom-rejected rows
leave through ``qae_grace_emit``) are added to the job's phase count, and the
sequencer waits until qae_out has answered each of them before it turns the
result stream back to qae_hash or clears the table. The count is 16 bits
wide and compared modulo 65,536, because a chunked join with many segments
can run more phases than that.

``rows_in`` counts only the first read of each table (the build phase and the
probe histogram pass). ``parts_spilled`` counts every non-empty build
partition when its directory entry is read, at both levels. The scratch limit
``scratch_base`` + 64 ``scratch_lines`` is added in two 24-bit halves at the
start.

Errors of the grace states go through the job's error latch like the others:
``ERR_SCRATCH_OVERFLOW`` from Allocate, ``ERR_TABLE_FULL`` from a level-1
build, read and write errors of RdSpill and WrPart from qae_axi, and
``ERR_PAGE_FORMAT`` with 1 in bit 8 for the probe side when a reloaded group
breaks the format without a read error. A decoder error waits eight cycles
before it is reported, so that a read error of the same burst, which also
ends the reload early, is latched first. A flush returns the grace sequencer
to idle.

Errors, abort and drain
-----------------------

Every error of a running job goes into one latch, and the first one wins.
Errors that arrive in the same cycle are taken in this order: table
descriptor, read response, write response, page format, table full, grace
sequencer, abort, output overflow. Read errors count from every client except RdCmd, whose
errors reach the job only through the table reader. Write errors count from
WrOut and WrPart.

An output overflow is latched but does not stop the job. qae_out keeps
consuming results and writes every whole record that fits, including the
last partial line at the end of each phase, so we let the phases finish and
report ``ERR_OUT_OVERFLOW``. Every other error stops the job at once:

#. ``flush_o`` rises and ``axi_abort_o`` pulses in the same cycle. The data
   path drops its work and issues nothing, and qae_axi drops the job's reads,
   including a request it takes in that cycle. A client may withdraw a
   pending request in the abort cycle.
#. We wait until the read clients RdPagedec, RdSpill and RdMerge, the write
   clients WrOut and WrPart, and the table reader are idle.
#. ``flush_o`` falls and the completion goes out with the first error.

ROWS_OUT is the byte count of the WrOut beats on the W channel
(``bytes_out_i`` from qae_axi) shifted right by the log of the record size.
Records never straddle a line, so this is the number of records written,
also for a stopped job, whose bursts that had not reached AW were dropped by
qae_axi. The record count of qae_out counts the lines it handed over and
must equal it at the completion of a job that was not stopped
(``seq_rows_out_sent``).

A job that ends normally waits in ``SeqDrain`` for the same idle signals. We
accept an idle signal only once it has stayed high for four cycles
(``SettleCycles``). An error report of qae_axi can arrive a cycle or two
after the client goes idle, and we want to see it before the completion is
written.

An abort acts on the running job until its completion has been handed to the
writer, including the time it waits behind a rejection. After that it has no
effect. An abort that arrives after another error keeps the first error.

Completions and faults
----------------------

The writer puts one record at a time at CPL_BASE + 64 * CPL_TAIL as a single
beat. A job reserves one ring slot when it starts, and a rejection can only
be written when the ring has room for it and the reservation. When both are
waiting, the job's record goes first. The write ends when WrCmd has gone busy
and then stayed idle for four cycles. Without an error response CPL_TAIL
advances. With one, the record is lost and the fault registers latch the
queue, the response, the descriptor's ring index and the tag.

Either way the queue status registers take the record, a nonzero status halts
the queue, and HEAD advances past a rejected descriptor. Advancing HEAD after
a lost rejection keeps the rule that a descriptor is consumed exactly once, so
the write is never repeated. While a fault is latched no descriptor is
fetched, no job starts and no completion is written. A running job that ends
meanwhile keeps its record until FAULT_CLEAR.

Decisions
---------

The following points are not fixed by the interface specification, and we
chose them as follows.

* STATUS[0] and QSTATUS[1] are set from the start of a job until its
  completion write has ended, and also while the completion of a rejected
  descriptor is being written. The completion ring registers and a queue's
  ring registers take effect only when the respective bit is clear.
* Rejections are written only while CTRL[0] is set, like job starts, so
  firmware sees no completion traffic once it has cleared CTRL[0] and STATUS
  shows no job.
* A halt clear written in the cycle the halt is set has no effect.
* FAULT_CLEAR clears FAULT_STATUS[0]. The other fault fields keep their
  values until the next fault.
* A TAIL written back onto HEAD while the descriptor at HEAD waits in the
  fetch slot drops that descriptor, so HEAD never passes TAIL.
* The Bloom filter is cleared together with the hash table at the start of
  every job, and the build starts only when both are clear. With the Bloom
  flag set, the build phase sets bits and the probe phase tests them.
* The predicate block is read before the table descriptors, because the
  predicate columns are checked and captured with the key and payload
  columns. Every predicate of a side gets a column slot of its own after the
  key and payload slots, in predicate order, even when it names a column that
  is already read, so qae_pagedec never has to share one stream between
  slots.
* The table-full check is made when the build phase has finished, so a page
  error after the boundary row is reported instead of ``ERR_TABLE_FULL``.

Verification
------------

The unit testbench in ``dv/unit/cmd`` drives the slave with a firmware model
and replaces qae_axi and the data path with simple models (memory with
random latency and error injection, and units that answer starts with done
pulses after random delays). Its tests are listed in
``dv/unit/cmd/tests.txt``: register access rules, WRR order against a
round-by-round model, every join type's configuration, checks 1 to 6 with
their details, data path errors, abort in four phases, the device fault, a
full completion ring, prefetch discard, the ring order of a rejected prefetch
behind a passing and a failing job of its queue (``cmd_cpl_order``), and reset
in the middle of a job.
