Synthesis and timing
====================

Basswood-LLC is synthesized for ASAP7 with the RVT standard cells at the slow
corner (SS). The clock and port budgets are those of ``syn/bw_llc.sdc``: one
clock ``clk`` of 2222 ps (450 MHz), 50 ps of uncertainty, and 30% of the
period as input and output delay on every port. RAM wrappers are built with
``BW_ASAP7_MACROS`` defined and ``rtl/asap7_macros.f`` added, so every array
over 4,096 bits becomes ``fakeram7`` or ``fakeregfile`` macros. The macros
stay black boxes and are timed by their Liberty models from the ASAP7
platform of OpenROAD-flow-scripts. The synthesis tool and its scripts are
described in ``tools/README.rst``.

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
     - 256 sets, 16 ways, 48 MSHRs (the slice that the layout uses)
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

The flat ``llc`` needs about 11 GB of memory and 7 to 10 minutes, so you
should not start it beside another run of that size.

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

The figures below were measured by ``make synth`` on a copy of the RTL taken
on 20 December 2026 at 12:09 UTC. The whole run took 11 minutes with 4
threads. Area includes the macros.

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
     - 3,222,149
     - 2,624
     - 7,875,719
     - −342.2
     - −67,501
     - +137
     - −342.2
   * - ``top_shell``
     - 268,337
     - 32
     - 46,272
     - +34.4
     - 0
     - +356
     - +34.4
   * - ``slice``
     - 365,544
     - 324
     - 978,366
     - −133.0
     - −2,275
     - +91
     - +75.2
   * - ``slice_256k``
     - 361,480
     - 74
     - 172,280
     - −121.0
     - −2,230
     - +133
     - +146.0
   * - ``ingress``
     - 7,242
     - 0
     - 1,008
     - +346.8
     - 0
     - +463
     - +739.2
   * - ``resp``
     - 49,389
     - 8
     - 9,044
     - +386.0
     - 0
     - +450
     - +394.8
   * - ``rsp_xbar``
     - 3,402
     - 0
     - 498
     - +518.2
     - 0
     - +441
     - +1,173.6
   * - ``regs``
     - 26,609
     - 0
     - 3,807
     - +305.0
     - 0
     - +457
     - +434.1
   * - ``maint``
     - 6,717
     - 0
     - 947
     - +353.6
     - 0
     - +477
     - +525.2

The ``maint`` row was measured later by ``make synth-maint`` alone, on the
RTL of the maintenance engine. Its ``ready`` inputs come from stage A of
each slice, whose share of the period is only that of the constraints' input
delay until the flat top is run again.

In ``slice`` the macros take 912,249 um² (272 ``fakeram7_2048x39`` and 52
``fakeregfile_128x64``), and the standard cells about 66,000 um².

The flat top fails at 590 endpoints, all in the response units and the
register block. The read and write order logic of the response units
(``u_rd_order``, ``u_wr_order``, ``stage_info_q``) misses by up to 342 ps,
and the counter read latches of the register block (``u_regs.u_counters.latch_q``
from the input ``paddr``) by up to 139 ps. No slice endpoint fails. The same
response unit has 386 ps to spare when it is built alone. In the flat top the
timer estimates every wire from the area of the whole die, which is 7.9 mm²
and mostly macros, so local paths with a wide fan-out are timed with far
longer wires than in the unit runs. The layout will show which figure holds.

The ``top_shell`` count holds the four ingress and response units, both
crossbars, the register block and the top glue, but not the slices. Paths
into and out of the black-box slices are timed with the tool's default
budget for a box without a timing model, so they say little.

Worst paths
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Start
     - End
     - Logic on the path
   * - ``llc``
     - −342.2
     - ``g_port[0].u_resp.u_rd_order.link_info_q``
     - ``g_port[0].u_resp.u_rd_order.wait_q``
     - 31 cells of read reorder-entry linking, on nets of up to 44 loads
   * - ``slice``
     - −133.0
     - input ``cfg.way_mask`` (partition 11, way 12)
     - ``u_writeback.wait_q[14]``
     - 41 cells: way mask of the op's partition, victim choice in stage D,
       eviction decision, line compare against the write-back entries, then
       the wait flag of the new entry
   * - ``slice_256k``
     - −121.0
     - input ``cfg.way_mask`` (partition 2, way 8)
     - ``u_writeback.wait_q[0]``
     - 47 cells on the same route as in ``slice``
   * - ``slice``, inside
     - +75.2
     - ``u_writeback.u_copy_orders.read_ptr_q``
     - ``u_cost.queue_q``
     - 40 cells
   * - ``top_shell``
     - +34.4
     - ``g_port[0].u_resp.u_wr_order.link_info_q``
     - ``g_port[0].u_resp.u_wr_order.wait_q``
     - 29 cells of the write-response order logic
   * - ``ingress``
     - +346.8
     - input ``axi.arsize``
     - ``req_q``
     - 18 cells of read burst decode into the request register
   * - ``resp``
     - +386.0
     - input ``rsp`` (response tag)
     - ``u_rd_order.done_q``
     - 19 cells of reorder-entry select
   * - ``rsp_xbar``
     - +518.2
     - input ``in[2].valid``
     - output ``in[0].ready``
     - 7 cells, a path from port to port through the arbiter
   * - ``regs``
     - +305.0
     - input ``psel``
     - ``u_errlog.corrected_q``
     - 25 cells of APB decode into the error log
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
and with a replay on a nonzero syndrome. The stages are timed apart from the
netlist. Stage C is every path that ends at a ``u_pipe.d_*`` register. Stage D
is every path that starts at one.

.. list-table::
   :header-rows: 1

   * - Stage
     - ``slice`` (ps)
     - ``slice_256k`` (ps)
     - ``llc``, slice 0 (ps)
     - Worst path in ``slice``
   * - C, all paths
     - +600.6
     - +382.2
     - +582.6
     - ``c_op`` to ``d_mshr_idx`` (MSHR match and index)
   * - C, raw tag compare
     - +1,254.8
     - +415.1
     - not timed
     - ``c_op`` to ``d_raw_match``
   * - C, syndromes
     - +1,076.7
     - +449.6
     - not timed
     - tag RAM output to ``d_syndrome_nonzero``
   * - D, from its registers
     - +193.0
     - +222.7
     - +201.7
     - ``d_op`` to ``u_writeback.wait_q``

The maintenance ops in the slice add a range compare to stage C and the
choice of the lead way and its group to stage D. After they were added,
``make synth-slice`` gave stage C +408.8 ps, with the worst path into
``d_maint_scope`` (the range compare), and stage D +172.2 ps from its
registers, with the worst path from ``d_same_set_ahead`` (row forwarding) to
``u_writeback.wait_q``. The worst slack of that run was -56.2 ps, from the
``cfg`` input. The other columns of the table were not measured again.

Stage C now has at least 380 ps to spare. In ``slice_256k`` the worst C paths
start at the output queue counts (``g_out[*].u_out_q``) and run through the
pipeline advance signal into the enables of the stage registers, not through
the compare. Stage D meets the clock from its own registers but keeps only
about 200 ps. The input ``cfg.way_mask`` is read in stage D
(``repl_mask`` in ``bw_tag_pipe``), so the port budget falls on the longest
stage. In the slice builds, where ``cfg`` is an input with the full port
budget, the route from the mask to the write-back buffer misses by 121 to
133 ps. In the flat top the mask comes from registers of the register block,
and the worst path into the write-back wait flags of slice 0 has 201.7 ps to
spare. The victim inputs of every way (valid, pending, mask and cost) are
formed in stage D from the registered state row, so victim eligibility does
not yet start in stage C as the review's fix intended.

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
     - ``llc`` (ps)
   * - Event sum per partition (``evt_q`` to ``increment_q``)
     - +1,344.7
     - +1,293.8
   * - Occupancy change (``evt_q`` to ``occupancy_delta_q``)
     - +1,259.9
     - not timed
   * - Low 32 bits (``increment_q`` to ``count_lo_q``)
     - +586.6
     - +470.9
   * - High 16 bits (``carry_q`` to ``count_hi_q``)
     - +1,296.4
     - not timed
   * - Occupancy total (``occupancy_delta_q`` to ``occupancy_q``)
     - +434.1
     - +149.3

Every counter stage meets the clock. The 32-bit occupancy total is the
tightest.

Known misses
------------

The flat top misses the clock by up to 342.2 ps in the order logic of the
response units and by up to 139 ps from ``paddr`` into the counter read
latches of the register block, as described under Results. These paths meet
the clock when their units are built alone, so they should be timed again
after placement before the RTL is changed for them.

Both slice builds miss the clock on the route from ``cfg.way_mask`` into the
write-back buffer. The best figures come from the run aimed at 80% of the
period: −133.0 ps for ``slice`` and −121.0 ps for ``slice_256k``. The run at
90% gave −210.4 ps and −129.5 ps, and ``slice_256k`` aimed at the full period
gave −269.2 ps. In the full top, ``cfg`` is driven by registers of the
register block and arrives well before the 30% input budget, so the route has
more time there. The layout of the reduced slice times it with the port
budget, as here.

The failing paths must be fixed in the RTL. The partition's way mask can be
selected in stage C and registered with the op, together with the other
victim inputs. Otherwise ``cfg.way_mask`` can be registered at the slice
boundary, which delays a mask change by one cycle.

Not run
-------

The following were not run, and their results are not known:

* Hold timing. The synthesis timer reports setup only.
* The fast corner, and any corner other than SS.
* Equivalence of the netlists to the RTL, and simulation of the netlists.
* ``bw_req_xbar`` on its own. It has no clock and is timed only inside
  ``llc`` and ``top_shell``.
* Builds other than the default and the 256 KiB slice.
* Placement and routing.
