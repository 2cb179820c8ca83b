Layout and netlist checks
=========================

The layout build is one Basswood-LLC slice reduced to 256 KiB: 256 sets, 16
ways and 48 MSHRs, with the other parameters of the default build. It is
synthesized for ASAP7 with the RVT cells of the slow corner, as described in
the timing guide (``doc/timing.rst``), and then placed and routed by the
router under the stock OpenROAD-flow-scripts flow for the ASAP7 platform in
``$FLOW_HOME``. The RAM wrappers are built with ``BW_ASAP7_MACROS`` defined,
so every array over 4,096 bits becomes platform macros:

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Array
   * - ``fakeram7_2048x39``
     - 32
     - data
   * - ``fakeram7_256x32``
     - 32
     - tags, two per way
   * - ``fakeregfile_128x64``
     - 10
     - state rows and history counters

The full 16 MiB build and the flat top are not laid out. The tools that run
each step are listed in ``tools/README.rst``.

Running the layout
------------------

You start the layout with one command::

   make pnr

It synthesizes the ``slice_256k`` unit (``make synth-slice_256k``), runs the
flow from the synthesized netlist to the final report, and then prints the
sign-off figures with ``make pnr-report``. The flow runs on 4 threads
(``PNR_THREADS``) and writes its logs, reports and results to ``build/pnr``.
``make pnr-report`` alone reads the reports of the last run again.

The flow takes every setting from ``syn/layout/config.mk`` and the
constraints from ``syn/bw_llc.sdc``, the same file that synthesis reads. The
macro LEF and Liberty files are listed in ``ADDITIONAL_LEFS`` and
``ADDITIONAL_LIBS``. Everything else is the platform's default.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Corners
     - ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF, 0.77 V, 25 C)
   * - Core utilization
     - 60%, square die
   * - Placement density
     - 0.60
   * - Macro halo
     - 2 um on each side
   * - Timing repair
     - worst 5% of failing endpoints (``TNS_END_PERCENT``), no repair
       during routing (``SKIP_INCREMENTAL_REPAIR``), no last gasp
       (``SKIP_LAST_GASP``)
   * - Final report hook
     - ``syn/layout/signoff.tcl``

The macro Liberty files of the platform have a single corner, so the macros
are timed with the same tables at both corners. For the fast-corner Liberty
file of the simple cells, the timer warns (STA-1122) that the A to Y arcs of
``XOR2x1``, ``XOR2x2``, ``XNOR2x1`` and ``XNOR2x2`` have no such group in the
linked cell and passes them by. How those arcs are timed at ``BC`` was not
checked.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,222 ps (450 MHz)
   * - Clock uncertainty
     - 50 ps
   * - Maximum input and output delay
     - 30% of the period (666.6 ps), every port but ``clk``
   * - Minimum input and output delay
     - 20 ps, every port but ``clk``
   * - Maximum fan-out
     - 32
   * - Timing exceptions
     - none

The port delays model neighbouring blocks that register both ends. An
exception added later must have a comment above it with its reason, or the
report fails.

Sign-off checks
---------------

The final report hook (``syn/layout/signoff.tcl``) runs on the routed and
filled layout with parasitics extracted from the wires. It writes
``6_signoff.rpt`` and the worst setup and hold path of each corner to
``6_signoff_paths.rpt``, both in ``build/pnr/reports/asap7/bw_slice_256k/base``.
It counts the signal nets with two or more pins that have no wire, checks
the design rules of the filled layout again, lists ports that lack a minimum
or maximum delay, and reports the worst setup and hold slack of each corner.

``syn/layout/report.py`` reads that report and the router's own DRC report
(``5_route_drc.rpt``), prints every figure and fails on any of the
following:

* a missing report or a line that it cannot parse,
* an unrouted net, or a DRC violation in either report,
* a port without a minimum or maximum delay,
* negative setup or hold slack at either corner,
* a timing exception in the SDC without a comment above it.

Results
-------

The layout was run twice on the RTL of commit ``a6bb03f``, before the
replay slot and admission changes to the tag pipeline were merged, with the netlist of
``make synth-slice_256k`` (worst slack +327.0 ps at the slow corner without
wires). Neither run met the clock. The figures below come from the flow's
stage reports and logs of ``make pnr``, at the slow corner (``WC``) unless a
row says otherwise.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - First run
     - Second run
   * - Core utilization, density, macro halo
     - none
     - 40%, 0.55, 4 um
     - 60%, 0.60, 2 um
   * - Die
     - none
     - 658.6 um square
     - 538.1 um square
   * - Setup worst slack after detailed placement (ps)
     - 0 or more
     - −1,159.6
     - −3,191.6
   * - Setup total negative slack after detailed placement (ps)
     - 0
     - −6,208,352
     - −14,424,969
   * - Clock tree latency and skew
     - none
     - not reached
     - 529.1 to 574.1 ps, 44.9 ps
   * - Setup worst slack after the clock tree and repair (ps)
     - 0 or more
     - not reached
     - −976.2
   * - Setup total negative slack after the clock tree and repair (ps)
     - 0
     - not reached
     - −151,864
   * - Setup endpoints failing after the clock tree
     - 0
     - not reached
     - 29,974 before repair, 1,248 of the worst 5% after it
   * - Hold endpoints failing after the clock tree, both corners
     - 0
     - not reached
     - 54,360 before repair, 46,997 after 85,394 hold buffers
   * - Hold worst slack after repair (ps)
     - 0 or more
     - not reached
     - −544.8 (``WC``, input ``maint.cfg[86]``), −42.8 between registers
       (``BC``, ``u_pipe.c_op`` to ``u_pipe.d_op``)
   * - Shortest period met after the clock tree
     - 2,222 ps
     - not reached
     - 3,198.2 ps (312.7 MHz)
   * - Global routing
     - no overflow
     - not reached
     - 496,561 nets, 11,323 tracks over capacity on 10,717 gcell edges,
       0 antenna violations
   * - Setup worst slack and total after global routing (ps)
     - 0 or more, 0
     - not reached
     - −916.9, −1,332,564
   * - Hold endpoints failing after global routing
     - 0
     - not reached
     - 45,592
   * - Router DRC violations after detailed routing
     - 0
     - not reached
     - 1,316 (576 metal spacing, 253 end-of-line spacing, 228 end-of-line
       keep-out, 110 corner spacing, 97 shorts, 50 cut spacing, 2 cut
       shorts)
   * - Routed nets and sign-off slack from extracted wires, both corners
     - every net, 0 or more
     - not reached
     - not measured, extraction refused the layout (112 faults, RCX-0577)

The second run took 78 minutes up to the final report. The router
left 1,316 violations after four rounds, and the final report stopped at
extraction, which refuses a layout with shorts. The sign-off hook therefore
did not run, and ``make pnr-report`` fails on the missing ``6_signoff.rpt``.

The first run used the platform's floorplan defaults and the full repair of
the flow. Its repair after the clock tree worked on all 26,948 failing
endpoints, and its first pass gained 85 ps (to −1,096.5 ps). The run was
stopped there, 34 minutes into the flow, to make room for a run with a
bounded repair. The second run made the die smaller and repaired the worst
5% of the failing endpoints only, with the settings above. The smaller
die did not help. Its placement spread the data macros differently, and its
worst path after placement was 2,032 ps longer.

The worst setup path of both runs starts at the row select register of the
data array (``u_data.u_ram.g_macro.u_asap7.g_rows.read_row_q``), runs
through the read multiplexer of the 32 data macros and the SECDED decoder,
and ends at the fill buffer (``u_fill_buf.poison_q``) or at the data error
flags of the tag pipeline (``u_pipe.u_back.data_err``). The 32 macros are
each 20.3 by 166.6 um, so the multiplexer spans several hundred microns and
most of the delay is in buffered wire. The same path met the clock by 327 ps
in synthesis, which has no wires. A register stage between the macro
outputs and the decoder, or a macro placement that keeps the data macros
together, is the likely remedy. The RTL now registers the raw codewords in
stage E and decodes them in stage O (microarchitecture guide, section "Slice
pipeline"). The layout has not been run again on that RTL, so the results
above are those of the RTL before the change.

The large hold misses are at inputs, and paths between registers miss hold
by at most 42.8 ps at the fast corner. The clock reaches the registers 529
to 574 ps after the port, while the minimum input delay is 20 ps, so every path from
an input to a register needs about 550 ps of added delay at the fast corner.
The worst endpoints are ``u_pipe.maint_cfg_q`` behind the input
``maint.cfg``, whose paths had 69.8 ps of delay after the repair. The input and output delays would have to be given against a
clock that follows the tree, as the neighbouring blocks are clocked by the
same tree. This was not tried.

Equivalence
-----------

``make equiv`` proves the routed netlist of the last layout run
(``6_final.v``) equal to the RTL of the 256 KiB slice. It writes a reference
of the RTL with the macros kept as black boxes, compares the two with the
macros at their pins, and passes only on a proof. The stage files of the
synthesis run guide the search. Registers start free, so the claim holds
from any power-up state, with no reset assumed.

The reference holds x where the RTL reads past the end of an array of 48
entries (the MSHR file read ports, the fill buffer and its queue, the
write-back requester table and the FIFOs of 48 entries). Synthesis may give
any value there, so the check lets any value of the netlist pass where the
reference is x. The proof says nothing about those reads.

The ``synthesis`` job, the netlist of ``make synth-slice_256k`` against the
RTL, was run by hand with the same job file and did not decide. With a
budget of 1,500 s it ended with exit 2 (budget exhausted), after eqcheck had
left the stage files out for passing their share of time and memory. A
second run with 3,000 s was stopped after 720 s, when it held 7.9 GB and the
shared machine was close to running out of memory. A third run with a
memory budget of 10 GB was stopped after 240 s for the same reason. The
slice is therefore not proved equal to its RTL, and ``make equiv`` fails.

The ``layout`` job was run by hand (``--job layout``) on the routed netlist
of the second run (``6_final.v``, written before extraction) and, earlier,
on the netlist of its placed design. eqcheck proved both equal to the
synthesized netlist in under a minute, register by register, with the 74
macros compared at their pins. The routed netlist holds the cells that the
repairs resized and added, among them 85,394 hold buffers.

Netlist simulation
------------------

The netlist checks below were run on the RTL of commit ``a6bb03f``.
``make netlist`` synthesizes the ``min`` build of the full top (1 slice, 8
ways, 16 sets, 16 MSHRs, 1 partition) with the macros, as the unit
``llc_min``, and runs two checks on its netlist in the four-state simulator
with the platform's cell models and without specify blocks:

* ``make netlist-reset`` starts every register and macro at x, holds
  ``rst_n`` low for 8 cycles with every input at a known value, and then
  checks for 400 cycles that every handshake output, ``pready``,
  ``pslverr`` and ``irq`` is known. Data, ID and address outputs are only
  counted, because they may be x while no valid is asserted.
* ``make netlist-top`` runs ``top_basic.smoke_every_port_and_slice`` on the
  netlist. The testbench is built with ``BW_TB_NETLIST`` defined, so the
  commit records are tied to zero and the scoreboard is off. The flat memory
  check of every read stays on.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Make target
   * - Control outputs known after reset from x
     - passed, every control output known in all 400 cycles
     - ``make netlist-reset``
   * - ``top_basic.smoke_every_port_and_slice``
     - passed in 790 s (4 writes, 5 reads, 1 memory read)
     - ``make netlist-top``

The top-level test passed before the four-state changes to the
testbench's commit sampling were merged. Those changes read the commit
record only when a commit is valid, which never happens here. A run on the
merged testbench matched the first one up to the read checks at 373 ns and
was then stopped to free memory for the layout.

Two runs of the reset check by hand, not part of the target, showed that it
can fail: with ``RESET_CYCLES=0`` every handshake output was x, and with 1
cycle of reset the check passed. The memory-side ID and address outputs
(``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_arid``, ``m_axi_araddr``) were x
in every checked cycle while their valid was low, and the slave-side IDs,
responses and ``prdata`` were known at the end.

Not run
-------

The following were not run, and their results are not known:

* A DRC or LVS run outside the router, because the platform has no sign-off
  deck beyond the flow's own checks.
* Timing with on-chip variation, crosstalk or IR drop on the paths.
* A layout of the default slice (2,048 sets), of the full top or of any other
  build.
* Simulation of the routed netlist, and of the synthesized 256 KiB slice.
* Any other top-level test on a netlist.
* The final report hook on a real layout. The second run stopped before it,
  so the hook was not run, and ``syn/layout/report.py`` was checked only on
  hand-written reports (where it failed on a negative slack and on a line it
  could not parse) and on the missing report of that run.
