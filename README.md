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
- Lossless DDPCM compression of 64-sample blocks to QUARTER (one plane) or
  HALF (two planes with a side mask), one block per clock in the encoder and
  in the decoder, with RAW as the fallback.
- Ordering scoreboard for 256 late-Z quads in flight, with per-position
  primitive order, conversion of early packets that meet a late quad, and a
  256-entry return buffer. Depth export in D24 and D32F.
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
- `doc/synthesis.rst`: the ASAP7 synthesis flow and RAM macro mapping.
- `doc/performance.rst`: DRAM traffic of the generated scene at full size and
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
| `make formal` | SymbiYosys proofs of the DDPCM codec at reduced size |
| `make model` | Runs the Murphi protocol models (needs the `rumur` package, outside CI) |
| `make synth` | Synthesizes the chip from its units (`SYN_JOBS` unit runs at a time), or one unit with `UNIT=<unit>`, on ASAP7 with the OpenROAD flow and reports timing (outside CI) |
| `make perf` | Runs the generated scene at 1,920 x 1,920 (`PERF_SCENE=1024` or `small` for the others) and splits its DRAM traffic by cause (outside CI) |
| `make power` | Reports each synthesized unit's power with OpenSTA, with activity from `scene_small` (outside CI) |

## Measured results

Each figure is printed by the test named in brackets, run by `make test`
(`METRIC` lines, collected in `build/metrics.txt`).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Fine test on cache-resident traffic, stencil off (`dr7_fine_rate`) | 32 samples per clock | 32.00 | `make test` |
| Fine test on cache-resident traffic, stencil on (`dr7_fine_rate`) | 32 samples per clock | 32.00 | `make test` |
| Tiles rejected by HiZ, metadata resident, 1x and 4x (`dr6_hiz_rate`) | 1 per clock | 1.000 | `make test` |
| DRAM bytes per fine-tested sample, two-layer scene at 256 x 256, 4x, D32F (`scene_small`) | at most 1.0 | 11.28 | `make test` |
| DRAM bytes per fine-tested sample, the full scene at 1,920 x 1,920 (`scene_full`, frame only, see `doc/performance.rst`) | at most 1.0 | 2.40 | `make perf` |
| Fine-tested samples per clock over the full scene's frame (`scene_full`) | none stated | 13.88 | `make perf` |
| Power of `cmd`, `hiz`, `ds`, `sb` and `axi`, OpenSTA at the slow corner with `scene_small` activity on 1 to 4 % of the pins | printed, not gated | 142.4 mW | `make power` |
| Fine-tested samples per clock on a stream of 4x tile misses with compressed blocks, 135-cycle read latency (`miss_stream_4x`) | at least 14 | 30.10 | `make test` |
| Packets per clock on a stream of 1x RAW tile misses with dirty victims, 135-cycle read latency (`dr8_miss_stream`) | none stated | 0.133 | `make test` |
| Late-Z quads per clock, shader with random latency out of order (`late_rate`) | 1 | 0.998 | `make test` |
| Late-Z quads per clock, zero-latency shader (`late_rate_zero_latency`) | 1 | 1.000 | `make test` |
| Scoreboard late quads and early packets per clock (unit test `sb`) | 1 | 1.000 and 1.000 | `make test` |
| DDPCM encoder and decoder blocks per clock (unit tests) | 1 | 1.000 and 1.000 | `make test` |
| AXI manager read and write beats per clock, no backpressure (unit test) | 1 | 1.000 and 1.000 | `make test` |
| Metadata cache lookups with a widening each, per clock (unit test) | 1 | 0.985 | `make test` |
| Cycles from the block going idle to every unit clock enable off, worst over the top-level tests (`cz_pwr` monitor line) | at most 16 | 8 (command front end), at most 4 for the others | `make test` |
| Cycles from idle to clock enable off read over APB after random traffic (`clock_enable_idle`), worst unit | at most 16 | 11 (command front end) | `make test` |
| Full design at 2,222 ps, slow corner: cells, register bits, worst setup slack, TNS | WNS 0 | 1,714,276 cells, 222,423 register bits; -114,325 ps worst and 385 violating endpoints, every one through the unbuffered synchronized reset (see known issues); +38.8 ps worst and no violation with the reset synchronizer cut | `make synth` |
| RTL line coverage, unit and top-level tests merged (`scene_small` runs without coverage) | at least 90 % | 98.7 % | `make coverage` |
| RTL branch coverage (arms of if, case and ?:) | at least 90 % | 97.9 % | `make coverage` |
| Test plan cover points hit | every one, or waived with a reason | 149 of 154, 5 waived | `make coverage` |
| Units alone at 2,222 ps, slow corner: worst setup slack of `meta`, `axi`, `ds`, `hiz`, `cmd` | 0 or more | +368, +657, +303, +563, +476 ps | `make synth UNIT=...` |
| Units alone: register bits of `meta`, `axi`, `ds`, `hiz`, `cmd` | none stated | 16,363, 5,211, 17,488, 3,584, 6,258 | `make synth UNIT=...` |
| Tile cache alone (`tile`): cells, register bits, worst setup slack | slack 0 or more | 1,096,636, 126,394, +47 ps | `make synth UNIT=tile` |
| Scoreboard alone (`sb`): cells, register bits, worst setup slack | slack 0 or more | 144,783, 25,189, +320 ps | `make synth UNIT=sb` |
| Clear engine alone (`clear`, decoding in the tile cache): cells, register bits, worst setup slack | slack 0 or more | 95,528, 16,169, +122 ps | `make synth UNIT=clear` |
| Depth export stage alone (`export`): cells, register bits, worst setup slack | slack 0 or more | 24,036, 3,290, +694 ps | `make synth UNIT=export` |
| DDPCM encoder alone: cells, register bits, worst setup slack | slack 0 or more | 269,272, 20,383, +536 ps | `make synth UNIT=codec` |
| DDPCM decoder alone: cells, register bits, worst setup slack | slack 0 or more | 170,882, 22,132, +744 ps | `make synth UNIT=codec` |

The scene figure splits into 5.15 bytes of tile reads, 6.09 of tile writes
and 0.04 of metadata and clear traffic per sample. Of the blocks written
back, 10.2 percent are QUARTER, 14.5 percent HALF and 75.3 percent RAW.

## Known issues

- Bytes per sample misses its target: 2.40 against 1.0 on the full-size
  scene (`make perf`) and 11.28 on the reduced one. With the scene's random
  order nearly every tile visit that is not rejected ends in its own
  write-back, 390 bytes for 225 samples on average at full size, and in the
  reduced scene most blocks also stay RAW (`doc/codec_study.rst`). The
  traffic split is in `doc/performance.rst`. At full size the frame's HiZ
  answers and pass masks were checked, but the image check after DECOMPRESS
  has not completed. The 1,024 x 1,024 run (2.36) passed its full image check.
  Reaching 1.0 would need reuse between tile visits that a 64 KiB cache does
  not give on this scene, or a denser format than QUARTER.
- The encoder writes RAW for some blocks that two planes could hold, because
  HALF only tries the six pairs of corner planes (a plane with one outlying
  sample, a triangle vertex inside the block). The specification defines the
  smallest format over these candidates.
- Decode of encode is proved by `make formal` in parts at N = 4, W = 36: the
  format rules decode their own QUARTER, HALF and RAW images, the decoder
  returns the rules' block for any QUARTER or HALF image (bounded, depth 31),
  and the encoder writes the rules' QUARTER image (bounded, depth 32). The
  encoder's HALF image (`encode_half`) is not decided, so it is checked
  against the rules in simulation only, and joining the parts into one
  identity for a stream of blocks is an argument in the codec notes, not a
  proof. End to end, the identity is proved only for RAW blocks at W = 16.
- Late-Z quads reach 0.998 per clock with the random-latency shader, below
  the target of 1. In the same window the shader model itself returns 0.999
  quads per clock, and with a zero-latency shader the block reaches 1.000.
- The tile cache's 64-entry state history must cover every writing job
  between a tile's metadata lookup and its reservation. The bound is 54 by
  counting, and a simulation assertion (`history_covers_lookup`) checks it
  with a lookup window of 22 tiles taken from the units' depths rather than a
  stamp carried from the metadata cache. The worst age seen is 56 of 64
  (conservative). `tile_history_window` fails on a copy whose ring holds 32
  records.
- The design is far above the planned size of about 100,000 cells: the chip
  run gives 1,714,276 cells and 222,423 register bits (`make synth`). The
  tile cache alone is 1,096,636 cells, of which the write-back engine with
  the DDPCM encoder is 448,008 and the fill engine with the shared decoder
  348,195, and its bank pipelines hold 23,201 register bits. Most of the
  rest is samples and packets in pipeline registers. Reaching the plan
  would need a narrower datapath between the banks and the codec (fewer
  blocks per clock through the encoder and decoder than one whole block) or
  a smaller tile cache. We propose to measure the rate a half-width codec
  keeps before deciding.
- The power figure (`make power`) covers `cmd`, `hiz`, `ds`, `sb` and `axi`
  only, and the simulation activity annotates 1 to 4 % of their pins, so it
  mostly reflects OpenSTA's default activity. The tile cache, the metadata
  cache, the clear engine and the codec are not in it. The Q-channel rules
  are checked by assertions in simulation, not by a proof.
- The metadata cache sustains 0.985 lookups with widenings per clock instead
  of 1, because an update's read shares the register-file read port with
  lookups when both address the same macro.
- The tile cache keeps stencil in a 16 KiB array beside the 64 KiB depth
  array, replaces slots by second chance rather than exact LRU, and takes two
  clocks to reserve a tile that needs a slot.
- Four planted faults (M04, M09, M26 and M34 in `dv/mutants.tsv`) survive
  their tests. Each changes the reset value of a register that is written
  before it is first read (M04, M09 and M26 payload or state read only under
  a flag, M34 the scoreboard's returned flags, cleared at allocation), so no
  test can see it, and none of the four has a finished equivalence proof.
  The eqy config of M04 proves 18 of its 20 pieces, and the two whose
  multipliers take the changed register as an operand stay undecided after
  10 to 15 minutes of k-induction and abc pdr. With its request queues cut
  out as shared ports, the eqy run of M09 proves 43 of 67 pieces before a
  piece stays undecided. The eqy run of M26, with the shared decoder module
  cut out, proves 32 of 74 pieces and is stopped by the runner's 600 s limit
  on the fill engine's bank write data (`fdw_depth_o`). The induction
  miter of M34 did not decide within 20 minutes. `make mutants` reports the
  four as known survivors. Two more rows are waived. Rows M10, M23 and M36
  left the table when their lines changed or their module was removed.
- Five test plan cover points are not sampled and are waived in
  `dv/coverage_waivers.txt`: a Q-channel deny for a queued command and for an
  open draw, and a request during CLEAR, FLUSH and DECOMPRESS.
- `scene_small` runs on a build without coverage, because with coverage it
  takes about 20 times longer. The protocol models run with `make model`
  outside CI.
- The chip run of `make synth` fails timing only through the synchronized
  reset. Its output drives 39,772 loads through one cell, because there is
  no buffer tree before placement, and the power controller's outputs and
  clock-gate enables and 363 scoreboard registers take the reset as data.
  With the synchronizer cut, the report of the same netlist meets the clock (worst slack +38.8 ps). These paths are left to placement, which buffers the net;
  `make pnr` is not set up, so they have not been timed with a buffer tree.
- The metadata miss queue, the metadata cache's slot and result queues, the
  datapath's forwarding history and the tile banks' write buffers stay in
  flops. Their access needs a compare of every entry or they are shallower
  than the 16-word register files (see the synthesis notes).
