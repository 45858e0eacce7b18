qae_keynorm design note
=======================

qae_keynorm turns the key columns of each row into the 16-byte normalized key
of the interface specification (Keys and hashing), adds the two CRC-32C hashes
and the payload, and passes the rows on as key records. It takes four rows per
beat and one beat per cycle. A beat goes through three stages, which are
normalization, the chunk CRCs and the hash sum. Lane valid bits, row IDs and
eos pass through unchanged, so every row beat gives exactly one key beat.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``qae_keynorm``
     - Layout registers, normalization of the four lanes, payload selection,
       stage registers and flow control.
   * - ``qae_keynorm_crc``
     - CRC-32C of a fixed number of bytes in two stages. One instance per
       lane.
   * - ``qae_keynorm_pkg``
     - Layout and record types, and the constant functions that build the
       CRC matrices.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Description
   * - ``cfg_i``
     - in
     - Key layout (``keynorm_cfg_t``). It must be stable from one cycle before
       the first row of a phase to the end of the phase.
   * - ``row_valid_i``, ``row_ready_o``, ``row_i``
     - in/out
     - Row beats (``row_beat_t``). Key column k is in slot k and the payload
       in slot ``key_cols_m1`` + 1.
   * - ``key_valid_o``, ``key_ready_i``, ``key_o``
     - out/in
     - Key beats (``key_beat_t``), three cycles after the row beat when
       nothing stalls.

Key layout
----------

Where a column lands in the key depends only on the configuration, so we
work it out from ``cfg_i`` in one block of logic and keep it in layout
registers. For each key column they hold the value width in bytes, the sign
bit to flip, whether it is inverted, whether a null byte comes first and
which key byte holds it, and the left shift that moves the value bytes from
the low end of the slot to their place. The shift is 16 minus the end of the
column in the key, where the end is the running sum of the widths and null
bytes of the columns so far. The layout registers follow ``cfg_i`` one cycle
behind, so a row never waits on that sum.

For example, a sort key of a nullable ``i32`` and a ``u16`` puts the null byte
of column 0 in key byte 0, its value in bytes 1 to 4 (shift 11) and the
``u16`` in bytes 5 and 6 (shift 9). Bytes 7 to 15 stay zero.

Normalization
-------------

Each column starts from the raw value in the low bytes of its slot. A signed
integer has its sign bit flipped, an ``f64`` goes through the NaN and
negative zero rules and then the sign flip or full inversion, and the result
is masked to the column width. In sort mode a null value becomes zero and a
descending column is then inverted within its width. The value is shifted to
its place, and because a null byte is either 0x00 or 0x01, only its low bit
is set where needed. The four columns are ORed into the key.

``key_null`` is set when any key column of the row is null. In join mode the
key bytes of such a row are cleared. In sort mode the flag is set as well,
but the key keeps its bytes because the null bytes order the row.

A column that does not fit in the 16 bytes is left out of the key and the
``KeyFits`` assertion fails. qae_cmd rejects such descriptors before a job
starts.

The payload is the low 64 bits of the payload slot when ``payload_en`` is set
and that slot is not null, and zero otherwise.

Hashing
-------

The CRC register is linear in the data, so the hash splits into a part that
depends on the key and a constant from the seed. The first CRC stage takes
each four-byte chunk of the key through a constant 32 x 32 matrix to the
register value that chunk would leave from a zero register. The second stage
moves chunk j past the 12 - 4j key bytes that follow it with another constant
matrix (the effect of that many zero bytes), XORs the four results and adds
the seed moved past 16 zero bytes and the final XOR. An output bit of the
first stage is the XOR of at most 32 key bits, and one of the second stage of
at most 96 register bits, which is five and seven XOR levels. The matrices are built during elaboration
by constant functions that run the bitwise CRC on unit vectors, so the RTL has
no generated table.

``qae_keynorm_crc`` takes the number of bytes as a parameter. The last chunk
may be shorter than four bytes, which lets the testbench check the same code
on the 9-byte check string of the specification.

Flow control
------------

Each stage has a valid bit and loads when it is empty or when the stage after
it moves, so bubbles close up and a full pipeline moves one beat per cycle.
``row_ready_o`` depends combinationally on ``key_ready_i`` through the three
stage enables. It is low during reset and in the first cycle after it.

While ``flush_i`` is high the stage valid bits are cleared, ``key_valid_o`` is
low and every row beat is taken and dropped.

Timing
------

A synthesis of the unit alone with the project flow (ASAP7, slow corner,
2,780 ps, 30% of the period on each port, no placement) met timing with a
worst slack of 979 ps, on the path from ``key_ready_i`` to ``row_ready_o``.
The row path from ``row_i`` through normalization to the first stage register
had 1,114 ps of slack. The unit has 44,800 cells and about 3,600 flops. It was
not placed or routed.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``RowInHeld``, ``KeyOutHeld``
     - A beat that is offered and not taken stays offered and unchanged,
       unless a flush comes.
   * - ``RowLanesPacked``, ``KeyLanesPacked``
     - Lanes are packed from lane 0, and a beat without rows carries eos.
   * - ``KeyFits``
     - Every key column of a row that is taken fits in the 16 bytes.
   * - ``LayoutCurrent``
     - ``cfg_i`` did not change in the cycle before a row is taken.

Verification
------------

The testbench ``tb_keynorm`` checks every key beat against a model written
from the specification (``qae_keynorm_model_pkg``). The model builds each key
as a byte list in key column order and computes the hashes with a bitwise
CRC-32C. For order checks it compares rows by their SQL values directly
(signed and unsigned integers, doubles as reals with NaN above everything,
byte strings as unsigned numbers) and never looks at the normalized bytes.
Rows arrive with random gaps and random lane counts, and the key side stalls
at random.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - ``keynorm_crc``
     - The model against the check value 0xE3069283 of "123456789" and the
       32-byte vectors of the iSCSI specification (RFC 3720, B.4). The CRC
       pipeline at 9, 16 and 32 bytes against the same values, every single
       bit of a 16-byte key and random keys.
   * - ``keynorm_directed``
     - Every type alone with its special values (both zeros, both
       infinities, quiet, signalling and negative NaNs, NaN with a full
       payload, denormals, extreme integers, ``bytes`` of every width from 1
       to 16), in join mode and in sort mode with every combination of
       direction and null placement, then multi-column keys that fill all 16
       bytes.
   * - ``keynorm_random``
     - 200 phases with random configurations, null rates and backpressure.
   * - ``keynorm_order``
     - For every type and direction and for random multi-column sort keys,
       rows sorted by the model's SQL order must have ascending keys, and two
       keys must be equal exactly when the rows compare equal.
   * - ``keynorm_flush``
     - A flush or a reset in mid-traffic, then a clean phase. No key beat is
       offered during a flush and no port is active in reset.

All six registered tests passed, built and run the way the project test
runner does, and the random, order and flush tests also passed on six further
seeds. Four one-line faults put into a copy of the RTL (the negative zero
rule, the sign flip of 32-bit integers, the null byte code and the key clearing
in sort mode) were each caught by the directed, random and order tests.
