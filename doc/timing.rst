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

``make synth SYNTH_THREADS=4`` ran on commit ``7f055d9``, whose RTL,
constraints and flow settings are those of the current tree: release 1.3
with cost weighted by queue depth. The target fails. The flat top misses
450 MHz by 78.9 ps and the default slice by 32.9 ps, and every other unit
meets it. Area includes the macros.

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
     - 3,453,800
     - 3,072
     - 7,985,759
     - -78.9
     - -2,468.9
     - +215
     - -78.9
   * - ``top_shell``
     - 313,521
     - 64
     - 58,298
     - +170.3
     - 0
     - +460
     - +282.2
   * - ``slice``
     - 386,305
     - 376
     - 990,716
     - -32.9
     - -1,530.4
     - +349
     - +67.9
   * - ``slice_256k``
     - 404,212
     - 436
     - 204,207
     - +63.8
     - 0
     - +316
     - +63.8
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
     - 36,099
     - 0
     - 5,084
     - +373.6
     - 0
     - +463
     - +499.6
   * - ``maint``
     - 7,700
     - 0
     - 1,089
     - +299.2
     - 0
     - +450
     - +421.9
   * - ``cost``
     - 11,432
     - 8
     - 3,519
     - +212.2
     - 0
     - +171
     - +312.2

Both misses lie on nets of 27 to 32 loads that synthesis drives from a single
``INVx1`` or ``INVx2`` cell, at slews of 400 ps and more. In the flat top the
path runs from the response crossbar's output register of port 2
(``u_rsp_xbar.out_q``) into the done flags of the read order unit
(``u_rd_order.done_q``) over 23 cells, two of which take 484 ps on such
nets. The response unit built alone meets the clock by +404.6 ps, and its RTL
is that of release 1.3, where the flat top met the clock by +16.4 ps. In the
default slice the path runs from the maintenance request input into stage
A's op over 27 cells. The worst path of ``slice_256k`` starts at the
threshold scope bit (``cfg_q[517]``) and ends in the lower bound of the
average window (+63.8 ps).

Two constraint settings were tried on this RTL, each with the same clock.
With a fan-out limit of 16 in place of 32, the default slice met the clock
by +241.1 ps and the flat top missed by 65.0 ps, on a path from the copy
order queue of slice 3's memory master into the fill event queue. With a
fan-out limit of 16 and a slew limit of 200 ps, every unit met the clock
(flat top +5.2 ps, default slice +221.0 ps, ``slice_256k`` +105.3 ps), but the
flat top's own estimate with wires fell to -32 ps, and ``make pnr`` under the
same limits missed setup at the slow corner by 65.4 ps, where the layout
with the limit of 32 meets it by +143.4 ps (layout guide, section
"Results"). The constraints therefore keep the limit of 32, and the misses
above stand as known issues.

The paths of the queue depth weighting in ``slice_256k`` (stage lines of
``syn/stages.txt``) are far from the worst one.

.. list-table::
   :header-rows: 1

   * - Stage line
     - Path
     - Slack (ps)
   * - ``qdepth_count``
     - memory ``rid`` input into the in-flight count
     - +361.7
   * - ``qdepth_discount``
     - depth register of stage T into the discount
     - +711.2
   * - ``qdepth_weighted``
     - discount into the weighted delta of stage C
     - +970.7
   * - ``qdepth_classify``
     - weighted delta into the cost unit's queue
     - +890.5
   * - ``tag_stage_d``
     - stage D's op into the lower window bound
     - +113.3

Threshold controllers
---------------------

The figures of this section come from ``make synth`` on commit ``880e1b8``,
the RTL of release 1.3.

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
