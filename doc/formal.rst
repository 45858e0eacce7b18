Formal proofs
=============

The two reorder buffers are proved with SymbiYosys at the reduced size, where
simulation is weakest: ordering, slot ownership and nothing lost or
duplicated. Each harness in ``formal/`` plays the neighbours of one buffer and
follows a single tracked burst or probe, picked freely by the solver when it is
allocated. Every other beat carries in its data whether it is older or younger
than the tracked one, so the order of all traffic is checked against one
reference point without a model of every slot. Data words are cut to a few
bits (``QAE_FV_KEEP_BITS``) because the properties only compare markers.

Yosys proves immediate assertions only, so the harness macros in
``formal/qae_fv.svh`` spell each implication out as a check of the current
state under ``FORMAL``. The same harnesses run in Verilator as concurrent SVA,
driven at random by ``dv/formal/tb_qae_fv.sv`` with a reference model of each
buffer (tests ``fv_sim_axi_rob`` and ``fv_sim_hash_rob``).

Proofs
------

``make formal`` runs every proof. A proof either passes or fails, and a time
out or an undecided induction fails. The rows marked as known issues carry the
reason in the first line of their ``.sby`` file and do not fail the run.

.. list-table::
   :header-rows: 1

   * - Proof
     - Properties
     - Engine and depth
     - Result
   * - ``axi_rob_order``
     - No beat of an older burst after the tracked one and none of a younger
       one before it, the tracked burst in beat order with its client, tag,
       last flag and error, each beat once
     - smtbmc bitwuzla, k-induction, k = 3
     - proved
   * - ``axi_rob_slots``
     - No slot is handed out while its data is still owed, none is freed
       twice, and an empty buffer takes a new burst
     - smtbmc bitwuzla, k-induction, k = 2
     - proved
   * - ``axi_rob_drain``
     - With every beat back and every client ready, some beat or burst moves
       on every cycle until the buffer is empty
     - smtbmc bitwuzla, k-induction, k = 3
     - proved
   * - ``axi_rob_cover``
     - Out-of-order return, a four-beat tracked burst, a younger beat behind
       it, a dropped tracked burst and a full output queue are reachable
     - smtbmc yices, cover, depth 16
     - reached
   * - ``hash_rob_order``
     - Results leave in probe order, the tracked probe's results in order and
       each once, beats packed from lane 0
     - smtbmc yices, k-induction, k = 1
     - known issue, undecided within 900 s
   * - ``hash_rob_slots``
     - Slot and ring invariants that the order proof assumes
     - smtbmc yices, k-induction, k = 1
     - known issue, undecided within 900 s
   * - ``hash_rob_progress``
     - The head probe's results leave in the cycle after the decision
     - smtbmc yices, k-induction, k = 1
     - known issue, the invariant ``InvLastAge`` is not inductive yet
   * - ``hash_rob_cover``
     - A tracked probe streaming past its eight columns, a full beat that
       ends one probe and starts the next, and a synthetic result are
       reachable
     - smtbmc yices, cover, depth 10
     - reached

Planted faults
--------------

``make formal-faults`` applies each fault of ``formal/faults.txt`` to a copy of
the RTL and runs its proof, which must then fail with a counterexample. These
are deliberate test bugs and never enter the product. With the three faults of
the read reorder buffer each proof stops passing, but only because the
induction step no longer closes. The base case finds no counterexample within
its depth, so the run reports all three as not caught. Deeper bounded runs
would be needed to show each fault as a trace.

The merge tree and the partition buffers have no proofs yet.
