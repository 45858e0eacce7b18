qae_bloom design note
=====================

qae_bloom sits between qae_keynorm and the consumers of key records. In the
build phase of a join with the ``bloom`` flag it sets the bits of every
non-null key, and in the probe phase it tests every non-null key and sets
``bloom_miss`` on the records whose bits are not all set. qae_hash then
handles a missed probe row as unmatched without touching the table. In every
other case records pass unchanged. The bit rule and the expected false
positive rate are given in the interface specification (Bloom filter).

The filter is 256 Kbit in 16 single-port banks of 256 words of 64 bits
(16 words per bank in the reduced size). A key uses three bits of one word,
so a test costs one read in one bank and a set costs a read and a write.
With one access per row, four rows per cycle need four of the sixteen bank
ports on average, and the only loss is conflicts between lanes. The price is
a higher false positive rate than three bits spread over the whole filter
(3.70% instead of 3.06% at 32,768 keys), because some words get more keys
than others.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Description
   * - ``clear_i``, ``ready_o``
     - in/out
     - A pulse on ``clear_i`` zeroes every word, one row of all banks per
       cycle (256 cycles at full size). ``ready_o`` is low meanwhile, and no
       key is taken in that time or in the cycle of the pulse.
   * - ``cfg_i``
     - in
     - ``set`` for the build phase, ``test`` for the probe phase, neither for
       pass-through. At most one is set.
   * - ``key_valid_i``, ``key_ready_o``, ``key_i``
     - in/out
     - Key beats from qae_keynorm.
   * - ``key_valid_o``, ``key_ready_i``, ``key_o``
     - out/in
     - The same beats in the same order, with ``bloom_miss`` set on missed
       probe rows.
   * - ``flush_i``
     - in
     - Drops every beat and every bank access in flight.

Operation
---------

A beat enters a window of eight slots when one is free, together with the
bank, row and three-bit mask of each lane that needs an access. Lanes
without an access (pass-through, null keys, empty lanes) are done at once.
Every bank then serves the oldest waiting access for it in each cycle, where
the slots from the head of the window come first and lane 0 comes before
lane 3 within a slot. The grant is registered and drives the bank in the next
cycle, and the read data is checked against the mask in the cycle after.
The oldest slot leaves as soon as all its lanes are done, so beats leave in
order, one per cycle.

The beats of the window (about 9.3 Kbit) are kept in a RAM of eight words
behind the ``qae_ram_1r1w`` wrapper, and only the bank, row, mask and lane
flags stay in flops. A slot is written when its beat enters and read when it
leaves, so the two ports never meet on one address. The read data arrives a
cycle later and goes into a two-beat output queue together with the miss
flags. A beat is read out only when the queue will have room for it, counting
a read still on its way, so the output keeps one beat per cycle under
backpressure.

A set writes its word back (read data OR mask) in the cycle after the read,
so that bank gets no grant in that cycle. Two sets of the same word are
therefore always a read, write, read, write sequence, and the second read
sees the first write. Builds only set and probes only test, so a test never
meets a write of its own job.

A beat needs about four cycles from entry to exit, so eight slots keep four
rows per cycle flowing with room for conflicts. With four slots the unit test
measures 2.85 tests per cycle, and with eight it measures 4.00.

Clearing takes 256 cycles at the start of every job and runs while the
sequencer reads the predicate block and the table descriptors. The
sequencer starts the build only when both the hash table and the filter are
ready.

Verification
------------

The unit testbench ``dv/unit/bloom`` keeps a plain bit array as its model,
addressed by the bit rule of the specification, and computes the CRC-32C of
random keys with a bitwise implementation. Every record that leaves is
compared, all fields and order, with the input record and the model's miss
flag.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Contents
   * - ``bloom_jobs``, ``bloom_jobs_seed8``
     - Twelve jobs of a build with repeated and null keys, a probe and a
       pass-through stream, with random gaps and backpressure. Each job
       starts with a clear, during which the test offers a beat that must
       not be taken.
   * - ``bloom_flush``
     - A flush in the middle of a set or test stream, then a clean job.
   * - ``bloom_false_positives``
     - 32,768 distinct build keys. Probing all of them must give no miss.
       131,072 other keys give the false positive rate, which is printed with
       (1 - e^(-kn/m))^k for m = 262,144 and k = 3 and with the expectation
       for 64-bit words under Poisson loads. The test fails when the rate is
       more than four standard deviations (0.0021) above the latter. The
       measured rate was 0.03732, against 0.03058 and 0.03700.
   * - ``perf_bloom_rate``
     - Full beats of uniform keys without backpressure. It measured 3.59
       sets per cycle (target at least 2) and 4.00 tests per cycle (target
       at least 3.6).

The test rate is a unit figure. For the whole engine,
``perf_probe_uniform_bloom`` (in ``dv/top/filter``) runs the uniform probe
setup of the targets with the filter on and measured 3.835 probes per cycle
(target at least 3.6). ``filter_top_bloom`` runs ten random join jobs of
every type with the filter on and checks them against the reference model,
which ignores the flag because the filter never changes a result. These
top-level tests cannot see whether a probe row was rejected, so the miss
flags themselves are only checked by the unit tests.
