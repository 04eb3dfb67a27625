[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 24

[engines]
smtbmc boolector

[script]
read_slang -DFORMAL -DSYNTHESIS --top vfw_egress_window -G DEPTH=4 vfw_pkg.sv vfw_ram_pkg.sv vfw_ram_1r1w.sv vfw_egress_window.sv vfw_egress_window_check.sv vfw_egress_window_bind.sv
prep -top vfw_egress_window

[files]
rtl/vfw_pkg.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_egress_window.sv
dv/formal/reorder_window/vfw_egress_window_check.sv
dv/formal/reorder_window/vfw_egress_window_bind.sv
