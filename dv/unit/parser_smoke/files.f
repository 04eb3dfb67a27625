-f dv/macros/macros.f
rtl/vfw_pkg.sv
rtl/vfw_parser_pkg.sv
rtl/vfw_parser.sv
rtl/vfw_parser_chain.sv
rtl/vfw_parser_l4.sv
rtl/vfw_parser_link.sv
rtl/vfw_parser_desc.sv
dv/unit/parser_smoke/tb_parser_smoke.sv
