rtl/vfw_pkg.sv
rtl/vfw_tcp_pkg.sv
rtl/vfw_lookup_pkg.sv
rtl/vfw_sweep_pkg.sv
rtl/vfw_conn_pkg.sv
rtl/vfw_conn_table_evict.sv
dv/unit/conn_table/tb_conn_table_evict.sv
