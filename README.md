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

Results are filled in from the test target that measured them.

## Known issues

The list is kept in `dv/known_issues.txt` and summarized here.
