rtl/vfw_pkg.sv
rtl/vfw_acl_pkg.sv
rtl/vfw_tcp_pkg.sv
rtl/vfw_lookup_pkg.sv
rtl/vfw_sweep_pkg.sv
rtl/vfw_sweeper_slot.sv
rtl/vfw_sweeper_scan.sv
rtl/vfw_sweeper_action.sv
rtl/vfw_sweeper_events.sv
rtl/vfw_sweeper.sv
rtl/vfw_sweeper_attach.sv
dv/unit/sweeper/tb_sweeper.sv
