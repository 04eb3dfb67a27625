-f dv/macros/macros.f
rtl/vfw_pkg.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1p.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_pkt_buf_free_list.sv
rtl/vfw_pkt_buf_records.sv
rtl/vfw_pkt_buf_writer.sv
rtl/vfw_pkt_buf_lane.sv
rtl/vfw_pkt_buf.sv
dv/unit/pkt_buf/tb_pkt_buf_pkg.sv
dv/unit/pkt_buf/tb_pkt_buf.sv
