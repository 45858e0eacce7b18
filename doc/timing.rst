Timing
======

The engine runs on one clock of 2,780 ps at the ASAP7 slow corner
(``syn/constraint.sdc``). Inputs arrive 30% of a period after the edge and
outputs are due 30% before the next one, so a path from an input port
straight to an output port has 1,112 ps. Every figure here comes before
placement, with ideal clocks and no wire load, and the reset net is not
timed because it is not buffered yet. Nets are not buffered beyond what ABC
does either, so a net that drives many RAM macro pins shows a slow stage
that placement would repair. A unit that meets the clock here can still
fail after placement.

How the engine is timed
-----------------------

A flat run of the whole engine did not get through ABC, and a hierarchical
run of the whole engine did not get through elaboration, so we build the
engine from parts:

.. code-block:: text

   make -j2 synth FLOW_HOME=<flow>                      # qae_top, linked
   make synth SYNTH_TOP=qae_bloom FLOW_HOME=<flow>      # one unit alone

Every unit of ``qae_top`` is synthesized on its own with its default
parameters, which are the ones ``qae_top`` uses. ``qae_sort`` is built the
same way from ``qae_rungen``, ``qae_merge`` and its own logic. The parent
(``qae_top`` or ``qae_sort``) is synthesized with its parts as black boxes,
and the netlists are then linked and timed together by OpenSTA at the slow
corner. The paths between units, through the glue of ``qae_top``, are
therefore timed with the real arrival times of the driving unit, and only
the ports of ``qae_top`` see the 30% budgets. A unit is synthesized again
only when one of its sources is newer than its netlist. A unit named in
``SYNTH_SKIP`` stays a black box, and the paths into and out of it are then
not timed.

Each unit run is the project flow with the ``read_slang`` front end. Every
module above the platform's keep size is mapped by ABC on its own. The
flow's default ABC script ran for hours on the page decode lane, so the
full size uses the area script, a single delay-driven mapping with buffering
and gate sizing. For the units in ``SYNTH_ABC_FAST`` (qae_pagedec,
qae_spill, qae_hash, qae_merge and qae_rungen) we also leave out ABC's
choice computation (``syn/abc_fast.script``), because it took 6 GB and more
than 15 minutes on a single page decode lane. Mapping without choices
costs some area and delay. On qae_grace_emit it gave 17% more area and
57 ps less slack at the worst flop, and the same worst slack.

A run writes ``summary.txt``, ``worst_paths.txt`` (the 20 worst paths in
full) and ``worst_endpoints.tsv`` (one line per endpoint, with its start
point, the number of cells and the slowest stage) into ``build/synth/<unit>``.
``syn/summarize.py`` prints a row per unit, and with ``--failing <unit>``
the failing endpoints grouped by the unit at each end.

``make synth-stat`` counts the cells of every module before mapping at the
reduced size, in ``build/synth/stat.txt``.

Where the cells are
-------------------

``make synth-stat`` elaborates the reduced size in about five minutes. The
units with the most logic before mapping, weighted by bit width, are
qae_spill, qae_sort, qae_hash and qae_pagedec, and together they hold
about four fifths of it. The reasons are in the RTL:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - What makes it large
   * - ``qae_pagedec_lane``
     - Two 1,160-bit bit windows per lane, each shifted by a variable
       amount every cycle (16 right and 4 left shifters of 1,160 bits), the
       164 AND-OR planes of the Rice tap select and a 4,096-bit line FIFO in
       flops that is read at two contexts' positions. There are six lanes,
       two in qae_pagedec and four in the reload decoder of qae_spill, and
       every one is mapped separately because the front end gives each
       instance its own module.
   * - ``qae_merge_node``
     - The candidate windows are arrays read at up to 254 indices, so they
       become flops with 256-bit multiplexers (158 of them in each node of
       the upper levels). The same node sits in qae_merge and in the merge
       levels of qae_rungen.
   * - ``qae_rungen_bitonic``
     - The bitonic network of 16 records, with 80 pairs of 32-, 64- and
       65-bit comparators and eleven 4,119-bit stage multiplexers.
   * - ``qae_hash_rob``
     - The reorder-buffer slot state, read and written at several indices
       per cycle (32 multiplexers of 3,072 bits and 42 of 1,024 bits).
   * - ``qae_hash_ins``
     - The 64-entry insert window in flops (about 29 Kbit) and its compare
       network of 129 comparators of 128 bits.
   * - ``qae_spill_cost`` and ``qae_spill_pack``
     - The exact option choice keeps per-option cost sums in flops (about
       31 Kbit over four instances), and the packer shifts 4,544-bit beats.
   * - ``qae_filter_pack``
     - Row-wide compaction multiplexers and three carried rows of a full
       row each (about 13 Kbit of flops).
