Layout and netlist checks
=========================

The layout build is one Basswood-LLC slice reduced to 256 KiB: 256 sets, 16
ways and 48 MSHRs, with the other parameters of the default build. It is
synthesized for ASAP7 with the RVT cells of the slow corner, as described in
the timing guide (Synthesis and timing), and then placed and routed by the
router under the stock OpenROAD-flow-scripts flow for the ASAP7 platform in
``$FLOW_HOME``. The RAM wrappers are built with ``BW_ASAP7_MACROS`` defined,
so every array over 4,096 bits becomes platform macros:

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Array
   * - ``fakeram7_256x32``
     - 384
     - data, 24 per way (8 groups x 3 columns)
   * - ``fakeram7_256x32``
     - 32
     - tags, two per way
   * - ``fakeregfile_64x64``
     - 20
     - state rows (12) and history counters (8)

Up to the tenth run the data array was one RAM for all ways, on 32
``fakeram7_2048x39``. Each way now has a data RAM of its own, which the
microarchitecture guide (section "Data RAM tiling") compares with the
single RAM.

The layout has one supply. Every cell and macro connects to ``VDD`` and
``VSS``, because the ASAP7 platform has no supply switch cell. The switches
that power down a way's tag and data RAMs, their control by
``way_power_req`` and ``way_power_ack``, and the power intent that describes
them are the integration's (interface specification, section "Way
power-down"). In the layout, a way that is shut down differs only in its
logic: its chip enables are held low and its read data is clamped to zero,
while its macros stay powered.

The full 16 MiB build and the flat top are not laid out. The tools that run
each step are listed in the document "Tools", section "Steps and tools".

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
   * - Core
     - 709.9 um square in a die of 712 um, set in the settings
       (``CORE_AREA``, ``DIE_AREA``), 40% used after synthesis
   * - Placement density
     - 0.70
   * - Data macros
     - two halves of 16 pair columns by 6 levels, one on the bottom edge and
       one on the top edge of the core (``syn/layout/macros.tcl``)
   * - Other macros
     - macro placer, 4 um halo on each side, within a fence in the band
       between the halves, 30 um off the left and right edges of the core
       and 12 um off the halves
   * - Pins
     - any edge, 4 tracks apart
   * - Cells kept out
     - as on the platform, but the hold buffers ``HB1xp67`` to ``HB4xp67``
       are allowed
   * - Timing repair
     - worst 5% of failing endpoints (``TNS_END_PERCENT``), no last gasp
       (``SKIP_LAST_GASP``), hold repaired to 25 ps (``HOLD_SLACK_MARGIN``)
       after the clock tree and again after global routing
   * - Final report hook
     - ``syn/layout/signoff.tcl``

The data macros stand in pairs whose pins face an 18 um channel, where the
way select of their bits is placed. The left macro of each pair is mirrored
(``MY``). The channel leaves rows of 14 um between the 2 um row halos, wide
enough for well taps. Pairs stand back to back 4 um apart, and the macros of
a pair column are stacked 4 um apart. Ways 0 to 7 are in the bottom half and
ways 8 to 15 in the top half, each 615.5 by 272 um, and the rest of the
slice lies in the band of 156 um between them. In each half a group of 72
bits takes two neighbouring pair columns of four ways, two on each side of
the channel, and each column of the group takes two levels, column 0 next to
the band. The 16 macros that hold one bit therefore lie in two blocks of
about 77 by 88 um, one on each side of the band. The core is set rather than
sized from the utilization, so that both halves and the band fit. The script
stops the flow unless it finds exactly 384 data macros, all of one kind and
in one row per way.

The halves and the placement density come from three placement trials on
the RTL of commit ``5af6828``, each the flow of ``make pnr-flow`` stopped
after detailed placement (the flow's ``place`` target) on the netlist of
``make synth-slice_256k``. They are not layout runs, and no later stage ran.

.. list-table::
   :header-rows: 1

   * - Trial
     - Setup worst slack after detailed placement (ps)
     - Setup total negative slack (ps)
   * - One array of 16 pair columns by 12 levels on the bottom edge, pins on
       three edges, density 0.45
     - −3,176.7 (stage M into a data macro's chip enable)
     - −39,716,800
   * - Two halves around a band, pins on every edge, density 0.45
     - −2,221.5 (write-back state into the fill buffer data)
     - −17,591,000
   * - Two halves around a band, pins on every edge, density 0.70
     - −1,633.4 (write-back state into the admission register of stage T)
     - −2,823,200

With one array, every control path into the data macros crossed up to
550 um, and at density 0.45 the placer spread the control logic and the fill
buffer through the channels of both halves (66% of the tag pipeline's cell
area lay in the halves in the second trial, 46% in the third).
In the third trial the failing endpoints were mostly the slice's input
FIFOs (5,264 endpoints, worst −553.0 ps), whose pins the pin placer had put
on all four edges, and the admission register of stage T (701, worst
−1,498.5 ps).

The ten runs before this RTL placed 32 ``fakeram7_2048x39`` in two tiers of
eight facing pairs, each macro of row 0 facing the macro of row 1 in the
same group and column across the channel, where the row multiplexer of
those 39 bits was placed. Those runs used a core sized at 45% utilization
(about 624 um square) and a fence for the other macros from the bottom edge
up. The stack of state and history macros that the sixth run tried is
described under Results.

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
     - 50 ps for setup, 20 ps for hold
   * - Reference of the port delays
     - clock pin of one boundary register, the first by name of those that
       drive an output port directly or through up to three single-input
       cells (``u_cost.high_cost_fill_q`` in the seventh and eighth runs)
   * - Maximum input and output delay
     - 30% of the period (666.6 ps) after the clock at the reference pin,
       every port but ``clk``
   * - Minimum input and output delay
     - 20 ps after the clock at the reference pin, every port but ``clk``
   * - Maximum fan-out
     - 32
   * - Timing exceptions
     - a false path from the power-good inputs ``way_power_ack`` in the
       units that have them, none in the slice

Setup and hold have uncertainties of their own. Setup keeps 50 ps for the
period jitter of the clock and the variation of the tree. A hold check
launches and captures on the same clock edge, so jitter does not enter it,
and once the tree is built the timer propagates it with its skew at each
corner. Hold therefore keeps 20 ps, for the variation of the tree between two
registers that the timer does not model, because no derate is set. That is
about 5% of the tree's insertion delay at the fast corner, where the clock
reached the reference register 368.4 ps and 391.2 ps after the clock port in
the seventh and eighth runs. The hold repair adds its own margin of 25 ps
(``HOLD_SLACK_MARGIN``) on top. With 50 ps on hold, the repair of the
seventh, eighth and tenth runs added 79,000 to 87,000 hold buffers to a
slice of 76,584 registers, almost all of them on paths between registers
(section "Seventh run"). The eleventh run, the first with 20 ps on hold,
added 22,239 hold buffers after the clock tree and 4,931 after global
routing, and met hold at sign-off with 4.5 ps to spare at the fast corner
(section "Eleventh run").

To estimate the effect, the netlist of ``make synth-slice_256k`` on commit
``b3e2c49`` was timed by hand with the router's timer at the fast corner
(``BC``), with an ideal clock and no wires, and the endpoints that fail hold
were counted for several hold uncertainties. An endpoint counts when its
hold slack is below the uncertainty, so a row also stands for an uncertainty
and a repair margin that add up to its figure. With the constraints as
written the timer found the 222 failing endpoints of the 20 ps row and no
failing setup endpoint, so it reads the new hold figure.

.. list-table::
   :header-rows: 1

   * - Hold uncertainty and margin (ps)
     - Endpoints failing hold
     - Worst hold slack (ps)
   * - 0
     - 0
     - +10.8
   * - 10
     - 0
     - +0.8
   * - 20
     - 222
     - −9.2
   * - 35
     - 8,630
     - −24.2
   * - 45, the hold uncertainty and the repair margin
     - 50,966
     - −34.2
   * - 60
     - 84,361
     - −49.2
   * - 75, 50 ps and the repair margin
     - 87,775
     - −64.2

The slice has 82,103 registers in this netlist. Without the tree's skew and
the wires these counts are not those of a layout, but the row of 60 ps is
near the 71,953 endpoints that the seventh run counted after the clock tree
at 50 ps and a 10 ps margin. More than half of the endpoints have 10.8 to
45 ps of hold slack with an ideal clock, so the repair margin of 25 ps now
asks for more padding than the uncertainty does. The endpoints to pad are
therefore expected to fall by about two fifths, not to a few thousand. The
eleventh run had 21,754 such endpoints after the clock tree, fewer than
this estimate, for reasons that were not studied (section "Eleventh run").

The port delays model neighbouring blocks that register both ends and are
clocked by the same clock tree. Every port delay is therefore given with
``-reference_pin`` on the clock pin of a register of this block, so that it
counts from the clock as it reaches that register at the corner being timed.
Before the tree is built the clock is ideal and the reference pin sees the
clock edge itself, as every register does. After the tree the timer takes
the propagated arrival at the reference pin, at the slow corner from the
slow corner's tree and at the fast corner from the fast one. Neither corner
pads the inputs for a tree that it does not have, and setup at the ports is
judged against the tree at each corner.

The constraints of the first to sixth runs gave the delays against a virtual
clock whose 400 ps of source latency stood for the tree. One figure cannot
follow the tree from one corner to the other. In the third run the tree
reached its registers about 400 ps after the port at the fast corner
(``BC``) and 620 to 700 ps after it at the slow corner (``WC``), so the slow
corner gave every input path the difference as hold delay that a real
neighbour would not need.

The reference register must drive an output port, because a register whose
output has no load can be removed as dead logic when the floorplan is made,
and the port delays then lose their reference and count from the clock port.
This happened in a first try of the seventh run, with the first register by
name (``cfg_q[0]``). After the clock tree 73,589 endpoints missed hold, and
that try was stopped during the hold repair. The
constraints print the register that they take. Synthesis reads the design
before mapping, where operators drive the outputs, so there the first
register by name is taken instead. The synthesis timer reads a reference
pin as the clock itself, so that choice has no effect on its timing.

The timer of the flow was checked on a small netlist of two registers behind
four clock buffers, timed with a propagated clock at both corners. The data
of an input started 86.1 ps after the clock port at ``WC`` and 43.8 ps after
it at ``BC``, which is the arrival at the reference pin at each corner, and
the constraints that it wrote out kept the reference pin on every port
delay. The sign-off hook counts the port delays in its written constraints
that lack the reference pin, and ``make pnr-report`` fails on any.

An exception added later must have a comment above it with its reason, or
the report fails.

Sign-off checks
---------------

The final report hook (``syn/layout/signoff.tcl``) runs on the routed and
filled layout with parasitics extracted from the wires. It writes
``6_signoff.rpt`` and the worst setup and hold path of each corner to
``6_signoff_paths.rpt``, both in ``build/pnr/reports/asap7/bw_slice_256k/base``.
It counts the signal nets with two or more pins that have no wire, checks
the design rules of the filled layout again, lists ports that lack a minimum
or a maximum delay (in the timer's own check and in the constraints that it
writes out as ``6_signoff.sdc``), counts the port delays there that lack
their reference pin, and reports the worst setup and hold slack of each
corner.

``syn/layout/report.py`` reads that report and the router's own DRC report
(``5_route_drc.rpt``), prints every figure and fails on any of the
following:

* a missing report or a line that it cannot parse,
* an unrouted net, or a DRC violation in either report,
* a port without a minimum or maximum delay, or a port delay without its
  reference pin,
* negative setup or hold slack at either corner,
* a timing exception in the SDC without a comment above it.

Results
-------

First and second runs
~~~~~~~~~~~~~~~~~~~~~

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

Third to sixth runs
~~~~~~~~~~~~~~~~~~~

The third to sixth runs used the RTL of commit ``db7846e``, which has the
SECDED decoder directly behind the data macros, as the first two runs had.
``make synth-slice_256k`` gave a worst slack of +291.3 ps at the slow corner
without wires and 172,497 um\ :sup:`2` of cells and macros. The third run
was ``make pnr`` with the data macros placed by ``syn/layout/macros.tcl``,
45% utilization, density 0.45, a 4 um halo for the macro placer, pins 2
tracks apart and no repair after global routing. The fourth run added the
macro placer's fence, a 10 um halo, pins 4 tracks apart and the repair after
global routing. The fifth run took the halo back to 4 um. The sixth run
placed the ten ``fakeregfile_128x64`` macros (state rows and history
counters) by hand as well, in a stack at the right edge. The fourth to sixth
runs were ``make pnr-flow`` and ``make pnr-report`` on the netlist of the
third, and each flow took 20 to 40 minutes on 4 threads. The table names the
commit of the settings of each run, and the figures come from the flow's
stage reports and logs, at the slow corner unless a row says otherwise.
The change that registers the raw codewords in stage E was merged into the
main line before the sixth run was started, but that run still used the
netlist of the older RTL, so no layout of the new RTL exists. On the merged
RTL, ``make synth-slice_256k`` met the clock by 327.2 ps without wires and
then failed in its stage timing, because ``syn/stages.txt`` still names
``u_pipe.d_*``, which the kept hierarchy of the tag pipeline now places in
``u_pipe.u_lookup``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Third run
     - Fourth run
     - Fifth run
     - Sixth run
   * - Make target, settings commit
     - none
     - ``make pnr``, ``688b8ed``
     - ``make pnr-flow``, ``5645ca0``
     - ``make pnr-flow``, ``e190ccf``
     - ``make pnr-flow``, ``00f6bac``
   * - Core
     - none
     - 619.2 um square (383,364 um\ :sup:`2`)
     - 619.2 um square
     - 619.2 um square
     - 619.2 um square
   * - Setup worst and total negative slack after detailed placement (ps)
     - 0 or more, 0
     - −337.6, −11,257
     - −622.4, −86,434
     - −183.8, −18,195
     - −1,207.5, −995,422
   * - Clock tree latency and skew (clock tree report)
     - none
     - 623.1 to 655.0 ps, 31.9 ps, 3,449 buffers for 76,584 sinks
     - 662.4 to 684.0 ps, 21.6 ps, 3,427 buffers
     - 772.0 to 793.6 ps, 21.6 ps, 2,795 buffers
     - 627.3 to 644.4 ps, 17.0 ps, 3,436 buffers
   * - Setup worst slack after the clock tree, before and after repair (ps)
     - 0 or more
     - −349.8, then +45.8 with total 0
     - −638.8, then +0.6 with total 0
     - −230.3, then −8.0 (two outputs), +0.0 once hold was repaired
     - −989.8, then −176.8 (37 endpoints), −126.0 once hold was repaired
   * - Hold endpoints failing after the clock tree, both corners
     - 0
     - 72,662 before repair (worst −265.9 ps at ``u_pipe.maint_cfg_q[41]``),
       0 after 86,667 hold buffers
     - 72,612 before repair, 0 after 88,692 hold buffers
     - 72,271 before repair, 0 after 91,200 hold buffers (worst +3.4 ps)
     - 72,825 before repair, 0 after 86,236 hold buffers
   * - Global routing
     - no overflow
     - 489,465 nets, 184 tracks over the adjusted capacity on 180 gcell
       edges (47,145 before the extra iterations), 0 antenna violations
     - 500,920 nets, 10 tracks over on 10 gcell edges (52,736 before the
       extra iterations), 3 on 3 edges after the repair, 0 antenna
       violations
     - 499,613 nets, 91 tracks over on 90 gcell edges (34,865 before the
       extra iterations), 76 on 76 edges after the repair
     - 497,774 nets, 2 tracks over on 2 gcell edges (50,757 before the extra
       iterations), 2 on 2 edges after the repair, 0 antenna violations
   * - Setup worst slack and total after global routing (ps)
     - 0 or more, 0
     - +68.0, 0
     - +136.1, 0 after the repair
     - +149.9, 0 after the repair
     - +125.5, 0 after the repair
   * - Hold worst slack after global routing (ps)
     - 0 or more
     - −74.2 (input ``rst_n`` to ``cfg_q[523]``)
     - +10.0 (``BC``) after the repair, which found 769 failing endpoints
       and added 9,521 hold buffers
     - +10.0 (``BC``) after the repair, which found 6,444 failing endpoints
       and added 13,519 hold buffers
     - +10.0 (``BC``) after the repair, which found 760 failing endpoints
       and added 8,178 hold buffers
   * - Router DRC violations after detailed routing
     - 0
     - 179 (72 metal spacing, 52 end-of-line spacing, 28 shorts, 21
       end-of-line keep-out, 6 cut spacing)
     - 1,631 (791 metal spacing, 344 end-of-line spacing, 256 end-of-line
       keep-out, 152 corner spacing, 82 shorts, 6 cut spacing)
     - 1,544 (671 metal spacing, 262 end-of-line keep-out, 261 shorts, 156
       end-of-line spacing, 115 cut spacing, 78 corner spacing, 1 cut
       short)
     - 1,897 (748 metal spacing, 552 end-of-line spacing, 353 shorts, 231
       end-of-line keep-out, 13 cut spacing)
   * - Routed nets and sign-off slack from extracted wires, both corners
     - every net, 0 or more
     - not measured, extraction refused the layout (31 faults, RCX-0577)
     - not measured, extraction refused the layout (83 faults, RCX-0577)
     - not measured, extraction refused the layout (225 faults, RCX-0577)
     - not measured, extraction refused the layout (321 faults, RCX-0577)

The data macro placement took the worst setup slack after detailed
placement from −3,191.6 ps (second run) to −337.6 ps, on the same path from
the row select register through the read multiplexer and the decoder to
``u_pipe.u_back.data_err``. The repair after the clock tree then met setup
by rebuilding logic cones and resizing, without the register stage that the
first two runs had called for.

Hold was met after the clock tree, but with slightly more hold buffers than
in the second run, because 400 ps lies about 250 ps under the tree at the
slow corner, so the repair padded the paths from the inputs by up to that
much. Which endpoints took the buffers was not counted. The tree then grew
with the wires of global routing (a register of ``cfg_q`` was reached after
696.8 ps at the slow corner, and a register of the response queue after
412.6 ps at the fast corner), and without a repair after global routing the
inputs missed hold by up to 74.2 ps.

Global routing left two crowded spots at the top edge of the die, near
x = 205 um and x = 505 um, where the pins of the request and ``issued``
ports gather. The router cleared the first and left all 179 violations in
the top right corner (x from 500 to 621 um, y from 550 to 621 um), 153 of
them on M4. There the macro placer had packed the state macros 4.9 um
apart and against the top edge, so their M4 pins shared the corner with the
pins of the die. Extraction refused the shorts, so the sign-off hook did not
run and ``make pnr-report`` failed on the missing ``6_signoff.rpt``.

In the fourth run the macro placer kept the tag and state macros 30 um
below the top edge, and global routing ended with 3 tracks over the adjusted
capacity after its repair. Detailed placement ended 285 ps worse than in the
third run, but setup was still met after the clock tree (+0.6 ps once hold
was repaired) and after global routing (+136.1 ps). The repair after global
routing found 769 endpoints that missed hold and fixed them with 9,521 more
hold buffers. The router left 1,631 violations, all at four of the ten
``fakeregfile_128x64`` macros (state rows and history counters) between
x = 450 and 600 um. Of their sources, 384 name one of these macros and 1,151
a supply net. Each of these macros has 210 signal pins on M4 along one
33.6 um edge, 0.144 um (three tracks) apart, and the 10 um halo kept the
cells that far from them. Extraction again refused the shorts.

The fifth run met setup and hold after global routing as well, and its
router left 1,544 violations, again all at the ``fakeregfile_128x64``
macros, which the macro placer had set 4.9 um apart with the pins of one
facing the back of the next. In the third to fifth runs no violation named
a data or tag macro, so the sixth run stacks the state and history macros 4 um
apart at the right edge of the core, beside the data macros, with every pin
edge facing about 50 um of open rows.

The sixth run moved the violations with the macros. The router left 1,897,
all at the stack (x from 600 to 621 um, y from 0 to 400 um), 1,847 of them
on M4, and 754 of their sources name a supply net. Open rows in front of the
pins therefore did not help, and the cause is more likely at the pins and
the power connections of ``fakeregfile_128x64`` itself. This was not studied
further.
The stack also lengthened the paths of the state rows, so setup after
detailed placement fell to −1,207.5 ps, and only the repair after global
routing met it again.

Across the four runs the data macro pairs and the tag macros routed without
a violation that names them, global routing came down to 2 tracks over the
adjusted capacity, and setup and hold were met after global routing from the
fourth run on. No run reached the sign-off hook, because the router never
cleared the ``fakeregfile_128x64`` macros and extraction refuses a layout
with shorts. The hold repair did not become smaller than in the second run
(86,236 to 91,200 buffers after the clock tree, 8,178 to 13,519 more after
global routing). The 400 ps of the port clock are the fast corner's
insertion delay, and the slow corner's tree reached its registers 623 to
794 ps after the port in these runs, so every path from an input was padded
by about the difference at the slow corner.

Register file macros
~~~~~~~~~~~~~~~~~~~~

Every router violation of the fourth to sixth runs lay at the
``fakeregfile_128x64`` macros. To tell a fault of the macro's pin access from
congestion, one such macro was routed alone in a scratch build outside the
repository, with each of its 210 signal pins tied to a register (a shift
chain of 144 registers drives the inputs and 64 registers capture the read
data), on a die 80 um square, through the platform's stock flow with the
router on 2 threads. The same test was run on ``fakeregfile_64x64`` and
``fakeregfile_32x46``, and the ``fakeregfile_128x64`` test once more with
the stock OpenROAD router in place of the router.

.. list-table::
   :header-rows: 1

   * - Macro and router
     - Global routing
     - Router violations at the end
     - Extraction
   * - ``fakeregfile_128x64``, the router
     - no overflow, 0.43% of the capacity used
     - 12, all on M4 at four pins (``rdata_out[18]``, ``wdata_in[27]``,
       ``wmask_in[16]``, ``wmask_in[56]``): 7 metal spacing, 4 end-of-line
       spacing, 1 short, against the macro's own ``VDD`` and ``VSS``
     - refused (1 fault)
   * - ``fakeregfile_128x64``, stock OpenROAD router
     - no overflow
     - 0 (14 after the first pass)
     - passed
   * - ``fakeregfile_64x64``, the router
     - no overflow
     - 0
     - passed
   * - ``fakeregfile_32x46``, the router
     - no overflow
     - 0
     - passed

The macro alone therefore does not route clean with the router, so the
violations are a fault of its pin access and not of congestion. The
geometry of the macro's LEF explains it. Its signal pins are 0.024 um squares
on M4 at the left edge, 0.144 um (three tracks) apart, and its ``VDD`` and
``VSS`` straps on M4 start 0.048 um from that edge, so a strap end lies 0.024
um from the end of 52 pins that stand level with a strap and within one
track of 53 more. The end-of-line rule of M4 asks for 0.04 um end to end. In
``fakeregfile_64x64`` and ``fakeregfile_32x46`` the straps start 0.096 um
from the edge. The ``fakeram7`` macros of the tag and data arrays start their
straps 0.048 um from the edge too, but their pins are 0.528 um and more
apart, and no violation named them in any run. The stock OpenROAD router
cleared the same pins, so the router can be improved as well, but that lies
outside the project.

The two-port RAMs are now tiled on ``fakeregfile_64x64`` only, as the
interface specification and the microarchitecture guide (section "RAMs")
state. The change is in ``rtl/macros/bw_asap7_pkg.sv`` alone, and the
wrappers keep their behaviour at their ports, because ``bw_ram_1r1w_asap7``
already builds a deep array from rows of macros and selects the row of the
last read. The state rows of the slice take 12 macros (4 rows of 3) and the
history counters 8, where 6 and 4 ``fakeregfile_128x64`` stood before, for
1,840 um\ :sup:`2` more macro area. ``fakeregfile_32x46`` is left out as
well, because the state rows would take 32 of them. The RAM unit tests
(``make test TESTS=dv/unit/common/test_ram.py``, 11 passed) run every
two-port shape on the macro models after the change.

Seventh run
~~~~~~~~~~~

The seventh run was ``make pnr`` on the RTL of commit ``bdc1b77``, with the
port delays against the clock at a boundary register, the two-port RAMs on
``fakeregfile_64x64`` and the settings of commit ``724b23c``, which are those
of the fifth run. Synthesis ran with an earlier form of the constraints that
raised an error where the current ones take the first register by name. The
synthesis tool does not stop on such an error and timed the ports from the
ideal clock, as the current constraints also do there. The reset
distribution of the issue was not in this RTL. The flow took 27 minutes on 4
threads after 5 minutes of synthesis, and ``make pnr`` passed. The figures
come from the flow's stage reports and logs and from ``make pnr-report``, at
the slow corner unless a row says otherwise.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Seventh run
   * - Synthesis (``make synth-slice_256k``)
     - 0 or more
     - +266.2 ps, 385,432 cells, 176,302 um\ :sup:`2`
   * - Core
     - none
     - 624.1 um square, 369,383 instances at the floorplan
   * - Setup worst and total negative slack after detailed placement (ps)
     - 0 or more, 0
     - −644.6, −15,057 (stage O correction into the output queue of port 0)
   * - Clock tree latency and skew
     - none
     - 688.8 to 706.8 ps, 18.0 ps, 5,845 buffers
   * - Setup worst slack after the clock tree, before and after repair (ps)
     - 0 or more
     - −661.8 (375 endpoints), then +133.6, and +52.1 once hold was repaired
   * - Hold after the clock tree, both corners
     - 0 failing
     - 72,023 endpoints under the 10 ps margin before repair (worst −61.9 ps,
       total −289,848 ps), 0 after 75,474 hold buffers
   * - Global routing
     - no overflow
     - 43,007 tracks over on 23,412 gcell edges at first, 21 on 21 edges
       after the extra iterations and 17 on 17 after the repair, every one
       with free tracks left, 0 antenna violations
   * - Setup and hold after global routing (ps)
     - 0 or more
     - setup +200.7, hold +10.0 (``BC``) after the repair, which found 3,222
       endpoints and added 9,387 hold buffers. Timed again per corner from
       the saved layout: setup +196.9 (``WC``) and +498.8 (``BC``), hold
       +58.0 (``WC``) and +9.9 (``BC``)
   * - Router DRC violations
     - 0
     - 0 (30,096 after the first pass, 3,495 after the second, 373 after the
       third)
   * - Nets and DRC of the filled layout (sign-off hook)
     - every net, 0
     - 510,462 routed, 0 unrouted, 0 violations
   * - Setup at sign-off, extracted wires (ps)
     - 0 or more
     - +238.8 (``WC``), +543.7 (``BC``)
   * - Hold at sign-off, extracted wires (ps)
     - 0 or more
     - +55.1 (``WC``), +2.5 (``BC``)
   * - Port delays
     - every port, minimum and maximum
     - complete, every one with its reference pin
       (``u_cost.high_cost_fill_q``)

Extraction and the sign-off hook ran for the first time on this design, and
``make pnr-report`` passed. The merged GDS was written, with the macros as
empty boxes, because the platform has no GDS of them. The worst setup path at
sign-off runs from ``u_pipe.u_back.m_res`` into the write-back wait flags
(``u_writeback.wait_q``). The worst hold path at the slow corner runs from
the input ``req[3].req`` into the slice input FIFO, whose data starts 20 ps
after the clock reaches the reference pin at 569.2 ps, and the worst at the
fast corner from ``u_pipe.u_lookup.u_state.walk_set_q`` into a state macro.
At the fast corner the reference pin sees the clock at 368.4 ps, so the
port delays follow the tree at both corners.

The hold repair still added 84,861 buffers, far above the few thousand that
a block of this size should need. The clock uncertainty of 50 ps applies to
hold as well as to setup, so every hold check asks for 60 ps of data path
beyond the hold time and the skew, with the repair's 10 ps margin. A register
that feeds back to itself through a multiplexer has less than that, and the
worst hold path after the repair is such a loop (a slot of the output queue
of port 2, through a hold buffer, an inverter and an AO32 cell). To measure
it, the clock tree was built again by hand on the placed design of the run
(``3_place.odb``, same command as the flow) and the endpoints under the
10 ps margin were counted before any repair:

.. list-table::
   :header-rows: 1

   * - Hold uncertainty
     - Endpoints under 10 ps
     - Of them from inputs
     - Of them from ``rst_n``
   * - 50 ps, as constrained
     - 71,953 (71,952 at ``BC``, 2,744 at ``WC``)
     - 4,859
     - 0
   * - 0 ps, setup keeping 50 ps
     - 53
     - 53
     - 0

The buffers therefore pad paths between registers for the uncertainty, and
the reset input needs none now that the port delays follow the tree. A hold
uncertainty of its own (``set_clock_uncertainty -hold``), sized for the
variation that the propagated tree does not model, would remove most of
them. No requirement gives a figure for it, so it was not made for this run.
The constraints now give hold 20 ps (section "Constraints").

Eighth run
~~~~~~~~~~

The eighth run was ``make pnr`` on the RTL of commit ``73ace10``, which adds
the registered reset distribution (microarchitecture guide, section "Reset
distribution") to the RTL of the seventh run, with the same constraints and
settings. ``rst_n`` now drives one register. The flow took 19 minutes of
stage time on 4 threads, and ``make pnr`` passed.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Eighth run
   * - Synthesis (``make synth-slice_256k``)
     - 0 or more
     - +169.9 ps, 380,312 cells, 176,202 um\ :sup:`2`
   * - Core
     - none
     - 624.0 um square, 364,523 instances at the floorplan
   * - Setup worst and total negative slack after detailed placement (ps)
     - 0 or more, 0
     - −461.4, −11,616
   * - Clock tree latency and skew
     - none
     - 710.9 to 734.5 ps, 23.5 ps, 4,728 buffers
   * - Setup worst slack after the clock tree, before and after repair (ps)
     - 0 or more
     - −489.9 (221 endpoints), then +164.2, and +135.4 once hold was repaired
   * - Hold after the clock tree, both corners
     - 0 failing
     - 71,411 endpoints under the 10 ps margin before repair (worst −62.5 ps
       at ``u_pipe.u_lookup.maint_cfg_q``, total −309,667 ps), 0 after 74,382
       hold buffers
   * - Global routing
     - no overflow
     - 44,602 tracks over on 23,477 gcell edges at first, 13 on 13 edges
       after the extra iterations and 11 on 11 after the repair, every one
       with free tracks left, 0 antenna violations
   * - Setup and hold after global routing (ps)
     - 0 or more
     - setup +163.0, hold +10.0 (``BC``) after the repair, which found 1,340
       endpoints and added 5,051 hold buffers. Timed again per corner from
       the saved layout: setup +160.8 (``WC``) and +507.8 (``BC``), hold
       +44.8 (``WC``) and +10.0 (``BC``)
   * - Router DRC violations
     - 0
     - 0 (30,946 after the first pass, 153 after the fifth)
   * - Nets and DRC of the filled layout (sign-off hook)
     - every net, 0
     - 497,140 routed, 0 unrouted, 0 violations
   * - Setup at sign-off, extracted wires (ps)
     - 0 or more
     - +209.2 (``WC``), +547.5 (``BC``)
   * - Hold at sign-off, extracted wires (ps)
     - 0 or more
     - +31.7 (``WC``), +0.6 (``BC``)
   * - Port delays
     - every port, minimum and maximum
     - complete, every one with its reference pin
       (``u_cost.high_cost_fill_q``, clock at 598.0 ps at ``WC`` and 391.2
       ps at ``BC`` on the worst paths)

The eighth run needed 1,092 fewer hold buffers after the clock tree and
4,336 fewer after global routing than the seventh, 79,433 in all. The two
runs laid out different netlists, so the share of the reset change in that
is not known. The count stays near 80,000 for the reason given under the
seventh run. The
worst setup path at sign-off again ends in the write-back wait flags, and
the worst hold path at the fast corner runs from
``u_pipe.u_back.m_row_q`` into a state macro with 0.6 ps to spare, so the
fast corner's hold at the macro pins is the thinnest margin of the layout.

Ninth and tenth runs
~~~~~~~~~~~~~~~~~~~~

Both runs were ``make pnr`` on the RTL with stash writes, the tracking of
memory responses and the changes to the reorder select and the error count
clear, which leave the slice's RTL the same in both. The ninth (commit
``44f05af``) used the settings of the eighth run. It routed every net with no
DRC violation, but sign-off found hold at the fast corner at -5.9 ps, from
the input ``mem.rdata[137]`` into ``u_writeback.r_data_q[137]``, after a
repair with 10 ps in hand, so ``make pnr-report`` failed. The tenth (commit
``6c0c6fa``) repairs hold with 25 ps in hand (``HOLD_SLACK_MARGIN``) and
passed.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Ninth run
     - Tenth run
   * - Synthesis (``make synth-slice_256k``)
     - 0 or more
     - +279.7 ps
     - +279.7 ps
   * - Hold buffers after the clock tree and after global routing
     - a few thousand
     - not read
     - 79,053 and 7,571
   * - Nets routed, router DRC, DRC of the filled layout
     - every net, 0, 0
     - 504,855, 0, 0
     - 508,717, 0, 0
   * - Setup at sign-off, extracted wires (ps)
     - 0 or more
     - +195.6 (``WC``), +532.8 (``BC``)
     - +176.2 (``WC``), +527.1 (``BC``)
   * - Hold at sign-off, extracted wires (ps)
     - 0 or more
     - +9.4 (``WC``), −5.9 (``BC``)
     - +43.3 (``WC``), +10.7 (``BC``)
   * - Port delays
     - every port, with its reference pin
     - complete
     - complete

On the tenth run's layout ``make equiv`` proved all 22 jobs, the routed
netlist against the flat one included (29 s, 1.5 GB), and ``make netlist``
passed: ``llc_min`` met the clock by 227.4 ps in synthesis, every control
output was known in all 400 cycles after reset from x, and
``top_basic.smoke_every_port_and_slice`` passed on the netlist in 66 s.

Eleventh run
~~~~~~~~~~~~

The eleventh run was ``make pnr`` on the RTL of commit ``8fde4c3``, which adds
way power-down with a data RAM per way, with the settings of commit
``aa85b9b`` (the data macros in two halves, density 0.70) and the
constraints with 20 ps of hold uncertainty. The flow took 27 minutes of
stage time on 4 threads after 5 minutes of synthesis, with a peak of 6.9 GB
in detailed routing, and ``make pnr`` passed. It was the first layout run of
these settings, so no second attempt was made. The figures come from the
flow's stage reports and logs and from ``make pnr-report``, at the slow
corner unless a row says otherwise.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Eleventh run
   * - Synthesis (``make synth-slice_256k``)
     - 0 or more
     - +243.3 ps, 391,307 cells, 202,423 um\ :sup:`2`
   * - Core
     - none
     - 709.9 um square (503,935 um\ :sup:`2`), 375,400 instances at the
       floorplan, 40% used
   * - Setup worst and total negative slack after detailed placement (ps)
     - 0 or more, 0
     - −1,483.6, −2,189,520
   * - Clock tree latency and skew
     - none
     - 583.2 to 977.3 ps, 394.1 ps, 4,709 clock buffers
   * - Setup worst slack after the clock tree, before and after repair (ps)
     - 0 or more
     - −1,528.1 (14,247 endpoints), then −202.3 (44 endpoints, total
       −885.4), worst at the output ``maint.ready``
   * - Hold after the clock tree, both corners
     - 0 failing
     - 21,754 endpoints under the 25 ps margin before repair (worst −77.5 ps
       at ``u_pipe.u_lookup.maint_cfg_q[67]``, total −33,013.9 ps), 0 after
       22,239 hold buffers
   * - Global routing
     - no overflow
     - 268,693 tracks over on 104,160 gcell edges at first, 182 on 182
       edges after the extra iterations, none short of tracks, 0 antenna
       violations
   * - Setup and hold after global routing (ps)
     - 0 or more
     - setup −169.6 (14 endpoints) before the repair and +69.4 after it,
       hold +25.0 after a repair that found 1,831 endpoints and added 4,931
       hold buffers
   * - Hold buffers after the clock tree and after global routing
     - a few thousand
     - 22,239 and 4,931, not met
   * - Router DRC violations
     - 0
     - 0 (35,559 after the first pass, 4,444 after the second, 835 after
       the third)
   * - Nets and DRC of the filled layout (sign-off hook)
     - every net, 0
     - 476,212 routed, 0 unrouted, 0 violations
   * - Setup at sign-off, extracted wires (ps)
     - 0 or more
     - +123.7 (``WC``), +420.3 (``BC``)
   * - Hold at sign-off, extracted wires (ps)
     - 0 or more
     - +19.4 (``WC``), +4.5 (``BC``)
   * - Port delays
     - every port, minimum and maximum
     - complete, every one with its reference pin
       (``u_cost.high_cost_fill_q``)

The hold repair still adds far more buffers than the few thousand expected
of a block of this size. It added 22,239 after the clock tree and 4,931 after
global routing, 27,170 in all, against 79,053 and 7,571 in the tenth run, so
the target is not met and the count stays a known issue.

Only a few facts about the count are known. Before the repair after the
clock tree, 21,754 endpoints at the two corners together lay under the
repair's margin of 25 ps. With the hold uncertainty of 20 ps, that is the 45
ps row of the estimate in section "Constraints", which counted 50,966
endpoints, but with an ideal clock, without wires and on a netlist that
still had one data RAM for all ways, so it does not predict this run. The
floorplan, the netlist and the hold uncertainty all changed between the
tenth and the eleventh run, so the share of each in the drop is not known.
The clock skew grew from 18.0 and 23.5 ps in the seventh and eighth runs to
394.1 ps, as the tree now reaches 416 RAM clock pins spread over both halves
as well as the registers of the band.

The following was not studied, and no figure is given for it: which
endpoints took the buffers (paths between registers, from inputs or into
macro pins), how much of the padding the skew of the tree asks for, and
whether a repair margin below 25 ps would still meet hold at sign-off. No
run with other hold settings was made.

The worst setup path at sign-off runs from the input ``maint.valid`` to the
output ``maint.ready``. The worst hold path at the slow corner runs from a
data macro into the codeword register of stage E (``u_pipe.u_back.o_code``),
and at the fast corner from the input ``mem.rdata[130]`` into
``u_writeback.r_data_q[130]`` with 4.5 ps to spare, the thinnest margin of
the layout.

The release commit ``7f80297`` has the same RTL, constraints and layout
settings. ``make pnr SYNTH_THREADS=3 PNR_THREADS=3`` on a clean clone of it,
beside a CI run, took 27.3 minutes with synthesis and passed with the same
figures: the same slacks at both corners, 476,212 nets routed with no
violation, and 22,239 and 4,931 hold buffers. ``make equiv EQUIV_JOBS=2``
then proved all 37 jobs in 1.6 minutes, and ``make netlist`` passed
(``llc_min`` +173.9 ps, the reset check over 400 cycles, and
``top_basic.smoke_every_port_and_slice`` on the netlist in 53 s).

Twelfth run
~~~~~~~~~~~

The twelfth run was ``make pnr SYNTH_OUT=build/synth_pnr SYNTH_THREADS=4
PNR_THREADS=4`` on commit ``880e1b8``, whose RTL adds the per-partition
threshold controllers and the supply fault reporting to the RTL of the
eleventh run. The settings and constraints are those of the eleventh run.
``SYNTH_OUT`` kept the synthesis of the layout apart from a ``make synth``
run that went on beside it for its first 9 minutes, and ``make equiv`` was
given the same folder. ``make pnr`` took 35 minutes on the shared machine,
of which 32 minutes were stage time of the flow, with a peak of 6,855 MiB
in detailed routing, and it passed. It was the first layout run of this RTL,
so no second attempt was made. The figures come from the flow's stage
reports and logs and from ``make pnr-report``, at the slow corner unless a
row says otherwise.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Twelfth run
     - Eleventh run
   * - Synthesis (``make synth-slice_256k``)
     - 0 or more
     - +23.9 ps, 398,255 cells, 203,352 um\ :sup:`2`
     - +243.3 ps, 391,307 cells, 202,423 um\ :sup:`2`
   * - Instances at the floorplan, utilization
     - none
     - 382,410, 40.5%
     - 375,400, 40%
   * - Setup worst and total negative slack after detailed placement (ps)
     - 0 or more, 0
     - −709.1, −116,691
     - −1,483.6, −2,189,520
   * - Clock tree latency and skew
     - none
     - 672.3 to 1,080.8 ps, 408.5 ps, 5,289 clock buffers
     - 583.2 to 977.3 ps, 394.1 ps, 4,709 clock buffers
   * - Setup worst slack after the clock tree, before and after repair (ps)
     - 0 or more
     - −756.5 (1,361 endpoints), then −24.5 (1 endpoint), at
       ``u_pipe.u_lookup.d_maint_scope[5]``
     - −1,528.1 (14,247 endpoints), then −202.3 (44 endpoints)
   * - Hold after the clock tree, both corners
     - 0 failing
     - 22,125 endpoints under the 25 ps margin before repair (worst
       −63.3 ps at ``u_pipe.u_lookup.maint_cfg_q[14]``, total
       −6,504.3 ps), 0 after 22,118 hold buffers
     - 21,754 endpoints (worst −77.5 ps), 0 after 22,239 hold buffers
   * - Global routing
     - no overflow
     - 274,404 tracks over on 97,917 gcell edges at first, 390 on 351
       edges after the extra iterations, none short of tracks, 0 antenna
       violations
     - 268,693 on 104,160 edges at first, 182 on 182 after, 0 antenna
       violations
   * - Setup and hold after global routing (ps)
     - 0 or more
     - setup +48.4 before the repair and +71.0 after it, hold +25.0 after
       a repair that found 2,106 endpoints (worst −39.1 ps at
       ``u_pipe.u_back.o_code[360]``) and added 7,154 hold buffers
     - setup −169.6 before and +69.4 after, hold +25.0 after 4,931 hold
       buffers
   * - Hold buffers after the clock tree and after global routing
     - a few thousand
     - 22,118 and 7,154, 29,272 in all, not met
     - 22,239 and 4,931, 27,170 in all, not met
   * - Router DRC violations
     - 0
     - 0 (37,665 after the first pass, 5,002 after the second, 1,172
       after the third)
     - 0 (35,559, 4,444 and 835)
   * - Nets and DRC of the filled layout (sign-off hook)
     - every net, 0
     - 487,302 routed, 0 unrouted, 0 violations
     - 476,212 routed, 0 unrouted, 0 violations
   * - Setup at sign-off, extracted wires (ps)
     - 0 or more
     - +57.8 (``WC``), +446.3 (``BC``)
     - +123.7 (``WC``), +420.3 (``BC``)
   * - Hold at sign-off, extracted wires (ps)
     - 0 or more
     - +8.2 (``WC``), +2.9 (``BC``)
     - +19.4 (``WC``), +4.5 (``BC``)
   * - Port delays
     - every port, minimum and maximum
     - complete, every one with its reference pin
     - complete, every one with its reference pin

Every sign-off target is met. The hold repair added 22,118 buffers after
the clock tree and 7,154 after global routing, 2,102 more than in the
eleventh run, so the count stays a known issue. Hold at the fast corner has
2.9 ps to spare, against 4.5 ps in the eleventh run.

The worst setup path at sign-off runs from the input ``way_power[0]`` into
the range scope of a maintenance op in stage C
(``u_pipe.u_lookup.d_maint_scope[0]``), with +57.8 ps. The window bound
paths of the threshold controllers, which were the worst paths of the
synthesized slice at +23.9 ps, therefore have at least that much with
wires. At the fast corner the worst setup path runs from ``maint.valid`` to
``maint.ready``. The worst hold path at the slow corner runs from a tag
macro of way 0 into ``u_pipe.u_lookup.d_stored_tag[30]`` (+8.2 ps), and at
the fast corner from the cost unit's history write word
(``u_cost.write_word_q[42]``) into a history macro (+2.9 ps).

Equivalence
-----------

The synthesized 256 KiB slice is proved equal to its RTL unit by unit.
Synthesis keeps the units below as modules of their own, with the ports of
their RTL and no logic moved across them, and writes the netlist twice from
the same cells: with the units kept (``units.v``) and flat (``netlist.v``).
The layout reads the flat netlist.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances in the slice
     - Boxes inside it
   * - ``bw_tag_pipe``
     - ``u_pipe``
     - tags, state, decision stage, MSHR file, replay queue
   * - ``bw_tag_pipe_tags``, ``bw_tag_pipe_state``, ``bw_tag_pipe_decide``
     - ``u_pipe.u_lookup.u_tags``, ``u_pipe.u_lookup.u_state``, ``u_pipe.u_decide``
     - their RAM wrappers
   * - ``bw_mshr``, ``bw_replay_q``
     - ``u_pipe.u_mshr``, ``u_pipe.u_replay_q``
     - none
   * - ``bw_data_array``, ``bw_cost``
     - ``u_data``, ``u_cost``
     - their RAM wrappers
   * - ``bw_fill_buf``, ``bw_writeback``, ``bw_repl``
     - ``u_fill_buf``, ``u_writeback``, ``u_repl``
     - none
   * - ``bw_out_q``
     - ``g_out[0..3].u_out_q``
     - none
   * - ``bw_ram_1rw_asap7``, ``bw_ram_1r1w_asap7``
     - the RAM wrappers of the tags, state rows, data and history
     - the macros

The tag pipeline back end (``bw_tag_pipe_back``) stays inside
``bw_tag_pipe``. Its data array, fill buffer and write-back interfaces are
ports of ``bw_tag_pipe`` too, and the reference of the RTL cannot keep a
module as a box where an interface port of the top passes into it.
Synthesis builds every place of a unit where it stands, so one RTL module
can become several netlist modules (``bw_out_q``, ``bw_out_q$1``), and each
of them is proved.

Keeping the units costs some area and slack. On the RTL of commit
``db7846e``, at the slow corner without wires:

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Area (um²)
     - Worst slack (ps)
   * - Units kept (``make synth-slice_256k``)
     - 377,956
     - 174,169.2
     - +281.8
   * - Flat, the same target with ``SYNTH_KEEP_slice_256k=``
     - 364,120
     - 172,427.1
     - +318.6

``make equiv`` runs these jobs in the equivalence checker and passes only
when every job ends with a proof:

* One job for each netlist module of ``units.v``. It compares the module
  with a reference of its RTL module, written with the parameters that the
  parent's reference gives that instance. The units below it are boxes in
  both designs, and so are the macros. The job named ``slice`` proves the
  composition, the top of the slice with its ten unit instances as boxes.
* ``flat`` proves ``netlist.v`` equal to ``units.v``, register by register.
* ``layout`` proves the routed netlist (``6_final.v``) equal to
  ``netlist.v``, register by register. It runs only when the netlist that
  the flow copied into its results (``1_2_yosys.v``) is byte for byte the
  ``netlist.v`` of synthesis. Otherwise it is reported as not run, and the
  target fails.

Each job has a budget of 900 s and 5 GB (``EQUIV_WALL`` and
``EQUIV_MEMORY``), and a job that uses up either budget ends undecided and
fails. Two runs by hand with a budget of 1 GB on the ``flat`` job and of
10 s on the ``fill_buf`` job ended that way. The jobs run
one at a time unless ``EQUIV_JOBS`` is set.

The proofs rest on these assumptions:

* Registers start free. Every power-up state of the netlist acts as some
  power-up state of the RTL, and no reset is assumed.
* Macros and units below a job are compared at their pins. The claim for a
  unit holds for any value that its boxes return, and the job of each box
  proves that box. The macros themselves are not checked.
* The references of the jobs ``slice``, ``out_*``, ``fill_buf``,
  ``writeback``, ``pipe_mshr`` and ``pipe_replay_q`` hold x, for reads past
  the end of the arrays of 48 entries (the MSHR file read ports, the fill
  buffer and its queue and the write-back requester table) and for choices
  that the reference writes with an x default, among them the count update
  of the FIFOs. No x is let off: each job must hold whatever value such an x
  takes, so no such x shows at the outputs of its unit.
* The claim holds for the parameters of the 256 KiB slice only.
* The slice has one clock, so no clock crossing is checked.

``make equiv`` was run with its default budgets on the RTL of commit
``db7846e``, on a shared machine with a load of about 40. Every unit job and
the ``flat`` job ended with a proof, and the target took 411 s in all. No
job passed 1.3 GB. The ``layout`` job did not run, because no layout of this
netlist exists yet, so the target fails until ``make pnr`` has run on this
synthesis.

The target was also run, with ``EQUIV_JOBS=2``, on the RTL of commit
``af5b391``, in which stage E registers the raw data codewords and stage O
corrects them, before that change was merged. Synthesis met the clock with
+236.7 ps, and all 20 unit jobs and the ``flat`` job ended with a proof. The
longest job (``pipe_replay_q``) took 179 s, and no job passed 1.3 GB.

On the RTL of commit ``461d017``, which adds the split of the tag pipeline
into units and the line-order fix of stage D, ``make synth-slice_256k`` met
the clock with +332.8 ps, and ``make equiv`` with ``EQUIV_JOBS=2`` proved all
20 unit jobs and the ``flat`` job in about six minutes. The longest job
(``pipe_replay_q``) took 267 s, and no job passed 1.3 GB. The ``layout`` job
did not run, because no layout of that netlist exists, so the target failed.
The units that the split added stay inside the ``pipe`` job.

``make equiv EQUIV_JOBS=2`` after the seventh run, on the RTL of commit
``bdc1b77`` and the netlist of that run, passed with all 22 jobs proved: the
20 unit jobs, ``flat`` (33 s, 1.3 GB) and, for the first time, ``layout``, the
routed netlist against the flat one register by register (62 s, 1.5 GB). The
longest unit job was ``pipe_replay_q`` (243 s). The job names now follow the
kept units of that RTL (``pipe_lookup_state``, ``pipe_lookup_tags`` and their
RAMs), and the two-port RAM jobs compare the ``fakeregfile_64x64`` tiling.
Those jobs prove that the netlist of each wrapper equals its RTL, not that
the tiling equals a behavioural RAM, which the RAM unit tests check in
simulation. After the eighth run, on the RTL of commit ``73ace10``, the same
target passed again with all 22 jobs proved, ``layout`` in 51 s and 1.6 GB,
and no job took longer than 59 s (``fill_buf``).

After the eleventh run, on the RTL of commit ``8fde4c3``, ``make equiv
EQUIV_JOBS=2`` passed with all 37 jobs proved. Synthesis writes each way's
data RAM wrapper as a netlist module of its own, so the 16 jobs
``data_way_0_ram`` to ``data_way_15_ram`` stand where ``data_ram`` stood, each
proved in 1 s, and the 16 tag RAM wrappers share one module and one job
(``pipe_lookup_tags_way_0_ram``). The ``flat`` job took 19 s and 1.4 GB, the
``layout`` job 33 s and 1.6 GB, and the longest unit job was ``fill_buf``
(48 s, 1.1 GB).

After the twelfth run, on commit ``880e1b8``, ``make equiv
SYNTH_OUT=build/synth_pnr EQUIV_JOBS=2`` passed in 3 minutes with all 37
jobs proved, on the synthesis that the layout read. The ``cost`` job proves
the cost unit with its threshold controllers.
The ``flat`` job took 29 s and 1.3 GB, the ``layout`` job 42 s and 1.8 GB,
and the longest unit job was ``fill_buf`` (72 s, 1.1 GB).

The table below is that of commit ``461d017``.

.. list-table::
   :header-rows: 1

   * - Job
     - Reference
     - Netlist
     - Result
     - Time (s)
     - Peak memory (GB)
   * - ``slice``
     - ``bw_slice``
     - ``bw_slice``
     - proved
     - 13
     - 0.2
   * - ``out_0_out_q``
     - ``bw_out_q``
     - ``bw_out_q``
     - proved
     - 4
     - 0.2
   * - ``out_1_out_q``
     - ``bw_out_q``
     - ``bw_out_q$1``
     - proved
     - 4
     - 0.1
   * - ``out_2_out_q``
     - ``bw_out_q``
     - ``bw_out_q$2``
     - proved
     - 4
     - 0.1
   * - ``out_3_out_q``
     - ``bw_out_q``
     - ``bw_out_q$3``
     - proved
     - 4
     - 0.1
   * - ``cost``
     - ``bw_cost``
     - ``bw_cost``
     - proved
     - 4
     - 0.2
   * - ``data``
     - ``bw_data_array``
     - ``bw_data_array``
     - proved
     - 3
     - 0.1
   * - ``fill_buf``
     - ``bw_fill_buf``
     - ``bw_fill_buf``
     - proved
     - 84
     - 1.1
   * - ``pipe``
     - ``bw_tag_pipe``
     - ``bw_tag_pipe``
     - proved
     - 14
     - 0.4
   * - ``repl``
     - ``bw_repl``
     - ``bw_repl``
     - proved
     - 2
     - 0.1
   * - ``writeback``
     - ``bw_writeback``
     - ``bw_writeback``
     - proved
     - 35
     - 0.5
   * - ``cost_history``
     - ``bw_ram_1r1w_asap7``
     - ``bw_ram_1r1w_asap7__44803376``
     - proved
     - 2
     - 0.1
   * - ``data_ram``
     - ``bw_ram_1rw_asap7``
     - ``bw_ram_1rw_asap7__b3540f8f``
     - proved
     - 2
     - 0.1
   * - ``pipe_decide``
     - ``bw_tag_pipe_decide``
     - ``bw_tag_pipe_decide``
     - proved
     - 2
     - 0.1
   * - ``pipe_mshr``
     - ``bw_mshr``
     - ``bw_mshr``
     - proved
     - 77
     - 0.5
   * - ``pipe_replay_q``
     - ``bw_replay_q``
     - ``bw_replay_q``
     - proved
     - 81
     - 0.5
   * - ``pipe_state``
     - ``bw_tag_pipe_state``
     - ``bw_tag_pipe_state``
     - proved
     - 2
     - 0.2
   * - ``pipe_tags``
     - ``bw_tag_pipe_tags``
     - ``bw_tag_pipe_tags``
     - proved
     - 4
     - 0.1
   * - ``pipe_state_ram``
     - ``bw_ram_1r1w_asap7``
     - ``bw_ram_1r1w_asap7__07516aaf``
     - proved
     - 2
     - 0.1
   * - ``pipe_tags_way_0_ram``
     - ``bw_ram_1rw_asap7``
     - ``bw_ram_1rw_asap7__1ada65b5``
     - proved
     - 2
     - 0.1
   * - ``pipe_tags_way_10_ram``
     - ``bw_ram_1rw_asap7``
     - ``bw_ram_1rw_asap7__1ada65b5$1``
     - proved
     - 2
     - 0.1
   * - ``flat``
     - units netlist
     - flat netlist
     - proved
     - 52
     - 1.3
   * - ``layout``
     - flat netlist
     - routed netlist
     - not run, no layout of this netlist
     -
     -

Three changed copies of job inputs were run by hand to see that a job can
fail, and each ended with a difference: one exclusive-OR gate of the data
array job changed to exclusive-NOR, one inverter of the ``slice`` job changed
to a buffer, and two bits swapped on the ``valid`` pins of the ``u_repl``
box in the ``slice`` job.

Before the units were kept, the flat synthesized slice was compared with its
RTL in one job. It ended undecided after 1,500 s, and two longer runs were
stopped when they held 7.9 GB and more. The routed netlist of the second
layout run, and before it the netlist of its placed design, were proved
equal to the flat synthesized netlist in under a minute each, register by
register, with the 74 macros compared at their pins. That routed netlist
belongs to the earlier flat synthesis and is not part of the proof above.

Netlist simulation
------------------

``make netlist`` synthesizes the ``min`` build of the full top (1 slice, 8
ways, 16 sets, 16 MSHRs, 1 partition) with the macros, as the unit
``llc_min``, and runs two checks on its netlist in the four-state simulator
with the platform's cell models and without specify blocks. You can run the
two checks alone on an existing netlist with ``make netlist-reset`` and
``make netlist-top``.

* ``make netlist-reset`` starts every register and macro at x, holds
  ``rst_n`` low for 8 cycles with every input at a known value, and then
  checks for 400 cycles that every handshake output, ``pready``,
  ``pslverr``, ``irq`` and ``way_power_req`` is known. Data, ID and address
  outputs are only counted, because they may be x while no valid is
  asserted. A model of the supply switches drives ``way_power_ack``, which
  starts low and follows ``way_power_req`` 4 cycles later.
* ``make netlist-top`` runs ``top_basic.smoke_every_port_and_slice`` on the
  netlist. The testbench is built with ``BW_TB_NETLIST`` defined, so the
  commit records are tied to zero and the scoreboard is off. The flat memory
  check of every read stays on.

The checks below were run on the RTL and testbench of commit ``db7846e``,
which includes the four-state changes to the testbench's commit sampling.
Those changes read the commit record only when a commit is valid, which never
happens on the netlist. The times are wall-clock times on the shared machine,
with the other runs of the team beside them.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
     - Make target
   * - Synthesis of ``llc_min``
     - 506,655 cells, 114,204 of them registers, worst slack +59.3 ps
     - 3 minutes on 2 threads, 2.4 GB
     - ``make synth-llc_min SYNTH_THREADS=2``
   * - Control outputs known after reset from x
     - passed, every control output known in all 400 cycles
     - 5 s, 0.7 GB
     - ``make netlist-reset``
   * - ``top_basic.smoke_every_port_and_slice``
     - passed (4 writes, 5 reads, 1 memory read, 739 ns of simulated time)
     - 181 s, of which the test took 146 s, 6.5 GB at the peak while it compiled
     - ``make netlist-top``

Both checks were run again on the same netlist with the testbench, tests and
scripts of commit ``5e9b0f6``, whose RTL is that of ``db7846e``, and passed.
The two checks then took 133 s together. That testbench holds the block in
reset until a clock edge has sampled ``rst_n`` low.

On the RTL of release 1.0 (commit ``461d017``), with the data codeword
register, the tag pipeline split and the line-order fix, ``make
synth-llc_min``, ``make netlist-reset`` and ``make netlist-top`` were run once
more, one after another on 2 threads beside a CI run. Synthesis took 3
minutes and met the clock by 288.3 ps, the reset check passed with every
control output known in all 400 cycles, and the top-level test passed in
129 s.

On the RTL of commit ``73ace10``, with the reorder select, the
``fakeregfile_64x64`` tiling and the registered reset copies, ``make
netlist`` passed again: ``make synth-llc_min`` met the clock by 182.8 ps, the
reset check found every control output known in all 400 cycles, and the
top-level test passed in 85 s. On commit ``bdc1b77`` it had passed with
+92.2 ps and 97 s.

On the final RTL of commit ``ded7cbd``, with way power-down and a data RAM
per way, ``make netlist`` passed in 3 minutes 45 s of wall-clock time on 2
threads, beside a synthesis run of other units on 6 threads. The figures
are those that the target printed and wrote to ``build/synth/llc_min`` and
``build/netlist``.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
   * - Synthesis of ``llc_min``
     - 519,841 cells, 116,305 of them registers, 132,844.5 um\ :sup:`2`,
       worst slack +173.9 ps
     - 2 minutes 10 s
   * - Control outputs known after reset from x
     - passed, every control output known in all 400 cycles,
       ``way_power_req`` included
     - 3 s
   * - ``top_basic.smoke_every_port_and_slice``
     - passed (4 writes, 5 reads, 1 memory read, 739 ns of simulated time)
     - 92 s

The largest process of the target peaked at 6.7 GB. As in the earlier runs,
an ID, address or data output was x in every checked cycle. At the end the
memory-side ID and address outputs were still x, and the slave-side IDs,
responses and ``prdata`` were known.

On commit ``880e1b8``, with the threshold controllers and the supply fault
reporting, ``make netlist SYNTH_THREADS=2`` passed in 6 minutes 25 s of
wall-clock time, beside the twelfth layout run and a synthesis run of other
units. ``make synth-llc_min`` gave 520,713 cells, 116,356 of them
registers, 132,983.8 um\ :sup:`2` and a worst slack of +255.6 ps. The reset
check found every control output known in all 400 cycles,
``way_power_req`` included, and ``top_basic.smoke_every_port_and_slice``
passed on the netlist (4 writes, 5 reads, 1 memory read, 739 ns of
simulated time) in 177 s. At the end the memory-side ID and address
outputs were still x, and the slave-side IDs, responses and ``prdata`` were
known.

The same test took 790 s in the earlier run on the RTL of commit
``a6bb03f``, whose machine load was not recorded. The top-level check needs
more than 6 GB while it compiles, so do not start it beside a large synthesis
run.

Two runs of the reset check by hand on the same netlist, not part of the
target, showed that it can fail. With ``RESET_CYCLES=0`` the check failed
with an unknown control output in all 400 cycles (every handshake output but
``m_axi_bready``, ``m_axi_rready`` and ``pready``), and with 1 cycle of reset
it passed. The same was seen on the netlist of commit ``a6bb03f``. In the
passing runs the memory-side ID and address outputs (``m_axi_awid``, ``m_axi_awaddr``,
``m_axi_arid``, ``m_axi_araddr``) were x in every checked cycle while their
valid was low, and the slave-side IDs, responses and ``prdata`` were known at
the end.

On the RTL of commit ``12a825d``, with the registered reset copies and the
ports closed in the two cycles after each low sample of ``rst_n``
(microarchitecture guide, section "Reset distribution"), ``make
synth-llc_min`` met the clock by 245.0 ps and ``make netlist-reset`` passed
with every control output known in all 400 cycles. In that netlist ``rst_n``
drives one register pin. A run of the reset check by hand with
``RESET_CYCLES=1`` found every handshake output, ``pready`` and ``irq`` known
in all 400 cycles, and ``rlast`` and ``pslverr`` unknown in cycle 0 only, as
the specification gives for a reset of one cycle from an unknown state, so
the check reported a failure. ``make netlist-top`` passed on the same
netlist, with a test time of 105 s.

The top-level check was also run by hand on a netlist synthesized from a copy
of the RTL with the bug below, to show that it fails on a data fault. The bug
is a deliberate test bug, applied to the copy under ``build/`` only and never
to the design.

.. list-table:: Deliberate test bug for the netlist top-level check
   :header-rows: 1

   * - Change in the copy
     - Result
   * - Bit 0 of every R beat inverted in the response unit (``bw_resp``)
     - caught: the first read check failed (byte ``0x10c0000`` read
       ``0x08``, expected ``0x09``) and the check exited 1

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
* A second seed of the eighth run's settings, so how much of its margin
  (+0.6 ps of hold at the fast corner) is luck is not known.
* A second seed of the twelfth run, so how much of its hold margin at the
  fast corner (+2.9 ps) is luck is not known.
* The report's failure on a port delay without its reference pin was shown
  on hand-written reports and on constraints with the pin taken out, not on a
  layout. The hook and the report had been run before on a small test block
  outside the project, where they failed when the minimum output delay was
  taken out, and on hand-written reports, where they failed on a negative
  slack and on a line that they could not parse.
