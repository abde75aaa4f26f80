# Cangzhou-HiZ

Cangzhou-HiZ is the depth-stencil back end of a GPU for a standalone XR headset
SoC. It takes tiles and 32-sample packets from the rasterizer, rejects hidden
tiles by hierarchical Z, tests and updates depth and stencil, and keeps the
depth, stencil and metadata surfaces in DRAM behind one 256-bit AXI4 port.
Software drives it with commands pushed over APB. The RTL is SystemVerilog for
one 450 MHz clock on ASAP7.

```
 APB ──────► cz_cmd ──── contexts, surface ────► every unit
 tiles ────► │    └───── whole-surface commands ──► cz_clear (DDPCM decoder)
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
| `make test` | Builds and runs every unit and top-level test (the CI test command) |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | Runs every planted fault in `dv/mutants.tsv` against its test |
| `make formal` | SymbiYosys proofs of the DDPCM codec at reduced size |
| `make model` | Runs the Murphi protocol models (needs the `rumur` package, outside CI) |
| `make synth` | Synthesizes the full design, or one unit with `UNIT=<unit>`, on ASAP7 with the OpenROAD flow and reports timing (outside CI) |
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
| Fine-tested samples per clock on a stream of 4x tile misses with compressed blocks, 135-cycle read latency (`miss_stream_4x`) | at least 14 | 30.09 | `make test` |
| Packets per clock on a stream of 1x RAW tile misses with dirty victims, 135-cycle read latency (`dr8_miss_stream`) | none stated | 0.133 | `make test` |
| Late-Z quads per clock, shader with random latency out of order (`late_rate`) | 1 | 0.998 | `make test` |
| Late-Z quads per clock, zero-latency shader (`late_rate_zero_latency`) | 1 | 1.000 | `make test` |
| Scoreboard late quads and early packets per clock (unit test `sb`) | 1 | 1.000 and 1.000 | `make test` |
| DDPCM encoder and decoder blocks per clock (unit tests) | 1 | 1.000 and 1.000 | `make test` |
| AXI manager read and write beats per clock, no backpressure (unit test) | 1 | 1.000 and 1.000 | `make test` |
| Metadata cache lookups with a widening each, per clock (unit test) | 1 | 0.985 | `make test` |
| Cycles from the block going idle to every unit clock enable off, worst over the top-level tests (`cz_pwr` monitor line) | at most 16 | 8 (command front end), at most 4 for the others | `make test` |
| Cycles from idle to clock enable off read over APB after random traffic (`clock_enable_idle`), worst unit | at most 16 | 11 (command front end) | `make test` |
| Full design at 2,222 ps, slow corner: cells, area, WNS, TNS | WNS 0 | not reached, ABC does not finish `cz_tile_slots` | `make synth` |
| Units alone at 2,222 ps, slow corner: worst setup slack of `meta`, `axi`, `ds`, `hiz`, `cmd`, `clear` | 0 or more | +347, +669, +565, +496, +399, +612 ps | `make synth UNIT=...` |
| Units alone: register bits of `meta`, `axi`, `ds`, `hiz`, `cmd`, `clear` | none stated | 16,363, 5,211, 17,481, 3,584, 8,163, 11,056 | `make synth UNIT=...` |

The scene figure splits into 5.15 bytes of tile reads, 6.09 of tile writes
and 0.04 of metadata and clear traffic per sample. Of the blocks written
back, 10.2 percent are QUARTER, 14.5 percent HALF and 75.3 percent RAW.

## Known issues

- Bytes per sample misses its target: 2.40 against 1.0 on the full-size
  scene (`make perf`) and 11.28 on the reduced one. With the scene's random
  order nearly every tile visit that is not rejected ends in its own
  write-back, 390 bytes for 225 samples on average at full size, and in the
  reduced scene most blocks also stay RAW (`doc/codec_study.rst`). The
  traffic split is in `doc/performance.rst`. The full-size run has not yet
  completed its image check after DECOMPRESS.
- The encoder writes RAW for some blocks that two planes could hold, because
  HALF only tries the six pairs of corner planes (a plane with one outlying
  sample, a triangle vertex inside the block). The specification defines the
  smallest format over these candidates.
- Decode of encode is proved by `make formal` only for blocks that encode as
  RAW (N = 4, W = 16, bounded at depth 26). For QUARTER and HALF blocks the
  solvers reached no decision, so the identity is checked in simulation by a
  checker bound into every encoder of the encoder unit test. The proof size
  has one-bit residual fields, which the format review found too weak.
- Late-Z quads reach 0.998 per clock with the random-latency shader, below
  the target of 1. In the same window the shader model itself returns 0.999
  quads per clock, and with a zero-latency shader the block reaches 1.000.
- The tile cache's state history covers the last 64 write-backs. A metadata
  lookup older than that when its tile is reserved could fill with stale
  block states. No test reaches this case.
- The design is far above the planned size of about 100,000 cells. Generic
  Yosys runs of single units give about 203,000 cells and 46,000 flops for
  the encoder, 119,000 and 50,000 for the decoder (the clear engine holds a
  second decoder) and 113,000 and 31,000 for the scoreboard, mostly samples
  and packets in pipeline registers.
- The OpenSTA power figure has not been produced. The Q-channel rules are
  checked by assertions in simulation, not by a proof.
- The metadata cache sustains 0.985 lookups with widenings per clock instead
  of 1, because an update's read shares the register-file read port with
  lookups when both address the same macro.
- The tile cache keeps stencil in a 16 KiB array beside the 64 KiB depth
  array, replaces slots by second chance rather than exact LRU, and takes two
  clocks to reserve a tile that needs a slot.
- Five planted faults (M04, M09, M26, M34 and M40 in `dv/mutants.tsv`)
  survive their tests. M40 drops all but the command front end from the
  drain's idle condition and survives the drain and Q-channel accept tests,
  which may mean the other terms are implied by it. Each of the other four
  changes the reset value of a register that is written before it is first
  read (M04, M09 and M26 payload or state read only under a flag, M34 the
  scoreboard's returned flags, cleared at allocation), so no test can see it.
  M26 was proved equivalent by eqy until the fill engine gained a DDPCM
  decoder, and with the decoder in the design the proof no longer finishes
  within 600 s. The eqy proofs of M04 and M09 did not finish within 10
  minutes. SymbiYosys runs on a miter of M04 that also asserts the register
  invariant did not finish either (k-induction stopped after about 5
  minutes, abc pdr after 15), and that miter is not kept. No proof has been
  run for M34 or M40. `make mutants` reports the five as known survivors. Two
  more rows are waived. Row M10 left the table when its line changed.
- Coverage is not in CI yet. The protocol models run with `make model`
  outside CI.
- `make synth` maps each module on its own, and every module except
  `cz_tile_slots` finishes. ABC did not finish `cz_tile_slots` (40 minutes,
  then an error), so there is no full-design netlist, cell count, area or
  timing. The units synthesized alone meet 2,222 ps, except the tile cache,
  which has not been synthesized, and the scoreboard and codec, whose
  per-unit runs have not been made. `make pnr` is not set up.
