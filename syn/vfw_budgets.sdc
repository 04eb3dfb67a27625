# ============================================================================
# vfw_budgets.sdc : unit port budgets, written by pnr/budgets.py
# ============================================================================

# Generated from the crossings of the layout-size netlist (make
# pnr-crossings); do not edit. Ports not listed take the even split.
set unit_budgets {
  acl {
    req                                  input  1281
    req_ready                            output 1358
    req_valid                            input   930
    rsp                                  output 1109
    rsp_valid                            output 1383
    search                               input  1227
    search_valid                         input  1028
  }
  admission {
    req                                  input   232
    req_valid                            input   627
    rsp                                  output  956
    rsp_valid                            output  529
    tick                                 input  1203
  }
  conn_table {
    flush                                input  1065
    insert_ready                         output  500
    insert_req                           input   579
    insert_retry                         input  1043
    insert_rsp                           output 1327
    insert_rsp_retry                     output 1526
    insert_rsp_valid                     output 1511
    insert_valid                         input   522
    lookup_ready                         output  700
    lookup_req                           input   238
    lookup_valid                         input  1167
    occupancy                            output 1283
    op_ready                             output  396
    op_req                               input   622
    op_rsp                               output 1524
    op_rsp_valid                         output 1345
    op_valid                             input   482
    part_g_bank_0_u_bank_enable_out      output  131
    part_g_bank_0_u_bank_row_out         output  134
    part_g_bank_0_u_bank_wdata_out       output  261
    part_g_bank_0_u_bank_write_out       output  157
    part_g_bank_1_u_bank_enable_out      output  133
    part_g_bank_1_u_bank_row_out         output  133
    part_g_bank_1_u_bank_wdata_out       output  261
    part_g_bank_1_u_bank_write_out       output  157
    part_g_bank_2_u_bank_enable_out      output  133
    part_g_bank_2_u_bank_row_out         output  134
    part_g_bank_2_u_bank_wdata_out       output  261
    part_g_bank_2_u_bank_write_out       output  157
    part_g_bank_3_u_bank_enable_out      output  133
    part_g_bank_3_u_bank_row_out         output  134
    part_g_bank_3_u_bank_wdata_out       output  261
    part_g_bank_3_u_bank_write_out       output  157
    part_g_bank_4_u_bank_enable_out      output  132
    part_g_bank_4_u_bank_row_out         output  134
    part_g_bank_4_u_bank_wdata_out       output  261
    part_g_bank_4_u_bank_write_out       output  157
    part_g_bank_5_u_bank_enable_out      output  133
    part_g_bank_5_u_bank_row_out         output  134
    part_g_bank_5_u_bank_wdata_out       output  261
    part_g_bank_5_u_bank_write_out       output  157
    part_g_bank_6_u_bank_enable_out      output  133
    part_g_bank_6_u_bank_row_out         output  134
    part_g_bank_6_u_bank_wdata_out       output  261
    part_g_bank_6_u_bank_write_out       output  157
    part_g_bank_7_u_bank_enable_out      output  134
    part_g_bank_7_u_bank_row_out         output  133
    part_g_bank_7_u_bank_wdata_out       output  261
    part_g_bank_7_u_bank_write_out       output  157
    part_u_insert_accept_out             output  368
    part_u_insert_lock_bank_in           input   234
    part_u_insert_lock_row_in            input   199
    part_u_insert_lock_valid_in          input   244
    part_u_insert_write_bank_in          input   274
    part_u_insert_write_data_in          input   881
    part_u_insert_write_enable_in        input   874
    part_u_insert_write_row_in           input   626
    part_u_insert_write_valid_in         input   267
    ready                                output 1175
    spare                                output  338
  }
  conn_table_bank {
    enable                               input  1609
    row                                  input  1607
    wdata                                input  1479
    write                                input  1583
  }
  conn_table_evict {
    in_ready                             output  373
    in_req                               input   371
    in_valid                             input   326
    out_rsp                              output 1068
    out_valid                            output 1208
    table_ready                          input  1240
    table_req                            output 1161
    table_retry                          output  697
    table_rsp                            input   413
    table_rsp_retry                      input   214
    table_rsp_valid                      input   229
    table_valid                          output 1218
  }
  conn_table_insert {
    accept                               input  1372
    lock_bank                            output 1506
    lock_row                             output 1541
    lock_valid                           output 1496
    req                                  input  1399
    retry                                input  1043
    rsp                                  output 1327
    rsp_retry                            output 1526
    rsp_valid                            output 1511
    write_bank                           output 1466
    write_data                           output  859
    write_enable                         output  866
    write_row                            output 1114
    write_valid                          output 1473
  }
  counters {
    half_irq                             output 1077
  }
  csr {
    irq_counter_half                     input  1055
    irq_host_cut                         input  1055
    loader_reg_ready                     input  1319
    loader_reg_req                       output 1279
    miss_cap                             output 1467
    revalidate                           output 1015
    table_empty                          input  1135
    table_ready                          input  1100
    tick_divider                         output 1445
  }
  egress {
    alloc_grant                          output  583
    alloc_req                            input   910
    fate                                 output 1266
    host_cut                             output 1228
    host_ready                           input   744
    host_valid                           output 1396
    lane_beat                            input   433
    lane_done_index                      input  1492
    lane_done_valid                      input  1384
    lane_ready                           output  980
  }
  flow_ctrl {
    decision_room                        output 1397
    desc_valid                           input   374
    lookup_desc                          output 1439
    lookup_valid                         output 1429
    table_ready                          input   737
  }
  host_mux {
    host_tready                          input   459
    in_ready                             output  996
    in_valid                             input   344
  }
  lookup {
    acl_req                              output  459
    acl_req_ready                        input   382
    acl_req_valid                        output  810
    acl_rsp                              input   631
    acl_rsp_valid                        input   357
    decision_room                        input   343
    flushing                             output 1523
    in_desc                              input   301
    in_valid                             input   311
    insert_ready                         input  1367
    insert_req                           output 1369
    insert_rsp                           input   672
    insert_rsp_valid                     input   532
    insert_valid                         output 1414
    lookup_ready                         input  1040
    lookup_req                           output 1502
    lookup_valid                         output  573
    miss_cap                             input   273
    op_ready                             input  1344
    op_req                               output 1118
    op_rsp                               input   377
    op_rsp_valid                         input   395
    op_valid                             output 1258
    open                                 output 1305
    part_u_admission_rsp_in              input   784
    part_u_admission_tick_out            output  537
    part_u_key_in_desc_out               output  900
    part_u_key_in_valid_out              output  298
    part_u_key_out_valid_in              input   239
    part_u_key_search_valid_in           input   406
    part_u_queues_insert_idle_in         input   683
    part_u_queues_match_push_out         output  355
    part_u_read_push_out                 output  430
    part_u_read_push_read_out            output  352
    part_u_state_admit_ok_out            output  802
    part_u_state_match_join_out          output  334
    part_u_state_op_ready_out            output  280
    part_u_state_op_req_in               input   465
    part_u_state_op_valid_in             input   248
    part_u_sweep_acl_key_search_valid_out output 1082
    part_u_tracker_lock_req_out          output 1508
    part_u_tracker_lock_valid_out        output 1243
    part_u_tracker_match_alloc_in        input  1168
    part_u_tracker_match_append_in       input  1266
    part_u_tracker_match_busy_in         input  1513
    part_u_tracker_match_check_in        input  1249
    part_u_tracker_match_entry_in        input  1238
    part_u_tracker_match_req_in          input   523
    part_u_tracker_match_uncached_in     input  1062
    part_u_tracker_match_valid_in        input   522
    part_u_tracker_req_valid_out         output 1352
    part_u_tracker_reread_handle_in      input  1163
    part_u_tracker_reread_valid_in       input  1176
    part_u_tracker_waiter_first_in       input  1481
    part_u_tracker_writeback_ack_out     output  882
    search                               output  513
    search_valid                         output  712
    sweep_acl_ready                      output  757
    sweep_acl_req                        input   997
    sweep_acl_rsp                        output  513
    sweep_acl_rsp_valid                  output  495
    sweep_attach                         input  1036
    sweep_attach_doomed                  output  304
    sweep_attach_valid                   input   496
    sweep_lock_ready                     output  984
    sweep_lock_req                       input   672
    sweep_lock_valid                     input  1077
    sweep_op_ready                       output  295
    sweep_op_req                         input   421
    sweep_op_rsp_valid                   output 1124
    sweep_op_valid                       input   340
    sweep_release_entry                  input   523
    sweep_release_ready                  output  402
    sweep_release_revalidated            input   701
    sweep_release_valid                  input   554
    table_flush                          output  675
    tick_divider                         input   295
    tracker_empty                        output  796
  }
  lookup_key {
    in_desc                              input   840
    in_valid                             input  1442
    out_req                              output 1404
    out_tag                              output 1487
    out_valid                            output 1501
    search                               output 1204
    search_valid                         output 1334
  }
  lookup_queues {
    acl_req                              output 1104
    acl_req_ready                        input   661
    acl_req_valid                        output 1448
    acl_rsp                              input   747
    acl_rsp_valid                        input   792
    flushing                             input   217
    insert_idle                          output 1057
    insert_push                          input   168
    insert_push_req                      input   231
    insert_ready                         input  1367
    insert_req                           output 1369
    insert_rsp                           input   672
    insert_rsp_valid                     input   532
    insert_valid                         output 1414
    inserted                             output  782
    inserted_take                        input  1457
    inserted_valid                       output  615
    match_push                           input  1385
    open_push                            input   648
    open_wait                            input   612
    result                               output  857
    result_take                          input  1483
    result_valid                         output  814
  }
  lookup_read {
    key_read                             output  480
    key_read_done                        input   306
    key_read_entry                       output  537
    lookup_ready                         input  1040
    lookup_req                           output 1502
    lookup_valid                         output  573
    push                                 input  1310
    push_read                            input  1388
    resolve                              output 1298
    resolve_take                         input  1404
    resolve_valid                        output 1353
    room                                 output 1440
  }
  lookup_state {
    acl                                  input   883
    acl_take                             output  257
    acl_valid                            input   926
    admit_ok                             input   938
    admit_valid                          output 1113
    admit_zone                           output 1511
    attach                               input  1036
    attach_doomed                        output  304
    attach_valid                         input   496
    busy_entry                           output 1485
    busy_valid                           output 1431
    cmd                                  output 1488
    decision_room                        input   343
    flushing                             input   310
    insert_push                          output 1572
    insert_push_req                      output 1509
    inserted                             input   958
    inserted_take                        output  283
    inserted_valid                       input  1125
    match_check                          input  1003
    match_entry                          input  1239
    match_join                           input  1406
    match_valid                          input   375
    op_ready                             input  1460
    op_req                               output 1275
    op_valid                             output 1492
    open_entry                           output  975
    open_valid                           output 1092
    open_wait                            output 1128
    pop_doomed                           input  1488
    pop_dropped                          input  1494
    pop_first_generation                 input  1465
    pop_first_upper                      input  1465
    pop_handle                           input   274
    pop_reason                           input  1470
    pop_rule                             input  1465
    pop_rule_valid                       input  1465
    pop_take                             output  381
    pop_valid                            input   299
    resolve                              input   442
    resolve_take                         output  336
    resolve_valid                        input   387
    writeback_take                       output  110
    writeback_valid                      input   782
  }
  miss_tracker {
    attach_taken_entry                   input  1578
    busy_entry                           input   255
    busy_valid                           input   309
    cmd                                  input   252
    empty                                output  900
    flushing                             input   315
    key_read                             input  1260
    key_read_done                        output 1434
    key_read_entry                       input  1203
    lock_ready                           output  643
    lock_req                             input   359
    lock_tag                             input   253
    lock_valid                           input   497
    match_alloc                          output  572
    match_append                         output  474
    match_busy                           output  227
    match_check                          output  737
    match_entry                          output  502
    match_req                            output 1516
    match_uncached                       output  678
    match_valid                          output 1365
    miss_cap                             input   273
    open_entry                           input   765
    open_valid                           input   811
    part_u_lists_cmd_pop_out             output 1173
    part_u_lists_head_generation_in      input   201
    part_u_lists_head_in                 input   373
    part_u_lists_head_upper_in           input   201
    part_u_lists_join_entry_out          output  786
    part_u_lists_join_now_out            output  356
    part_u_match_alloc_out               output  390
    part_u_match_cacheable_out           output 1073
    part_u_match_collide_in              input   860
    part_u_match_compare_key_out         output  976
    part_u_match_compare_out             output  809
    part_u_match_compare_tag_out         output 1135
    part_u_match_hit_entry_in            input   610
    part_u_match_hit_in                  input   796
    part_u_match_live_out                output 1491
    part_u_match_spill_room_in           input   733
    part_u_offer_ready_out               output 1216
    pop_doomed                           output  252
    pop_dropped                          output  246
    pop_first_generation                 output  275
    pop_first_upper                      output  275
    pop_handle                           output 1466
    pop_reason                           output  270
    pop_rule                             output  275
    pop_rule_valid                       output  275
    pop_take                             input  1359
    pop_valid                            output 1441
    read_room                            input   300
    req                                  input   336
    req_tag                              input   253
    req_valid                            input   388
    reread_handle                        output  577
    reread_valid                         output  564
    unlock_entry                         input   523
    unlock_ready                         output  402
    unlock_revalidated                   input   701
    unlock_valid                         input   554
    waiter_first                         output  259
    writeback_ack                        input   858
    writeback_take                       input  1630
    writeback_valid                      output  958
  }
  miss_tracker_lists {
    append_now                           input  1328
    cmd_pop                              input   567
    head                                 output 1367
    head_generation                      output 1539
    head_upper                           output 1539
    join_entry                           input   954
    join_now                             input  1384
    reread_pop                           input  1272
  }
  miss_tracker_match {
    alloc                                input  1350
    cacheable                            input   667
    collide                              output  880
    compare                              input   931
    compare_key                          input   764
    compare_tag                          input   605
    hit                                  output  944
    hit_entry                            output 1130
    key_read                             input  1260
    key_read_done                        output 1434
    key_read_entry                       input  1203
    live                                 input   249
    spill_room                           output 1007
    stage_key                            input   224
  }
  miss_tracker_offer {
    offer_entry                          output 1339
    offer_handle                         output 1466
    offer_valid                          output 1441
    ready                                input   524
    take                                 input  1359
  }
  parser {
    desc_valid                           output 1366
    rst_n                                input   233
  }
  pkt_buf {
    lane_beat                            output 1307
    lane_done_index                      output  248
    lane_done_valid                      output  356
    lane_ready                           input   760
  }
  policy_loader {
    generation                           output 1328
    live_members                         output 1394
    reg_ready                            output  421
    reg_req                              input   461
    revalidate                           input   725
    tables_ready                         output 1407
    walk_revalidate                      output  597
  }
  reset_sync {
    rst_n                                output 1507
  }
  rule_counters {
    fate_retired                         input  1333
    half_irq                             output 1069
  }
  rx_gate {
    alloc_grant                          input  1157
    alloc_req                            output  830
    rx_tvalid                            input   595
  }
  sweeper {
    acl_ready                            input   983
    acl_req                              output  743
    acl_rsp                              input  1227
    acl_rsp_valid                        input  1245
    attach                               output  704
    attach_doomed                        input  1436
    attach_valid                         output 1244
    bank_spare                           input  1402
    flushing                             input   327
    generation                           input   412
    lock_ready                           input   756
    lock_req                             output 1068
    lock_valid                           output  663
    members                              input   346
    op_ready                             input  1445
    op_req                               output 1319
    op_rsp_valid                         input   616
    op_valid                             output 1400
    release_entry                        output 1217
    release_ready                        input  1338
    release_revalidated                  output 1039
    release_valid                        output 1186
    walk_revalidate                      input  1143
  }
  sweeper_acl {
    acl_ready                            input   382
    acl_req                              output  459
    acl_rsp                              input   631
    acl_rsp_valid                        input   357
    acl_valid                            output  810
    key_search                           input   536
    key_search_valid                     input   658
    path_ready                           output 1079
    path_req                             input   636
    path_rsp                             output  993
    path_rsp_valid                       output  948
    path_valid                           input   292
    search                               output  513
    search_valid                         output  712
    sweep_ready                          output  757
    sweep_req                            input   997
    sweep_rsp                            output  513
    sweep_rsp_valid                      output  495
  }
  top {
    m_axis_host_tready                   input   459
    part_g_port_0_u_egress_fate_in       input   795
    part_g_port_0_u_egress_host_cut_in   input   670
    part_g_port_1_u_egress_fate_in       input   795
    part_g_port_1_u_egress_host_cut_in   input   670
    part_u_conn_table_occupancy_in       input   457
    part_u_conn_table_ready_in           input   565
    part_u_counters_half_irq_in          input   663
    part_u_csr_irq_counter_half_out      output  685
    part_u_csr_irq_host_cut_out          output  685
    part_u_csr_table_empty_out           output  605
    part_u_csr_table_ready_out           output 1003
    part_u_lookup_open_in                input   435
    part_u_lookup_tracker_empty_in       input   944
    part_u_policy_loader_tables_ready_in input   333
    part_u_rule_counters_fate_retired_out output  407
    part_u_rule_counters_half_irq_in     input   671
    s_axis_rx0_tvalid                    input   595
    s_axis_rx1_tvalid                    input   595
  }
}
