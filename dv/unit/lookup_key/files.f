rtl/vfw_pkg.sv
rtl/vfw_acl_pkg.sv
rtl/vfw_conn_pkg.sv
rtl/vfw_tcp_pkg.sv
rtl/vfw_lookup_pkg.sv
rtl/vfw_tcp_prep.sv
rtl/vfw_lookup_key.sv
dv/unit/lookup_key/tb_lookup_key.sv
