-f dv/macros/macros.f
rtl/vfw_pkg.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_counters.sv
rtl/vfw_csr_window.sv
rtl/vfw_csr_control.sv
rtl/vfw_csr_lookup.sv
rtl/vfw_csr.sv
dv/unit/csr/tb_csr_if.sv
dv/unit/csr/tb_csr_pkg.sv
dv/unit/csr/tb_csr.sv
