# ============================================================================
# vfw_budgets.sdc : unit port budgets, written by pnr/budgets.py
# ============================================================================

# Generated from the crossings of the layout-size netlist (make
# pnr-crossings); do not edit. Ports not listed take the even split.
set unit_budgets {
  acl {
    req                                  input  1265
    req_ready                            output 1351
    req_valid                            input   930
    rsp                                  output 1093
    rsp_valid                            output 1372
    search                               input  1203
    search_valid                         input  1028
  }
  admission {
    req                                  input   232
    req_valid                            input   652
    rsp                                  output  962
    rsp_valid                            output  510
    tick                                 input  1223
  }
  conn_table {
    flush                                input  1162
    insert_ready                         output  702
    insert_req                           input  1305
    insert_rsp                           output 1345
    insert_rsp_retry                     output 1524
    insert_rsp_valid                     output 1507
    insert_valid                         input   910
    lookup_ready                         output  731
    lookup_req                           input   272
    lookup_valid                         input   552
    occupancy                            output 1284
    op_ready                             output  741
    op_req                               input   637
    op_rsp                               output 1525
    op_rsp_valid                         output 1357
    op_valid                             input   843
    part_g_bank_0_u_bank_enable_out      output  206
    part_g_bank_0_u_bank_row_out         output  201
    part_g_bank_0_u_bank_wdata_out       output  258
    part_g_bank_0_u_bank_write_out       output  232
    part_g_bank_1_u_bank_enable_out      output  209
    part_g_bank_1_u_bank_row_out         output  206
    part_g_bank_1_u_bank_wdata_out       output  258
    part_g_bank_1_u_bank_write_out       output  235
    part_g_bank_2_u_bank_enable_out      output  208
    part_g_bank_2_u_bank_row_out         output  209
    part_g_bank_2_u_bank_wdata_out       output  258
    part_g_bank_2_u_bank_write_out       output  246
    part_g_bank_3_u_bank_enable_out      output  208
    part_g_bank_3_u_bank_row_out         output  209
    part_g_bank_3_u_bank_wdata_out       output  258
    part_g_bank_3_u_bank_write_out       output  246
    part_g_bank_4_u_bank_enable_out      output  206
    part_g_bank_4_u_bank_row_out         output  207
    part_g_bank_4_u_bank_wdata_out       output  258
    part_g_bank_4_u_bank_write_out       output  244
    part_g_bank_5_u_bank_enable_out      output  208
    part_g_bank_5_u_bank_row_out         output  205
    part_g_bank_5_u_bank_wdata_out       output  258
    part_g_bank_5_u_bank_write_out       output  246
    part_g_bank_6_u_bank_enable_out      output  209
    part_g_bank_6_u_bank_row_out         output  209
    part_g_bank_6_u_bank_wdata_out       output  258
    part_g_bank_6_u_bank_write_out       output  235
    part_g_bank_7_u_bank_enable_out      output  208
    part_g_bank_7_u_bank_row_out         output  212
    part_g_bank_7_u_bank_wdata_out       output  258
    part_g_bank_7_u_bank_write_out       output  246
    part_u_insert_load_out               output  509
    part_u_insert_lock_bank_in           input   273
    part_u_insert_lock_row_in            input   231
    part_u_insert_lock_valid_in          input   299
    part_u_insert_start_out              output  351
    part_u_insert_waiting_bank_in        input   237
    part_u_insert_waiting_in             input   279
    part_u_insert_waiting_row_in         input   256
    part_u_insert_write_busy_in          input   284
    part_u_insert_write_data_in          input   884
    part_u_insert_write_enable_in        input   654
    part_u_insert_write_row_in           input   528
    ready                                output 1221
    spare                                output  825
  }
  conn_table_bank {
    enable                               input  1534
    row                                  input  1539
    wdata                                input  1482
    write                                input  1508
  }
  conn_table_evict {
    in_ready                             output  547
    in_req                               input   979
    in_valid                             input   703
    out_rsp                              output 1079
    out_valid                            output 1166
    table_ready                          input  1038
    table_req                            output  435
    table_rsp                            input   395
    table_rsp_retry                      input   216
    table_rsp_valid                      input   233
    table_valid                          output  830
  }
  conn_table_insert {
    load                                 input  1231
    lock_bank                            output 1467
    lock_row                             output 1509
    lock_valid                           output 1441
    req                                  input  1305
    rsp                                  output 1345
    rsp_retry                            output 1524
    rsp_valid                            output 1507
    start                                input  1389
    waiting                              output 1461
    waiting_bank                         output 1503
    waiting_row                          output 1484
    write_busy                           output 1456
    write_data                           output  856
    write_enable                         output 1086
    write_row                            output 1212
  }
  counters {
    half_irq                             output 1077
  }
  csr {
    irq_counter_half                     input  1055
    irq_host_cut                         input  1055
    loader_reg_ready                     input  1319
    loader_reg_req                       output 1282
    miss_cap                             output 1459
    revalidate                           output 1023
    table_empty                          input  1156
    table_ready                          input  1071
    tick_divider                         output 1466
  }
  egress {
    alloc_grant                          output  548
    alloc_req                            input   960
    fate                                 output 1266
    host_cut                             output 1228
    host_ready                           input   751
    host_valid                           output 1396
    lane_beat                            input   433
    lane_done_index                      input  1492
    lane_done_valid                      input  1384
    lane_ready                           output  980
  }
  flow_ctrl {
    decision_room                        output 1388
    desc_valid                           input   377
    lookup_desc                          output 1427
    lookup_valid                         output 1434
    table_ready                          input   699
  }
  host_mux {
    host_tready                          input   456
    in_ready                             output  989
    in_valid                             input   344
  }
  lookup {
    acl_req                              output  475
    acl_req_ready                        input   389
    acl_req_valid                        output  810
    acl_rsp                              input   647
    acl_rsp_valid                        input   368
    decision_room                        input   352
    flushing                             output 1444
    in_desc                              input   313
    in_valid                             input   306
    insert_ready                         input  1193
    insert_req                           output  761
    insert_rsp                           input   661
    insert_rsp_valid                     input   574
    insert_valid                         output 1037
    lookup_ready                         input  1009
    lookup_req                           output 1468
    lookup_valid                         output 1188
    miss_cap                             input   281
    op_ready                             input   999
    op_req                               output 1103
    op_rsp                               input   365
    op_rsp_valid                         input   383
    op_valid                             output  897
    open                                 output 1312
    part_u_admission_rsp_in              input   778
    part_u_admission_tick_out            output  517
    part_u_key_in_desc_out               output  895
    part_u_key_in_valid_out              output  302
    part_u_key_out_valid_in              input   241
    part_u_key_search_valid_in           input   406
    part_u_queues_insert_idle_in         input   738
    part_u_queues_match_push_out         output  361
    part_u_read_push_out                 output  415
    part_u_read_push_read_out            output  359
    part_u_state_admit_ok_out            output  810
    part_u_state_match_join_out          output  324
    part_u_state_op_ready_out            output  438
    part_u_state_op_req_in               input   483
    part_u_state_op_valid_in             input   301
    part_u_sweep_acl_key_search_valid_out output 1082
    part_u_tracker_lock_req_out          output 1508
    part_u_tracker_lock_valid_out        output 1235
    part_u_tracker_match_alloc_in        input  1194
    part_u_tracker_match_append_in       input  1270
    part_u_tracker_match_busy_in         input  1513
    part_u_tracker_match_check_in        input  1252
    part_u_tracker_match_entry_in        input  1241
    part_u_tracker_match_req_in          input   529
    part_u_tracker_match_uncached_in     input  1050
    part_u_tracker_match_valid_in        input   513
    part_u_tracker_req_valid_out         output 1348
    part_u_tracker_reread_handle_in      input  1189
    part_u_tracker_reread_valid_in       input  1169
    part_u_tracker_waiter_first_in       input  1480
    part_u_tracker_writeback_ack_out     output  882
    search                               output  537
    search_valid                         output  712
    sweep_acl_ready                      output  737
    sweep_acl_req                        input   963
    sweep_acl_rsp                        output  483
    sweep_acl_rsp_valid                  output  508
    sweep_attach                         input  1043
    sweep_attach_doomed                  output  306
    sweep_attach_valid                   input   537
    sweep_lock_ready                     output  965
    sweep_lock_req                       input   678
    sweep_lock_valid                     input  1067
    sweep_op_ready                       output  602
    sweep_op_req                         input   440
    sweep_op_rsp_valid                   output 1143
    sweep_op_valid                       input   635
    sweep_release_entry                  input   517
    sweep_release_ready                  output  343
    sweep_release_revalidated            input   703
    sweep_release_valid                  input   546
    table_flush                          output  578
    tick_divider                         input   274
    tracker_empty                        output  771
  }
  lookup_key {
    in_desc                              input   845
    in_valid                             input  1438
    out_req                              output 1423
    out_tag                              output 1484
    out_valid                            output 1499
    search                               output 1204
    search_valid                         output 1334
  }
  lookup_queues {
    acl_req                              output 1104
    acl_req_ready                        input   672
    acl_req_valid                        output 1442
    acl_rsp                              input   765
    acl_rsp_valid                        input   812
    flushing                             input   440
    insert_idle                          output 1002
    insert_push                          input   374
    insert_push_req                      input   603
    insert_ready                         input  1193
    insert_req                           output  761
    insert_rsp                           input   661
    insert_rsp_valid                     input   574
    insert_valid                         output 1037
    inserted                             output  767
    inserted_take                        input  1466
    inserted_valid                       output  611
    match_push                           input  1379
    open_push                            input   667
    open_wait                            input   635
    result                               output  835
    result_take                          input  1467
    result_valid                         output  791
  }
  lookup_read {
    key_read                             output  538
    key_read_done                        input   251
    key_read_entry                       output  544
    lookup_ready                         input  1009
    lookup_req                           output 1468
    lookup_valid                         output 1188
    push                                 input  1325
    push_read                            input  1381
    resolve                              output 1274
    resolve_take                         input  1400
    resolve_valid                        output 1301
    room                                 output 1421
  }
  lookup_state {
    acl                                  input   905
    acl_take                             output  273
    acl_valid                            input   949
    admit_ok                             input   930
    admit_valid                          output 1088
    admit_zone                           output 1511
    attach                               input  1043
    attach_doomed                        output  306
    attach_valid                         input   537
    busy_entry                           output 1497
    busy_valid                           output 1394
    cmd                                  output 1484
    decision_room                        input   352
    flushing                             input   296
    insert_push                          output 1366
    insert_push_req                      output 1137
    inserted                             input   973
    inserted_take                        output  274
    inserted_valid                       input  1129
    match_check                          input  1010
    match_entry                          input  1258
    match_join                           input  1416
    match_valid                          input   372
    op_ready                             input  1302
    op_req                               output 1257
    op_valid                             output 1439
    open_entry                           output  965
    open_valid                           output 1073
    open_wait                            output 1105
    pop_doomed                           input  1484
    pop_dropped                          input  1487
    pop_first_generation                 input  1465
    pop_first_upper                      input  1465
    pop_handle                           input   298
    pop_reason                           input  1475
    pop_rule                             input  1465
    pop_rule_valid                       input  1475
    pop_take                             output  384
    pop_valid                            input   324
    resolve                              input   466
    resolve_take                         output  340
    resolve_valid                        input   439
    writeback_take                       output  116
    writeback_valid                      input   808
  }
  miss_tracker {
    attach_taken_entry                   input  1573
    busy_entry                           input   243
    busy_valid                           input   346
    cmd                                  input   256
    empty                                output  804
    flushing                             input   307
    key_read                             input  1202
    key_read_done                        output 1489
    key_read_entry                       input  1196
    lock_ready                           output  702
    lock_req                             input   387
    lock_tag                             input   256
    lock_valid                           input   505
    match_alloc                          output  546
    match_append                         output  470
    match_busy                           output  227
    match_check                          output  730
    match_entry                          output  499
    match_req                            output 1505
    match_uncached                       output  690
    match_valid                          output 1368
    miss_cap                             input   281
    open_entry                           input   775
    open_valid                           input   820
    part_u_lists_cmd_pop_out             output 1157
    part_u_lists_head_generation_in      input   200
    part_u_lists_head_in                 input   352
    part_u_lists_head_upper_in           input   201
    part_u_lists_join_entry_out          output  800
    part_u_lists_join_now_out            output  360
    part_u_match_alloc_out               output  382
    part_u_match_cacheable_out           output 1103
    part_u_match_collide_in              input   899
    part_u_match_compare_key_out         output  920
    part_u_match_compare_out             output  814
    part_u_match_compare_tag_out         output 1126
    part_u_match_hit_entry_in            input   625
    part_u_match_hit_in                  input   813
    part_u_match_live_out                output 1480
    part_u_match_spill_room_in           input   752
    part_u_offer_ready_out               output 1208
    pop_doomed                           output  256
    pop_dropped                          output  253
    pop_first_generation                 output  275
    pop_first_upper                      output  275
    pop_handle                           output 1442
    pop_reason                           output  265
    pop_rule                             output  275
    pop_rule_valid                       output  265
    pop_take                             input  1356
    pop_valid                            output 1416
    read_room                            input   319
    req                                  input   317
    req_tag                              input   256
    req_valid                            input   392
    reread_handle                        output  551
    reread_valid                         output  571
    unlock_entry                         input   517
    unlock_ready                         output  343
    unlock_revalidated                   input   703
    unlock_valid                         input   546
    waiter_first                         output  260
    writeback_ack                        input   858
    writeback_take                       input  1624
    writeback_valid                      output  932
  }
  miss_tracker_lists {
    append_now                           input  1310
    cmd_pop                              input   583
    head                                 output 1388
    head_generation                      output 1540
    head_upper                           output 1539
    join_entry                           input   940
    join_now                             input  1380
    reread_pop                           input  1260
  }
  miss_tracker_match {
    alloc                                input  1358
    cacheable                            input   637
    collide                              output  841
    compare                              input   926
    compare_key                          input   820
    compare_tag                          input   614
    hit                                  output  927
    hit_entry                            output 1115
    key_read                             input  1202
    key_read_done                        output 1489
    key_read_entry                       input  1196
    live                                 input   260
    spill_room                           output  988
    stage_key                            input   235
  }
  miss_tracker_offer {
    offer_entry                          output 1328
    offer_handle                         output 1442
    offer_valid                          output 1416
    ready                                input   532
    take                                 input  1356
  }
  parser {
    desc_valid                           output 1363
    rst_n                                input   235
  }
  pkt_buf {
    lane_beat                            output 1307
    lane_done_index                      output  248
    lane_done_valid                      output  356
    lane_ready                           input   760
  }
  policy_loader {
    generation                           output 1302
    live_members                         output 1396
    reg_ready                            output  421
    reg_req                              input   458
    revalidate                           input   717
    tables_ready                         output 1406
    walk_revalidate                      output  610
  }
  reset_sync {
    rst_n                                output 1505
  }
  rule_counters {
    fate_retired                         input  1333
    half_irq                             output 1069
  }
  rx_gate {
    alloc_grant                          input  1192
    alloc_req                            output  780
    rx_tvalid                            input   559
  }
  sweeper {
    acl_ready                            input  1003
    acl_req                              output  777
    acl_rsp                              input  1257
    acl_rsp_valid                        input  1232
    attach                               output  697
    attach_doomed                        input  1434
    attach_valid                         output 1203
    bank_spare                           input   915
    flushing                             input   303
    generation                           input   438
    lock_ready                           input   775
    lock_req                             output 1062
    lock_valid                           output  673
    members                              input   344
    op_ready                             input  1138
    op_req                               output 1300
    op_rsp_valid                         input   597
    op_valid                             output 1105
    release_entry                        output 1223
    release_ready                        input  1397
    release_revalidated                  output 1037
    release_valid                        output 1194
    walk_revalidate                      input  1130
  }
  sweeper_acl {
    acl_ready                            input   389
    acl_req                              output  475
    acl_rsp                              input   647
    acl_rsp_valid                        input   368
    acl_valid                            output  810
    key_search                           input   536
    key_search_valid                     input   658
    path_ready                           output 1068
    path_req                             input   636
    path_rsp                             output  975
    path_rsp_valid                       output  928
    path_valid                           input   298
    search                               output  537
    search_valid                         output  712
    sweep_ready                          output  737
    sweep_req                            input   963
    sweep_rsp                            output  483
    sweep_rsp_valid                      output  508
  }
  top {
    m_axis_host_tready                   input   456
    part_g_port_0_u_egress_fate_in       input   795
    part_g_port_0_u_egress_host_cut_in   input   670
    part_g_port_1_u_egress_fate_in       input   795
    part_g_port_1_u_egress_host_cut_in   input   670
    part_u_conn_table_occupancy_in       input   456
    part_u_conn_table_ready_in           input   519
    part_u_counters_half_irq_in          input   663
    part_u_csr_irq_counter_half_out      output  685
    part_u_csr_irq_host_cut_out          output  685
    part_u_csr_table_empty_out           output  584
    part_u_csr_table_ready_out           output 1041
    part_u_lookup_open_in                input   428
    part_u_lookup_tracker_empty_in       input   969
    part_u_policy_loader_tables_ready_in input   334
    part_u_rule_counters_fate_retired_out output  407
    part_u_rule_counters_half_irq_in     input   671
    s_axis_rx0_tvalid                    input   559
    s_axis_rx1_tvalid                    input   559
  }
}
