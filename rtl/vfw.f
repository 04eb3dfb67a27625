rtl/vfw_pkg.sv
rtl/vfw_reset_sync.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1p.sv
rtl/vfw_ram_1r1w.sv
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
rtl/vfw_flow_ctrl.sv
rtl/vfw_counters.sv
rtl/vfw_csr_window.sv
rtl/vfw_csr_lookup.sv
rtl/vfw_csr.sv
rtl/vfw_top.sv
