rtl/vfw_pkg.sv
+incdir+dv/top
dv/top/vfw_tb_if.sv
dv/top/vfw_tb_pkg.sv
dv/top/vfw_tb_selftest.sv
