+incdir+dv/model
dv/model/dsc_model_pkg.sv
