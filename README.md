# Cangzhou-HiZ

Cangzhou-HiZ is the depth-stencil back end of a GPU for a standalone XR headset
SoC. It takes tiles and 32-sample packets from the rasterizer, rejects hidden
tiles by hierarchical Z, tests and updates depth and stencil, and keeps the
depth, stencil and metadata surfaces in DRAM behind one 256-bit AXI4 port.
Software drives it with commands pushed over APB. The RTL is SystemVerilog for
one 450 MHz clock on ASAP7.

```
 APB ──────► cz_cmd ──── contexts, surface ────► every unit
 tiles ────► │    └───── whole-surface commands ──► cz_clear
             ▼
       cz_meta_cache ──► cz_hiz ──► cz_tile_cache ──► cz_hiz commit ──► HiZ answers
                                                            │ tile jobs
 packets ────────────────────────────► cz_pkt_join ◄───────┘
                                             ▼
                                          cz_ds ◄──► tile cache banks
                                             └──► results
 cz_cmd, cz_meta_cache, cz_tile_cache, cz_clear ──► cz_axi_mst ──► AXI4
```

## Features

Built in this release:

- Command front end with an APB register file, a 64-word command FIFO,
  eight shadowed draw contexts, fences, interrupts and performance counters.
- Metadata cache (32 KiB, 4-way, write-back) holding each tile's HiZ bounds,
  block states and stencil-cleared bit.
- Hierarchical-Z test of one tile per clock with min and max bounds, depth
  clamp of the tile range, the stencil side-effect guard and forwarding of
  pending widenings.
- Tile cache of 64 KiB of depth in eight banks plus a stencil array, with
  tile reservation, non-blocking fills, clear-value fills and write-back of
  dirty tiles.
- Depth-stencil datapath of 32 samples per clock with all eight compare
  functions, depth bounds, depth clamp, D24 and D32F, and front and back
  stencil.
- Fast clear of one or both planes by metadata, DECOMPRESS and FLUSH.
- Occlusion queries on eight slots, with 64-bit results written to memory.
- AXI4 manager with one ID per stream, a read-after-write guard, write
  coalescing and error capture.

Blocks are stored RAW in this release. The known-issues list below names what
is not built yet.

## Documents

- `doc/interface.rst`: the specification at the ports, registers and memory.
- `doc/microarchitecture.rst` and `doc/uarch_*.rst`: unit structure.
- `doc/design_review.rst`: cases found against the plan and their tests.
- `doc/test_plan.rst`, `doc/testbench.rst`: verification.
- `doc/protocol_models.rst`: the Murphi models of the bounds protocol.
- `doc/synthesis.rst`: the ASAP7 synthesis flow and RAM macro mapping.
- `include/cz_regs.h`: register and command header for software.

## Running

Needs Verilator 5.052, slang, Yosys with `read_slang`, eqy, Python 3 and make.

| Command | What it does |
|---|---|
| `make test` | Builds and runs every unit and top-level test (the CI test command) |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | Runs every planted fault in `dv/mutants.tsv` against its test |
| `make model` | Runs the Murphi protocol models (needs the `rumur` package, outside CI) |
| `make synth` | Synthesizes the full design, or one unit with `UNIT=<unit>`, on ASAP7 with the OpenROAD flow and reports timing (outside CI) |

## Measured results

Each figure is printed by the test named in brackets, run by `make test`
(`METRIC` lines, collected in `build/metrics.txt`).

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Fine test on cache-resident traffic, stencil off (`dr7_fine_rate`) | 32 samples per clock | 32.00 | `make test` |
| Fine test on cache-resident traffic, stencil on (`dr7_fine_rate`) | 32 samples per clock | 32.00 | `make test` |
| Tiles rejected by HiZ, metadata resident, 1x and 4x (`dr6_hiz_rate`) | 1 per clock | 1.000 | `make test` |
| DRAM bytes per fine-tested sample, two-layer scene at 256 x 256, 4x, D32F (`scene_small`) | at most 1.0 | 12.68 | `make test` |
| Packets per clock on a stream of tile misses, 135-cycle memory latency (`dr8_miss_stream`) | none stated | 0.076 | `make test` |
| AXI manager read and write beats per clock, no backpressure (unit test) | 1 | 1.000 and 1.000 | `make test` |
| Metadata cache lookups with a widening each, per clock (unit test) | 1 | 0.985 | `make test` |
| Full design at 2,222 ps, slow corner: cells, area, WNS, TNS | WNS 0 | not reached, ABC does not finish `cz_tile_slots` | `make synth` |
| Units alone at 2,222 ps, slow corner: worst setup slack of `meta`, `axi`, `ds`, `hiz`, `cmd`, `clear` | 0 or more | +347, +669, +565, +496, +399, +612 ps | `make synth UNIT=...` |
| Units alone: register bits of `meta`, `axi`, `ds`, `hiz`, `cmd`, `clear` | none stated | 16,363, 5,211, 17,481, 3,584, 8,163, 11,056 | `make synth UNIT=...` |

The scene figure splits into 6.68 bytes of tile reads, 5.97 of tile writes
and 0.03 of metadata and clear traffic per sample.

## Known issues

- Late Z, depth export and the ordering scoreboard are not built. DRAW_BEGIN
  with late Z or depth export is refused with a command error, and the shader
  ports stay idle.
- DDPCM compression is not built. Every block is stored RAW, so every tile
  visit moves four bytes per sample each way.
- The HiZ bounds only widen. Tightening from exact contents at eviction comes
  with the codecs, and until then a surface cleared to the far value never
  gets a reject under LESS (`scene_small` answers no REJECT at all).
- RESUMMARIZE is refused with a command error.
- The power controller is not built. There is no clock gating, the 16-cycle
  clock-enable target is not measured, the Q-channel denies every request, and
  the OpenSTA power figure has not been produced.
- Bytes per sample misses its target by far (12.68 against 1.0 on the reduced
  scene), because blocks are RAW, bounds do not tighten and partly covered
  tiles move whole. The full-size scene (`make perf`) is not set up yet.
- Miss streaming reaches 0.076 packets per clock (2.4 samples per clock) at
  135 cycles of latency. RAW storage alone limits it to 8 samples per clock
  at 4x. The rest of the gap has not been analyzed.
- The metadata cache sustains 0.985 lookups with widenings per clock instead
  of 1, because an update's read shares the register-file read port with
  lookups when both address the same macro.
- The tile cache keeps stencil in a 16 KiB array beside the 64 KiB depth
  array, replaces slots by second chance rather than exact LRU, and takes two
  clocks to reserve a tile that needs a slot.
- Two planted faults (M04 and M09 in `dv/mutants.tsv`) survive their unit
  tests. Each changes the reset value of a payload register that is read only
  under its own valid flag, so no test can see it, but their eqy proofs did
  not finish within 10 minutes. `make mutants` reports them as known
  survivors. Two more rows are waived and one is proved equivalent.
- Coverage and formal checks are not in CI yet. The protocol models run with
  `make model` outside CI.
- `make synth` maps each module on its own, and every module except
  `cz_tile_slots` finishes. ABC did not finish `cz_tile_slots` (40 minutes,
  then an error), so there is no full-design netlist, cell count, area or
  timing. The units synthesized alone meet 2,222 ps, except the tile cache,
  which has not been synthesized. `make pnr` is not set up.
