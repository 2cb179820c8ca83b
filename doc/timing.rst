Synthesis and timing
====================

Basswood-LLC is synthesized for ASAP7 with the RVT standard cells at the slow
corner (SS). The clock and port budgets are those of ``syn/bw_llc.sdc``: one
clock ``clk`` of 2222 ps (450 MHz), 50 ps of uncertainty for setup and
55 ps for hold, and 30% of the period as input and output delay on every
port. The constraints set a limit of 32 loads and a slew of 320 ps, the cell
library's own limit, on every net, so that synthesis buffers nets of high
fan-out instead of leaving them to the layout's repair. Synthesis still
leaves a few nets above the slew limit (section "Results"). The synthesis
timer reports setup only. The port delays count from the clock at the clock
pin of one register of the block (``-reference_pin``),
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

On commit ``8163edb``, ``make synth SYNTH_THREADS=4`` took 15.5 minutes of
wall-clock time while other jobs shared the machine, and the flat ``llc``
peaked at 14.8 GiB of resident memory. You need
a machine with about 16 GB free for it, and should not start it beside
another large run.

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

The synthesis aims at 80% of the period, because the estimate can meet the
clock where the worst slack of the netlist does not. Every net that feeds four
or more register or macro data pins gets a buffer tree in the netlist. The
clock in the constraints is never changed.
Neither figure includes placed wires, so the layout at the slow and fast
corners remains the sign-off.

Results
-------

The table gives ``make synth SYNTH_THREADS=4`` on commit ``8163edb``. Every
unit meets 450 MHz, the flat top with +29.8 ps and the 256 KiB slice with
+14.1 ps of slack, and the target passes. Area includes the macros.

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
     - 3,405,066
     - 3,072
     - 7,985,255
     - +29.8
     - 0
     - +203
     - +29.8
   * - ``top_shell``
     - 314,664
     - 64
     - 58,124
     - +141.4
     - 0
     - +445
     - +239.5
   * - ``slice``
     - 385,254
     - 376
     - 990,609
     - +128.8
     - 0
     - +354
     - +128.8
   * - ``slice_256k``
     - 402,254
     - 436
     - 204,110
     - +14.1
     - 0
     - +261
     - +14.1
   * - ``ingress``
     - 7,312
     - 0
     - 1,017
     - +424.0
     - 0
     - +469
     - +788.0
   * - ``resp``
     - 56,484
     - 16
     - 11,342
     - +400.3
     - 0
     - +454
     - +421.9
   * - ``rsp_xbar``
     - 3,404
     - 0
     - 498
     - +538.1
     - 0
     - +446
     - +1,169.7
   * - ``regs``
     - 37,195
     - 0
     - 5,176
     - +355.6
     - 0
     - +446
     - +386.9
   * - ``maint``
     - 7,701
     - 0
     - 1,088
     - +336.1
     - 0
     - +447
     - +427.6
   * - ``cost``
     - 11,331
     - 8
     - 3,517
     - +118.4
     - 0
     - +184
     - +255.2

The worst path of the flat top runs between registers of the read reorder unit
of port 1, from the index of the entry that left in the cycle before
(``g_port[1].u_resp.u_rd_order.left_select_index_q[0]``) into
``join_behind_q``, the link step's check that the tail of the ID is still in
the unit, over 26 cells. The index register drives 31 loads at a slew of
390 ps, and two ``INVx1`` behind it drive 27 and 26 loads at 305 and 358 ps.
The response unit built alone has +523.4 ps on every path into the same
register (stage line ``rob_lookup``). The worst path of ``slice_256k`` runs from the
threshold scope bit of the configuration into the lower bound of the average
window (section "Threshold controllers"). The flat top's worst slack also
moves with changes in units away from its worst paths, so each figure holds
for its own commit only (known issues).

The reorder units' entry flags take answers and leaves from registers
(microarchitecture guide, section "Response path"). The pick takes a
released waiting entry only when no other entry is ready, so the compare of
the registered leave against each entry's predecessor reaches the flags
through that choice and not through the round-robin pick. In the flat top
the worst paths into the flags start at that leave index
(``g_port[2].u_resp.u_rd_order.left_select_index_q[0]``) and have +345.8 ps
(``done_q``), +373.7 ps (``linked_q``), +353.5 ps (``busy_q``) and
+1,074.8 ps (``wait_q``), from the stage lines ``rob_done``, ``rob_linked``,
``rob_busy`` and ``rob_wait``.

The stage lines of ``syn/stages.txt`` time the paths of the queue depth
weighting, of stage D and of the average window bounds in ``slice_256k``.

.. list-table::
   :header-rows: 1

   * - Stage line
     - Path
     - Slack (ps)
   * - ``qdepth_count``
     - memory ``rid`` input into the in-flight count
     - +359.2
   * - ``qdepth_discount``
     - depth register of stage T into the discount
     - +710.8
   * - ``qdepth_weighted``
     - discount of stage C into the weighted delta of stage D
     - +940.3
   * - ``qdepth_classify``
     - weighted delta into the cost unit's queue
     - +784.5
   * - ``tag_stage_d``
     - stage D's op into the lower bound of the average window
       (``u_cost.u_period.lower_bound_q[7]``)
     - +34.4
   * - ``cost_lower_bound``
     - threshold scope bit (``cfg_q[517]``) into the lower bound of the
       average window
     - +14.1
   * - ``cost_upper_bound``
     - threshold scope bit (``cfg_q[517]``) into the upper bound of the
       average window
     - +36.6

Threshold controllers
---------------------

The threshold controllers select the fill's controller in the commit cycle
(microarchitecture guide, section "Threshold controllers"). The values of
the fill's partition are read first, and the threshold scope bit picks
between them and those of controller 0. The path from that bit
(``cfg_q[517]``) through the pick and the window arithmetic into the lower
bound of the average window (``u_cost.u_period.lower_bound_q[7]``) is the
worst path of ``slice_256k`` in ``make synth`` on commit ``8163edb``, with
+14.1 ps over 35 cells. One ``INVx1`` on it drives 32 loads at a slew of
428 ps, because synthesis folds the late scope pick of the RTL back into the
selects of the average multiplexer (known issues). The stage lines ``cost_upper_bound`` and ``tag_stage_d`` (section
"Results") give the path into the upper bound and the paths from stage D's
registers. The default slice has +128.8 ps on its worst path, from a bit of
the period length (``cfg_q[539]``) into the threshold kept at the period end
(``u_cost.u_period.live_end_q[4]``). The cost unit built alone has
+118.4 ps, from the input ``cls.commit[4]`` into
``u_period.limit_hi_end_q[5]``.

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
