-f dv/model/model.f
dv/model/tb_model_selftest.sv
