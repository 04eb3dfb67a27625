-f dv/macros/macros.f
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1p.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_ram_1r1w_mask.sv
dv/unit/ram/tb_ram_1p_case.sv
dv/unit/ram/tb_ram_1r1w_case.sv
dv/unit/ram/tb_ram.sv
