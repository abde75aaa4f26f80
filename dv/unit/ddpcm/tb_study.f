-f dv/model/model.f
dv/unit/ddpcm/tb_cz_ddpcm_study.sv
