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
``SYNTH_OUT`` keeps the synthesis of the layout apart from a ``make synth``
run beside it, and ``make equiv`` must then be given the same folder.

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
       (``CORE_AREA``, ``DIE_AREA``), 41% used after synthesis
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
       (``SKIP_LAST_GASP``), hold repaired to 50 ps (``HOLD_SLACK_MARGIN``)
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

The band between two halves keeps every control path into the data macros
short, and the density of 0.70 keeps the control logic in the band. With all
data macros on one edge, or at a density of 0.45, the setup misses after
placement were far larger.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,222 ps (450 MHz)
   * - Clock uncertainty
     - 50 ps for setup, 55 ps for hold, at both corners
   * - Reference of the port delays
     - clock pin of one boundary register, the first by name of those that
       drive an output port directly or through up to three single-input
       cells
   * - Maximum input and output delay
     - 30% of the period (666.6 ps) after the clock at the reference pin,
       every port but ``clk``
   * - Minimum input and output delay
     - 20 ps after the clock at the reference pin, every port but ``clk``
   * - Maximum fan-out
     - 32
   * - Maximum transition
     - 320 ps, the cell library's own limit
   * - Timing exceptions
     - a false path from the power-good inputs ``way_power_ack`` in the
       units that have them, none in the slice

Setup and hold have uncertainties of their own. Setup keeps 50 ps for the
period jitter of the clock and the variation of the tree. A hold check
launches and captures on the same clock edge, so jitter does not enter it,
and once the tree is built the timer propagates it with its skew at each
corner. Hold keeps 5% of the tree's insertion delay for the variation between
two registers that the timer does not model, because no derate is set. The
tree reaches its last sinks about 1,100 ps after the clock port at the slow
corner and about 590 ps after it at the fast corner, which gives 55 ps and
29 ps (section "Results" gives the measured arrivals). The flow reads the constraints once and times both corners with them,
so 55 ps applies at both, and the fast corner gets more hold buffers than its
own tree asks for. The sign-off report checks the rule on the routed layout
(see "Sign-off checks").

The hold repair aims 50 ps past the uncertainty (``HOLD_SLACK_MARGIN``) after
the clock tree and again after global routing, to cover the difference
between the wire estimates of the repair and the extracted wires of
sign-off. With 25 ps, a data macro read at the slow corner lost 29.8 ps to
that difference.

The port delays model neighbouring blocks that register both ends and are
clocked by the same clock tree. Every port delay is therefore given with
``-reference_pin`` on the clock pin of a register of this block, so that it
counts from the clock as it reaches that register at the corner being timed.
Before the tree is built the clock is ideal and the reference pin sees the
clock edge itself, as every register does. After the tree the timer takes
the propagated arrival at the reference pin, at the slow corner from the
slow corner's tree and at the fast corner from the fast one. Neither corner
pads the inputs for a tree that it does not have, and setup at the ports is
judged against the tree at each corner. A virtual clock with a fixed source
latency cannot do this, because the tree reaches the registers 340 to 590 ps
after the port at the fast corner and 550 to 970 ps after it at the slow
one.

The reference register must drive an output port, because a register whose
output has no load can be removed as dead logic when the floorplan is made,
and the port delays then lose their reference and count from the clock port,
which makes most endpoints miss hold. The constraints print the register that
they take. Synthesis reads the design before mapping, where operators drive
the outputs, so there the first register by name is taken instead. The
synthesis timer reads a reference pin as the clock itself, so that choice has
no effect on its timing.

The timer of the flow was checked on a small netlist of two registers behind
four clock buffers, timed with a propagated clock at both corners. The data
of an input started 86.1 ps after the clock port at ``WC`` and 43.8 ps after
it at ``BC``, which is the arrival at the reference pin at each corner, and
the constraints that it wrote out kept the reference pin on every port
delay. The sign-off hook counts the port delays in its written constraints
that lack the reference pin, and ``make pnr-report`` fails on any.

An exception added later must have a comment above it with its reason, or
the report fails.

The macro Liberty files of the platform have a single corner, so the macros
are timed with the same tables at both corners. The timer also passes by some
arcs of the fast-corner Liberty file of the simple cells, as the document
"Tools", section "Layout", describes.

Sign-off checks
---------------

The final report hook (``syn/layout/signoff.tcl``) runs on the routed and
filled layout with parasitics extracted from the wires. It writes
``6_signoff.rpt`` and the worst setup and hold path of each path group and
corner to ``6_signoff_paths.rpt``, both in
``build/pnr/reports/asap7/bw_slice_256k/base``. It counts the signal nets
with two or more pins that have no wire, and checks the design rules of the
filled layout again, taking the count from the markers that the check stores
in the design. It lists ports that lack a minimum or a maximum delay (in the
timer's own check and in the constraints that it writes out as
``6_signoff.sdc``), counts the port delays there that lack their reference
pin, and counts the endpoints that no timing check reaches. For each corner
in ``CORNERS`` it reports the worst setup and hold path over all path
groups with the timer's verdict (MET or VIOLATED), and the corner's worst
slack as the timer returns it, to three decimals. It also reads whether the
worst hold path was timed with the propagated clock, the clock uncertainty
on that path, and the earliest and latest arrival of the rising clock edge
at the register and macro clock pins.

``syn/layout/report.py`` reads that report, the DRC report of the filled
layout (``6_drc.rpt``), the router's own DRC report (``5_route_drc.rpt``),
the written constraints and the layout settings. It takes ``CORNERS`` and
``SDC_FILE`` from ``syn/layout/config.mk`` as make reads them. It prints
every figure and fails on any of the following:

* a missing report, settings file or constraints file,
* a line that it cannot parse, a malformed number, a repeated line, or a
  corner that is not in ``CORNERS``,
* a missing figure, such as a corner of ``CORNERS`` without its slacks,
* an unrouted net, or a DRC violation in either report,
* a DRC report with content in an unknown format, or a ``6_drc.rpt`` that
  lists a different number of violations than the check counted,
* a port without a minimum or maximum delay, or a port delay without its
  reference pin,
* an unconstrained endpoint,
* a VIOLATED verdict or a negative slack at any corner, ``-0.000``
  included, or a worst path whose slack differs from the corner's worst
  slack by more than 0.001 ps,
* a worst hold path timed with an ideal clock,
* a first clock arrival at or below zero, or later than the last one,
* a hold uncertainty under 5% of the latest clock arrival at its corner,
* a timing exception or clock group in ``SDC_FILE`` without a comment
  directly above it, found anywhere on its line,
* more exceptions of a kind in ``6_signoff.sdc`` than ``SDC_FILE`` gives.

An empty ``5_route_drc.rpt`` counts as no violation, because that report
holds no total line. The check of the filled layout counts the same wires
again from its markers. The slice has no power-good port and therefore no
false path, and no unconstrained endpoint is allowed. Note that on a small
netlist the timer counted an endpoint that only a false path reached as
unconstrained when the false path named its start (``-from``), and not when
it named the endpoint (``-to``). Such an exception is caught only by the
check of ``6_signoff.sdc``.

Results
-------

``make pnr SYNTH_OUT=build/synth_pnr SYNTH_THREADS=4 PNR_THREADS=4`` passed
on commit ``8163edb`` in 18.5 minutes of wall-clock time. For part of that
time the machine also ran ``make netlist`` and other jobs. Detailed routing
took the most memory, with a peak of 7.5 GiB resident. The sign-off figures
are those that ``make pnr-report`` printed at the end of the run. The stage
figures come from the flow's logs of the same run, at the slow corner unless
a row says otherwise.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Commit ``8163edb``
     - Make target
   * - Synthesis of the slice, worst slack, cells, area
     - 0 or more
     - +14.1 ps, 402,254 cells (84,891 registers), 204,110 um\ :sup:`2`
     - ``make synth-slice_256k`` (within ``make pnr``)
   * - Instances at the floorplan, utilization after detailed placement
     - none
     - 386,218, 42.5%
     - ``make pnr`` (flow log)
   * - Clock tree after its synthesis, estimated wires
     - none
     - 706.5 to 1,074.2 ps of latency, 367.7 ps of skew, 5,911 clock
       buffers
     - ``make pnr`` (flow log)
   * - Setup after the clock tree and its repair, estimated wires (ps)
     - none
     - −62.3 (4 endpoints)
     - ``make pnr`` (flow log)
   * - Hold endpoints under uncertainty and margin, then hold buffers added
     - none
     - 82,703 and 110,834 after the clock tree, 29,898 and 53,991 after
       global routing
     - ``make pnr`` (flow log)
   * - Global routing overflow
     - none left
     - 291,992 tracks on 116,285 gcell edges at first, 59 on 58 edges after
       the extra iterations and 67 on 67 edges after the repairs, none short
       of tracks
     - ``make pnr`` (flow log)
   * - Setup after global routing and its repair (ps)
     - 0 or more
     - +18.8 (no failing endpoint)
     - ``make pnr`` (flow log)
   * - Router DRC violations
     - 0
     - 0 (38,983 after the first pass)
     - ``make pnr-report``
   * - Nets routed, unrouted
     - every net
     - 634,787, 0
     - ``make pnr-report``
   * - DRC violations of the filled layout
     - 0
     - 0
     - ``make pnr-report``
   * - Setup slack at sign-off, slow and fast corner (ps)
     - 0 or more
     - +58.4, +544.2
     - ``make pnr-report``
   * - Hold slack at sign-off, slow and fast corner (ps)
     - 0 or more
     - +44.7, +7.9
     - ``make pnr-report``
   * - Clock arrival at sign-off, slow corner (ps)
     - none
     - 554.6 to 969.3
     - ``make pnr-report``
   * - Clock arrival at sign-off, fast corner (ps)
     - none
     - 337.1 to 586.6
     - ``make pnr-report``
   * - Hold uncertainty on the worst hold path, slow and fast corner (ps)
     - 5% of the last clock arrival (48.5, 29.3) or more
     - 55.0, 55.0
     - ``make pnr-report``
   * - Port delays
     - every port, minimum and maximum, with its reference
     - complete
     - ``make pnr-report``
   * - Unconstrained endpoints, timing exceptions applied
     - none
     - none, none
     - ``make pnr-report``
   * - Clock of the worst hold path, slow and fast corner
     - propagated
     - propagated, propagated
     - ``make pnr-report``

Every target is met. The overflow that global routing leaves lies within the
free tracks of each edge, so no edge is short of tracks. The filled layout
takes 227,617 um\ :sup:`2`, 45% of the core.

The worst setup path at the slow corner runs from
``u_pipe.u_lookup.d_early_row[71]`` into ``u_writeback.wait_q[2]``
(+58.4 ps), and at the fast corner from the input ``maint.valid`` to the
output ``maint.ready`` (+544.2 ps). The worst hold path at the slow corner
runs from a data macro of way 7 into ``u_pipe.u_back.o_code[122]``
(+44.7 ps), and at the fast corner from the input ``way_power[41]`` into
``u_pipe.u_lookup.c_lookup[9]`` (+7.9 ps).

The clock reaches its sinks 554.6 to 969.3 ps after the port at the slow
corner, a spread of 414.7 ps, and 337.1 to 586.6 ps after it at the fast
corner, a spread of 249.5 ps. Clock tree synthesis builds paths of up to 28
levels from the port to the sinks, and the paths to two registers differ by
up to 25 cells. The cause of the spread and its cost in margin were not
studied.

Hold repair
~~~~~~~~~~~

The hold repair adds 164,825 buffers to a slice of 84,891 registers:
110,834 after the clock tree and 53,991 after global routing. It aims at
105 ps at both corners, the uncertainty of 55 ps and its margin of 50 ps.
Before the repair after the clock tree 82,703 endpoints lay under that, and
29,898 before the repair after global routing.

The repair after the clock tree stops at its buffer limit (110,868), with
the worst hold slack still at −51.0 ps, so the repair after global routing
carries the rest and reaches +50.0 ps on the global routes. With the
estimated wires after clock tree synthesis the latest clock arrival is
1,074.2 ps, and 5% of it is 53.7 ps, so the 55 ps of hold uncertainty keep
to the rule there by 1.3 ps. At sign-off 5% of the last arrival is 48.5 ps at the slow
corner and 29.3 ps at the fast corner, so the uncertainty at the fast corner
is 25.7 ps above that corner's own rule. Which endpoints take the buffers,
and how many buffers an uncertainty of each corner's own would save, were
not measured.

Register file macros
~~~~~~~~~~~~~~~~~~~~

The two-port RAMs are tiled on ``fakeregfile_64x64`` only, as the interface
specification and the microarchitecture guide (section "RAMs") state. One
``fakeregfile_128x64`` was routed alone by the router in a scratch build,
with each of its 210 signal pins tied to a register on a die 80 um square,
and 12 violations remained, all on M4 at four of its pins (metal spacing,
end-of-line spacing and one short against the macro's own ``VDD`` and
``VSS``). The same test passed with no violation on ``fakeregfile_64x64`` and
``fakeregfile_32x46``. The violations are therefore a fault of the macro's pin
access and not of congestion. Its signal pins are 0.024 um squares on M4,
0.144 um (three tracks) apart, and its ``VDD`` and ``VSS`` straps start
0.048 um from the pin edge, so a strap end lies 0.024 um from the end of 52
pins, where the end-of-line rule of M4 asks for 0.04 um. The straps of
``fakeregfile_64x64`` and ``fakeregfile_32x46`` start 0.096 um from the edge.
The ``fakeram7`` macros also start their straps 0.048 um from the edge, but
their pins stand 0.528 um and more apart.

The state rows of the slice take 12 ``fakeregfile_64x64`` and the history
counters 8, where 6 and 4 ``fakeregfile_128x64`` would do, for 1,840 um\ :sup:`2`
more macro area. ``fakeregfile_32x46`` is left out as well, because the state
rows would take 32 of them. The RAM unit tests (``make test
TESTS=dv/unit/common/test_ram.py``) run every two-port shape on the macro
models.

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

``make equiv SYNTH_OUT=build/synth_pnr EQUIV_JOBS=2`` passed on commit
``8163edb`` in 1.4 minutes, with all 37 jobs proved on the synthesis that the
layout read. Synthesis writes each of the 16 data RAM wrappers as a netlist
module of its own, so 16 jobs prove the data RAM wrappers. The 16 tag RAM
wrappers share one module and one job. The ``cost`` job proves the cost unit
with its threshold controllers.

.. list-table::
   :header-rows: 1

   * - Job
     - Time (s)
     - Peak memory (GB)
   * - ``layout``
     - 26
     - 1.8
   * - ``flat``
     - 16
     - 1.3
   * - ``fill_buf``, the longest unit job
     - 31
     - 1.1

Three changed copies of job inputs were run by hand to see that a job can
fail, and each ended with a difference: one exclusive-OR gate of the data
array job changed to exclusive-NOR, one inverter of the ``slice`` job changed
to a buffer, and two bits swapped on the ``valid`` pins of the ``u_repl``
box in the ``slice`` job.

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

``make netlist SYNTH_THREADS=4`` passed on commit ``8163edb`` in 3.1 minutes
of wall-clock time, beside the layout of the same commit, with a peak of
6.4 GiB resident.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Make target
   * - Synthesis of ``llc_min``
     - 527,088 cells, 116,881 of them registers, 133,462.3 um\ :sup:`2`,
       worst slack +303.0 ps
     - ``make synth-llc_min``
   * - Control outputs known after reset from x
     - passed, every control output known in all 400 cycles
     - ``make netlist-reset``
   * - ``top_basic.smoke_every_port_and_slice``
     - passed (4 writes, 5 reads, 1 memory read, 741 ns of simulated time)
       in 81 s
     - ``make netlist-top``

An ID, address or data output may be x while its valid is low. At the end the
memory-side ID and address outputs were still x, and the slave-side IDs,
responses and ``prdata`` were known.

Runs of the reset check by hand on earlier netlists showed that it can fail.
With ``RESET_CYCLES=0`` it failed with an unknown control output in all 400
cycles, and with ``RESET_CYCLES=1`` on the netlist of commit ``12a825d`` it
found ``rlast`` and ``pslverr`` unknown in cycle 0, as the specification
gives for a reset of one cycle from an unknown state.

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
  build. The flat top is timed in synthesis only, without wires and without
  hold.
* Supply switching. The layout has one supply, so the power saved by shutting
  ways down is not measured.
* Simulation of the routed netlist, and of the synthesized 256 KiB slice.
* Any other top-level test on a netlist.
* A second seed of the layout, so how much of its hold margin at the fast
  corner (+7.9 ps) is luck is not known.
* A hold uncertainty of each corner's own. The flow reads one set of
  constraints for both corners, so the fast corner carries the slow corner's
  55 ps.
* A proof that the tag pipeline, split into admission, lookup, correction
  queue and commit units, behaves as the unsplit pipeline did. The
  equivalence checker and a Yosys equivalence run on the min build both ran
  out of time, so the claim rests on the unit, top-level, proof and mutant
  runs that touch it.
* The report's failure on a port delay without its reference pin was shown
  on hand-written reports and on constraints with the pin taken out, not on a
  layout. Its failure on a hold uncertainty under 5% of the last clock
  arrival was shown on a hand-written report only.
* The failures of the sign-off checks were shown on written reports
  (``make test TESTS=dv/tests/test_layout_report.py``) and, in the timer, on
  a netlist of three registers at both corners, not on a failing layout.
