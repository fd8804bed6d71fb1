+incdir+dv/model
dv/model/vtnr_model_pkg.sv
