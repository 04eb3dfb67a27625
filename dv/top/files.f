-f rtl/vfw.f
-f dv/macros/macros.f
+incdir+dv/top
dv/top/vfw_tb_if.sv
dv/top/vfw_tb_pkg.sv
dv/top/vfw_tb_assert.sv
dv/top/vfw_tb.sv
