rtl/vfw_pkg.sv
rtl/vfw_acl_pkg.sv
dv/unit/loader/loader_tb_pkg.sv
dv/unit/loader/tb_loader_model.sv
