rtl/vfw_pkg.sv
rtl/vfw_csr_window.sv
rtl/vfw_csr_control.sv
rtl/vfw_csr_lookup.sv
rtl/vfw_csr.sv
