rtl/vfw_pkg.sv
rtl/vfw_acl_pkg.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_policy_loader_regs.sv
rtl/vfw_policy_loader_book.sv
rtl/vfw_policy_loader_cmd.sv
rtl/vfw_policy_loader_mem.sv
rtl/vfw_policy_loader_edit.sv
rtl/vfw_policy_loader.sv
