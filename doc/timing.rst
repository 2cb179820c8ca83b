Synthesis and timing
====================

Basswood-LLC is synthesized for ASAP7 with the RVT standard cells at the slow
corner (SS). The clock and port budgets are those of ``syn/bw_llc.sdc``: one
clock ``clk`` of 2222 ps (450 MHz), 50 ps of uncertainty for setup and
55 ps for hold, and 30% of the period as input and output delay on every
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

On commit ``84f7619``, ``make synth SYNTH_THREADS=4`` took 23.5 minutes of
wall-clock time on a machine that ran ``.ci/run`` beside it, and the flat
``llc`` peaked at 14.6 GiB of resident memory. You need a machine with about 16 GB free for it,
and should not start it beside another large run.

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

``make synth SYNTH_THREADS=4`` ran on commit ``84f7619``. The target fails,
because the flat top misses 450 MHz by 114.8 ps. Every other unit meets it.
Area includes the macros.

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
     - 3,405,720
     - 3,072
     - 7,984,239
     - −114.8
     - −3,082.5
     - +237
     - −114.8
   * - ``top_shell``
     - 313,737
     - 64
     - 58,309
     - +199.2
     - 0
     - +446
     - +271.8
   * - ``slice``
     - 386,767
     - 376
     - 990,658
     - +101.0
     - 0
     - +334
     - +101.0
   * - ``slice_256k``
     - 403,652
     - 436
     - 204,160
     - +49.2
     - 0
     - +215
     - +49.2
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
     - 35,330
     - 0
     - 5,073
     - +351.2
     - 0
     - +445
     - +383.6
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

The worst path of the flat top lies between registers in the read order unit
of port 2, from ``u_rd_order.wait_q[3]`` into ``wait_q[102]`` over 29 cells.
Three ``INVx1`` cells in a row on that path each drive 26 to 30 loads, at
slews of 300 to 411 ps, and take 775 ps together. The 40 worst endpoints of
the flat top are all wait flags of the read order units of ports 1 to 3, down
to −36.9 ps. The response unit built alone, with the same RTL, meets the clock
by +404.6 ps. The worst path of the register block built alone runs from the
APB input ``paddr[9]`` into ``prdata_q[5]``. In the default slice the worst
path runs from stage D's op into the lower bound of the average window
(``u_cost.u_period.lower_bound_q[24]``), and the worst path of ``slice_256k``
from stage O's op into an address pin of a tag macro.

The register read picks the counter array by address bit 9 alone, so the
APB read paths into the register block's read data do not wait for the full
window compare of ``paddr`` (microarchitecture guide, section "Timing
structure").

A rewrite of the read order unit's pick with prefix ORs, proved equal to the
current one, gave those paths +81.3 ps in the flat top but left other paths
of the flat top at −225.5 ps in ``make synth-llc``, so it is not used. The
miss of the flat top is listed as a known issue.

The stage lines of ``syn/stages.txt`` time the paths of the queue depth
weighting and of stage D in ``slice_256k``.

.. list-table::
   :header-rows: 1

   * - Stage line
     - Path
     - Slack (ps)
   * - ``qdepth_count``
     - memory ``rid`` input into the in-flight count
     - +223.5
   * - ``qdepth_discount``
     - depth register of stage T into the discount
     - +679.3
   * - ``qdepth_weighted``
     - discount of stage C into the weighted delta of stage D
     - +928.0
   * - ``qdepth_classify``
     - weighted delta into the cost unit's queue
     - +759.7
   * - ``tag_stage_d``
     - stage D's same-set flag into the write-back buffer's wait flags
       (``u_writeback.wait_q[1]``)
     - +192.9

Threshold controllers
---------------------

The threshold controllers select the fill's controller in the commit cycle
(microarchitecture guide, section "Threshold controllers"). The path from that
choice into the average window bounds is the worst path of the default slice
in ``make synth`` on commit ``84f7619``, with +101.0 ps over 30 cells from
stage D's op (``d_op[13]``) into ``u_cost.u_period.lower_bound_q[24]``. The
cost unit built alone has +212.2 ps into the same bound, from the threshold
scope bit of the configuration input (``cfg[517]``). In ``slice_256k`` and
in slice 0 of the flat top, every path that starts at stage D's registers,
those into the window bounds among them, has at least +192.9 ps and
+167.9 ps (stage line ``tag_stage_d``).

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
