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
 +-----------+                     ^ configuration, events
                            +--------------+
           APB4  ---------->| register blk |----> irq
                            +--------------+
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
  re-encoded as good data.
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
make lint test elab mutants-ci
```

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
| Clock, ASAP7 slow corner, synthesized netlist | 450 MHz (2,222 ps) | not met: worst slack -342 ps flat, -133 ps slice | `make synth` |

`make pnr` is not written yet. When it is, it runs one slice reduced to
256 KiB (256 sets).

## Known issues

Failing tests are listed in `dv/known_issues.txt`, which the test target
reads. The list below also holds missed targets, features not built yet and
weaknesses found by reasoning.

| Issue | Reason |
|---|---|
| The maintenance engine's `ready` path is timed only alone | `make synth` meets the clock in the engine unit by 353.6 ps with each slice's `ready` arriving at the input delay of the constraints. In the chip that input comes from the stage A arbitration of a slice, and the flat top has not been synthesized again since the engine was connected. |
| 450 MHz is not met in synthesis | After two attempts the slice built alone misses by 133 ps (121 ps at 256 KiB) on the path from the way-mask input through victim choice in stage D, and the flat top misses by 342 ps in the response units' order logic, where wire loads are estimated over the whole die. Units built alone meet the clock apart from the slice. |
| No layout, equivalence check or netlist simulation | `make pnr`, the equivalence run and the netlist test from unknown state are not written. |
| No coverage or formal targets | Line and branch coverage and the SymbiYosys proofs of MSHR uniqueness and victim legality are not written yet. They join CI once every unit, the maintenance engine included, runs at the top level. |
| The state row has no check bits | A changed state bit (valid, dirty, pending, cost or partition) is used as it is and never counted or logged. The outcomes are listed in the specification, section "Memory errors and ECC". |
| An op can replay twice for one corrected tag | In `top_ecc.random_traffic_with_ram_errors` on the odd build, the read that handles a correctable tag error replays again at its next decision, so it was woken before the corrected tag was written. Counts, captures and data are right. The test is listed in `dv/known_issues.txt`. |
| Corrected data words are not scrubbed | A word with a corrected error keeps it in the array, so it is counted on every read and a second upset in the same word makes it uncorrectable. Fill buffers and write-back entries carry no check bits. |
| State RAM errors are not injected | The state row has no check bits, and no test changes it, so the outcomes that the specification lists for a changed state bit are not checked. |
| A second replay of one op is covered by reasoning only | The protocol models cannot reach it with two lines, and no directed test makes an op replay twice behind a younger op of its line. |
| The reference model leaves out some error outcomes | The model does not know which ops read a set's tags before a tag fix took effect, so it lets any other op of that set replay for sixteen cycles after the fix (the specification gives no bound). It does not predict the write-back error log, IRQ bit 0 or a changed state bit, and it predicts the tag and data error log only for reads made while the slices are idle. Tag errors met by maintenance ops, and data errors in lines that maintenance writes back, are not modelled, so no test injects RAM errors during maintenance. |
| Mutants of four units survive their tests | Of the thirty drawn mutants (`dv/mutants/mutants.tsv`), these survive: M002, M027 and M028 in the slice, M021 in the response unit, M030 in the register block. M013 (`data_err <= '0` made `'1`) is killed by `top_ecc.overflow_is_exact` on the min build, now its test in the table. M021 makes each port offer one read entry at a time, which only the throughput test would notice. M028 and M030 look equivalent but are not proved so. Their units' shares stay out of CI until each survivor has a test that kills it or a proof. The cost unit's two survivors are equivalent and waived with their reasons in `dv/mutants/waivers.txt`. |
| Two mutants of the maintenance engine survive | Of the twelve mutants drawn from `rtl/maint/bw_maint.sv` (M031 to M042), M034 and M039 survive the engine's unit test. M039 adds an unused element to the output slots and is proved equal to the design at the default parameters by `tools/mutant_equiv.py`. M034 resets `walk_done_q` to 1, which the setup cycle overwrites before any use, but two proof runs of 900 s ended undecided, so it is equivalent by reasoning only. The engine's share therefore stays out of CI. |
| CI takes longer than its ten-minute aim | A trial run of `.ci/run` from a clean clone with an empty HOME took 17 minutes on 8 cores: 8 minutes in `make test` (356 tests), the rest in lint, elaboration and the mutants of the two units that have joined CI. |
