# ============================================================================
# pnr_align.tcl : laypnr hook before floorplan, port clock alignment
# ============================================================================

# The unit's port delays count from a virtual clock (syn/vfw.sdc). Keep its
# latency equal to the tree's at every later step, so that ports are timed
# against neighbours clocked by a tree like this one. The setting is kept in
# the design database.
align_virtual_clocks -follow
