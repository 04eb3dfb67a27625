// ============================================================================
// vfw_miss_tracker_bind.sv : attaches the merge checker to every tracker
// ============================================================================

// The proof reads the entry keys from the flop build of the key store,
// which the proof sizes get. Simulation reads the tracker's copy for the
// checks, which the tracker compares against the key store.
`ifdef FORMAL
`define VFW_TRACKER_KEYS u_match.u_keys.g_flop.mem_q
`else
`define VFW_TRACKER_KEYS u_match.key_q
`endif

bind vfw_miss_tracker vfw_miss_tracker_check #(
    .ENTRIES   (Entries),
    .FRAME_BITS(FrameBits),
    .KEY_BITS  ($bits(key_t)),
    .TAG_BITS  (TAG_BITS),
    .SPILLS    (SPILLS)
) u_merge_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .flushing           (flushing),
    .sweep_quiet        (!m1_lock_q && !attach_hold_q && !(|phase_sweep)),
    .req_valid          (req_valid),
    .req_handle         (req.handle),
    .match_valid        (match_valid),
    .match_key          (match_req.key),
    .match_handle       (match_req.handle),
    .match_fragment     (match_req.rec.fragment),
    .match_check        (match_check),
    .match_append       (match_append),
    .match_alloc        (match_alloc),
    .match_uncached     (match_uncached),
    .match_busy         (match_busy),
    .match_entry        (match_entry),
    .cmd_valid          (cmd.valid),
    .cmd_entry          (cmd.entry),
    .cmd_done           (cmd.done),
    .cmd_pop            (cmd.pop),
    .cmd_set_phase      (cmd.set_phase),
    .cmd_phase          (cmd.phase),
    .open_valid         (open_valid),
    .open_entry         (open_entry),
    .busy_valid         (busy_valid),
    .busy_entry         (busy_entry),
    .pop_valid          (pop_valid),
    .pop_entry          (pop_entry),
    .pop_handle         (pop_handle),
    .pop_take           (pop_take),
    .writeback_valid    (writeback_valid),
    .writeback_take     (writeback_take),
    .writeback_ack      (writeback_ack),
    .writeback_ack_entry(writeback_ack_entry),
    .live               (live),
    .phase_q            (phase_q),
    .key_q              (`VFW_TRACKER_KEYS),
    .inflight_q         (inflight_q),
    .waiting_q          (waiting_q),
    .head_q             (list_head),
    .tail_q             (u_lists.tail_q),
    .pop_busy_q         (pop_busy_q),
    .writeback_q        (writeback_q),
    .link_q             (u_lists.link_q),
    .m1_valid_q         (m1_valid_q),
    .tag_q              (u_match.tag_q),
    .tagged_q           (u_match.tagged_q),
    .spill_valid_q      (u_match.spill_valid_q),
    .spill_entry_q      (u_match.spill_entry_q),
    .spill_key_q        (u_match.spill_key_q),
    .cand_valid_q       (u_match.cand_valid_q),
    .cand_q             (u_match.cand_q),
    .stage_tag_q        (u_match.stage_tag_q),
    .spill_match_q      (u_match.spill_match_q),
    .m1_forward_q       (u_match.forward_q),
    .m1_forward_tag_q   (u_match.forward_tag_q),
    .m1_forward_entry_q (u_match.forward_entry_q),
    .stored_key         (u_match.stored_key),
    .pop_ready          (pop_ready),
    .pop_next_q         (u_offer.pop_next_q),
    .pop_valid_q        (u_offer.pop_valid_q)
);

`undef VFW_TRACKER_KEYS
