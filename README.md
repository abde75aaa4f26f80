# Cangzhou-HiZ

Cangzhou-HiZ is the depth-stencil back end of a GPU for a standalone XR headset
SoC. It takes tiles and 32-sample packets from the rasterizer, rejects hidden
tiles by hierarchical Z, tests and updates depth and stencil, and keeps the
depth, stencil and metadata surfaces in DRAM behind one 256-bit AXI4 port.
Software drives it with commands pushed over APB. The RTL is SystemVerilog for
one 450 MHz clock on ASAP7.

```
            APB ──► cz_cmd ──────────────► cz_clear ──┐
                      │ contexts, surface      │      │
 tiles ──► cz_cmd ──► cz_meta_cache ──► cz_hiz ──► HiZ answers
                         ▲     │          │  ▲
                         │     │          ▼  │
                         │     │     cz_tile_cache ◄──┤
 packets ──► cz_pkt_join ──► cz_ds ◄──► (banks)       │
                         │          └──► results      │
                         └──── cz_axi_mst ◄───────────┘──► AXI4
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
- `include/cz_regs.h`: register and command header for software.

## Running

Needs Verilator 5.052, slang, Yosys with `read_slang`, Python 3 and make.

| Command | What it does |
|---|---|
| `make test` | Builds and runs every unit and top-level test (the CI test command) |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make mutants` | Runs every planted fault in `dv/mutants.tsv` against its test |
| `make model` | Runs the Murphi protocol models (needs the `rumur` package, outside CI) |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known issues

