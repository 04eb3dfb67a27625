// ============================================================================
// vfw_acl.sv : bit-vector packet classifier
// ============================================================================

module vfw_acl
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  vfw_cfg_t    CFG           = VfwCfgDefault,
    parameter  type         req_t         = vfw_acl_req_t,
    parameter  type         rsp_t         = vfw_acl_rsp_t,
    parameter  type         search_t      = vfw_acl_search_t,
    parameter  type         cmd_t         = vfw_acl_cmd_t,
    localparam int unsigned Groups        = CFG.rules / AclGroupRules,
    localparam int unsigned Latency       = Groups + 4,
    localparam int unsigned RuleIndexBits = $clog2(CFG.rules)
) (
    input logic clk,
    input logic rst_n,

    input  logic    search_valid,
    input  search_t search,

    input  logic req_valid,
    output logic req_ready,
    input  req_t req,

    output logic rsp_valid,
    output rsp_t rsp,

    // Searches and lookups in flight per generation
    output logic [1:0] lookup_busy,

    input  logic cmd_valid,
    output logic cmd_ready,
    input  cmd_t cmd,
    output logic cmd_done
);

  // The search has one level per interval index bit, and the schedule reads
  // one group per cycle of the lookup period.
  if (CFG.intervals != AclPortRows || CFG.rules % AclGroupRules != 0
      || Groups == 0 || Groups > AclLookupPeriod) begin : g_config_check
    $error("vfw_acl: unsupported rules %0d or intervals %0d", CFG.rules, CFG.intervals);
  end

  // ==========================================================================
  // Lookup schedule
  // ==========================================================================

  // The request registers load in every ready cycle, so the port drives
  // only flops and no RAM address. started_q[k] is set k + 1 cycles after
  // a lookup was accepted. Slice group k is read in that cycle and row bank
  // k one cycle later, once the row store has answered.
  localparam int unsigned Schedule = (Groups >= AclLookupPeriod) ? Groups + 1 : AclLookupPeriod;

  logic                                              running_q;
  logic                                              ready_q;
  logic             [  Schedule-1:0]                 started_q;
  logic                                              start;
  vfw_acl_ternary_t                                  key_q;
  logic                                              generation_q;
  logic             [AclTagBits-1:0]                 tag_q;
  logic             [           1:0][AclRowBits-1:0] row_q;

  assign req_ready = ready_q;
  assign start     = req_valid && req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      ready_q   <= 1'b0;
      started_q <= '0;
    end else begin
      running_q <= 1'b1;
      ready_q   <= !(start || (|started_q[AclLookupPeriod-3:0]));
      started_q <= {started_q[Schedule-2:0], start};
    end
  end

  always_ff @(posedge clk) begin
    if (ready_q) begin
      key_q        <= req.key.ternary;
      generation_q <= req.generation;
      tag_q        <= req.tag;
    end
  end

  logic                              slice_lookup;
  logic           [AclGroupBits-1:0] slice_group;
  vfw_acl_token_t                    token;

  always_comb begin
    slice_lookup = 1'b0;
    slice_group  = '0;
    for (int k = 0; k < Groups; k++) begin
      if (started_q[k]) begin
        slice_lookup = 1'b1;
        slice_group  = AclGroupBits'(k);
      end
    end

    token            = '0;
    token.valid      = slice_lookup;
    token.group      = slice_group;
    token.last       = 32'(slice_group) == Groups - 1;
    token.generation = generation_q;
    token.tag        = tag_q;
  end

  // ==========================================================================
  // Boundary search and row store
  // ==========================================================================

  logic [1:0][AclRowBits-1:0] store_row;
  logic                       store_generation;
  logic                       boundary_write;
  logic                       pointer_write;
  logic                       table_done;
  logic [1:0]                 search_busy;

  vfw_acl_search #(
      .CFG     (CFG),
      .search_t(search_t)
  ) u_search (
      .clk              (clk),
      .rst_n            (rst_n),
      .search_valid     (search_valid && running_q),
      .search           (search),
      .lookup_read      (started_q[0]),
      .lookup_tag       (tag_q[AclStoreTagBits:0]),
      .lookup_row       (store_row),
      .lookup_generation(store_generation),
      .search_busy      (search_busy),
      .boundary_write   (boundary_write),
      .pointer_write    (pointer_write),
      .table_done       (table_done),
      .table_field      (cmd.field),
      .table_generation (cmd.generation),
      .table_index      (cmd.index),
      .table_boundary   (cmd.boundary),
      .table_row        (cmd.row)
  );

  always_ff @(posedge clk) begin
    if (started_q[1]) begin
      row_q <= store_row;
    end
  end

  // ==========================================================================
  // Lookups in flight
  // ==========================================================================

  // Each lookup's generation rides beside it from the accept to the
  // response, so the loader's drain sees every lookup of a generation.
  logic [Latency-1:0] flight_q;
  logic [Latency-1:0] flight_generation_q;
  logic [        1:0] flight_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q            <= '0;
      flight_generation_q <= '0;
    end else begin
      flight_q            <= {flight_q[Latency-2:0], start};
      flight_generation_q <= {flight_generation_q[Latency-2:0], req.generation};
    end
  end

  always_comb begin
    flight_busy = '0;
    for (int k = 0; k < Latency; k++) begin
      if (flight_q[k]) begin
        flight_busy[flight_generation_q[k]] = 1'b1;
      end
    end
  end

  assign lookup_busy = search_busy | flight_busy;

  // ==========================================================================
  // Programming
  // ==========================================================================

  logic                                  prog_slice_write;
  logic              [              3:0] prog_slice_write_row;
  logic              [ AclGroupBits-1:0] prog_slice_group;
  logic                                  prog_row_read;
  logic                                  prog_row_write;
  logic                                  prog_row_hold;
  logic                                  prog_row_masked;
  logic              [AclGroupRules-1:0] group_member;
  logic              [ AclGroupBits-1:0] prog_row_bank;
  logic              [   AclRowBits-1:0] prog_row_raddr;
  vfw_acl_row_mode_e                     prog_row_mode;
  logic                                  member_write;
  logic                                  action_write;
  logic              [       Groups-1:0] bank_lookup;

  assign bank_lookup = started_q[Groups:1];

  vfw_acl_prog #(
      .CFG  (CFG),
      .cmd_t(cmd_t)
  ) u_prog (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_valid      (cmd_valid && running_q),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .cmd_done       (cmd_done),
      .table_done     (table_done),
      .slice_busy     (slice_lookup),
      .bank_busy      (bank_lookup),
      .slice_write    (prog_slice_write),
      .slice_write_row(prog_slice_write_row),
      .slice_group    (prog_slice_group),
      .row_read       (prog_row_read),
      .row_write      (prog_row_write),
      .row_hold       (prog_row_hold),
      .row_masked     (prog_row_masked),
      .row_bank       (prog_row_bank),
      .row_raddr      (prog_row_raddr),
      .row_mode       (prog_row_mode),
      .boundary_write (boundary_write),
      .pointer_write  (pointer_write),
      .member_write   (member_write),
      .action_write   (action_write)
  );

  // ==========================================================================
  // Slices and rows
  // ==========================================================================

  logic [AclClusters-1:0][AclGroupRules-1:0] cluster_q;
  logic [            1:0][AclGroupRules-1:0] row_word;

  vfw_acl_slices #(
      .CFG(CFG)
  ) u_slices (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_read   (slice_lookup),
      .lookup_group  (slice_group),
      .lookup_key    (key_q),
      .prog_write    (prog_slice_write),
      .prog_write_row(prog_slice_write_row),
      .prog_group    (prog_slice_group),
      .prog_bit      (cmd.slot[7:0]),
      .prog_value    (cmd.value),
      .prog_mask     (cmd.mask),
      .cluster_q     (cluster_q)
  );

  vfw_acl_rows #(
      .CFG(CFG)
  ) u_rows (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_read   (bank_lookup),
      .lookup_row    (started_q[1] ? store_row : row_q),
      .prog_read     (prog_row_read),
      .prog_write    (prog_row_write),
      .prog_hold     (prog_row_hold),
      .prog_masked   (prog_row_masked),
      .prog_member   (group_member),
      .prog_field    (cmd.field),
      .prog_bank     (prog_row_bank),
      .prog_raddr    (prog_row_raddr),
      .prog_waddr    (cmd.row),
      .prog_mode     (prog_row_mode),
      .prog_bit      (cmd.slot[7:0]),
      .prog_bit_value(cmd.bit_value),
      .prog_word     (cmd.word),
      .row_word      (row_word)
  );

  // ==========================================================================
  // Match and action
  // ==========================================================================

  vfw_acl_match #(
      .CFG  (CFG),
      .rsp_t(rsp_t)
  ) u_match (
      .clk              (clk),
      .rst_n            (rst_n),
      .token            (token),
      .cluster_q        (cluster_q),
      .row_word         (row_word),
      .member_write     (member_write),
      .member_generation(cmd.generation),
      .member_slot      (RuleIndexBits'(cmd.slot)),
      .member_value     (cmd.bit_value),
      .member_whole     (cmd.field),
      .member_word      (cmd.word),
      .group_generation (cmd.generation),
      .group_select     (prog_row_bank),
      .group_member     (group_member),
      .action_write     (action_write),
      .action_slot      (RuleIndexBits'(cmd.slot)),
      .action           (cmd.action),
      .mirror           (cmd.mirror),
      .rsp_valid        (rsp_valid),
      .rsp              (rsp)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  req_t req_past;

  always_ff @(posedge clk) begin
    req_past <= req;
  end

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && req == req_past);

  // The registered ready keeps the schedule of one lookup per period
  a_ready_on_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_ready == (running_q && !(|started_q[AclLookupPeriod-2:0])));

  // The request registers take the accepted lookup and hold it until its
  // last slice group is read
  vfw_acl_ternary_t                  key_past;
  logic             [AclTagBits-1:0] tag_past;
  logic                              generation_past;

  always_ff @(posedge clk) begin
    key_past        <= key_q;
    tag_past        <= tag_q;
    generation_past <= generation_q;
  end

  a_request_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |=> key_q == req_past.key.ternary && tag_q == req_past.tag
          && generation_q == req_past.generation);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_lookup && !token.last |=> key_q == key_past && tag_q == tag_past
          && generation_q == generation_past);

  a_one_lookup_per_period :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start [* (AclLookupPeriod - 1)]);

  a_response_after_latency :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ##Latency rsp_valid);

  // Search to lookup distance per tag
  longint unsigned cycle_count;
  longint unsigned searched_at [2**(AclStoreTagBits+1)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 64'(AclSearchDistance);
      for (int t = 0; t < 2 ** (AclStoreTagBits + 1); t++) begin
        searched_at[t] <= 0;
      end
    end else begin
      cycle_count <= cycle_count + 1;
      if (search_valid && running_q) begin
        searched_at[search.tag[AclStoreTagBits:0]] <= cycle_count;
      end
    end
  end

  a_search_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> cycle_count >= searched_at[req.tag[AclStoreTagBits:0]] + 64'(AclSearchDistance));

  a_search_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q[1] |-> store_generation == generation_q);

  a_slice_free_for_writes :
  assert property (@(posedge clk) disable iff (!rst_n) slice_lookup |-> !prog_slice_write);

  // Memberships of a generation change only once its lookups have left
  a_member_write_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_write |-> !flight_busy[cmd.generation]);

  a_response_ends_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> flight_q[Latency-1] && flight_generation_q[Latency-1] == rsp.generation);

  a_bank_free_for_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (prog_row_read || prog_row_write) |-> !(|(bank_lookup & (Groups'(1) << prog_row_bank))));

  // Response count
  int unsigned requests;
  int unsigned responses;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requests  <= 0;
      responses <= 0;
    end else begin
      requests  <= requests + 32'(start);
      responses <= responses + 32'(rsp_valid);
    end
  end

  a_no_extra_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> responses < requests);

  a_responses_keep_up :
  assert property (@(posedge clk) disable iff (!rst_n) requests - responses <= 2);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
