# ============================================================================
# vfw_budgets.sdc : unit port budgets, written by pnr/budgets.py
# ============================================================================

# Generated from the crossings of the layout-size netlist (make
# pnr-crossings); do not edit. Ports not listed take the even split.
set unit_budgets {
  acl {
    req                                  input  1329
    req_ready                            output 1412
    req_valid                            input  1226
    rsp                                  output 1481
    rsp_valid                            output 1457
    search                               input  1208
    search_valid                         input   996
  }
  admission {
    req                                  input   235
    req_valid                            input   698
    rsp                                  output 1003
    rsp_valid                            output  480
    tick                                 input  1244
  }
  conn_table {
    flush                                input  1124
    insert_ready                         output  681
    insert_req                           input  1288
    insert_rsp                           output 1337
    insert_rsp_retry                     output 1517
    insert_rsp_valid                     output 1501
    insert_valid                         input   932
    lookup_ready                         output  766
    lookup_req                           input   272
    lookup_valid                         input   611
    occupancy                            output 1282
    op_ready                             output  574
    op_req                               input   738
    op_rsp                               output 1537
    op_rsp_valid                         output 1366
    op_valid                             input   845
    part_g_bank_0_u_bank_enable_out      output  215
    part_g_bank_0_u_bank_row_out         output  212
    part_g_bank_0_u_bank_wdata_out       output  256
    part_g_bank_0_u_bank_write_out       output  244
    part_g_bank_1_u_bank_enable_out      output  213
    part_g_bank_1_u_bank_row_out         output  209
    part_g_bank_1_u_bank_wdata_out       output  252
    part_g_bank_1_u_bank_write_out       output  244
    part_g_bank_2_u_bank_enable_out      output  209
    part_g_bank_2_u_bank_row_out         output  211
    part_g_bank_2_u_bank_wdata_out       output  256
    part_g_bank_2_u_bank_write_out       output  258
    part_g_bank_3_u_bank_enable_out      output  207
    part_g_bank_3_u_bank_row_out         output  211
    part_g_bank_3_u_bank_wdata_out       output  252
    part_g_bank_3_u_bank_write_out       output  258
    part_g_bank_4_u_bank_enable_out      output  208
    part_g_bank_4_u_bank_row_out         output  209
    part_g_bank_4_u_bank_wdata_out       output  256
    part_g_bank_4_u_bank_write_out       output  244
    part_g_bank_5_u_bank_enable_out      output  213
    part_g_bank_5_u_bank_row_out         output  208
    part_g_bank_5_u_bank_wdata_out       output  252
    part_g_bank_5_u_bank_write_out       output  244
    part_g_bank_6_u_bank_enable_out      output  214
    part_g_bank_6_u_bank_row_out         output  209
    part_g_bank_6_u_bank_wdata_out       output  256
    part_g_bank_6_u_bank_write_out       output  238
    part_g_bank_7_u_bank_enable_out      output  206
    part_g_bank_7_u_bank_row_out         output  208
    part_g_bank_7_u_bank_wdata_out       output  256
    part_g_bank_7_u_bank_write_out       output  252
    part_u_insert_load_out               output  516
    part_u_insert_lock_bank_in           input   283
    part_u_insert_lock_row_in            input   245
    part_u_insert_lock_valid_in          input   326
    part_u_insert_start_out              output  302
    part_u_insert_waiting_bank_in        input   241
    part_u_insert_waiting_in             input   282
    part_u_insert_waiting_row_in         input   267
    part_u_insert_write_busy_in          input   272
    part_u_insert_write_data_in          input   897
    part_u_insert_write_enable_in        input   657
    part_u_insert_write_row_in           input   533
    ready                                output 1241
    spare                                output  797
  }
  conn_table_bank {
    enable                               input  1534
    row                                  input  1532
    wdata                                input  1488
    write                                input  1502
  }
  conn_table_evict {
    in_ready                             output  528
    in_req                               input   986
    in_valid                             input   739
    out_rsp                              output 1071
    out_valid                            output 1167
    table_ready                          input  1059
    table_req                            output  452
    table_rsp                            input   403
    table_rsp_retry                      input   223
    table_rsp_valid                      input   239
    table_valid                          output  808
  }
  conn_table_insert {
    load                                 input  1224
    lock_bank                            output 1457
    lock_row                             output 1495
    lock_valid                           output 1414
    req                                  input  1288
    rsp                                  output 1337
    rsp_retry                            output 1517
    rsp_valid                            output 1501
    start                                input  1438
    waiting                              output 1458
    waiting_bank                         output 1499
    waiting_row                          output 1473
    write_busy                           output 1468
    write_data                           output  843
    write_enable                         output 1083
    write_row                            output 1207
  }
  counters {
    half_irq                             output 1077
  }
  csr {
    irq_counter_half                     input  1055
    irq_host_cut                         input  1055
    loader_reg_ready                     input  1319
    loader_reg_req                       output 1281
    miss_cap                             output 1468
    revalidate                           output 1023
    table_empty                          input  1178
    table_ready                          input  1029
    tick_divider                         output 1471
  }
  egress {
    alloc_grant                          output  583
    alloc_req                            input   938
    fate                                 output 1266
    host_cut                             output 1228
    host_ready                           input   745
    host_valid                           output 1396
    lane_beat                            input   435
    lane_done_index                      input  1492
    lane_done_valid                      input  1375
    lane_ready                           output  978
  }
  flow_ctrl {
    decision_room                        output 1396
    desc_valid                           input   369
    lookup_desc                          output 1442
    lookup_valid                         output 1434
    table_ready                          input   674
  }
  host_mux {
    host_tready                          input   458
    in_ready                             output  995
    in_valid                             input   344
  }
  lookup {
    acl_req                              output  411
    acl_req_ready                        input   328
    acl_req_valid                        output  514
    acl_rsp                              input   259
    acl_rsp_valid                        input   283
    decision_room                        input   344
    flushing                             output 1483
    in_desc                              input   298
    in_valid                             input   306
    insert_ready                         input  1212
    insert_req                           output  754
    insert_rsp                           input   669
    insert_rsp_valid                     input   573
    insert_valid                         output 1001
    lookup_ready                         input   974
    lookup_req                           output 1468
    lookup_valid                         output 1129
    miss_cap                             input   272
    op_ready                             input  1166
    op_req                               output 1002
    op_rsp                               input   357
    op_rsp_valid                         input   374
    op_valid                             output  895
    open                                 output 1364
    part_u_admission_rsp_in              input   737
    part_u_admission_tick_out            output  496
    part_u_key_in_desc_out               output  900
    part_u_key_in_valid_out              output  287
    part_u_key_out_valid_in              input   244
    part_u_key_search_valid_in           input   452
    part_u_queues_insert_idle_in         input   685
    part_u_queues_match_push_out         output  379
    part_u_read_push_out                 output  452
    part_u_read_push_read_out            output  365
    part_u_state_admit_ok_out            output  848
    part_u_state_match_join_out          output  394
    part_u_state_op_ready_out            output  412
    part_u_state_op_req_in               input   558
    part_u_state_op_valid_in             input   347
    part_u_sweep_acl_key_search_valid_out output 1006
    part_u_tracker_lock_req_out          output 1505
    part_u_tracker_lock_valid_out        output 1222
    part_u_tracker_match_alloc_in        input  1116
    part_u_tracker_match_append_in       input  1182
    part_u_tracker_match_busy_in         input  1503
    part_u_tracker_match_check_in        input  1167
    part_u_tracker_match_entry_in        input  1244
    part_u_tracker_match_req_in          input   508
    part_u_tracker_match_uncached_in     input  1016
    part_u_tracker_match_valid_in        input   470
    part_u_tracker_req_valid_out         output 1344
    part_u_tracker_reread_handle_in      input  1220
    part_u_tracker_reread_valid_in       input  1166
    part_u_tracker_unlock_entry_out      output 1132
    part_u_tracker_unlock_ready_in       input  1526
    part_u_tracker_unlock_revalidated_out output  937
    part_u_tracker_unlock_valid_out      output 1068
    part_u_tracker_waiter_first_in       input  1449
    part_u_tracker_writeback_ack_out     output  882
    search                               output  532
    search_valid                         output  744
    sweep_acl_ready                      output  707
    sweep_acl_req                        input   963
    sweep_acl_rsp                        output  826
    sweep_acl_rsp_valid                  output  815
    sweep_attach                         input  1033
    sweep_attach_doomed                  output  275
    sweep_attach_valid                   input   510
    sweep_lock_req                       input   647
    sweep_lock_valid                     input   977
    sweep_op_req                         input   469
    sweep_op_rsp_valid                   output 1157
    sweep_op_valid                       input   593
    sweep_release_entry                  input   476
    sweep_release_revalidated            input   622
    sweep_release_valid                  input   488
    table_flush                          output  616
    tick_divider                         input   269
    tracker_empty                        output  741
  }
  lookup_key {
    in_desc                              input   840
    in_valid                             input  1453
    out_req                              output 1416
    out_tag                              output 1483
    out_valid                            output 1496
    search                               output 1193
    search_valid                         output 1288
  }
  lookup_queues {
    acl_req                              output 1046
    acl_req_ready                        input   567
    acl_req_valid                        output 1474
    acl_rsp                              input   398
    acl_rsp_valid                        input   424
    flushing                             input   389
    insert_idle                          output 1055
    insert_push                          input   349
    insert_push_req                      input   573
    insert_ready                         input  1212
    insert_req                           output  754
    insert_rsp                           input   669
    insert_rsp_valid                     input   573
    insert_valid                         output 1001
    inserted                             output  807
    inserted_take                        input  1452
    inserted_valid                       output  715
    match_push                           input  1361
    open_push                            input   618
    open_wait                            input   599
    result                               output 1143
    result_take                          input  1448
    result_valid                         output 1113
  }
  lookup_read {
    key_read                             output  509
    key_read_done                        input   280
    key_read_entry                       output  574
    lookup_ready                         input   974
    lookup_req                           output 1468
    lookup_valid                         output 1129
    push                                 input  1288
    push_read                            input  1375
    resolve                              output 1302
    resolve_take                         input  1361
    resolve_valid                        output 1314
    room                                 output 1464
  }
  lookup_state {
    acl                                  input   597
    acl_take                             output  292
    acl_valid                            input   627
    admit_ok                             input   892
    admit_valid                          output 1042
    admit_zone                           output 1515
    attach                               input  1033
    attach_doomed                        output  275
    attach_valid                         input   510
    busy_entry                           output 1515
    busy_valid                           output 1462
    cmd                                  output 1493
    decision_room                        input   344
    flushing                             input   257
    insert_push                          output 1391
    insert_push_req                      output 1167
    inserted                             input   933
    inserted_take                        output  288
    inserted_valid                       input  1025
    match_check                          input   957
    match_entry                          input  1294
    match_join                           input  1346
    match_valid                          input   371
    op_ready                             input  1328
    op_req                               output 1182
    op_valid                             output 1393
    open_entry                           output  911
    open_valid                           output 1122
    open_wait                            output 1141
    pop_doomed                           input  1489
    pop_dropped                          input  1488
    pop_first_generation                 input  1480
    pop_first_upper                      input  1480
    pop_handle                           input   288
    pop_reason                           input  1480
    pop_rule                             input  1486
    pop_rule_valid                       input  1480
    pop_take                             output  497
    pop_valid                            input   316
    resolve                              input   438
    resolve_take                         output  379
    resolve_valid                        input   426
    writeback_take                       output  128
    writeback_valid                      input   785
  }
  miss_tracker {
    attach_taken_entry                   input  1572
    busy_entry                           input   225
    busy_valid                           input   278
    cmd                                  input   247
    empty                                output  828
    flushing                             input   259
    key_read                             input  1231
    key_read_done                        output 1460
    key_read_entry                       input  1166
    lock_ready                           output  667
    lock_req                             input   349
    lock_tag                             input   257
    lock_valid                           input   518
    match_alloc                          output  624
    match_append                         output  568
    match_busy                           output  237
    match_check                          output  783
    match_entry                          output  496
    match_req                            output 1497
    match_uncached                       output  724
    match_valid                          output 1369
    miss_cap                             input   272
    open_entry                           input   829
    open_valid                           input   884
    part_u_lists_cmd_pop_out             output 1210
    part_u_lists_head_generation_in      input   213
    part_u_lists_head_in                 input   341
    part_u_lists_head_upper_in           input   213
    part_u_lists_join_now_out            output  365
    part_u_match_alloc_out               output  451
    part_u_match_cacheable_out           output 1098
    part_u_match_collide_in              input   832
    part_u_match_compare_key_out         output  997
    part_u_match_compare_out             output  794
    part_u_match_compare_tag_out         output 1136
    part_u_match_hit_entry_in            input   361
    part_u_match_hit_in                  input   791
    part_u_match_live_out                output 1437
    part_u_match_spill_room_in           input   784
    part_u_offer_ready_out               output 1183
    pop_doomed                           output  251
    pop_dropped                          output  252
    pop_first_generation                 output  260
    pop_first_upper                      output  260
    pop_handle                           output 1452
    pop_reason                           output  260
    pop_rule                             output  254
    pop_rule_valid                       output  260
    pop_take                             input  1243
    pop_valid                            output 1424
    read_room                            input   276
    req                                  input   324
    req_tag                              input   257
    req_valid                            input   396
    reread_handle                        output  520
    reread_valid                         output  574
    unlock_entry                         input   608
    unlock_ready                         output  214
    unlock_revalidated                   input   803
    unlock_valid                         input   672
    waiter_first                         output  291
    writeback_ack                        input   858
    writeback_take                       input  1612
    writeback_valid                      output  955
  }
  miss_tracker_lists {
    append_now                           input  1172
    cmd_pop                              input   530
    head                                 output 1399
    head_generation                      output 1527
    head_upper                           output 1527
    join_now                             input  1375
    reread_entry                         input   938
    reread_pop                           input  1271
  }
  miss_tracker_match {
    alloc                                input  1289
    cacheable                            input   642
    collide                              output  908
    compare                              input   946
    compare_key                          input   743
    compare_tag                          input   604
    hit                                  output  949
    hit_entry                            output 1379
    key_read                             input  1231
    key_read_done                        output 1460
    key_read_entry                       input  1166
    live                                 input   303
    spill_room                           output  956
    stage_key                            input   243
  }
  miss_tracker_offer {
    offer_entry                          output 1336
    offer_handle                         output 1452
    offer_valid                          output 1424
    ready                                input   557
    take                                 input  1243
  }
  parser {
    desc_valid                           output 1371
    rst_n                                input   230
  }
  pkt_buf {
    lane_beat                            output 1305
    lane_done_index                      output  248
    lane_done_valid                      output  365
    lane_ready                           input   762
  }
  policy_loader {
    generation                           output 1317
    live_members                         output 1400
    reg_ready                            output  421
    reg_req                              input   459
    revalidate                           input   717
    tables_ready                         output 1409
    walk_revalidate                      output  610
  }
  reset_sync {
    rst_n                                output 1510
  }
  rule_counters {
    fate_retired                         input  1333
    half_irq                             output 1069
  }
  rx_gate {
    alloc_grant                          input  1157
    alloc_req                            output  802
    rx_tvalid                            input   529
  }
  sweeper {
    acl_ready                            input  1033
    acl_req                              output  777
    acl_rsp                              input   914
    acl_rsp_valid                        input   925
    attach                               output  707
    attach_doomed                        input  1465
    attach_valid                         output 1230
    bank_spare                           input   943
    flushing                             input   269
    generation                           input   423
    lock_req                             output 1093
    lock_valid                           output  763
    members                              input   340
    op_req                               output 1271
    op_rsp_valid                         input   583
    op_valid                             output 1147
    release_entry                        output 1264
    release_revalidated                  output 1118
    release_valid                        output 1252
    walk_revalidate                      input  1130
  }
  sweeper_acl {
    acl_ready                            input   328
    acl_req                              output  411
    acl_rsp                              input   259
    acl_rsp_valid                        input   283
    acl_valid                            output  514
    key_search                           input   547
    key_search_valid                     input   734
    path_ready                           output 1173
    path_req                             input   694
    path_rsp                             output 1342
    path_rsp_valid                       output 1316
    path_valid                           input   266
    search                               output  532
    search_valid                         output  744
    sweep_ready                          output  707
    sweep_req                            input   963
    sweep_rsp                            output  826
    sweep_rsp_valid                      output  815
  }
  top {
    m_axis_host_tready                   input   458
    part_g_port_0_u_egress_fate_in       input   795
    part_g_port_0_u_egress_host_cut_in   input   670
    part_g_port_1_u_egress_fate_in       input   795
    part_g_port_1_u_egress_host_cut_in   input   670
    part_u_conn_table_occupancy_in       input   458
    part_u_conn_table_ready_in           input   499
    part_u_counters_half_irq_in          input   663
    part_u_csr_irq_counter_half_out      output  685
    part_u_csr_irq_host_cut_out          output  685
    part_u_csr_table_empty_out           output  562
    part_u_csr_table_ready_out           output 1066
    part_u_lookup_open_in                input   376
    part_u_lookup_tracker_empty_in       input   999
    part_u_policy_loader_tables_ready_in input   331
    part_u_rule_counters_fate_retired_out output  407
    part_u_rule_counters_half_irq_in     input   671
    s_axis_rx0_tvalid                    input   529
    s_axis_rx1_tvalid                    input   529
  }
}
