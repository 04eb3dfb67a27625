-f dv/macros/macros.f
rtl/vfw_pkg.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_parser_pkg.sv
rtl/vfw_parser_chain.sv
rtl/vfw_parser_l4.sv
rtl/vfw_parser_link.sv
rtl/vfw_parser_desc.sv
rtl/vfw_parser.sv
+incdir+dv/unit/parser
dv/unit/parser/vfw_parser_tb_pkg.sv
dv/unit/parser/vfw_parser_if.sv
dv/unit/parser/vfw_parser_tb.sv
