# ============================================================================
# vfw_budgets.sdc : unit port budgets, written by pnr/budgets.py
# ============================================================================

# Generated from the crossings of the layout-size netlist (make
# pnr-crossings); do not edit. Ports not listed take the even split.
set unit_budgets {
  acl {
    req                                  input  1392
    req_ready                            output 1438
    req_valid                            input   941
    rsp                                  output 1140
    rsp_valid                            output 1471
    search                               input  1322
    search_valid                         input  1084
  }
  admission {
    req                                  input   165
    req_valid                            input   600
    rsp                                  output  962
    rsp_valid                            output  571
    tick                                 input  1233
  }
  conn_table {
    flush                                input  1102
    insert_ready                         output  476
    insert_req                           input   569
    insert_retry                         input  1063
    insert_rsp                           output 1366
    insert_rsp_retry                     output 1591
    insert_rsp_valid                     output 1572
    insert_valid                         input   502
    lookup_ready                         output  680
    lookup_req                           input   194
    lookup_valid                         input  1195
    occupancy                            output 1387
    op_ready                             output  371
    op_req                               input   603
    op_rsp                               output 1598
    op_rsp_valid                         output 1445
    op_valid                             input   459
    part_g_bank_0_u_bank_enable_out      output   80
    part_g_bank_0_u_bank_row_out         output   81
    part_g_bank_0_u_bank_wdata_out       output  171
    part_g_bank_0_u_bank_write_out       output  107
    part_g_bank_1_u_bank_enable_out      output   81
    part_g_bank_1_u_bank_row_out         output   81
    part_g_bank_1_u_bank_wdata_out       output  171
    part_g_bank_1_u_bank_write_out       output  107
    part_g_bank_2_u_bank_enable_out      output   81
    part_g_bank_2_u_bank_row_out         output   81
    part_g_bank_2_u_bank_wdata_out       output  171
    part_g_bank_2_u_bank_write_out       output  107
    part_g_bank_3_u_bank_enable_out      output   81
    part_g_bank_3_u_bank_row_out         output   82
    part_g_bank_3_u_bank_wdata_out       output  171
    part_g_bank_3_u_bank_write_out       output  107
    part_g_bank_4_u_bank_enable_out      output   80
    part_g_bank_4_u_bank_row_out         output   81
    part_g_bank_4_u_bank_wdata_out       output  171
    part_g_bank_4_u_bank_write_out       output  107
    part_g_bank_5_u_bank_enable_out      output   81
    part_g_bank_5_u_bank_row_out         output   81
    part_g_bank_5_u_bank_wdata_out       output  171
    part_g_bank_5_u_bank_write_out       output  107
    part_g_bank_6_u_bank_enable_out      output   81
    part_g_bank_6_u_bank_row_out         output   81
    part_g_bank_6_u_bank_wdata_out       output  171
    part_g_bank_6_u_bank_write_out       output  107
    part_g_bank_7_u_bank_enable_out      output   81
    part_g_bank_7_u_bank_row_out         output   81
    part_g_bank_7_u_bank_wdata_out       output  171
    part_g_bank_7_u_bank_write_out       output  107
    part_u_insert_accept_out             output  324
    part_u_insert_lock_bank_in           input   184
    part_u_insert_lock_row_in            input   143
    part_u_insert_lock_valid_in          input   194
    part_u_insert_write_bank_in          input   232
    part_u_insert_write_data_in          input   936
    part_u_insert_write_enable_in        input   916
    part_u_insert_write_row_in           input   597
    part_u_insert_write_valid_in         input   224
    ready                                output 1231
    spare                                output  313
  }
  conn_table_bank {
    enable                               input  1660
    row                                  input  1659
    wdata                                input  1569
    write                                input  1633
  }
  conn_table_evict {
    in_ready                             output  338
    in_req                               input   349
    in_valid                             input   292
    out_rsp                              output 1084
    out_valid                            output 1244
    table_ready                          input  1264
    table_req                            output 1171
    table_retry                          output  677
    table_rsp                            input   374
    table_rsp_retry                      input   149
    table_rsp_valid                      input   168
    table_valid                          output 1238
  }
  conn_table_insert {
    accept                               input  1416
    lock_bank                            output 1556
    lock_row                             output 1597
    lock_valid                           output 1546
    req                                  input  1494
    retry                                input  1063
    rsp                                  output 1366
    rsp_retry                            output 1591
    rsp_valid                            output 1572
    write_bank                           output 1508
    write_data                           output  804
    write_enable                         output  824
    write_row                            output 1143
    write_valid                          output 1516
  }
  counters {
    half_irq                             output 1137
  }
  csr {
    irq_counter_half                     input  1105
    irq_host_cut                         input  1105
    loader_reg_ready                     input  1390
    loader_reg_req                       output 1323
    miss_cap                             output 1525
    revalidate                           output 1042
    table_empty                          input  1169
    table_ready                          input  1120
    tick_divider                         output 1504
  }
  egress {
    alloc_grant                          output  532
    alloc_req                            input   961
    fate                                 output 1310
    host_cut                             output 1313
    host_ready                           input   796
    host_valid                           output 1489
    lane_beat                            input   332
    lane_done_index                      input  1612
    lane_done_valid                      input  1445
    lane_ready                           output 1017
  }
  flow_ctrl {
    decision_room                        output 1457
    desc_valid                           input   323
    lookup_desc                          output 1512
    lookup_valid                         output 1496
    table_ready                          input   702
  }
  host_mux {
    host_tready                          input   491
    in_ready                             output  944
    in_valid                             input   251
  }
  lookup {
    acl_req                              output  348
    acl_req_ready                        input   302
    acl_req_valid                        output  799
    acl_rsp                              input   600
    acl_rsp_valid                        input   269
    decision_room                        input   283
    flushing                             output 1562
    in_desc                              input   228
    in_valid                             input   244
    insert_ready                         input  1402
    insert_req                           output 1391
    insert_rsp                           input   656
    insert_rsp_valid                     input   496
    insert_valid                         output 1448
    lookup_ready                         input  1060
    lookup_req                           output 1546
    lookup_valid                         output  545
    miss_cap                             input   215
    op_ready                             input  1369
    op_req                               output 1137
    op_rsp                               input   271
    op_rsp_valid                         input   295
    op_valid                             output 1281
    open                                 output 1369
    part_u_admission_rsp_in              input   778
    part_u_admission_tick_out            output  507
    part_u_key_in_desc_out               output  913
    part_u_key_in_valid_out              output  194
    part_u_key_out_valid_in              input   182
    part_u_key_search_valid_in           input   345
    part_u_queues_insert_idle_in         input   665
    part_u_queues_match_push_out         output  238
    part_u_read_push_out                 output  401
    part_u_read_push_read_out            output  314
    part_u_state_admit_ok_out            output  806
    part_u_state_match_join_out          output  292
    part_u_state_op_ready_out            output  250
    part_u_state_op_req_in               input   440
    part_u_state_op_valid_in             input   207
    part_u_sweep_acl_key_search_valid_out output 1112
    part_u_tracker_lock_req_out          output 1575
    part_u_tracker_lock_valid_out        output 1324
    part_u_tracker_match_alloc_in        input  1197
    part_u_tracker_match_append_in       input  1308
    part_u_tracker_match_busy_in         input  1589
    part_u_tracker_match_check_in        input  1291
    part_u_tracker_match_entry_in        input  1275
    part_u_tracker_match_req_in          input   461
    part_u_tracker_match_uncached_in     input  1121
    part_u_tracker_match_valid_in        input   460
    part_u_tracker_req_valid_out         output 1408
    part_u_tracker_reread_handle_in      input  1199
    part_u_tracker_reread_valid_in       input  1204
    part_u_tracker_waiter_first_in       input  1544
    part_u_tracker_writeback_ack_out     output  934
    search                               output  418
    search_valid                         output  656
    sweep_acl_ready                      output  764
    sweep_acl_req                        input  1051
    sweep_acl_rsp                        output  476
    sweep_acl_rsp_valid                  output  454
    sweep_attach                         input  1051
    sweep_attach_doomed                  output  258
    sweep_attach_valid                   input   456
    sweep_lock_ready                     output 1021
    sweep_lock_req                       input   658
    sweep_lock_valid                     input  1125
    sweep_op_ready                       output  270
    sweep_op_req                         input   392
    sweep_op_rsp_valid                   output 1207
    sweep_op_valid                       input   314
    sweep_release_entry                  input   499
    sweep_release_ready                  output  360
    sweep_release_revalidated            input   693
    sweep_release_valid                  input   523
    table_flush                          output  638
    tick_divider                         input   236
    tracker_empty                        output  787
  }
  lookup_key {
    in_desc                              input   827
    in_valid                             input  1546
    out_req                              output 1472
    out_tag                              output 1554
    out_valid                            output 1558
    search                               output 1265
    search_valid                         output 1395
  }
  lookup_queues {
    acl_req                              output 1138
    acl_req_ready                        input   615
    acl_req_valid                        output 1515
    acl_rsp                              input   727
    acl_rsp_valid                        input   776
    flushing                             input   178
    insert_idle                          output 1075
    insert_push                          input   126
    insert_push_req                      input   192
    insert_ready                         input  1402
    insert_req                           output 1391
    insert_rsp                           input   656
    insert_rsp_valid                     input   496
    insert_valid                         output 1448
    inserted                             output  777
    inserted_take                        input  1501
    inserted_valid                       output  592
    match_push                           input  1502
    open_push                            input   615
    open_wait                            input   574
    result_take                          input  1529
    result_valid                         output  823
  }
  lookup_read {
    key_read                             output  395
    key_read_done                        input   245
    key_read_entry                       output  470
    lookup_ready                         input  1060
    lookup_req                           output 1546
    lookup_valid                         output  545
    push                                 input  1339
    push_read                            input  1426
    resolve                              output 1341
    resolve_take                         input  1437
    resolve_valid                        output 1406
    room                                 output 1509
  }
  lookup_state {
    acl_take                             output  211
    acl_valid                            input   917
    admit_ok                             input   934
    admit_valid                          output 1140
    admit_zone                           output 1575
    attach                               input  1051
    attach_doomed                        output  258
    attach_valid                         input   456
    busy_entry                           output 1542
    busy_valid                           output 1483
    cmd                                  output 1545
    decision_room                        input   283
    flushing                             input   253
    insert_push                          output 1614
    insert_push_req                      output 1548
    inserted                             input   963
    inserted_take                        output  239
    inserted_valid                       input  1148
    match_check                          input  1011
    match_entry                          input  1270
    match_join                           input  1448
    match_valid                          input   311
    op_ready                             input  1490
    op_req                               output 1300
    op_valid                             output 1533
    open_entry                           output 1001
    open_valid                           output 1125
    open_wait                            output 1166
    pop_doomed                           input  1576
    pop_dropped                          input  1580
    pop_first_generation                 input  1558
    pop_first_upper                      input  1558
    pop_handle                           input   208
    pop_reason                           input  1562
    pop_rule                             input  1558
    pop_rule_valid                       input  1558
    pop_take                             output  352
    pop_valid                            input   235
    resolve                              input   399
    resolve_take                         output  303
    resolve_valid                        input   334
    writeback_take                       output   47
    writeback_valid                      input   778
  }
  miss_tracker {
    attach_taken_entry                   input  1669
    busy_entry                           input   198
    busy_valid                           input   257
    cmd                                  input   195
    empty                                output  878
    flushing                             input   256
    key_read                             input  1345
    key_read_done                        output 1495
    key_read_entry                       input  1270
    lock_ready                           output  717
    lock_req                             input   289
    lock_tag                             input   186
    lock_valid                           input   416
    match_alloc                          output  543
    match_append                         output  432
    match_busy                           output  151
    match_check                          output  729
    match_entry                          output  470
    match_req                            output 1564
    match_uncached                       output  619
    match_valid                          output 1429
    miss_cap                             input   215
    open_entry                           input   739
    open_valid                           input   794
    part_u_lists_cmd_pop_out             output 1228
    part_u_lists_head_generation_in      input   145
    part_u_lists_head_in                 input   310
    part_u_lists_head_upper_in           input   145
    part_u_lists_join_entry_out          output  787
    part_u_lists_join_now_out            output  303
    part_u_match_alloc_out               output  344
    part_u_match_cacheable_out           output 1114
    part_u_match_collide_in              input   862
    part_u_match_compare_key_out         output 1006
    part_u_match_compare_out             output  816
    part_u_match_compare_tag_out         output 1176
    part_u_match_hit_entry_in            input   593
    part_u_match_hit_in                  input   794
    part_u_match_live_out                output 1532
    part_u_match_spill_room_in           input   721
    part_u_offer_ready_out               output 1252
    pop_doomed                           output  164
    pop_dropped                          output  160
    pop_first_generation                 output  182
    pop_first_upper                      output  182
    pop_handle                           output 1532
    pop_reason                           output  178
    pop_rule                             output  182
    pop_rule_valid                       output  182
    pop_take                             input  1388
    pop_valid                            output 1505
    read_room                            input   231
    req                                  input   268
    req_tag                              input   186
    req_valid                            input   332
    reread_handle                        output  541
    reread_valid                         output  536
    unlock_entry                         input   499
    unlock_ready                         output  360
    unlock_revalidated                   input   693
    unlock_valid                         input   523
    waiter_first                         output  196
    writeback_ack                        input   806
    writeback_take                       input  1693
    writeback_valid                      output  962
  }
  miss_tracker_lists {
    append_now                           input  1364
    cmd_pop                              input   512
    head                                 output 1430
    head_generation                      output 1595
    head_upper                           output 1595
    join_entry                           input   953
    join_now                             input  1437
    reread_pop                           input  1302
  }
  miss_tracker_match {
    alloc                                input  1396
    cacheable                            input   626
    collide                              output  878
    compare                              input   924
    compare_key                          input   734
    compare_tag                          input   564
    hit                                  output  946
    hit_entry                            output 1147
    key_read                             input  1345
    key_read_done                        output 1495
    key_read_entry                       input  1270
    live                                 input   208
    spill_room                           output 1019
    stage_key                            input   176
  }
  miss_tracker_offer {
    offer_entry                          output 1390
    offer_handle                         output 1532
    offer_valid                          output 1505
    ready                                input   488
    take                                 input  1388
  }
  parser {
    desc_valid                           output 1417
    rst_n                                input   179
  }
  pkt_buf {
    lane_beat                            output 1408
    lane_done_index                      output  128
    lane_done_valid                      output  295
    lane_ready                           input   723
  }
  policy_loader {
    generation                           output 1390
    live_members                         output 1442
    reg_ready                            output  350
    reg_req                              input   417
    revalidate                           input   698
    tables_ready                         output 1488
    walk_revalidate                      output  511
  }
  reset_sync {
    rst_n                                output 1561
  }
  rule_counters {
    fate_retired                         input  1430
    half_irq                             output 1144
  }
  rx_gate {
    alloc_grant                          input  1208
    alloc_req                            output  779
    rx_tvalid                            input   631
  }
  sweeper {
    acl_ready                            input   976
    acl_req                              output  689
    acl_rsp                              input  1264
    acl_rsp_valid                        input  1286
    attach                               output  689
    attach_doomed                        input  1482
    attach_valid                         output 1284
    bank_spare                           input  1427
    flushing                             input   270
    generation                           input   350
    lock_ready                           input   719
    lock_req                             output 1082
    lock_valid                           output  615
    members                              input   298
    op_ready                             input  1470
    op_req                               output 1348
    op_rsp_valid                         input   533
    op_valid                             output 1426
    release_entry                        output 1241
    release_ready                        input  1380
    release_revalidated                  output 1047
    release_valid                        output 1217
    walk_revalidate                      input  1229
  }
  sweeper_acl {
    acl_ready                            input   302
    acl_req                              output  348
    acl_rsp                              input   600
    acl_rsp_valid                        input   269
    acl_valid                            output  799
    key_search                           input   475
    key_search_valid                     input   628
    path_ready                           output 1125
    path_req                             input   602
    path_rsp                             output 1013
    path_rsp_valid                       output  964
    path_valid                           input   225
    search                               output  418
    search_valid                         output  656
    sweep_ready                          output  764
    sweep_req                            input  1051
    sweep_rsp                            output  476
    sweep_rsp_valid                      output  454
  }
  top {
    m_axis_host_tready                   input   491
    part_g_port_0_u_egress_fate_in       input   787
    part_g_port_0_u_egress_host_cut_in   input   603
    part_g_port_1_u_egress_fate_in       input   787
    part_g_port_1_u_egress_host_cut_in   input   603
    part_u_conn_table_occupancy_in       input   353
    part_u_conn_table_ready_in           input   509
    part_u_counters_half_irq_in          input   603
    part_u_csr_irq_counter_half_out      output  635
    part_u_csr_irq_host_cut_out          output  635
    part_u_csr_table_empty_out           output  571
    part_u_csr_table_ready_out           output 1038
    part_u_lookup_open_in                input   371
    part_u_lookup_tracker_empty_in       input   953
    part_u_policy_loader_tables_ready_in input   252
    part_u_rule_counters_fate_retired_out output  310
    part_u_rule_counters_half_irq_in     input   596
    s_axis_rx0_tvalid                    input   631
    s_axis_rx1_tvalid                    input   631
  }
}
