Marias-QAE interface specification
==================================

Marias-QAE runs hash joins and sorts over column tables in host memory. Firmware
writes 64-byte job descriptors into eight rings, rings a doorbell, and later
finds a 64-byte completion record in a shared completion ring. The engine runs
one job at a time on one clock. This document gives everything seen at the
ports and in memory, and it is the reference for the testbench. Where two
requests can meet on one register or resource, the outcome is given here, or
the order is stated to be free.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, 2,780 ps target period
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, released synchronously inside the block
   * - ``s_axil_aw{addr,valid,ready}``
     - in/out
     - 12
     - AXI4-Lite write address (``awprot`` is not used)
   * - ``s_axil_w{data,strb,valid,ready}``
     - in/out
     - 32, 4
     - AXI4-Lite write data
   * - ``s_axil_b{resp,valid,ready}``
     - out/in
     - 2
     - AXI4-Lite write response, always OKAY
   * - ``s_axil_ar{addr,valid,ready}``
     - in/out
     - 12
     - AXI4-Lite read address
   * - ``s_axil_r{data,resp,valid,ready}``
     - out/in
     - 32, 2
     - AXI4-Lite read data, always OKAY
   * - ``m_axi_aw*``
     - out/in
     - 
     - AXI4 write address: ``awid`` (6), ``awaddr`` (48), ``awlen`` (8),
       ``awsize`` (3), ``awburst`` (2), ``awcache`` (4), ``awprot`` (3),
       ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out/in
     - 
     - ``wdata`` (512), ``wstrb`` (64), ``wlast``, ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     - 
     - ``bid`` (6), ``bresp`` (2), ``bvalid``, ``bready``
   * - ``m_axi_ar*``
     - out/in
     - 
     - as ``m_axi_aw*`` with the ``ar`` prefix
   * - ``m_axi_r*``
     - in/out
     - 
     - ``rid`` (6), ``rdata`` (512), ``rresp`` (2), ``rlast``, ``rvalid``,
       ``rready``
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Signal names carry the house suffixes (``s_axil_awaddr_i``,
``m_axi_arvalid_o`` and so on).

The AXI4 master issues INCR bursts of 64-byte beats (``awsize`` = 6) of one to
four beats that never cross a 4 KB boundary, with ``cache`` = 4'b0011 and
``prot`` = 3'b000. Up to 64 reads are outstanding, each with its own ID, so the
memory may return bursts in any order and interleave beats of different IDs.
Writes may also use several IDs. Every address that the engine reads or
writes is derived from a descriptor and lies inside a region that the
descriptor names. The engine never issues exclusive or locked accesses.

The AXI4-Lite slave handles one read and one write at a time. AW and W may
arrive in either order. A write whose strobes are not all set is ignored and
answered with OKAY. Address bits [1:0] are ignored. A read of an unmapped
address returns zero, and a write to it or to a read-only register has no
effect. When a read and a write are accepted in the same cycle, the read
returns the value from before the write.

Clock and reset
---------------

There is one clock and one reset domain, so a reset always resets the whole
block. ``rst_ni`` may be asserted at any time. While it is low and for the two
cycles of the synchronizer after it rises, every ready output of the AXI4-Lite
slave is low and the AXI4 master drives no valid and no ready. No port accepts a
transfer while the logic behind it is in reset. A register access that is
presented in the first cycle after ``rst_ni`` rises waits for the slave and
then completes normally.

Reset returns every register to the value in the tables below, abandons all
outstanding AXI4 transactions, and leaves the contents of the on-chip RAMs
undefined. The engine never depends on RAM contents left from before a reset
or from a previous job. Because AXI4 has no way to cancel a transaction, the
system must reset the interconnect and the memory controller together with the
block.

Registers
---------

Registers are 32 bits wide. Reset values are zero except where given.

A bit that the tables below do not name is reserved. It reads as zero, and
writing it has no effect. The named fields of the same write still take
effect, so firmware may write a register with reserved bits set (for example
0xFFFF_FFFF to ``CPL_BASE_LO``) and read back only the named fields. Bits
that act only when written (``FAULT_CLEAR``, the abort and clear bits of a
queue's ``CTRL``) also read as zero.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x51414531
   * - 0x004
     - ``CONFIG``
     - RO
     - [4:0] log2 of the table entries (15 full, 11 reduced), [8] reduced
       size set, [15:12] number of queues minus one, [31:16] version 0x0100
   * - 0x008
     - ``CTRL``
     - RW
     - [0] enable. While clear, no descriptor is fetched and no job starts. A
       running job still completes.
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] a job is running or its completion is being written, [3:1] its
       queue (zero when [0] is clear), [4] device fault, [5] enable
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - [0] completion, [1] device fault
   * - 0x014
     - ``IRQ_STATUS``
     - RO
     - [0] the completion ring holds unread records, [1] device fault
   * - 0x020
     - ``CPL_BASE_LO``
     - RW
     - completion ring base [31:6], bits [5:0] read as zero
   * - 0x024
     - ``CPL_BASE_HI``
     - RW
     - completion ring base [47:32] in [15:0]
   * - 0x028
     - ``CPL_SIZE``
     - RW
     - [4:0] log2 of the number of entries, 1 to 16
   * - 0x02C
     - ``CPL_TAIL``
     - RO
     - [15:0] index of the next record the engine writes
   * - 0x030
     - ``CPL_HEAD``
     - RW
     - [15:0] index of the next record firmware reads
   * - 0x040
     - ``FAULT_STATUS``
     - RO
     - [0] fault, [3:1] queue, [5:4] AXI response, [31:16] ring index of the
       lost completion
   * - 0x044
     - ``FAULT_TAG``
     - RO
     - tag of the job whose completion was lost
   * - 0x048
     - ``FAULT_CLEAR``
     - WO
     - writing 1 to bit 0 clears the fault

``irq_o`` is high while ``IRQ_ENABLE[0]`` is set and ``CPL_TAIL`` differs from
``CPL_HEAD``, or while ``IRQ_ENABLE[1]`` is set and a device fault is latched.

Writes to ``CPL_BASE_LO``, ``CPL_BASE_HI`` and ``CPL_SIZE`` take effect only
while ``CTRL[0]`` and ``STATUS[0]`` are clear. Otherwise they are ignored. A
write to ``CPL_SIZE`` that takes effect also sets ``CPL_TAIL`` and ``CPL_HEAD``
to zero, and a size outside 1 to 16 is ignored. Indices are taken modulo the
ring size.

Queue registers
~~~~~~~~~~~~~~~

Queue q has its registers at 0x100 + 0x80 * q.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``BASE_LO``
     - RW
     - ring base [31:6], bits [5:0] read as zero
   * - 0x04
     - ``BASE_HI``
     - RW
     - ring base [47:32] in [15:0]
   * - 0x08
     - ``SIZE``
     - RW
     - [4:0] log2 of the number of entries, 1 to 16
   * - 0x0C
     - ``TAIL``
     - RW
     - [15:0] doorbell, the index after the last descriptor written
   * - 0x10
     - ``HEAD``
     - RO
     - [15:0] index of the next descriptor the engine takes
   * - 0x14
     - ``WEIGHT``
     - RW
     - [7:0] jobs per round, reset value 1, zero acts as one
   * - 0x18
     - ``CTRL``
     - RW
     - [0] enable. Writing 1 to [1] aborts the queue's running job. Writing 1
       to [2] clears a halt. Bits [2:1] read as zero.
   * - 0x1C
     - ``QSTATUS``
     - RO
     - [0] halted, [1] running, [2] enabled, [15:8] status code of the last
       completed job
   * - 0x20
     - ``ERR_LO``
     - RO
     - error detail [31:0] of the last completed job
   * - 0x24
     - ``ERR_HI``
     - RO
     - error detail [63:32]
   * - 0x28
     - ``TAG``
     - RO
     - tag of the running job, or of the last completed job
   * - 0x30, 0x34
     - ``ROWS_IN``
     - RO
     - rows read from the input tables, low and high word
   * - 0x38, 0x3C
     - ``ROWS_OUT``
     - RO
     - result records written
   * - 0x40
     - ``PARTS``
     - RO
     - partitions spilled
   * - 0x48, 0x4C
     - ``BYTES_RD``
     - RO
     - bytes read
   * - 0x50, 0x54
     - ``BYTES_WR``
     - RO
     - bytes written

The counters and the error fields are written when a job of the queue
completes and equal the values in its completion record. They do not change
while a job runs.

Firmware reads a 64-bit value (``ERR``, ``ROWS_IN``, ``ROWS_OUT``,
``BYTES_RD`` and ``BYTES_WR``) low word first. A read of a low word also copies
the high word of the same value of the same queue into a holding register. The
next read of that high word returns the copy and empties the register, and any
other read of a high word returns the current value. A later low-word read
replaces the copy, and reads of other registers leave it alone. Reset empties
the register. Two reads, low then high, therefore return one value even when a
completion lands between them. For example, if ``BYTES_RD`` of queue 3 changes
from 0x0_FFFF_FFF0 to 0x1_0000_0040 between the two reads, firmware gets
0xFFFF_FFF0 and 0x0, never 0x1_FFFF_FFF0.

``BASE_LO``, ``BASE_HI`` and ``SIZE`` take effect only while the queue is
disabled and not running. A write to ``SIZE`` that takes effect also sets
``TAIL`` and ``HEAD`` to zero. ``TAIL`` may be written at any time and is taken
modulo the ring size. A queue has work when it is enabled, not halted, and
``HEAD`` differs from ``TAIL``, so a ring of N entries holds at most N - 1
jobs.

Queues and scheduling
---------------------

Descriptor q[i] sits at ring base + 64 * i. Firmware writes the descriptor and
then advances ``TAIL``. The engine reads the descriptor after it has seen the
new tail, so the memory write must be visible before the register write.

Queues are served in weighted round robin. A pointer moves over the queues in
index order. The queue it points at is granted up to ``WEIGHT`` jobs in a row
while it has work, and then the pointer moves to the next queue that has work.
A queue without work is passed over and its unused grants are lost. With every
queue busy, the engine therefore runs ``WEIGHT[0]`` jobs of queue 0, then
``WEIGHT[1]`` jobs of queue 1 and so on. Which queue a job comes from is decided
when its descriptor is fetched, so a doorbell that arrives after that decision
waits for the next one. A change of ``WEIGHT`` takes effect from the next grant
of that queue. When no queue has work, the pointer and its grant count keep
their values. Reset places the pointer at queue 0 with no grants used, so the
first job after a reset comes from the lowest-numbered queue that has work,
whatever the pointer was before.

While a job runs, the engine fetches the next granted descriptor in advance.
This prefetch belongs to its own queue, not to the running job. A fetch error
is charged to the prefetch's queue. An abort or an error of the running job
leaves another queue's prefetch alone. A prefetch is discarded without any
effect on its queue when that queue halts, is disabled, or has its ring
changed before the job starts. The descriptor is then fetched again when the
queue is next granted.

``HEAD`` advances past a descriptor when its job starts, or when the
completion of a descriptor that was rejected or could not be fetched has been
written. A descriptor therefore yields exactly one completion, and firmware
can treat every entry that has a completion as consumed.

Completions of one queue are written in ring order. A prefetched descriptor
can fail its fetch or checks 1 to 5 while an earlier descriptor of the same
queue still runs. Its completion is then written after the running job's
completion, and the queue halts when that completion is written. If the
running job itself ends with an error, the halt discards the prefetch, and the
descriptor is fetched and checked again after the clear, so it still yields
exactly one completion.

A job starts only after its descriptor passed the checks of the next section
and one completion ring slot has been reserved for it. A completion for a
descriptor that failed before its start waits for a free slot that is not
reserved.

Job descriptor
--------------

The descriptor is 64 bytes, read as eight little-endian 64-bit words. Every
address in it must be 64-byte aligned. Reserved fields must be zero and are
not checked.

.. list-table::
   :header-rows: 1
   :widths: 8 12 20 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 3:0
     - ``opcode``
     - 0 inner join, 1 left outer, 2 right outer, 3 full outer, 4 left semi,
       5 left anti, 6 anti with NOT IN semantics, 8 sort
   * - 0
     - 5:4
     - ``fmt``
     - result format (see Results)
   * - 0
     - 6
     - ``bloom``
     - test probe rows against a Bloom filter of the build keys
   * - 0
     - 15:8
     - ``fan_in``
     - sort: runs merged per pass, 2 to 64, zero for 64. Ignored by joins.
   * - 0
     - 31:16
     - ``capacity``
     - join: table entries the job may use, zero for all. Sort: records per
       run, a power of two from 16 to 8,192, zero for 8,192 (1,024 at the
       reduced size)
   * - 0
     - 63:32
     - ``tag``
     - copied to the completion
   * - 1
     - 47:0
     - ``build_table``
     - address of the build table descriptor (the input table of a sort)
   * - 1
     - 63:48
     - ``build_key_col``
     - four 4-bit column indices, key column k in bits [51+4k:48+4k]
   * - 2
     - 47:0
     - ``probe_table``
     - address of the probe table descriptor
   * - 2
     - 63:48
     - ``probe_key_col``
     - four 4-bit column indices
   * - 3
     - 47:0
     - ``out_base``
     - start of the output region
   * - 3
     - 63:48
     - ``key_type``
     - four 4-bit column type codes
   * - 4
     - 31:0
     - ``out_lines``
     - size of the output region in 64-byte lines
   * - 4
     - 63:32
     - ``scratch_lines``
     - size of the scratch region in 64-byte lines
   * - 5
     - 47:0
     - ``scratch_base``
     - start of the scratch region
   * - 5
     - 63:48
     - ``key_width_m1``
     - four 4-bit fields, byte width minus one of a ``bytes`` key column
   * - 6
     - 47:0
     - ``pred_addr``
     - address of the predicate block
   * - 6
     - 51:48
     - ``desc``
     - bit k set sorts key column k descending
   * - 6
     - 55:52
     - ``nulls_last``
     - bit k set places nulls of key column k last
   * - 6
     - 57:56
     - ``key_cols_m1``
     - number of key columns minus one
   * - 6
     - 58
     - ``payload_en``
     - carry a payload column
   * - 6
     - 62:59
     - ``payload_col``
     - payload column of the build table (the input table of a sort)
   * - 7
     - 2:0
     - ``pred_count``
     - number of predicates, 0 to 4
   * - 7
     - 63:32
     - ``topk``
     - sort: write only the first ``topk`` records, zero for all. Must be
       zero for a join.

The join keys compare key column k of the build table (``build_key_col``) with
key column k of the probe table (``probe_key_col``). Both must have type
``key_type[k]``, and for ``bytes`` columns also width ``key_width_m1[k]`` + 1.
The probe side is the left side of the join and the build side the right
side.

Checks
~~~~~~

The engine checks a descriptor in the order below and stops at the first
failure. The job then ends with the error code given and the detail value in
parentheses. Within a check the conditions are tested in the order written,
and when several descriptor words or key columns fail one condition, the
lowest is reported. Checks 1 to 5 run before the job starts.

1. ``opcode`` is not one of the codes above: ``ERR_OPCODE`` (the opcode).
   ``fmt`` is not allowed for the opcode: ``ERR_OPCODE`` (0x100 + ``fmt``).
2. ``pred_count`` is above 4, or ``topk`` is not zero for a join:
   ``ERR_UNSUPPORTED`` (7).
3. ``build_table``, ``probe_table`` (joins), ``out_base``, ``scratch_base``
   when ``scratch_lines`` is not zero, or ``pred_addr`` when ``pred_count`` is
   not zero is not 64-byte aligned: ``ERR_ALIGN`` (the word index).
4. ``out_lines`` is zero: ``ERR_REGION`` (3). For a join, ``capacity``
   exceeds the table size, and for a sort, ``capacity`` is neither zero nor
   a power of two from 16 to 8,192 (1,024 at the reduced size), or
   ``fan_in`` is 1 or above 64: ``ERR_REGION`` (0).
5. A key column has an invalid type: ``ERR_KEY`` (the key column). The key
   columns need more than 16 bytes, null bytes not counted: ``ERR_KEY`` (4). A NOT IN join
   has more than one key column: ``ERR_NOTIN`` (0).
6. The predicate block is read when ``pred_count`` is not zero, and a read
   error ends the job with ``ERR_READ_RESP`` (detail as for code 7). The
   build table descriptor is read next, and then the probe table descriptor
   when the build table passed. For each table the first failing condition of
   this list ends the job, and every detail of the probe table has 256 added.
   A sort reads no probe table.

   * a read error: ``ERR_READ_RESP`` (detail as for code 7)
   * a column count of zero: ``ERR_TABLE_DESC`` (15)
   * a referenced column index (key columns in key order, then the payload
     column when ``payload_en`` is set, then the predicate columns of this
     table in predicate order) not below the column count: ``ERR_TABLE_DESC``
     (that index)
   * a column below the count whose page stream address is not 64-byte
     aligned: ``ERR_TABLE_DESC`` (the lowest such column)
   * a column below the count whose row count differs from the table's:
     ``ERR_TABLE_DESC`` (the lowest such column)
   * a payload column with an invalid type or wider than 8 bytes:
     ``ERR_TABLE_DESC`` (the payload column)
   * a predicate column of this table with an invalid type:
     ``ERR_TABLE_DESC`` (the column of the first such predicate)
   * a key column whose type, or width for a ``bytes`` column, differs from
     the descriptor's: ``ERR_KEY`` (the lowest such key column)
   * for a sort, a key that needs more than 16 bytes once the null bytes of
     its nullable columns are counted: ``ERR_KEY`` (4)
   * for a sort, a scratch region smaller than the sort needs (see Sort):
     ``ERR_SCRATCH_OVERFLOW`` (0). No page has been read and nothing has been
     written at this point.

Predicate block
~~~~~~~~~~~~~~~

The predicate block is 64 bytes of four 16-byte entries at ``pred_addr``,
read once per job and only when ``pred_count`` is not zero. Entries 0 to
``pred_count`` - 1 are used. Entry word 0 holds the column index in [3:0],
the side in [4] (0 for the build or sort input table, 1 for the probe table)
and the operation in [7:5]. Word 1 holds the 64-bit constant. The rest of
the block is reserved.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Op
     - Name
     - A row passes when
   * - 0
     - equal
     - the value is not null and equals the constant
   * - 1
     - not equal
     - the value is not null and differs from the constant
   * - 2
     - less
     - the value is not null and is below the constant
   * - 3
     - less or equal
     - the value is not null and is not above the constant
   * - 4
     - greater
     - the value is not null and is above the constant
   * - 5
     - greater or equal
     - the value is not null and is not below the constant
   * - 6
     - is null
     - the value is null
   * - 7
     - is not null
     - the value is not null

A row of a table survives when every predicate on that table passes, and
the other rows are dropped before key normalization. A comparison with a null
never passes, as in SQL. A predicate may name any column of its table, and it
need not be a key or payload column. Several predicates may name one column.

The constant is read by the type of the column:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Column type
     - Comparison
   * - signed integer
     - the value, sign-extended, against the constant as a signed 64-bit
       number, so ``i8`` < 1000 holds for every non-null value
   * - unsigned integer
     - the value against the constant as an unsigned 64-bit number
   * - ``f64``
     - by the order of the key normalization: -0.0 equals +0.0, every NaN
       equals every other NaN and is above +infinity, and other values compare
       as numbers. The constant is a binary64 bit pattern.
   * - ``bytes``
     - the w bytes as an unsigned big-endian integer against the constant as
       an unsigned 64-bit number. This is the byte-wise comparison of the value
       with the constant written big-endian in w bytes with leading zeros. A
       value longer than 8 bytes whose leading w - 8 bytes are not all zero is
       above every constant.

For example, a ``bytes`` column of width 3 holding "AB" followed by 0x00
compares equal to the constant 0x414200, and a ``u8`` column never equals
0x100. Predicates on the build side drop build rows before they reach the
table, so a dropped build row is not in a right or full outer result, its
key does not count as a NOT IN null, and a build table whose rows are all
dropped is empty for NOT IN. Predicates on the probe side drop probe
rows, which then appear in no result. Each predicate column is read as a
page stream of its own, after the key and payload columns of its table.

Bloom filter
~~~~~~~~~~~~

When ``bloom`` is set in a join, every build row with a non-null key that
passes the predicates sets three bits of a filter of 262,144 bits (16,384 in
the reduced size), and every probe row with a non-null key tests them before
it reaches the table. A probe row that finds one of its bits clear has no
match and is handled as an unmatched probe row at once, so the filter never
changes a result. Build rows set their bits whether or not the table has room
for them. The filter is cleared at the start of every job.

The filter is a blocked Bloom filter. With the hash h of the key (Keys and
hashing), the bits of a row all lie in one 64-bit word, word h[31:20]
(h[31:24] in the reduced size), at bit positions h[5:0], h[11:6] and
h[17:12] of that word. Two or three of the positions may coincide. The second
hash is not used, because a CRC-32C with another initial value over the same
16 bytes is the first hash XOR a constant. At 32,768 build keys the expected
false positive rate is 3.70%, against 3.06% for (1 - e^(-kn/m))^k with k = 3
unconstrained bits.

Tables
------

Table descriptor
~~~~~~~~~~~~~~~~

A table descriptor is 256 bytes: a 16-byte header followed by 15 column
entries of 16 bytes. The engine reads all 256 bytes.

.. list-table::
   :header-rows: 1
   :widths: 16 12 16 56

   * - Bytes
     - Bits
     - Field
     - Meaning
   * - 0-7
     - 31:0
     - ``rows``
     - rows in the table
   * - 0-7
     - 35:32
     - ``num_cols``
     - number of column entries, 1 to 15
   * - 16c+16 word 0
     - 47:0
     - ``addr``
     - start of column c's page stream, 64-byte aligned
   * - 16c+16 word 0
     - 51:48
     - ``col_type``
     - type code
   * - 16c+16 word 0
     - 55:52
     - ``width_m1``
     - byte width minus one, for ``bytes`` columns
   * - 16c+16 word 0
     - 56
     - ``nullable``
     - the column may hold nulls
   * - 16c+16 word 1
     - 31:0
     - ``bytes``
     - length of the page stream in bytes
   * - 16c+16 word 1
     - 63:32
     - ``rows``
     - rows in the column, equal to the table's

.. list-table:: Column types
   :header-rows: 1
   :widths: 10 20 20 50

   * - Code
     - Type
     - Value width W
     - Notes
   * - 0-3
     - ``i8``, ``i16``, ``i32``, ``i64``
     - 8, 16, 32, 64
     - two's complement
   * - 4-7
     - ``u8``, ``u16``, ``u32``, ``u64``
     - 8, 16, 32, 64
     -
   * - 8
     - ``f64``
     - 64
     - IEEE 754 binary64 bit pattern
   * - 9
     - ``bytes``
     - 8, 16, 32, 64 or 128
     - w = ``width_m1`` + 1 bytes, held as an unsigned big-endian integer of
       the smallest width W >= 8w, so the first byte is the most significant.
       The bits above 8w must be zero.

The type alone sets the width of every column that is not ``bytes``. For such
a column, ``width_m1`` in the table descriptor and in the page headers, and
``key_width_m1[k]`` of a key column in the job descriptor, are ignored. They
may hold any value, no check compares them, and they change no result. A
``bytes`` column is checked as stated under Checks and Column pages.

Column pages
~~~~~~~~~~~~

A column's page stream is a sequence of pages laid end to end. Each page
starts on an 8-byte boundary and is a whole number of 64-bit little-endian
words. The page lengths must add up to the stream length exactly, and the page
row counts to the column's rows.

.. list-table:: Page header (two words)
   :header-rows: 1
   :widths: 10 12 18 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 15:0
     - ``magic``
     - 0x5150
   * - 0
     - 19:16
     - ``col_type``
     - must equal the column's
   * - 0
     - 23:20
     - ``width_m1``
     - must equal the column's for ``bytes`` columns
   * - 0
     - 24
     - ``has_nulls``
     - a null bitmap follows the header
   * - 0
     - 47:32
     - ``rows``
     - rows in the page, at least one
   * - 0
     - 63:48
     - ``values``
     - non-null values in the page
   * - 1
     - 31:0
     - ``page_bytes``
     - length of the page including this header
   * - 1
     - 63:32
     - ``first_row``
     - row index of the page's first row within the column

With ``has_nulls`` set, the header is followed by ceil(rows / 64) bitmap words,
in which bit r (bit r mod 64 of word r / 64) is set when row r of the page is
null. ``values`` must equal the number of clear bits among the first ``rows``
bits. Bits of the last bitmap word past ``rows`` are ignored. Without a
bitmap, ``values`` must equal ``rows``, and a column that is not nullable must
have no page with a bitmap. The blocks follow, ceil(values / 16) of them,
holding the non-null values in row order. Every block but the last holds 16
values.

Block coding
~~~~~~~~~~~~

Pages and spilled partitions share one block coding. A block is a header word
followed by ``payload_words`` words. The payload is a bit stream that starts at
bit 0 of its first word and fills each word from bit 0 upward. Unused bits at
its end are zero.

.. list-table:: Block header
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``mode``
     - 0 bit-packed, 1 constant, 2 DPCM plus Rice, 3 invalid
   * - 9:2
     - ``param``
     - bit width b of a bit-packed block, Rice parameter k of a Rice block
   * - 13:10
     - ``count_m1``
     - values in the block minus one
   * - 31:16
     - ``payload_words``
     - payload length in 64-bit words

Let n be the number of values v[0] to v[n-1] of width W. A signed value is
mapped to ``zz(v) = (v << 1) xor (v >> (W - 1))`` in W bits, with an
arithmetic right shift, and other values map to themselves.

* Bit-packed: the payload holds the n mapped values, b bits each, with
  b <= W. A block of width zero has no payload and holds n zero values.
* Constant: the payload holds v[0] in W bits, and every value equals it.
  Needs W <= 64.
* DPCM plus Rice: the payload holds v[0] in W bits, followed by a code word for
  each i from 1 to n - 1. With d = (v[i] - v[i-1]) mod 2^W taken as a signed
  W-bit number, m = zz(d) and q = m >> k, the code word is q zero bits, a one
  bit, and then the k low bits of m starting with bit 0. It needs W <= 64,
  k < W and q <= 16.

``payload_words`` must equal the number of payload bits rounded up to whole
words. A decoder reports a page format error for mode 3, a width or parameter
out of range, a quotient above 16, a block whose count disagrees with its place
in the page, or a payload length that disagrees with its contents.

An encoder chooses the option exactly. The options are numbered bit-packed 0,
constant 1 and Rice with parameter k as 2 + k. The cost of an option is its
payload length in bits: n * D for bit-packed, where D is the bit depth of the
OR of the mapped values (the position of its highest set bit plus one, zero
when all are zero), W for constant when all values are equal, and W plus the
sum of q + 1 + k over the code words for Rice when every q is at most 16. The
encoder takes the option of least cost, and of those the lowest number. The
decoder accepts any legal block, whichever option it uses.

For example, the values 1000, 1001, 1003, 1003 of type ``u32`` cost 40 bits
bit-packed (D = 10), are not constant, and cost 32 + 3 * (0 + 1 + 1) + 3 = 41
bits as Rice with k = 1 (mapped differences 2, 4, 0). Bit-packed wins.

Spilled partitions
~~~~~~~~~~~~~~~~~~

A spilled partition is a region of the job's scratch area that holds coded
groups back to back, starting at the region's first byte. A group holds 1 to
16 records of one partition. Each record is split into four fields, and each
field of the group is coded as one block by the rules of Block coding above.

.. list-table:: Fields of a spilled record
   :header-rows: 1
   :widths: 12 28 10 50

   * - Field
     - Contents
     - W
     - Note
   * - 0
     - key bits [127:64]
     - 64
     - normalized key bytes 0 to 7
   * - 1
     - key bits [63:0]
     - 64
     - normalized key bytes 8 to 15
   * - 2
     - row ID
     - 32
     -
   * - 3
     - payload
     - 64
     -

A group is one header word followed by the payloads of the four blocks in
field order. Every block payload is padded with zero bits to whole words, so
each block starts on a word boundary. Hashes are not stored, because reload
computes them again, and null keys are never spilled.

.. list-table:: Group header
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``count_m1``
     - records in the group minus one
   * - 4 + 14f + 1 : 4 + 14f
     - ``mode[f]``
     - block coding of field f: 0 bit-packed, 1 constant, 2 DPCM plus Rice,
       3 invalid
   * - 4 + 14f + 8 : 4 + 14f + 2
     - ``param[f]``
     - bit width b of a bit-packed block, Rice parameter k of a Rice block,
       zero for a constant block
   * - 4 + 14f + 13 : 4 + 14f + 9
     - ``words[f]``
     - payload words of block f
   * - 63:60
     - reserved
     - zero

The group header replaces the four block header words of a page. Field
values are unsigned, so only Rice differences are mapped by ``zz``. The
encoder always makes the exact choice of Block coding, with the bit-packed
width b equal to the bit depth D. A decoder accepts any legal group.

Because bit-packing at the full width is always an option, a group of n
records takes at most 1 + 3n + ceil(n / 2) words, which is 57 words for 16
records. A region that is
sized at 57 words for every 16 records, rounded up to whole groups, never
overflows.

For example, the records (key 0x0000_0000_0000_0007 in bytes 0 to 7 and
zero after, row ID 100, payload 5) and (key 0x0000_0000_0000_0009, row ID 101,
payload 5) form a group of 4 words. Field 0 is bit-packed at b = 4 (8 bits,
one word), field 1 is bit-packed at b = 0 (no payload), field 2 is bit-packed
at b = 7 (14 bits against 35 for the best Rice option, one word) and field 3
is bit-packed at b = 3 (6 bits against 64 for constant, one word).

A reload names the region by its address, its length in 64-byte lines and
its record count. The decoder reads the lines in order, decodes groups until
the record count is reached and ignores the rest of the last line. A group
with mode 3, a width or parameter out of range, a bit-packed or constant
block whose ``words`` disagrees with its contents, a nonzero reserved field,
more records than are left, or an end beyond the region is a format error.

Keys and hashing
----------------

A key is one to four columns, normalized into 16 bytes in which a plain byte
comparison gives the SQL order. Each column contributes its bytes in key
column order from byte 0, and unused bytes are zero. Byte 0 is the most
significant byte of the 128-bit key.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Type
     - Normalized bytes
   * - signed integer
     - the value big-endian in W / 8 bytes with the sign bit inverted
   * - unsigned integer
     - the value big-endian in W / 8 bytes
   * - ``f64``
     - -0.0 becomes +0.0 and every NaN becomes 0x7FF8000000000000. Then the
       sign bit is inverted for a non-negative value and every bit is
       inverted for a negative one, and the result is written big-endian in
       8 bytes. NaN equals itself and orders above +infinity.
   * - ``bytes``
     - the w bytes as stored

For a sort, a descending column has its value bytes inverted, and every key
column that is nullable in its table is preceded by a null byte. The null byte
is 0x00 for a null and 0x01 for a value when nulls come first, and 0x01 for a
null and 0x00 for a value when ``nulls_last`` is set. The value bytes of a null
are zero before any inversion. The null bytes count toward the 16 bytes.
A null in a sort key column does not make the record a null key. The record
is sorted like any other by its key bytes, so its null byte places it before
or after the values of that column and later key columns and the row ID
order it among equal bytes. No sort row is dropped or emitted apart. A key
column that is not nullable has no null byte.

For a join, direction and null placement do not apply. A row whose key has a
null in any column has its key-null flag set, its key bytes zero, and never
compares equal to anything.

The hash is the CRC-32C (Castagnoli, reflected, polynomial 0x82F63B78,
initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF) of the 16 key bytes from byte
0. The standard check value of the nine ASCII bytes "123456789" is 0xE3069283.
Hash bits [13:0] select the directory bucket at full size ([9:0] in the
reduced set), and partition level L uses bits [31-6L:26-6L].

Joins
-----

The build table is loaded into the hash table first, and the probe table is
then streamed against it. Row IDs are the row's position in its table. A
result record pairs a probe row ID with a build row ID, and 0xFFFFFFFF stands
for the missing side.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Join
     - Result multiset
   * - inner
     - one record per pair of probe and build rows with equal non-null keys
   * - left outer
     - inner, plus (probe, null) for every probe row without a match,
       including probe rows with a null key
   * - right outer
     - inner, plus (null, build) for every build row without a match,
       including build rows with a null key
   * - full outer
     - the union of left and right outer
   * - left semi
     - every probe row with at least one match, once
   * - left anti
     - every probe row without a match, including probe rows with a null key
   * - NOT IN
     - no rows when the build table has a row with a null key. Otherwise
       every probe row when the build table is empty, and every probe row
       with a non-null key and no match when it is not. The probe table is
       not read when the build table holds a null key.

NaN is a value and not a null under every join type, and -0.0 equals +0.0.
The order of result records in the output region is free. The result of a job
is a multiset.

Results
~~~~~~~

Records are written from ``out_base`` upward without gaps, record i at
``out_base`` + i * size, and no byte after the last record is written.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Operation
     - ``fmt``
     - Record
   * - joins except semi and anti
     - 0
     - 8 bytes: probe row ID in bytes 0-3, build row ID in bytes 4-7
   * - joins except semi and anti
     - 1
     - 16 bytes: as format 0, then the build payload in bytes 8-15, zero for
       a null build row
   * - semi, anti, NOT IN
     - 0
     - 4 bytes: probe row ID
   * - sort
     - 0, 1, 2
     - 32-byte records, 16-byte (row ID, reserved, payload) pairs, or 4-byte
       row IDs, in sort order (see Sort)

The payload is the raw value of the payload column, zero-extended to 64 bits,
and zero when the column is null or ``payload_en`` is clear. Row IDs and
payloads are little-endian. When the results do not fit in ``out_lines`` * 64
bytes, the engine writes as many whole records as fit, writes nothing outside
the region, and ends the job with ``ERR_OUT_OVERFLOW``. The data path still
runs to its end, so every whole record that fits is written, and ``ROWS_OUT``
counts the records written. A later error stops the job by the error sequence
but keeps ``ERR_OUT_OVERFLOW``.

Table capacity
~~~~~~~~~~~~~~

The table holds ``capacity`` entries (all of them when zero), handed out in
build order. A distinct key takes one entry. Its further rows fill duplicate
stripes of one, two and then four entries, and a stripe is allocated whole when
the previous one is full, so a key with n rows takes n entries rounded up to
1, 2, 4, 8, 12, 16 and so on. At the top of the table a stripe is cut to the
entries left, so one key can fill every entry. The table is full when a build
row needs a new key entry or a new stripe and no entry is free. Build rows are
inserted in input order, and the first row that finds the table full marks an
exact boundary: every row before it is in the table and no row after it is.
Null-key build rows keep their place in that order. Under a right or full
outer join, a null-key build row before the boundary is emitted by the build.

When the table fills and ``scratch_lines`` is not zero, the join continues as
a grace join, and its result is that of a table without a capacity limit. The
build side and then the probe table are split into 64 partitions by hash bits
[31:26] and written to the scratch region in the format of Spilled partitions
above. Pairs of partitions with the same number are then joined in the table,
several neighbouring pairs at a time when their build rows fit together, so the
results of a grace join come in partition order and not in probe order. A
build partition that fills the table on its own is split once more into 64
partitions by hash bits [25:20]. A pair that cannot give a result is not
joined. That is a pair without probe records unless the join is a right or
full outer join, or a pair without build records under an inner, semi or right
outer join. Its build partition is then never reloaded, so it is not split
even when it would fill the table. A build partition that still does not fit at
that second level is joined in chunks. Each chunk is the next run of its build
rows that fills the table. Results are those of the whole partition, whatever
the sizes of its two sides: every matching pair once, an unmatched build row
once, and a semi, anti, NOT IN or unmatched outer probe row once. The engine
keeps a match bit for 32,768 probe rows at a time (512 at the reduced size),
so a larger probe partition is joined in segments of that many rows, each
against every chunk again. This changes only the time taken and
``bytes_read``.

Null-key rows and probe rows rejected by the Bloom filter are never written to
scratch memory. A null-key build row from the boundary onward is emitted under
a right or full outer join when the build table is partitioned, and null-key
and rejected probe rows are emitted as unmatched rows, as their join type
says, when the probe table is partitioned.

A NOT IN join with a null build key anywhere in the build table has no
result rows, so the engine ends the job without an error as soon as it has
seen the null key. It never reads the probe table and writes nothing, neither
to the output region nor to scratch memory. A null-key row before the
boundary row is seen by the build, and the job then ends when the build phase
has read the whole build table. A null-key row from the boundary row onward
is not inserted, so the engine starts to partition the build side and sees
the null key in the histogram pass, which reads the whole build table once
more. The job then ends at the end of that pass, before any partition region
is placed.

The regions of one side take at most 28 bytes per record plus 12 bytes for
every started group of 16 records of a partition, each partition rounded up to
256 bytes, and the probe regions follow the build regions. When they do not
fit in ``scratch_lines`` * 64 bytes, the job ends with
``ERR_SCRATCH_OVERFLOW`` before the side is written. When ``scratch_lines``
is zero, a full table ends the job with ``ERR_TABLE_FULL`` and the row ID of
the first row that did not fit as its detail. The full table is reported when
the build phase has finished, so a page format error in the build table after
the boundary row is reported instead. The full table also takes precedence
over a null build key, so a NOT IN join without scratch memory whose table
fills ends with ``ERR_TABLE_FULL`` wherever its null key lies.

Sort
----

A sort reads one input table through the build table fields of the
descriptor (``build_table``, ``build_key_col`` and the payload column), keeps
the rows that pass the predicates, and writes them to the output region
ordered by their normalized key, byte 0 first, and then by row ID. Equal keys
therefore keep their input order, and no two records tie. Direction, null
placement, -0.0 and NaN follow the key rules of Keys and hashing.

The engine sorts in runs. Rows are gathered into runs of ``capacity``
records (the run size), each run is sorted and written to the scratch region
as 32-byte sort records, and the runs are then merged, up to ``fan_in`` at a
time. Run r is written at ``scratch_base`` + 32 * r * run size, and the last
run holds what is left.

.. list-table:: Sort record in scratch memory and in output format 0
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Field
   * - 0-15
     - normalized key, byte 0 first
   * - 16-19
     - row ID
   * - 20-23
     - reserved, zero
   * - 24-31
     - payload

When there are more runs than ``fan_in``, extra merge passes run first. A
pass merges each group of ``fan_in`` consecutive runs (the last group may be
shorter) into one run and writes it to the other half of the scratch region,
and the next pass reads that half. The first half starts at
``scratch_base`` and the second at ``scratch_base`` + 64 * floor(
``scratch_lines`` / 2). Run generation writes the first half, the first extra
pass the second half, the next pass the first half again, and so on. Group g
of a pass whose input runs start every S records is written at the start of
its half + 32 * g * ``fan_in`` * S, so the output runs of a pass start every
``fan_in`` * S records. The passes end when at most ``fan_in`` runs remain,
and the final merge writes the output region in the format of ``fmt``.

For example, 100,000 rows with a run size of 8,192 and a fan-in of 4 make 13
runs. The first pass writes four runs (of 32,768, 32,768, 32,768 and 1,696
records) to the second half, starting every 32,768 records, and the final
merge reads those four runs.

The scratch region must hold the runs. Let rows be the row count of the input
table descriptor (before predicates) and R = ceil(rows / run size). The job
needs rows * 32 bytes, rounded up to whole 64-byte lines, when R is at most
``fan_in``, and twice that otherwise. A smaller region ends the job with
``ERR_SCRATCH_OVERFLOW`` before any page is read (check 6). A merge pass
starts only after every write of the run generation or of the pass before
has its response.

With ``topk`` not zero the output holds the first min(``topk``, n) of the n
sorted records. Every run written, by run generation or by an extra pass,
keeps at most ``topk`` records, and the final merge stops after ``topk``
records.

The reduced size merges at most 8 runs per pass, so a ``fan_in`` of zero or
above 8 is taken as 8 there, in the merge and in the scratch need alike. The
run size must be at most 1,024, and a ``capacity`` of zero is taken as 1,024
there.

An SLVERR or DECERR on a run write or on a read of a run ends the job with
``ERR_WRITE_RESP`` or ``ERR_READ_RESP`` by the error sequence, and an abort
stops the job in any phase, a merge pass included.

Completions
-----------

Completion ring
~~~~~~~~~~~~~~~

All queues share one completion ring of 64-byte records at ``CPL_BASE`` + 64 *
i. The engine writes a record at ``CPL_TAIL`` and then advances ``CPL_TAIL``,
after the record's write response has returned. Firmware reads records up to
``CPL_TAIL`` and writes ``CPL_HEAD`` past them. The ring is full when
``CPL_TAIL`` + 1 equals ``CPL_HEAD`` modulo the size. A job's completion is
written only after every output write of the job has been acknowledged.

.. list-table:: Completion record (eight words)
   :header-rows: 1
   :widths: 8 10 22 60

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 31:0
     - ``tag``
     - from the descriptor, zero when the descriptor could not be read
   * - 0
     - 34:32
     - ``queue``
     - queue number
   * - 0
     - 47:40
     - ``status``
     - zero, or the error code that ended the job
   * - 0
     - 63:48
     - ``ring_index``
     - index of the descriptor in its ring
   * - 1
     - 63:0
     - ``err_detail``
     - detail of the error
   * - 2
     - 63:0
     - ``rows_in``
     - rows read from the input tables
   * - 3
     - 63:0
     - ``rows_out``
     - result records written
   * - 4
     - 31:0
     - ``parts_spilled``
     - partitions written to scratch memory
   * - 5
     - 63:0
     - ``bytes_read``
     - bytes read by the job's data path
   * - 6
     - 63:0
     - ``bytes_written``
     - bytes written by the job's data path
   * - 7
     - 63:0
     - reserved
     - zero

``rows_in`` counts every row decoded from an input table, before any
predicate, summed over both tables of a join. The probe table is not counted
when it is not read (NOT IN with a null build key). ``rows_out`` counts the
records written, so it already reflects predicates and the Bloom filter.
``parts_spilled`` counts the build partitions of a grace join, over both
levels, that received at least one record, and it is zero for any other job.
The data path reads one page stream per column use: the key columns in key
order, then the payload column of the build table when ``payload_en`` is set,
whatever the format, then one stream per predicate on the table in predicate
order. A column that serves twice, such as a key column that is also the
payload column or the column of a predicate, is read twice. Each stream is read
as the 64-byte lines that cover it, each once, and ``bytes_read`` is the sum of
those lines over the column uses. There is one exception. The engine keeps only
the first 64 bitmap words (4,096 rows) of a page's null bitmap on chip, so the
lines that hold bitmap words 64 and up of a longer nullable page are read a
second time and counted again. Descriptor, table descriptor and completion
traffic is not counted. ``bytes_written`` is ``rows_out`` times the record
size.

A grace join reads its tables more than once. ``rows_in`` still counts each
row of each table once, while ``bytes_read`` counts every line read, including
every second read of a table and every reload of a partition, and
``bytes_written`` adds every strobed byte written to scratch memory. The order
in which partitions are written and reloaded is the engine's own, so the
scratch share is not given exactly: ``bytes_written`` minus ``rows_out`` times
the record size is a positive multiple of 64 and at most 64 *
``scratch_lines``, and ``bytes_read`` is at least the figure of the same join
without a capacity limit.

A NOT IN join that ends at a null build key has exact counters, even when
its table filled. ``rows_in`` is the row count of the build table, and
``rows_out``, ``parts_spilled`` and ``bytes_written`` are zero. ``bytes_read``
is the build table's lines by the rule above, counted once when the build
phase saw the null key and twice when the histogram pass saw it, because that
pass reads the same column uses again.

A sort counts its scratch traffic as well. ``rows_in`` is the row count of
the input table, before predicates. ``bytes_written`` is the output bytes plus
32 bytes for every record written to a run, by run generation and by every
extra pass. ``bytes_read`` is the input table lines by the rule above plus,
when ``topk`` is zero, every 64-byte line of every run that a merge pass
reads, once per pass (a run of n records has ceil(n / 2) lines). With
``topk`` set the final merge can stop in the middle of a run, so
``bytes_read`` is then only bounded below by the input table lines.

Counters after an error
~~~~~~~~~~~~~~~~~~~~~~~

A job that ends with an error reports the work it had done when it ended, so
firmware can tell how many records at ``out_base`` it may use and how much
memory traffic the job caused. An error found before the first page read
leaves every counter at zero. An output overflow lets the data path run to its
end, so its counters are those of the finished job apart from the records that
did not fit. Every other error, and an abort, stops the job by the error
sequence of Errors below, and its counters then hold what was done before the
stop.

In the table, *finished* is the value that the rules above give for the same
job run to its end with an output region large enough for every result and,
after ``ERR_TABLE_FULL``, a table large enough for the build side. The
*stop* is the point at which the engine stops issuing requests for the job.

.. list-table::
   :header-rows: 1
   :widths: 19 12 15 13 14 13 14

   * - Ending
     - ``rows_in``
     - ``rows_out``
     - ``parts_spilled``
     - ``bytes_read``
     - ``bytes_written``
     - ``status`` and ``err_detail``
   * - ``OK``
     - finished
     - finished
     - finished
     - finished
     - finished
     - 0 and 0
   * - rejected before the start (checks 1 to 5, ``ERR_DESC_FETCH``)
     - 0
     - 0
     - 0
     - 0
     - 0
     - the code and detail of the check
   * - failed check 6 (predicate block, table descriptors, scratch region of
       a sort)
     - 0
     - 0
     - 0
     - 0
     - 0
     - the code and detail of the check
   * - ``ERR_OUT_OVERFLOW`` with no later error
     - finished
     - the records that fit, ``out_lines`` * 64 / record size
     - finished
     - finished
     - finished, with ``rows_out`` as given here
     - ``ERR_OUT_OVERFLOW`` and 0
   * - a stop (``ERR_PAGE_FORMAT``, ``ERR_READ_RESP``, ``ERR_WRITE_RESP``,
       ``ERR_TABLE_FULL``, ``ERR_SCRATCH_OVERFLOW`` of a grace join,
       ``ERR_ABORTED``)
     - rows decoded before the stop
     - records written
     - non-empty build partitions found before the stop
     - lines delivered to the data path before the stop
     - bytes written
     - the first error
   * - an output overflow and then a stop
     - as for a stop
     - records written
     - as for a stop
     - as for a stop
     - bytes written
     - ``ERR_OUT_OVERFLOW`` and 0

*Records written* counts the whole records that the job's write bursts
carried into the output region, and *bytes written* counts every strobed byte
of every write burst of the job's data path, to the output region and to
scratch memory. Both count a burst whatever its write response, so they are
known exactly from the write traffic. Records never straddle a line, so the
records written after an overflow and a stop are at most the records that
fit. The engine writes the last line of the output region as soon as it is
complete, without waiting for the end of the phase, so a stop that comes
well after the overflow finds every record that fits written.

The other three counters of a stop depend on how far the job had got, which
memory timing decides. Each follows the rules above up to the stop and is
bounded by its finished value: ``rows_in`` counts each decoded row of the
first read of a table once, ``parts_spilled`` the build partitions that the
engine had found to hold a record, and ``bytes_read`` 64 bytes for each line of
read data that the data path took before the stop. Lines that arrive after
the stop are discarded and not counted. ``bytes_read`` is a multiple of 64
and never exceeds 64 bytes for every data-path line that the job requested.

The first error is the one that the engine saw first (Errors below), and
an abort after an error keeps it. The queue status registers take the same
values as the completion record. For example,
a join with ``out_lines`` = 1 and 8-byte records that overflows on its ninth
result and then meets an SLVERR on its last probe page reports
``ERR_OUT_OVERFLOW`` with ``rows_out`` 8 and ``bytes_written`` 64, while
its ``rows_in`` and ``bytes_read`` are at most those of the finished join.

Errors
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Name
     - Cause and detail
   * - 0
     - ``OK``
     - 
   * - 1
     - ``ERR_OPCODE``
     - unknown opcode or format
   * - 2
     - ``ERR_KEY``
     - invalid key column type, key too wide, or key column type mismatch
   * - 3
     - ``ERR_NOTIN``
     - NOT IN with more than one key column
   * - 4
     - ``ERR_ALIGN``
     - misaligned address, detail is the descriptor word
   * - 5
     - ``ERR_REGION``
     - empty output region, or a capacity, run size or fan-in out of range
   * - 6
     - ``ERR_UNSUPPORTED``
     - a feature that is not built yet
   * - 7
     - ``ERR_DESC_FETCH``
     - SLVERR or DECERR reading the job descriptor. Detail: address in [47:0],
       response in [49:48].
   * - 8
     - ``ERR_TABLE_DESC``
     - invalid table descriptor
   * - 9
     - ``ERR_PAGE_FORMAT``
     - malformed page or block. Detail: column index in [3:0], 1 in [8] for
       the probe table, page number within the column in [47:16].
   * - 10
     - ``ERR_READ_RESP``
     - SLVERR or DECERR on a data or table descriptor read, detail as for
       code 7
   * - 11
     - ``ERR_WRITE_RESP``
     - SLVERR or DECERR on an output or scratch write, detail as for code 7
   * - 12
     - ``ERR_OUT_OVERFLOW``
     - results do not fit in the output region
   * - 13
     - ``ERR_SCRATCH_OVERFLOW``
     - the partition regions of a grace join or the runs of a sort do not fit
       in the scratch region
   * - 14
     - ``ERR_ABORTED``
     - aborted by firmware
   * - 15
     - ``ERR_TABLE_FULL``
     - the build side does not fit in the table and ``scratch_lines`` is
       zero. Detail is the row ID of the first row that did not fit.

Any error ends its job. The engine stops issuing requests for the job, waits
for every outstanding AXI4 transaction of the job and discards its read data,
empties the data path, writes the completion with the first error and its
detail, and halts the queue. A halted queue is not granted until firmware
writes its clear bit. The table and all other job state are cleared at the
start of every job, so the other queues see nothing of a failed job.

An error on a completion write is a device fault, not a job error. The record
is lost and ``CPL_TAIL`` does not advance. ``FAULT_STATUS`` and ``FAULT_TAG``
latch the queue, response, ring index and tag, ``IRQ_STATUS[1]`` is set, and
no job starts and no descriptor is fetched until firmware writes
``FAULT_CLEAR``. The write is never retried. While a fault is latched no
completion is written, and a job that ends meanwhile keeps its record until
the clear. The queue status registers still take the lost record, an error
status in it still halts the queue, and ``HEAD`` still advances past a
rejected descriptor whose completion was lost. ``FAULT_CLEAR`` clears
``FAULT_STATUS[0]``, and the other fields keep their values until the next
fault.

Abort
~~~~~

Writing the abort bit of a queue whose job is running ends that job with
``ERR_ABORTED`` by the error sequence above, unless the job has already
finished its data path and issued its completion write, in which case the
abort has no effect. Either way the job gets exactly one completion. An abort
of a queue without a running job has no effect. An abort never touches another
queue's job or prefetch. When the job has already failed, its first error is
kept.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - ``TAIL`` write in the cycle ``HEAD`` advances
     - Both take effect. The queue has work when the new ``HEAD`` differs
       from the new ``TAIL``.
   * - ``CPL_HEAD`` write in the cycle ``CPL_TAIL`` advances
     - Both take effect.
   * - abort and the job's completion
     - exactly one completion, as described under Abort
   * - abort and another queue's prefetch
     - the prefetch is unaffected
   * - halt, disable or ring change of a queue and its own prefetch
     - the prefetch is discarded and ``HEAD`` is unchanged
   * - clear of a halt while the queue's completion is pending
     - the clear takes effect when it is written. Firmware clears a halt
       after reading the completion that reported it.
   * - two build rows with one key
     - both are in the table. The order of duplicate rows within a key is
       free. The entries they take depend only on the build order.
   * - clear of a halt in the cycle the halt is set
     - the halt stays set
   * - ``TAIL`` written back onto ``HEAD`` while the descriptor at ``HEAD``
       waits to start
     - the descriptor is discarded and ``HEAD`` is unchanged
   * - several job errors detected in the same cycle
     - which of them is reported is free
   * - a register read and write in the same cycle
     - the read returns the value before the write
   * - result records of one job
     - the order in the output region is free
