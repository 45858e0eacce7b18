Timing
======

The engine runs on one clock of 2,780 ps at the ASAP7 slow corner
(``syn/constraint.sdc``). Inputs arrive 30% of a period after the edge and
outputs are due 30% before the next one, so a path from an input port
straight to an output port has 1,112 ps. We time each unit on its own:

.. code-block:: text

   make synth SYNTH_TOP=qae_bloom FLOW_HOME=<flow>

This runs Yosys with ``read_slang``, maps every module with ABC against the
slow-corner libraries and then runs ``syn/synth_timing.tcl``, which writes
``summary.txt``, ``worst_paths.txt`` and ``worst_endpoints.txt`` into
``build/synth/<unit>``. The figures come before placement, with no wire
load and ideal clocks, and the reset net is not timed because it is not
buffered yet. A unit that meets the clock here can still fail after
placement. Units that are not yet part of ``rtl/qae.f`` (qae_part,
qae_spill, qae_merge) are read from their own file list in
``rtl/builds.txt``.

Results
-------

Every figure below was measured with the command above and the unit of its
row. "Worst slack" is over all timed endpoints, and "worst at a flop" leaves
out the paths that end at an output port.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 56

   * - Unit
     - Worst slack (ps)
     - Worst at a flop (ps)
     - Worst path
   * - ``qae_bloom``
     - 879.5
     - 1,422.8
     - ``flush_i`` to ``key_valid_o``, five cells
   * - ``qae_out``
     - 888.3
     - 993.4
     - ``start_i`` to ``res_ready_o``, six cells
   * - ``qae_keynorm``
     - 979.1
     - 1,083.5
     - ``key_ready_i`` to ``row_ready_o``, three cells
   * - ``qae_part``
     - 994.7
     - 1,073.2
     - ``flush_i`` to ``cmd_ready_o``, three cells. The worst path to a
       flop runs from ``pack_i`` into the write-combining words, 18 cells.

The qae_bloom row was measured before its beat window moved into a RAM.

Not measured
------------

The runs of ``qae_pagedec``, ``qae_axi``, ``qae_filter``, ``qae_cmd``,
``qae_spill`` and ``qae_merge`` had not finished when this
note was written, so no figure is given for them. ABC spent more than an
hour on ``qae_pagedec_lane`` alone, whose two 1,160-bit windows are shifted
by several variable amounts per cycle. The Rice issue loop of that lane is
therefore still timed only by our count of logic levels (see the qae_pagedec
design note). The timing script took about 40 minutes on the qae_part
netlist before it wrote its first report. qae_hash is left to its own timing
work, and the full-size run of ``qae_top`` stopped during synthesis, before
mapping, without a report.

Large state
-----------

The Bloom beat window (eight beats of 1,165 bits) now sits in a RAM behind
``qae_ram_1r1w``, which tiles it from register file macros in the synthesis
build. With the change the Bloom unit tests pass, and ``perf_probe_bloom``
measured 3.893 probes per cycle (target at least 3.6). The bit windows of the page decode lanes stay in flops. They are
shifted by a variable amount every cycle and read at several offsets at
once, which a RAM cannot do, and the lane line FIFO is 4,096 bits and read
at two contexts' positions in one cycle.
