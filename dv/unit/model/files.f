rtl/common/bz_pkg.sv
dv/model/bz_model_pkg.sv
dv/unit/model/tb_model.sv
