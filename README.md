# Balcony-SLC

Balcony-SLC is a 4 MiB memory-side system-level cache for a multi-tenant
server chip. Four 1 MiB slices sit behind four 256-bit AXI4 slave ports. Every
slice looks its lines up under a keyed, skewed index, so that one tenant cannot
build eviction sets against another, and every slice owns one AXI4 master port
to the memory controller. An APB4 port holds configuration, counters and the
error log, a 128-bit key port takes keys from the chip's entropy source, and
one interrupt reports errors.

```
  AXI4 slave 0..3                                         AXI4 master 0..3
        |                                                       ^
        v                                                       |
  +-----------+  line requests   +----------+   +---------+   +--------+
  | port 0..3 |----------------->| crossbar |-->| slice   |-->| dnmux  |
  | split,    |<-----------------| 4 x 4    |<--| 0..3    |<--| 0..3   |
  | ROB, WB,  |  lines, acks     +----------+   | IDF,    |   +--------+
  | B order   |--------------- pass-through --->| tags,   |       ^
  +-----------+                                 | MSHRs,  |       |
                                                | data    |  port p -> master p
  APB4 --> [registers, counters, ECC log] --> irq    +---------+
  key  --> [key control] --> key slots of every slice
```

## Features

- Four AXI4 slave ports (256-bit data, 40-bit address, 8-bit IDs, partition
  ID on AxUSER), each with up to 32 reads and 16 writes outstanding, every
  burst type, narrow and unaligned transfers, and same-ID order kept across
  slices by a 128-line reorder buffer.
- Device and Normal non-cacheable traffic passes through in order on the
  port's own downstream master, with writes stored and forwarded.
- Skewed build: 16 one-way tag banks of 1,024 rows per slice, indexed by a
  keyed 64-bit Feistel permutation in three pipeline stages. Each slice has
  two key slots, and this build indexes with the first key only, because
  rekeying is not built yet.
- A nine-stage tag pipeline with SECDED-protected tags, per-bank RAW checks,
  line and location locks held by 64 MSHRs and 64 writeback trackers, and a
  32-entry retry structure that replays only conflicting requests.
- (72,64) SECDED on the data array, refetch of clean lines with uncorrectable
  errors, SLVERR and a poisoned-line table for dirty ones.
- Random victim selection from a keyed generator, preferring invalid ways,
  with per-partition caps.
- Per-partition weighted arbitration in the crossbar, per-partition hit, miss
  and occupancy counters, an ECC log and a maskable interrupt.

## Build and test

The test command, which CI runs on a clean clone, is

```
make lint test elab
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build, with the waivers in `rtl/lint/` |
| `make test` | every test in `dv/tests.list` in the simulator, and a check that the committed IDF vectors match their generator |
| `make elab` | a whole-design read by synthesis that refuses latches, combinational loops, and undriven or multiply driven nets |
| `make perf` | the performance measurements in `dv/perf.list` |
| `make model` | the Murphi protocol models in `model/` (needs the `rumur` package, outside CI) |

The tools behind these targets, their versions, and which tool runs each step
are listed in `tools/README.rst`.

## Documents

- `doc/interface.rst` is the specification of what is seen at the ports and
  registers.
- `doc/architecture.rst` describes the microarchitecture.
- `doc/design_review.rst` keeps the design review table.
- `dv/tests/README.rst` describes the testbench, the reference model and the
  tests.

## Measured results

The simulator figures come from the testbench against its memory model with a
100-cycle read latency. Every test in `make test` passes (79 tests), and the
performance tests there fail when a target is missed.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded read hit, AR handshake to first R beat | at most 24 cycles | 23 cycles | `make perf` (`lat_rd_hit`) |
| Read-hit bandwidth, four ports with 16 single-line reads outstanding, half-cache working set | at least 115.2 bytes/cycle (90% of 128) | 127.7 bytes/cycle | `make perf` (`perf_rd_hit`) |
| Streaming misses with dirty writebacks, least busy downstream R channel | at least 85% | 97.2% | `make perf` (`perf_stream`) |
| The same with a 140-cycle write latency (reported only) | none | 89.1% | `make perf` (`perf_stream_wlat140`) |
| Relocation cost against rekeying off | at most 3 points | not measured, relocation is not built | none |
| Tag pipeline, slice-control read hits | one op per cycle | 0.899 ops/cycle, every lost cycle a RAW wait (461 of 4,447) | `make test` (`sctl_perf`) |
| Data pipeline, read hits | one op per cycle | 0.998 ops/cycle | `make test` (`sdat_perf_s1`) |
| Synthesis of the whole design, slow corner, 3.125 ns | met | 1,048,734 cells (230,217 registers), 2.06 mm2; met by 97 ps under the layout estimate, -192 ps by ideal-clock path reports | `make synth` |
| Layout of one slice at 128 KiB with the ASAP7 macros | every net routed, no DRC violation, no negative slack | 237,402 cells and 76 macros on 0.207 mm2, 0 violations; slow corner setup +403.8 ps and hold +38.9 ps, fast corner setup +1,320.8 ps and hold +13.2 ps | `make pnr` |
| Protocol models | no error, no deadlock | no error; 1,846,478 and 267,884 states | `make model` |

No equivalence check, gate-level simulation, coverage measurement or formal
proof has been run yet.

## Known issues

Every known issue, missed target and feature not yet built is listed, a line
and a reason each, in `dv/known_issues.list`. The main ones are that the
relocation engine, the decoupled build and the maintenance engine are not
built yet, so after the first key the key port refuses further keys and every
maintenance start is refused.
