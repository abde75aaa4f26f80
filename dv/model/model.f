+incdir+dv/model
dv/model/cz_model_pkg.sv
