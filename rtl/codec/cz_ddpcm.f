rtl/codec/cz_ddpcm_pkg.sv
rtl/codec/cz_ddpcm_delay.sv
rtl/codec/cz_ddpcm_flow.sv
rtl/codec/cz_ddpcm_minmax.sv
rtl/codec/cz_ddpcm_enc_quarter.sv
rtl/codec/cz_ddpcm_enc_corner.sv
rtl/codec/cz_ddpcm_enc_half.sv
rtl/codec/cz_ddpcm_enc.sv
rtl/codec/cz_ddpcm_dec_corr.sv
rtl/codec/cz_ddpcm_dec.sv
