# ============================================================================
# vfw_budgets.sdc : unit port budgets, written by pnr/budgets.py
# ============================================================================

# Generated from the crossings of the layout-size netlist (make
# pnr-crossings); do not edit. Ports not listed take the even split.
set unit_budgets {
  admission {
    req                              input   580
    req_valid                        input   435
    rsp                              output  580
    rsp_valid                        output  580
  }
  conn_table {
    insert_ready                     output  435
    insert_req                       input   435
    insert_retry                     input  1159
    insert_rsp                       output 1159
    insert_rsp_places                output 1159
    insert_rsp_retry                 output 1159
    insert_rsp_slot                  output 1159
    insert_rsp_valid                 output 1159
    insert_slot                      input  1159
    insert_valid                     input   435
    lookup_ready                     output  580
    lookup_req                       input   580
    lookup_valid                     input   580
    op_ready                         output  435
    op_req                           input   435
    op_rsp                           output 1159
    op_rsp_valid                     output 1159
    op_valid                         input   435
    spare                            output  580
  }
  conn_table_evict {
    evict_req                        output  580
    in_ready                         output  580
    in_req                           input   580
    in_valid                         input   580
    out_rsp                          output  580
    out_valid                        output  580
    table_ready                      input   435
    table_req                        output  435
    table_retry                      output  580
    table_rsp                        input   580
    table_rsp_places                 input   580
    table_rsp_retry                  input   580
    table_rsp_slot                   input   580
    table_rsp_valid                  input   580
    table_slot                       output  580
    table_valid                      output  435
  }
  csr {
    loader_reg_ready                 input  1159
    loader_reg_req                   output 1159
    revalidate                       output 1159
  }
  egress {
    alloc_grant                      output  580
    alloc_req                        input   435
    host_ready                       input  1159
    host_valid                       output 1159
    lane_beat                        input   580
    lane_done_index                  input  1159
    lane_done_valid                  input  1159
    lane_ready                       output  435
  }
  flow_ctrl {
    desc_valid                       input  1159
  }
  host_mux {
    host_tready                      input   580
    in_ready                         output  580
    in_valid                         input   580
  }
  lookup {
    acl_req_ready                    output 1159
    acl_rsp                          output 1159
    acl_rsp_valid                    output 1159
    decision_room                    output 1159
    flushing                         output 1159
    insert_ready                     input  1159
    insert_req                       output 1159
    insert_rsp                       input  1159
    insert_rsp                       output 1159
    insert_rsp_valid                 input  1159
    insert_rsp_valid                 output 1159
    insert_valid                     output 1159
    lookup_ready                     input  1159
    lookup_ready                     output 1159
    lookup_req                       output 1159
    lookup_valid                     output 1159
    miss_cap                         output 1159
    op_ready                         input   435
    op_req                           output  435
    op_rsp                           input   580
    op_rsp_valid                     input   580
    op_valid                         output  435
    sweep_acl_req                    input  1159
    sweep_acl_req                    output 1159
    sweep_attach                     input  1159
    sweep_attach                     output 1159
    sweep_attach_valid               output 1159
    sweep_lock_valid                 input  1159
    sweep_op_ready                   output  580
    sweep_op_req                     input   580
    sweep_op_rsp_valid               output  580
    sweep_op_valid                   input   580
    sweep_release_entry              output 1159
    sweep_release_revalidated        output 1159
    sweep_release_valid              output 1159
  }
  lookup_key {
    out_valid                        output 1159
    search                           output 1159
    search_valid                     output 1159
  }
  lookup_queues {
    acl_req                          output 1159
    acl_req_ready                    input  1159
    acl_req_valid                    output 1159
    acl_rsp                          input   435
    acl_rsp_valid                    input   435
    flushing                         input   580
    insert_idle                      output  580
    insert_push                      input   580
    insert_push_req                  input   580
    insert_req                       output  580
    insert_rsp                       input   580
    insert_rsp_valid                 input   580
    insert_valid                     output  580
    inserted                         output  435
    inserted_take                    input  1159
    inserted_valid                   output  435
    match_push                       input  1159
    open_push                        input  1159
    open_wait                        input  1159
    result                           output  435
    result_take                      input  1159
    result_valid                     output  435
  }
  lookup_read {
    key_read                         output  580
    key_read_ready                   input   580
    lookup_ready                     input   580
    lookup_valid                     output  580
    push                             input  1159
    push_read                        input  1159
    resolve                          output 1159
    resolve_take                     input  1159
    resolve_valid                    output 1159
    room                             output 1159
  }
  lookup_state {
    acl                              input   435
    acl_take                         output  580
    acl_valid                        input   435
    admit_ok                         input  1159
    admit_valid                      output  435
    admit_zone                       output 1159
    attach                           input   580
    attach_doomed                    output  580
    attach_valid                     input   580
    busy_entry                       output 1159
    busy_valid                       output 1159
    cmd                              output 1159
    decision_room                    input   580
    flushing                         input   580
    insert_push                      output 1159
    insert_push_req                  output 1159
    inserted                         input   435
    inserted_take                    output  580
    inserted_valid                   input   435
    match_check                      input   435
    match_entry                      input  1159
    match_join                       input  1159
    match_valid                      input   580
    open_entry                       output  580
    open_valid                       output  580
    open_wait                        output  580
    pop_handle                       input   580
    pop_take                         output  580
    pop_valid                        input   580
    resolve                          input   580
    resolve_take                     output  580
    resolve_valid                    input   580
    writeback_bank                   input  1159
    writeback_entry                  input  1159
    writeback_row                    input  1159
    writeback_take                   output  580
    writeback_valid                  input   435
    writeback_way                    input  1159
  }
  miss_tracker {
    busy_entry                       input   580
    busy_valid                       input   580
    cmd                              input   580
    flushing                         input   580
    key_read                         input  1159
    key_read_ready                   output 1159
    lock_ready                       output  580
    lock_req                         output 1159
    lock_rsp                         output  580
    lock_valid                       output 1159
    match_alloc                      output  580
    match_append                     output  580
    match_busy                       output  580
    match_check                      output  435
    match_entry                      output  580
    match_uncached                   output  580
    match_valid                      output 1159
    miss_cap                         input   580
    open_entry                       input  1159
    open_valid                       input  1159
    pop_handle                       output 1159
    pop_take                         input  1159
    pop_valid                        output 1159
    read_room                        input   580
    req                              output 1159
    req_valid                        input   580
    req_valid                        output 1159
    reread_handle                    output  580
    reread_valid                     output  580
    unlock_entry                     input   580
    unlock_ready                     output  580
    unlock_revalidated               input   580
    unlock_valid                     input   580
    waiter_first                     output  580
    writeback_bank                   output  580
    writeback_entry                  output  580
    writeback_row                    output  580
    writeback_take                   input  1159
    writeback_valid                  output  435
    writeback_way                    output  580
  }
  miss_tracker_lists {
    append_now                       input  1159
    join_entry                       input  1159
    join_now                         input  1159
    reread_pop                       input  1159
  }
  miss_tracker_match {
    alloc                            input  1159
    cacheable                        input   580
    collide                          output  580
    compare                          input   580
    compare_key                      input   580
    hit                              output  580
    hit_entry                        output  580
    key_read_ready                   output  580
    live                             input   580
    spill_room                       output  580
    stage_key                        input   580
  }
  parser {
    desc_valid                       output  580
    rst_n                            input   580
  }
  pkt_buf {
    lane_beat                        output 1159
    lane_done_index                  output  580
    lane_done_valid                  output  580
    lane_ready                       input   435
  }
  policy_loader {
    generation                       output 1159
    live_members                     output 1159
    reg_ready                        output  580
    reg_req                          input   580
    revalidate                       input   580
    walk_revalidate                  output  580
  }
  reset_sync {
    rst_n                            output 1159
  }
  rx_gate {
    alloc_grant                      input  1159
    alloc_req                        output  435
    rx_tvalid                        input   580
  }
  sweeper {
    acl_req                          output  580
    attach                           output  580
    bank_spare                       input  1159
    evict_req                        input  1159
    flushing                         input   580
    generation                       input   580
    lock_valid                       output  580
    members                          input   580
    op_ready                         input  1159
    op_req                           output 1159
    op_rsp_valid                     input  1159
    op_valid                         output 1159
    walk_revalidate                  input  1159
  }
  sweeper_acl {
    acl_ready                        input   580
    acl_req                          output  580
    acl_rsp                          input   580
    acl_rsp_valid                    input   580
    acl_valid                        output  580
    key_search                       input   580
    key_search_valid                 input   580
    path_ready                       output  580
    path_req                         input   580
    path_rsp                         output  435
    path_rsp_valid                   output  435
    path_valid                       input   580
    search                           output  580
    search_valid                     output  580
    sweep_ready                      output  580
    sweep_req                        input   580
    sweep_rsp                        output  580
    sweep_rsp_valid                  output  580
  }
  top {
    m_axis_host_tready               output 1159
    s_axis_rx0_tvalid                output 1159
    s_axis_rx1_tvalid                output 1159
  }
}

# Borders where two crossings meet, split in quarters
#   lookup: u_queues.inserted -> u_state.inserted
#   lookup: u_queues.inserted_valid -> u_state.inserted_valid
#   lookup: u_queues.result -> u_state.acl
#   lookup: u_queues.result_valid -> u_state.acl_valid
#   lookup: u_state.admit_valid -> u_admission.req_valid
#   lookup: u_sweep_acl.path_rsp -> u_queues.acl_rsp
#   lookup: u_sweep_acl.path_rsp_valid -> u_queues.acl_rsp_valid
#   lookup: u_tracker.match_check -> u_state.match_check
#   lookup: u_tracker.writeback_valid -> u_state.writeback_valid
#   top: \g_port[0].u_egress.lane_ready -> u_pkt_buf.lane_ready
#   top: \g_port[0].u_rx_gate.alloc_req -> \g_port[0].u_egress.alloc_req
#   top: \g_port[1].u_egress.lane_ready -> u_pkt_buf.lane_ready
#   top: \g_port[1].u_rx_gate.alloc_req -> \g_port[1].u_egress.alloc_req
#   top: u_conn_table.insert_ready -> u_evict.table_ready
#   top: u_conn_table.op_ready -> u_lookup.op_ready
#   top: u_evict.table_req -> u_conn_table.insert_req
#   top: u_evict.table_valid -> u_conn_table.insert_valid
#   top: u_lookup.op_req -> u_conn_table.op_req
#   top: u_lookup.op_valid -> u_conn_table.op_valid
