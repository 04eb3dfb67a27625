rtl/vfw_pkg.sv
rtl/vfw_tcp_pkg.sv
rtl/vfw_tcp_prep.sv
rtl/vfw_tcp_step.sv
