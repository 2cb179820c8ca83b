# Basswood-LLC

Basswood-LLC is a shared, memory-side last-level cache in SystemVerilog. It
holds 16 MiB in 8 slices of 16 ways with 64-byte lines and keeps up to 384
misses in flight, and its ways can be powered down and up again while the
ports keep running. Four AXI4 slave ports face the interconnect, and each slice
owns one AXI4 master port to memory. The replacement policy weighs each miss
by how much work its core got done while it waited, following "LACS: A
Locality-Aware Cost-Sensitive Cache Replacement Algorithm", Section IV.

```
  s_axi[0..3]                                               m_axi[0..N-1]
      |                                                           ^
      v                                                           |
 +-----------+   request    +----------------------------------+  |
 |  ingress  |---crossbar-->|  slice (one per home slice)      |--+
 |  x4       |              |  tag pipeline  A T C D M E O     |
 +-----------+              |  MSHR file, replay queue         |
      ^                     |  replacement + LFSR, partitions  |
      | reorder entries     |  cost learning, history table    |
 +-----------+   response   |  data array (SECDED), fill bufs  |
 | response  |<--crossbar---|  write-back buffer, memory master|
 | unit x4   |              +----------------------------------+
 +-----------+                  ^ maintenance ops   ^ configuration, events
                         +-------------+     +--------------+
                         | maintenance |<----| register blk |<---- APB4
                         | engine      |     |              |----> irq
                         +-------------+     +--------------+
                                ^ drain             |
                         +-------------+            |
    way_power_req[] <----| way power   |<-----------+
    way_power_ack[] ---->| controller  |----> slices (way vectors)
                         +-------------+
```

## Features

- Four AXI4 slave ports (48-bit address, 256-bit data, 8-bit ID, 6-bit
  ARUSER, 9-bit AWUSER) with INCR, WRAP and one-beat FIXED bursts inside a
  line, per-ID response order across slices and SLVERR for unsupported
  bursts.
- One AXI4 memory master per slice, two 32-byte beats per line.
- Per-slice tag pipeline with one lookup per cycle, 48 MSHRs with up to four
  read targets and byte-mask write merging, full-line writes without a fetch,
  and a 16-entry write-back buffer that serves reads of lines still in it.
- Cost-sensitive replacement with a per-slice history table, adaptive
  threshold and automatic on/off switch, and 16 partitions with way masks.
- Per-partition threshold controllers. Each slice holds one threshold
  controller per partition (period, high-cost count, issued sum, threshold,
  previous average and CS state). In partition scope (`THRESH_SCOPE`) a fill
  is classified and costed by the controller of its miss entry's partition,
  so each partition learns a threshold of its own. Slice scope, the reset
  value, uses controller 0 for every fill as a single controller did. A scope
  write restarts every controller, and `THRESH_SELECT` chooses the controller
  that `SLICE_STATUS` shows.
- I/O stash writes: an I/O write that asks for a stash allocates its line at
  the cost given in AWUSER, with an enable and per-partition stash counters.
- SECDED on tags and on every 64-bit data word, with poison that is never
  re-encoded as good data, and separate tag and data error logs.
- Memory responses that no request waits for are dropped, counted and
  logged with their slice, channel and ID.
- Maintenance engine: clean, invalidate and clean-invalidate by address
  range, by partition or for the whole cache while the ports keep running,
  with a done status and interrupt.
- Way power-down with live resizing. A write to `WAY_ENABLE` powers ways
  down or up in every slice while the ports keep running. The maintenance
  engine drains each leaving way with a clean-invalidate set walk before its
  RAMs are shut down, so no line is lost. Each way is on, draining, off or
  waking (`WAY_STATE`), has a data RAM of its own, and has one
  `way_power_req` output and one `way_power_ack` input for the integration's
  supply switch. A joining way is used `WAY_WAKE` cycles (64 after reset)
  after its power-good is seen. `WAY_STATUS` and `WAY_POWER` show the
  transition and the pins, and `IRQ_STATUS` bit 5 is set when it completes.
  A change of a way's power-good that the handshake does not expect sets
  the way's bit of `WAY_FAULT` and `IRQ_STATUS` bit 6, and changes nothing
  else.
- APB4 register block with a C header (`sw/bw_llc_regs.h`).
- Reset registered at the block's edge and sent to every unit as registered
  copies, so reset paths are timed like data.

## Release

This is release 1.3, tagged `v1.3` on commit `f438d88`. It adds
per-partition threshold controllers and the reporting of supply faults to
release 1.2, with tests that pin the cycles of a way power transition, every
top-level suite in the soak on every build, and the test inputs under
`dv/tests/cases`. Every unit that the requirements name is built, wired into
the top level and exercised there by self-checking tests, and no data
corruption or hang is known while the ports, the memory and the power-good
inputs are used as the interface specification says. On commit `f438d88`,
`.ci/run` passed on a clean clone with an empty HOME. Its RTL, constraints
and flow settings are byte for byte those of commit `880e1b8`, on which
`make synth` met 450 MHz in every unit and in the flat top, `make pnr` laid
out the 256 KiB slice with every net routed, no DRC violation and setup and
hold met at both corners from extracted wires, `make equiv` proved the routed
netlist equal to the RTL in 37 jobs, and `make netlist` passed. Later commits
change documents only. Release 1.2 is tagged `v1.2` on commit `7f80297`. The
open points are listed among the known issues below.

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | RTL and the file list `rtl/bw_llc.f` |
| `dv/` | testbench, reference model, checkers, unit tests, protocol models |
| `dv/tests/cases/` | test inputs written for the project: the mutant table and its lists, the undone-fix table and its patches, the soak list |
| `dv/tests/fixtures/` | test inputs taken from elsewhere (none at present) |
| `doc/` | specification (`doc/interface.rst`) and design documents |
| `syn/` | timing constraints and layout settings |
| `sw/` | register header |
| `tools/` | everything that names the project's EDA tools, see `tools/README.rst` |

## Running

The CI entry point is `.ci/run`, which installs what it needs, checks that
the tools it calls are installed (`make tools-check`) and then runs every
check in one parallel make, with the Python of the environment it built:

```
make -k -j$(nproc) --output-sync=target PYTHON=build/ci/venv/bin/python JOBS=$(nproc) ci
```

`make ci` runs `lint`, `test`, `coverage-report`, `elab`, `mutants`, `formal`
and `four-state`. Lint and elaboration run beside the tests. The coverage
report, the mutant table, the proofs and the four-state run start when the
tests end, because the report and the mutant table read what the tests leave
behind. Each target's output is printed in one piece when it ends, between a
line with its start time and a line with its end time and result, and
`make ci` ends with a table of the times and results of every target. It fails
when a target failed or left no result.

Under a parallel make, the sub-makes of lint, elaboration and the proofs, the
test workers, the simulation compiles, the mutant rows and the four-state tests
take their job slots from make's job server, so `-j` bounds the jobs of all
targets together. Without `-j`, each target runs `JOBS` jobs of its own.

A run of `.ci/run` on a clean clone of commit `f438d88` with an empty HOME
took 47.1 minutes on 8 cores, against the half-hour aim, with nothing else
running on the machine.

| Target | Minutes | Result |
|---|---|---|
| `lint` | 4.3 | passed |
| `elab` | 0.2 | passed |
| `test` | 27.3 | 1,048 passed, 5 skipped |
| `coverage-report` | 0.3 | passed |
| `formal` | 4.5 | 16 proofs passed |
| `four-state` | 12.3 | 155 of 155 runs as expected |
| `mutants` | 19.4 | 56 killed, 13 proved equal, 2 waived |

Lint, elaboration and the tests ran side by side from the start, and the
other four targets started together when the tests ended. The five skipped
tests are the register header's reset values of `BUILD`, `WAY_MASK`,
`WAY_ENABLE`, `WAY_STATE` and `WAY_POWER`, which depend on the build or on
the pins, as the test plan says.

The top-level tests drive the four slave ports with the channel sources and
sinks of cocotbext-axi and serve each memory port with its slave models behind
a latency stage of the testbench, with random backpressure from its pause
generators. Passive monitors rebuild every transfer from the pins for the
scoreboard. The test plan's section "Testbench structure" describes them.

`make test` starts the five top-level builds when the session starts and runs
the unit and model tests while they compile, then the top-level tests from
the quickest build to the slowest. Every simulation model is built with
coverage counters, and each run leaves its data in `build/coverage/data`, so
the suite runs once. Compiles go through ccache when it is installed, with the
cache in `build/ccache`. When the tree is a commit without changes, the run
also records which tests passed in `build/test/record.json`, together with the
commit and the Python and Verilator versions.

`make coverage-report` judges the data of the last `make test`
(`build/coverage/report.txt`, with annotated sources in
`build/coverage/annotated/`), and `make coverage` runs the suite first. The
report fails when line or branch coverage of `rtl/` is below 90%, when a cover
point of `dv/coverage/cover_points.txt` is missed in the whole run or in a run
of the test that must reach it (on the builds that the point lists, or on
every build of the test when it lists none), when the data comes from a run narrowed by
`TESTS`, `BW_TB_BUILDS` or `BW_TB_MODULES` or one that did not finish, or when
the data folder is missing. `dv/coverage/exclusions.txt` lists exclusions with
their reasons and is empty. A point counts as hit when any instance in any
build hits it. The missed points include functions that run only during
elaboration (in `bw_asap7_pkg`, `bw_secded_pkg` and `bw_pkg`), which stay in
the count.

`make mutants` applies every row of `dv/tests/cases/mutants/mutants.tsv` to a
copy of the tree and runs the row's test, `MUTANT_JOBS` rows at a time (half of `JOBS`,
or `JOBS` under a parallel make).
The rows are deliberate test bugs, never switches in the design. Slice rows
run the slice's unit tests and then the top-level tests of the min build that
exercise the slice, including the tag-error, maintenance and hazard tests.
Engine rows run the engine's unit tests and then the top-level maintenance
tests. Register rows run the maintenance testbench first, which holds the
register block, and cost-learning rows the slice's stash tests. Ingress rows
run the port tests (`top_basic`, `top_bursts` and `top_order`) and the
stash tests (`top_stash`), and response rows the port tests alone. Rows of
the way power controller run its unit tests and then the top-level way power
tests (`top_waypower`). Slice, register, engine and common rows drawn after
way power-down was added run `top_waypower` as well, and the slice and common
rows also the way power unit tests of the slice or of the controller. Rows
drawn after the threshold controllers and supply faults were added (M061 to
M074) run more. Cost rows also run `top_thresh` on the odd build, which has
four partitions, without `stalling_and_covering_partitions_diverge` and
`same_traffic_in_both_scopes_with_one_partition`. Register rows add
`top_wayfault` to their min build tests and then run five `top_thresh` tests
on the odd build (`thresh_select_readback_and_refusal`,
`forced_modes_in_partition_scope`, `thresh_init_in_partition_scope`,
`scope_write_lands_on_a_period_end` and `config_write_while_fill_waits`).
Power rows add `top_wayfault`. The unmutated
tests of every unit run first in one shared copy, except the tests that the
record of `make test` shows passed. The record is used only when the tree is
still its commit with no change and the Python and Verilator versions match,
and every test that it does not show passed runs as before, so a missing,
partial or stale record costs time but never passes a test. The
copies build their models with the same coverage counters as `make test`, so
that their compiles hit the compiler cache that `make test` filled, and their
data stays in the copy. The waived rows start first, because a
surviving row runs every test of its list where a killed one stops at its first
failure. Survivors that were proved equal to the design are listed in
`dv/tests/cases/mutants/equivalent.txt`, and their proofs are rerun in place
of their tests. M057, which gives the
drain's settings a first line of all ones, is proved on the engine as the
slices read it (`dv/mutants/bw_maint_seen.sv`), with the line bounds zeroed
outside range operations, because stage C compares lines with the bounds only
for those. The proof covers 1 slice, 8 ways and 16 sets. At 3 slices, 12 ways
and 32 sets it was undecided after 900 seconds. M052, which keeps a RAM's
read register through the rise of shutdown, is proved on the RAM wrapper held
shut down through reset as a way drives it (`dv/mutants/bw_ram_1rw_seen.sv`)
at four RAM shapes. M053, which drops the lookup gating from stage C's early
victim sort, is proved with the `merged` method (induction that merges equal
registers ahead of the unbounded proof) on the tag lookup with stage D's
decision and victim choice (`dv/mutants/bw_tag_pipe_lookup_seen.sv`), at 2
ways and 2 sets, 3 and 4, 4 and 4, and 8 and 2, because stage D gates every
valid bit with the lookup and victim choice moves an eligible way that is not
valid in D to the invalid candidates. Survivors that no tool
could decide are waived in `dv/tests/cases/mutants/waivers.txt`, at most two. A build
error or a wall-clock time-out is not a kill, and the testbench's cycle
watchdog is. In the CI run above, 56 of the 71 rows were killed, 13 were proved
equal (M017, M027, M030, M034, M039, M052, M053, M057, M062, M063, M064, M065
and M074) and 2 survived and are waived (M002 and M028). The unmutated tests were all taken from the record of `make test`.

Rows M061 to M074 were drawn on the new lines with `dv/mutants/draw.py --since
198b1ca`, ten on the lines that the threshold controllers added
(`--files 'rtl/cost/*.sv' rtl/regs/bw_regs_cost.sv --seed thresh`) and four on
those that supply faults added (`--files rtl/top/bw_way_power.sv
rtl/regs/bw_regs_ways.sv --seed fault`). Each was applied to a copy of the tree
and run against its row's test outside CI, on a machine shared with other
runs. Nine were killed and five survive and are proved equal to the design
(formal proof guide, section "Mutants proved equal"). Every kill below was a
failed test or checker in a simulation that had built.

| Row | Mutated line | Result | Failing test |
|---|---|---|---|
| M061 | `bw_regs_cost.sv`, `THRESH_SELECT` resets to all ones | killed | `top_thresh.scope_write_lands_on_a_period_end` on odd, after the min build tests passed |
| M062 | `bw_cost_period.sv`, one period count more than there are controllers | proved equal | |
| M063 | `bw_cost_period.sv`, one high-cost count more than there are controllers | proved equal | |
| M064 | `bw_cost_period.sv`, the fill threshold's lower clamp taken at equality too | proved equal | |
| M065 | `bw_cost_period.sv`, `delta_ctrl_q` resets to all ones | proved equal | |
| M066 | `bw_regs_cost.sv`, upper limit tied to 0 | killed | maintenance unit tests, `a_limits_ordered` of `bw_regs_chk` |
| M067 | `bw_regs_cost.sv`, lower band tied to all ones | killed | maintenance unit tests, `a_band_ordered` of `bw_regs_chk` |
| M068 | `bw_regs_cost.sv`, every cost register written as 0 | killed | `top_regs.reset_values_and_write_back` on min |
| M069 | `bw_cost_period.sv`, a `THRESH_INIT` write neither bypasses nor loads the stored threshold | killed | `top_thresh.scope_write_lands_on_a_period_end` on odd, after the slice's stash tests and `top_cost` on min passed |
| M070 | `bw_regs_cost.sv`, upper band tied to 0 | killed | maintenance unit tests, `a_band_ordered` of `bw_regs_chk` |
| M071 | `bw_way_power.sv`, fault flag resets to 1 | killed | way power unit tests on min |
| M072 | `bw_regs_ways.sv`, fault event inverted | killed | maintenance unit tests (`reset_mid_operation`, `registers_read_back` and others) |
| M073 | `bw_way_power.sv`, fault of every built way tied to 1 | killed | way power unit tests on min |
| M074 | `bw_way_power.sv`, fault of every way that the build lacks tied to 1 | proved equal | |

The rows were run one at a time with the row function of `dv/mutants/run.py`
and a row limit of 5,400 s, because the runner's unmutated check of the cost
and register commands did not finish (see the known issues). The failing tests
above were each run unmutated on the merged tree instead and passed: the
maintenance unit tests, `top_regs.reset_values_and_write_back` on min,
`top_thresh.scope_write_lands_on_a_period_end` on odd, and the way power unit tests and the slice's stash tests with
`top_cost` on min within the runner's unmutated check of the power and cost
commands. M061, M066 to M068 and M070 to M073 ran on the tree before the
controller reads were guarded against non-power-of-two partition counts,
which changed `bw_cost_period.sv` alone. M069 ran after that change, and the
five proofs on the merged tree.

`make formal` runs the SymbiYosys proofs described in the formal proof guide. `make four-state` runs the top-level tests on a
four-state simulator from unknown register and RAM contents with every bound
checker, as the test plan's section "Four-state run" describes.

`make undone-fixes` undoes the design fixes listed in
`dv/tests/cases/undone/undone_fixes.txt`, each in a copy of the tree under
`build/undone_fixes/`, and runs the test that targets each fix on the builds
that its row names. A fix that no single commit holds is undone by a patch
kept beside the table. These copies are deliberate test bugs and never part
of the product. A row counts as caught only when its test fails on the copy,
and a build error or a wall-clock time-out does not count. `UNDONE_IDS`
(for example `UNDONE_IDS="U1 U7"`) runs only the rows named, and
`dv/mutants/undo_fixes.py --list` lists the rows and checks that each patch
still applies, without running a test. A row whose test is `unit:NAME` runs every test of
`dv/unit/NAME` on the build instead of one top-level test.

`make soak` runs the random top-level tests of `dv/tests/cases/soak.txt` over
many seeds and with longer traffic, outside CI, as the test plan's section
"Soak run" describes. Every test of the list runs on every build, whatever
the build's suite in `make test` holds. On the default build, CI runs eight
of these tests at a half or two thirds of their full length
(`CI_SCALE` in `dv/tests/test_top.py`), to pay for the modules that the mid
and max builds gained, and `make soak` always runs them at full length. The
test plan's section "Suites per build" lists the suite of each build.

`make model` runs the protocol models of the slice. Synthesis, layout,
equivalence and netlist simulation targets are described in `tools/README.rst`,
the synthesis results in the timing guide and the layout in the layout guide.

## Measured results

The performance figures below come from the `top_perf` tests of the CI run
described above (`make test`, or alone `make test JOBS=2
TESTS=dv/tests/test_top.py BW_TB_BUILDS=default BW_TB_MODULES=top_perf`).
These tests run on the default build (8 slices, 16 ways, 2,048
sets, 48 MSHRs) with every way on, against a memory model with a fixed
100-cycle read latency. The tests whose names end in `_partition_scope` first
spread the 64 `AxUSER` values over the 16 partitions and write `THRESH_SCOPE`
1. The coverage figures come from the CI run described
above. Timing figures come from `make synth` and `make pnr` and are explained
in the timing guide (Synthesis and timing) and the layout guide (Layout and
netlist checks). The synthesis, layout, equivalence and netlist rows were
measured on commit `880e1b8`, whose RTL, constraints and flow settings are
byte for byte those of commit `f438d88`, so they hold for the release. The
soak row was measured on older RTL, as it says.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Idle read-hit latency, AR handshake to first R beat, every port and slice | at most 12 cycles | 10 cycles (commit `f438d88`) | `make test` |
| Read-hit throughput, uniform addresses, 64-byte reads | 90% of 4 x 256 bits per cycle | 100.0% (commit `f438d88`) | `make test` |
| Read-hit throughput, uniform addresses, single-beat reads | 90% | 99.7% (commit `f438d88`) | `make test` |
| Streaming misses, every slice | 85% of the memory R peak | 87.0% (commit `f438d88`) | `make test` |
| Idle read-hit latency in partition scope, requesters spread over the 16 partitions | at most 12 cycles | 10 cycles (commit `f438d88`) | `make test` |
| Read-hit throughput in partition scope, 64-byte reads | 90% | 100.0% (commit `f438d88`) | `make test` |
| Streaming misses in partition scope, every slice | 85% of the memory R peak | 87.0% (commit `f438d88`) | `make test` |
| Soak, random top-level tests, seeds 1 to 4 at scale 2 on the min, odd, mid, max and default builds | no failure | 264 runs, 386,986 transactions, none failed, 33.6 minutes (RTL of commit `ded7cbd`) | `make soak JOBS=3 SOAK_SEEDS=1-4 SOAK_SCALE=2 SOAK_BUILDS=min,odd,mid,max,default SOAK_TIMEOUT=2400` |
| Line coverage of `rtl/`, whole suite | at least 90% | 97.2% (596 of 613 points, commit `f438d88`) | `make test coverage-report` |
| Branch coverage of `rtl/`, whole suite | at least 90% | 96.1% (763 of 794 points, commit `f438d88`) | `make test coverage-report` |
| Cover points of the test plan | every one hit, also in its own test on every build that test runs on | 60 of 60 (commit `f438d88`) | `make test coverage-report` |
| Clock, ASAP7 slow corner, synthesized netlist of the flat default build | 450 MHz (2,222 ps) | met, worst slack +16.4 ps, no failing endpoint, worst path into the average window bound of the threshold controllers of slice 4 (commit `880e1b8`) | `make synth-llc` (run within `make synth SYNTH_THREADS=4`) |
| Clock, ASAP7 slow corner, synthesized 256 KiB slice | 450 MHz (2,222 ps) | met, worst slack +23.9 ps (commit `880e1b8`) | `make synth-slice_256k` (run within `make synth SYNTH_THREADS=4`, and again within `make pnr`) |
| Clock, ASAP7 slow corner, every synthesized unit | 450 MHz (2,222 ps) | met, from +23.9 ps (256 KiB slice) to +518.2 ps (response crossbar), the top without slices +134.1 ps (commit `880e1b8`) | `make synth SYNTH_THREADS=4` |
| Clock, 256 KiB slice layout, setup from extracted wires | 450 MHz (2,222 ps) at both corners | met, +57.8 ps at the slow corner and +446.3 ps at the fast one (commit `880e1b8`) | `make pnr SYNTH_OUT=build/synth_pnr SYNTH_THREADS=4 PNR_THREADS=4` |
| Hold, 256 KiB slice layout, from extracted wires | no negative slack at either corner | met, +8.2 ps at the slow corner and +2.9 ps at the fast one, after 22,118 hold buffers after the clock tree and 7,154 after global routing (commit `880e1b8`) | `make pnr SYNTH_OUT=build/synth_pnr SYNTH_THREADS=4 PNR_THREADS=4` |
| Routed 256 KiB slice | every net routed, no DRC violation | met, 487,302 nets routed, 0 router violations and 0 in the filled layout (commit `880e1b8`) | `make pnr SYNTH_OUT=build/synth_pnr SYNTH_THREADS=4 PNR_THREADS=4` |
| Synthesized 256 KiB slice equal to the RTL | proved | proved unit by unit, 35 unit jobs and the flat netlist against the units (commit `880e1b8`) | `make equiv SYNTH_OUT=build/synth_pnr EQUIV_JOBS=2` |
| Routed netlist equal to the RTL | proved | proved, routed netlist against the flat one register by register, 37 jobs in all (commit `880e1b8`) | `make equiv SYNTH_OUT=build/synth_pnr EQUIV_JOBS=2` |
| Control outputs known after reset from x, min build netlist | every cycle | passed, 400 cycles, `way_power_req` included (commit `880e1b8`) | `make netlist-reset` (run by `make netlist SYNTH_THREADS=2`) |
| `top_basic.smoke_every_port_and_slice` on the min build netlist | passes | passed in 177 s beside a layout and a synthesis run (commit `880e1b8`), 53 s on commit `7f80297` | `make netlist-top` (run by `make netlist SYNTH_THREADS=2`) |

The layout of one slice reduced to 256 KiB (256 sets), its equivalence check
and the netlist simulations are described in the layout guide.

## Known issues

Failing tests are listed in `dv/known_issues.txt`, which the test target
reads. The list below also holds missed targets, features not built yet and
weaknesses found by reasoning or review.

| Issue | Reason |
|---|---|
| The hold repair of the layout adds far more buffers than expected | The eleventh layout run (RTL of commit `ded7cbd`, `make pnr`, repeated on commit `7f80297` with the same figures) added 22,239 hold buffers after the clock tree and 4,931 after global routing, 27,170 in all, against a few thousand expected and 86,624 in the tenth run. The twelfth run (commit `880e1b8`, `make pnr`) added 22,118 and 7,154, 29,272 in all, and met hold with +2.9 ps at the fast corner. Hold now has a clock uncertainty of its own, 20 ps for the variation of the clock tree that the timer does not model, and setup keeps 50 ps. The repair keeps 25 ps in hand, because with 10 ps a memory read data input ended at -5.9 ps at the fast corner after extraction. Timed with an ideal clock at the fast corner, more than half of the endpoints of the synthesized slice of commit `b3e2c49` have 10.8 to 45 ps of hold slack, so the repair margin of 25 ps now asks for more padding than the uncertainty does. The floorplan and the netlist also changed between the two runs, so the share of each change in the drop is not known. See the layout guide, sections "Constraints", "Eleventh run" and "Twelfth run". |
| The clock tree of the 256 KiB layout has about 400 ps of skew | In the layout of the RTL of commit `8fde4c3` the clock reached its sinks 583.2 to 977.3 ps after the port, where the seventh and eighth runs had 18.0 and 23.5 ps of skew. In the twelfth run (commit `880e1b8`) it reached them 672.3 to 1,080.8 ps after the port, 408.5 ps of skew. The tree now reaches 416 RAM clock pins spread over two halves of the core as well as the registers between them. Setup and hold were met at sign-off in both runs, hold with 4.5 ps and 2.9 ps to spare at the fast corner, but the cause of the skew and its cost in margin were not studied. See the layout guide, sections "Eleventh run" and "Twelfth run". |
| The tiling of a 128-line way uses a macro with dense pins | With a data RAM per way, the tiling rule picks `fakeram7_128x64` for the `max` build (128 sets), whose pins stand 0.144 um apart with the supply straps 0.048 um from the pin edge, as on `fakeregfile_128x64`. That build is not laid out, and whether the router clears these macros was not tried. See the microarchitecture guide, section "Data RAM tiling". |
| The fakeregfile_128x64 macro is not used | The router leaves spacing violations and a short at its pins even with one macro routed alone, because its supply straps end 0.024 um from pins three tracks apart. The two-port RAMs are tiled on `fakeregfile_64x64` instead, which costs 1,840 um² of macro area in the 256 KiB slice. The stock OpenROAD router routed the macro alone without a violation. |
| The macro timing has one corner | The platform's fakeram and fakeregfile Liberty files have a single corner, so the layout times the macros with the same tables at the slow and fast corners. The timer also passes by the A to Y arcs of the XOR2 and XNOR2 cells in the fast-corner Liberty file (STA-1122). |
| MSHR uniqueness, and same-ID order at 4 entries with two IDs, are proved only to a depth | `make formal` checks one live MSHR per line on the tag pipeline for 20 cycles from reset at 2 sets, 2 ways and 2 MSHRs, and same-ID order of `bw_rob_order` at 4 entries for 16 cycles. Unbounded runs of both did not finish (ten and fifteen minutes). Same-ID order is proved without a bound at 2 and 3 entries, and at 4 entries with one ID. The reorder proof models the RAM stage of `bw_resp` rather than running it, and the R register is not in any proof. See the formal proof guide. |
| Reads past the end of arrays whose size is not a power of two | Every index into an array whose size is not a power of two is now compared with that size, and `make elab` reports none left in any build and fails when one appears. Before the guards it found 16 such reads in the default build and 26 in `mid`, of which it printed 21, because the elaboration log shows at most 20 messages of one kind. No reachable state indexes past the end, but this rests on reasoning, not on a proof. The check of writes past the end relies on a list of forms that the simulator runs otherwise, which the elaboration tool does not claim to be complete, and the testbench checkers are not checked. |
| The flat top met 450 MHz only after a third change, and has not been laid out | The first two changes left misses of 264.7 ps and 11.4 ps in `make synth-llc`. The third registered the history lookup in the cost unit. On the RTL of commit `ded7cbd`, `make synth` gives the flat top +41.7 ps with no failing endpoint, and no path from `u_writeback.r_valid_q` into `u_cost.queue_q` in any slice. Its worst path is an input path from `s_axi_arlen` into the ingress of port 3, and the worst path between registers is the second route into the lookup queue of slice 7 (+114.9 ps). The flat top has not been laid out, so its margin with placed wires is not known. Synthesis also merges the registered reset copies of the flat top into two registers, one in port 0 and one in slice 0, so a layout of the flat top would need them kept apart. On commit `880e1b8`, with the threshold controllers, `make synth` gives the flat top +16.4 ps on a path from stage D's fill op into the average window bound of slice 4, and no failing endpoint. See the timing guide, sections "Results" and "Threshold controllers". |
| Bound checkers counted a reset copy's power-on value as the first reset | Found by a soak run and fixed in the checkers: with the registered reset, the reset copies start from the simulator's random state, so on seeds 4, 5, 6, 16 and 18 of `top_basic.smoke_every_port_and_slice` on the min build a unit's reset read low for one to three edges before the first reset reached it, and `bw_rob_order_chk` and `bw_fifo_chk` fired at 1 or 3 ns. Each checker now counts its first reset only once its reset has been low at four edges in a row. `dv/soak.py --seeds 1-20 --builds min --tests top_basic.smoke_every_port_and_slice` then passed 20 of 20. The testbench holds the power-on reset for eight cycles, so a power-on reset shorter than four cycles is not checked by the checkers. |
| A late memory response with a reused ID is taken as the answer | Found by reasoning, not tested: each slice drops and logs every R beat and B that no miss entry or write-back entry waits for (interface specification, section "Unexpected memory responses"), but it tells them apart by ID alone. A late response whose ID names an entry that waits again fills that entry's line with its data, or frees the write-back entry while its write is still in flight, and only the real answer that follows is logged. The memory must therefore still be reset with the block. Dropped responses are tested in the slice unit tests, by the write-back checker and in the top-level tests of `top_stray`, which the reference model checks, but no test sends a late response with a reused ID. The write-back proof lets memory send a B only after the AW handshake of its entry, because a version without that assumption did not finish in 900 seconds. |
| A maintenance range walk sends one line op at a time | Found by review: the engine loads the next line op of a range only when no slot is valid, so a range op keeps one op in flight for the whole block, and a busy slice holds up the range in every slice. No throughput is specified for maintenance. |
| The split of the tag pipeline into units is not proved equal to the unsplit one | The pipeline was split into admission, lookup, correction queue and commit units, with no change meant. The unit, top-level, proof and mutant runs that touch it pass, but the equivalence checker and a Yosys equivalence run on the min build both ran out of time, so the claim that it behaves the same cycle for cycle rests on those runs. |
| Waiting maintenance ops wake more often than needed | A set walk that waits for pending ways replays at every fill of its set, and a line op that waits for its line's miss at every fill of its slice, like a read. |
| A stuck tag bit drops each line that meets it | A correction that reads wrong again at the next op of its set drops the way as uncorrectable, so a stuck bit costs one correction and one drop per line that lands in its way, and a dirty line there is lost with a logged drop. |
| The stuck-tag check follows the last correction written | Found by reasoning, not tested: when the correction queue writes several tags back to back, only the last one written is checked at the next op of its set. A stuck bit in an earlier one is corrected once more, and is dropped after that second correction. |
| A second upset just after a correction drops the way | Found by reasoning, not tested: an independent upset in a way whose tag was just corrected, arriving in the few cycles before the next op of its set reads the tags, is taken for a correction that did not hold, so the way is dropped as uncorrectable instead of being corrected again. |
| Port requests have seven replay slots while maintenance waits | Found by reasoning, not measured: while a maintenance op waits to enter, a port request leaves the last free replay slot to it, so port traffic can hold seven of the eight slots during maintenance. |
| The state row has no check bits | A changed state bit is used as it is and never counted or logged. The outcomes are listed in the specification, section "Memory errors and ECC". `top_ecc.state_row_changes_follow_the_model` changes valid, dirty, pending, cost and, on builds with more than one partition, partition bits of resident lines and checks those outcomes against the reference model. A valid or dirty bit set on an invalid way is not modelled or tested. |
| Corrected data words are not scrubbed | A word with a corrected error keeps it in the array, so it is counted on every read and a second upset in the same word makes it uncorrectable. Fill buffers and write-back entries carry no check bits. |
| The reference model leaves some outcomes open | It does not model a valid or dirty bit set on an invalid way, whose stored line it does not keep. It lets each of the three ops committed after a tag correction replay for it, because it cannot tell which of them read the tags before the write. For the same reason it may place the drop of a held tag bit, or the log entry of a second error of the set, a few commits away from the design, and then takes the design's handling, so reads of the log under traffic leave the tag fields and the interrupt status unchecked until the slices are idle again. Under traffic the log is predicted only while no write to the log is in progress, and the write-back fields are not predicted under traffic or within 32 cycles of a write-back error report. |
| No test is known to catch the bounds fault of the maintenance review | With the bounds fix undone in a copy (`make undone-fixes`), `top_maint.start_uses_the_bounds_it_checked`, `top_maint.bounds_written_around_the_start`, `top_maint.bounds_written_while_busy` and `top_maint.bounds_written_just_before_the_start` all pass on min and odd, although between them they write every bound register in the transfer just before the start and in the four transfers after it. By the register timing of the specification a bound write can land between the refusal check and the start only if its access phase falls in the setup or access phase of the `MAINT_CMD` write, which one APB master cannot do, so the fault may not be visible at the ports at all. Catching it needs a checker inside the register block or a proof. The hot-writer and miss-stream tests fail on a copy with the start way, the fence and the replay slots undone, on the min, odd and default builds, which cannot tell the three fixes apart. |
| One test of a second replay does not catch its fault | Rows U12 and U13 of `make undone-fixes` apply a patch (a deliberate test bug, in a copy) that puts an op that replays again behind every waiting op of the replay queue. `top_hazards.fifth_read_replayed_twice_keeps_its_place` catches it on the min, odd and default builds (missing replay). `top_hazards.write_replayed_twice_keeps_its_place` passes on all three, because in that test the younger write also replays after each replay of the older one, so it goes behind it again and the two still commit in order. No test was found that catches the fault with a write. |
| Two mutants are waived and three are proved only at small sizes | `make mutants` runs all 71 rows. M011 left the table because its mutant did not build, and M016 and M023 because their lines were removed or replaced. M002 (the replay queue wakes an op that waits for a tag at once) and M028 (the write-back copy path sends an issued count of all ones) survive every test of their rows, including the two new tag replay tests of `top_ecc`, and after the merge they also passed `top_hazards` on the min build. They are waived with their reasons in `dv/tests/cases/mutants/waivers.txt`. Neither was proved: M002's early wake is harmless only because stage A stops while a correction is pending, and M028's count is read only for fills that never take the copy path, both facts that span modules. M034 is proved equal from reset only at the min build's engine size, and the proofs at the odd size (30 minutes) and the default size (15 minutes) did not finish, so at those sizes it rests on reasoning. M053 is proved at up to 8 ways with 2 sets, and at 16 ways with 2 sets and at 8 ways with 16 sets it was undecided after 600 seconds. The tag arrays in that proof hold only encoded words, so uncorrectable ways are not reached there; the victim choice proofs of `make formal` drive them against a stage C sort without lookup gating. M057 is proved at 1 slice, 8 ways and 16 sets only. M027 is proved at all five MSHR counts, and M062 to M065 at all four partition counts of the builds. M074 is proved at the way counts of the min, odd and mid builds, on a view that masks the fault vector as the register block does, so the proof rests on `WAY_FAULT` being the only reader of that vector. |
| The soak run is shallow | `make soak` ran seeds 1 to 4 at scale 2 of every test in its list on all five builds on the RTL of commit `ded7cbd` (264 runs, 386,986 transactions, none failed), the random stash, core cost and way power tests among them. Four seeds is the minimum asked for. Every test of the list now runs on every build. The tests that mid and max had never run (way power, stash, cost, core cost, maintenance, RAM error, error log, hazard, unexpected-response and burst tests, and partition tests on max) ran there on the RTL of commit `abb9be2` at seeds 1 to 4 and scale 4 only (144 runs, 301,343 transactions, none failed). The soak also leaves out RAM errors injected under traffic and reset during maintenance (test plan, section "Soak run"). |
| Reused test results rest on the commit and two tool versions | `make mutants` skips an unmutated test that passed in `make test` when the tree is the same commit without changes and the Python and Verilator versions are the same. Other packages and the C++ compiler are not compared, which holds in CI, where both targets run in one environment, but not for a record left by an older environment. |
| The job server needs GNU Make 4.4 | The test runners find make's job server through its named pipe. With an older make, or one that passes the job server as open file descriptors, they do not see it and each target runs `JOBS` jobs, so `make -j ci` can run more jobs than `-j`. A runner that is killed while it holds a slot does not give it back, so the rest of that make run has one slot less. |
| The mutant rows of the threshold controllers have long tests, and their unmutated run did not finish | Found while running rows M061 to M074 with `dv/mutants/run.py --ids ... --jobs 2` on a machine shared with other runs (load average near 50 on 8 cores). The unmutated cost command ran past the row limit of 1,800 s: the slice's stash tests took 562 s and `top_cost` on min 453 s, and `top_thresh` on odd had not finished. The unmutated power command passed in 1,291 s. The register command's unmutated run was stopped before it ended, to free its job slot, so the rows were run without the runner's unmutated check, and the tests that killed them were checked one by one instead (section "Running"). A survivor runs every test of its command, and the cost and register commands each compile the odd build as well as min, so how much the new rows add to `make ci` on 8 free cores was not measured. |
| The mode and scope parts of the threshold review fix are seen at the ports only in part | Found with `make undone-fixes` rows U42 to U48 (design review, section "Review of per-partition threshold controllers"). With the whole fix undone, `top_thresh.config_write_while_fill_waits` fails on min and odd, and without the cost unit checker it still fails there on the `HCF_LO` read, so the limits part is caught at the ports. With only the policy mode taken at the pick and the checker left out, the test fails on min through a victim but passes on odd. With only the scope taken at the pick and the checker left out, it passes on odd. Both parts are caught by `bw_cost_chk` (`a_slice_scope_readback` and `a_fill_controller`), which runs in every simulation, but `a_slice_scope_readback` compares in every cycle and also fires in a slice with no waiting fill. A port-level check of the scope part needs a test that reads the period state or `SLICE_STATUS` of both controllers after the fill. `random_traffic_over_every_partition` (row U43) passes on min and odd with the whole fix undone and the checker in place. |
| The older cost mutant row never writes `THRESH_INIT` | Found by row M069, whose `THRESH_INIT` write neither bypasses nor loads the stored threshold: it passed the slice's stash tests and all seven `top_cost` tests on min, and only `top_thresh` on odd killed it. M017, the only cost row drawn before the threshold controllers, runs only those two, and `top_cost` writes no `THRESH_INIT`, so a fault in the load path would survive its command. |
| A mutant row's time-out stops only its shell | Found by reading `dv/mutants/run.py`, not tested: a row that passes its wall-clock limit counts as a time-out, but only the shell that runs its test command is stopped, so the test run under it goes on until it ends and keeps its job slot until then. Under `make ci` the limit also counts the time that the row's extra workers and compiles wait for job slots. |
| A supply fault is reported, not handled | As the interface specification says (section "Supply faults"), a fall of power-good while a way's RAMs run, or a rise while it is off, only sets `WAY_FAULT` and `IRQ_STATUS` bit 6. The way stays in use and its RAMs are read as they are until software writes `WAY_ENABLE` without it. A change on `way_power_ack` shorter than a clock period can be missed by the synchronizer, and a fall and rise that both land between two samples are not seen at all. The controller's unit tests drive every fault case and its neighbours at exact cycles (`make test TESTS=dv/unit/way_power`), and the maintenance unit tests the register (`make test TESTS=dv/unit/maint`). |
| Supply faults are tested with RAMs that keep their contents | The testbench RAM models keep their contents when power-good falls without a shutdown, so `top_wayfault` checks the reporting of every kind of supply fault and the recovery with exact data, but not the tag and data errors that a real loss of contents would cause. Faults of several ways in one cycle, two faults of one way close together, a fault that meets a reset edge and a drain whose done is `C + 2` are not aimed at. A fault that meets a clear of its `WAY_FAULT` bit or of `IRQ_STATUS` bit 6, and a reset with a fault bit set, have no cover point, because no checker binds the register block's fault register. See the test plan, section "Supply faults". |
| A transition waits for power-good without a limit | As the interface specification says, a joining way waits for its power-good, and a leaving way for its power-good to fall, with no time limit. While it waits, `WAY_STATUS.BUSY` stays set and every `WAY_ENABLE` and `MAINT_CMD` write is refused, so a supply switch that never answers stops resizing and maintenance until reset. `WAY_STATE` and `WAY_POWER` show which way waits. |
| The mid and max builds run few top-level tests | In CI the mid build runs the basic, order, reset, review, error, partition, register, error log, unexpected-response and way power modules, and max the basic, order, reset, review, error, register and error log modules. Stash writes, maintenance, RAM errors and hazards on both builds, and way power, unexpected responses and partitions on max, are left out because, timed on their own, they cost several times what the shortened default runs save (test plan, section "Suites per build"). Each of these modules passed once at seed 1 on mid and max while it was timed (`top_ecc` on max was not run), and `make soak` runs their random tests on both builds, but their directed tests run in CI only on the other builds. |
| Performance is measured with every way on | The `top_perf` figures are taken with every way on. No figure is taken with ways powered down or during a drain, whose effect on port traffic is not measured. |
| A tag lookup of a waking way is not checked | Found by reasoning over the checkers: the RAM checkers flag a request while a way's RAMs are shut down, but they do not know `WAY_WAKE`. A request in the wake cycles after shutdown ends and before the way is on is caught when it allocates (by the victim check of the tests) or when it writes a tag or reads data, not when it is a tag read. The tag RAM request of each way is gated with its looked-up bit in the RTL, which was read, not checked. See the test plan, section "Way power-down". |
| No test catches the removal of the RAM read data clamp | Rows U34 to U37 of `make undone-fixes` apply a patch (a deliberate test bug, in a copy) that drives a shut-down RAM's held read data instead of zero. `top_waypower.shrink_and_grow_under_random_traffic`, `drop_to_one_way_and_back`, `late_power_good_and_wake_times` and `reset_in_mid_transition` all pass on min and odd. Stage C masks the tag results of a way that is not looked up, and the data RAMs are read through a one-hot way select, so the clamp only matters for a macro whose outputs float while its supply is off, which no simulation here models. The other faults of the way power review are caught on both builds (test plan, section "Way power-down"), but `partition_keeps_its_only_stable_way` and `transition_and_maintenance_in_turn` pass with both refusal faults, and the lookup faults are caught first by `bw_way_power_chk`, which states the lookup rule itself. |
| The undone-fix script counts any failed test as a catch | Found while running row U38: a run that stopped on a testbench error (a relative build folder, which the runner refuses) was reported as caught. Rows now give testbench paths relative to their copy, which the script resolves, and every catch recorded in the test plan for rows U14 to U41 was read from its failure line. A testbench error of any other kind still counts as a catch. |
| The layout switches no supply | The ASAP7 platform has no supply switch cell, so the layout has one supply, and a way that is shut down differs only in its logic, with its macros still powered. The switches, their control and the power intent belong to the integration. The power saved by powering ways down is not measured, and the macro models keep their contents while shut down, so the loss of contents is modelled only by the behavioural RAMs of the tests. |
| Only the 256 KiB slice is laid out | The flat top is timed in synthesis only, without wires and without hold. Synthesis estimates +321 ps with wires on the RTL of commit `ded7cbd` and +323 ps on commit `880e1b8`, but the same estimate missed by 172.1 ps on the RTL of commit `1682875` while the slice layout met setup, so it does not predict a layout. The default slice (2,048 sets) is not laid out. No DRC or LVS ran outside the router, timing has no on-chip variation, crosstalk or IR drop, and the routed netlist is not simulated. See the layout guide, section "Not run", and the timing guide, section "Not run". |
| No fill was seen to wait between stages A and D | Found while testing the threshold controllers: with the slave R channel of its port held low and 48 reads queued behind it, a fill still committed in the cycle predicted for an idle slice. `top_thresh.config_write_while_fill_waits` therefore reaches the review case of a limits, mode or scope write that takes effect after the fill was picked at stage A only by aiming the write three, two and one cycles before the commit, and a fill that waits longer is not tested. See the test plan, section "Threshold controllers". |
| The testbench's threshold cover points rest on the reference model | The points `c_tb_thresh_*` are set by `top_thresh` from the model's trace of fills and restarts, which the scoreboard holds to the commit records in the same run, so a case that the model and the design get wrong alike would still count as reached. The cost unit's own points `c_thresh_*` are bound into the design. |
| Two-partition threshold cases are not run on the min build | With one partition every requester uses controller 0, so the tests of diverging partitions, adjacent period ends, a moved requester and forced modes check only controller 0 there, and the refusal of `THRESH_SELECT` cannot occur on the default build. The adjacent-end and refusal cover points are judged only on the builds where they can occur. |
| A miss after a clean-invalidate is not tested against the write-back window | Found by review: the specification sends a miss on a line that maintenance has just written back to the line's write-back entry within the window of the write-back buffer, as for a dirty victim. The reference model applies that rule to every miss, but no test is known to aim at this case. See the design review, section "Review of maintenance and error handling". |
| The way power tests leave some transition cycles to chance | Found by review of the tests against the specification. `top_waypower_cycles` now aims misses at cycles `t + 1`, `t + 2`, `P + 1 + WAKE` and `P + 2 + WAKE`, `WAY_ENABLE` writes at `Q`, `Q + 1`, `D - 1` and `D`, compares `irq` under several `IRQ_ENABLE` values in transitions and maintenance, and works the drain's done cycle out from the ports. No test yet writes `WAY_WAKE` so that the register holds its new value first in cycle `P`. The drain's last op is read from the commit record and the specification gives no drain rate, so a slow but correct drain passes. The other modules still compare `irq` only while `IRQ_ENABLE` holds bit 5 alone and follow the PSLVERR seen for a `WAY_ENABLE` write in the cycle of a maintenance done, and no pinned cycle is tested under traffic. See the test plan, section "Way power-down". |
| The mutant runner can stall a row under a small `-j` | Found while running rows with `make -j2`: when `dv/mutants/run.py` holds every job slot, a row whose tests run on four pytest workers waits for slots that only it could free, and one row stalled for 25 minutes until it was stopped. `make ci` with `-j` of 8 finished every row in the CI runs. The runner does not size a row's workers to the slots it can get. |
| The undone-fix rows on old RTL now fail on the commit record width | Found while running row U7 alone (`make undone-fixes UNDONE_IDS=U7`): the copy takes the RTL and testbench top of commit `a6bb03f`, but the tests and the reference model of today, which expect the `stash` field that came with stash writes. `top_ecc.random_traffic_with_ram_errors` on odd then stops at its start with "tb_commit is 249 bits wide, expected 3 records of 84 bits", and the script counts that as a catch. The other rows that take older RTL (U3 to U6, U10 and U11, at commit `5b70a2a`, also before stash writes) were not run and can be expected to stop the same way. Their catches recorded in the test plan were made before stash writes were added. A catch now needs the fault rebuilt on today's RTL as a patch, or a testbench failure counted as no catch. |
| The window bound path of the threshold controllers has little margin in synthesis | `make synth` on commit `880e1b8` built every unit with the per-partition threshold controllers, and each meets 450 MHz. The path from stage D's fill op or the threshold scope bit through the choice of the fill's controller into the average window bounds is the worst path of the flat top (+16.4 ps, slice 4) and of the 256 KiB slice (+23.9 ps). The same path ranges from +16.4 to +406.2 ps over the eight slices of the flat top, and has +326.2 ps in the default slice built alone, so its margin in another synthesis run is not known. Where it comes close to the clock, nets of fan-out 28 to 32 on it are driven by `INVx1` cells. In the layout of the 256 KiB slice (`make pnr`, commit `880e1b8`) the worst setup path lies elsewhere, with +57.8 ps at the slow corner, but the flat top has not been laid out. See the timing guide, section "Threshold controllers". |
| The CI run exceeds its half-hour aim | `.ci/run` on commit `f438d88` took 47.1 minutes on 8 cores with nothing else running: the tests 27.3 minutes, then the mutant table 19.4 minutes. The threshold controller tests on four builds (about 22 minutes of worker time), the partition-scope performance tests, the supply fault and transition cycle tests and 14 new mutant rows added to the run, and halving eight random runs of the default build did not pay for them. No directed test was dropped. Shortening more random runs, and the longest threshold and mutant row tests, is left open. The run stays within the 120-minute limit of CI. |
