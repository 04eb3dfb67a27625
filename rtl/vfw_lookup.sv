// ============================================================================
// vfw_lookup.sv : lookup core between intake and the decision queues
// ============================================================================

module vfw_lookup
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
  import vfw_conn_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter  vfw_cfg_t    CFG             = VfwCfgDefault,
    parameter  type         desc_t          = vfw_desc_t,
    parameter  type         eof_t           = vfw_eof_t,
    parameter  type         lookup_result_t = vfw_lookup_decision_t,
    parameter  type         event_t         = vfw_event_t,
    parameter  type         search_t        = vfw_acl_search_t,
    parameter  type         acl_req_t       = vfw_acl_req_t,
    parameter  type         acl_rsp_t       = vfw_acl_rsp_t,
    parameter  type         bank_req_t      = vfw_bank_req_t,
    parameter  type         bank_rsp_t      = vfw_bank_rsp_t,
    parameter  type         insert_req_t    = vfw_insert_req_t,
    parameter  type         insert_rsp_t    = vfw_insert_rsp_t,
    localparam int unsigned Halves          = 2,
    localparam int unsigned OccupancyBits   = $clog2(CFG.buckets * Ways) + 1
) (
    input logic clk,
    input logic rst_n,

    // Frames from intake
    input logic          in_valid,
    input desc_t         in_desc,
    input logic          in_generation,
    input vfw_zone_cfg_t in_zone,

    // Settings
    input logic [      3:0][31:0] hash_key,
    input logic [      5:0]       miss_cap,
    input logic                   fail_open,
    input logic [     15:0]       tick_divider,
    input logic [Ports-1:0]       decision_room,

    // Admission: zone token buckets and the random policy against the
    // table's occupancy
    input vfw_overflow_e                                    overflow,
    input logic          [             15:0]                random_threshold,
    input logic          [OccupancyBits-1:0]                occupancy,
    input logic          [        Zones-1:0][TokenBits-1:0] token_rate,
    input logic          [        Zones-1:0][TokenBits-1:0] token_burst,

    // Flush request, the table's flush and readiness, and whether lookups
    // may start
    input  logic flush,
    output logic table_flush,
    input  logic table_ready,
    output logic open,

    // ACL
    output logic     search_valid,
    output search_t  search,
    output logic     acl_req_valid,
    input  logic     acl_req_ready,
    output acl_req_t acl_req,
    input  logic     acl_rsp_valid,
    input  acl_rsp_t acl_rsp,

    // Connection table
    output logic      [Halves-1:0] lookup_valid,
    input  logic      [Halves-1:0] lookup_ready,
    output bank_req_t [Halves-1:0] lookup_req,
    input  logic      [Halves-1:0] lookup_rsp_valid,
    input  bank_rsp_t [Halves-1:0] lookup_rsp,

    output logic        insert_valid,
    input  logic        insert_ready,
    output insert_req_t insert_req,
    input  logic        insert_rsp_valid,
    input  insert_rsp_t insert_rsp,

    output logic      op_valid,
    input  logic      op_ready,
    output bank_req_t op_req,
    input  logic      op_rsp_valid,
    input  bank_rsp_t op_rsp,

    output logic [TimestampBits-1:0] now,
    output logic [TimestampBits-1:0] table_now,

    // Last beats, and the decisions that left for the windows
    input logic        [Ports-1:0] eof_valid,
    input eof_t        [Ports-1:0] eof,
    input logic        [Ports-1:0] released_valid,
    input vfw_handle_t [Ports-1:0] released_handle,

    // Decisions
    output logic           busy_valid,
    output lookup_result_t busy_result,
    output logic           state_valid,
    output lookup_result_t state_result,

    output logic   event_valid,
    output event_t event_out,

    output logic tracker_empty
);

  localparam int unsigned EntryBits = TrackerBits;
  localparam int unsigned BusyPoints = 2;

  // ==========================================================================
  // Time
  // ==========================================================================

  logic                          insert_idle;
  logic                          open_valid;
  logic          [EntryBits-1:0] open_entry;
  vfw_acl_wait_t                 open_wait;

  logic          [         15:0] tick_count_q;
  logic                          tick;

  assign tick = tick_count_q + 16'd1 >= tick_divider;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      now          <= '0;
    end else if (tick) begin
      tick_count_q <= '0;
      now          <= now + 1'b1;
    end else begin
      tick_count_q <= tick_count_q + 16'd1;
    end
  end

  // The table's time input may change only while no insert is in flight

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_now <= '0;
    end else if (insert_idle && !insert_valid) begin
      table_now <= now;
    end
  end

  // The hash key changes only while the table is flushed, so it is
  // registered here to take the register path out of the first hash round
  logic [3:0][31:0] hash_key_q;

  always_ff @(posedge clk) begin
    hash_key_q <= hash_key;
  end

  // ==========================================================================
  // Flush
  // ==========================================================================

  // A flush closes the lookup path, lets every tracker entry finish and go,
  // cancels inserts that the table has not taken, and only then walks the
  // table, so that no write of an entry lands behind the walk.
  typedef enum logic [1:0] {
    FLUSH_IDLE  = 2'd0,
    FLUSH_DRAIN = 2'd1,
    FLUSH_WALK  = 2'd2,
    FLUSH_WAIT  = 2'd3
  } flush_state_e;

  flush_state_e flush_state_q;
  logic         flushing;
  logic         tracker_empty_now;

  assign flushing    = flush_state_q != FLUSH_IDLE;
  assign open        = !flushing;
  assign table_flush = flush_state_q == FLUSH_DRAIN && tracker_empty_now && insert_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state_q <= FLUSH_IDLE;
    end else begin
      unique case (flush_state_q)
        FLUSH_IDLE:  if (flush) flush_state_q <= FLUSH_DRAIN;
        FLUSH_DRAIN: if (table_flush) flush_state_q <= FLUSH_WALK;
        FLUSH_WALK:  if (!table_ready) flush_state_q <= FLUSH_WAIT;
        FLUSH_WAIT:  if (table_ready) flush_state_q <= FLUSH_IDLE;
        default:     flush_state_q <= FLUSH_IDLE;
      endcase
    end
  end

  assign tracker_empty = tracker_empty_now;

  // ==========================================================================
  // Key
  // ==========================================================================

  logic            key_valid;
  vfw_lookup_req_t key_req;

  vfw_lookup_key #(
      .CFG     (CFG),
      .desc_t  (desc_t),
      .req_t   (vfw_lookup_req_t),
      .search_t(search_t)
  ) u_key (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_desc      (in_desc),
      .in_generation(in_generation),
      .in_zone      (in_zone),
      .hash_key     (hash_key_q),
      .search_valid (search_valid),
      .search       (search),
      .out_valid    (key_valid),
      .out_req      (key_req)
  );

  // ==========================================================================
  // Tracker
  // ==========================================================================

  logic                                               match_valid;
  vfw_lookup_req_t                                    match_req;
  logic                                               match_check;
  logic                                               match_append;
  logic                                               match_alloc;
  logic                                               match_uncached;
  logic                                               match_busy;
  logic            [    EntryBits-1:0]                match_entry;
  logic                                               read_room;
  vfw_entry_cmd_t                                     cmd;
  logic            [   BusyPoints-1:0]                busy_point_valid;
  logic            [   BusyPoints-1:0][EntryBits-1:0] busy_point_entry;

  logic                                               pop_valid;
  logic            [    EntryBits-1:0]                pop_entry;
  vfw_handle_t                                        pop_handle;
  logic                                               pop_dropped;
  logic                                               pop_doomed;
  vfw_reason_e                                        pop_reason;
  logic                                               pop_first_upper;
  logic                                               pop_first_generation;
  logic                                               pop_rule_valid;
  logic            [     RuleBits-1:0]                pop_rule;
  logic                                               pop_take;

  logic                                               writeback_valid;
  logic            [    EntryBits-1:0]                writeback_entry;
  logic            [     BankBits-1:0]                writeback_bank;
  logic            [BucketRowBits-1:0]                writeback_row;
  logic            [      WayBits-1:0]                writeback_way;
  logic                                               writeback_take;
  logic            [        Ports-1:0][  EntryBits:0] miss_held_count;

  vfw_miss_tracker #(
      .CFG  (CFG),
      .req_t(vfw_lookup_req_t),
      .cmd_t(vfw_entry_cmd_t)
  ) u_tracker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .miss_cap            (miss_cap),
      .flushing            (flushing),
      .req_valid           (key_valid),
      .req                 (key_req),
      .match_valid         (match_valid),
      .match_req           (match_req),
      .match_check         (match_check),
      .match_append        (match_append),
      .match_alloc         (match_alloc),
      .match_uncached      (match_uncached),
      .match_busy          (match_busy),
      .match_entry         (match_entry),
      .read_room           (read_room),
      .cmd                 (cmd),
      .open_valid          (open_valid),
      .open_entry          (open_entry),
      .busy_valid          (busy_point_valid),
      .busy_entry          (busy_point_entry),
      .pop_valid           (pop_valid),
      .pop_entry           (pop_entry),
      .pop_handle          (pop_handle),
      .pop_dropped         (pop_dropped),
      .pop_doomed          (pop_doomed),
      .pop_reason          (pop_reason),
      .pop_first_upper     (pop_first_upper),
      .pop_first_generation(pop_first_generation),
      .pop_rule_valid      (pop_rule_valid),
      .pop_rule            (pop_rule),
      .pop_take            (pop_take),
      .writeback_valid     (writeback_valid),
      .writeback_entry     (writeback_entry),
      .writeback_bank      (writeback_bank),
      .writeback_row       (writeback_row),
      .writeback_way       (writeback_way),
      .writeback_take      (writeback_take),
      .writeback_ack       (op_rsp_valid),
      .writeback_ack_entry (EntryBits'(op_rsp.tag)),
      .empty               (tracker_empty_now),
      .miss_held_count     (miss_held_count)
  );

  // Misses that find no entry are refused here, by the fail mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_valid <= 1'b0;
    end else begin
      busy_valid <= match_valid && match_busy;
    end
  end

  always_ff @(posedge clk) begin
    busy_result <= '0;
    busy_result.tag_generation <= match_req.rec.generation;
    busy_result.decision.handle <= match_req.handle;
    busy_result.decision.action <= fail_open ? ACT_FORWARD : ACT_DROP;
    busy_result.decision.reason         <= fail_open ? DROP_NONE
        : (flushing ? DROP_NOT_READY : DROP_CLASSIFIER_BUSY);
    busy_result.decision.source <= SRC_FAIL_MODE;
    busy_result.decision.zone <= match_req.rec.zone;
    busy_result.decision.mirror <= fail_open && match_req.rec.zone_mirror;
    busy_result.decision.generation <= match_req.rec.generation;
  end

  // ==========================================================================
  // Bucket reads
  // ==========================================================================

  logic         resolve_valid;
  vfw_resolve_t resolve;
  logic         resolve_take;
  vfw_read_t    read_new;

  assign read_new = '{
          entry: match_entry,
          handle: match_req.handle,
          may_open:
          match_req.rec.stateless
          || !
          match_req.rec.seg.tcp
          ||
          match_req.rec.seg.kind
          ==
          SEG_SYN,
          key: match_req.key,
          bank1: match_req.rec.bank1,
          row1: match_req.rec.row1,
          bank2: match_req.rec.bank2,
          row2: match_req.rec.row2
      };

  vfw_lookup_read #(
      .read_t    (vfw_read_t),
      .resolve_t (vfw_resolve_t),
      .bank_req_t(bank_req_t),
      .bank_rsp_t(bank_rsp_t)
  ) u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            (match_valid && match_alloc),
      .push_read       (read_new),
      .room            (read_room),
      .lookup_valid    (lookup_valid),
      .lookup_ready    (lookup_ready),
      .lookup_req      (lookup_req),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp      (lookup_rsp),
      .resolve_valid   (resolve_valid),
      .resolve         (resolve),
      .resolve_take    (resolve_take)
  );

  // ==========================================================================
  // ACL and insert queues
  // ==========================================================================

  vfw_acl_wait_t uncached_wait;

  assign uncached_wait = '{
          handle: match_req.handle,
          has_entry: 1'b0,
          existing: 1'b0,
          entry: '0
      };

  logic                   state_acl_push;
  vfw_acl_wait_t          state_acl_wait;
  logic                   acl_result_valid;
  vfw_acl_result_t        acl_result;
  logic                   acl_result_take;
  logic                   insert_push;
  insert_req_t            insert_push_req;
  vfw_insert_info_t       insert_push_info;
  logic             [1:0] insert_count;
  logic                   inserted_valid;
  vfw_inserted_t          inserted;
  logic                   inserted_take;

  vfw_lookup_queues #(
      .CFG         (CFG),
      .acl_req_t   (acl_req_t),
      .acl_rsp_t   (acl_rsp_t),
      .insert_req_t(insert_req_t),
      .insert_rsp_t(insert_rsp_t)
  ) u_queues (
      .clk             (clk),
      .rst_n           (rst_n),
      .key_write       (match_valid),
      .key_handle      (match_req.handle),
      .key_acl         (match_req.acl_key),
      .key_upper       (match_req.upper),
      .key_generation  (match_req.rec.generation),
      .flushing        (flushing),
      .match_push      (match_valid && match_uncached),
      .match_wait      (uncached_wait),
      .state_push      (state_acl_push),
      .state_wait      (state_acl_wait),
      .open_push       (open_valid),
      .open_wait       (open_wait),
      .acl_req_valid   (acl_req_valid),
      .acl_req_ready   (acl_req_ready),
      .acl_req         (acl_req),
      .acl_rsp_valid   (acl_rsp_valid),
      .acl_rsp         (acl_rsp),
      .result_valid    (acl_result_valid),
      .result          (acl_result),
      .result_take     (acl_result_take),
      .insert_push     (insert_push),
      .insert_push_req (insert_push_req),
      .insert_push_info(insert_push_info),
      .insert_count    (insert_count),
      .insert_idle     (insert_idle),
      .insert_valid    (insert_valid),
      .insert_ready    (insert_ready),
      .insert_req      (insert_req),
      .insert_rsp_valid(insert_rsp_valid),
      .insert_rsp      (insert_rsp),
      .inserted_valid  (inserted_valid),
      .inserted        (inserted),
      .inserted_take   (inserted_take)
  );

  // ==========================================================================
  // Admission
  // ==========================================================================

  logic                          admit_valid;
  logic           [ZoneBits-1:0] admit_zone;
  logic                          admit_ok;
  vfw_admit_rsp_t                admit_rsp;
  logic                          admit_answered;

  vfw_admission #(
      .CFG(CFG)
  ) u_admission (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick            (tick),
      .token_rate      (token_rate),
      .token_burst     (token_burst),
      .overflow        (overflow),
      .random_threshold(random_threshold),
      .occupancy       (occupancy),
      .req_valid       (admit_valid),
      .req             ('{zone: admit_zone, tag: '0}),
      .rsp_valid       (admit_answered),
      .rsp             (admit_rsp)
  );

  logic unused_admit;

  assign admit_ok     = admit_rsp.result == ADMIT_OK;
  assign unused_admit = ^{admit_answered, admit_rsp.tag};

  // ==========================================================================
  // State stage
  // ==========================================================================

  vfw_lookup_state #(
      .CFG         (CFG),
      .req_t       (vfw_lookup_req_t),
      .cmd_t       (vfw_entry_cmd_t),
      .decision_t  (lookup_result_t),
      .event_t     (event_t),
      .eof_t       (eof_t),
      .bank_req_t  (bank_req_t),
      .insert_req_t(insert_req_t)
  ) u_state (
      .clk                 (clk),
      .rst_n               (rst_n),
      .now                 (now),
      .flushing            (flushing),
      .decision_room       (decision_room),
      .match_valid         (match_valid),
      .match_req           (match_req),
      .match_check         (match_check),
      .match_join          (match_check || match_append || match_alloc),
      .match_entry         (match_entry),
      .resolve_valid       (resolve_valid),
      .resolve             (resolve),
      .resolve_take        (resolve_take),
      .acl_valid           (acl_result_valid),
      .acl                 (acl_result),
      .acl_take            (acl_result_take),
      .inserted_valid      (inserted_valid),
      .inserted            (inserted),
      .inserted_take       (inserted_take),
      .pop_valid           (pop_valid),
      .pop_entry           (pop_entry),
      .pop_handle          (pop_handle),
      .pop_dropped         (pop_dropped),
      .pop_doomed          (pop_doomed),
      .pop_reason          (pop_reason),
      .pop_first_upper     (pop_first_upper),
      .pop_first_generation(pop_first_generation),
      .pop_rule_valid      (pop_rule_valid),
      .pop_rule            (pop_rule),
      .pop_take            (pop_take),
      .writeback_valid     (writeback_valid),
      .writeback_entry     (writeback_entry),
      .writeback_bank      (writeback_bank),
      .writeback_row       (writeback_row),
      .writeback_way       (writeback_way),
      .writeback_take      (writeback_take),
      .eof_valid           (eof_valid),
      .eof                 (eof),
      .released_valid      (released_valid),
      .released_handle     (released_handle),
      .cmd                 (cmd),
      .busy_valid          (busy_point_valid),
      .busy_entry          (busy_point_entry),
      .open_valid          (open_valid),
      .open_entry          (open_entry),
      .open_wait           (open_wait),
      .acl_push            (state_acl_push),
      .acl_push_wait       (state_acl_wait),
      .insert_count        (insert_count),
      .insert_push         (insert_push),
      .insert_push_req     (insert_push_req),
      .insert_push_info    (insert_push_info),
      .admit_valid         (admit_valid),
      .admit_zone          (admit_zone),
      .admit_ok            (admit_ok),
      .op_valid            (op_valid),
      .op_ready            (op_ready),
      .op_req              (op_req),
      .decision_valid      (state_valid),
      .decision            (state_result),
      .event_valid         (event_valid),
      .event_out           (event_out)
  );

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  // Write-back answers carry no data, and the sweeper's reads are not built
  logic unused_fields;

  assign unused_fields = ^{miss_held_count, op_rsp.ways, op_rsp.ok, op_rsp.way, op_rsp.bank, op_rsp.row,
                           op_rsp.tag[BankTagBits-1:EntryBits]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_acl_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      acl_req_valid && acl_req_ready |=> !(acl_req_valid && acl_req_ready) [* 3])
  else $error("lookup: ACL lookups closer than its period");

  a_op_answer_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_rsp_valid |-> op_rsp.op == BANK_WRITE || op_rsp.op == BANK_DELETE)
  else $error("lookup: table answered an operation that was not a write-back or delete");

  a_one_decision_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_valid && state_valid |-> busy_result.decision.handle != state_result.decision.handle)
  else $error("lookup: two decisions for one frame in one cycle");
`endif

endmodule
