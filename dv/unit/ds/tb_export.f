rtl/ds/cz_ds_export.sv
dv/unit/ds/tb_cz_ds_export.sv
