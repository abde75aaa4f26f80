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

The notes in `doc/` are:

- Cangzhou-HiZ interface specification: the ports, registers and memory.
- Microarchitecture, and one microarchitecture note per unit.
- Design review: failing cases worked through the design, and their tests.
- Top-level test plan and Top-level testbench: verification.
- Protocol models: the Murphi models of the bounds protocol and the
  scoreboard pipeline.
- DDPCM format study: the share of each block format on the generated scene.
- Synthesis: the ASAP7 synthesis and layout flows and RAM macro mapping.
- Performance: DRAM traffic of the generated scene, its floor, and the power
  figure.

`include/cz_regs.h` is the register and command header for software.

## Running

Needs Verilator 5.052, slang, Yosys with `read_slang`, eqy, SymbiYosys with bitwuzla and yices, Python 3 and make. The targets outside CI also need the OpenROAD flow with the ASAP7 platform (`FLOW_HOME`), Icarus Verilog and OpenSTA.

| Command | What it does |
|---|---|
| `make test` | Builds every bench and runs every unit and top-level test in `dv/regress.list` (the CI test command). `scene_small` and `scene_window` run on a build without coverage and every other test with coverage. `scene_full` and `scene_1024` are not in the list and run only in `make perf` |
| `make coverage` | Merges the coverage files of the last `make test` and checks 90 % of RTL lines and branches, the test plan's cover points and the RTL's cover properties (each hit in some bench, every instance merged, or waived with a reason) |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | Runs every planted fault in `dv/mutants.tsv` (deliberate test bugs, applied to copies) against its test |
| `make formal` | SymbiYosys proofs at reduced size of the DDPCM codec, the scoreboard, the tile cache's slot table, fill engine and state history, the AXI manager and the HiZ test, and at full size of the command front end's FIFO overflow against decoder errors (see Proofs below) |
| `make model` | Runs the Murphi protocol models (needs the `rumur` package, outside CI) |
| `make synth` | Synthesizes the chip from its units (`SYN_JOBS` unit runs at a time), or one unit with `UNIT=<unit>`, on ASAP7 with the OpenROAD flow and reports timing (outside CI) |
| `make pnr` | Lays out units through the OpenROAD flow on ASAP7 (`RUN=<run>` for one) and checks routing, router DRC and setup, hold, recovery and removal slack at WC and BC (outside CI) |
| `make gate` | Gate-level checks on the chip netlist of `make synth` (outside CI): `gate-reset` starts it from X in Icarus with the platform's cell models and fails on any unknown control output after reset, `gate-cells` writes cell models from the liberty files for the cells the netlist uses and compares each with the platform's model, and `gate-smoke` runs a top-level test on a Verilator build with those models, with the units named in `GATE_RTL_UNITS` taken from RTL |
| `make perf` | Runs the generated scene at 1,920 x 1,920 (`PERF_SCENE=window`, `1024` or `small` for the others), splits its DRAM traffic by cause and computes its floor (outside CI) |
| `make power` | Reports each synthesized unit's power with OpenSTA at the slow corner, with `scene_window` activity mapped onto every netlist's flops and ports, and fails if a unit has less than 90 % of its sequential outputs annotated (outside CI) |

## Measured results

The last column names the make target that measured each figure. Figures of
`make test` are printed by the test named in brackets as `METRIC` lines,
collected in `build/metrics.txt`. The AXI manager and metadata cache rates
and the `cz_pwr` monitor line are plain lines of the test logs in
`build/logs`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Fine test on cache-resident traffic, stencil off (`dr7_fine_rate`) | 32 samples per clock | 32.00 | `make test` |
| Fine test on cache-resident traffic, stencil on (`dr7_fine_rate`) | 32 samples per clock | 32.00 | `make test` |
| Tiles rejected by HiZ, metadata resident, 1x and 4x (`dr6_hiz_rate`) | 1 per clock | 1.000 | `make test` |
| DRAM bytes per fine-tested sample, 512 x 512 window of the full-size two-layer scene, 4x, D32F (`scene_window`) | at most 1.0 | 2.309 (floor of the formats and cache on the visits of an earlier run: 2.266) | `make test`, floor by `make perf PERF_SCENE=window` on the RTL before the fill read planner |
| DRAM bytes per fine-tested sample, two-layer scene at 256 x 256 with small triangles, 4x, D32F (`scene_small`) | at most 1.0 | 11.24 | `make test` |
| DRAM bytes per fine-tested sample, the full scene at 1,920 x 1,920 (`scene_full`, frame only, see the performance notes, RTL before the fill read planner) | at most 1.0 | 2.396 (floor of the formats and cache on the run's visits: 2.346) | `make perf` |
| Fine-tested samples per clock over the full scene's frame (`scene_full`) | none stated | 13.76 | `make perf` |
| Power of every unit, OpenSTA at the slow corner with `scene_window` activity on 99.1 to 100 % of each unit's sequential outputs, netlists of `make synth` (`join` and `pwr` from `make synth UNIT=join`, `UNIT=pwr`), gated clocks | printed, not gated | 353.5 mW (tile cache 153.8, metadata cache 95.0, scoreboard 71.1); 381.5 mW with clocks always on | `make power` |
| Fine-tested samples per clock on a stream of 4x tile misses with compressed blocks, metadata resident, 135-cycle read latency (`miss_stream_4x`) | at least 14 | 30.10 | `make test` |
| Packets per clock on a stream of 1x RAW tile misses with dirty victims, 135-cycle read latency (`dr8_miss_stream`) | none stated | 0.133 | `make test` |
| Late-Z quads per clock, shader with random latency out of order (`late_rate`) | 1 | 0.998 | `make test` |
| Late-Z quads per clock, zero-latency shader (`late_rate_zero_latency`) | 1 | 1.000 | `make test` |
| Late-Z quads per clock, zero-latency shader, 512 x 256 D24, ALWAYS with depth writes, at 1x, 2x and 4x (`late_rate_zero_latency_write`) | 1 | 1.000, 1.000 and 1.000 | `make test` |
| Late-Z quads per clock as above, on 100 tile positions (48 at 4x) drawn at random, repeats allowed, made resident and visited in a fixed cyclic order for 2,000 beats, each tile's packets in random slot order, worst of six sets at 1x and three at 2x and 4x (`late_rate_random_resident`) | 1 | 1.000, 1.000 and 1.000 | `make test` |
| Scoreboard late quads and early packets per clock (unit test `sb`) | 1 | 1.000 and 1.000 | `make test` |
| DDPCM encoder and decoder blocks per clock (unit tests) | 1 | 1.000 and 1.000 | `make test` |
| AXI manager read and write beats per clock, no backpressure (unit test) | 1 | 1.000 and 1.000 | `make test` |
| Metadata cache lookups with a widening each, per clock (unit test) | 1 | 0.985 | `make test` |
| Cycles from the block going idle to every unit clock enable off, worst over the top-level tests (`cz_pwr` monitor line) | at most 16 | 8 (command front end), at most 4 for the others | `make test` |
| Cycles from idle to clock enable off read over APB after random traffic (`clock_enable_idle`), worst unit | at most 16 | 13 (command front end) | `make test` |
| Full design at 2,222 ps, slow corner, data pins (recovery and removal left to layout): cells, register bits, worst setup slack, violating endpoints | WNS 0 | 1,798,901 cells, 232,547 register bits, +87.2 ps, none | `make synth` |
| Chip netlist of `make synth` started from X in Icarus: control outputs unknown in the 32 cycles after reset | none | none | `make gate-reset` |
| Cell models of `make gate-cells` against the platform's models, every cell type of the chip netlist | all match | 77 of 77 match | `make gate-cells` |
| Top-level test `smoke` on the whole chip netlist of `make synth` (1,798,785 cells besides the macros, cell models of `make gate-cells`) | passes | passes (Verilator 6.29 GB); its compile, killed for memory beside a layout, was finished by the recipe's own compile and run commands | `make gate-smoke` |
| RTL line coverage, unit and top-level tests merged (`scene_small` and `scene_window` run without coverage) | at least 90 % | 100.0 % (11 lines waived) | `make coverage` |
| RTL branch coverage (arms of if, case and ?:) | at least 90 % | 100.0 % of 1,810 (9 branches waived) | `make coverage` |
| Test plan cover points hit | every one, or waived with a reason | 166 of 166, none waived | `make coverage` |
| RTL cover properties hit, every instance in every bench merged | every one, or waived with a reason | 118 of 118, none waived | `make coverage` |
| Units alone at 2,222 ps, slow corner: worst setup slack of `axi`, `ds`, `hiz`, `cmd` | 0 or more | +657, +564, +585, +443 ps | `make synth` |
| Units alone: register bits of `axi`, `ds`, `hiz`, `cmd` | none stated | 5,211, 17,488, 3,632, 6,258 | `make synth` |
| Tile cache alone (`tile`): cells, register bits, worst setup slack | slack 0 or more | 1,174,586, 136,096, +86 ps | `make synth` |
| Scoreboard alone (`sb`): cells, register bits, worst setup slack | slack 0 or more | 144,283, 25,193, +422 ps | `make synth` |
| Metadata cache alone (`meta`, with the lookup limit): cells, register bits, worst setup slack | slack 0 or more | 135,417, 16,730, +346 ps | `make synth` |
| Clear engine alone (`clear`, decoding in the tile cache): cells, register bits, worst setup slack | slack 0 or more | 94,016, 16,170, +369 ps | `make synth` |
| Depth export stage alone (`export`): cells, register bits, worst setup slack | slack 0 or more | 24,036, 3,290, +694 ps | `make synth` |
| DDPCM encoder alone: cells, register bits, worst setup slack | slack 0 or more | 269,272, 20,383, +536 ps | `make synth UNIT=codec` |
| DDPCM decoder alone: cells, register bits, worst setup slack | slack 0 or more | 170,882, 22,132, +744 ps | `make synth UNIT=codec` |

The `scene_window` figure splits into 0.501 bytes of tile reads, 1.701 of
tile writes (0.725 in QUARTER, 0.639 in HALF and 0.325 in RAW blocks, and
0.011 in write beats with no strobes) and 0.108 of metadata, clear and query
traffic per sample (`make test`). Of the written blocks in the final
metadata, 69.3 percent are QUARTER, 24.0 percent HALF and 6.7 percent RAW.
`make perf PERF_SCENE=window`, run on the RTL before the fill read planner,
gave 0.506, 1.700 and 0.107 from the scene trace and
checked that the last written format of every block is the state in its
metadata entry. The `scene_small` figure splits into 5.11 bytes of tile
reads, 6.09 of tile writes and 0.04 of metadata and clear traffic, with 75.3
percent of the written blocks in its final metadata RAW (`make test`).

The block synthesizes to 1,798,901 cells and 232,547 register bits
(`make synth`). The tile cache is 1,174,586 of them, of which the write-back
engine with the DDPCM encoder is 432,362 and the fill engine with the shared
decoder 350,475 (`make synth`), because both codecs take a whole 64-sample
block per clock.

### Layout

Each row was measured by `make pnr RUN=<run>` at 2,222 ps on the current
constraints and passed. The minimum port delays are 30 ps at inputs and -6 ps
at outputs. Once the clock tree is built, every port delay counts from the
clock pin of the register that the tree reaches last at WC, in each corner
with its own arrival, and is widened by the margins that separate that
register from our earliest and latest register at the worst corner (input
hold, output setup and output hold in ps in the table, and input setup, which is
at most 0.1 ps).
`syn/pnr_check.py` works the margins out again from the finished tree and
fails a run that is short of them. The target is no unrouted net, no router
DRC violation and every slack 0 or more, and slacks are in ps from the final
layout with extracted parasitics. Besides what the table names, every run
leaves out the rest of the chip. None of these rows contains RTL changed
since its run.

| Run | Top and settings | Leaves out | Cells | Margins (in hold, out setup, out hold) | WC setup | WC hold | WC recovery | WC removal | BC setup | BC hold | BC recovery | BC removal | Unrouted | DRC |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `pwr` | `cz_pwr`, hold margin 10 ps | the rest of the chip | 342 | 4.8, 22.3, 17.4 | +577.4 | +17.4 | +1,886.5 | +18.1 | +736.7 | +25.9 | +1,991.1 | +24.2 | 0 | 0 |
| `join` | `cz_pkt_join`, 35 %, hold margin 20 ps | the rest of the chip | 14,627 | 48.2, 58.9, 10.7 | +570.7 | +46.6 | +1,900.1 | +45.0 | +1,048.0 | +19.8 | +1,986.6 | +18.6 | 0 | 0 |
| `ds_lane` | `cz_ds_lane` | the other 31 lanes and the rest of the depth stage | 1,197 | 2.1, 6.7, 4.7 | +461.2 | +63.2 | none | none | +1,057.1 | +44.6 | none | none | 0 | 0 |
| `clear_mul` | `cz_clear_mul` at its instance widths | the rest of the clear engine | 703 | 1.4, 8.0, 6.6 | +1,160.0 | +46.8 | +1,897.2 | +33.0 | +1,359.5 | +35.7 | +2,001.6 | +25.3 | 0 | 0 |
| `ds_count` | `cz_ds_count`, hold margin 10 ps | the forward stage, lanes, result FIFO and stage control | 3,335 | 3.5, 15.5, 12.0 | +744.0 | +37.3 | +1,593.3 | +21.8 | +1,178.1 | +31.8 | +1,834.0 | +24.0 | 0 | 0 |
| `meta_maint` | `cz_meta_maint`, 9 %, hold margin 10 ps | the tag pipeline, the execute pipeline and the miss handling | 4,032 | 0.9, 3.5, 2.6 | +275.1 | +25.8 | +2,007.6 | +54.3 | +604.7 | +25.8 | +2,046.3 | +35.2 | 0 | 0 |
| `clear_walk` | `cz_clear_walk`, hold margin 20 ps | the rest of the clear engine | 15,344 | 68.4, 81.6, 13.1 | +400.7 | +62.4 | +1,572.7 | +62.7 | +616.3 | +13.6 | +1,816.5 | +25.4 | 0 | 0 |
| `tile_hist` | `cz_tile_hist` | the rest of the tile cache | 12,004 | 11.7, 26.2, 14.5 | +63.6 | +42.6 | +1,875.0 | +20.2 | +473.4 | +27.5 | +1,962.6 | +15.8 | 0 | 0 |
| `tile_group` | `cz_tile_slot_group` | the other seven slot groups and the rest of the tile cache | 14,807 | 12.6, 26.5, 13.9 | +200.1 | +73.3 | +1,622.7 | +21.6 | +515.7 | +34.5 | +1,840.0 | +21.5 | 0 | 0 |
| `clear_wr` | `cz_clear_wr` | the rest of the clear engine | 18,443 | 11.4, 26.9, 15.5 | +467.5 | +53.4 | +1,921.4 | +33.0 | +1,028.0 | +33.5 | +1,999.5 | +22.4 | 0 | 0 |
| `hiz` | `cz_hiz`, hold margin 20 ps | the rest of the chip | 24,915 | 17.3, 33.8, 16.5 | +453.9 | +47.2 | +1,714.0 | +35.0 | +689.5 | +27.9 | +1,883.2 | +25.8 | 0 | 0 |
| `axi_rd` | `cz_axi_rd`, 35 %, hold margin 20 ps | the write side of the AXI manager | 19,748 | 65.8, 73.3, 7.5 | +134.4 | +44.4 | +1,790.6 | +62.7 | +668.2 | +14.2 | +1,919.7 | +29.0 | 0 | 0 |
| `sb_table` | `cz_sb_table` at 64 entries, 35 %, hold margin 10 ps | the lookup, the release, the visit records and the FIFOs of the scoreboard | 14,676 | 102.7, 111.7, 8.9 | +260.1 | +31.2 | +1,377.3 | +161.5 | +602.3 | +7.1 | +1,727.0 | +35.6 | 0 | 0 |
| `cmd` | `cz_cmd`, hold margin 10 ps | the rest of the chip | 45,818 | 53.7, 67.5, 13.8 | +120.5 | +40.4 | +1,212.9 | +93.3 | +472.9 | +8.8 | +1,631.8 | +45.4 | 0 | 0 |
| `axi_wr` | `cz_axi_wr`, 35 % | the read side of the AXI manager | 36,091 | 27.8, 43.4, 15.6 | +65.6 | +36.3 | +1,468.3 | +12.5 | +776.3 | +16.4 | +1,754.9 | +12.0 | 0 | 0 |
| `tile_bank` | `cz_tile_bank`, 30 %, 10 um macro halo, hold buffers 40 %, hold margin 10 ps | the other seven banks and the rest of the tile cache | 47,646 | 67.4, 79.1, 11.7 | +25.1 | +37.9 | +1,109.2 | +68.4 | +369.4 | +11.9 | +1,547.5 | +44.2 | 0 | 0 |
| `meta_miss` | `cz_meta_miss` | the tag pipeline, the maintenance side and the execute pipeline | 41,620 | 21.9, 39.2, 17.3 | +200.7 | +50.3 | +1,750.7 | +4.0 | +486.2 | +27.5 | +1,904.0 | +7.7 | 0 | 0 |
| `export` | `cz_ds_export`, 25 %, hold margin 20 ps | the rest of the chip | 27,070 | 28.4, 45.7, 17.2 | +534.8 | +29.9 | +1,981.0 | +47.0 | +720.9 | +25.5 | +2,013.7 | +26.9 | 0 | 0 |
| `sb_release` | `cz_sb_release`, macro tree, hold margin 30 ps | the table, the lookup, the visit records and the FIFOs of the scoreboard | 25,521 | 29.1, 49.5, 20.4 | +84.9 | +70.2 | +1,867.8 | +133.1 | +412.7 | +18.2 | +1,972.8 | +61.4 | 0 | 0 |
| `enc` | `cz_ddpcm_enc` at a 4 x 4 block, 16-bit samples | the tile cache around the encoder | 36,470 | 14.5, 28.8, 14.3 | +857.7 | +37.9 | +2,008.0 | +28.1 | +1,214.4 | +26.9 | +2,034.5 | +21.3 | 0 | 0 |
| `ds_fwd` | `cz_ds_fwd`, 35 % | the lanes, counters and the rest of the depth stage | 37,833 | 23.6, 42.2, 18.6 | +232.2 | +39.1 | +1,922.2 | +13.6 | +532.2 | +19.0 | +1,995.1 | +12.1 | 0 | 0 |
| `dec` | `cz_ddpcm_dec` at a 4 x 4 block, 32-bit samples | the tile cache around the decoder | 40,622 | 17.1, 32.5, 15.4 | +483.7 | +53.8 | +1,931.9 | +24.6 | +1,065.8 | +29.0 | +2,000.4 | +15.9 | 0 | 0 |
| `sb_lookup` | `cz_sb_lookup` at 64 entries, 25 % | the table, the release, the visit records and the FIFOs of the scoreboard | 38,011 | 21.6, 39.4, 17.8 | +70.9 | +36.4 | +1,879.2 | +31.3 | +486.1 | +21.3 | +1,978.6 | +18.7 | 0 | 0 |

`meta_tag` passed on the current minimum delays with the earlier port clock,
a clock generated at the last register with the tree's skew as uncertainty,
which takes the clock's early latency from BC and its late latency from WC in
both corners. That bounds every port check of the current delays from the
pessimistic side, so the row stands: 41,419 cells, 58.4 ps uncertainty, WC
setup +39.1, hold +25.4, recovery +1,252.7, removal +25.0, BC setup +647.4,
hold +3.8, recovery +1,543.6, removal +49.4, nothing unrouted and no DRC
violation (`make pnr RUN=meta_tag`, `cz_meta_tag` with 2 register files, hold
margin 10 ps, without the maintenance side, the execute pipeline and the miss
handling).

`ds_lane` has no asynchronous reset pin, so it has no recovery or removal
check. `axi` whole, the other row of the layout table in the Makefile, has
no layout and is listed under Known issues.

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
| Command front end errors | register file, 64-word FIFO and decoder, free APB requester with setup before access | the FIFO never holds more than 64 words, and no push into a full FIFO falls in the clock of a decoder error | unbounded (k-induction) |

Every property but the state history's refill rule also runs as a concurrent
assertion or a bound checker at full size in `make test`, where the refill
rule is checked by the reference images. `make mutants` runs the induction
proofs that show rows M04, M09, M26 and M34 of the mutant table equivalent.

## Known issues

- Bytes per sample misses its target of 1.0 (2.309 on `scene_window` and
  11.24 on `scene_small` in `make test`, 2.396 at full size in `make perf` on
  the RTL before the fill read planner),
  because nearly every tile visit that is not rejected ends in its own
  write-back, and the formats and cache allow no less than 2.266 on the
  window's visits (`make perf PERF_SCENE=window`).
- The encoder writes RAW for some blocks that two planes could hold, because
  HALF tries only the six pairs of corner planes, over which the
  specification defines the smallest format.
- Decode of encode is proved for one block at a time, and every codec proof
  is bounded, so a stream of blocks with stalls rests on `flow` and `order`.
  The single-task `encode_half` is not decided, and staged tasks prove it.
- The scoreboard and AXI proofs are bounded, because abc pdr found no
  invariant (`guard_pdr` and `responses_pdr`, about 5 minutes each in
  `make formal FORMAL_RUNS=axi/cz_axi.sby:guard_pdr`). With two streams the
  AXI guard stops at depth 8, before a read waits for a B, which only the
  one-stream `guard_small` reaches, because `guard_deep` did not pass depth 9
  in 4 minutes. `responses_deep` passed depth 12 once in 492 s, over the
  per-task budget, so `make formal` runs `responses` at depth 11.
- Scoreboard progress is proved as a bound on the releases that pass a
  returned head quad, not in cycles, because the wait in cycles also depends
  on release credit, which the proof does not bound.
- The tile cache fill proof runs at 2 jobs and 2 slots, because at 4 and 4
  neither k-induction nor abc pdr finished. The slot table proof assumes
  maintenance only with no reservation, which `own_maint_alone` checks in
  simulation.
- `own_victim_unpinned` fails on its planted fault only a clock after the
  victim register's own checks, which see it first, and `own_part_once_ab`
  only with `own_done_b_current`. The fill checker's gather rule is reached
  only in `backpressure` and `fill_error`, the tests in which a fill write
  waits for a gather.
- The HiZ proof covers one tile without forwarding or widening, and the
  Q-channel rules are checked by simulation assertions only.
- Late-Z quads reach 0.998 per clock with the random-latency shader, below
  the target of 1, and 1.000 with a zero-latency shader (`make test`).
- Release 1.0 is not declared, because layout has passed on the current
  port constraints only for the rows of the Layout table.
- `sb_lookup` is laid out at 64 entries, as `sb_table` is, because at the
  chip's 256 entries detailed routing of its wide die was killed for memory
  at 24.2 GB (synthesis notes).
- `axi` whole came through CTS and global routing and was stopped in
  detailed routing for memory, so the AXI manager is laid out as its two
  halves, `axi_rd` and `axi_wr`.
- Only `sb_release` gives its macros' clock pins a tree of their own, because
  it needed one (register file clock pins up to 320 ps after its last
  register, `make pnr RUN=sb_release`). The other macro rows would need
  layout again to take it.
- The tile cache's fill engine, the metadata cache's execute pipeline, the
  clear engine's tile engine, the scoreboard whole and a group of depth stage
  lanes have no layout row, because each is above the 45,000-cell routing
  budget or has no module. The scoreboard's visit records (`cz_sb_visit`)
  have no layout row either, and were not laid out. The scoreboard stays above it at every parameter
  size, because its four FIFOs alone take 44,600 cells (synthesis notes,
  "What each run leaves out"). The codecs are laid out at a 4 x 4 block.
- The power figure (`make power`) has no clock tree, wire or macro power,
  because the synthesized netlists and the macros' liberty views have none.
- The metadata cache sustains 0.985 lookups with widenings per clock
  (`make test`), because an update's read shares the register-file read port
  with lookups to the same macro.
- The tile cache keeps stencil in a 16 KiB array beside the 64 KiB depth
  array, replaces slots by second chance rather than exact LRU, and takes two
  clocks to reserve a tile that needs a slot.
- Mutants M12 and M17 are waived, because their payload differs only while
  its valid is low (`make mutants` prints the counts).
- `scene_small` and `scene_window` run without coverage, because with
  coverage `scene_small` runs many times longer. The protocol models run
  with `make model` outside CI.
- The metadata miss queue, the metadata cache's slot and result queues, the
  depth stage's forwarding history and the tile banks' write buffers stay in
  flops, because every entry is compared each clock or the array is shallower
  than 16 words (synthesis notes, "RAM macros").
