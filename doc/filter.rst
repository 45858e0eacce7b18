qae_filter design note
======================

qae_filter sits between qae_pagedec and qae_keynorm and drops the rows that
fail the predicates of the side being read (interface specification,
Predicate block). It takes a beat of four rows per cycle and gives full beats
of four surviving rows, so the rate into keynorm does not depend on the
selectivity. Build rows, probe rows and the sort input all pass through it.
With no active predicate every row survives, and the unit only closes up any
partial beats it receives.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``qae_filter``
     - Predicate layout registers, value selection and mapping, the split
       comparison and the keep mask.
   * - ``qae_filter_pack``
     - Packing of the kept rows of a beat and the carry buffer that fills
       output beats.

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
     - Predicates of the side (``filter_cfg_t``): for each of the four, an
       active bit, the column slot, the operation, the column type and the
       constant. It must be stable from one cycle before the first row of a
       phase to the end of the phase.
   * - ``row_valid_i``, ``row_ready_o``, ``row_i``
     - in/out
     - Row beats (``row_beat_t``) from qae_pagedec.
   * - ``row_valid_o``, ``row_ready_i``, ``row_o``
     - out/in
     - Surviving rows, unchanged, in input order. Every beat but the one with
       eos has four valid lanes.
   * - ``flush_i``
     - in
     - Empties every stage and the carry buffer.

Predicates
----------

The sequencer gives every predicate its own column slot, after the key and
payload slots, so a predicate only has to pick its slot. We bring every
column type to one unsigned order so that one comparator serves all of them.
Signed integers are sign-extended to 64 bits and get their sign bit flipped.
Doubles go through the same map as key normalization, which folds -0.0 into
+0.0 and every NaN into one NaN above +infinity. Unsigned and ``bytes``
values stay as they are. The constant goes through the same map once per
phase, in the layout registers. A ``bytes`` value wider than 8 bytes keeps a
flag that its upper 64 bits are not zero, and such a value is above every
constant.

A 64-bit comparison is too long for one cycle together with the slot
multiplexer and the double map, so the work is spread over three stages:

1. Select the slot of each predicate in each lane and map it (the value
   stage).
2. Compare the upper and lower 32-bit halves with the constant, giving equal
   and less for each half (the compare stage).
3. Combine the halves, apply the operation and the null rule, and AND the
   four predicates into the keep mask of the beat.

The stages use the valid/ready chain of qae_keynorm, so a stall anywhere
holds every stage.

Compaction
----------

The pack stage moves the kept rows of a beat to lanes 0 up, so a beat
becomes a count of 0 to 4 rows. The join stage appends them to the 0 to 3
rows carried from earlier beats. With 4 or more rows together, the first four
leave as a full beat and the rest (at most three) are carried on. With fewer
than four, all of them are carried and nothing leaves, and that case does not
need the output register, so it never waits for downstream. For example, at
50% selectivity beats bring 2, 3, 1 and 2 rows, and the output is one full
beat after the second input beat and another after the fourth.

The beat with eos sends whatever is left. When the carried and the new rows
add up to more than four, the first four leave at once and the rest follow
with eos in the next cycle, during which the unit takes no input. When every
row of a stream is dropped, a beat with no valid lane and eos set still
leaves, because downstream counts streams by eos.

Verification
------------

The unit testbench ``dv/unit/filter`` drives random beats (partial and full,
random valid gaps, random output ready) and checks every output row, all of
its fields and its order, against a model that compares values by their SQL
meaning (signed and unsigned integers, real numbers with the NaN rule, and
bytes as wide unsigned numbers), not by the mapping of the RTL. It also
checks that every beat before eos is full.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Contents
   * - ``filter_types``
     - Every operation on every column type, with and without nulls, and
       constants taken from the column's own values so that equality is hit.
   * - ``filter_selectivity``
     - Streams in which no row, every row, and a random part survive,
       including empty streams.
   * - ``filter_random``, ``filter_random_seed9``
     - Up to four predicates on up to nine slots, several on one slot, with
       backpressure.
   * - ``filter_flush``
     - A flush in mid-stream, then a clean stream.
   * - ``perf_filter_rate``
     - 40,000 rows at 50% selectivity with four rows per input beat and no
       backpressure. The measured rate is 4.000 input rows per cycle (target
       at least 3.6), and every output beat but the last was full.

At the top level, ``filter_top_pred`` (in ``dv/top/filter``) runs twelve
random join jobs with one to four predicates on any column of either table,
some with the Bloom filter on. The expected result is the reference model's
result of the same job on the rows that the unit's predicate model keeps,
with the row IDs mapped back, and the expected counters are those of the
whole tables plus one page stream per predicate. NOT IN jobs are not part of
it yet, because whether the probe table is read then depends on the filtered
build side.
