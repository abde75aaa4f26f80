cz_pkg.sv
cz_fifo.sv
cz_ddpcm_pkg.sv
cz_ddpcm_delay.sv
cz_ddpcm_flow.sv
cz_ddpcm_minmax.sv
cz_ddpcm_enc_quarter.sv
cz_ddpcm_enc_corner.sv
cz_ddpcm_enc_half.sv
cz_ddpcm_enc.sv
cz_ddpcm_dec_corr.sv
cz_ddpcm_dec.sv
cz_ddpcm_formal.sv
cz_ddpcm_order_formal.sv
cz_ddpcm_minmax_formal.sv
cz_ddpcm_flow_formal.sv
cz_ddpcm_format_formal.sv
cz_ddpcm_encode_formal.sv
cz_ddpcm_decode_formal.sv
cz_ddpcm_enc_half_formal.sv
cz_ddpcm_quarter_formal.sv
