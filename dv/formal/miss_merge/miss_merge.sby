# ============================================================================
# miss_merge.sby : tracker merge lists and one entry per key
# ============================================================================

[tasks]
keys
lists
lists_bmc
sweep
sweep_bmc
sweep_lists_bmc
cover
sweep_cover

[options]
keys: mode prove
keys: depth 4
lists: mode prove
lists: depth 2
lists_bmc: mode bmc
lists_bmc: depth 10
sweep: mode prove
sweep: depth 4
sweep_bmc: mode bmc
sweep_bmc: depth 10
sweep_lists_bmc: mode bmc
sweep_lists_bmc: depth 8
cover: mode cover
cover: depth 24
sweep_cover: mode cover
sweep_cover: depth 12

[engines]
smtbmc boolector

[script]
keys: read_slang -DFORMAL -DSYNTHESIS -DMERGE_PROOF_KEYS -G ENTRIES=8 -G INDEX_BITS=2 -G KEY_BITS=3 \
keys:   -G TAG_BITS=2 -G SPILLS=2 \
keys:   --top vfw_miss_tracker_harness \
lists: read_slang -DFORMAL -DSYNTHESIS -DMERGE_PROOF_LISTS -G ENTRIES=3 -G INDEX_BITS=1 \
lists:   --top vfw_miss_tracker_harness \
lists_bmc: read_slang -DFORMAL -DSYNTHESIS -DMERGE_PROOF_NO_INVARIANTS -G ENTRIES=3 -G INDEX_BITS=1 \
lists_bmc:   --top vfw_miss_tracker_harness \
sweep: read_slang -DFORMAL -DSYNTHESIS -DMERGE_PROOF_KEYS -DMERGE_PROOF_SWEEP -G ENTRIES=4 \
sweep:   -G INDEX_BITS=2 -G KEY_BITS=3 -G TAG_BITS=2 -G SPILLS=2 \
sweep:   --top vfw_miss_tracker_harness \
sweep_bmc: read_slang -DFORMAL -DSYNTHESIS -DMERGE_PROOF_KEYS -DMERGE_PROOF_NO_INVARIANTS \
sweep_bmc:   -DMERGE_PROOF_SWEEP -G ENTRIES=3 -G INDEX_BITS=1 \
sweep_bmc:   --top vfw_miss_tracker_harness \
sweep_lists_bmc: read_slang -DFORMAL -DSYNTHESIS -DMERGE_PROOF_NO_INVARIANTS -DMERGE_PROOF_SWEEP \
sweep_lists_bmc:   -G ENTRIES=3 -G INDEX_BITS=1 \
sweep_lists_bmc:   --top vfw_miss_tracker_harness \
sweep_cover: read_slang -DFORMAL -DSYNTHESIS -DMERGE_PROOF_KEYS -DMERGE_PROOF_SWEEP -G ENTRIES=3 \
sweep_cover:   -G INDEX_BITS=1 \
sweep_cover:   --top vfw_miss_tracker_harness \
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
