-f dv/macros/macros.f
rtl/vfw_pkg.sv
rtl/vfw_conn_pkg.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1p.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_conn_table_bank.sv
rtl/vfw_conn_table_insert.sv
rtl/vfw_conn_table.sv
dv/unit/conn_table/tb_conn_table_pkg.sv
dv/unit/conn_table/tb_conn_table.sv
