rtl/vfw_pkg.sv
rtl/vfw_acl_pkg.sv
rtl/vfw_conn_pkg.sv
rtl/vfw_tcp_pkg.sv
rtl/vfw_lookup_pkg.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1p.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_tcp_prep.sv
rtl/vfw_tcp_step.sv
rtl/vfw_lookup_fifo.sv
rtl/vfw_lookup_key.sv
rtl/vfw_miss_tracker.sv
rtl/vfw_lookup_read.sv
rtl/vfw_lookup_queues.sv
rtl/vfw_lookup_state.sv
rtl/vfw_lookup.sv
