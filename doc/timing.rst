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
"Constraints". Runs before commit ``b3df633`` gave the delays against a
virtual clock with 400 ps of source latency and gave ``clk`` the same 400 ps
as ideal latency, which times every path of synthesis the same way. RAM wrappers are built with ``BW_ASAP7_MACROS`` defined and ``rtl/asap7_macros.f`` added, so every array
over 4,096 bits becomes ``fakeram7`` or ``fakeregfile`` macros. The macros
stay black boxes and are timed by their Liberty models from the ASAP7
platform of OpenROAD-flow-scripts. The synthesis tool and its scripts are
described in the document "Tools", section "Synthesis".

The reset input ``rst_n`` has the same input delays as the data inputs and
no constraint of its own. It feeds only the reset register at the block's edge,
or the slice's copy registers when a slice is synthesized alone, and every
other reset path starts at a registered copy (microarchitecture guide, section
"Reset distribution"). Reset paths are therefore timed between registers,
with a full period for setup, and hold is checked on them as on any data path
between registers. Runs on RTL before that change, such as the
``slice_256k`` run whose worst path started at ``rst_n``, timed every reset
as an input path.

The power-good inputs ``way_power_ack`` keep the input delays of the data
inputs and are also a false path. They are asynchronous to ``clk`` and pass a
two-flop synchronizer before any logic reads them (interface specification,
section "Way power-down"), so the first synchronizer flop has no setup or hold
check from the port. The request outputs ``way_power_req`` are register
outputs and have the output delays of every other port.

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

The flat ``llc`` needs about 19 GB of memory (18.9 GB at its peak on the RTL
of commit ``db7846e``) and took 21 minutes on 4 threads, so you need a
machine with at least 20 GB free and should not start it beside another
large run. On the RTL of commit ``ded7cbd`` it took 8 minutes on 6 threads,
and its memory was not measured. On the RTL of commit ``880e1b8`` it took
26 minutes on 4 threads on the shared machine and peaked at 18.1 GiB of
resident memory.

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

A first run of ``regs``, ``ingress``, ``resp`` and ``slice_256k`` aimed at the
full period. The estimate then showed each of them met by 0 to 39 ps, while
the worst slack of the netlist was 93 to 269 ps short. The synthesis
therefore aims at 80% of the period, and every net that feeds
four or more register or macro data pins gets a buffer tree in the netlist.
The clock in the constraints is never changed. Neither figure includes placed
wires, so the layout at the slow and fast corners remains the sign-off.

Results
-------

``make synth`` passed on the RTL of commit ``880e1b8``, which adds the
per-partition threshold controllers and the supply fault reporting to the
RTL of commit ``ded7cbd``. It ran in a work tree at that commit with
``SYNTH_THREADS=4``, on the shared build machine beside simulation runs of
other work. Every unit has positive worst slack and a positive estimate, and
no report or stage report is missing. The whole target took 37 minutes. The
flat top took 26 minutes, with a peak of 18.1 GiB of resident memory in
samples taken every 5 s, and the timing of its stages 4 more. Area includes
the macros. The last column repeats the worst slack of the run on commit ``ded7cbd`` (section
"Run on the RTL of commit ded7cbd").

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
     - ``ded7cbd`` (ps)
   * - ``llc``
     - 3,355,528
     - 3,072
     - 7,978,560
     - +16.4
     - 0
     - +323
     - +16.4
     - +41.7
   * - ``top_shell``
     - 318,023
     - 64
     - 58,432
     - +134.1
     - 0
     - +450
     - +269.0
     - +161.4
   * - ``slice``
     - 378,579
     - 376
     - 989,927
     - +248.2
     - 0
     - +356
     - +270.8
     - +88.7
   * - ``slice_256k``
     - 398,255
     - 436
     - 203,352
     - +23.9
     - 0
     - +212
     - +23.9
     - +243.3
   * - ``ingress``
     - 7,339
     - 0
     - 1,019
     - +430.6
     - 0
     - +459
     - +450.3
     - +430.6
   * - ``resp``
     - 55,519
     - 16
     - 11,319
     - +404.6
     - 0
     - +455
     - +429.1
     - +404.6
   * - ``rsp_xbar``
     - 3,402
     - 0
     - 498
     - +518.2
     - 0
     - +441
     - +1,173.6
     - +518.2
   * - ``regs``
     - 35,474
     - 0
     - 5,038
     - +337.0
     - 0
     - +446
     - +446.0
     - +392.9
   * - ``maint``
     - 7,700
     - 0
     - 1,089
     - +299.2
     - 0
     - +450
     - +421.9
     - +299.2
   * - ``cost``
     - 11,532
     - 8
     - 3,518
     - +123.1
     - 0
     - +159
     - +332.7
     - not built

The flat top meets 450 MHz with 16.4 ps to spare, 25.3 ps less than on
commit ``ded7cbd``. Its worst path now lies between registers, in slice 4.
It starts at stage D's fill op (``u_pipe.u_lookup.d_op[14]``) and runs
through the choice of the fill's threshold controller into the lower bound
of the average window (``u_cost.u_period.lower_bound_q[30]``), over 33
cells. Two nets of fan-out 28 and 30 on it, each driven by an ``INVx1``
cell, take 386 ps. The 40 worst endpoints of the report are all window
bounds of slice 4 (``lower_bound_q`` and ``upper_bound_q``) reached from the
same register, between +16.4 and +63.1 ps, so every other endpoint of the
flat top has at least +63.1 ps. That includes the input path from
``s_axi_arlen`` that was worst on commit ``ded7cbd``. Section "Threshold
controllers" gives the window bound paths of every slice.

``slice_256k`` fell from +243.3 ps to +23.9 ps. Its worst path starts at the
threshold scope bit of the slice's configuration register (``cfg_q[517]``,
field ``thresh_scope``) and runs through the controller choice into
``u_cost.u_period.upper_bound_q[16]``, over 42 cells, with a net of fan-out
32 driven by an ``INVx1`` cell (201 ps). Its 40 worst endpoints are window
bounds reached from ``cfg_q``, between +23.9 and +89.9 ps. ``make pnr``
synthesized the same unit again and wrote a netlist byte for byte the same,
and the layout guide gives its figures with wires. The default ``slice`` keeps its worst path at
the memory B ID input into ``u_writeback.state_q`` (+248.2 ps), with the
same cell count and slack as on commit ``dbd6fd4``.

The worst path of ``top_shell`` is an input path from ``s_axi_arlen`` into
``req_q`` of the ingress of port 2 (+134.1 ps, 28 cells). The register block
grew by the supply fault register, and its worst path runs from ``paddr``
into ``prdata_q`` (+337.0 ps). ``ingress``, ``resp``, ``rsp_xbar`` and
``maint`` give the figures of commit ``ded7cbd``. The estimate of the flat top is +323 ps, with its latest
path from ``m_res`` of stage O in slice 1 into the write-back wait flags
(``u_writeback.wait_q``), the same kind of path as before.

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
now ends in the window bounds of the cost unit, and stage D of ``slice`` in
a high-cost count (``u_cost.u_period.high_count_q``). The lookup queue of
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

Run on the RTL of commit ``ded7cbd``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` passed on the final RTL with way power-down, that of commit
``ded7cbd``. Every unit has positive worst slack and a positive estimate, and
no report or stage report is missing. The run was made in a clone at commit
``ad472ce``, whose ``rtl/``, ``syn/`` and ``tools/`` are the same as those of
``ded7cbd``. The units ran one after another on 6 threads
(``SYNTH_THREADS=6``). The whole target took 19 minutes, of which the flat
top took 8 minutes and the timing of its stages 3 more. Area includes the
macros.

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
     - 3,308,376
     - 3,072
     - 7,970,549
     - +41.7
     - 0
     - +321
     - +114.9
   * - ``top_shell``
     - 314,296
     - 64
     - 58,249
     - +161.4
     - 0
     - +454
     - +289.3
   * - ``slice``
     - 375,815
     - 376
     - 989,122
     - +88.7
     - 0
     - +393
     - +190.3
   * - ``slice_256k``
     - 391,307
     - 436
     - 202,423
     - +243.3
     - 0
     - +339
     - +261.5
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
     - 34,037
     - 0
     - 4,946
     - +392.9
     - 0
     - +445
     - +392.9
   * - ``maint``
     - 7,700
     - 0
     - 1,089
     - +299.2
     - 0
     - +450
     - +421.9

The flat top meets 450 MHz with 41.7 ps to spare and has no failing
endpoint. The last run before the history lookup register missed the clock
by 11.4 ps (section "Flat top on the RTL with stash writes"). Its worst path
is an input path of port 3, from ``s_axi_arlen[24]`` through the burst decode
of the ingress, five full adders long, into the home slice of the request
register (``g_port[3].u_ingress.req_slice_q``). A net of fan-out 32 driven by
an ``INVx1`` cell takes 206 ps of it. The 40 worst endpoints lie between
+41.7 and +126.1 ps. They are ``req_q`` and ``req_slice_q`` of the ingress of
ports 0, 2 and 3, all from ``s_axi_arlen``, and the cost unit's lookup queue
of slice 7. The ingress built alone has no path under +430.6 ps. The flat top
drives a net of fan-out 32 on this path with a single ``INVx1``, the pattern
of the earlier misses, but the two netlists were not compared path by path.

The worst path between registers runs in slice 7 from the count of output
queue 3 (``g_out[3].u_out_q.u_fifo.count_q``) through the pipeline hold and
the fill commit into ``u_cost.queue_q``, with +114.9 ps over 28 cells. This
is the second route into the lookup queue that section "History lookup
register" describes, which missed the clock by 17.4 ps in the second flat
run. Two nets of fan-out 28 and 30 on it, each driven by an ``INVx1`` cell,
take 391 ps. The estimate of the flat top is +321 ps. Its latest path runs
from ``m_valid`` of stage M into the write-back wait flags of slice 4
(``u_writeback.wait_q``), the same kind of path as in the second flat run on
commit ``1682875``. The estimate report (``estimate.rpt``) gives this path
−123.7 ps, because it measures against the 80% aim rather than the period.
The −172.1 ps quoted for the second run (section "Flat top on the RTL with
stash writes") is probably the same report's figure, but that report is no
longer on hand, so this was not checked.

The worst path of ``slice`` is an input path, from the memory B ID
(``mem.bid``) through the ID match of the write-back entries into
``u_writeback.state_q`` (+88.7 ps, 16 cells). The port drives two nets of
fan-out 29 and 18 through ``INVx1`` cells, which take 397 ps. No earlier
run of ``slice`` had a path under +137.8 ps, and the reason for the loss was
not studied. In ``llc`` the memory ports are top-level inputs with the same
input delay, and no such path is among the 40 worst endpoints, so each
has at least +126.1 ps there. The worst path of ``slice_256k`` is of the
same kind (+243.3 ps, into ``u_writeback.state_q``). ``slice_256k`` now has
416 ``fakeram7_256x32`` macros for the per-way data RAMs and the tags, and
20 ``fakeregfile_64x64``. The worst path of ``top_shell`` runs from
``paddr`` into ``prdata_q`` of the register block (+161.4 ps), and the
other units keep more than 290 ps.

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
     - +344.4, +303.6
     - +482.8
   * - C, victim sort (``tag_victim_sort``)
     - ``slice``, ``slice_256k``
     - +563.1, +450.3
     - +575.1
   * - C, raw tag compare (``tag_compare``)
     - ``slice``, ``slice_256k``
     - +925.6, +989.5
     - not timed
   * - C, syndromes (``tag_syndrome``)
     - ``slice``, ``slice_256k``
     - +581.6, +610.0
     - not timed
   * - D, from its registers (``tag_stage_d``)
     - ``slice``, ``slice_256k``
     - +319.6, +308.4
     - +193.1
   * - Read beat valid to any end (``beat_valid``)
     - ``slice``
     - +674.6
     - +714.3
   * - Any start to the lookup register (``cost_lookup``)
     - ``slice``
     - +503.8
     - +469.7
   * - Any start to the lookup queue (``cost_queue``)
     - ``slice``
     - +319.6
     - +239.1
   * - Data array read into ``o_code`` (``data_read``)
     - ``slice_256k``
     - +856.5
     - not timed
   * - Correction in O (``data_correct``)
     - ``slice_256k``
     - +667.1
     - not timed
   * - Write data of M (``data_write``)
     - ``slice_256k``
     - +963.6
     - not timed
   * - Tail lookup of the read entries (``rob_lookup``)
     - ``resp``
     - +515.7
     - +466.2
   * - Join (``rob_join``)
     - ``resp``
     - +1,356.1
     - +1,324.5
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
     - +1,403.6
     - +1,290.7
   * - Occupancy change (``counter_delta``)
     - ``regs``
     - +783.0
     - not timed
   * - Low 32 bits (``counter_low``)
     - ``regs``
     - +580.2
     - +530.5
   * - High 16 bits (``counter_high``)
     - ``regs``
     - +1,315.3
     - not timed
   * - Occupancy total (``counter_occupancy``)
     - ``regs``
     - +401.6
     - +321.1
   * - Read latch of the high half (``counter_latch``)
     - ``regs``
     - +574.2
     - +1,082.5

In stage C of both slice builds the worst path now starts at the input
``way_power`` and ends at the range scope of a maintenance op
(``u_pipe.u_lookup.d_maint_scope``). In the flat top that input comes from a
register of the way power controller, and stage C of slice 0 has +482.8 ps.
Stage D of slice 0 in ``llc`` ends in the MSHR targets
(``u_pipe.u_mshr.targets_q``, +193.1 ps), where ``slice`` has its worst
stage D path into the lookup queue.

Read beat valid in every slice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/stages.txt`` times the read beat valid in slice 3 only. The netlist of
``llc`` was therefore timed again by the stage timing of ``make synth``,
given a list of three paths for each slice in place of ``syn/stages.txt``,
with lines such as ``llc beat_to_queue_s3
g_slice[3].u_slice.u_writeback.r_valid_q* g_slice[3].u_slice.u_cost.queue_q*``.
No path runs from ``u_writeback.r_valid_q`` into ``u_cost.queue_q`` in any of
the eight slices. The read beat valid reaches the lookup register
(``u_cost.lookup_line_q``), and the worst path into the lookup queue starts
in stage D, in stage O or at an output queue count.

.. list-table::
   :header-rows: 1

   * - Slice
     - ``r_valid_q`` to ``queue_q``
     - ``r_valid_q`` to ``lookup_line_q`` (ps)
     - Any start to ``queue_q`` (ps)
     - Start of that path
   * - 0
     - no path
     - +859.9
     - +423.2
     - ``u_pipe.u_lookup.d_op``
   * - 1
     - no path
     - +998.2
     - +379.3
     - ``u_pipe.u_lookup.d_op``
   * - 2
     - no path
     - +890.5
     - +374.4
     - ``u_pipe.u_lookup.d_op``
   * - 3
     - no path
     - +931.1
     - +239.1
     - ``u_pipe.u_back.o_res``
   * - 4
     - no path
     - +869.9
     - +248.0
     - ``g_out[3].u_out_q.u_fifo.count_q``
   * - 5
     - no path
     - +854.4
     - +246.6
     - reset copy of slice 0 (``u_reset.rst_n_copy``)
   * - 6
     - no path
     - +867.3
     - +187.6
     - ``g_out[3].u_out_q.u_fifo.count_q``
   * - 7
     - no path
     - +676.8
     - +114.9
     - ``g_out[3].u_out_q.u_fifo.count_q``

Synthesis joined the reset copies of the flat top into two registers behind
``u_reset_edge``, the copy of port 0 (``g_port[0].u_reset_port``) and that of
slice 0 (``g_slice[0].u_slice.u_reset``), so the worst path into the lookup
queue of slice 5 starts at slice 0. The joined copies are timed between
registers like any other reset path.

Earlier runs
~~~~~~~~~~~~

The figures below were measured by ``make synth`` unit by unit, before way
power-down was added. The column "Before" holds the worst slack of the run
on a copy of the RTL taken on 20 December 2026 at 12:09 UTC, before the
changes described under "Changes for the clock". The other columns come from the runs after those changes:
``slice``, ``slice_256k`` and ``regs`` alone on the RTL before the
maintenance engine was merged, and ``llc`` on the RTL of commit ``db7846e``,
which holds every unit, the maintenance engine and the tag-error changes
(``make synth-llc``). ``ingress`` and ``rsp_xbar`` were
not run again, because their RTL has not changed since the first run.
``top_shell`` was not run again. The ``maint`` row was measured by ``make
synth-maint`` on the RTL of the maintenance engine, and the ``resp`` row by
``make synth-resp`` on the RTL that keeps a reorder answer arriving during
linking. Area includes the macros.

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
     - Before (ps)
   * - ``llc``
     - 3,263,220
     - 2,624
     - 7,880,366
     - +59.4
     - 0
     - +313
     - +69.5
     - −342.2
   * - ``top_shell``
     - 268,337
     - 32
     - 46,272
     - +34.4
     - 0
     - +356
     - +34.4
     - +34.4
   * - ``slice``
     - 365,519
     - 324
     - 978,195
     - +298.1
     - 0
     - +419
     - +298.1
     - −133.0
   * - ``slice_256k``
     - 358,917
     - 74
     - 171,911
     - +324.6
     - 0
     - +423
     - +324.6
     - −121.0
   * - ``ingress``
     - 7,242
     - 0
     - 1,008
     - +346.8
     - 0
     - +463
     - +739.2
     - +346.8
   * - ``resp``
     - 54,035
     - 8
     - 9,685
     - +375.5
     - 0
     - +446
     - +383.4
     - +386.0
   * - ``rsp_xbar``
     - 3,402
     - 0
     - 498
     - +518.2
     - 0
     - +441
     - +1,173.6
     - +518.2
   * - ``regs``
     - 26,352
     - 0
     - 3,792
     - +377.3
     - 0
     - +471
     - +483.9
     - +305.0
   * - ``maint``
     - 6,717
     - 0
     - 947
     - +353.6
     - 0
     - +477
     - +525.2
     - not run

``make synth-slice_256k`` was also run on the RTL in which the tag
corrections became a four-entry queue in stage D, before the replay slot and
admission changes were merged. It gave 363,370 cells, 172,481 um² and a
worst slack of +316.3 ps, on a path from the write-back buffer's copy orders
into the fill buffer queue, with +355.7 ps in stage D (``tag_stage_d``). The
RTL that holds both changes has not been synthesized.

The worst path of ``resp`` runs from the response tag input into the burst
offset of the R register (``cur_wrap_low_q``). The tail lookup of the read
entries (stage ``rob_lookup``, to ``join_*``) has +472.0 ps and the join
(``rob_join``) +1,316.8 ps. A run of ``make synth-resp`` on the RTL before
early answers were kept gave +348.1 ps, on the same kind of path into
``cur_offset_q``, and +481.8 ps and +1,378.0 ps for the two stages. The
change does not touch the load of the R register, so the difference between
the two runs comes from synthesis.

The flat top was built three times. The first run, on the RTL with the first
change to the reorder linking, missed the clock by 199.3 ps, against 342.2 ps
before, and its total negative slack fell from −67,501 ps to −8,511 ps. Its
failing endpoints were of three kinds: the wait decision of the tail lookup
(``join_behind_q``, −199.3 ps), the record of the read entry selected for the
RAM stage (``stage_info_q``, −136 ps), both after the round-robin select of
the 128 read entries, and the victim sort in stage C of slice 6
(``d_early_candidates``, −94 ps), starting at the set of the op in M. The
second run, on the RTL with the second change (see below), clears all three.
It misses the clock at three endpoints only, all in slice 4, on the route
from the space of an output queue through the pipeline hold and the fill
commit of stage D into the cost unit's lookup queue (``u_cost.queue_q``, up
to −17.4 ps). The same route has +397.9 ps in ``slice`` built alone. The
tail lookup of the read entries (to ``join_*``) now has +429.5 ps. The
third run, on the RTL of commit ``db7846e`` with the maintenance engine, the
tag-error changes and the index guards, meets the clock. Its worst path runs
from the input ``psel`` through the APB decode into the error log of the
register block (``u_regs.u_errlog.uncorrectable_q``, +59.4 ps), and its worst
path between registers from the write reorder select of port 0 into the B
register (``g_port[0].u_resp.bid_q``, +69.5 ps). The route into the cost
unit's lookup queue no longer appears among the worst endpoints.

The ``top_shell`` count holds the four ingress and response units, both
crossbars, the register block and the top glue, but not the slices. Paths
into and out of the black-box slices are timed with the tool's default
budget for a box without a timing model, so they say little. Its row is that
of the first run.

Changes for the clock
~~~~~~~~~~~~~~~~~~~~~

The slice built alone missed the clock on the route from the input
``cfg.way_mask`` through victim choice in stage D, the eviction decision and
the line compare of the write-back buffer into the wait flag of a new
write-back entry. Stage C now selects the way mask of the op's partition,
forwards the state rows of the ops in M and E and sorts the ways for victim
choice (``bw_repl_eligible``). Stage D takes the registered sort and sorts
again only when the op one ahead wrote the same set or the mask changed while
the op was held in D. Each slice registers the rest of ``cfg_t`` at its edge.
The register block now drives its stored registers directly, so a write
still acts in the second cycle after the access phase. The route into the
write-back wait flags now has +344.6 ps in ``slice`` and +367.7 ps in
``slice_256k``, starting at the result of the op in M.

The flat top missed the clock in the read and write reorder-entry linking.
Linking now takes two cycles. The first looks up the tail of the ID and a
per-ID live flag, and the second writes the new entry from registers, with
the entry as a one-hot vector. The live flags are cleared from the leave
indices registered a cycle earlier. The response unit also reads the record
of a staged read entry a cycle after its select, from the registered index,
and keeps that entry from being offered again meanwhile.

The counter read latches of the register block took the address from
``paddr`` through the counter select and an add. The high half is now
latched a cycle after the low half is read, from the registered address. It
then already holds the carry of the read cycle, so the add is gone.

Worst paths of the earlier runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Start
     - End
     - Logic on the path
   * - ``llc``
     - +59.4
     - input ``psel``
     - ``u_regs.u_errlog.uncorrectable_q``
     - 24 cells of APB decode and the error log update
   * - ``slice``
     - +298.1
     - ``u_writeback.u_copy_orders.read_ptr_q``
     - ``u_fill_buf.queue_q``
     - 29 cells
   * - ``slice_256k``
     - +324.6
     - ``u_writeback.u_copy_orders.read_ptr_q``
     - ``u_fill_buf.queue_q``
     - 30 cells
   * - ``resp``
     - +375.5
     - input ``rsp`` (response tag)
     - ``cur_wrap_low_q``
     - 15 cells of R register load
   * - ``regs``
     - +377.3
     - input ``penable``
     - ``u_errlog.uncorrectable_q``
     - 19 cells of APB decode into the error log
   * - ``maint``
     - +353.6
     - input ``ready`` (slice 3)
     - ``tokens_q``
     - 21 cells: slot take, load decision and the 16-bit token count

Tag pipeline stages C and D
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The design review (Plan review) found that stage C (syndrome, correction,
compare) and stage D (victim choice, LFSR pick, data RAM address) each needed
about a full cycle. The RTL answered with a raw compare beside the syndromes
and with a replay on a nonzero syndrome, and later by moving the victim sort
into stage C. The stages are timed apart from the netlist. Stage C is every
path that ends at a ``u_pipe.d_*`` register, and the victim sort is the part
of it that ends at ``u_pipe.d_early_*``. Stage D is every path that starts at
a ``u_pipe.d_*`` register.

.. list-table::
   :header-rows: 1

   * - Stage
     - ``slice`` before (ps)
     - ``slice`` (ps)
     - ``slice_256k`` before (ps)
     - ``slice_256k`` (ps)
     - ``llc``, slice 0, before (ps)
     - ``llc``, slice 0 (ps)
     - ``llc``, slice 0, third run (ps)
   * - C, all paths
     - +600.6
     - +479.0
     - +382.2
     - +515.4
     - +582.6
     - +131.4
     - +571.5
   * - C, victim sort
     - not timed
     - +479.0
     - not timed
     - +515.4
     - not timed
     - +131.4
     - +684.6
   * - C, raw tag compare
     - +1,254.8
     - +876.6
     - +415.1
     - +831.4
     - not timed
     - not timed
     - not timed
   * - C, syndromes
     - +1,076.7
     - +809.6
     - +449.6
     - +800.7
     - not timed
     - not timed
     - not timed
   * - D, from its registers
     - +193.0
     - +397.9
     - +222.7
     - +400.8
     - +201.7
     - +231.9
     - +427.7

In the slice builds the victim sort is now the worst path of stage C. It runs
from the op in M (the set match and the result of that op) through the row
forwarding and the sort. Stage C lost about 120 ps in ``slice`` and gained
133 ps in ``slice_256k``, where the worst C path before ran through the
pipeline advance signal. Stage D gained about 200 ps in both. Its worst path
in ``slice`` runs from ``d_op`` into the cost unit's lookup queue
(``u_cost.queue_q``), and in ``slice_256k`` into the write-back read orders.
The slice figures were taken before stage C took its forwarding set matches
from registers written in T.

In the second flat run, slice 0 had +131.4 ps in stage C and +231.9 ps in
stage D. Stage D there runs from ``d_op`` into the cost unit's lookup queue,
as in ``slice``. The figures vary between slices, and slice 4 misses the
clock on a route into that queue, as described under Results.

The maintenance ops add a range compare to stage C and the choice of the lead
way and its group to stage D. A run of ``make synth-slice`` with the
maintenance ops but before the victim sort moved to stage C gave stage C
+408.8 ps (worst path into ``d_maint_scope``, the range compare) and stage D
+172.2 ps. The tables above were not measured again with both changes merged.

Partition counters
~~~~~~~~~~~~~~~~~~

The design review (Plan review) found that a partition counter fed by eight
slices in one cycle needed a popcount and a 48-bit add in one stage. The RTL
registers the events, sums them a stage later and splits each counter with a
registered carry. The stages are timed in ``regs`` and in the flat top.

.. list-table::
   :header-rows: 1

   * - Stage
     - ``regs`` (ps)
     - ``llc``, second run (ps)
     - ``llc``, third run (ps)
   * - Event sum per partition (``evt_q`` to ``increment_q``)
     - +1,380.3
     - +1,351.4
     - +1,366.0
   * - Occupancy change (``evt_q`` to ``occupancy_delta_q``)
     - +763.0
     - not timed
     - not timed
   * - Low 32 bits (``increment_q`` to ``count_lo_q``)
     - +587.7
     - +456.9
     - +486.9
   * - High 16 bits (``carry_q`` to ``count_hi_q``)
     - +1,355.3
     - not timed
     - not timed
   * - Occupancy total (``occupancy_delta_q`` to ``occupancy_q``)
     - +498.6
     - +277.1
     - +200.4
   * - Read latch of the high half (to ``latch_q``)
     - +626.8
     - +414.7
     - +674.2

Every counter stage meets the clock.

Index guards
~~~~~~~~~~~~

Every read by an index into an array whose size is not a power of two is
compared with that size (microarchitecture guide, section "RAMs"). In the
default build this adds a compare to the reads of the MSHR file, the fill
buffers, the FIFO heads and the write-back read bookkeeping, all at 48
entries. ``make synth-slice`` was run on the RTL just before the guards and on
the RTL with them. The paths below were timed on both netlists by the stage timing
of ``make synth``, given a list of these paths in place of
``syn/stages.txt``.

.. list-table::
   :header-rows: 1

   * - Path
     - Before (ps)
     - With guards (ps)
   * - Worst slack of ``slice``
     - +230.9
     - +226.7
   * - ``u_writeback.u_copy_orders.read_ptr_q`` to ``u_fill_buf.queue_q``
     - +230.9
     - +371.4
   * - ``u_pipe.d_*`` to ``u_cost.queue_q``
     - +515.4
     - +580.9
   * - ``u_fill_buf.head_q`` to ``u_pipe.t_op``
     - +599.0
     - +610.8
   * - From ``u_pipe.d_mshr_idx``
     - +680.1
     - +741.4
   * - Any start to ``u_pipe.t_op``
     - +258.3
     - +226.7

The worst path before the guards, from the read pointer of the copy orders
into the fill-ready queue, passes the guarded FIFO head and gained 140.5 ps.
With the guards the worst path runs from the request valid of port 0 into
stage T, through the port arbiter and the two-entry input FIFOs, whose
compare folds away. Its loss of 31.6 ps is therefore put down to the spread
between two runs of the synthesis, which trades spare time for area. The
slice's +230.9 ps before the guards is below the +298.1 ps of the table
above, which was measured before the maintenance engine was merged. The RTL
with both the guards and the maintenance replay slot has not been
synthesized.

Data array read
~~~~~~~~~~~~~~~

The layout of the 256 KiB slice missed the clock on the data array read, from
the row select of the data RAM wrapper through the read multiplexer of the 32
data macros and the SECDED decoders into the fill buffer and the data error
flags (layout guide, section "Results"). Stage E now registers the raw
codewords (``u_pipe.u_back.o_code``), and stage O decodes them. ``make
synth-slice_256k`` was run on the RTL just before this change (commit
``db7846e``) and on the RTL with it. Both runs used the stage list of ``syn/stages.txt``, in which
``data_read``, ``data_correct`` and ``data_write`` were added, with the two
stages that need ``o_code`` replaced in the run before by the paths into
``u_fill_buf.poison_q`` and ``u_pipe.u_back.data_err``. The paths from the row
select and into the two worst endpoints were timed on both netlists by the
same stage timing, given a list of these paths.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - With the codeword register
   * - Cells (registers)
     - 364,120 (79,086)
     - 365,110 (79,676)
   * - Area (um²)
     - 172,427
     - 172,617
   * - Worst slack (ps)
     - +318.6, input ``maint.valid`` to ``u_pipe.t_op``
     - +145.3, ``cfg_q`` to ``u_cost.u_period.band_lo_end_q``
   * - Estimate (ps)
     - +383
     - +338
   * - From ``u_data.u_ram.g_macro.u_asap7.g_rows.read_row_q`` (ps)
     - +686.9, to ``u_fill_buf.data_q``
     - +1,594.4, to ``u_pipe.u_back.o_code``
   * - Any start to ``u_fill_buf.poison_q`` (ps)
     - +618.9
     - not timed
   * - Any start to ``u_pipe.u_back.data_err`` (ps)
     - +708.1, from the row select
     - not timed
   * - Stage ``data_read``, any start to ``o_code`` (ps)
     - no such register
     - +891.5, from the output queue count through the hold
   * - Stage ``data_correct``, from ``o_code`` (ps)
     - no such register
     - +466.0, to the storage of an output queue
   * - Stage ``data_write``, from ``u_fill_buf.data_q`` (ps)
     - +957.5, to the write data pins of a data macro
     - +926.1, to the write data pins of a data macro
   * - Any start to ``u_cost.u_period.band_lo_end_q`` (ps)
     - +489.2, from the input ``rst_n``
     - +145.3
   * - Any start to ``u_pipe.t_op`` (ps)
     - +318.6
     - +360.5

The path from the row select gained 907.5 ps, because it now ends at the
codeword register. The correction in stage O and the write data of stage M
(fill buffer read, SECDED encoder and the macro write pins) keep more than
460 ps. The worst path of the run with the change lies in the cost unit's
period logic, whose RTL is unchanged, and the same endpoint had +489.2 ps in
the run before. Earlier runs of this unit gave +264.0 ps and +327.0 ps on
paths into other period registers of the cost unit (below). The difference
is therefore put down to the spread between runs of the synthesis. The
layout has not been run on the RTL with the codeword register, so the effect
of the wires is not known.

Further runs
------------

The flat top met the clock on its third run, on the RTL of commit
``db7846e``. The first two runs missed it by 199.3 ps and 17.4 ps, as
described under Results. ``top_shell`` and ``regs`` were not run again
on the RTL with the maintenance engine merged until the final run on commit
``ded7cbd`` (section "Results").

``make synth-slice`` on the current RTL, with the maintenance engine, the
tag-error changes, the replay slot and the index guards, gave 370,335 cells
(324 macros), 978,720 um², a worst slack of +255.0 ps from
``u_writeback.u_copy_orders.read_ptr_q`` to ``u_cost.queue_q`` and an
estimate of +366 ps. Stage C had +564.4 ps, its victim sort +567.1 ps, the
raw tag compare +865.7 ps, the syndromes +829.9 ps and stage D +259.6 ps,
the last into the write-back wait flags (``u_writeback.wait_q``).

``make synth-slice_256k`` was run again on the merged RTL, with the
maintenance engine and the tag-error changes, for the layout. It gave
363,544 cells (74 macros), 172,355 um², a worst slack of +327.0 ps from the
input ``rst_n`` to ``u_cost.u_period.limit_hi_end_q`` and an estimate of
+423 ps. Stage C had +510.6 ps, its victim sort +516.5 ps and stage D
+456.3 ps. The layout of that netlist misses the clock, as the layout guide
describes. After the replay slot and admission changes
to the tag pipeline and the replay queue were merged (commit ``856eb33``), a
further run gave 363,340 cells, 172,311 um², a worst slack of +264.0 ps from
``cfg_q`` to ``u_cost.u_period.limit_lo_end_q`` and an estimate of +360 ps.
Stage C and its victim sort then had +296.4 ps and stage D +359.1 ps. That
netlist has not been laid out.

On the RTL of release 1.0 (commit ``461d017``), with the data codeword
register of stage E, the tag pipeline kept as units and the line-order fix of
stage D, ``make synth-slice_256k`` gave a worst slack of +332.8 ps. Stage C
had +345.3 ps, its victim sort +345.3 ps, the raw tag compare +963.3 ps, the
syndromes +875.4 ps and stage D +394.7 ps. The data array read into the
codewords of stage E (``data_read``) had +801.7 ps, their correction in O
(``data_correct``) +664.7 ps, and the write data of stage M
(``data_write``) +949.1 ps. ``slice`` was not run on this RTL.

``make synth-llc`` on the same RTL, with the constraints of the third to
sixth layout runs (the virtual port clock and 400 ps of clock latency),
missed the clock. It gave 3,273,738 cells, 7,881,862 um², a worst slack of
−164.7 ps and a total of −7,058 ps, with an estimate of +248 ps. Every
failing endpoint lies in the write reorder unit of port 2, on the path from
the select priority register (``g_port[2].u_resp.u_wr_order.u_select.priority_q``)
into ``linked_q``, ``done_q`` and ``busy_q``. The path passes three nets of
fan-out 25 to 31 driven by single inverters and buffers, which take about
680 ps of it. The RTL of the response unit is that of the third flat run,
which met the clock with +69.5 ps on the same kind of path, so the miss comes
from the synthesis of the whole top and not from a change in that unit. It is
not fixed. Stage C of slice 0 had +372.7 ps, its victim sort +405.0 ps and
stage D +251.0 ps. The tail lookup of the read entries (``rob_lookup``) had
+201.5 ps.

Stash writes add a stash decode in the ingress, the stash fields of the MSHR
file, a 2-bit select in front of the fill cost register and 16 stash counters
in the register block. On that RTL, ``make synth-ingress`` gave 7,253 cells,
1,012 um² and a worst slack of +310.1 ps, on the AR decode from ``arlen`` to
the reorder record, which the change does not touch. ``make synth-regs`` gave
33,632 cells, 4,835 um² and a worst slack of +385.5 ps from ``penable`` into
the error log. Its counter stages had between +574.5 ps (``counter_low``) and
+1,387.3 ps (``counter_sum``). ``make synth-slice`` gave 373,195 cells (324
macros), 979,215 um², a worst slack of +143.9 ps and an estimate of +346 ps.
The worst path runs in stage D from the op kind (``d_op``) through the fetch
decision into the read orders of the write-back buffer
(``u_writeback.u_read_orders.storage``), with no stash logic on it. Stage C
and its victim sort had +276.1 ps, the raw tag compare +1,165.5 ps and the
syndromes +1,078.6 ps. The ingress ran with 2 threads and the other two units
with 4, one unit at a time, beside tests on the shared machine.

For comparison, ``make synth-slice`` was run on the same day on a copy of the
RTL just before stash writes (commit ``0112ec4``). It gave 371,085 cells,
978,817 um², a worst slack of +235.5 ps from ``cfg_q`` into the period end
of cost learning and an estimate of +444 ps. Stage C had +548.1 ps, its victim
sort +567.6 ps and stage D +383.4 ps. The worst paths of the two runs carry no
stash signal, and stage C, whose logic the change does not touch, lost about
270 ps between them. Stage C of the earlier runs in "Further runs" ranged from
+296.4 ps to +567.1 ps. The loss is therefore thought to be variation of the
synthesis rather than a cost of the stash logic, but only these two runs were
made, so this is not shown. Every unit still meets the clock.

``make synth-slice_256k`` on the RTL of commit ``e72ebb0``, with the
registered reset copies, gave 174,466 um² and a worst slack of +277.3 ps,
from ``u_cost.u_period.high_count_q`` into ``u_cost.u_period.threshold_q``.
Synthesis joined the slice's six reset copies into one register
(``u_reset.rst_n_copy[0]``), and its data pin is the only load of ``rst_n``.
Every reset path of this run therefore starts at that register and has at
least +277.3 ps. Stage C had +540.8 ps, its victim sort +540.8 ps and stage D
+391.9 ps. This netlist has not been laid out.

``make synth-slice`` on the RTL that drops unexpected memory responses
(commit ``f2ed64d``) gave 370,174 cells (324 macros), 978,964 um², a worst
slack of +170.2 ps from ``u_pipe.u_lookup.d_op`` to ``u_pipe.u_mshr.targets_q``
in stage D and an estimate of +408 ps. Stage C had +472.7 ps, its victim sort
+515.2 ps, the raw tag compare +981.3 ps and the syndromes +908.5 ps. The
worst path does not pass the write-back buffer. Its nets of fan-out 18 to 29
are driven by single ``INVx1`` cells, which take about 370 ps of it. The same
target with ``SYNTH_RTL`` pointed at a copy of the RTL just before the change
(commit ``0112ec4``, the RTL of release 1.0 in the slice) gave 371,085 cells,
978,817 um², a worst slack of +235.5 ps from ``cfg_q`` to
``u_cost.u_period.live_end_q`` and an estimate of +444 ps, with stage D at
+383.4 ps, stage C at +548.1 ps and its victim sort at +567.6 ps. The change
adds no logic to the stage D path, so the drop is taken to come from the
buffering of those nets in this run. No further run checked this. ``make synth-regs`` on the same RTL gave
29,332 cells, 4,275 um², a worst slack of +421.0 ps in the occupancy counters
and an estimate of +470 ps.

Reorder select
--------------

The flat top on the release RTL missed the clock in the write reorder unit
of port 2, from the select priority register through the round-robin pick
into ``linked_q``, ``done_q`` and ``busy_q``. The pick encoded the chosen
entry to an index, and the entry flags decoded that index again, so one path
held the decode of the priority index to every entry, the pick, the encode
and the decode to every entry. ``bw_rob_order`` now keeps the priority as a
mask with one register per entry (the entries at or after the start) and
clears the flags of the leaving entry from the one-hot pick. The next mask is
found from the requests beside the pick rather than from it. The index is
still encoded for the outputs and the wait flags. The change is in commit
``bdc1b77`` and applies to the read and the write reorder units, which share
the module. Behaviour is unchanged. The reorder proofs of ``make formal``
(2, 3 and 4 entries, and order at 4 entries to depth 16) passed on it, and
so did ``top_basic`` and ``top_order`` on the min build (7 tests).

``make synth-resp`` on commit ``bdc1b77`` gave 55,181 cells, 11,288 um²
(with 16 ``fakeregfile_64x64`` macros), a worst slack of +354.3 ps from
``u_wr_order.wait_q`` to ``bid_q`` and an estimate of +451 ps, whose latest
path is the free-entry pick of the read unit. The same run on a copy of that
RTL with the former ``bw_rob_order`` gave 54,470 cells, a worst slack of
+350.3 ps and an estimate of +474 ps, whose latest path started at the
priority register of the write unit. The table gives the worst slack into
each group of flags in both netlists, timed at the slow corner without wires
by the layout timer from the same constraints.

.. list-table::
   :header-rows: 1

   * - Flags
     - Write unit before (ps)
     - Write unit after (ps)
     - Read unit before (ps)
     - Read unit after (ps)
   * - ``linked_q``
     - +826.9
     - +937.3
     - +693.1
     - +735.1
   * - ``done_q``
     - +826.3
     - +913.6
     - +626.3
     - +686.3
   * - ``busy_q``
     - +820.8
     - +927.8
     - +685.6
     - +722.3
   * - ``wait_q``
     - +853.1
     - +793.7
     - +708.2
     - +731.6
   * - ``priority_q`` (new mask)
     - none
     - +727.9
     - none
     - +755.6

The wait flags of the write unit came out 59.4 ps later than before, at
+793.7 ps. The response unit alone met the clock with a wide margin before
the change as well, so these figures show the shorter paths but not the flat top's
result, which the next paragraph gives.

``make synth-llc`` on the RTL of commit ``3bb12bb``, which has the mask
change, still missed the clock by 264.7 ps (total -4,663 ps). Its endpoint
report lists 40 endpoints, and 38 of them fail. Nine are ``bid_q`` and
``berr_q`` of port 2, from ``u_wr_order.wait_q[0]`` through the pick, the
encode of the pick to an index and the read of the entry's record by that
index, on nets of fan-out 23 to 32 driven by ``INVx1`` and ``BUFx3`` to
``BUFx4`` cells. The other 29 are in the error log of the register block
(see "Error count clear" below).

``bw_rob_order`` now reads the selected record through an AND-OR of the
one-hot pick. Each pick bit gates only the record fields that are used, so
the path from the reorder state to the B register holds neither the encoder
nor a decode of the index to all 64 entries. The index is still encoded for the
read RAM address and the wait and live flags, which are off this path. The B
register is loaded in the same cycle as before, so the write response
latency and every port are unchanged. The read unit shares the module, but
its R register loads the record of the staged entry or of the arriving entry,
each read by an index from a register or a port, and its select output feeds
only the RAM address, so the read side had no such path.

Two stage lines (``b_id`` and ``b_error``) time every path from the write
reorder unit into ``bid_q`` and ``berr_q`` in ``make synth-resp``. The table
compares that target on commit ``44f05af``, before the change, with the stage
lines applied to its netlist afterwards, and on the new RTL. Cells count the gates of the worst path with its start
register, and fan-out is the largest on that path.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack before (ps)
     - Slack after (ps)
     - Cells before
     - Cells after
     - Fan-out before
     - Fan-out after
   * - Write reorder unit to ``bid_q``
     - +354.3
     - +850.0
     - 35
     - 28
     - 94
     - 12
   * - Write reorder unit to ``berr_q``
     - +424.0
     - +860.1
     - 34
     - 23
     - 26
     - 10

The unit grew from 55,181 cells and 11,288 um² to 55,519 cells and
11,319 um². Its worst slack went from +354.3 ps (into ``bid_q``) to +404.6 ps,
from the input ``axi.bready`` into ``u_wr_order.priority_q``. The new worst
path into ``bid_q`` also starts at ``axi.bready`` (+671.4 ps), through the
load enable of the B register. ``make synth-llc`` on this RTL missed the
clock by 11.4 ps elsewhere (section "Flat top on the RTL with stash writes"),
with no failing endpoint in the response unit or the error log.

Error count clear
-----------------

The 29 other failing endpoints of that run were ``uncorrectable_q`` of the
error log, from the input ``penable``, worst -111.7 ps. A write to a count
clears it at the clock edge that ends the access phase, and the clear went
through the count's adder and saturation. The decode of the target is already registered in the setup
phase, so only ``penable`` arrives late. ``bw_regs_errlog`` now adds and
saturates first and lets the clear select the increment alone at the end.
The register timing is unchanged. ``make synth-regs`` on a copy of commit
``44f05af`` and on the new RTL gave 33,596 and 34,956 cells (4,891 and
4,956 um²) and the paths below. The ``penable`` paths were timed on those
netlists with the same constraints by the synthesis timer.

.. list-table::
   :header-rows: 1

   * - Path
     - Before (ps)
     - After (ps)
   * - ``penable`` to ``uncorrectable_q``
     - +283.3 (25 cells)
     - +928.0 (8 cells)
   * - ``penable`` to any error log register
     - +252.6 (``corrected_q``)
     - +611.7 (``wb_resp_q``)
   * - Worst slack of the unit
     - +252.6
     - +348.0 (``paddr`` to ``prdata_q``)

Flat top on the RTL with stash writes
-------------------------------------

The flat top was built three times on the RTL with stash writes, the
registered reset copies and the tracking of memory responses, each time with
the flat default build and the constraints of ``syn/bw_llc.sdc``. The first
two runs were ``make synth-llc`` alone, and the third was part of ``make
synth`` on the final RTL.

.. list-table::
   :header-rows: 1

   * - RTL
     - Worst slack (ps)
     - Total (ps)
     - Failing endpoints
     - Run
   * - Commit ``3bb12bb``, reorder priority as a mask
     - -264.7
     - -4,663
     - 9 into ``bid_q`` and ``berr_q`` of port 2, 29 from ``penable`` into
       the error log
     - 14 minutes on 4 threads, 18.6 GB
   * - Commit ``1682875``, B record from the one-hot pick and the count
       clear after the adder
     - -11.4
     - -62.1
     - 8, all into ``u_cost.queue_q`` of slice 3 from
       ``u_writeback.r_valid_q``
     - 10 minutes on 6 threads, 19.2 GB
   * - Commit ``ded7cbd``, history lookup register and way power-down
     - +41.7
     - 0
     - none
     - 8 minutes on 6 threads, memory not measured

The second run misses the clock by 11.4 ps. Its worst path leaves the
registered R beat valid of the write-back buffer, which now also decides
whether a beat is taken (interface specification, section "Unexpected memory
responses"), and reaches the fill classification queue of cost learning
through two nets of fan-out 28 and 31, each driven by an ``INVx1`` cell. The
same path in the 256 KiB slice meets the clock, and the layout of that slice
meets setup (layout guide). A third change was made afterwards (section
"History lookup register"), and the third run meets the clock (section
"Results"). The second run also
gives an estimate with wires, whose worst path (-172.1 ps) runs from
``m_valid`` of stage M into ``wait_q`` of the write-back buffer of slice 1.
The slice layout on the same RTL has positive setup slack at both corners,
so this estimate is taken as pessimistic, but the flat top has not been laid
out.

History lookup register
-----------------------

The path on which the flat top missed the clock by 11.4 ps holds the whole
fill handoff in one cycle. Stage A picks a fill as soon as the fill-ready queue
of the fill buffers shows one, and that queue falls through when it is
empty, so the pick follows the registered R beat valid of the write-back
buffer (``u_writeback.r_valid_q``) in the same cycle. The pick drove the
history lookup of cost learning directly. One path therefore ran from that
register through the fill buffer port, the fill-ready queue, the pick of
stage A and the MSHR read of the fill's line, then through the history
index, the compares against the lookup queue and the write in flight, into
``u_cost.queue_q``. In ``make synth-slice`` it held 29 cells. Every slice
has this path, because the slices share one RTL module.

``bw_cost`` now registers the lookup (``lookup_valid_q`` and
``lookup_line_q``). The history table is read from that register in the next
cycle, while the fill is in T, and the lookup enters the queue at the end of
that cycle. The fill still commits in D two cycles later, and its word is in
the queue by then. A commit or a write in flight that meets the lookup is
forwarded as before, one cycle later, so each lookup still sees every earlier
commit. The fill op itself takes no extra cycle. The streaming-miss loop of
110 cycles, the cycle in which the current issued count is registered (the
cycle the last R beat is accepted) and the commit cycle of the
classification are therefore unchanged. The change is in commit ``b3e2c49``.
The fill buffers, the write-back buffer and stage A are not changed.

On that commit, ``top_basic``, ``top_cost``, ``top_cost_cores`` and
``top_stash`` passed on the min and odd builds (43 tests), and ``top_perf``
passed on the default build (4 tests), with 87.0% of one R beat per cycle on
every slice in ``top_perf.streaming_misses_every_slice``. Of the slice unit
tests (``dv/unit/tag_pipe``) 43 passed and the 17 maintenance tests failed
with a maintenance op that never ends. ``test_maint[set_ops]`` and
``test_maint_odd[set_ops]`` fail the same way on the RTL without the change,
because the unit testbench packs the maintenance settings without the
``ways`` field that the package gained for way power-down.

``make synth-slice`` ran on a copy of the RTL just before the change (commit
``a932d12``, which differs from commit ``1682875`` only in package types
that the slice does not use yet) and on the RTL with it, each alone on 2
threads (``SYNTH_THREADS=2``). The paths below were timed on both netlists
by the stage timing of ``make synth``, given a list of these paths, and the
path to the output ``maint.ready`` by the synthesis timer with the same
constraints. ``syn/stages.txt`` now holds the lines ``beat_valid``,
``cost_lookup`` and ``cost_queue`` for ``slice``, and for slice 3 of ``llc``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - With the lookup register
   * - Cells (registers)
     - 373,386 (79,967)
     - 376,645 (80,010)
   * - Area (um²)
     - 988,798
     - 989,166
   * - Worst slack (ps)
     - +137.8, ``cfg_q`` to ``u_cost.u_period.band_lo_end_q``
     - +250.7, input ``maint.valid`` to ``u_pipe.u_admit.t_op``
   * - Estimate (ps)
     - +428
     - +406
   * - ``u_writeback.r_valid_q`` to ``u_cost.queue_q`` (ps)
     - +732.2 (29 cells)
     - no path
   * - ``u_writeback.r_valid_q`` to ``u_cost.lookup_line_q`` (ps)
     - no such register
     - +905.3 (20 cells)
   * - ``u_cost.lookup_*`` to ``u_cost.queue_q`` (ps)
     - no such register
     - +1,032.9 (12 cells)
   * - Any start to ``u_cost.queue_q`` (ps)
     - +350.7, from ``u_pipe.u_back.o_res`` (stage O)
     - +371.6, from ``u_pipe.u_lookup.d_op`` (stage D)

The table below gives the worst path from ``u_writeback.r_valid_q`` into
each group of its consumers in the same two netlists. The history table's
read address now comes from the lookup register, so the read beat no longer
reaches it.

.. list-table::
   :header-rows: 1

   * - Consumers of the read beat valid
     - Before (ps)
     - With the lookup register (ps)
   * - Fill buffer data (``u_fill_buf.data_q``)
     - +643.7
     - +810.0
   * - Fill-ready queue (``u_fill_buf.queue_q``)
     - +766.1
     - +753.9
   * - Fill-ready count (``u_fill_buf.count_q``)
     - +983.7
     - +920.1
   * - Stage A op register (``u_pipe.u_admit.t_op``)
     - +821.2
     - +825.4
   * - Cost unit (``u_cost``)
     - +732.2, ``queue_q``
     - +905.3, ``lookup_line_q``
   * - History table row select (``u_cost.u_history``)
     - +933.1
     - no path
   * - Write-back copy bookkeeping (``u_writeback``)
     - +1,326.2
     - +1,006.0
   * - Output ``maint.ready``
     - +1,113.6
     - +1,173.7

In the slice built alone the cost path met the clock by 732.2 ps before the
change, while the same path missed it by 11.4 ps in the flat top. The slice
drives the nets of fan-out 28 and 29 on that path with ``INVx3`` to
``INVx6`` cells, where the flat top had ``INVx1`` cells on its nets of
fan-out 28 and 31. The slice figures therefore do not predict the flat top's
slack on any of these paths. The worst path from the read beat valid is
now the one into the fill-ready queue, at +753.9 ps, whose logic the change
does not touch. The lookup queue keeps a second route, from stage D and the hold of
stage O through the fill commit and the pop of the queue, which missed the
clock by 17.4 ps in the second flat run (section "Results"). That route is
not changed. ``make synth`` on commit ``ded7cbd``, which holds the lookup
register, built the flat top with +41.7 ps and found no path from the read
beat valid into the lookup queue of any slice (section "Results"). The
second route into the queue is now the worst path between registers of the
flat top, with +114.9 ps in slice 7.

Threshold controllers
---------------------

The threshold controllers select the fill's controller in the commit cycle
(microarchitecture guide, section "Threshold controllers"). ``make
synth-cost`` and ``make synth-slice`` were run on two commits with
``SYNTH_THREADS=3`` on the shared build machine. Commit ``420f0fe`` holds
the first RTL of the controllers, and commit ``dbd6fd4`` adds the index
guards, which fold away at 16 partitions. ``make synth`` on commit
``880e1b8`` then built every unit with the controllers, the flat top and the
256 KiB slice among them (section "Results"). The ``cost`` unit is new, so it
has no figure from before the change. The stage D column of ``llc`` is
slice 0.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Worst slack (ps)
     - Estimate (ps)
     - Register to register (ps)
     - Stage D (ps)
   * - ``cost``
     - ``420f0fe``
     - 11,622
     - +114.5
     - +165
     - +288.7
     - not timed
   * - ``cost``
     - ``dbd6fd4``
     - 11,532
     - +123.1
     - +159
     - +332.7
     - not timed
   * - ``slice``
     - ``420f0fe``
     - 380,204
     - +53.1
     - +314
     - +53.1
     - +53.1
   * - ``slice``
     - ``dbd6fd4``
     - 378,579
     - +248.2
     - +356
     - +270.8
     - +339.9
   * - ``cost``
     - ``880e1b8``
     - 11,532
     - +123.1
     - +159
     - +332.7
     - not timed
   * - ``slice``
     - ``880e1b8``
     - 378,579
     - +248.2
     - +356
     - +270.8
     - +339.9
   * - ``slice_256k``
     - ``880e1b8``
     - 398,255
     - +23.9
     - +212
     - +23.9
     - +68.7
   * - ``llc``
     - ``880e1b8``
     - 3,355,528
     - +16.4
     - +323
     - +16.4
     - +113.3

The worst path of ``cost`` alone runs from the configuration input into the
captured live threshold of the end stage (``u_period.live_end_q``). In the
slice the configuration comes from the slice's own register, so this path
does not occur there.

On commit ``420f0fe`` the worst path of ``slice`` ran from the partition
field of stage D's fill op (``u_pipe.u_lookup.d_op``) through the choice of
the fill's controller, the previous average of that controller, the
tolerance subtraction and the shift by ``PERIOD`` into the lower bound of the
average window (``u_cost.u_period.lower_bound_q``), with +53.1 ps over 36
cells. Two nets of fan-out 32 and 33 on it, each driven by an ``INVx1`` cell,
took 365 ps. On commit ``dbd6fd4`` the same unit has its worst path at the
memory B ID input, as on commit ``ded7cbd``, and stage D's worst path runs
from the fill op into a high-cost count (``u_cost.u_period.high_count_q``)
with +339.9 ps. The window bound path was not timed on its own in that run.
The two runs differ by 195 ps on the same logic at 16 partitions. Before
the change, the slice had +88.7 ps of worst slack and +190.3 ps between
registers (section "Run on the RTL of commit ded7cbd").

On commit ``880e1b8`` the window bound path is the worst path of the flat
top and of ``slice_256k``, as section "Results" describes, and ``slice``
gives the same netlist figures as on commit ``dbd6fd4``. The netlists of
``make synth`` were timed again by its stage timing, given a list with one
line per slice for every path into the window bounds
(``u_cost.u_period.lower_bound_q`` and ``upper_bound_q``), such as ``llc
window_bound_s4 * g_slice[4].u_slice.u_cost.u_period.*_bound_q*``. The last
column counts the nets of fan-out 20 or more on each path that an ``INVx1``
cell drives.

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
an ``INVx1`` cell that drives a net of fan-out 28 or more, the pattern of the
earlier misses of the flat top. Why the copies differ was not studied, so
the figures above do not bound the margin of this logic for another run or
another build.
``cfg_q[517]`` is the threshold scope bit (``thresh_scope``) of the slice's
configuration register. The layout of ``slice_256k``, which places and
resizes these cells with wires, is described in the layout guide.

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
