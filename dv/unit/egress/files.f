-f dv/macros/macros.f
rtl/vfw_pkg.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_egress_fifo.sv
rtl/vfw_egress_window.sv
rtl/vfw_egress_host_fifo.sv
rtl/vfw_egress.sv
rtl/vfw_host_mux.sv
dv/formal/reorder_window/vfw_egress_window_check.sv
dv/formal/reorder_window/vfw_egress_window_bind.sv
dv/unit/egress/tb_egress_pkg.sv
dv/unit/egress/tb_egress_port.sv
dv/unit/egress/tb_egress.sv
