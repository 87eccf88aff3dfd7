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
  rows, one row per `RELOC_PERIOD` demand accesses while relocation keeps up
  (Interface specification, Rows). The skewed build moves
  them through 16 relocation trackers and a 16-line swap buffer that merges
  writes to lines in motion. The decoupled build moves only the tags, through
  24 trackers, and writes to a line in motion land in its data entry.
- A nine-stage tag pipeline with SECDED-protected tags, per-bank RAW checks,
  line and location locks held by 64 MSHRs, 64 writeback trackers and the
  relocation trackers, and a 32-entry retry structure that replays only
  conflicting requests.
- (72,64) SECDED on the data array, refetch of clean lines with uncorrectable
  errors (a failed refetch answers with memory's own code), SLVERR and a
  poisoned-line table for dirty ones, and a per-slice lost-data flag that
  answers misses with SLVERR when a lost dirty line cannot be recorded.
- A tag repair table of four locations per slice, which retires a tag
  location whose repair does not hold, and a limit of four repeats per op
  for tag errors, past which an op invalidates and excludes each location
  that still fails, so any number of failing locations, a stuck column
  among them, costs an op at most 4 + B repeats (B = 16 or 24 banks). Every
  failing entry that a lookup reads is counted, one per pass. Parity on the
  owner record of every tag location, which is rebuilt from its tag entry
  when it fails.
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

CI runs `.ci/run` on a clean clone, which installs what is missing and runs

```
make lint test elab
make mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build, with the waivers in `rtl/lint/`, a check that each file list read with the other build's `BUILD` fails, and `make bind-check` |
| `make bind-check` | slang on every file list and top of the test lists that reads `dv/checkers`, which fails on an implicit net or a bind outside `` `default_nettype none``, so that every bound checker and cover point reads nets of its unit |
| `make test` | every test in `dv/tests.list` (every unit test, and the top-level tests at 64 rows) in the simulator, a check that the committed IDF vectors and register include files match their generators, and a check of the C register header against the specification's register map |
| `make elab` | a whole-design read by synthesis that refuses latches, combinational loops, and undriven or multiply driven nets |
| `make perf` | the full-size performance measurements in `dv/perf.list` (outside CI) |
| `make regress` | the lines of `dv/tests.list` and `dv/regress.list` (full-size, long and second-seed runs, and the decoupled copies of the tests that CI runs on one build), then `make perf`, with the counts passed and failed (outside CI) |
| `make model` | the Murphi protocol models in `model/` (needs the `rumur` package, outside CI) |
| `make verilator` | the top-level lines of both builds in Verilator, one model per file list, top and test group (outside CI, slow to build) |
| `make coverage` | line and branch coverage of `rtl/` from those Verilator runs, against 90%, with the exclusions in `dv/coverage/` (outside CI) |
| `make formal` | the proofs at small sizes in `dv/formal/` (outside CI) |
| `make mutants` | the 31 deliberate one-line faults of `dv/mutants/` (30 drawn with `shuf`, one added by hand for the writeback-tracker line lock), each applied to a copy of the tree and run against its test |
| `make gls` | one top-level test on the synthesized netlist of a reduced top, from X, with a check that every control output is known (outside CI) |
| `make synth`, `make synth-decoupled` | synthesis of the whole design in either build (outside CI) |
| `make synth-slice`, `make synth-slice-decoupled` | synthesis of one 128 KiB slice in either build (outside CI) |
| `make pnr`, `make equiv` | layout of the skewed 128 KiB slice, and the equivalence checks of its synthesized and routed netlists (outside CI) |

Only `lint`, `test`, `elab` and `mutants` run in CI. `dv/README.rst`
describes the test lists and the CI budget, and `syn/README.rst`,
`dv/coverage/README.rst`, `dv/formal/README.rst`, `dv/mutants/README.rst`
and `dv/gls/README.rst` describe the targets outside it.

The tools behind these targets, their versions, and which tool runs each step
are listed in `tools/README.rst`.

### CI run time

CI may run on a developer's machine with two cores and stops at two hours,
so we hold the whole of `.ci/run` to 75 CPU minutes, user plus system as
`time` reports it. The test runner pins each run to one core and prints the
wall and CPU time of every test and their totals, and `make mutants` prints
those of its runs. Unpinned, the simulator's helper threads spread over idle
cores and took two to three times the CPU time for the same runs.

On revision 790c19f a clean clone, run as
`env -i PATH=$PATH HOME=$(mktemp -d) CI=true bash -c '/usr/bin/time -v bash .ci/run'`
on an 8-core machine (8 test jobs) that was also running a gate-level run,
passed in 11 min 13 s of wall time and 52.4 CPU minutes (50.8 user, 1.6
system). Its 235 tests passed and the one known failing line (`dec_own_loc`)
failed as listed, in 45.3 CPU minutes, the 31 mutants were all killed in 3.8,
and lint, the bind check, elaboration and the checks of the generated files
took the rest. The CPU time of a run changes with the load of the machine,
by up to half in the runs we made.

### Full regression

`make regress` runs the lines of `dv/tests.list` and `dv/regress.list` in one
run, then the lines of `make perf`. Together they hold the 205 lines of the
former test list, the second build of every top-level test that CI runs on one
build (six tests cannot apply to the decoupled build, and the list says why),
the error-path tests and the two reported-only streaming runs.

On revision bbe4104 (the RTL of 20d0f9f) a whole `make regress` printed
"regress: 278 passed, 2 failed, 1 known failing", in 50 minutes of wall time
with four jobs and 143 CPU minutes. Of the 269 test lines, 267 passed. `rekey_ce3_dec` failed its
own reach check and is listed as a known issue. `regs_map_full_dec` failed
because the test expected the skewed build's BUILD value. That test was fixed
in 32a636b, where `regs_map`, `regs_map_dec`, `regs_map_full` and
`regs_map_full_dec` pass. Of the 12 lines of `make perf`, 11 passed, and
`perf_stream_wlat140_dec`, a reported-only figure, missed the 85% it is also
checked against, as listed.

## Documents

- `doc/interface.rst` is the specification of what is seen at the ports and
  registers.
- `doc/architecture.rst` describes the microarchitecture.
- `doc/design_review.rst` keeps the design review table.
- `dv/tests/README.rst` describes the testbench, the reference model and the
  tests.

## Measured results

The simulator figures come from the testbench against its memory model with a
100-cycle read latency. They were printed by `make perf` on revision 23da772,
whose RTL differs from that of 81181a8, which the synthesis and layout
figures below are of, only in the write decode of the register block. The
two pipeline figures come from `make test`. The performance tests fail when
a target is missed.

| Figure | Target | Skewed | Decoupled | Make target |
|---|---|---|---|---|
| Unloaded read hit, AR handshake to first R beat | at most 24 cycles | 24 cycles | 24 cycles | `make perf` (`lat_rd_hit`, `lat_rd_hit_dec`) |
| Read-hit bandwidth, four ports with 16 single-line reads outstanding under IDs drawn at random from 16, half-cache working set | at least 115.2 bytes/cycle (90% of 128) | 127.1 bytes/cycle | 127.7 bytes/cycle | `make perf` (`perf_rd_hit`, `perf_rd_hit_dec`) |
| Streaming misses with dirty writebacks, least busy downstream R channel, rekeying off | at least 85% | 91.1% | 97.8% | `make perf` (`perf_stream`, `perf_stream_dec`) |
| The same with a 140-cycle write latency (reported only) | none | 89.2% | 80.7% | `make perf` (`perf_stream_wlat140`, `perf_stream_wlat140_dec`) |
| The same with rekeying on (reported only) | none | 77.7% | 93.8% | `make perf` (`perf_stream_rekey`, `perf_stream_rekey_dec`) |
| Relocation cost at one row per 64 accesses, against rekeying off | at most 3 points of 128 bytes/cycle | 2.65 points | 0.17 points | `make perf` (`perf_reloc`, `perf_reloc_dec`) |
| Tag pipeline, slice-control read hits | one op per cycle | 0.899 ops/cycle, every lost cycle a RAW wait (461 of 4,447) | not measured | `make test` (`sctl_perf`, on fbb78f4) |
| Data pipeline, read hits | one op per cycle | 0.998 ops/cycle | shared unit | `make test` (`sdat_perf_s1`, on b910efc) |
| Protocol models | no error, no deadlock | no error, no deadlock; 636,402 states (messages) and 400,182 (pipeline, with the registered replay head) | no error, no deadlock; 198,444 states (evict pass, data-entry locks, dropped captures, writes in place in motion) | `make model` (not rerun on these revisions) |

Synthesis and layout run outside CI, at the slow corner and 3.125 ns.
Synthesis gives two figures. Its estimate of the layout (wires, clock tree
and port buffers) is the one the synthesis run works to, and it trades spare
time for area by it. Its ideal-clock path reports leave nets of large
fan-out unbuffered. We hold the design to the second.

| Run | Target | Result | Make target |
|---|---|---|---|
| Whole design, skewed build | no negative slack on the ideal-clock path reports | met: +57.4 ps, no endpoint below zero, 1,460,903 cells (320,737 registers). The worst endpoints run from `m_axi_arready` into the AR queue of the fill unit | `make synth` |
| Whole design, decoupled build | as above | missed by 18.6 ps: six endpoints below zero, all tag entries of the decoupled commit record of one slice, each from a tag RAM output register; 1,597,755 cells (310,989 registers), 5.5 GB peak memory. These paths have little margin and moved by more than 100 ps between runs (timing:decoupled-commit-depth) | `make synth-decoupled` |
| One skewed slice at 128 KiB | as above | met: +115.9 ps, no endpoint below zero, 332,298 cells (71,197 registers) | `make synth-slice` |
| One decoupled slice at 128 KiB | as above | met: +47.4 ps, no endpoint below zero, 381,195 cells (75,860 registers) | `make synth-slice-decoupled` |
| Layout of one skewed slice at 128 KiB, both corners | every net routed, no router violation, setup, hold, recovery and removal met at WC and BC, with delays on every port | met: no router violation; WC setup +1,013.0 ps, hold +38.5 ps, recovery +1,189.3 ps, removal +312.3 ps; BC setup +1,593.7 ps, hold +19.4 ps, recovery +1,673.9 ps, removal +162.6 ps | `make pnr` |
| Layout of one decoupled slice at 128 KiB, both corners | as above | met: no router violation; WC setup +794.2 ps, hold +41.7 ps, recovery +1,213.7 ps, removal +344.5 ps; BC setup +1,581.1 ps, hold +19.5 ps, recovery +1,708.3 ps, removal +188.7 ps | `make pnr-decoupled` |
| Routed skewed slice against its synthesized netlist | proof | proved | `make equiv-route` |
| Routed decoupled slice against its synthesized netlist | proof | proved | `make equiv-route-decoupled` |
| Synthesized slices against the RTL, unit by unit | every unit proved | met: all 22 units of the skewed slice and all 24 of the decoupled one, then both slice tops with the units as boxes | `make equiv-synth` |
| One top-level test (`rnd`) on the synthesized netlist of the skewed top at 64 rows, from X | passes, every control output known after initialization | met: passed, 8,004 cycles checked, none unknown | `make gls` |

Every figure of this table is of the RTL of revision 81181a8. The slice
targets ran on 23da772, whose RTL differs only in the register block, which
the slice does not contain. The constraints time the release of the slice's
synchronized reset and give every port a latest and an earliest change, a
driving cell and a load (`syn/README.rst`, Constraints). Synthesis keeps the
slice's units as modules, and the layouts take those netlists. On 8 cores
shared with other runs, `make synth` took 6 minutes of wall time and
`make synth-decoupled` 7, at about 5.5 GB each, and `make pnr` and
`make pnr-decoupled` 22 and 27 minutes of flow time. Synthesis, layout and
equivalence are described in `syn/README.rst`.

The timing of the synthesis runs was reached in three rounds of redesign,
each ended by synthesis and a read of the 400 worst endpoints:

- a writeback-tracker release of the data side no longer reaches S0 in its
  own cycle, because the redirty and invalidating passes are picked a cycle
  ahead from registered requests;
- the skewed decision registers the op kind beside the S7 op and builds the
  S8 data-op record from registered fields;
- the decoupled decision ends S7 in one-hot choices of the holder and of the
  bank vector to write, and builds the holder generation, the tag write
  enables and the pick's fields at S8 from registers;
- the tag ECC report picks its corrected tag at S8 from registered copies of
  every bank, and the decoupled repair entries are built from the decoder
  flags with only their write enable masked by the pick;
- the rewritten tag error is picked in groups of eight banks, and the
  decoder's overall parity is a flat XOR of the stored word;
- the read predecessor link of a port is written one cycle after the AR from
  a registered match vector, and the register block decodes its writes in
  the setup phase, so that no input port reaches a wide register file
  through an address or ID compare in one cycle.

The last round left the decoupled commit record of the whole decoupled
design 18.6 ps short, and it is listed (timing:decoupled-commit-depth).

Verification beyond the tests (the mutants run in CI, the others outside it):

| Check | Target | Result | Make target |
|---|---|---|---|
| Deliberate one-line faults, each on a copy of the tree | every fault caught, at most two waived | met in the clean-clone CI run of 790c19f: 31 of 31 caught (the 30 drawn faults and the writeback-tracker line-lock fault H01, added by hand), none waived or proved | `make mutants` |
| Formal proofs at small sizes | every proof passes, bounded proofs at a depth whose cover run reaches every guarded state | not rerun on the current RTL (`formal:not-rerun`). Met within bounded windows, on the RTL of b7b17c4 and the proof files of 23fd3c9: `make formal` passed all 13 runs in 53 min 31 s of wall time (107 CPU minutes) with three jobs. Skewed build: 25 cycles from reset (two MSHRs on one row reached at step 23), 20 cycles from reset with maintenance running (a maintenance step on a locked line at step 17), and 20 cycles from a state that three staged runs reach two cycles before the first row capture commits (a capture taking a tracker, a swap-entry write and a destination pass at steps 2, 9 and 11). Decoupled build: 20 cycles from reset, and 24 cycles from each of two states of a directed walk that wraps the data-entry pointer and starts a rekey (a held draw, an evict pass, two MSHRs on one row, a capture taking trackers, a dropped capture, a destination pass and a write in place on a line in motion). No proof is unbounded except the commit-order queue (k-induction), and nothing is proved between the windows (`formal:depth`, `formal:decoupled-reach`). Both planted lock faults are caught by the skewed proof (steps 24 and 23) and by `rnd`, and the planted writeback-tracker lock fault by neither there. That fault is now caught by the top-level test `wbt_lock` and is mutant H01 (`formal:wbt-fault`) | `make formal` |
| Line and branch coverage of the RTL | 90% of lines and of branches in each build | not met, and partial: on the RTL tree of afb742b the passes of `make coverage` had results for 58 of the 214 lines of the list when read (the 32 core-group lines of both builds and 26 unit lines, 56 passing). They give 92.89% lines and 91.93% branches in the skewed build and 91.69% lines and 88.90% branches in the decoupled build (90.78% and 89.23% merged, `rtl/slice/ctrl` below 90%). The other lines had not run, some because their models were killed for lack of memory (`check:coverage`, `dv/coverage/README.rst`, Figures) | `make coverage`, `make coverage-report` |

## Known issues

Every known issue, missed target and feature not yet built is listed, a line
and a reason each, in `dv/known_issues.list`. The main ones are:

- a dirty line whose tag location still fails once an op is past its repeat
  limit is lost, even when the error is correctable, and the loss is reported
  through the lost-data flag and `ECC_UNCORR` (ecc:limit-dirty-loss,
  ecc:limit-rounds, ecc:stuck-agree);
- the whole decoupled design misses the clock by 18.6 ps on its ideal-clock
  path reports (`make synth-decoupled`) in the tag entries of the decoupled
  commit record, whose paths moved by more than 100 ps between runs, while
  both 128 KiB slices meet it in synthesis and layout
  (timing:decoupled-commit-depth, timing:victim-draw-depth);
- the full-size design is not checked for equivalence, only the 128 KiB
  slices (check:equivalence);
- line and branch coverage has run on 58 of the 214 lines of the list in its
  last run, which was stopped before the list was through (check:coverage,
  test:verilator-slow);
- the proofs are bounded windows and were not rerun on the final RTL
  (formal:depth, formal:decoupled-reach, formal:not-rerun);
- `dec_own_loc` fails at seed 1, because its reach of the own-location case
  depends on the random stream of the run (dec_own_loc);
- CI runs `make lint test elab` and `make mutants` but neither coverage nor
  the proofs, above its ten-minute aim (ci:sign-off, ci:time), and measures
  the performance targets only in the unit benches (ci:targets).
