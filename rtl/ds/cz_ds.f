rtl/ds/cz_ds_lane.sv
rtl/ds/cz_ds_fwd.sv
rtl/ds/cz_ds_count.sv
rtl/ds/cz_ds_export.sv
rtl/ds/cz_ds.sv
rtl/ds/cz_pkt_join.sv
