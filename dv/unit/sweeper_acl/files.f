rtl/vfw_pkg.sv
rtl/vfw_acl_pkg.sv
rtl/vfw_sweeper_acl.sv
dv/unit/sweeper_acl/tb_sweeper_acl.sv
