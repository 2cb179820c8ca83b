# Basswood-LLC

Basswood-LLC is a shared, memory-side last-level cache in SystemVerilog. It
holds 16 MiB in 8 slices of 16 ways with 64-byte lines and keeps up to 384
misses in flight. Four AXI4 slave ports face the interconnect, and each slice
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
```

## Features

- Four AXI4 slave ports (48-bit address, 256-bit data, 8-bit ID, 6-bit
  AxUSER) with INCR, WRAP and one-beat FIXED bursts inside a line, per-ID
  response order across slices and SLVERR for unsupported bursts.
- One AXI4 memory master per slice, two 32-byte beats per line.
- Per-slice tag pipeline with one lookup per cycle, 48 MSHRs with up to four
  read targets and byte-mask write merging, full-line writes without a fetch,
  and a 16-entry write-back buffer that serves reads of lines still in it.
- Cost-sensitive replacement with a per-slice history table, adaptive
  threshold and automatic on/off switch, and 16 partitions with way masks.
- SECDED on tags and on every 64-bit data word, with poison that is never
  re-encoded as good data, and separate tag and data error logs.
- Maintenance engine: clean, invalidate and clean-invalidate by address
  range, by partition or for the whole cache while the ports keep running,
  with a done status and interrupt.
- APB4 register block with a C header (`sw/bw_llc_regs.h`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL and the file list `rtl/bw_llc.f` |
| `dv/` | testbench, reference model, checkers, unit tests, protocol models |
| `doc/` | specification (`doc/interface.rst`) and design documents |
| `syn/` | timing constraints and layout settings |
| `sw/` | register header |
| `tools/` | everything that names the project's EDA tools, see `tools/README.rst` |

## Running

The CI entry point is `.ci/run`, which installs what it needs and then runs
the test command:

```
make lint test elab formal mutants-ci
```

`make test` builds every simulation model with coverage counters, so that
`make coverage` only adds the report of the same run (`build/coverage/report.txt`,
with annotated sources in `build/coverage/annotated/`). The report fails when
line or branch coverage of `rtl/` is below 90%, when a cover point of
`dv/coverage/cover_points.txt` is missed, or when data is missing. Exclusions
and their reasons are listed in `dv/coverage/exclusions.txt`, which is empty.
Compiles go through ccache when it is installed, with the cache in
`build/ccache`.

`make mutants` applies every row of `dv/mutants/mutants.tsv` to a copy of the
tree and runs the row's test, and `make mutants-ci` runs the rows of the units
in `dv/mutants/joined.txt`. Survivors that were proved equal to the design are
listed in `dv/mutants/equivalent.txt`, and their proofs are rerun in place of
their tests. Survivors that no tool could decide are waived in
`dv/mutants/waivers.txt`.

`make formal` runs the SymbiYosys proofs described in the formal proof guide, and
`make model` runs the protocol models of the slice. Synthesis and layout
targets are described in `tools/README.rst`.

## Measured results

The figures below come from `make test`, whose `top_perf` tests run on the
default build (8 slices, 16 ways, 2,048 sets, 48 MSHRs) against a memory model
with a fixed 100-cycle read latency. Timing figures come from `make synth` and
are explained in `doc/timing.rst`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Idle read-hit latency, AR handshake to first R beat, every port and slice | at most 12 cycles | 10 cycles | `make test` |
| Read-hit throughput, uniform addresses, 64-byte reads | 90% of 4 x 256 bits per cycle | 100.0% | `make test` |
| Read-hit throughput, uniform addresses, single-beat reads | 90% | 99.7% | `make test` |
| Streaming misses, every slice | 85% of the memory R peak | 87.0% | `make test` |
| Clock, ASAP7 slow corner, synthesized netlist | 450 MHz (2,222 ps) | not met in the flat top, worst slack -17 ps. Every unit alone meets it, the slice by 298 ps (325 ps at 256 KiB). | `make synth` |

`make pnr` is not written yet. When it is, it runs one slice reduced to
256 KiB (256 sets).

## Known issues

Failing tests are listed in `dv/known_issues.txt`, which the test target
reads. The list below also holds missed targets, features not built yet and
weaknesses found by reasoning.

| Issue | Reason |
|---|---|
| The maintenance engine's `ready` path is timed only alone | `make synth` meets the clock in the engine unit by 353.6 ps with each slice's `ready` arriving at the input delay of the constraints. In the chip that input comes from the stage A arbitration of a slice, and the flat top has not been synthesized again since the engine was connected. |
| 450 MHz is not met in the flat top | After two attempts in the RTL the flat default build misses by 17 ps at three endpoints of slice 4, on the route from an output queue through the pipeline hold and the fill commit of stage D into the cost unit's lookup queue. That route was not changed here and has 398 ps to spare in the slice built alone. Units built alone meet the clock. The flat top has not been built with the maintenance engine, and several units have not been run again since it was merged, see the timing guide. |
| No layout, equivalence check or netlist simulation | `make pnr`, the equivalence run and the netlist test from unknown state are not written. |
| Coverage has not been measured over the whole suite | `make coverage` is written, but its one run over the whole suite (three jobs on a shared machine) did not finish in time, so no line or branch figure is known and the target is not in CI. On the 16 slice testbench runs of `test_small` alone the report gave 94.0% of line points and 93.3% of branch points, with four of the six cover points missed. The cut-off run of the whole suite finished 14 top-level simulations, which gave 91.4% of line points and 93.5% of branch points with four cover points missed. Neither is a figure of the whole suite. In that partial run `top_review.all_ways_at_cost_three_while_hit_raises_one` on the min build did not reach the cover point of its own case (a hit one stage ahead of the miss on the same set), which the slice testbench's `cost_saturated` reaches 42 times. |
| MSHR uniqueness is proved only to a depth | `make formal` checks one live MSHR per line on the tag pipeline for 20 cycles from reset at 2 sets, 2 ways and 2 MSHRs. An unbounded run did not finish in ten minutes. The reorder entry proof covers `bw_rob_order` at 4 entries, not the R register stage of the response unit. See the formal proof guide. |
| A reorder answer in the cycle after allocation would be lost | Linking writes an entry's done flag in the cycle after allocation, so an answer arriving in that cycle is overwritten and the entry never leaves. No slice answers that fast, and the proof assumes answers two or more cycles after allocation. |
| Reads past the end of arrays whose size is not a power of two | `make elab` reported 16 such reads in the default build and 21 in `mid` before the maintenance engine was merged (MSHR file read ports, fill buffer reads, FIFO outputs, the write-back requester table and the tag pipeline's way selects). None is guarded yet, so what such a read returns still depends on the tool. |
| The state row has no check bits | A changed state bit (valid, dirty, pending, cost or partition) is used as it is and never counted or logged. The outcomes are listed in the specification, section "Memory errors and ECC". |
| An op can replay twice for one corrected tag | In `top_ecc.random_traffic_with_ram_errors` on the odd build, the read that handles a correctable tag error replays again at its next decision, so it was woken before the corrected tag was written. Counts, captures and data are right. The test is listed in `dv/known_issues.txt`. |
| Corrected data words are not scrubbed | A word with a corrected error keeps it in the array, so it is counted on every read and a second upset in the same word makes it uncorrectable. Fill buffers and write-back entries carry no check bits. |
| A stuck tag bit stalls its set | A tag bit stuck at a wrong value gives a correctable error on every read of its set, so every op of that set replays for the tag correction forever. The design has no fix yet and no test drives the case. |
| Reads after a clean-invalidate of a poisoned word are not tested | The interface specification allows SLVERR from the write-back entry or memory's own word, depending on where the miss takes the line. No test drives either outcome. |
| A second replay of one op is covered by reasoning only | The protocol models cannot reach it with two lines, and no directed test makes an op replay twice behind a younger op of its line. The directed test of that case and the test of drained write-back entries held out of the free count while the pipeline is idle are not written. |
| Mutants of the slice survive | M002, M013 and M028 in the slice survive the slice testbench. The slice rows now also run `top_basic`, `top_review` and `top_errors` on the min build, and whether the three survive those was not run. M027 widens an index that the assignment cuts back to its width, so it is waived as equivalent by reasoning: `tools/mutant_equiv.py` proved it equal at 16 and 32 MSHRs, but a run of 900 s at 24 MSHRs and runs of 300 s at 48 and 64 ended undecided. M021, which makes each port offer one read entry at a time, is killed by `top_order.reads_on_one_port_accepted_back_to_back` on the min build that its row names: the 16 reads took 166 cycles to be accepted instead of 16. M017 and M030 are proved equal (M030 at four parameter sets). M011 was waived as equivalent, which was wrong: its condition holds for every legal build, because != binds looser than >, and the testbenches built it only because -Wno-fatal turned the elaboration error into a warning. Simulation builds now stop on that error, so M011 no longer builds and has left the table. `make mutants` is not in CI until every row is killed, proved or waived. |
| A mutant of the maintenance engine is waived | Of the twelve mutants drawn from `rtl/maint/bw_maint.sv` (M031 to M042), M034 and M039 survive the engine's unit test. M039 adds an unused element to the output slots and is proved equal to the design at the default parameters, and the mutant run repeats that proof. M034 resets `walk_done_q` to 1, which the setup cycle overwrites before any use, but two proof runs of 900 s ended undecided, so it is waived as equivalent by reasoning. The engine's share stays out of CI until a mutant run of its rows passes. |
| CI time is not measured after the changes | A trial run of `.ci/run` on 8 cores took 17 minutes, 8 of them in `make test`. Compiling the simulation models was the largest waste: the default build took 790 s of CPU time at -O2, and 330 s now that the model is compiled at -O1 with its start-up code unoptimized and the Verilator runtime shared through ccache (odd: 314 s before, 193 s after). The models run no slower, because cocotb's Python side sets the pace. Coverage counters add about 15% to a compile and nothing measurable to a run, so `make test` collects coverage and `make coverage` runs nothing twice. The 45 tests of the default build each spend about 2,070 cycles in the reset walk of 2,048 sets, and `top_bursts.every_offset_of_every_shape` is the longest test. `.ci/run` was not run, and the machine was shared by eight jobs during every measurement, so no CI time is stated. |
| State RAM errors are not injected | The state row has no check bits, and no test changes it, so the outcomes that the specification lists for a changed state bit are not checked. |
| The reference model leaves out some error outcomes | The model does not know which ops read a set's tags before a tag fix took effect, so it lets any other op of that set replay for sixteen cycles after the fix (the specification gives no bound). It does not predict the write-back error log, IRQ bit 0 or a changed state bit, and it predicts the tag and data error log only for reads made while the slices are idle. Tag errors met by maintenance ops, and data errors in lines that maintenance writes back, are not modelled, so no test injects RAM errors during maintenance. |
