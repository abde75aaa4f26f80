+incdir+dv/model
dv/model/cz_cover_pkg.sv
dv/model/cz_model_pkg.sv
