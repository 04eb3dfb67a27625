rtl/vfw_pkg.sv
rtl/vfw_tcp_pkg.sv
rtl/vfw_tcp_prep.sv
rtl/vfw_tcp_step.sv
dv/unit/tcp/tb_tcp_pkg.sv
dv/unit/tcp/tb_tcp_plan_pkg.sv
dv/unit/tcp/tb_tcp.sv
