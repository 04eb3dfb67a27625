-f dv/macros/macros.f
rtl/vfw_pkg.sv
rtl/vfw_acl_pkg.sv
rtl/vfw_conn_pkg.sv
rtl/vfw_tcp_pkg.sv
rtl/vfw_lookup_pkg.sv
rtl/vfw_sweep_pkg.sv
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
rtl/vfw_conn_table_bank.sv
rtl/vfw_conn_table_insert.sv
rtl/vfw_conn_table.sv
rtl/vfw_tcp_prep.sv
rtl/vfw_tcp_step.sv
rtl/vfw_lookup_fifo.sv
rtl/vfw_lookup_key.sv
rtl/vfw_miss_tracker_match.sv
rtl/vfw_miss_tracker_lists.sv
rtl/vfw_miss_tracker_offer.sv
rtl/vfw_miss_tracker.sv
rtl/vfw_lookup_read.sv
rtl/vfw_lookup_queues.sv
rtl/vfw_lookup_frames.sv
rtl/vfw_lookup_arbiter.sv
rtl/vfw_sweeper_attach.sv
rtl/vfw_lookup_outcome.sv
rtl/vfw_admission.sv
rtl/vfw_lookup_state.sv
rtl/vfw_sweeper_acl.sv
rtl/vfw_lookup.sv
rtl/vfw_flow_ctrl.sv
dv/unit/acl/acl_tb_pkg.sv
dv/unit/tcp/tb_tcp_pkg.sv
dv/unit/lookup/tb_lookup_pkg.sv
dv/unit/lookup/tb_lookup.sv
dv/formal/miss_merge/vfw_miss_tracker_check.sv
dv/formal/miss_merge/vfw_miss_tracker_bind.sv
