# ============================================================================
# free_list.sby : free page list keeps every page exactly once
# ============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFORMAL -G PAGES=8 --top vfw_pkt_buf_free_list \
  vfw_ram_pkg.sv vfw_ram_1r1w.sv vfw_pkt_buf_free_list.sv
prep -top vfw_pkt_buf_free_list
async2sync

[files]
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_pkt_buf_free_list.sv
