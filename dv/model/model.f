+incdir+dv/model
dv/model/lrs_model_pkg.sv
