rtl/vfw_pkg.sv
rtl/vfw_parser.sv
+incdir+dv/unit/parser
dv/unit/parser/vfw_parser_tb_pkg.sv
dv/unit/parser/vfw_parser_if.sv
dv/unit/parser/vfw_parser_tb.sv
