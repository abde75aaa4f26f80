[tasks]
limit
refill
cover

[options]
limit: mode prove
limit: depth 2
refill: mode prove
refill: depth 2
cover: mode cover
cover: depth 24
vcd off

[engines]
limit: smtbmc bitwuzla
refill: smtbmc bitwuzla
cover: smtbmc yices

[script]
limit: read_slang -DSYNTHESIS -I . -G Depth=4 -G StampWidth=4 -G Jobs=3 -G Lookups=4 -G Check=1 -f files.f --top cz_tile_hist_formal
refill: read_slang -DSYNTHESIS -I . -G Depth=4 -G StampWidth=4 -G Jobs=3 -G Lookups=4 -G Check=0 -f files.f --top cz_tile_hist_formal
cover: read_slang -DSYNTHESIS -I . -G Depth=4 -G StampWidth=4 -G Jobs=3 -G Lookups=4 -G Check=0 -f files.f --top cz_tile_hist_formal
prep -top cz_tile_hist_formal

[files]
files.f
../../../rtl/common/cz_assert.svh
../../../rtl/pkg/cz_pkg.sv
../../../rtl/tile/cz_tile_pkg.sv
../../../rtl/tile/cz_tile_hist.sv
cz_tile_hist_formal.sv
