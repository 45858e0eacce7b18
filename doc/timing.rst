Timing
======

The engine runs on one clock of 2,780 ps at the ASAP7 slow corner
(``syn/constraint.sdc``). Inputs arrive 30% of a period after the edge and
outputs are due 30% before the next one, so a path from an input port
straight to an output port has 1,112 ps. Every figure here comes before
placement, with ideal clocks and no wire load, and the reset net is not
timed because it is not buffered yet. ABC does not see the load of RAM
macro pins, so before the reports OpenROAD repairs slew, load and fanout by
sizing and buffering (``repair_design``), as the layout flow does before
placement. The slack of the netlist as mapped is kept in the summary too. A
unit that meets the clock here can still fail after placement.

How the engine is timed
-----------------------

A flat run of the whole engine was stopped in ABC after 27 minutes, and a
hierarchical run was stopped in elaboration after 66 minutes, so we build
the engine from parts:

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
only when one of its sources is newer than its results. Its sources are the
files of every module and package that it reaches in its file list (with its
parts as black boxes), the packages, the library and the flow configuration.
A unit named in
``SYNTH_SKIP`` stays a black box, and the paths into and out of it are then
not timed.

Each unit run is the project flow with the ``read_slang`` front end. Every
module above the platform's keep size is mapped by ABC on its own. The
flow's default ABC script ran for more than two hours on the page decode
lane, so the full size uses the area script, a single delay-driven mapping with buffering
and gate sizing. For the units in ``SYNTH_ABC_FAST`` (qae_pagedec,
qae_spill, qae_hash, qae_merge and qae_rungen) we also leave out ABC's
choice computation (``syn/abc_fast.script``), because it took 6 GB and had
not finished after 20 minutes on a single page decode lane. Mapping without choices
costs some area and delay. On qae_grace_emit it gave 17% more area and
57 ps less slack at the worst flop, and the same worst slack.

A run writes ``summary.txt``, ``worst_paths.txt`` (the 20 worst paths in
full) and ``worst_endpoints.tsv`` (one line per endpoint, with its start
point, the number of cells and the slowest stage) into ``build/synth/<unit>``.
The reports of the previous run are removed when a run starts, and the
summary is written last, so a run that fails or is stopped leaves no
summary behind.
``syn/summarize.py`` prints a row per unit, and with ``--failing <unit>``
the failing endpoints grouped by the unit at each end.

``make synth-stat`` counts the cells of every module before mapping at the
reduced size, in ``build/synth/stat.txt``.

Unit results
------------

Each unit was synthesized alone at the full size with the make target of
its row. "As mapped" is the worst slack of the netlist as ABC wrote it, and
the other columns come after the repair of slew, load and fanout. "Worst
slack" is over all timed endpoints, and "worst at a flop" leaves out the
paths that end at an output port.

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 9 38 21

   * - Unit
     - As mapped (ps)
     - Worst slack (ps)
     - Worst at a flop (ps)
     - Worst path
     - Make target
   * - ``qae_cmd``
     - not kept
     - 1,171.2
     - not kept
     - ``rd_err_valid_i`` to ``u_cpl/settle_q``, with the grace sequencer
       split in two (89,466 cells, 11,679.6 um2)
     - ``make synth SYNTH_TOP=qae_cmd``
   * - ``qae_grace_chunk``
     - 596.0
     - 1,499.6
     - not kept
     - 15,786 cells, 3,363.3 um2. Before its bitmap write went through a
       register it failed by 870.0 ps, because one write bit drove the data
       pins of 64 RAM macros.
     - ``make synth SYNTH_TOP=qae_grace_chunk``
   * - ``qae_top_gates``
     - 543.1
     - 543.1
     - 1,803.3
     - ``flush_i`` to the enable of the sort gate's ICG, 4 cells. The worst
       slack is that of the gated clocks at the output ports, which the SDC
       times as data against the output budget, while inside qae_top they
       are clock nets. 22 cells, 2.9 um2.
     - ``make synth SYNTH_TOP=qae_top_gates``
   * - ``qae_axi``
     - 787.3
     - 787.3
     - 1,257.4
     - ``wr_req_valid_i[1]`` to ``wr_req_ready_o[1]``, 8 cells
     - ``make synth SYNTH_TOP=qae_axi``
   * - ``qae_pagedec``
     - -464.2
     - 77.4
     - 77.4
     - ``u_parse/free_slot_o[0]`` to ``u_nullbuf/wr_q[13]``, 43 cells, most
       of them the buffer chain that ABC built for the loads of
       ``free_slot_o[0]``. With the hold registers and 32-quad value
       stores (574,975 instances, see below).
     - ``make synth SYNTH_TOP=qae_pagedec``
   * - ``qae_spill``
     - 120.6
     - 120.6
     - 120.6
     - In the packer, as in the run before it. With three decode lanes of
       the word-granular window and the five-bit quad number of this
       release (855,198 instances, see below).
     - ``make synth SYNTH_TOP=qae_spill``
   * - ``qae_filter``
     - 561.7
     - 561.7
     - 1,295.7
     - ``row_ready_i`` to ``row_ready_o``, 15 cells
     - ``make synth SYNTH_TOP=qae_filter``
   * - ``qae_keynorm``
     - 908.8
     - 908.8
     - 1,206.7
     - ``key_ready_i`` to ``row_ready_o``, 5 cells
     - ``make synth SYNTH_TOP=qae_keynorm``
   * - ``qae_bloom``
     - 314.9
     - 835.7
     - 835.7
     - ``flush_i`` to ``count_q[2]``, 16 cells, through a net of 34 loads
       and 135 fF on RAM macro pins, which takes 449 ps after repair (872 ps
       as mapped)
     - ``make synth SYNTH_TOP=qae_bloom``
   * - ``qae_grace_route``
     - 928.3
     - 928.3
     - 1,371.1
     - ``hash_reload_i`` to ``reload_ready_o``, 5 cells
     - ``make synth SYNTH_TOP=qae_grace_route``
   * - ``qae_grace_emit``
     - 953.3
     - 953.3
     - 1,316.5
     - ``select_i`` to ``hash_ready_o``, 4 cells
     - ``make synth SYNTH_TOP=qae_grace_emit``
   * - ``qae_part``
     - -296.6
     - 871.6
     - 1,098.3
     - ``flush_i`` to ``cmd_ready_o``, 5 cells. As mapped, 15 endpoints
       failed behind a read address net of 74 RAM macro pins (327 fF).
     - ``make synth SYNTH_TOP=qae_part``
   * - ``qae_out``
     - 970.3
     - 970.3
     - 1,243.8
     - ``start_i`` to ``sort_ready_o``, 4 cells
     - ``make synth SYNTH_TOP=qae_out``
   * - ``qae_hash_rob``
     - -1,172.3
     - 11.3
     - 46.4
     - ``group_i`` to ``group_ready_o``, 26 cells, through the group grant.
       At a flop, ``group_i`` to ``written_q`` (54 cells). The worst path
       between two registers has +176.8 ps (``bank_row_q`` through the
       release decision to the beat valid register, 68 cells). 218,355
       cells in 38,797.4 um2, of which 64 are ``fakeregfile_64x64`` macros,
       and 13,691 flops.
     - ``make synth-one SYNTH_TOP=qae_hash_rob SYNTH_FLIST=rtl/hash/rob_unit.f
       SYNTH_ABC_FAST=qae_hash_rob``
   * - ``qae_hash``
     - -794.8
     - 125.0
     - 125.0
     - ``count_o`` of the group FIFO of lane 0 to ``stream_pend_q`` of lane
       7, 68 cells, through the entry request of lane 0, the lane arbiter
       of an entry bank and the grant seen by lane 7. 4,938 of the 5,000
       worst endpoints are in the walk lanes. The run before the write-set
       ports became an AND-OR gave 120.0 ps on the same kind of path. Before the write-set bank
       ports went into registers the unit missed the clock by 1,107.9 ps,
       on paths of 106 cells from ``u_ins/u_commit/u_wset/ent_idx_q``
       through the bank picks of the write sets into the same lane
       registers.
     - ``make synth SYNTH_TOP=qae_hash``

The clock gates of qae_sort and qae_spill and their enables were timed
alone in qae_top_gates. Each enable is the OR of ten terms and maps to four
cells (81 ps). From inputs that arrive 834 ps into the cycle it meets the
setup of the ICG enable (61.8 ps before the rising edge) with 1,803.3 ps for
the sort gate and 1,806.4 ps for the spill gate, and its hold at the fast
corner with 166.6 ps. A term can therefore arrive as late as 2,637 ps into
the cycle, which is later than the 1,946 ps by which every unit run holds
its outputs, so the enables meet the clock wherever the units that drive
them meet their own output budgets. qae_top_gates has no flops, so it takes
its port delays from the clock port, which gives the same figures before
clock tree synthesis. In ``make synth`` of the engine the module is
flattened into the glue of qae_top and its terms are timed from the real
arrivals of the driving units, but that linked run was not made again
after the gates moved into it. Because the clocks are ideal before
placement, the delay of the ICG in front of qae_sort and qae_spill (12.9 ps
as mapped) and the skew between the gated and the free clock trees are not
timed here.

Before the match bit writes were registered and the result RAM data were
picked by rotating order (see the hash table design note, Timing), the
same run of qae_hash_rob gave -231.9 ps (-44.7 ps at a flop), and every
failing path started at ``group_i``. The paths that start there are now
the worst ones, timed from 834 ps into the cycle, while inside qae_hash
``group_i`` comes from the output register of a lane's group FIFO.

qae_hash was mapped after the area rework of the hash table design note
(signature window and lanes by slot bank). The run took 30 minutes to map
and 11 minutes to time, with a peak of 5.9 GB. Its cells against the plan's
budget of 800,000 standard cells:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - ``make synth SYNTH_TOP=qae_hash``
     - Standard cells
     - Flops
     - Macros
     - Area (um2)
   * - before the rework
     - 1,354,949
     - 105,264
     - 320
     - 152,344 standard cells
   * - after the rework
     - 1,135,632
     - 100,532
     - 336
     - 130,205 standard cells, 390,470 macros
   * - second round, group FIFOs of eight, write-set ports as
       multiplexer chains
     - 1,044,763
     - 97,116
     - 360
     - 121,236 standard cells as mapped (128,402 after the repair), 394,775
       macros
   * - after the second round
     - 883,403
     - 90,324
     - 360
     - 106,034 standard cells as mapped (113,200 after the repair), 394,775
       macros
   * - budget
     - 800,000
     -
     -
     -

The second round of the hash table design note (write-set bank ports in
registers and as an AND-OR over the slots, stripe entries by bank position,
walk keys in one RAM per lane, group FIFOs of six) took the unit to 883,403 standard cells, 83,403 over its budget, and it
now meets the clock with 125.0 ps after the repair of slew and load. That
run mapped in 12 minutes at a peak of 1.8 GB and was timed in 6. Its write
sets are 41,281 cells and its group FIFOs 110,704, and every other block is
within a few hundred cells of the table below. The table comes from the
run before, made after the first three changes with group FIFOs of eight
entries and the write-set ports as multiplexer chains. That run mapped in
36 minutes beside other jobs, at a peak of 2.1 GB, and was timed in 11
minutes. The 360 macros of both runs are the
336 above, the 8 of the second confirm copy, and 16 fakeregfile_64x64 for
the walk keys. The blocks of the earlier run, each with its RAM wrappers (the
macros count as one cell each):

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Block
     - Cells
     - Flops
   * - walk lanes without their group FIFOs
     - 230,485
     - 16,328
   * - write sets (``u_wset``)
     - 168,739
     - 7,408
   * - reorder buffer
     - 158,205
     - 13,691
   * - insert path without the commit
     - 153,630
     - 20,208
   * - group FIFOs of the eight lanes, eight entries each
     - 144,456
     - 27,200
   * - entry banks (arbiters, read of eight RAM tiles)
     - 91,796
     - 4,512
   * - directory, scan, phase control, dispatch and output FIFO
     - 59,888
     - 4,194
   * - commit without its write sets
     - 37,924
     - 3,575

Before this round the unit was 335,632 cells over its budget and missed
the clock by 1,107.9 ps. The write sets choose their bank writes with a priority chain
over eight slots, the entry bank arbiter gives the commit write precedence
over the lanes, and the lane uses its grant to step its request register in
the same cycle. The mapped netlist predates one change of the insert window
(each row of a pair got its own confirm copy of the window keys, which adds
two RAMs of 32 x 142 bits and removes one compare of candidate parities),
so its macro count is eight lower than the RTL's.

Before the lane change below, qae_pagedec missed the clock by 230.2 ps at
343 endpoints, all in the lanes. Every failing path started at ``old_q`` of
a lane, which selects the older context and drives several thousand loads.
ABC buffered that net as a chain of 27 buffers (1,330 ps), and the path then
ran through the tap select and the three Rice steps (800 ps). The 24
``pend`` endpoints of ``ctx_q`` then took the one-hot to binary decode of
the quotient sum, which was mapped as a chain of eight OR gates (500 ps),
and the 319 ``taps_q`` endpoints took the one-hot select of the next taps.

The lane was changed in two places, with the same behaviour in every cycle.
The Rice tap select and the first-group flag take their own copy of
``old_q``, kept inverted so that synthesis does not merge it back, and the
one-hot to binary decode is written as one OR tree per result bit. The unit
tests of qae_pagedec and qae_spill (which holds four lanes) pass with the
same rates as before. The lane alone was synthesized before and after the
change:

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - ``make synth SYNTH_TOP=qae_pagedec_lane SYNTH_ABC_FAST=qae_pagedec_lane``
     - Worst slack (ps)
     - Failing endpoints
     - Worst path
   * - Before the change
     - -231.9
     - 337
     - ``old_q`` to ``ctx_q`` (``pend``)
   * - After the change
     - +991.3
     - 0
     - ``old_q`` to ``win_q``, 60 cells

Then qae_pagedec was synthesized again, which gives its row above. Its
worst path now leaves the lanes, and the worst endpoint that starts in a
lane has 448.1 ps. The unit has 1,222,155 instances in 142,884.5 µm², of
which 134 are RAM macros (26 ``fakeregfile_128x64`` and 108
``fakeregfile_32x46``, 18,334.9 µm²). That leaves 1,222,021 standard cells
in 124,549.6 µm², and 47,675 of them are flops. The engine figures below
are still those of the lane before the change.

The lane was then redesigned around one bit window (Decode lanes in the page
decoder design note), against the unit's budget of 250,000 cells. Two runs
of ``make synth SYNTH_TOP=qae_pagedec`` were made. The first mapped the new
lane with plain shift operators, and the second builds the narrow shifts
(tap spans, group view and field cut) from the largest step down, so that
every stage keeps only the bits its result needs. Standard cells are the
instances less the 134 RAM macros, as above, and the areas leave out the
18,334.9 µm² of the macros.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 10 8 12 18

   * - qae_pagedec
     - Standard cells
     - Area (µm²)
     - Flops
     - Macros
     - Worst slack (ps)
     - Worst endpoint from a lane (ps)
   * - budget
     - 250,000
     -
     -
     -
     - 0
     -
   * - lanes of two contexts
     - 1,222,021
     - 124,549.6
     - 47,675
     - 134
     - 131.3
     - 448.1
   * - one window, first run
     - 955,774
     - 101,533.3
     - 40,259
     - 134
     - 131.3
     - 379.6
   * - one window, narrow shifts
     - 756,417
     - 81,570.9
     - 40,247
     - 134
     - 131.3
     - 438.2
   * - head rings, 68-bit null expanders
     - 702,686
     - 76,897.0
     - 39,752
     - 134
     - 131.3
     - 438.2

The worst path is the same parser path as before in all four runs, and the
worst slack as mapped is -315.2 ps on that path before the repair. From a
lane, the worst endpoint in the last run runs from the line FIFO read
pointer through the parser's line space to the stream buffer read address
(438.2 ps), and the worst one inside a lane has 491.4 ps. The 5,000 worst
endpoints end at 542.0 ps, and no endpoint of the Rice issue loop is among
them.

All four runs had line FIFOs of four lines per lane. The FIFOs went back to
eight lines after these runs, because with four the grace scatter of
``perf_part_write`` fell to 0.820 of the write port in the engine, and with
eight it gave 0.937. That adds 2,048 flops to each lane of qae_pagedec and
of the spill reload decoder, and the first run of the next release, below,
maps them.

In the last run the head buffer of each value store became a ring that is
written in place and read once per row, and the null expanders hold 68 bits
instead of 128 (Value stores and nulls in the page decoder design note).
The unit still misses its budget by a factor of 2.8, and the lanes are more
than half of it. By module, the last two runs give (counts as the flow lists
them, macros excluded):

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 34

   * - Part
     - Narrow shifts
     - Head rings
     - Main contents
   * - two decode lanes
     - 389,144
     - 389,149
     - per lane 114,961 of window, line FIFO, tap select and control,
       29,996 of tap spans and group view, 44,939 of reconstruction with
       its field cut, 4,676 of Rice steps
   * - nine value stores
     - 159,516
     - 137,915
     - per store 1,024 ring flops with their hold select, a 4:1 turn of the
       read quad and four 8:1 row reads of 128 bits
   * - nine null expanders
     - 50,454
     - 35,190
     -
   * - parser
     - 45,283
     - 45,283
     -
   * - row assembler
     - 40,731
     - 23,861
     - the beat register and the null gating
   * - fetch, bitmap refetch and its line FIFO
     - 46,197
     - 46,197
     -
   * - unit glue, checker, null rings
     - 25,091
     - 25,091
     -

The row reads moved from the assembler into the stores, so the two rows are
best compared together (200,247 cells before, 161,776 after). No path
through a store, a null expander or the assembler is among the 5,000 worst
endpoints, which end at 542.0 ps. The rest of the unit alone is about
313,000 cells, so the budget cannot be met by the lanes. The miss is listed
as a known issue.

This release started from the eight-line FIFOs, which no run had mapped
yet, and then cut the lanes and the value stores without changing the
behaviour of either in any cycle (Area of a lane in the page decoder design
note). Both runs are ``make synth SYNTH_TOP=qae_pagedec``, counted as
above:

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 10 8 12 18

   * - qae_pagedec
     - Standard cells
     - Area (µm²)
     - Flops
     - Macros
     - Worst slack (ps)
     - Worst endpoint from a lane (ps)
   * - budget
     - 250,000
     -
     -
     -
     - 0
     -
   * - eight-line FIFOs
     - 750,951
     - 82,363.4
     - 43,852
     - 134
     - 131.3
     - 379.1
   * - word window, line FIFOs in RAM, quad turn in the lanes
     - 545,468
     - 61,208.9
     - 37,914
     - 158
     - 22.4
     - 453.8
   * - value stores reading ahead
     - 547,441
     - 61,349.7
     - 37,923
     - 158
     - 22.4
     - 453.8
   * - hold registers in the value stores
     - 570,173
     - 64,663.5
     - 42,558
     - 158
     - 22.4
     - 453.8
   * - hold registers and 32-quad value stores
     - 574,817
     - 65,259.7
     - 43,172
     - 158
     - 77.4
     - 439.9

The macros are those of before and the twelve ``fakeregfile_32x46`` of
each lane's line RAM (20,786.3 µm² in all), which the area leaves out. The
worst path is still the parser path from ``free_slot_o[0]`` to the write
pointer of the null rings, whose buffer chain ABC built one buffer longer
this time (-481.6 ps as mapped, +22.4 ps after the repair). The worst
endpoint that starts in a lane runs from the read pointer of a lane's line
RAM through the parser's line space to the stream buffer read address
(453.8 ps).

The last row is the value store that reads its oldest quad ahead of the beat
(Value stores and nulls in the page decoder design note), run after the
others with the same target. Each store grew from 13,146 to 13,377 cells,
one flop and the pick of the next quad's count and flag, so the nine stores
are 120,395. The lanes, whose logic did not change, mapped to 251,663. The
worst path and the worst lane endpoint are those of the
run before. The worst endpoint in a store runs from ``cfg_i`` through the
row assembler's pop to the store's read pointer, with 325.6 ps.

The last two rows come from this release's value store changes. The hold
register of each store adds 512 data flops, their load select and a 2:1
select of 512 bits in front of the ring write, and the store mapped to
15,903 cells. The store of 32 quads, whose RAM takes the same twelve
``fakeregfile_32x46`` as the 16 of before, adds 16 written flags, 48 count
bits and a pointer bit to each store (16,400 cells, 147,600 for the nine)
and a quad bit to each lane's descriptors. The worst path is the same parser
path in all three runs. ABC built its buffer chain one buffer shorter in the
last run (-464.2 ps as mapped, +77.4 ps after the repair). The worst
endpoint in a store now runs from a lane's line RAM read pointer through the
parser's block dispatch to the store's reservation pointer, with 582.5 ps in
the first run and 617.2 ps in the second. The RAM read address comes from
the read pointer alone.

By module (counts as the flow lists them, macros excluded):

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 34

   * - Part
     - Eight-line FIFOs
     - Now
     - Main contents now
   * - two decode lanes
     - 437,388
     - 251,615
     - per lane 54,397 of window, staged lines, tap select, second
       stage and control, 21,248 of tap spans, 8,748 of group view, 36,711
       of reconstruction with its field cut and 4,701 of Rice steps
   * - nine value stores
     - 137,807
     - 118,314
     - per store 1,024 ring flops with their hold select and four 8:1 row
       reads of 128 bits
   * - nine null expanders
     - 35,190
     - 35,190
     -
   * - parser
     - 45,283
     - 45,442
     - three-line window, nine contexts of 232 bits
   * - row assembler
     - 23,861
     - 23,382
     - the beat register and the null gating
   * - fetch, bitmap refetch and its line FIFO
     - 46,196
     - 46,193
     -
   * - unit glue, checker, null rings
     - 25,038
     - 25,122
     - the write select of every store (nine 2:1 of 512 bits)

The lanes lost 185,773 cells and the stores 19,493. The unit is still
545,468 cells against 250,000, and no single part closes the gap: the
lanes alone are 251,615 cells and the rest of the unit is 293,853. What is
left in the lanes is the reconstruction with its four stages of four
128-bit values, and the four tap spans and the group view, cut from the
window by shifters of seven to ten steps. Outside them the nine stores each read four 128-bit rows out of
an eight-value ring, and the parser, fetch and refetch keep per-column
state for nine columns. The next cuts are structural (Area of a lane in the
page decoder design note), and the miss stays a known issue.

The lane alone, as the spill reload decoder holds it four times:

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 10 8 24

   * - ``make synth SYNTH_TOP=qae_pagedec_lane SYNTH_ABC_FAST=qae_pagedec_lane``
     - Standard cells
     - Area (µm²)
     - Flops
     - Macros
     - Worst slack (ps)
   * - word window, line FIFO in RAM
     - 125,834
     - 13,854.7
     - 6,227
     - 12
     - 454.4, ``cur_q`` to ``taps_q`` (the Rice issue loop)

The twelve macros are the ``fakeregfile_32x46`` of the line RAM (1,225.7
µm², left out of the area). The Rice issue loop is now the worst path of
the lane, because the two-step tap select adds an OR of the sum bits and a
second select to it, and it keeps 454.4 ps.

The engine
----------

The linked run of ``qae_top`` took the repaired netlists of the ten units
above, the glue of ``qae_top`` and the glue of ``qae_sort``. qae_hash,
qae_spill, qae_merge and qae_rungen are black boxes in it (see below), which
is what this command links:

.. code-block:: text

   make -j2 synth FLOW_HOME=<flow> SYNTH_SKIP="qae_hash qae_spill qae_merge qae_rungen"

OpenSTA needed 5.5 minutes and 6.2 GB for it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Worst slack
     - -230.2 ps
   * - Worst slack at a flop
     - -230.2 ps
   * - Total negative slack
     - -5,523.7 ps
   * - Failing endpoints
     - 343, all inside the two lanes of qae_pagedec
   * - Worst path between two units
     - +350.4 ps, from ``flush_o`` of ``qae_cmd_seq`` to the read enables of
       the value store RAMs of qae_pagedec, 48 cells

The failing paths are those of the qae_pagedec row, with the same slack,
because none of them leaves the unit. A second run listed the 40,000 worst
endpoints (``QAE_TIMING_PATHS=40000``), down to 1,338.3 ps. Apart from
qae_pagedec, the worst endpoints in the linked engine are:

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Unit of the endpoint
     - Slack (ps)
     - Path
   * - ``qae_cmd``
     - 839.3
     - ``u_cmd/u_seq/flush_o`` to ``u_cmd/u_seq/rows_in_low_q[15]``, 45 cells
   * - ``qae_bloom``
     - 969.8
     - ``u_bloom/head_q[0]`` to ``u_bloom/access_q[60]``, 47 cells
   * - ``qae_axi``
     - 1,311.7
     - input ``m_axi_arready_i`` to ``u_axi/u_rd/u_rob/slot_rcvd_q[2]``, 13
       cells

Every endpoint of the other units (qae_keynorm, qae_out, qae_part, the
grace units and the timed glue of qae_sort) has more than 1,338.3 ps. The
paths between units in that list are those from ``flush_o`` of
``qae_cmd_seq`` into qae_pagedec (350.4 ps at the worst), qae_bloom
(1,259.0 ps) and qae_filter (1,338.3 ps), and the one from the AXI read
port into qae_axi above.

The failing endpoints are:

.. list-table::
   :header-rows: 1
   :widths: 20 30 30 20

   * - Start point
     - End points
     - Slack (ps)
     - Logic on the path
   * - ``u_pagedec/g_lane[0].u_lane/old_q``
     - ``ctx_q``, 12 bits of the ``pend`` fields
     - -230.2 to -163.3
     - buffer chain of ``old_q``, tap select, three Rice steps, one-hot
       to binary decode of the quotient sum
   * - ``u_pagedec/g_lane[1].u_lane/old_q``
     - ``ctx_q``, 12 bits of the ``pend`` fields
     - -192.2 to -125.3
     - the same path
   * - ``u_pagedec/g_lane[0].u_lane/old_q``
     - ``taps_q``, 319 bits
     - -10.4 to -0.3
     - buffer chain of ``old_q``, tap select, three Rice steps, the
       one-hot select of the next taps

qae_merge
---------

With the prefetch pool (see the sort merge design note), ``make synth
SYNTH_TOP=qae_merge`` mapped and timed the whole unit at full size in about
25 minutes. The budget is 600,000 standard cells. The column before is the
unit with the 1 KB rings of the last release.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Pool
     - Rings (before)
   * - Cells, macros included
     - 1,026,284
     - 815,332
   * - Standard cells, against 600,000
     - 1,026,188
     - 815,236
   * - Standard-cell area
     - 118,090.7 µm² as mapped, 118,638.7 µm² after the repair
     - 94,956.4 µm² as mapped, 95,506.2 µm² after the repair
   * - Flops
     - 87,132
     - 74,497
   * - Macros
     - 96 ``fakeregfile_128x64`` (26,418.0 µm²)
     - the same
   * - Worst slack at 2,780 ps
     - +234.0 ps
     - -155.6 ps at 192 endpoints

The write addresses and enables of the key and tail RAMs now come straight
from the beat register, and the tail and key read addresses from registers
of their own, so the paths into the macro pins meet the clock. The worst
path runs from a leaf node's window state through the room of its leaf and
the feeder's choice to the ready flags of the prefetch (68 cells).

A first run of the pool failed by 286.1 ps at ten endpoints, all at
``empties_q``, the registered count of runs that hold no block, because the
loop of the RTL left the count over the 32 runs of a half as a chain of
adders (81 cells). The count is now a tree of adders, and the figures above
are of that RTL.

The pool's module ``qae_merge_fetch`` maps to 231,586 cells with its RAM
wrappers and macros, against 122,967 for the prefetch with the rings. Of
these, the minimum tree over the runs (``qae_merge_pool_pick``) takes
63,174 cells and the two free lists (``qae_merge_pool_free``) 9,328 each.
The output FIFO of seven beats maps to 19,635 cells (16,828 with six). The
unit grew by 210,952 standard cells, which is more than these parts
explain. The nodes were not counted module by module in this run, so where
the rest went is open. The pool is what lets ordered input through the
merge (``perf_merge_ordered``, sort merge design note), and it stays over
the budget, as the unit was before it.

Not timed
---------

The paths into, out of and inside these units were not timed, because
their runs did not finish:

* qae_hash before its area rework (it is now timed, see the unit results).
  Its mapping finished for the first time after the table dump
  was removed (1 hour 56 minutes, 4.0 GB): 1,934,041 cells, 203,598 um2 of
  standard cells, 105,248 flops (38,441 um2) and 320 macros (389,369 um2).
  The reorder buffer alone was 745,985 cells and the insert path 219,888.
  The timing step had not ended when the run was stopped. A second run of
  the same reorder buffer stopped when ABC was killed at 4 GB while mapping
  it. After the rework of the reorder buffer (its grant, result writes
  and slot control, but not yet its registered bank rows),
  ``make synth SYNTH_TOP=qae_hash`` mapped in 1 hour 1 minute at 2.6 GB: 1,355,269 cells, of which 320
  macros (389,369 um2) and 105,264 flops, and 152,344 um2 of standard
  cells. The reorder buffer is now 217,334 cells (64 of them macros) and
  the insert window 219,888, while the write sets of the commit take
  163,611. Its timing step then ran out of the 7 GB the run was allowed,
  in the repair of slew and load. OpenSTA alone on the netlist as mapped,
  without that repair, gives a worst slack of -3,500.4 ps. The 5,000 worst
  endpoints are all in the context state of the walk lanes, on paths of
  about 140 cells from ``head_q`` of the reorder buffer through the scan
  (82 cells) and the lane dispatch of qae_hash. Their first stage alone is
  an unbuffered net of 27 loads that takes 580 ps, so the repair would take
  a good part of that back, but the figure shows that the scan and the lane
  dispatch must be timed with the repair before qae_hash can be called
  timed.

  The lane dispatch has since been cut. Its decision is registered in front
  of each lane, the open lanes are ranked from flops, and the scan ranks its
  pending buckets from flops, so neither the free slot count nor a walk
  valid reaches the context state of a lane in the same cycle. qae_hash
  was then mapped and timed whole after the area rework, which gives its
  row in the unit results above.
* qae_spill. A run of the whole unit (``make synth SYNTH_TOP=qae_spill``,
  before the packer held tails) ended on signal 9 after 69 minutes and
  3.6 GB, while ABC mapped the third of its four decode lanes. The decoder
  alone then mapped to 1,835,311 cells with the lanes of before. The first
  run of the whole unit to finish its mapping was made on the unit with the
  new packer, four of today's lanes and the cost pipelines and code stage of
  before, in about 50 minutes on a loaded machine: 1,415,335 cells, of
  which 43 macros (16 ``fakeregfile_128x64``, 20 ``fakeregfile_32x46`` and
  7 ``fakeregfile_64x64``, 7,656.5 µm²), 92,131 flops and 159,916.2 µm² of
  standard cells as mapped. Its timing step was stopped in the repair of
  slew and load at 6.4 GB to leave memory for other runs, so no slack was
  measured. The reworked unit (three decode lanes, the cost pipelines over
  eight candidates and the narrowed code stage) then mapped in 16 minutes at
  2.4 GB and was timed whole for the first time, in 6 minutes at 6.0 GB.
  The table gives its figures beside the budget and the run before.

  .. list-table::
     :header-rows: 1
     :widths: 34 22 22 22

     * - Figure
       - Now
       - Before
       - Budget
     * - Cells, macros included
       - 1,133,877
       - 1,415,335
       -
     * - Standard cells
       - 1,133,834
       - 1,415,292
       - 600,000
     * - Standard-cell area (µm²)
       - 128,674.1 after the repair (128,153.8 as mapped)
       - 159,916.2 as mapped
       -
     * - Flops
       - 73,084
       - 92,131
       -
     * - Macros
       - 16 ``fakeregfile_128x64``, 20 ``fakeregfile_32x46``, 7
         ``fakeregfile_64x64`` (7,656.5 µm²)
       - the same
       -
     * - Worst slack (ps)
       - 121.1, no negative slack
       - not timed
       - 0

  The worst path is the one of the packer alone (``u_pack/group_head_q``
  to ``u_pack/forward_q``, 68 cells). The worst endpoint in a cost
  pipeline has 407.9 ps (``a_first_q`` to ``e_column_q``, 103 cells), the
  worst in a decode lane 601.2 ps, and no endpoint of the code stage is
  among the 5,000 worst, which end at 852.1 ps.

  The run above used the decode lane of before. With the lane of the page
  decoder's second cut (a window of whole words and the line FIFO in RAM)
  the same target mapped the unit to 855,018 cells, of which 79 macros (16
  ``fakeregfile_128x64``, 56 ``fakeregfile_32x46`` and 7
  ``fakeregfile_64x64``), so 854,939 standard cells and 64,150 flops, in
  109,793.1 µm² as mapped with the macros. Each lane is now 54,418 cells of
  its own, and the unit meets the clock with 120.6 ps, again in the packer.
  It is still 254,939 cells over its budget. The quad number of the lanes'
  descriptors grew by a bit in this release (the page decoder's value stores
  of 32 quads), while the reload stores keep 16. The same run then gives
  855,119 standard cells, 64,180 flops and 109,825.1 µm² with the macros,
  and the same slack.
* qae_rungen. A run of the whole unit (``make synth SYNTH_TOP=qae_rungen``)
  was made on the run generator as it was before the level change below and
  before the merge node kept one window per input. Its mapping took 1 hour
  30 minutes at 3.8 GB on a loaded machine: 1,944,345 cells, of which 332
  macros (312 ``fakeregfile_128x64``, 12 ``fakeregfile_32x46`` and 8
  ``fakeregfile_64x64``, 88,719.0 µm²) and 158,164 flops, in 309,564.7 µm²
  as mapped. Its timing step had not ended when these figures were written,
  so the unit has never been timed whole. Its modules were timed alone.
  Since then the bitonic network has become a streaming pipeline of ten
  compare-exchange stages and the level buffers banks of one-port RAM with
  rows of two words (see the run generator design note). The network alone
  now maps to 97,862 cells against 411,158 (see below). A new run of the
  whole unit (``make synth SYNTH_TOP=qae_rungen``) mapped in about 20
  minutes beside other jobs and was then timed whole for the first time,
  in 9 minutes at a peak of 9.3 GB. The table gives its figures beside the
  budget and the last mapping. The 18 merge nodes of the levels are
  1,290,455 of its cells (see the run generator design note).

  .. list-table::
     :header-rows: 1
     :widths: 34 22 22 22

     * - Figure
       - Now
       - Before
       - Budget
     * - Cells, macros included
       - 1,862,030
       - 1,944,345
       -
     * - Standard cells
       - 1,861,922
       - 1,944,013
       - 600,000
     * - Standard-cell area (µm²)
       - 225,178.2 after the repair
       - 220,845.7 as mapped
       -
     * - Flops
       - 204,629
       - 158,164
       -
     * - Macros
       - 40 ``fakeram7_256x256``, 56 ``fakeram7_64x256``, 12
         ``fakeregfile_32x46`` (199,850.6 µm²)
       - 312 ``fakeregfile_128x64``, 12 ``fakeregfile_32x46``, 8
         ``fakeregfile_64x64`` (88,719.0 µm²)
       -
     * - Worst slack (ps)
       - 636.4, no negative slack
       - not timed
       - 0

  The worst path runs in level 8 from the map of free pages through the
  search for the lowest free page into the page list of side A (73 cells).

  The levels then moved to one merge node each, kept open across pairs
  (see the run generator design note). The unit was synthesized twice more,
  both times mapped and timed whole with ``make synth-one
  SYNTH_TOP=qae_rungen``, which is what ``make synth`` runs for a unit
  without parts. The first run was on the two-node levels with the merge
  node of one compare stage, as the unit stood before the change, and the
  second after it. The table gives both beside the budget.

  .. list-table::
     :header-rows: 1
     :widths: 34 22 22 22

     * - Figure
       - One node per level
       - Two nodes per level
       - Budget
     * - Cells, macros included
       - 1,079,357
       - 1,593,448
       -
     * - Standard cells
       - 1,079,249
       - 1,593,340
       - 600,000
     * - Standard-cell area (µm²)
       - 134,510.0 after the repair (130,461.6 as mapped)
       - 194,270.1 after the repair (190,221.8 as mapped)
       -
     * - Flops
       - 138,128
       - 187,277
       -
     * - Macros
       - 40 ``fakeram7_256x256``, 56 ``fakeram7_64x256``, 12
         ``fakeregfile_32x46`` (199,850.6 µm²)
       - the same
       -
     * - Worst slack (ps)
       - 506.2, no negative slack
       - 636.4, no negative slack
       - 0

  With one node the worst path runs in level 7 from the pair whose output
  is due (``out_turn_q``) through the room offered to the node, its picks
  and the pair end into the packer's held record (53 cells). The nine
  nodes are 517,783 cells, and the unit stays over its budget by 479,249.

Both units are made of the merge node, which was synthesized alone in each
of its three forms. The leaf node is ``make synth SYNTH_TOP=qae_merge_node``,
and the other two were run with the same target on a one-line wrapper that
sets the node's parameters. Every figure is after the repair, with the worst
path from ``out_space_i`` to ``out_o`` (a path from input port to output
port, with 1,112 ps to spend). The last column is the same run on the node
as it was before the rework.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 10 12 12 14

   * - Node
     - Cells
     - Area (µm²)
     - Flops
     - Worst slack (ps)
     - Worst at a flop (ps)
     - Before (cells)
   * - Tree leaf, one record per cycle
     - 11,597
     - 1,498.3
     - 1,333
     - 733.8
     - 1,361.8
     - 14,608
   * - Tree, two records per cycle
     - 33,255
     - 3,876.6
     - 2,794
     - 317.6
     - 772.0
     - 51,904
   * - Run generator level
     - 60,007
     - 7,454.1
     - 6,450
     - 262.9
     - 787.6
     - 104,851

These node figures are of the node before it moved to one compare stage.
The leaf node of one compare stage, run the same way, maps to 9,476 cells
in 1,179.1 µm² with 1,050 flops, and its worst slack is 830.5 ps (1,462.9 ps
at a flop), on the same path from ``out_space_i`` to ``out_o``. The other
two forms were not run again.

The glue of qae_sort is timed, but its paths to and from qae_rungen and
qae_merge end at black boxes and are not.

qae_spill by module
-------------------

Before a run of the whole unit finished, we synthesized the encoder of
qae_spill and its modules alone, each from the unit's file list and mapped
without ABC's choices, for example:

.. code-block:: text

   make synth-one SYNTH_TOP=qae_spill_enc SYNTH_FLIST=rtl/spill/spill_unit.f \
        SYNTH_ABC_FAST=qae_spill_enc FLOW_HOME=<flow>

A module that is not a build of its own in ``rtl/builds.txt`` is read
from the list given in ``SYNTH_FLIST``. ``make synth`` with the same
arguments runs it again whenever a file of its hierarchy changes, and
``synth-one`` always runs it.

The unit's budget is 600,000 cells, encoder and decoder together, and the
unit was about 2.7 million before the packer was rebuilt (the decoder alone
1,835,311). The encoder with the new packer took 414,514 of the budget. In
both tables the cell count includes the macros, and the area is the
standard-cell area. The modules of the reworked unit were not run alone.
Their cells in the run of the whole unit (``make synth SYNTH_TOP=qae_spill``)
are:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Part
     - Now
     - Before
     - Estimate
   * - ``qae_spill_pack``
     - 121,413
     - 121,471
     - 121,471
   * - ``qae_spill_code``
     - 136,562
     - 138,483
     - 127,700
   * - ``qae_spill_cost``, four instances
     - 69,498 (19,329 for each 64-bit field, 11,511 for the row ID)
     - 135,728
     - 54,000
   * - rest of ``qae_spill_enc``
     - 18,833
     - 18,833
     - 18,833
   * - decoder lanes with their submodules
     - 3 x 218,792
     - 4 x 218,749
     - 3 x 218,749
   * - rest of ``qae_spill_dec``
     - 131,195
     - 125,824
     - 130,800
   * - unit
     - 1,133,877
     - 1,415,335
     - about 1,110,000

.. list-table::
   :header-rows: 1
   :widths: 16 11 11 9 12 12 29

   * - Run
     - Cells
     - Area (µm²)
     - Flops
     - Macros
     - Worst slack (ps)
     - Worst path
   * - ``qae_spill_enc``
     - 414,514
     - 49,242.5
     - 35,347
     - 20 ``fakeregfile_32x46`` (1,648.3 µm²) and 7 ``fakeregfile_64x64``
       (1,605.3 µm²)
     - 142.6
     - ``u_pack/group_head_q`` to ``u_pack/forward_q``, 69 cells, the path
       of the packer row below

Each module below was run the same way, with ``SYNTH_TOP`` and
``SYNTH_ABC_FAST`` naming the module. qae_spill_cost was built at its default
width of 64 bits, the widest of its four instances. The code stage and the
cost pipeline were not run again with the new packer, and their figures in
the encoder run are 138,483 cells and 19,594 to 38,713 cells.

.. list-table::
   :header-rows: 1
   :widths: 16 11 11 9 12 12 29

   * - Module
     - Cells
     - Area (µm²)
     - Flops
     - Macros
     - Worst slack (ps)
     - Worst path
   * - ``qae_spill_code``
     - 138,481
     - 14,953.8
     - 8,004
     - none
     - 856.6 (1,556.9 at a flop)
     - ``stall_i`` to ``beat_ready_o``, 6 cells. Between flops,
       ``s2_tag_q`` to ``s3_code_q`` with 1,596.2 ps, 35 cells.
   * - ``qae_spill_cost``
     - 38,719
     - 4,656.9
     - 2,935
     - none
     - 1,394.2
     - ``value_i`` to ``a_mapped_q``, 14 cells. Between flops, ``c_or_q``
       to ``d_cand_q`` with 1,465.8 ps, 43 cells.
   * - ``qae_spill_pack``, output shifter
     - 121,479
     - 14,871.5
     - 13,102
     - 7 ``fakeregfile_64x64`` (1,605.3 µm²)
     - 78.7
     - ``group_head_q`` through the plan of both beats and the tail read
       address to ``forward_q``, 68 cells. The next endpoints are the held
       read enable of the tail RAM (174.0 ps) and its read enable pins
       (220.7 ps).
   * - earlier ``qae_spill_pack`` with held tails
     - 592,138
     - 56,069.8
     - 14,296
     - 7 ``fakeregfile_64x64`` (1,605.3 µm²)
     - 85.3
     - ``u_info_fifo/out_data_o`` (partition of the next group) through
       its tail length, the gather plan and the pop of the group to
       ``u_info_fifo/buffer_q``, 77 cells
   * - earlier ``qae_spill_pack`` before held tails
     - 567,825
     - 54,882.7
     - 13,097
     - none
     - 435.0
     - ``g2_valid_q`` through the gather plan to ``u_info_fifo/buffer_q``,
       66 cells

No module has a failing path. The packer is the closest. Its planner
fills two beats from a chain of compares and adds over the head group, the
next group and the free words of every field, and the worst paths end at
the tail RAM read, which waits for the plan to know whose tail it needs.
The 78.7 ps are measured before placement, so the packer is the first place
to look if the unit fails after layout. A first run, with the forward
register of the tail RAM loaded only on a forward, gave 125,504 cells and
56.2 ps, because the 448 flops of that register waited for the plan. It now
loads on every tail write, which keeps the same behaviour because it is read
only when a forward is flagged. The earlier packer (592,138 cells) gathered
12 words a cycle into a 48-word output queue. The decoder modules
(``qae_spill_dec``, ``qae_spill_fetch``, ``qae_spill_parse``) were not run
alone. Their lanes are those of the page decoder, which met the clock
alone with 991.3 ps (see above).

qae_merge and qae_rungen by module
----------------------------------

The modules of both units were synthesized alone from the unit's file list,
mapped without ABC's choices. A parameter of the top module is set through
``VERILOG_TOP_PARAMS``, which the flow hands to the front end, for example:

.. code-block:: text

   VERILOG_TOP_PARAMS="Depth 2048" make synth-one SYNTH_TOP=qae_rungen_level \
        SYNTH_FLIST=rtl/rungen/unit.f SYNTH_ABC_FAST=qae_rungen_level FLOW_HOME=<flow>

The level was built at ``Depth`` 2048, which is level 8, the largest. With
its buffer in 136 ``fakeregfile_128x64`` macros it mapped to 192,761 cells
and 17,331 flops and failed by 327.3 ps, from ``cnt_q`` of a node to the
read address of the buffer (20 cells), because that address drove 136
macro pins. With the banks of one-port RAM no address net drives more than
four macros, and the level meets the clock with the figures below. The
macros take 56,100 µm² of its area, against 38,200 µm² before. The network row is the streaming pipeline (``make synth-one
SYNTH_TOP=qae_rungen_bitonic SYNTH_FLIST=rtl/rungen/unit.f
SYNTH_ABC_FAST=qae_rungen_bitonic``). The root node of qae_merge is
``qae_merge_node`` with ``Picks`` 2 and ``TagBits`` 5. The cell count
includes the macros, and the area is the area after the repair, macros
included.

.. list-table::
   :header-rows: 1
   :widths: 17 10 11 8 12 12 30

   * - Module
     - Cells
     - Area (µm²)
     - Flops
     - Macros
     - Worst slack (ps)
     - Worst path
   * - ``qae_rungen_intake``
     - 21,121
     - 3,666.1
     - 1,452
     - 12 ``fakeregfile_32x46``
     - 1,406.4
     - ``key_i`` to ``records_o``, 12 cells
   * - ``qae_rungen_bitonic``
     - 97,862
     - 12,954.0
     - 16,640
     - none
     - 990.1 (1,526.3 at a flop)
     - ``block_valid_i`` to ``block_pop_o``, 4 cells
   * - ``qae_rungen_level``, level 8
     - 210,884
     - 82,480.4
     - 21,988
     - 16 ``fakeram7_256x256``, 8 ``fakeram7_64x256``
     - 633.1
     - free page map to the page list of side A, 73 cells
   * - ``qae_rungen_write``
     - 28,780
     - 4,043.4
     - 5,079
     - none
     - 1,446.4
     - ``in_i`` to the request queue, 16 cells
   * - ``qae_merge_fetch`` with the rings
     - 190,648
     - 46,835.1
     - 10,033
     - 96 ``fakeregfile_128x64``
     - -98.4
     - ``rd_data_i`` to the write address of the key and tail RAMs, 13
       cells
   * - ``qae_merge_node``, root
     - 40,058
     - 4,488.7
     - 2,814
     - none
     - 386.8 (693.4 at a flop)
     - ``out_space_i`` to ``out_o``, 20 cells

The level first failed by 1,213.9 ps at 1,360 endpoints (191,300 cells,
60,500.5 µm², 16,805 flops). The 408 worst started at the map of free
pages, ran through the search for the lowest free page, which ABC mapped as
a chain of about 55 gates (1,680 ps), and ended at the write address of
the buffer. That address drives 136 macro pins, a net of 680 fF which
takes 2,215 ps in a single stage, because the repair neither buffers nor
splits it. The buffer is now written from registers a cycle after the take
(see the run generator design note), and no path into the write port fails.
Apart from the read address below, the worst endpoint now has 633.1 ps
(from the map of free pages to a page list).

With the register-file buffer the read address then failed, at all 952 of
its macro pins. The reader chooses a side from the room left in the nodes
(``cnt_q``) and then picks that side's page and offset, which took 840 ps
and 19 cells, and the unbuffered net of 136 pins then took 2,217 ps. In the
banked buffer the same choice goes through a bank multiplexer to four
macros, and no macro pin is among the 5,000 worst endpoints, which reach
1,028.1 ps of slack.

In the ring prefetch, the 192 worst endpoints start at the read data port,
which the budget puts 834 ps into the cycle, and end at the RAM write
addresses through a net of 96 macro pins (1,554 ps). Next come 1,323
endpoints from ``leaf_space_i`` to ``recs_q`` with -58.0 ps and 47 cells.
Inside qae_merge the first of these ports comes from the read buffer of
qae_axi and the second from ``cnt_q`` of a leaf node, so both start far
earlier in the cycle than the budget assumes, but neither was timed in
place.

The other modules meet the clock alone. The worst path of the root node
runs from ``out_space_i`` to ``out_o``. In qae_merge both ends of it belong
to the loop through top-K and the output room, which was not timed here.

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
     - Before the lane changes of the last two releases, two 1,160-bit bit
       windows per lane, each shifted by a variable amount every cycle (16
       right and 4 left shifters of 1,160 bits), the 164 AND-OR planes of
       the Rice tap select and a 4,096-bit line FIFO in flops read at two
       contexts' positions. Now one window of 19 words that moves by whole
       words, four tap spans and a group view cut from it, and the
       reconstruction stages (125,834 cells alone). There are five lanes,
       two in qae_pagedec and three in the reload decoder of qae_spill, and
       every one is mapped separately because the front end gives each
       instance its own module.
   * - ``qae_merge_node``
     - The candidate windows in flops with their shift multiplexers, and the
       64-bit slice comparators of every lane (twelve pairs in a node that
       picks two records per cycle). The same node sits in qae_merge and in
       the merge levels of qae_rungen. Before the windows were cut into a
       front stage and a ring, they were read at up to 254 indices, with 158
       multiplexers of 256 bits in each node of the upper levels.
   * - ``qae_rungen_bitonic``
     - Before the streaming pipeline, four engines that each held a block of
       16 records, with 80 pairs of 32-, 64- and 65-bit comparators and
       eleven 4,119-bit stage multiplexers (411,158 cells). Now the 16,640
       flops of the pipeline, each with its enable, are most of its 97,862
       cells.
   * - ``qae_hash_rob``
     - Before the rework, the indexed writes of the result RAM ports and of
       the slot state (32 multiplexers of 3,072 bits and 42 of 1,024 bits).
       Now the write port of every result RAM picks among eight lanes and
       the four beat lanes each read any of the 32 RAMs. The four probe-row
       RAMs of 2 Kbit stay flops behind the wrapper (54,248 of the 216,105
       standard cells of the unit alone).
   * - ``qae_hash_ins``
     - The 64-entry insert window in flops (about 29 Kbit) and its compare
       network of 129 comparators of 128 bits.
   * - ``qae_spill_code`` and ``qae_spill_pack``
     - The code stage forms 16 code words of up to 80 bits per beat and
       places them through three shifts of up to 320 bits and an append
       shift per field, and the packer keeps four field queues of 40 words
       in flops. The cost pipelines no longer keep a sum per option (see the
       qae_spill design note).
   * - ``qae_filter_pack``
     - Row-wide compaction multiplexers and three carried rows of a full
       row each (about 13 Kbit of flops).

Layout
------

``make pnr`` takes the engine through the OpenROAD flow (floorplan,
placement, clock tree, global and detailed routing) at the reduced table
and run-buffer sizes. The reduced engine is far past the 40,000 cells up to
which we place a block whole (qae_keynorm alone maps to 44,816 cells at
the reduced size with the flow's speed script), so it is placed unit by
unit. Every unit comes from the same config (``syn/config_reduced.mk``) and
the same SDC:

.. code-block:: text

   make pnr FLOW_HOME=<flow>                            # every unit of qae_top, one after another
   make pnr PNR_TOP=qae_grace_emit FLOW_HOME=<flow>     # one unit

Each unit is mapped with the area script, like the full size, and placed at
40% core utilization with a placement density of 0.55. Setup and hold are
checked at two corners, the slow one (``WC``) and the fast one (``BC``).
Every port except the clock has a maximum delay of 30% of the period
(834 ps) and a minimum delay of 5% (139 ps), so hold is checked against a
neighbour that launches early. Both are taken from the clock at the clock
pin of one of the unit's own flops (``-reference_pin``), because the
neighbour's flops hang on the same clock tree. Before clock tree synthesis
the clock is ideal and this changes nothing. After it, the insertion delay
reaches both ends of a port path, as it does inside the engine. Timed from
the clock port alone, every input of qae_grace_route failed hold by about
104 ps after clock tree synthesis, and the flow stopped when it reached its
limit of hold buffers (10,379 inserted). After the flow's final report, which
extracts parasitics from the routed wires, ``syn/pnr_report.tcl`` writes the
cell counts, the unrouted signal nets and the worst setup and hold slack of
each corner into ``6_signoff.rpt``. ``syn/check_pnr.py`` then fails the unit if that report
or one of its lines is missing, if a signal net has no wire, if the router
left a DRC violation, or if the worst setup or hold slack is negative at
either corner. It also prints the run time summed over the stage logs.

Results go to ``build/pnr/<unit>``.

qae_grace_emit, the smallest unit, is the first to pass the whole layout
(``make pnr PNR_TOP=qae_grace_emit``), on one core of a machine shared with
other builds. ``syn/check_pnr.py`` read these figures from its reports:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - qae_grace_emit
     - Value
   * - Cells after layout
     - 15,412 (2,002.1 µm²), of which 2,080 flops, no macros
   * - Nets
     - 16,266, none unrouted, no router DRC violation
   * - Setup and hold slack, slow corner (``WC``)
     - +820.7 ps and +30.8 ps
   * - Setup and hold slack, fast corner (``BC``)
     - +962.8 ps and +46.0 ps
   * - Run time and peak memory
     - 192.3 minutes, of which 148 in detailed routing, and 5.2 GB

qae_grace_emit passed with port delays taken from the clock port, before
the change above, and has not been run again since.

qae_grace_route (46,324 cells before placement at the reduced size) was run
with the port delays above (``make pnr PNR_TOP=qae_grace_route``). Clock
tree synthesis found no hold violation, and after global routing the worst
slack at the slow corner was +291.2 ps for setup and +47.3 ps for hold.
Detailed routing had not ended when these figures were written, so the unit
has not passed ``syn/check_pnr.py``. The other units of the reduced engine
have not been placed, so ``make pnr`` over all of them has not passed.

Reset of the gate netlist
~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-reset GATE_TOP=<unit> FLOW_HOME=<flow>`` simulates the routed
netlist of a unit (``6_final.v`` of its layout run, or the netlist named by
``GATE_NETLIST``) in Icarus with the platform's cell models, starting with
every flop unknown. Reset is asserted for four cycles with every input low
and then released between two clock edges. Every control output (a port
named with valid, ready, done, busy, idle or irq) must be known in the last
cycle of reset and in each of the 16 cycles after it. With reset held
inactive from the start, the same bench reports every control output of
qae_grace_emit as unknown, which shows that the check can fail.

The check passed on the routed netlist of qae_grace_emit (``6_final.v``),
with ``key_ready_o``, ``hash_ready_o``, ``res_valid_o`` and ``idle_o`` known
from the last cycle of reset on.
