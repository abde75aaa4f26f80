-f rtl/common.f
-f rtl/cmd/cz_cmd.f
-f rtl/meta/cz_meta_cache.f
-f rtl/hiz/cz_hiz.f
-f rtl/tile/cz_tile_cache.f
-f rtl/ds/cz_ds.f
-f rtl/axi/cz_axi_mst.f
-f rtl/clear/cz_clear.f
-f rtl/pwr/cz_pwr.f
rtl/top/cz_top.sv
