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

The last release is 1.4, tagged `v1.4` on commit `6699ca5`, which adds cost
weighted by downstream queue depth to release 1.3 (`v1.3`, commit
`f438d88`). The current main is not a release, because background ECC
scrubbing, the last item of the requirements' later work, is not built.

On commit `8163edb`, `make synth` (every unit meets 450 MHz), `make pnr`,
`make equiv` and `make netlist` passed. `.ci/run` passed on a clean clone of
commit `10509ff`, whose RTL differs from that of `8163edb` in one comment,
with an empty HOME. Later commits change documents only.

## Make targets

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build, the macro-mapped build, the testbench and the register header |
| `make elab` | reads every build in synthesis and fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit, model and top-level tests on every build, with coverage counters and every known issue expected to fail |
| `make coverage-report` | judges the line, branch and cover-point coverage of the last `make test` |
| `make coverage` | `make test`, then `make coverage-report` |
| `make formal` | the SymbiYosys proofs of the formal proof guide |
| `make four-state` | one top-level test of every module on the four-state simulator from unknown register and RAM contents |
| `make four-state-full` | every top-level test of the min build and the basic and reset tests of the other builds on the four-state simulator, outside CI |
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
| Idle read-hit latency, AR handshake to first R beat, every port and slice | at most 12 cycles | 10 cycles (commit `f0f5b98`) | `make test` |
| Read-hit throughput, uniform addresses, 64-byte reads | 90% of 4 x 256 bits per cycle | 100.0% (commit `f0f5b98`) | `make test` |
| Read-hit throughput, uniform addresses, single-beat reads | 90% | 99.7% (commit `f0f5b98`) | `make test` |
| Read-hit throughput, uniform addresses, single-beat reads of one ID a port | 90% | 99.3% (commit `f0f5b98`) | `make test` |
| Write responses, uniform addresses, single-beat write hits of one ID a port | 90% of one B a port and cycle | 98.9%, worst port 98.8% (commit `f0f5b98`) | `make test` |
| Streaming misses, every slice | 85% of the memory R peak | 87.0% (commit `f0f5b98`) | `make test` |
| Idle read-hit latency in partition scope | at most 12 cycles | 10 cycles (commit `f0f5b98`) | `make test` |
| Read-hit throughput in partition scope, 64-byte reads | 90% | 100.0% (commit `f0f5b98`) | `make test` |
| Streaming misses in partition scope, every slice | 85% of the memory R peak | 87.0% (commit `f0f5b98`) | `make test` |
| Idle read-hit latency at `QDEPTH_WEIGHT` 16 | at most 12 cycles | 10 cycles (commit `f0f5b98`) | `make test` |
| Read-hit throughput at `QDEPTH_WEIGHT` 16, 64-byte reads | 90% | 100.0% (commit `f0f5b98`) | `make test` |
| Streaming misses at `QDEPTH_WEIGHT` 16, every slice | 85% of the memory R peak | 87.0% (commit `f0f5b98`) | `make test` |
| CI run on 8 cores, clean clone, empty HOME | at most 30 minutes | passed in 27.6 minutes, alone on the machine (commit `10509ff`) | `.ci/run` |
| Lint of every build | no warning without a waiver and its reason | passed in 3.9 minutes (commit `10509ff`) | `make lint` |
| Elaboration of every build | no latch, loop, undriven or multiply driven net | passed in 0.2 minutes (commit `10509ff`) | `make elab` |
| Unit, model and top-level tests | every test passes | 1,256 passed, 5 skipped, in 27.2 minutes (commit `10509ff`) | `make test` |
| Line coverage of `rtl/`, whole suite | at least 90% | 97.3% (606 of 623 points, commit `10509ff`) | `make test coverage-report` |
| Branch coverage of `rtl/`, whole suite | at least 90% | 96.5% (795 of 824 points, commit `10509ff`) | `make test coverage-report` |
| Cover points of the test plan | every one hit, also in its own test on every build it runs on | 86 of 86 (commit `10509ff`) | `make test coverage-report` |
| Formal proofs | every proof passes | 18 passed in 6.3 minutes (commit `10509ff`) | `make formal` |
| Four-state runs, CI subset | every run as expected | 34 of 34 in 6.7 minutes (commit `10509ff`) | `make four-state` |
| Mutants | every row killed or proved equal, at most two waived | 83 rows: 63 killed, 18 proved equal, 2 waived, in 15.6 minutes (commit `10509ff`) | `make mutants` (as `mutant-rows` and `mutant-check` in `make ci`) |
| Soak, every test of the soak list, seeds 1 to 4 at scale 2 on the min, odd, mid, max and default builds | no failure | 480 runs, 628,787 transactions, none failed, 67.7 minutes (RTL of release 1.3, commit `ebdc1bc`) | `make soak JOBS=2 SOAK_SEEDS=1-4 SOAK_SCALE=2 SOAK_BUILDS=min,odd,mid,max,default SOAK_TIMEOUT=2400` |
| Soak, `top_qdepth.random_traffic_with_weights`, `top_basic.random_mix_with_backpressure` and `top_thresh.random_traffic_over_every_partition`, seeds 1 to 4 at scale 2 on every build | no failure | 60 runs, 146,400 transactions, none failed, 11.0 minutes (commit `1275d07`, RTL of `6699ca5`) | `make soak JOBS=6 SOAK_TESTS=top_qdepth.random_traffic_with_weights,top_basic.random_mix_with_backpressure,top_thresh.random_traffic_over_every_partition SOAK_SEEDS=1-4 SOAK_SCALE=2 SOAK_BUILDS=min,odd,mid,max,default SOAK_TIMEOUT=2400` |
| Soak, `top_basic.random_mix_with_backpressure` and six other random tests (test plan, section "Soak run"), seeds 1 and 2 at scale 2 on the min, odd and default builds | no failure | 42 runs, 71,494 transactions, none failed, 13.0 minutes (commit `f0f5b98`) | `make soak JOBS=6 SOAK_TESTS=... SOAK_SEEDS=1-2 SOAK_SCALE=2 SOAK_BUILDS=min,odd,default SOAK_TIMEOUT=2400` |
| Clock, slow corner, synthesized flat default build | 450 MHz (2,222 ps) | met, worst slack +29.8 ps, between registers (commit `8163edb`) | `make synth-llc` (within `make synth SYNTH_THREADS=4`) |
| Clock, slow corner, synthesized default slice | 450 MHz (2,222 ps) | met, worst slack +128.8 ps (commit `8163edb`) | `make synth-slice` (within `make synth SYNTH_THREADS=4`) |
| Clock, slow corner, synthesized 256 KiB slice | 450 MHz (2,222 ps) | met, worst slack +14.1 ps (commit `8163edb`) | `make synth-slice_256k` (within `make synth` and `make pnr`) |
| Clock, slow corner, every other synthesized unit | 450 MHz (2,222 ps) | met, from +118.4 ps (cost unit) to +538.1 ps (response crossbar) (commit `8163edb`) | `make synth SYNTH_THREADS=4` |
| Setup, 256 KiB slice layout, extracted wires | 450 MHz at both corners | met, +58.4 ps slow and +544.2 ps fast (commit `8163edb`) | `make pnr SYNTH_OUT=build/synth_pnr SYNTH_THREADS=4 PNR_THREADS=4` |
| Hold, 256 KiB slice layout, extracted wires | no negative slack at either corner, with 5% of the clock tree as uncertainty | met, +44.7 ps slow and +7.9 ps fast, with 55 ps of uncertainty at both (commit `8163edb`) | `make pnr SYNTH_OUT=build/synth_pnr SYNTH_THREADS=4 PNR_THREADS=4` |
| Routed 256 KiB slice | every net routed, no DRC violation | met, 634,787 nets routed, 0 router violations and 0 in the filled layout, no unconstrained endpoint (commit `8163edb`) | `make pnr SYNTH_OUT=build/synth_pnr SYNTH_THREADS=4 PNR_THREADS=4` |
| Routed netlist equal to the RTL | proved | proved, 37 jobs (commit `8163edb`) | `make equiv SYNTH_OUT=build/synth_pnr EQUIV_JOBS=2` |
| Control outputs known after reset from x, min build netlist | every cycle | passed, 400 cycles (commit `8163edb`) | `make netlist-reset` (within `make netlist SYNTH_THREADS=4`) |
| `top_basic.smoke_every_port_and_slice` on the min build netlist | passes | passed in 81 s (commit `8163edb`) | `make netlist-top` (within `make netlist SYNTH_THREADS=4`) |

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
