Marias-QAE verification
=======================

The top-level testbench drives the engine the way firmware does. A firmware
model writes tables, descriptors and ring pointers into a host memory model and
into the AXI4-Lite registers, and the engine reads and writes that memory
through its AXI4 master port. Every expected value comes from the interface
specification (``doc/interface.rst``) through code of the testbench, never from
the design. The testbench was written from the specification, the port list of
``qae_top`` and the shared package only.

Testbench
---------

.. code-block:: text

   +------------------- tb_qae_top -----------------------------------+
   |                                                                  |
   |   system tests ----> qae_fw ----> qae_axil_if ----> s_axil       |
   |   join tests         |   |                            qae_top    |
   |                      |   +--> qae_page_enc              |        |
   |                      v                                  | m_axi  |
   |               qae_mem_store <------- qae_axi_mem <------+        |
   |                                                                  |
   |   clock, reset, watchdog, reset port monitor                     |
   +------------------------------------------------------------------+

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Contents
   * - ``dv/tb/qae_env_pkg.sv``
     - ``qae_mem_store`` (sparse host memory, fault rules, write windows,
       address watches, traffic statistics), ``qae_page_enc`` (page encoder)
       and ``qae_fw`` (firmware model)
   * - ``dv/tb/qae_axi_mem.sv``
     - AXI4 slave on the engine's master port, also used by the qae_axi unit
       testbench
   * - ``dv/tb/qae_axil_if.sv``
     - AXI4-Lite master interface with register read and write tasks
   * - ``dv/tb/qae_tb_pkg.sv``
     - tables, jobs and results shared by the models and the tests
   * - ``dv/tb/qae_ref_pkg.sv``
     - transaction-level reference model of joins and sorts, the scheduler
       order and the named bits of every register
   * - ``dv/top/tb_qae_top.sv``
     - harness: clock, reset, ``qae_top``, memory model, watchdog and test
       dispatch
   * - ``dv/top/qae_sys_tests.svh``
     - system tests of the command path
   * - ``dv/top/qae_check_tests.svh``
     - table descriptor checks against the reference model
   * - ``dv/top/tb_qae_enc.sv``, ``dv/top/tb_qae_mem.sv``
     - self-tests of the page encoder and of the memory model, which run
       without the design

Host memory model
~~~~~~~~~~~~~~~~~

The memory is a sparse array of 64-byte lines. A line nobody has written reads
as a fixed pattern derived from its address, so a consumer that relies on zero
padding, or a writer that touches bytes past its last record, shows up. Writes
of the firmware model go straight into the array. Writes of the engine go
through ``qae_axi_mem`` and reach the array when their write response is
taken, so firmware that reads the output before the response arrives sees the
old contents.

.. list-table:: Memory model settings
   :header-rows: 1
   :widths: 20 14 66

   * - Setting
     - Default
     - Effect
   * - ``rd_latency``, ``wr_latency``
     - 200
     - cycles from an accepted AR to its first R beat, and from a complete
       write burst to its B response
   * - ``ar_ready_pct``, ``aw_ready_pct``, ``w_ready_pct``
     - 90
     - percentage of cycles in which each ready is high, drawn independently
       every cycle
   * - ``r_valid_pct``, ``b_valid_pct``
     - 90
     - percentage of cycles in which RVALID or BVALID is offered when a
       response is due
   * - ``reorder``, ``interleave``
     - on
     - return due bursts in random order, and interleave the beats of
       different bursts
   * - ``add_error``
     - none
     - SLVERR or DECERR for every burst that overlaps an address range, for a
       number of bursts or forever
   * - ``beat_errors``
     - off
     - fail only the read beats inside a range without a count, so that a
       range can end inside a burst
   * - ``unique_write_ids``
     - off
     - report a write ID reused while its burst is outstanding

``set_timing(latency, ready_pct, valid_pct)`` sets both latencies, every
ready and both valids at once. The qae_axi unit testbench turns on
``beat_errors`` and ``unique_write_ids``. The model logs every AR and AW, every
failed burst, every B response, the response sent for each line and the cycle
each read burst completed, and it counts the cycles in which WREADY was
offered. A write watch keeps the cycle of every W beat into its range, which
is how the performance tests time output and partition writes, and it adds
up the bytes strobed into the range. The firmware model watches the scratch
region of every job that has one, so a test can hold ``bytes_written`` of a
spilling join or a sort against the bytes that really reached scratch
memory.

Read bursts are returned in a random order among those that are due, and every
R beat is drawn afresh, so beats of different IDs interleave. Bursts of one ID
keep their order. An errored read burst returns all of its beats with the
error response unless ``beat_errors`` is set. An errored write burst is answered with the error and never
reaches memory. A reset drops every outstanding transaction, because the
specification asks the system to reset the interconnect together with the
block.

The model checks every request of the engine and fails the test on the first
violation:

* INCR bursts of 64-byte beats (``size`` 6), ``len`` at most 3, line-aligned
  addresses, no burst across a 4 KB boundary, ``cache`` 4'b0011 and ``prot``
  0.
* A read ID is not reused while its burst is outstanding, and no more than
  ``RdSlots`` reads are outstanding.
* Each write burst carries exactly ``awlen`` + 1 W beats with WLAST on the
  last. W may lead AW.
* Valid stays high with a stable payload until it is taken, and valids and
  readies are never X out of reset.
* Every W beat with a strobe set lies inside a window the firmware model
  opened (the completion ring and the output region of each job).

The same handshake and burst rules are also written as concurrent assertions
in the model.

Firmware model
~~~~~~~~~~~~~~

``qae_fw`` places the completion ring and the eight descriptor rings above
4 GB (ring base 0x7A00_0000_0000) so that the high base registers are used,
and allocates tables and output regions from a heap behind them with random
gaps, so streams start at varying offsets within 4 KB pages. The main calls
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Call
     - Action
   * - ``init(cpl_log2)``
     - disables the engine, programs the completion ring, every queue ring
       (64 entries, weight 1, enabled), both interrupt enables, and enables
       the engine
   * - ``prepare(job)``
     - encodes both tables, writes the table descriptors, sizes the output
       region for the worst case when ``out_lines`` is zero, and builds the
       descriptor, which a test may still change
   * - ``place(q, sub)``
     - writes the descriptor at the queue's tail and rings the doorbell
   * - ``submit``, ``run_job``
     - ``prepare`` and ``place``, then wait and read the results
   * - ``drain()``
     - reads every record up to ``CPL_TAIL`` and writes ``CPL_HEAD``
   * - ``status(q)``
     - reads the per-queue status registers, 64-bit values high, low, high

Every completion record that ``drain`` reads is checked before a test looks
at it: it must name a descriptor that was placed and has not completed yet,
carry that descriptor's tag (zero after a failed fetch), have its reserved
fields zero, and have been issued only after the write responses of all its
output lines. While the ring holds records, ``IRQ_STATUS[0]`` and ``irq_o``
must be set.

Page encoder
~~~~~~~~~~~~

``qae_page_enc`` lays a column out as pages of ``page_rows`` rows. A page of a
nullable column gets a bitmap when it holds a null (or always, when
``always_bitmap`` is set). Every block takes the option of least cost, and of
those the lowest number, over bit-packed, constant and Rice with every legal
parameter. ``enc_mode`` 0, 1 or 2 forces bit-packed, constant or the cheapest
legal Rice option where that mode is legal, and the exact choice otherwise,
so a test can make the decoder see each mode. Columns of other types than
``bytes`` get ``width_m1`` zero in the page header and the table descriptor.

Harness
~~~~~~~

``tb_qae_top`` holds reset for a random 5 to 40 cycles at the start, then runs
the test named by ``+test=``. ``sys_*`` tests are in ``qae_sys_tests.svh``.
``join_*`` and ``perf_*`` names go to ``run_join_test`` of
``qae_join_tests.svh``, which is compiled in with ``+define+QAE_JOIN_TESTS``.
While ``rst_ni`` is low and for the two synchronizer cycles after it rises, a
monitor checks on every clock edge (and 1 ns after ``rst_ni`` falls) that
every AXI4-Lite ready output is low and that the master drives no valid and no
ready. The power-up reset is checked from its second clock edge only. Flops
start from random values, and one whose reset net happens to start low sees no
falling edge in simulation, so it takes its reset value at the first clock
edge. Every later reset is checked in full. A watchdog fails the test after ``+max_cycles=`` cycles (3,000,000 by
default). ``+seed=`` seeds ``$urandom``. Three options serve the comparison of
the clock gates (Clock gating in the architecture): ``+gates_open`` holds both
gate enables high, ``+port_trace=FILE`` writes every port of the engine at
every rising edge, and ``+ram_noise_own`` keeps the RAM models off the
``$urandom`` stream.

The AXI4-Lite master drives on the falling clock edge, presents AW and W in a
random order with a random gap of up to three cycles, and takes B and R with
10% random backpressure.

Running the tests
-----------------

Each line of a ``tests.txt`` file names a test, its file list, its top module
and its plusargs. ``dv/top/long/long_tests.txt`` has the same format and holds
the tests that simulate for longer than CI allows, which ``make test-long``
runs before a release. These are the sort of 500,000 rows, the segment cases
and the hot key of the chunked join at the full 32,768-row table and bitmap,
and ``perf_merge_rate``. A long test keeps its path in CI where a smaller case
reaches it: ``join_grace_hot`` and the ``join_segcase`` tests run on the
reduced build, and the merge rate is measured in CI by ``perf_merge_64`` in
the qae_merge testbench.

``.ci/run`` starts ``make test`` beside a chain of ``make elab``, ``make
lint``, ``make formal`` and ``make mutants-ci``. It creates one jobserver fifo
with a slot per core it may use and passes it to the test runner, the mutant
runner and the proof runner in ``QAE_JOBSERVER``. A Verilator run, a compile
job, a test and a mutant copy each hold one slot while they run, and a proof
holds one, or two for k-induction, whose base case and step run at once. The
two halves of the run therefore share the cores without loading them past
their count, and a run pinned to two cores runs two jobs. The largest test
build takes every slot that comes free until it is compiled, because the
longest tests wait for it. Note that ``make elab`` and ``make lint`` keep
their own thread pools and take no slots.

Every test runs under Verilator with ``--binary --timing
--assert``, random initial state (``--x-assign unique --x-initial unique``,
``+verilator+rand+reset+2``) and a fixed seed. A test prints ``TEST PASSED`` as
its last line, or ``TEST FAILED:`` with the reason and stops with ``$fatal``.

Simulation rate
~~~~~~~~~~~~~~~

The engine tests take most of the test time of a CI run, so we track the
rate of the engine model on three tests of the reduced build: an
in-memory join (``join_inner``), a grace join with its spill phases
(``join_grace_2x``) and a sort (``sort_random``). ``make sim-rate`` builds
them without coverage counters, runs each three times, one run at a time,
and keeps the run with the least CPU time, because load on a shared machine
only ever slows a run down. It prints the simulated cycles of each test over
its wall and CPU seconds, and the same for the three together, and writes
them to ``build/test/rate.txt``. ``RATE_TESTS`` and ``RATE_RUNS`` change the
tests and the number of runs, and ``JOBS`` limits the compile jobs. The run
fails when a test fails, prints no cycle count or simulates a different
number of cycles when it is run again.

The seeds are fixed, so the cycle counts are the same on every run of one
tree, and the CPU figure is the one to compare between trees. The wall
figure depends on the load of the machine.

The tree before the area reworks of this release were merged gave these
figures (``make sim-rate``, at a load average of about 21 on 8 cores):

.. list-table::
   :header-rows: 1
   :widths: 24 14 12 12 19 19

   * - Test
     - Cycles
     - CPU s
     - Wall s
     - Cycles per CPU second
     - Cycles per wall second
   * - ``join_inner``
     - 17,270
     - 2.4
     - 3.2
     - 7,196
     - 5,384
   * - ``join_grace_2x``
     - 82,300
     - 13.7
     - 18.0
     - 6,012
     - 4,575
   * - ``sort_random``
     - 63,292
     - 13.3
     - 18.3
     - 4,752
     - 3,456
   * - all three
     - 162,862
     - 29.4
     - 39.5
     - 5,538
     - 4,122

A run of the same tests a few minutes earlier, at the same load, on the
tree before the RAM noise generator moved into its own module (which leaves
every port trace unchanged), gave 7,730, 6,150 and 5,406 cycles per CPU
second, and 5,960 for all three. A difference of about 12% between two runs
is therefore load, and a smaller change needs more runs to show.

System tests
------------

Every system test runs with the default memory model (200-cycle latency, 10%
ready backpressure, 90% response valid), and none needs a shorter latency. The
expected result of each join comes from ``expect_join``, a pairwise
computation of the join's relational definition in the test file, and the
expected counters from the rules of the Completions section of the
specification.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``sys_regs``
     - Reset value of every global and queue register (``WEIGHT`` 1,
       ``CONFIG`` from the size set). Writes to every read-only register and
       to unmapped addresses have no effect, unmapped addresses read zero,
       address bits [1:0] are ignored, and writes without all four strobes
       are ignored. Field widths and read-as-zero bits of the RW registers,
       sizes outside 1 to 16 ignored, ``CPL_SIZE`` and ``SIZE`` writes that
       clear tail and head, ring registers locked while the engine or queue is
       enabled. ``irq_o`` follows ``IRQ_ENABLE[0]`` and ``CPL_HEAD`` !=
       ``CPL_TAIL``. A read accepted no later than a write to the same
       register returns the old value (40 tries, with AW and W presented
       together).
   * - ``sys_join``
     - Three inner joins end to end on three queues: u64 keys with nulls and
       8-byte results; i32 keys over several pages, forced Rice blocks and
       16-byte results with payload; two key columns (u16 and 3-byte
       ``bytes``, nullable) in other column positions, forced bit-packed
       blocks. Records as a multiset, ``rows_in``, ``rows_out``,
       ``bytes_read``, ``bytes_written``, the per-queue status registers,
       ``CPL_TAIL`` and ``HEAD``, and that no byte past the last record was
       written.
   * - ``sys_wrr``
     - Weights 1, 2, 3, 1, 4, 0, 2, 1 and 3, 5, 6, 2, 8, 3, 4, 1 jobs, all
       queued before the engine is enabled. The completion order must equal
       the order the scheduling rules give from a pointer at queue 0: up to
       ``WEIGHT`` jobs of a queue in a row (zero as one), then the next queue
       with work, and queues that run dry are passed over. Every job's result
       and each queue's ring order and final ``HEAD`` are checked.
   * - ``sys_bad_ring``
     - Queue 5's ring answers DECERR while queues 0, 2 and 7 have two jobs
       each. Queue 5 completes with ``ERR_DESC_FETCH``, tag zero, detail of
       the descriptor address with response 3, is halted and has ``HEAD``
       past the entry. The other queues' jobs all complete correctly and
       stay unhalted. A new entry waits while the queue is halted and runs
       after the clear.
   * - ``sys_cpl_fault``
     - SLVERR on the write of completion slot 1. ``FAULT_STATUS`` (queue,
       response, ring index), ``FAULT_TAG``, ``IRQ_STATUS[1]``,
       ``STATUS[4]`` and ``irq_o`` (with and without ``IRQ_ENABLE[1]``),
       ``CPL_TAIL`` held, the record never appears, the slot is written once.
       Three jobs placed during the fault are not fetched for 4,000 cycles.
       After ``FAULT_CLEAR`` they run and complete in slots 1 to 3, and the
       queue of the lost completion was never halted.
   * - ``sys_abort``
     - Abort of an idle queue and of a queue whose job has not started (both
       without effect). Abort during the build of a 4,000-row table (the
       probe side is never read, another queue's waiting job runs normally),
       during the probe of a 4,000-row table, and while 16,000 result
       records are written: each ends with ``ERR_ABORTED``, a halt and one
       completion, and the queue runs a correct job after the clear. Twelve
       aborts swept from the start of the probe to past the end of a small
       job each yield exactly one completion, either ``ERR_ABORTED`` or OK
       with correct results, and the test prints how many found the job
       finished. Every aborted job's counters follow the rules for a
       stopped job (see below).
   * - ``sys_cpl_full``
     - A ring of four completion slots and five jobs. After three records the
       engine writes nothing more, ``HEAD`` stays at 3, no job runs and the
       fourth job's table is not read. Each move of ``CPL_HEAD`` lets exactly
       one more job through. ``irq_o`` is high while records wait and low
       once the ring is read.
   * - ``sys_race``
     - A second doorbell written 0 to 31 cycles after the descriptor of the
       job before it returned, across the cycle in which ``HEAD`` advances:
       both jobs run once and ``HEAD`` ends at ``TAIL``. Then ``CPL_HEAD``
       written across the cycle in which ``CPL_TAIL`` advances (16 offsets
       around the B response of the completion write): both take effect and
       ``IRQ_STATUS[0]`` stays set for the record left.
   * - ``sys_page_err``
     - One job on each of the eight queues, with SLVERR on every read of queue
       4's probe key stream. Queue 4 ends with ``ERR_READ_RESP`` whose detail
       names a burst that failed, and halts, with the counters of a stopped
       job. The other seven complete with correct results and stay
       unhalted. The same job runs correctly on queue 4 after the clear.
   * - ``sys_desc_checks``
     - 44 descriptors, one per case of checks 1 to 6, including the order of
       the checks and two legal edge cases (an empty scratch region with a
       misaligned base, ``capacity`` equal to the table size). Each failure
       has its code and detail, ``rows_out`` zero, no output write, a halted
       queue, status registers equal to the completion and ``HEAD`` past the
       entry. A descriptor rejected by checks 1 to 5 never has its table
       descriptors read.
   * - ``sys_desc_check6``
     - 27 jobs on the predicate, payload and column conditions of check 6
       and their order: predicate columns beyond the count or of an invalid
       type, payload columns of an invalid type with and without
       ``payload_en``, a stream address fault above and below a row count
       fault, three sorts, and six legal cases (such as an invalid type on a
       column that nothing references). The reference model reads the
       descriptor, predicate block and table descriptors from memory and must
       give the outcome written in the case, and the engine must match the
       model.
       A failure leaves every counter at zero, reads no page, the predicate
       block once and the probe table descriptor only after the build table
       passed, writes nothing and halts the queue. A legal case returns the
       model's records and counters.
   * - ``sys_reset``
     - Three rounds of eight jobs on four queues interrupted by a reset of 3 to
       30 cycles at a random time within a cycle. A register read and a
       register write presented in the first cycle after ``rst_ni`` rises
       complete correctly, registers hold their reset values, and a job on
       fresh rings returns correct results.
   * - ``sys_halt_prefetch``
     - Queue 2 with weight 2 holds jobs A and B, queue 5 jobs C and D. A fails
       (SLVERR on a build page, then in a second round a rejected opcode). C
       and D complete, B does not run while queue 2 is halted and ``HEAD``
       rests at B, and B runs exactly once after the clear.
   * - ``sys_reject_ring``
     - Entries 0 to 6 of queue 1, entry 5 with a misaligned output base.
       Entry 5 completes with ``ERR_ALIGN`` (3), ``HEAD`` moves to 6, entry 6
       waits for the clear and then runs, entry 5 never completes again and
       its tables are never read. The same with an entry whose descriptor
       fetch fails once.

``sys_abort_s21`` runs ``sys_abort`` with a second seed, on which an abort
lands while qae_pagedec has a read request waiting.

The counters of a stopped job are checked by ``check_stop_counters``. The
reference model's ``stop`` gives the finished job's ``rows_in``,
``parts_spilled`` and ``bytes_read`` as upper bounds, and ``check_stop``
holds ``rows_out`` and ``bytes_written`` to the records and strobed bytes
that write watches on the output and scratch regions saw, set before the
job could write.

Seven system tests check rules that the specification settled later. Each
takes its expectation from the reference model (``qae_wrr_model`` for the
scheduler, ``reg_named_mask`` for the named bits of a register, and
``qae_ref_model`` for grace joins and sorts). The four of spills and merges
wait for grace partitioning and sort and are known issues until then.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``sys_wrr_reset``
     - Two jobs of queue 6 (weight 3) leave the pointer there with one grant
       unused. Jobs on queues 6, 7 and 2, placed while the engine is
       disabled, then run 6, 7, 2. After a reset the same placement runs
       2, 6, 7, because reset puts the pointer on queue 0.
   * - ``sys_reserved_bits``
     - Every RW register written with all reserved bits set reads back its
       named fields only, and the named fields of that write take effect.
       Read-only registers read zero in their reserved bits. A queue's
       ``CTRL`` written twenty times with reserved bits while its job runs
       neither aborts the job nor clears a later halt.
   * - ``sys_cpl_order``
     - Queue 3 (weight 4) holds a long job A, then B, then C. B is rejected by
       check 1, or its descriptor fetch fails, while A runs. A's completion
       comes first, B's follows, C waits for the clear. When A itself fails,
       B's prefetch is dropped and B completes once, after the clear.
   * - ``sys_spill_err``
     - One job on every queue, queue 3 with a full outer grace join of 1,500
       build rows at capacity 256. SLVERR on the first burst written to its
       scratch region (a partition write), and in a second round on the
       first burst read from it (a reload). Queue 3 ends with
       ``ERR_WRITE_RESP`` or ``ERR_READ_RESP`` whose detail names the failed
       burst and halts, with the counters of a stopped job. The seven plain
       joins are correct and their queues stay unhalted. After the clear the
       same join is correct on queue 3.
   * - ``sys_run_err``
     - As ``sys_spill_err`` with a sort of 3,000 rows in runs of 256 on queue
       3: SLVERR on a run write, then on a merge read.
   * - ``sys_spill_reset``
     - A reset while a left outer grace join of 4,000 build rows (capacity
       512) writes its partitions, at its first partition burst and then 20
       to 400 cycles later. A register read and write land in the first cycle
       after the reset, every queue reads as reset, and the same join then
       runs correctly.
   * - ``sys_merge_abort``
     - A sort of 20,000 rows in runs of 1,024 is aborted at its first merge
       read while a join waits on another queue. The sort ends with
       ``ERR_ABORTED`` and a halt, the join is correct, and after the clear
       the sort is correct. The same sort is then reset in its merge, with a
       register access in the first cycle after the reset, and runs correctly
       afterwards.
   * - ``sys_part_abort``
     - Left semi, inner, left outer and full outer grace joins of 120 build
       and 100 probe rows at capacity 36, with memory at a fixed 20-cycle
       latency in order. Each join runs once to its end, and the phase starts
       are read from its memory reads (histogram, build scatter, probe
       histogram, probe scatter, reload). The abort bit is then written at
       four points inside each phase, 81 aborts in all. Every stopped job
       ends with ``ERR_ABORTED``, the counters of a stopped job and nothing
       but its finished results in the output region, a join on another queue
       is correct, and the next grace join on the same queue is correct after
       the clear. The test fails when a phase is never reached.
   * - ``sys_part_write_err``
     - Twelve grace joins of 120 to 250 build rows at capacity 16 to 40, over
       six join types, each with SLVERR on one scratch write burst, swept from
       the first burst to the last, with WREADY on 20% of cycles in every
       other round. Two more rounds give SLVERR on the first reload read and
       DECERR on a later one. The checks are those of ``sys_part_abort`` with
       ``ERR_WRITE_RESP`` or ``ERR_READ_RESP`` and the detail naming the
       failed burst.

Environment self-tests
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``env_enc``
     - 145 columns of every type (``bytes`` of 1, 2, 3, 5, 8, 9 and 16 bytes),
       seven value shapes, random page sizes, nulls and forced modes are
       encoded and read back by a separate bit-serial decoder in
       ``tb_qae_enc``, which checks every header field, payload length,
       padding bit and value. For the exact choice it recomputes the cost of
       every option and checks the block's option and bit width. The worked
       example of the specification (1000, 1001, 1003, 1003) costs 40 bits
       bit-packed and 41 bits as Rice with k = 1.
   * - ``env_mem``
     - A random master of its own reads and writes through the memory model
       (its qae_axi unit tests are listed with the unit):
       data and RLAST of every beat, bursts completed out of order and beats
       interleaved, first beat no earlier than the latency, ARREADY high in
       80 to 97% of cycles, partial strobes, W ahead of AW, SLVERR and DECERR
       rules and their counts, no response after a reset, and reports of a
       4 KB crossing, a length of five beats, a wrong size, a FIXED burst and
       an early WLAST.

Cover points
------------

The tests print or check the following, and a test fails where its cover
point is marked as required.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Cover point
     - Test
     - Required
   * - bursts returned out of order, beats of two IDs interleaved
     - ``env_mem``
     - yes
   * - blocks of each mode, width-zero blocks, pages with a bitmap
     - ``env_enc``
     - yes
   * - read accepted in the cycle of a write to the same register
     - ``sys_regs``
     - printed
   * - abort landing after the data path finished
     - ``sys_abort``
     - either outcome is checked
   * - every error code 1 to 12 and 14 reached through the ports
     - ``sys_desc_checks``, ``sys_page_err``, ``sys_abort``
     - yes
   * - ``ERR_SCRATCH_OVERFLOW`` (13) through the ports, for a join and a
       sort
     - ``join_grace_scratch``, ``sort_region``
     - yes, once grace joins and sorts are built
   * - a write error and a read error on scratch memory, an abort and a reset
       in a merge, a reset in a spill
     - ``sys_spill_err``, ``sys_run_err``, ``sys_merge_abort``,
       ``sys_spill_reset``
     - yes, once grace joins and sorts are built

Test plan cover points
~~~~~~~~~~~~~~~~~~~~~~

The cover points of the test plan sit in ``dv/top/qae_cover.svh``, which
``tb_qae_top`` includes, except the spill points (``cp_spill_*``), which sit
in ``dv/tb/qae_cover_spill.svh`` and are included by both ``tb_qae_top`` and
the qae_spill unit testbench ``tb_spill``. A point counts once per source
line and name over every build, so the unit testbench can reach the widths
and Rice parameters that the engine seldom forms. Every point is a named ``cover property``, so
``make coverage`` (Verilator ``--coverage-user``) lists it by name. The file
follows jobs the way firmware and the memory see them. Register writes give
the ring layout, the doorbells and the aborts. A descriptor is read from host
memory when the engine fetches it, and a completion record is read from host
memory one cycle after its write response, because the memory model applies
a write when its response is taken. The completion names the queue and ring
index, which leads back to the descriptor. The page encodings are read from
the page streams of every table of a job that completed without an error, and
the spill encodings from each partition region when its reload starts (the
``add_i`` and ``src_i`` ports of qae_spill). In ``tb_spill`` the spill
encodings are read from each group header as it leaves the packer
(``code_o``), after the testbench has compared the word with its model. Paths, job phases and
backpressure come from the valid, ready and control inputs at unit ports in
``qae_top``.

A join path counts for a job that completed without an error. A job counts
for every path it reached, so a chunked join also counts as grace and
second level. Inner and right outer joins run one round whatever the size of
the probe partition, so they have no segment points.

The figures below come from one coverage build of ``tb_qae_top`` and the
first ten tests that finished on it. The whole suite in a later clean-clone
run (``make test``) hit 393 of the 478 cover points of the RTL and the
testbench. Of the points below, it still missed 75 bit depths and Rice
parameters of spilled blocks, ``cp_err_page_format``, the three read-data
stalls of the page decoder, the spill reload and the sort,
``cp_stall_route_emit`` and the two AXI channels named next. The tests and
exclusions under Closing the cover points were added for them.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Meaning
     - Hit by
   * - ``cp_join_<type>_memory``
     - a join of the type (inner, left, right, full, semi, anti, notin) that ended without an error and never started partitioning
     - 7 of 7, by ``join_outer``, ``join_cap``, ``join_anti``
   * - ``cp_join_<type>_grace``
     - the same join, with a qae_part command during the job
     - 1 of 7, by ``join_spill_codes``. Missed: anti_grace, full_grace, left_grace, notin_grace, right_grace, semi_grace
   * - ``cp_join_<type>_level2``
     - a qae_part command of level 1 during the job
     - 1 of 7, by ``join_spill_codes``. Missed: anti_level2, full_level2, left_level2, notin_level2, right_level2, semi_level2
   * - ``cp_join_<type>_chunked``
     - a chunk build cut at a row (``seek_i`` of qae_grace_route) or a bitmap pass of qae_grace_chunk
     - 0 of 7
   * - ``cp_join_<type>_segments``
     - a bitmap pass with a nonzero ``segment_row_i``, for the five types that keep the probe bitmap
     - 0 of 5. Missed: anti_segments, full_segments, left_segments, notin_segments, semi_segments
   * - ``cp_page_packed``, ``_constant``, ``_rice``
     - a page block of that mode in a table of a job that passed
     - 3 of 3, by ``join_page_codes``, ``join_anti``, ``join_cap``
   * - ``cp_spill_packed``, ``_constant``, ``_rice``
     - a field of a spilled group of that mode, read as its region is reloaded
     - 2 of 3, by ``join_spill_codes``. Missed: constant
   * - ``cp_page_depth_0`` to ``_64``
     - a bit-packed page block of that width
     - 64 of 65, by ``join_page_codes``, ``join_spill_codes``, ``join_cap``. Missed: depth_63
   * - ``cp_spill_depth_0`` to ``_64``
     - a bit-packed spilled field of that width
     - 12 of 65, by ``join_spill_codes``
   * - ``cp_page_rice_k0`` to ``_k63``
     - a Rice page block with that parameter
     - 64 of 64, by ``join_page_codes``, ``join_spill_codes``, ``join_cap``
   * - ``cp_spill_rice_k0`` to ``_k63``
     - a Rice spilled field with that parameter
     - 21 of 64, by ``join_spill_codes``
   * - ``cp_sort_nulls_first``, ``cp_sort_nulls_last``, ``cp_sort_descending``
     - a sort that passed with a nullable key column holding a null, placed first or last, or with a descending key column
     - 0 of 3. Missed: sort_descending, sort_nulls_first, sort_nulls_last
   * - ``cp_topk_0``, ``_1``, ``_in_run``, ``_across_runs``
     - a sort that passed with top-K 0, 1, between 1 and the run size, or above the run size with more rows than K
     - 0 of 4. Missed: topk_0, topk_1, topk_across_runs, topk_in_run
   * - ``cp_sort_runs_64``, ``cp_sort_runs_65``
     - a sort without predicates that passed with exactly 64 or 65 runs
     - 0 of 2. Missed: sort_runs_64, sort_runs_65
   * - ``cp_err_<name>``
     - a completion with that status, for each of the 15 codes
     - 9 of 15, by ``sys_desc_checks``, ``join_cap``, ``join_notin_full``. Missed: aborted, desc_fetch, out_overflow, page_format, scratch_overflow, write_resp
   * - ``cp_abort_<phase>``
     - an abort written within 32 cycles of activity of the phase (tables, build, probe, scan, partition, reload, rungen, merge, output) whose job then reports ``ERR_ABORTED``
     - 0 of 9
   * - ``cp_reset_<phase>``
     - ``rst_ni`` falling within 32 cycles of activity of the phase
     - 1 of 9, by ``sys_reset``
   * - ``cp_reg_read_first_cycle``, ``cp_reg_write_first_cycle``
     - a register read or write presented in the first cycle after reset and completed
     - 2 of 2, by ``sys_reset``, ``join_anti``, ``join_cap``
   * - ``cp_queues_all_busy``
     - every queue holds a placed descriptor without a completion
     - 0 of 1. Missed: queues_all_busy
   * - ``cp_stall_<unit stream>``
     - valid high and ready low on a stream between units, for 28 streams
     - 12 of 28, by ``join_anti``, ``join_cap``, ``join_not_in``
   * - ``cp_stall_axi_<ch>``, ``cp_stall_axil_<ch>``
     - valid high and ready low on each AXI4 and AXI4-Lite channel
     - 8 of 10, by ``join_not_in``, ``join_outer``, ``join_page_codes``. Missed: axi_b, axi_r

Closing the cover points
~~~~~~~~~~~~~~~~~~~~~~~~

The points missed by the whole suite get either a test or an exclusion. The
spill widths and parameters are reached in the unit testbench, where we shape
each group ourselves, and the rest at the top level.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Test
     - What it does and checks
     - Cover points
   * - ``spill_cover_options`` (``tb_spill``)
     - groups drawn until the model's exact choice lands on every bit-packed
       depth from 0 to W, the constant block and every Rice k from 0 to
       W - 3 in each field. Every output word is compared with the model,
       which sums the cost of every option itself, and every partition is
       then reloaded and compared record by record.
     - ``cp_spill_depth_<n>``, ``cp_spill_rice_k<n>`` up to k = 61
   * - ``sys_page_format``
     - eight queues with a join each, where the first block of the first
       probe page of queue 4 has mode 3. That job must end with
       ``ERR_PAGE_FORMAT`` and detail 0x100 (probe, column 0, page 0), with
       the counters of a stopped job, and halt its queue, and the seven
       others must be correct and unhalted.
       After the clear the repaired job must run correctly.
     - ``cp_err_page_format``
   * - ``sys_cpl_head_race``
     - 32 jobs over the eight queues complete while firmware writes
       ``CPL_HEAD`` back to back, mostly rewriting its current value and
       every 16th write moving it past the new records. Every record must
       arrive once, every result must be correct, and ``CPL_TAIL`` must end
       at 32 with the interrupt low.
     - ``regs_cpl_head_meets_tail``
   * - ``sys_overflow_then_error``
     - a join whose output region is one line, so it overflows on its first
       results, with SLVERR on the last 256 bytes of its probe key stream.
       The test checks that the SLVERR range was read, that the completion
       keeps ``ERR_OUT_OVERFLOW`` with ``ROWS_OUT`` equal to the records that
       fit in one line, that nothing was written outside the region and
       that a join on another queue is correct.
     - ``seq_overflow_then_hard``
   * - ``sys_out_backpressure``
     - WREADY on 3% of cycles, first for an inner join with about 15,000
       results, then for a right outer grace join with null build keys,
       whose null rows leave through the grace emitter. Both are compared
       with the reference model.
     - ``Full`` of ``qae_out_lineq``, ``cp_stall_route_emit``

``spill_cover_options`` passed on seed 24 (7,168 records, 11,736 coded words,
every record reloaded) and hit 131 of the 132 spill points, all but
``cp_spill_rice_k63``. On the reduced engine build with coverage counters,
``sys_page_format`` passed and hit ``cp_err_page_format``, and
``sys_cpl_head_race`` passed (11,392 ``CPL_HEAD`` writes over 52,655
cycles) and hit ``regs_cpl_head_meets_tail``. ``sys_out_backpressure``
passed but reached neither ``Full`` of ``qae_out_lineq`` nor
``cp_stall_route_emit``, which stay missed. ``sys_overflow_then_error``
was a known failure that reported ``ROWS_OUT`` 0 after the SLVERR. The
output line that held the 8 records that fit was never written, because
its burst waited for the end of the probe phase and the flush dropped it.
qae_out now closes the burst of the region's last line at once, the test
takes ``ROWS_OUT`` from the reference model and checks the other counters
by the rules for a stopped job, and it passes. A coverage run of that test
alone hit ``seq_overflow_then_hard``.

The exclusions are listed in ``dv/coverage/exclusions.txt``, one a line:
the point's name (or its source file and line, where a name such as
``Full`` belongs to several points), then the reason. The coverage summary
lists an excluded point as ``EXCLUDED`` with its reason instead of
``MISSED``. A bare name that belongs to more than one point fails the run,
and so does an exclusion that names no point in a run of every test. A run
of some tests only (``TESTS``) prints how many exclusions it could not
check, because a point written through a macro is known only from the data
of a build that contains it. An excluded point that a test hits is counted
as hit.

.. list-table:: Exclusions
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
   * - ``cp_stall_pagedec_rd_data``, ``cp_stall_spill_rd_data``
     - ``rd_data_ready_o`` of qae_pagedec and of qae_spill is always high
       (their design notes, Ports)
   * - ``cp_stall_sort_rd_data``
     - qae_sort always takes read data (Sort merge design note, Ports)
   * - ``cp_stall_axi_r``, ``cp_stall_axi_b``
     - RREADY and BREADY stay high once the port is enabled, because every
       read owns its buffer lines before it is issued and every write
       response is taken at once (qae_axi design note)
   * - ``cp_spill_rice_k63``
     - a Rice code with k = 63 takes at least 64 bits per value, so it is
       never cheaper than bit-packing at depth 64, and the exact choice
       gives a tie to bit-packing

Note that ``cp_spill_rice_k62`` is not excluded. With k = 62 a code word
takes 63 bits plus its quotient, one bit less than a bit-packed value of
depth 64, so k = 62 can win when the quotients are small. The engine tests
reach it, while the unit sweep stops at W - 3.

Design review
-------------

.. list-table::
   :header-rows: 1
   :widths: 8 42 50

   * - Row
     - Case
     - Covered by
   * - 1
     - capacity boundary with a younger insert
     - ``join_cap`` (``ERR_TABLE_FULL`` with its row ID), and
       ``join_grace_edges`` for the grace join
   * - 2
     - null keys emitted once under grace outer joins
     - ``join_grace_edges``, ``join_grace_bloom``
   * - 3
     - partition write bandwidth
     - ``perf_part_write``, ``perf_part_write_pages`` (pages of 1 to 4,096
       rows), ``perf_part_write_pages_4096``, ``_4095``, ``_2047`` and
       ``_random_1`` to ``_3`` (a table that fills at 4,096 rows, on pages
       that end on and off a quad boundary), ``perf_part_scatter_spill``
   * - 4
     - reload rate of spilled partitions
     - ``perf_spill_reload``, ``perf_spill_reload_key``,
       ``perf_spill_reload_wide``
   * - 5
     - NaN, -0.0 and +0.0 keys
     - join tests against both oracles
   * - 6
     - bad prefetch on one queue while others run
     - ``sys_bad_ring``, ``sys_page_err``
   * - 7
     - SLVERR on a completion write
     - ``sys_cpl_fault``
   * - 8
     - duplicate stripes use two entries for two rows
     - join tests (capacity)
   * - 9
     - insert rate of one hot key
     - ``make perf``
   * - 10
     - merge node look-ahead
     - qae_merge unit test, and ``perf_merge_rate`` at the top level (known
       issue until sort is built)

.. list-table:: Second review
   :header-rows: 1
   :widths: 8 42 50

   * - Case
     - Change
     - Covered by
   * - 1
     - nine column slots per table
     - join tests with four key columns and a payload
   * - 2
     - a halted queue drops its prefetch
     - ``sys_halt_prefetch``
   * - 3
     - ``HEAD`` moves past a rejected descriptor
     - ``sys_reject_ring``, ``sys_desc_checks``, ``sys_bad_ring``
   * - 4
     - null-key build rows in insert order
     - join tests (right and full outer with null build keys)

Join and performance tests
--------------------------

The join, capacity and performance tests run in the same harness and are
registered in ``dv/top/join/tests.txt``. They compare each result with the
reference model of ``dv/tb/qae_ref_pkg.sv`` and with the sqlite3 and NumPy
oracles of ``dv/oracle``.
