+incdir+dv/model
dv/model/dif_model_pkg.sv
