rtl/vfw_pkg.sv
rtl/vfw_acl_pkg.sv
rtl/vfw_conn_pkg.sv
rtl/vfw_tcp_pkg.sv
rtl/vfw_lookup_pkg.sv
rtl/vfw_sweep_pkg.sv
rtl/vfw_reset_sync.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1p.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_ram_1r1w_mask.sv
rtl/vfw_rx_gate.sv
rtl/vfw_parser_pkg.sv
rtl/vfw_parser_chain.sv
rtl/vfw_parser_l4.sv
rtl/vfw_parser_link.sv
rtl/vfw_parser_desc.sv
rtl/vfw_parser.sv
rtl/vfw_pkt_buf_free_list.sv
rtl/vfw_pkt_buf_records.sv
rtl/vfw_pkt_buf_writer.sv
rtl/vfw_pkt_buf_lane.sv
rtl/vfw_pkt_buf.sv
rtl/vfw_egress_fifo.sv
rtl/vfw_egress_host_fifo.sv
rtl/vfw_egress_window.sv
rtl/vfw_egress.sv
rtl/vfw_host_mux.sv
rtl/vfw_acl_search.sv
rtl/vfw_acl_slices.sv
rtl/vfw_acl_rows.sv
rtl/vfw_acl_match.sv
rtl/vfw_acl_prog.sv
rtl/vfw_acl.sv
rtl/vfw_conn_table_bank.sv
rtl/vfw_conn_table_insert.sv
rtl/vfw_conn_table.sv
rtl/vfw_conn_table_evict.sv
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
rtl/vfw_sweeper_slot.sv
rtl/vfw_sweeper_scan.sv
rtl/vfw_sweeper_action.sv
rtl/vfw_sweeper_events.sv
rtl/vfw_sweeper.sv
rtl/vfw_flow_ctrl.sv
rtl/vfw_counters.sv
rtl/vfw_events.sv
rtl/vfw_rule_counters_queue.sv
rtl/vfw_rule_counters_bank.sv
rtl/vfw_rule_counters.sv
rtl/vfw_policy_loader_regs.sv
rtl/vfw_policy_loader_book.sv
rtl/vfw_policy_loader_cmd.sv
rtl/vfw_policy_loader_mem.sv
rtl/vfw_policy_loader_edit.sv
rtl/vfw_policy_loader.sv
rtl/vfw_csr_window.sv
rtl/vfw_csr_control.sv
rtl/vfw_csr_lookup.sv
rtl/vfw_csr.sv
rtl/vfw_top.sv
