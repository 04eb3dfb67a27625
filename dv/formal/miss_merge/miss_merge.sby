# ============================================================================
# miss_merge.sby : tracker merge lists and one entry per key
# ============================================================================

[tasks]
keys
lists
lists_bmc
cover

[options]
keys: mode prove
keys: depth 4
lists: mode prove
lists: depth 2
lists_bmc: mode bmc
lists_bmc: depth 10
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
keys: read_slang -DFORMAL -DSYNTHESIS -DMERGE_PROOF_KEYS -G ENTRIES=8 -G INDEX_BITS=2 -G KEY_BITS=3 \
keys:   -G TAG_BITS=2 -G SPILLS=2 \
keys:   --top vfw_miss_tracker_harness \
lists: read_slang -DFORMAL -DSYNTHESIS -DMERGE_PROOF_LISTS -G ENTRIES=3 -G INDEX_BITS=1 \
lists:   --top vfw_miss_tracker_harness \
lists_bmc: read_slang -DFORMAL -DSYNTHESIS -DMERGE_PROOF_NO_INVARIANTS -G ENTRIES=3 -G INDEX_BITS=1 \
lists_bmc:   --top vfw_miss_tracker_harness \
cover: read_slang -DFORMAL -DSYNTHESIS -G ENTRIES=3 -G INDEX_BITS=2 \
cover:   --top vfw_miss_tracker_harness \
  vfw_pkg.sv vfw_tcp_pkg.sv vfw_lookup_pkg.sv vfw_sweep_pkg.sv vfw_ram_pkg.sv vfw_ram_1r1w.sv \
  vfw_miss_tracker_match.sv vfw_miss_tracker_lists.sv vfw_miss_tracker_offer.sv vfw_miss_tracker.sv \
  vfw_miss_tracker_check.sv vfw_miss_tracker_bind.sv vfw_miss_tracker_harness.sv
prep -top vfw_miss_tracker_harness
async2sync

[files]
rtl/vfw_pkg.sv
rtl/vfw_tcp_pkg.sv
rtl/vfw_lookup_pkg.sv
rtl/vfw_sweep_pkg.sv
rtl/vfw_ram_pkg.sv
rtl/vfw_ram_1r1w.sv
rtl/vfw_miss_tracker_match.sv
rtl/vfw_miss_tracker_lists.sv
rtl/vfw_miss_tracker_offer.sv
rtl/vfw_miss_tracker.sv
dv/formal/miss_merge/vfw_miss_tracker_check.sv
dv/formal/miss_merge/vfw_miss_tracker_bind.sv
dv/formal/miss_merge/vfw_miss_tracker_harness.sv
