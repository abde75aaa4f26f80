-f dv/model/model.f
-f rtl/codec/cz_ddpcm.f
dv/unit/ddpcm/cz_ddpcm_tb_pkg.sv
dv/unit/ddpcm/tb_cz_ddpcm_enc_bench.sv
dv/unit/ddpcm/tb_cz_ddpcm_enc.sv
