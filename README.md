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

The RTL is in `rtl/` (file list `rtl/bw_llc.f`), the testbench and reference
model in `dv/`, the interface specification and the design guides in `doc/`,
the constraints and layout settings in `syn/` and the register header in
`sw/bw_llc_regs.h`. Everything that names the synthesis, layout, simulation
and equivalence tools is in `tools/`, and `tools/README.rst` gives their
versions and the tool that runs each step.

## Features

- Four AXI4 slave ports (48-bit address, 256-bit data, 8-bit ID, 6-bit
  ARUSER, 9-bit AWUSER) with INCR, WRAP and one-beat FIXED bursts inside a
  line, per-ID response order across slices and SLVERR for unsupported bursts.
- One AXI4 memory master per slice, two 32-byte beats per line.
- Per-slice tag pipeline with one lookup per cycle, 48 MSHRs with up to four
  read targets and byte-mask write merging, full-line writes without a fetch,
  and a 16-entry write-back buffer that serves reads of lines still in it.
- Cost-sensitive replacement with a per-slice history table, adaptive
  threshold and automatic on/off switch, and 16 partitions with way masks.
- Per-partition threshold controllers. In partition scope (`THRESH_SCOPE`)
  each fill is classified and costed by the controller of its partition, and
  slice scope, the reset value, uses controller 0 for every fill.
- Cost weighted by downstream queue depth. Each slice counts the reads and
  writes in flight at its memory port and records the count when a miss is
  sent. A core read miss is classified on its issued-count delta less
  `QDEPTH_WEIGHT` per request that was in flight, and `SLICE_STATUS` shows
  the count. The reset weight of 0 gives the unweighted policy.
- I/O stash writes that allocate their line at the cost given in AWUSER,
  with an enable and per-partition stash counters.
- SECDED on tags and on every 64-bit data word, with poison that is never
  re-encoded as good data, and separate tag and data error logs.
- Memory responses that no request waits for are dropped, counted and logged.
- Maintenance engine: clean, invalidate and clean-invalidate by address
  range, by partition or for the whole cache while the ports keep running.
- Way power-down with live resizing. A write to `WAY_ENABLE` drains each
  leaving way with a clean-invalidate walk before its RAMs are shut down, and
  each way has a `way_power_req` output and a `way_power_ack` input for the
  integration's supply switch. A change of power-good that the handshake does
  not expect is reported in `WAY_FAULT`.
- APB4 register block with a C header.
- Reset registered at the block's edge and sent to every unit as registered
  copies, so reset paths are timed like data.
- Slices, ways, sets, MSHRs, partitions and history entries are parameters.
  One default build ships, and the tests also run the corner builds min, odd,
  mid and max (`rtl/builds.mk`).

## Release

This is release 1.3, tagged `v1.3` on commit `f438d88`. It adds per-partition
threshold controllers and the reporting of supply faults to release 1.2
(`v1.2`, commit `7f80297`). Every unit that the requirements name is built and
tested at the top level, and no data corruption or hang is known while the
ports, the memory and the power-good inputs are used as the interface
specification says.

The RTL, constraints and flow settings of `f438d88` are byte for byte those
of commit `880e1b8`, on which synthesis, layout, equivalence and the netlist
checks ran. Later commits change no RTL except one removed comment.

No release check fails. `.ci/run` passed on `f438d88`, but in 47.1 minutes
against the half-hour aim, which is listed as a missed target. `make soak`
has not been run on the release RTL (its last run is on commit `ded7cbd`),
and the flat top is timed in synthesis only. The features of the
requirements that are not built yet are listed among the known issues.

## Make targets

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build, the macro-mapped build, the testbench and the register header |
| `make elab` | reads every build in synthesis and fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit, model and top-level tests on every build, with coverage counters and every known issue expected to fail |
| `make coverage-report` | judges the line, branch and cover-point coverage of the last `make test` |
| `make coverage` | `make test`, then `make coverage-report` |
| `make formal` | the SymbiYosys proofs of the formal proof guide |
| `make four-state` | top-level tests on the four-state simulator from unknown register and RAM contents |
| `make mutants` | every row of the mutant table against its tests, and the proofs of the rows proved equal |
| `make ci` | `lint`, `test`, `coverage-report`, `elab`, `formal`, `four-state` and `mutants` in one parallel make, with a summary of times and results (`.ci/run` calls it) |
| `make undone-fixes` | undoes fixes of the design review in copies of the tree and runs the tests that must catch them |
| `make soak` | the random top-level tests over many seeds and at full length on every build, outside CI |
| `make model` | the protocol models of the slice, outside CI |
| `make synth` | synthesis of every unit and the flat top at 450 MHz, outside CI |
| `make pnr` | synthesis and layout of one slice reduced to 256 KiB, then `make pnr-report` |
| `make equiv` | proves the synthesized and routed 256 KiB slice equal to its RTL |
| `make netlist` | synthesizes the min build and runs the reset and top-level checks on its netlist |

The test plan describes the checks and their options, the timing and layout
guides the synthesis and layout runs, and `tools/README.rst` the targets that
call the synthesis, layout, simulation and equivalence tools. `make pnr` lays out one slice reduced to 256 KiB (256 sets, 16 ways,
48 MSHRs), because the block has far more than the 40,000 cells up to which
the requirements ask for a whole-block layout. The full-size design is
synthesized and timed by `make synth`.

## Measured results

The performance tests run on the default build with every way on, against a
memory model with a fixed 100-cycle read latency. The partition-scope rows
spread the 64 `AxUSER` values over the 16 partitions and write `THRESH_SCOPE`
1. The timing guide (Synthesis and timing) and the layout guide (Layout and
netlist checks) explain the synthesis and layout figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Idle read-hit latency, AR handshake to first R beat, every port and slice | at most 12 cycles | 10 cycles (commit `f438d88`) | `make test` |
| Read-hit throughput, uniform addresses, 64-byte reads | 90% of 4 x 256 bits per cycle | 100.0% (commit `f438d88`) | `make test` |
| Read-hit throughput, uniform addresses, single-beat reads | 90% | 99.7% (commit `f438d88`) | `make test` |
| Streaming misses, every slice | 85% of the memory R peak | 87.0% (commit `f438d88`) | `make test` |
| Idle read-hit latency in partition scope | at most 12 cycles | 10 cycles (commit `f438d88`) | `make test` |
| Read-hit throughput in partition scope, 64-byte reads | 90% | 100.0% (commit `f438d88`) | `make test` |
| Streaming misses in partition scope, every slice | 85% of the memory R peak | 87.0% (commit `f438d88`) | `make test` |
| CI run on 8 cores, clean clone, empty HOME | at most 30 minutes | 47.1 minutes, passed (commit `f438d88`) | `.ci/run` |
| Lint of every build | no warning without a waiver and its reason | passed in 4.3 minutes (commit `f438d88`) | `make lint` |
| Elaboration of every build | no latch, loop, undriven or multiply driven net | passed in 0.2 minutes (commit `f438d88`) | `make elab` |
| Unit, model and top-level tests | every test passes | 1,048 passed, 5 skipped, in 27.3 minutes (commit `f438d88`) | `make test` |
| Line coverage of `rtl/`, whole suite | at least 90% | 97.2% (596 of 613 points, commit `f438d88`) | `make test coverage-report` |
| Branch coverage of `rtl/`, whole suite | at least 90% | 96.1% (763 of 794 points, commit `f438d88`) | `make test coverage-report` |
| Cover points of the test plan | every one hit, also in its own test on every build it runs on | 60 of 60 (commit `f438d88`) | `make test coverage-report` |
| Formal proofs | every proof passes | 16 passed in 4.5 minutes (commit `f438d88`) | `make formal` |
| Four-state runs | every run as expected | 155 of 155 in 12.3 minutes (commit `f438d88`) | `make four-state` |
| Mutants | every row killed or proved equal, at most two waived | 71 rows: 56 killed, 13 proved equal, 2 waived, in 19.4 minutes (commit `f438d88`) | `make mutants` |
| Soak, random top-level tests, seeds 1 to 4 at scale 2 on every build | no failure | 264 runs, 386,986 transactions, none failed, 33.6 minutes (RTL of commit `ded7cbd`) | `make soak JOBS=3 SOAK_SEEDS=1-4 SOAK_SCALE=2 SOAK_BUILDS=min,odd,mid,max,default SOAK_TIMEOUT=2400` |
| Clock, slow corner, synthesized flat default build | 450 MHz (2,222 ps) | met, worst slack +16.4 ps (commit `880e1b8`) | `make synth-llc` (within `make synth SYNTH_THREADS=4`) |
| Clock, slow corner, synthesized 256 KiB slice | 450 MHz (2,222 ps) | met, worst slack +23.9 ps (commit `880e1b8`) | `make synth-slice_256k` (within `make synth SYNTH_THREADS=4` and `make pnr`) |
| Clock, slow corner, every synthesized unit | 450 MHz (2,222 ps) | met, from +23.9 ps (256 KiB slice) to +518.2 ps (response crossbar), the top without slices +134.1 ps (commit `880e1b8`) | `make synth SYNTH_THREADS=4` |
| Setup, 256 KiB slice layout, extracted wires | 450 MHz at both corners | met, +57.8 ps slow and +446.3 ps fast (commit `880e1b8`) | `make pnr SYNTH_OUT=build/synth_pnr SYNTH_THREADS=4 PNR_THREADS=4` |
| Hold, 256 KiB slice layout, extracted wires | no negative slack at either corner | met, +8.2 ps slow and +2.9 ps fast (commit `880e1b8`) | `make pnr SYNTH_OUT=build/synth_pnr SYNTH_THREADS=4 PNR_THREADS=4` |
| Routed 256 KiB slice | every net routed, no DRC violation | met, 487,302 nets routed, 0 router violations and 0 in the filled layout (commit `880e1b8`) | `make pnr SYNTH_OUT=build/synth_pnr SYNTH_THREADS=4 PNR_THREADS=4` |
| Synthesized 256 KiB slice equal to the RTL | proved | proved unit by unit, 35 unit jobs and the flat netlist against the units (commit `880e1b8`) | `make equiv SYNTH_OUT=build/synth_pnr EQUIV_JOBS=2` |
| Routed netlist equal to the RTL | proved | proved against the flat netlist register by register, 37 jobs in all (commit `880e1b8`) | `make equiv SYNTH_OUT=build/synth_pnr EQUIV_JOBS=2` |
| Control outputs known after reset from x, min build netlist | every cycle | passed, 400 cycles, `way_power_req` included (commit `880e1b8`) | `make netlist-reset` (within `make netlist SYNTH_THREADS=2`) |
| `top_basic.smoke_every_port_and_slice` on the min build netlist | passes | passed in 177 s (commit `880e1b8`) | `make netlist-top` (within `make netlist SYNTH_THREADS=2`) |

The five skipped tests are reset values of the register header that depend
on the build or on the power-good pins (test plan, section "Register
header").

## Known issues

The known issues are listed in `dv/known_issues.txt`, one a line with its
reason and the section of a guide or the test plan that explains it. The list
holds the missed targets, the features not built, the checks that are
skipped, waived, bounded or not run, the weaknesses found by a probe, by review
or by reasoning, and any failing test. `make test` expects every listed test
to fail and fails when one passes, and `make four-state` does the same for its
`four-state::` entries. A line of unknown kind fails both.
