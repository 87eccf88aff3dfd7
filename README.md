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
  port's own downstream master, with writes stored and forwarded and reads
  returned through their own 256-beat buffer, which takes turns with the
  reorder buffer at the R output.
- Skewed build: 16 one-way tag banks of 1,024 rows per slice, indexed by a
  keyed 64-bit Feistel permutation in three pipeline stages, with two key
  slots per slice.
- Decoupled build: two skews of 12 one-way tag banks per slice (24,576 tags
  for 16,384 data entries), a forward pointer in every tag, a SECDED
  reverse-pointer array, and global eviction of a drawn data entry through an
  evict pass, with data-entry locks held by MSHRs, writeback trackers and 24
  relocation trackers. It is read from `rtl/bslc_decoupled.f` with `BUILD`
  set to 1 and has no swap buffer.
- Rekeying under live traffic. A new key from the key port starts a
  transition, and each slice moves its lines row by row to their new-key
  rows, one row per `RELOC_PERIOD` demand accesses. The skewed build moves
  them through 16 relocation trackers and a 16-line swap buffer that merges
  writes to lines in motion. The decoupled build moves only the tags, through
  24 trackers, and writes to a line in motion land in its data entry.
- A nine-stage tag pipeline with SECDED-protected tags, per-bank RAW checks,
  line and location locks held by 64 MSHRs, 64 writeback trackers and the
  relocation trackers, and a 32-entry retry structure that replays only
  conflicting requests.
- (72,64) SECDED on the data array, refetch of clean lines with uncorrectable
  errors, SLVERR and a poisoned-line table for dirty ones, and a per-slice
  lost-data flag that answers misses with SLVERR when a lost dirty line
  cannot be recorded.
- Random victim selection from a keyed generator, preferring invalid ways,
  with per-partition caps.
- Maintenance: clean, invalidate and clean-invalidate by address range, by
  partition or for the whole cache, in both key slots during a transition.
  Ranges of up to 1,024 lines per slice are walked by address, everything
  else over the array, and each slice gives the walk one tag-pipeline slot
  in 16 under any load.
- Per-partition weighted arbitration in the crossbar, per-partition hit, miss
  and occupancy counters, an ECC log that counts every error of every slice,
  and a maskable interrupt with seven causes.
- A C header for software, `sw/include/bslc_regs.h`, generated with the
  register include of the RTL from one table (`scripts/regmap.csv`).

## Build and test

The test command, which CI runs on a clean clone, is

```
make lint test elab
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build, with the waivers in `rtl/lint/` |
| `make test` | every test in `dv/tests.list` in the simulator, a check that the committed IDF vectors and register include files match their generators, and a check of the C register header against the specification's register map |
| `make elab` | a whole-design read by synthesis that refuses latches, combinational loops, and undriven or multiply driven nets |
| `make perf` | the performance measurements in `dv/perf.list` |
| `make model` | the Murphi protocol models in `model/` (needs the `rumur` package, outside CI) |
| `make verilator` | the top-level tests in Verilator, both tops (outside CI, slow to build) |
| `make synth`, `make synth-decoupled`, `make synth-slice`, `make pnr` | synthesis of the whole design in either build or of one 128 KiB slice, and its layout (outside CI) |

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
100-cycle read latency. They were printed by a run of the whole `make test`
list (198 tests then, every one passing but the same-slice ECC case, whose
test was corrected afterwards), except the runs that only `make perf` holds.
The CI command then passed all 196 tests of the list on a clean clone. The
performance tests fail when a target is missed.

| Figure | Target | Skewed | Decoupled | Make target |
|---|---|---|---|---|
| Unloaded read hit, AR handshake to first R beat | at most 24 cycles | 23 cycles | 23 cycles | `make perf` (`lat_rd_hit`, `lat_rd_hit_dec`) |
| Read-hit bandwidth, four ports with 16 single-line reads outstanding, half-cache working set | at least 115.2 bytes/cycle (90% of 128) | 127.7 bytes/cycle | 127.9 bytes/cycle | `make perf` (`perf_rd_hit`, `perf_rd_hit_dec`) |
| Streaming misses with dirty writebacks, least busy downstream R channel, rekeying off | at least 85% | 92.2% | 91.1% | `make perf` (`perf_stream`, `perf_stream_dec`) |
| The same with a 140-cycle write latency (reported only) | none | 91.7% | 80.9% | `make perf` (`perf_stream_wlat140`, `perf_stream_wlat140_dec`) |
| The same with rekeying on (reported only) | none | 77.8% | 93.9% | `make perf` (`perf_stream_rekey`, `perf_stream_rekey_dec`) |
| Relocation cost at one row per 64 accesses, against rekeying off | at most 3 points of 128 bytes/cycle | 1.50 points | -0.01 points | `make perf` (`perf_reloc`, `perf_reloc_dec`) |
| Tag pipeline, slice-control read hits | one op per cycle | 0.899 ops/cycle, every lost cycle a RAW wait (461 of 4,447) | not measured | `make test` (`sctl_perf`) |
| Data pipeline, read hits | one op per cycle | 0.998 ops/cycle | shared unit | `make test` (`sdat_perf_s1`) |
| Protocol models | no error, no deadlock | no error; 636,402 and 481,758 states | the evict pass and data-entry locks have no model | `make model` |

The decoupled figures at write latency 140 and with rekeying on came from
`make perf`. The skewed ones came from `make test`, before those two runs
moved to `make perf`.

Synthesis and layout run outside CI, at the slow corner and 3.125 ns.

| Run | Target | Result | Make target |
|---|---|---|---|
| Whole design, skewed build | met | 1,316,462 cells (288,251 registers); met by 15 ps under the layout estimate, -78 ps by ideal-clock path reports with 39 endpoints below zero, worst from the S8 replay flag into a slice's occupancy counters, then the victim draw into the S8 commit record | `make synth` |
| Whole design, decoupled build | met | 1,433,921 cells (267,186 registers); met by 74 ps under the layout estimate, -375 ps by ideal-clock path reports with more than 400 endpoints below zero, worst from the S7 op through the victim-pool count and rank select into the S8 tag-entry record | `make synth-decoupled` |
| One skewed slice at 128 KiB | met | 278,950 cells (60,517 registers); met by 71 ps under the layout estimate, -51 ps by ideal-clock path reports with 29 endpoints below zero, worst from the MSHR location locks through the victim draw into the S8 commit record | `make synth-slice` |
| Layout of one skewed slice at 128 KiB, both corners | no router violation, setup and hold met | not met: 3 router violations at one tag RAM macro pin (a short to VSS and two spacing faults on M4), so the final extraction and the per-corner report stop; after global route +472 ps setup and +9 ps hold, worst over both corners | `make pnr` |

The skewed runs were made before maintenance was merged and before a bound
was put on the read of the victim-rank table, which changes no value the draw
can reach. The decoupled run was made on this revision with maintenance in
it. Every synthesis run misses the clock by its ideal-clock path reports, and
the layout does not finish clean, as the known issues list. No equivalence
check, gate-level simulation, coverage measurement or formal proof has been
run yet.

## Known issues

Every known issue, missed target and feature not yet built is listed, a line
and a reason each, in `dv/known_issues.list`. The main ones are that every
synthesis run misses the clock on its ideal-clock path reports, that the slice
layout ends with router violations, and that coverage, formal proofs,
mutants and equivalence checks are not in the flow yet.
