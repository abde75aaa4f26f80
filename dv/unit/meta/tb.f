rtl/meta/cz_meta_pkg.sv
rtl/meta/cz_meta_merge.sv
rtl/meta/cz_meta_tag.sv
rtl/meta/cz_meta_miss.sv
rtl/meta/cz_meta_exec.sv
rtl/meta/cz_meta_maint.sv
rtl/meta/cz_meta_cache.sv
dv/unit/meta/tb_cz_meta_cache.sv
