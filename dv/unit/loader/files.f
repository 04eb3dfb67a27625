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
rtl/vfw_policy_loader_regs.sv
rtl/vfw_policy_loader_book.sv
rtl/vfw_policy_loader_cmd.sv
rtl/vfw_policy_loader_mem.sv
rtl/vfw_policy_loader_edit.sv
rtl/vfw_policy_loader.sv
+incdir+dv/unit/loader
dv/unit/loader/loader_tb_pkg.sv
dv/unit/loader/tb_loader.sv
dv/unit/loader/tb_loader_tops.sv
