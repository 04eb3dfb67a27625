-f dv/macros/macros.f
rtl/vfw_pkg.sv
rtl/vfw_acl_pkg.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1p.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_ram_1r1w_mask.sv
rtl/vfw_acl_search.sv
rtl/vfw_acl_slices.sv
rtl/vfw_acl_rows.sv
rtl/vfw_acl_match.sv
rtl/vfw_acl_prog.sv
rtl/vfw_acl.sv
dv/unit/acl/acl_tb_pkg.sv
dv/unit/acl/tb_acl.sv
dv/unit/acl/tb_acl_tops.sv
