Synthesis and timing
====================

Basswood-LLC is synthesized for ASAP7 with the RVT standard cells at the slow
corner (SS). The clock and port budgets are those of ``syn/bw_llc.sdc``: one
clock ``clk`` of 2222 ps (450 MHz), 50 ps of uncertainty for setup and
20 ps for hold, and 30% of the period as input and output delay on every
port. The synthesis timer reports setup only. The port delays count from
the clock at the clock pin of one register of the block (``-reference_pin``),
which the synthesis timer reads as the ideal clock itself, so synthesis
times the ports as against registers on the same ideal clock. The method and
its reason are given in the document "Layout and netlist checks", section
"Constraints". RAM wrappers are built with ``BW_ASAP7_MACROS`` defined and
``rtl/asap7_macros.f`` added, so every array over 4,096 bits becomes
``fakeram7`` or ``fakeregfile`` macros. The macros stay black boxes and are
timed by their Liberty models from the ASAP7 platform of
OpenROAD-flow-scripts. The synthesis tool and its scripts are described in the
document "Tools", section "Synthesis".

The reset input ``rst_n`` has the same input delays as the data inputs and
no constraint of its own. It feeds only the reset register at the block's edge,
or the slice's copy registers when a slice is synthesized alone, and every
other reset path starts at a registered copy (microarchitecture guide, section
"Reset distribution"). Reset paths are therefore timed between registers,
with a full period for setup, and hold is checked on them as on any data path
between registers.

Timing exceptions
-----------------

The constraints hold one timing exception. The power-good inputs
``way_power_ack`` keep the input delays of the data inputs and are also a
false path, because they are asynchronous to ``clk`` and pass a two-flop
synchronizer before any logic reads them (interface specification, section
"Way power-down"). The first synchronizer flop therefore has no setup or hold
check from the port. The request outputs ``way_power_req`` are register
outputs and have the output delays of every other port. Units without the
port skip the exception.

Running synthesis
-----------------

You start every unit and the summary with one command::

   make synth

A single unit is built with ``make synth-<unit>``. ``SYNTH_RTL`` points the
run at a copy of ``rtl/`` (for example a snapshot taken while the RTL is
changing), and ``SYNTH_THREADS`` sets the thread count (4 by default).

.. list-table::
   :header-rows: 1

   * - Unit
     - Top
     - Parameters
   * - ``llc``
     - ``bw_llc``
     - default build, flat
   * - ``top_shell``
     - ``bw_llc``
     - default build, ``bw_slice`` kept as a black box
   * - ``slice``
     - ``bw_slice``
     - default build (2048 sets, 16 ways, 48 MSHRs)
   * - ``slice_256k``
     - ``bw_slice``
     - 256 sets, 16 ways, 48 MSHRs (the slice that the layout uses), with
       its units kept for the equivalence check
   * - ``ingress``
     - ``bw_ingress``
     - port 0
   * - ``resp``
     - ``bw_resp``
     - port 0
   * - ``rsp_xbar``
     - ``bw_rsp_xbar``
     - 8 slices
   * - ``regs``
     - ``bw_regs``
     - default build
   * - ``maint``
     - ``bw_maint``
     - 8 slices, 16 ways, 2048 sets
   * - ``cost``
     - ``bw_cost``
     - 16 partitions, 16,384 history entries

The flat ``llc`` took 26 minutes on 4 threads on commit ``880e1b8`` and
peaked at 18.1 GiB of resident memory, so you need a machine with at least
20 GB free and should not start it beside another large run.

Each unit writes its netlist, cell and area reports, the worst paths and the
log to ``build/synth/<unit>/``. Units listed in ``syn/stages.txt`` also get
``stages.rpt``, the worst path of each named pipeline stage. The summary
prints one line per unit and its worst paths. ``make synth`` fails when a
report or a stage report is missing or incomplete, and when any unit has
negative slack.

How slack is measured
---------------------

The netlist is timed at the constraints as written, with an ideal clock and
wire loads estimated from the cell area. This figure is called the worst
slack below. Synthesis also prints its own estimate of the layout, which adds
the clock tree, port buffers and repair buffers. It is listed as the estimate.

The synthesis aims at 80% of the period, and every net that feeds four or more
register or macro data pins gets a buffer tree in the netlist. Aimed at the
full period, the estimate met the clock while the worst slack of the netlist
fell 93 to 269 ps short. The clock in the constraints is never changed.
Neither figure includes placed wires, so the layout at the slow and fast
corners remains the sign-off.

Results
-------

``make synth`` passed on commit ``880e1b8``, the RTL of release 1.3, with
``SYNTH_THREADS=4`` on a shared build machine. Every unit has positive worst
slack and a positive estimate, and no report or stage report is missing. The
whole target took 37 minutes, of which the flat top took 26 minutes and the
timing of its stages 4 more. Area includes the macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um²)
     - Worst slack (ps)
     - Total negative slack (ps)
     - Estimate (ps)
     - Register to register (ps)
   * - ``llc``
     - 3,355,528
     - 3,072
     - 7,978,560
     - +16.4
     - 0
     - +323
     - +16.4
   * - ``top_shell``
     - 318,023
     - 64
     - 58,432
     - +134.1
     - 0
     - +450
     - +269.0
   * - ``slice``
     - 378,579
     - 376
     - 989,927
     - +248.2
     - 0
     - +356
     - +270.8
   * - ``slice_256k``
     - 398,255
     - 436
     - 203,352
     - +23.9
     - 0
     - +212
     - +23.9
   * - ``ingress``
     - 7,339
     - 0
     - 1,019
     - +430.6
     - 0
     - +459
     - +450.3
   * - ``resp``
     - 55,519
     - 16
     - 11,319
     - +404.6
     - 0
     - +455
     - +429.1
   * - ``rsp_xbar``
     - 3,402
     - 0
     - 498
     - +518.2
     - 0
     - +441
     - +1,173.6
   * - ``regs``
     - 35,474
     - 0
     - 5,038
     - +337.0
     - 0
     - +446
     - +446.0
   * - ``maint``
     - 7,700
     - 0
     - 1,089
     - +299.2
     - 0
     - +450
     - +421.9
   * - ``cost``
     - 11,532
     - 8
     - 3,518
     - +123.1
     - 0
     - +159
     - +332.7


The flat top meets 450 MHz with 16.4 ps to spare. Its worst path lies between
registers in slice 4. It starts at stage D's fill op
(``u_pipe.u_lookup.d_op[14]``) and runs through the choice of the fill's
threshold controller into the lower bound of the average window
(``u_cost.u_period.lower_bound_q[30]``), over 33 cells. Two nets of fan-out 28
and 30 on it, each driven by an ``INVx1`` cell, take 386 ps. The 40 worst
endpoints of the report are all window bounds of slice 4 reached from the same
register, between +16.4 and +63.1 ps, so every other endpoint of the flat top
has at least +63.1 ps. The estimate of the flat top is +323 ps, with its latest
path from ``m_res`` of stage O in slice 1 into the write-back wait flags
(``u_writeback.wait_q``).

The worst path of ``slice_256k`` starts at the threshold scope bit of the
slice's configuration register (``cfg_q[517]``, field ``thresh_scope``) and
runs through the controller choice into ``u_cost.u_period.upper_bound_q[16]``,
over 42 cells, with a net of fan-out 32 driven by an ``INVx1`` cell (201 ps).
Its 40 worst endpoints are window bounds reached from ``cfg_q``, between +23.9
and +89.9 ps. ``make pnr`` synthesized the same unit again and wrote a netlist
byte for byte the same, and the layout guide gives its figures with wires.
The default ``slice`` has its worst path at the memory B ID input into
``u_writeback.state_q`` (+248.2 ps).

The worst path of ``top_shell`` is an input path from ``s_axi_arlen`` into
``req_q`` of the ingress of port 2 (+134.1 ps, 28 cells). The worst path of the
register block runs from ``paddr`` into ``prdata_q`` (+337.0 ps). The worst
path of ``cost`` alone runs from the configuration input into the captured
live threshold of the end stage (``u_period.live_end_q``). In a slice the
configuration comes from the slice's own register, so this path does not
occur there.

The stage lines of ``syn/stages.txt`` gave the figures below. The ``llc``
column is slice 0 for the tag pipeline, slice 3 for the read beat valid and
the cost lookup, and port 0 for the reorder linking.

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit alone
     - Unit alone (ps)
     - ``llc`` (ps)
   * - C, all paths (``tag_stage_c``)
     - ``slice``, ``slice_256k``
     - +363.7, +178.3
     - +460.4
   * - C, victim sort (``tag_victim_sort``)
     - ``slice``, ``slice_256k``
     - +524.6, +626.4
     - +653.9
   * - C, raw tag compare (``tag_compare``)
     - ``slice``, ``slice_256k``
     - +677.5, +901.3
     - not timed
   * - C, syndromes (``tag_syndrome``)
     - ``slice``, ``slice_256k``
     - +567.3, +539.1
     - not timed
   * - D, from its registers (``tag_stage_d``)
     - ``slice``, ``slice_256k``
     - +339.9, +68.7
     - +113.3
   * - Read beat valid to any end (``beat_valid``)
     - ``slice``
     - +634.3
     - +778.9
   * - Any start to the lookup register (``cost_lookup``)
     - ``slice``
     - +552.3
     - +490.2
   * - Any start to the lookup queue (``cost_queue``)
     - ``slice``
     - +341.3
     - +177.7
   * - Data array read into ``o_code`` (``data_read``)
     - ``slice_256k``
     - +968.5
     - not timed
   * - Correction in O (``data_correct``)
     - ``slice_256k``
     - +673.1
     - not timed
   * - Write data of M (``data_write``)
     - ``slice_256k``
     - +997.4
     - not timed
   * - Tail lookup of the read entries (``rob_lookup``)
     - ``resp``
     - +515.7
     - +336.4
   * - Join (``rob_join``)
     - ``resp``
     - +1,356.1
     - +1,351.1
   * - Write reorder unit to ``bid_q`` (``b_id``)
     - ``resp``
     - +850.0
     - not timed
   * - Write reorder unit to ``berr_q`` (``b_error``)
     - ``resp``
     - +860.1
     - not timed
   * - Event sum per partition (``counter_sum``)
     - ``regs``
     - +1,367.5
     - +1,368.6
   * - Occupancy change (``counter_delta``)
     - ``regs``
     - +761.2
     - not timed
   * - Low 32 bits (``counter_low``)
     - ``regs``
     - +584.8
     - +467.4
   * - High 16 bits (``counter_high``)
     - ``regs``
     - +1,336.0
     - not timed
   * - Occupancy total (``counter_occupancy``)
     - ``regs``
     - +460.1
     - +388.7
   * - Read latch of the high half (``counter_latch``)
     - ``regs``
     - +612.1
     - +1,443.8

Stage D of ``slice_256k`` (+68.7 ps) and of slice 0 in ``llc`` (+113.3 ps)
ends in the window bounds of the cost unit, and stage D of ``slice`` in a
high-cost count (``u_cost.u_period.high_count_q``). The lookup queue of
slice 3 in ``llc`` is reached from ``o_res`` of stage O (+177.7 ps).

Cost weighted by queue depth
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-slice_256k SYNTH_THREADS=2`` was run on commit ``093512e``,
whose RTL adds cost weighted by queue depth. No other unit, and not the flat
top, was synthesized on this RTL, so the table above still gives the other
figures. The unit meets 450 MHz, and the new paths are far from its worst
one.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``093512e``
     - ``880e1b8``
   * - Cells
     - 404,212
     - 398,255
   * - Area (um²)
     - 204,206.6
     - 203,352
   * - Worst slack (ps)
     - +63.8
     - +23.9
   * - Estimate (ps)
     - +316
     - +212
   * - In-flight counter (``qdepth_count``)
     - +361.7
     -
   * - Discount in T (``qdepth_discount``)
     - +711.2
     -
   * - Weighted delta in C (``qdepth_weighted``)
     - +970.7
     -
   * - Weighted delta into the classification (``qdepth_classify``)
     - +890.5
     -
   * - Stage D (``tag_stage_d``)
     - +113.3
     - +68.7
   * - Stage C (``tag_stage_c``)
     - +133.4
     - +178.3

The worst path is the same kind as before, from the threshold scope bit of
the slice's configuration register (``cfg_q[517]``) into the lower bound of
the average window (``u_cost.u_period.lower_bound_q[22]``). The in-flight
counter is reached from the memory port's ``rid`` input through the taken
beat decode. Stage C now ends at the victim sort (``d_early_candidates``),
reached from ``m_res`` of stage M.

Threshold controllers
---------------------

The threshold controllers select the fill's controller in the commit cycle
(microarchitecture guide, section "Threshold controllers"), and the path from
that choice into the average window bounds is the worst path of the flat top
and of ``slice_256k``. The netlists of ``make synth`` on commit ``880e1b8``
were timed again by its stage timing, given a list with one line per slice
for every path into the window bounds (``u_cost.u_period.lower_bound_q`` and
``upper_bound_q``), such as ``llc window_bound_s4 *
g_slice[4].u_slice.u_cost.u_period.*_bound_q*``. The last column counts the
nets of fan-out 20 or more on each path that an ``INVx1`` cell drives.
``cfg_q[517]`` is the threshold scope bit.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Start
     - End
     - Slack (ps)
     - Cells
     - ``INVx1`` nets of fan-out 20 or more
   * - ``llc`` slice 0
     - ``d_op[12]``
     - ``upper_bound_q[7]``
     - +113.3
     - 35
     - one, fan-out 30
   * - ``llc`` slice 1
     - ``d_op[14]``
     - ``upper_bound_q[6]``
     - +153.1
     - 33
     - two, fan-out 20 and 32
   * - ``llc`` slice 2
     - ``d_op[15]``
     - ``upper_bound_q[30]``
     - +117.4
     - 36
     - one, fan-out 32
   * - ``llc`` slice 3
     - ``d_op[12]``
     - ``lower_bound_q[24]``
     - +94.7
     - 35
     - one, fan-out 30
   * - ``llc`` slice 4
     - ``d_op[14]``
     - ``lower_bound_q[30]``
     - +16.4
     - 33
     - two, fan-out 28 and 30
   * - ``llc`` slice 5
     - ``d_op[12]``
     - ``upper_bound_q[17]``
     - +166.2
     - 37
     - one, fan-out 30
   * - ``llc`` slice 6
     - ``cfg_q[517]``
     - ``upper_bound_q[26]``
     - +406.2
     - 33
     - none
   * - ``llc`` slice 7
     - ``d_op[13]``
     - ``lower_bound_q[24]``
     - +213.0
     - 32
     - one, fan-out 20
   * - ``slice``
     - ``cfg_q[517]``
     - ``upper_bound_q[16]``
     - +326.2
     - 37
     - none
   * - ``slice_256k``
     - ``cfg_q[517]``
     - ``upper_bound_q[16]``
     - +23.9
     - 42
     - one, fan-out 32

The eight slices of the flat top are one RTL module, yet the same path
ranges from +16.4 ps to +406.2 ps, and the default slice built alone has
+326.2 ps where the 256 KiB slice has +23.9 ps. Seven of the ten paths have
an ``INVx1`` cell that drives a net of fan-out 28 or more. Why the copies
differ was not studied, so these figures do not bound the margin of this
logic in another run or another build. In the layout of ``slice_256k``, which
places and resizes these cells with wires, the worst setup path lies
elsewhere (layout guide, section "Results").

Not run
-------

The following were not run, and their results are not known:

* Hold timing. The synthesis timer reports setup only.
* The fast corner, and any corner other than SS.
* Equivalence to the RTL and simulation of the netlists of the units above,
  except the equivalence of ``slice_256k``.
* ``bw_req_xbar`` on its own. It has no clock and is timed only inside
  ``llc`` and ``top_shell``.
* Timing of builds other than the default and the 256 KiB slice.
* A layout of the flat top, so its slack includes no placed wires.

The layout of the 256 KiB slice and its equivalence check, and the
simulations of the ``min`` build's netlist, are described in the layout
guide.
