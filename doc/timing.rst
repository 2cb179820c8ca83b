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

On commit ``8f1d159``, ``make synth SYNTH_THREADS=4`` took 14.3 minutes of
wall-clock time on a machine that ran a layout beside it. On commit
``84f7619`` the flat ``llc`` peaked at 14.6 GiB of resident memory. You need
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

The table gives ``make synth SYNTH_THREADS=4`` on commit ``8f1d159``. The
target fails, because the flat top misses 450 MHz by 49.4 ps and the 256 KiB
slice by 9.6 ps, and both misses are listed as known issues. Every other unit
meets the clock. Area includes the macros.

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
     - 3,395,028
     - 3,072
     - 7,984,721
     - −49.4
     - −11,747.9
     - −4
     - +28.6
   * - ``top_shell``
     - 310,677
     - 64
     - 57,883
     - +181.5
     - 0
     - +445
     - +288.0
   * - ``slice``
     - 387,304
     - 376
     - 990,761
     - +127.9
     - 0
     - +333
     - +154.2
   * - ``slice_256k``
     - 403,143
     - 436
     - 204,199
     - −9.6
     - −85.6
     - +210
     - −9.6
   * - ``ingress``
     - 7,312
     - 0
     - 1,017
     - +424.0
     - 0
     - +469
     - +788.0
   * - ``resp``
     - 55,216
     - 16
     - 11,285
     - +375.0
     - 0
     - +484
     - +375.0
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
     - 11,499
     - 8
     - 3,521
     - +213.9
     - 0
     - +171
     - +308.9

Every path between registers of the flat top meets the clock, with +28.6 ps
on the worst. The flat top's misses are all input paths, from the AR fields
of port 2 (``s_axi_arlen[16]``) into the ingress request register
``g_port[2].u_ingress.req_q``, over 27 cells, on which an ``INVx1`` drives 32
loads at a slew of 374 ps. The ingress built alone meets the clock on the
same paths by +424.0 ps. The worst path of ``slice_256k`` runs from the
threshold scope bit of the configuration (``cfg_q[517]``) into the lower
bound of the average window (``u_cost.u_period.lower_bound_q[27]``) over 40
cells, where an ``INVx1`` drives 32 loads at 436 ps (section "Threshold
controllers"). The flat top's worst slack also moves with changes in units
away from its worst paths, so each figure holds for its own commit only
(known issues).

The reorder units' entry flags take answers and leaves from registers
(microarchitecture guide, section "Response path"). In the flat top the
worst paths into them have +535.6 ps (``done_q``), +562.2 ps (``linked_q``),
+535.2 ps (``busy_q``) and +1,297.6 ps (``wait_q``), from the stage lines
``rob_done``, ``rob_linked``, ``rob_busy`` and ``rob_wait``.

The stage lines of ``syn/stages.txt`` time the paths of the queue depth
weighting and of stage D in ``slice_256k``.

.. list-table::
   :header-rows: 1

   * - Stage line
     - Path
     - Slack (ps)
   * - ``qdepth_count``
     - memory ``rid`` input into the in-flight count
     - +368.8
   * - ``qdepth_discount``
     - depth register of stage T into the discount
     - +702.5
   * - ``qdepth_weighted``
     - discount of stage C into the weighted delta of stage D
     - +970.6
   * - ``qdepth_classify``
     - weighted delta into the cost unit's queue
     - +736.5
   * - ``tag_stage_d``
     - stage D's op into the lower bound of the average window
       (``u_cost.u_period.lower_bound_q[27]``)
     - +88.1

Threshold controllers
---------------------

The threshold controllers select the fill's controller in the commit cycle
(microarchitecture guide, section "Threshold controllers"). The path from the
threshold scope bit of the configuration (``cfg_q[517]``) into the average
window bounds is the worst path of ``slice_256k`` in ``make synth`` on commit
``8f1d159``, at −9.6 ps over 40 cells. The default slice has +127.9 ps on its
worst path, and the cost unit built alone +213.9 ps into the same bound, from
``cfg[517]``. Paths from stage D's registers into the bounds have +88.1 ps in
``slice_256k`` (stage line ``tag_stage_d``).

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
