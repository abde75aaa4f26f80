# Cangzhou-HiZ

Cangzhou-HiZ is the depth-stencil back end of a GPU for a standalone XR headset
SoC. It takes tiles and 32-sample packets from the rasterizer, rejects hidden
tiles by hierarchical Z, tests and updates depth and stencil, and keeps the
depth, stencil and metadata surfaces in DRAM behind one 256-bit AXI4 port.
Software drives it with commands pushed over APB. The RTL is SystemVerilog for
one 450 MHz clock on ASAP7.

```
 APB ──────► cz_cmd ──── contexts, surface ────► every unit
 tiles ────► │    └───── whole-surface commands ──► cz_clear (decodes in the tile cache)
             ▼
       cz_meta_cache ──► cz_hiz ──► cz_tile_cache ──► cz_hiz commit ──► HiZ answers
                                    (DDPCM encoder    │ tile jobs
                                     and decoder)     │
 packets ────────────────────────────► cz_pkt_join ◄──┘
                                             ▼
            shader requests ◄──────────── cz_sb ◄──────── shader returns
                                             ▼
                                      cz_ds_export ──► cz_ds ◄──► tile cache banks
                                                         └──► results
 cz_cmd, cz_meta_cache, cz_tile_cache, cz_clear ──► cz_axi_mst ──► AXI4
 cz_pwr: one gated clock per unit, Q-channel
```

## Features

- Command front end with an APB register file, a 64-word command FIFO,
  eight shadowed draw contexts, fences, interrupts and performance counters.
- Metadata cache (32 KiB, 4-way, write-back) holding each tile's HiZ bounds,
  block states and stencil-cleared bit.
- Hierarchical-Z test of one tile per clock with min and max bounds, depth
  clamp of the tile range, the stencil side-effect guard and forwarding of
  pending widenings. Bounds tighten to the exact contents of every tile the
  tile cache evicts or writes back, and at RESUMMARIZE.
- Tile cache of 64 KiB of depth in eight banks plus a stencil array, with
  tile reservation, non-blocking fills that read only the chunks of each
  block's state, clear-value fills and compressed write-back of dirty tiles.
  A 48-record state history corrects block states read before a write-back,
  and metadata lookups are admitted only while the history can cover them.
- Lossless DDPCM compression of 64-sample blocks to QUARTER (one plane) or
  HALF (two planes with a side mask), one block per clock in the encoder and
  in the decoder, with RAW as the fallback.
- Ordering scoreboard for 256 late-Z quads in flight, with per-position
  primitive order, conversion of early packets that meet a late quad, and a
  256-entry return buffer. A returned quad is passed by at most four chain
  releases before new allocations wait for it. Depth export in D24 and D32F.
- Depth-stencil datapath of 32 samples per clock with all eight compare
  functions, depth bounds, depth clamp, D24 and D32F, and front and back
  stencil.
- Fast clear of one or both planes by metadata, DECOMPRESS, RESUMMARIZE and
  FLUSH.
- Occlusion queries on eight slots, with 64-bit results written to memory.
- AXI4 manager with one ID per stream, a read-after-write guard, write
  coalescing and error capture.
- Power controller with one gated clock per unit, bank chip enables and an
  AMBA Q-channel that drains, writes back and accepts.

## Documents

- `doc/interface.rst`: the specification at the ports, registers and memory.
- `doc/microarchitecture.rst` and `doc/uarch_*.rst`: unit structure.
- `doc/design_review.rst`: cases found against the plan and their tests.
- `doc/test_plan.rst`, `doc/testbench.rst`: verification.
- `doc/protocol_models.rst`: the Murphi models of the bounds protocol and the
  scoreboard pipeline.
- `doc/codec_study.rst`: the share of each block format on the generated scene.
- `doc/synthesis.rst`: the ASAP7 synthesis and layout flows and RAM macro mapping.
- `doc/performance.rst`: DRAM traffic of the generated scene, its floor, and
  the power figure.
- `include/cz_regs.h`: register and command header for software.

## Running

Needs Verilator 5.052, slang, Yosys with `read_slang`, eqy, Python 3 and make.

| Command | What it does |
|---|---|
| `make test` | Builds every bench with coverage and runs every unit and top-level test (the CI test command) |
| `make coverage` | Merges the coverage files of the last `make test` and checks 90 % of RTL lines and branches and the test plan's cover points |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | Runs every planted fault in `dv/mutants.tsv` (deliberate test bugs, applied to copies) against its test |
| `make formal` | SymbiYosys proofs at reduced size of the DDPCM codec, the scoreboard, the tile cache's slot table, fill engine and state history, the AXI manager and the HiZ test (see Proofs below) |
| `make model` | Runs the Murphi protocol models (needs the `rumur` package, outside CI) |
| `make synth` | Synthesizes the chip from its units (`SYN_JOBS` unit runs at a time), or one unit with `UNIT=<unit>`, on ASAP7 with the OpenROAD flow and reports timing (outside CI) |
| `make pnr` | Lays out units through the OpenROAD flow on ASAP7 (`RUN=<run>` for one) and checks routing, router DRC and setup, hold, recovery and removal slack at WC and BC (outside CI) |
| `make gate` | Gate-level checks on the chip netlist of `make synth` (outside CI): `gate-reset` starts it from X in Icarus with the platform's cell models and fails on any unknown control output after reset, `gate-cells` writes cell models from the liberty files for the cells the netlist uses and compares each with the platform's model, and `gate-smoke` runs a top-level test on a Verilator build with those models, with the units named in `GATE_RTL_UNITS` taken from RTL |
| `make perf` | Runs the generated scene at 1,920 x 1,920 (`PERF_SCENE=window`, `1024` or `small` for the others), splits its DRAM traffic by cause and computes its floor (outside CI) |
| `make power` | Reports each synthesized unit's power with OpenSTA at the slow corner, with `scene_window` activity mapped onto every netlist's flops and ports, and fails if a unit has less than 90 % of its sequential outputs annotated (outside CI) |

## Measured results

The last column names the make target that measured each figure. Figures of
`make test` are printed by the test named in brackets (`METRIC` lines,
collected in `build/metrics.txt`).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Fine test on cache-resident traffic, stencil off (`dr7_fine_rate`) | 32 samples per clock | 32.00 | `make test` |
| Fine test on cache-resident traffic, stencil on (`dr7_fine_rate`) | 32 samples per clock | 32.00 | `make test` |
| Tiles rejected by HiZ, metadata resident, 1x and 4x (`dr6_hiz_rate`) | 1 per clock | 1.000 | `make test` |
| DRAM bytes per fine-tested sample, 512 x 512 window of the full-size two-layer scene, 4x, D32F (`scene_window`) | at most 1.0 | 2.314 (floor of the formats and cache on the run's visits: 2.266) | `make test`, floor by `make perf PERF_SCENE=window` |
| DRAM bytes per fine-tested sample, two-layer scene at 256 x 256 with small triangles, 4x, D32F (`scene_small`) | at most 1.0 | 11.28 | `make test` |
| DRAM bytes per fine-tested sample, the full scene at 1,920 x 1,920 (`scene_full`, frame only, see `doc/performance.rst`) | at most 1.0 | 2.396 (floor of the formats and cache on the run's visits: 2.346) | `make perf` |
| Fine-tested samples per clock over the full scene's frame (`scene_full`) | none stated | 13.76 | `make perf` |
| Power of every unit, OpenSTA at the slow corner with `scene_window` activity on 99.1 to 100 % of each unit's sequential outputs, netlists of the `make synth` run (`join` and `pwr` from `make synth UNIT=join`, `UNIT=pwr`), gated clocks | printed, not gated | 351.8 mW (tile cache 152.3, metadata cache 95.0, scoreboard 71.0); 379.8 mW with clocks always on | `make power` |
| Fine-tested samples per clock on a stream of 4x tile misses with compressed blocks, 135-cycle read latency (`miss_stream_4x`) | at least 14 | 30.10 | `make test` |
| Packets per clock on a stream of 1x RAW tile misses with dirty victims, 135-cycle read latency (`dr8_miss_stream`) | none stated | 0.133 | `make test` |
| Late-Z quads per clock, shader with random latency out of order (`late_rate`) | 1 | 0.997 | `make test` |
| Late-Z quads per clock, zero-latency shader (`late_rate_zero_latency`) | 1 | 1.000 | `make test` |
| Scoreboard late quads and early packets per clock (unit test `sb`) | 1 | 1.000 and 1.000 | `make test` |
| DDPCM encoder and decoder blocks per clock (unit tests) | 1 | 1.000 and 1.000 | `make test` |
| AXI manager read and write beats per clock, no backpressure (unit test) | 1 | 1.000 and 1.000 | `make test` |
| Metadata cache lookups with a widening each, per clock (unit test) | 1 | 0.985 | `make test` |
| Cycles from the block going idle to every unit clock enable off, worst over the top-level tests (`cz_pwr` monitor line) | at most 16 | 8 (command front end), at most 4 for the others | `make test` |
| Cycles from idle to clock enable off read over APB after random traffic (`clock_enable_idle`), worst unit | at most 16 | 13 (command front end) | `make test` |
| Full design at 2,222 ps, slow corner, data pins (recovery and removal left to layout): cells, register bits, worst setup slack, violating endpoints | WNS 0 | 1,700,789 cells, 222,133 register bits, +90.5 ps, none | `make synth` |
| Chip netlist started from X in Icarus: control outputs unknown in the 32 cycles after reset | none | none | `make gate-reset` |
| Cell models of `make gate-cells` against the platform's models, every cell type of the chip netlist | all match | 76 of 76 match | `make gate-cells` |
| Top-level test `smoke` on the whole chip netlist (1,700,673 cells, cell models of `make gate-cells`) | passes | passes (Verilator 6.24 GB) | `make gate-smoke` |
| Top-level test `smoke` on the chip netlist with the top level and every unit but the tile cache as gates (617,669 cells) | passes | passes (Verilator 2.28 GB) | `make gate-smoke GATE_RTL_UNITS=tile` |
| Layout of `join` (the packet join, hold repair margin 20 ps) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +528.0, +22.3, +1,820.2, +14.3 ps; BC +960.8, +19.5, +1,837.6, +43.4 ps | `make pnr RUN=join` |
| Layout of `pwr` (the power controller) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +322.0, +55.3, +1,892.1, +13.9 ps; BC +406.7, +1.9, +1,935.7, +43.4 ps | `make pnr RUN=pwr` |
| Layout of `dec` (the DDPCM decoder at a 4 x 4 block) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +488.9, +24.2, +1,803.0, +6.1 ps; BC +1,055.5, +18.0, +1,827.9, +38.5 ps | `make pnr RUN=dec` |
| Layout of `enc` (the DDPCM encoder at a 4 x 4 block of 16-bit samples) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +759.0, +22.9, +1,895.6, +4.8 ps; BC +1,194.7, +25.6, +1,882.9, +34.6 ps | `make pnr RUN=enc` |
| Layout of `ds_lane` (one depth stage sample lane) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +460.0, +104.9 ps; BC +1,013.4, +51.8 ps; no recovery or removal check, no reset pins | `make pnr RUN=ds_lane` |
| Layout of `ds_fwd` (the depth stage's forward stage, 35 % utilization for its pins) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +166.4, +16.0, +1,850.8, +12.2 ps; BC +465.5, +17.5, +1,845.3, +46.4 ps | `make pnr RUN=ds_fwd` |
| Layout of `ds_count` (the depth stage's counters, hold repair margin 10 ps) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +737.4, +57.2, +1,572.9, +28.9 ps; BC +1,107.8, +9.1, +1,763.9, +60.5 ps | `make pnr RUN=ds_count` |
| Layout of `clear_mul` (the clear engine's multiplier at its instance widths) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +1,166.4, +85.5, +1,872.8, +13.0 ps; BC +1,320.9, +17.5, +1,942.3, +36.4 ps | `make pnr RUN=clear_mul` |
| Layout of `sb_release` (the scoreboard's release datapath with its 20 register files, their own clock tree, hold repair margin 30 ps) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +18.9, +0.7, +1,754.9, +32.5 ps; BC +352.3, +6.4, +1,763.8, +51.3 ps | `make pnr RUN=sb_release` |
| Layout of `clear_wr` (the clear engine's write path) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +444.0, +37.6, +1,852.2, +20.9 ps; BC +922.6, +41.5, +1,875.4, +47.3 ps | `make pnr RUN=clear_wr` |
| Layout of `clear_walk` (the clear engine's layer walk with its six register files, hold repair margin 20 ps) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +276.6, +19.5, +1,424.1, +27.2 ps; BC +579.1, +16.0, +1,629.2, +36.4 ps | `make pnr RUN=clear_walk` |
| Layout of `tile_group` (one tile cache slot group at its chip size) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +140.0, +75.9, +1,620.5, +4.6 ps; BC +457.9, +38.8, +1,751.9, +42.2 ps | `make pnr RUN=tile_group` |
| Layout of `meta_maint` (the metadata cache's maintenance walk, 9 % utilization for its pins) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +253.4, +111.5, +2,006.9, +31.8 ps; BC +583.1, +50.7, +2,021.8, +35.3 ps | `make pnr RUN=meta_maint` |
| Layout of `tile_hist` (the tile cache's state history) at 2,222 ps: unrouted nets, router DRC violations, worst setup, hold, recovery and removal slack at WC and at BC | 0, 0, every slack 0 or more | 0, 0; WC +19.7, +34.5, +1,778.0, +18.8 ps; BC +419.6, +26.4, +1,844.9, +47.1 ps | `make pnr RUN=tile_hist` |
| RTL line coverage, unit and top-level tests merged (`scene_small` and `scene_window` run without coverage) | at least 90 % | 98.3 % | `make coverage` |
| RTL branch coverage (arms of if, case and ?:) | at least 90 % | 97.8 % | `make coverage` |
| Test plan cover points hit | every one, or waived with a reason | 155 of 155, none waived | `make coverage` |
| Units alone at 2,222 ps, slow corner: worst setup slack of `axi`, `ds`, `hiz`, `cmd` | 0 or more | +657, +303, +585, +476 ps | `make synth UNIT=...` |
| Units alone: register bits of `axi`, `ds`, `hiz`, `cmd` | none stated | 5,211, 17,488, 3,632, 6,258 | `make synth UNIT=...` |
| Tile cache alone (`tile`): cells, register bits, worst setup slack | slack 0 or more | 1,083,120, 125,801, +142 ps | `make synth UNIT=tile` |
| Scoreboard alone (`sb`): cells, register bits, worst setup slack | slack 0 or more | 143,812, 25,193, +438 ps | `make synth UNIT=sb` |
| Metadata cache alone (`meta`, with the lookup limit): cells, register bits, worst setup slack | slack 0 or more | 129,888, 16,612, +387 ps | `make synth UNIT=meta` |
| Clear engine alone (`clear`, decoding in the tile cache): cells, register bits, worst setup slack | slack 0 or more | 95,528, 16,169, +122 ps | `make synth UNIT=clear` |
| Depth export stage alone (`export`): cells, register bits, worst setup slack | slack 0 or more | 24,036, 3,290, +694 ps | `make synth UNIT=export` |
| DDPCM encoder alone: cells, register bits, worst setup slack | slack 0 or more | 269,272, 20,383, +536 ps | `make synth UNIT=codec` |
| DDPCM decoder alone: cells, register bits, worst setup slack | slack 0 or more | 170,882, 22,132, +744 ps | `make synth UNIT=codec` |

The `scene_window` figure splits into 0.506 bytes of tile reads, 1.700 of
tile writes (0.725 in QUARTER, 0.639 in HALF and 0.325 in RAW blocks, and
0.011 in write beats with no strobes) and 0.107 of metadata, clear and query
traffic per sample (`make test`). Of the written blocks in the final
metadata, 69.3 percent are QUARTER, 24.0 percent HALF and 6.7 percent RAW.
`make perf PERF_SCENE=window` gives the same split from the scene trace and
checks that the last written format of every block is the state in its
metadata entry. The `scene_small` figure splits into 5.15 bytes of tile
reads, 6.09 of tile writes and 0.04 of metadata and clear traffic, with 75.3
percent of the written blocks in its final metadata RAW (`make test`).

The block synthesizes to 1,700,789 cells and 222,133 register bits
(`make synth`). The tile cache is 1,083,120 of them, of which the write-back
engine with the DDPCM encoder is 427,240 and the fill engine with the shared
decoder 344,653, because both codecs take a whole 64-sample block per clock.

## Proofs

`make formal` runs these SymbiYosys tasks, each at the reduced size given.
A bounded task states its depth. The codec, scoreboard, tile cache and AXI
notes give each property and what its harness leaves out.

| Unit | Size | Properties | Kind |
|---|---|---|---|
| DDPCM codec | N = 4, W = 36 (W = 32 for the QUARTER join, W = 16 for RAW) | format rules decode their own QUARTER, HALF and RAW images; decoder against the rules for QUARTER and HALF; encoder against the rules for QUARTER, and for HALF in assume-guarantee stages; decode of encode for every HALF block, one task per corner pair; decode of encode for every QUARTER block in assume-guarantee stages; decode of encode for RAW blocks; one block per clock and stream order | bounded (depths 16 to 32, RAW 26), flow and bounds unbounded |
| Scoreboard | 4 tags and 2 visit records (8 and 8 for progress and links), 4 quad positions | releases per position in primitive order, each tag released once and only after its return, no return-buffer overwrite, a returned head quad passed by a bounded number of releases, a successor pointer changes only with an entry write | bounded (depths 16, 19, 19 and 26), links unbounded (k-induction) |
| Tile cache slot table | 2 groups of 2 and of 4 slots | one tile per slot, a valid tag leaves only by its eviction, no pinned or busy slot is a victim, pins and fill parts counted once | unbounded (k-induction) |
| Tile cache fill engine | 2 jobs, 2 slots, decoder cut out | every bank write, error mark and part done belongs to the slot's current allocation, each part ends once | unbounded (k-induction) |
| Tile cache state history | 4 records, 4-bit stamps | every reservation finds every record from its lookup's stamp, and installs the states of the tile's last write-back | unbounded (k-induction) |
| AXI manager | 2 reads and 2 writes outstanding (4 writes in one task), 1 or 2 streams | one response per request in order per ID, read-after-write guard, coalescing keeps every byte and strobe, handshake rules | bounded (depths 8 to 13) |
| HiZ test | one tile, full width, 2 forwarding entries | the answer table for all eight functions, D24 and D32F, clamp, signed zeros and NaN, REJECT only if no depth in range passes and ACCEPT only if all do | bounded (depth 12) |

Every property but the state history's refill rule also runs as a concurrent
assertion or a bound checker at full size in `make test`, where the refill
rule is checked by the reference images. `make mutants` runs the induction
proofs that show rows M04, M09, M26 and M34 of the mutant table equivalent.

## Known issues

- Bytes per sample misses its target of 1.0: 2.314 on `scene_window`
  (`make test`), 2.40 on the full-size scene (`make perf`) and 11.28 on
  `scene_small` (`make test`). With the scene's random order nearly every
  tile visit that is not rejected ends in its own write-back. The floor that
  the three formats and the 64 KiB cache allow on the window's visits, with a
  perfect encoder and no wasted read, is 2.266
  (`make perf PERF_SCENE=window`), and 2.346 on the full-size scene's
  (`make perf`, Floor of the traffic in the performance notes), so the
  target is out of reach without reuse between tile visits or a denser format
  than QUARTER. At full size every HiZ answer and pass mask of the frame and,
  after DECOMPRESS, the whole image of both layers (59,097,600 values) were
  checked without a mismatch.
- The encoder writes RAW for some blocks that two planes could hold, because
  HALF only tries the six pairs of corner planes (a plane with one outlying
  sample, a triangle vertex inside the block). The specification defines the
  smallest format over these candidates.
- Decode of encode is proved for one block at a time: for QUARTER blocks at
  W = 32 and for HALF blocks (every corner pair) at W = 36 in
  assume-guarantee stages, and for RAW blocks at W = 16 in one task. The
  identity for a stream of blocks with stalls rests on `flow` and `order`,
  an argument in the codec notes. The single-task HALF encoder proof
  (`encode_half`) is not decided, and the staged tasks prove the same
  property. Every codec proof is bounded.
- The scoreboard and AXI proofs are bounded. abc pdr found no invariant for
  either in about 5 minutes. The AXI guard reaches a read held behind an
  overlapping write's B only with one stream (`guard_small`, depth 12), and
  with two streams it stops at depth 8. Deeper AXI tasks that do not fit the
  CI budget are in `dv/known_failures.list`. Scoreboard progress is proved as
  a bound on the releases that pass a returned head quad, not in cycles.
- The tile cache fill engine proof runs at 2 jobs and 2 slots; at 4 and 4
  neither k-induction nor abc pdr finished. The slot table proof assumes that
  maintenance is requested only with no reservation held or offered, which
  `own_maint_alone` checks in simulation. Every full-size ownership
  assertion has failed on a planted fault in a copy (tile cache notes), but
  `own_victim_unpinned` only one clock after the victim register's own
  checks, and `own_part_once_ab` only in the same clock as
  `own_done_b_current`. The fill proof and the simulation checker number
  allocations in one sequence over all slots and check each bank write at
  the slot its row and bank hit. The checker's gather rule is reached only
  in `backpressure` and `fill_error`, the tests in which a fill write waits
  for a gather. The HiZ proof covers one tile, not forwarding or widening by
  earlier tiles. The Q-channel rules are checked by assertions in
  simulation, not by a proof.
- Late-Z quads reach 0.997 per clock with the random-latency shader, below
  the target of 1. With a zero-latency shader the block reaches 1.000.
- Layout (`make pnr`) on the current constraints has passed for `join`,
  `pwr`, `dec`, `enc`, `ds_lane`, `ds_fwd`, `ds_count`, `clear_mul`,
  `sb_release`, `clear_wr`, `clear_walk`, `tile_group`, `meta_maint` and
  `tile_hist`. The port delays count from a port clock that CTS generates at
  the tree's last register, with the registers' skew as uncertainty
  (synthesis notes, "Port clock"). OpenSTA takes that clock's early latency
  from BC and its late latency from WC in both corners, which is safe and
  pessimistic by the difference between the corners in four of the eight
  checks, and more on a wide die. Release 1.0 is not declared, because the
  runs below have not passed.
- `tile_bank`, one tile cache bank with its five `fakeram7_64x256`, misses
  after two runs on the current constraints: at 35 % utilization hold repair
  in CTS fixed every violation with 3,223 buffers and detailed placement
  found no site for one of them, and at 30 % the registers' skew rose to
  106.4 ps and hold repair stopped at its 20 % buffer limit (worst hold
  slack -154.4 ps at the output `gat_rvalid_o`). So no `fakeram7_64x256` has
  a passing layout.
- `hiz` misses after two runs on the current constraints. The second met
  every check but removal at WC, 3.3 ps short at two asynchronous reset pins
  on `rst_ni`, and the first was ended by the kernel for lack of memory in
  detailed routing.
- `sb_lookup`, the scoreboard's key lookup at 10 % utilization, missed hold
  in CTS in its first run: -382.0 ps at BC at the output `early_o`, where
  the port clock counted its WC latency and a skew of 211.2 ps across the
  wide die as uncertainty. The synthesis notes propose an uncertainty per
  direction and a port clock latency per corner, which would have every run
  laid out again.
- `meta_tag`, the metadata cache's tag pipeline, misses after two runs. The
  first missed setup at `alloc_o` (90.6 ps short at WC after global
  routing). Its victim choice now runs beside the tag compare, proved
  equivalent to the earlier logic, and the second run's final layout misses
  setup at WC by 45.7 ps at 17 endpoints (`alloc_o` the worst) and hold at BC
  by 0.9 ps at 2.
- `export` (`make pnr RUN=export`, no hold margin) finished its layout
  with no router DRC violation or unrouted net and misses hold: -20.7 ps at
  WC at 98 endpoints (TNS -515.3 ps) and -1.1 ps at BC at one, with every
  other check met (WC setup +397.6 ps, 35,330 cells, 10.22 GB). `axi_rd`
  (`make pnr RUN=axi_rd`) finished and misses removal at WC by 2.8 ps at two
  asynchronous reset pins, with every other check met (WC setup +75.7 ps,
  WC hold +3.4 ps, BC hold +3.0 ps, 19,736 cells, 6.80 GB). A hold repair
  margin, as `join` has, is the next step for both. `axi` whole came through
  CTS and global routing in its third run with no setup or hold violation
  (915 hold buffers) and was stopped in detailed routing for memory.
  `axi_wr`, `cmd` and `sb_table` came through CTS and global routing and
  were stopped unfinished in detailed routing, so they have no result on the
  current constraints. Their runs on the earlier constraints are recorded in
  the synthesis notes ("Results before the port clock") and do not stand
  for the current ones.
- The macro clock tree of `sb_release` is proposed for every run. In CTS
  alone on the placements of other rows it moved `join`'s register file
  clock pins into its registers' range (uncertainty 45.3 to 19.2 ps), and
  `tile_bank`'s SRAM pins were no longer reached after its registers. The
  rows with macros or clock gates would then be laid out again.
- Some pieces have no run below 45,000 cells: the tile cache's fill engine
  (it holds the 170,882-cell tile decoder), the metadata cache's execute
  pipeline (61,256 cells), the clear engine's tile engine (59,634 cells),
  the scoreboard whole (80,958 cells at 32 entries and 32 visit records) and
  a group of depth stage lanes with the forward stage (the design has no
  such module; `ds_fwd` and `ds_lane` are separate rows). The codecs run at
  a 4 x 4 block, and the encoder at 16-bit samples.
- `make synth`, `make gate`, `make power` and their figures above were run
  on the RTL before the scoreboard table's link write was qualified with the
  write, before one tile cache bank became its own module (`cz_tile_bank`)
  and before the metadata tag pipeline's victim choice was restructured, and
  were not run again.
- The power figure (`make power`) has no clock tree, wires or macro power,
  which the synthesized netlists and the macros' liberty views do not have.
  OpenSTA ignores the clock's toggle count, so clock gating enters as each
  unit's clock stretched to its mean gated period.
- The metadata cache sustains 0.985 lookups with widenings per clock instead
  of 1, because an update's read shares the register-file read port with
  lookups when both address the same macro.
- The tile cache keeps stencil in a 16 KiB array beside the 64 KiB depth
  array, replaces slots by second chance rather than exact LRU, and takes two
  clocks to reserve a tile that needs a slot.
- Two rows of the mutant table are waived (M12 and M17, whose payload
  differs only while its valid is low). Every other row is killed by
  its test or proved equivalent (`make mutants` prints the counts).
- `scene_small` and `scene_window` run on a build without coverage, because
  with coverage `scene_small` takes about 20 times longer. The protocol models run with
  `make model` outside CI.
- The metadata miss queue, the metadata cache's slot and result queues, the
  datapath's forwarding history and the tile banks' write buffers stay in
  flops. Their access needs a compare of every entry or they are shallower
  than the 16-word register files (see the synthesis notes).
