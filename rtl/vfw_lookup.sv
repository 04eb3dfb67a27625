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
    parameter  type         lock_req_t      = vfw_lock_req_t,
    parameter  type         lock_rsp_t      = vfw_lock_rsp_t,
    parameter  type         attach_rsp_t    = vfw_attach_rsp_t,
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
    output logic flushing,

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

    // Sweeper: key locks in the tracker, and table operations that go
    // behind the write-backs. Its answers share op_rsp.
    input  logic                        sweep_lock_valid,
    output logic                        sweep_lock_ready,
    input  lock_req_t                   sweep_lock_req,
    output logic                        sweep_lock_rsp_valid,
    output lock_rsp_t                   sweep_lock_rsp,
    input  logic                        sweep_release_valid,
    output logic                        sweep_release_ready,
    input  logic      [TrackerBits-1:0] sweep_release_entry,
    input  logic                        sweep_release_revalidated,

    input  logic      sweep_op_valid,
    output logic      sweep_op_ready,
    input  bank_req_t sweep_op_req,
    output logic      sweep_op_rsp_valid,

    // Sweeper orders to attached entries, and its revalidating lookups
    input  logic            sweep_attach_valid,
    output logic            sweep_attach_ready,
    input  vfw_attach_cmd_t sweep_attach,
    output attach_rsp_t     sweep_attach_rsp,
    input  logic            sweep_acl_valid,
    output logic            sweep_acl_ready,
    input  acl_req_t        sweep_acl_req,
    output logic            sweep_acl_rsp_valid,
    output acl_rsp_t        sweep_acl_rsp,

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

    // Generations with a reopening SYN that waits for its last beat
    output logic [1:0] reopen_busy,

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
  logic         flushing_q;
  logic         tracker_empty_now;

  // The flush flag has a register of its own, because it reaches most of
  // the lookup path and the state compare would sit in front of its wires
  assign flushing    = flushing_q;
  assign open        = !flushing_q;
  assign table_flush = flush_state_q == FLUSH_DRAIN && tracker_empty_now && insert_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushing_q <= 1'b0;
    end else if (flush_state_q == FLUSH_IDLE) begin
      flushing_q <= flush;
    end else if (flush_state_q == FLUSH_WAIT && table_ready) begin
      flushing_q <= 1'b0;
    end
  end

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
  vfw_tag_t        key_tag;
  logic            key_search_valid;
  search_t         key_search;
  logic            path_acl_valid;
  logic            path_acl_ready;
  acl_req_t        path_acl_req;
  logic            path_acl_rsp_valid;
  acl_rsp_t        path_acl_rsp;

  // A sweeper lock enters the key stages in a cycle without a descriptor,
  // so that its key gets its tag from the same hashes, and it reaches the
  // tracker's compare in a cycle that no lookup uses. Its key goes in as a
  // frame from the lower to the upper endpoint.
  localparam int unsigned KeyStages = 4;

  logic                      release_pending_q;
  logic                      lock_accept;
  logic                      lock_enter;
  logic                      lock_busy_q;
  logic                      lock_pending_q;
  lock_req_t                 lock_pending_req_q;
  lock_req_t                 lock_source;
  logic      [KeyStages-1:0] lock_stage_q;
  logic                      lock_walk_q;
  logic                      key_lock;
  logic                      stage_valid;
  desc_t                     stage_desc;
  desc_t                     lock_desc;
  logic                      stage_search_valid;
  logic                      lookup_req_valid;

  // A lock is taken whenever none is in the key stages, so that the
  // sweeper's ready comes from a register. One that meets a descriptor
  // waits in a register for the next cycle without one.
  assign sweep_lock_ready = !lock_busy_q && !release_pending_q;
  assign lock_accept      = sweep_lock_valid && sweep_lock_ready;
  assign lock_source      = lock_pending_q ? lock_pending_req_q : sweep_lock_req;
  assign lock_enter       = (lock_pending_q || lock_accept) && !in_valid;
  assign key_lock         = lock_stage_q[KeyStages-1];

  always_comb begin
    lock_desc          = '0;
    lock_desc.status   = PARSE_OK;
    lock_desc.zone     = lock_source.key.zone;
    lock_desc.ipv6     = lock_source.key.ipv6;
    lock_desc.protocol = lock_source.key.protocol;
    lock_desc.l4_valid = 1'b1;
    lock_desc.src_addr = lock_source.key.lower_addr;
    lock_desc.dst_addr = lock_source.key.upper_addr;
    lock_desc.src_port = lock_source.key.lower_port;
    lock_desc.dst_port = lock_source.key.upper_port;
  end

  assign stage_valid = in_valid || lock_enter;
  assign stage_desc  = in_valid ? in_desc : lock_desc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_busy_q    <= 1'b0;
      lock_pending_q <= 1'b0;
      lock_stage_q   <= '0;
    end else begin
      lock_stage_q   <= {lock_stage_q[KeyStages-2:0], lock_enter};
      lock_pending_q <= (lock_pending_q || lock_accept) && in_valid;
      if (lock_accept) begin
        lock_busy_q <= 1'b1;
      end else if (key_lock) begin
        lock_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lock_accept) begin
      lock_pending_req_q <= sweep_lock_req;
    end
    if (lock_enter) begin
      lock_walk_q <= lock_source.walk;
    end
  end

  vfw_lookup_key #(
      .CFG     (CFG),
      .desc_t  (desc_t),
      .req_t   (vfw_lookup_req_t),
      .search_t(search_t)
  ) u_key (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (stage_valid),
      .in_desc      (stage_desc),
      .in_generation(in_generation),
      .in_zone      (in_zone),
      .hash_key     (hash_key_q),
      .search_valid (stage_search_valid),
      .search       (key_search),
      .out_valid    (key_valid),
      .out_req      (key_req),
      .out_tag      (key_tag)
  );

  // A lock makes no ACL search and no lookup
  assign key_search_valid = stage_search_valid && !lock_stage_q[0];
  assign lookup_req_valid = key_valid && !key_lock;

  // The tracker compares the lock with the key as it left the key stages
  lock_req_t tracker_lock_req;

  always_comb begin
    tracker_lock_req      = '0;
    tracker_lock_req.key  = key_req.key;
    tracker_lock_req.walk = lock_walk_q;
  end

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
  logic                                               writeback_ack;
  logic                                               reread_valid;
  vfw_handle_t                                        reread_handle;
  logic                                               waiter_first;
  vfw_read_t                                          reread;
  logic                                               key_read;
  logic            [    EntryBits-1:0]                key_read_entry;
  logic                                               key_read_done;
  vfw_key_t                                           key_read_data;
  logic                                               writeback_valid_op;
  logic                                               writeback_ready_op;
  bank_req_t                                          writeback_req_op;
  logic                                               lock_rsp_valid;
  lock_rsp_t                                          lock_rsp;
  logic                                               tracker_lock_ready;

  // A release that the tracker does not take at once waits in a register,
  // so that the sweeper's ready comes from a register and not from the
  // tracker's compare. No lock is taken while it waits, because the sweeper
  // holds one entry at a time.
  logic                                               unlock_valid;
  logic                                               unlock_ready;
  logic            [    EntryBits-1:0]                unlock_entry;
  logic                                               unlock_revalidated;
  logic            [    EntryBits-1:0]                release_entry_q;
  logic                                               release_revalidated_q;

  assign sweep_release_ready = !release_pending_q;
  assign unlock_valid = release_pending_q || sweep_release_valid;
  assign unlock_entry = release_pending_q ? release_entry_q : sweep_release_entry;
  assign unlock_revalidated = release_pending_q ? release_revalidated_q : sweep_release_revalidated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pending_q <= 1'b0;
    end else begin
      release_pending_q <= unlock_valid && !unlock_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!release_pending_q) begin
      release_entry_q       <= sweep_release_entry;
      release_revalidated_q <= sweep_release_revalidated;
    end
  end

  vfw_miss_tracker #(
      .CFG(CFG),
      .req_t(vfw_lookup_req_t),
      .cmd_t(vfw_entry_cmd_t),
      .lock_req_t(lock_req_t),
      .lock_rsp_t(lock_rsp_t)
  ) u_tracker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .miss_cap            (miss_cap),
      .flushing            (flushing),
      .req_valid           (lookup_req_valid),
      .req                 (key_req),
      .req_tag             (key_tag),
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
      .writeback_ack       (writeback_ack),
      .writeback_ack_entry (EntryBits'(op_rsp.tag)),
      .lock_valid          (key_lock),
      .lock_ready          (tracker_lock_ready),
      .lock_req            (tracker_lock_req),
      .lock_tag            (key_tag),
      .lock_rsp_valid      (lock_rsp_valid),
      .lock_rsp            (lock_rsp),
      .unlock_valid        (unlock_valid),
      .unlock_ready        (unlock_ready),
      .unlock_entry        (unlock_entry),
      .unlock_revalidated  (unlock_revalidated),
      .reread_valid        (reread_valid),
      .reread_handle       (reread_handle),
      .waiter_first        (waiter_first),
      .attach_taken        (sweep_attach_ready),
      .attach_taken_entry  (sweep_attach.entry),
      .key_read            (key_read),
      .key_read_entry      (key_read_entry),
      .key_read_done       (key_read_done),
      .key_read_data       (key_read_data),
      .empty               (tracker_empty_now),
      .miss_held_count     (miss_held_count)
  );

  // Lock answers leave the tracker from flops
  assign sweep_lock_rsp_valid = lock_rsp_valid;
  assign sweep_lock_rsp       = lock_rsp;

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

  always_comb begin
    read_new = '0;
    read_new.entry = match_entry;
    read_new.handle = match_req.handle;
    read_new.may_open = match_req.rec.stateless || !match_req.rec.seg.tcp
        || match_req.rec.seg.kind == SEG_SYN;
    read_new.key = match_req.key;
    read_new.bank1 = match_req.rec.bank1;
    read_new.row1 = match_req.rec.row1;
    read_new.bank2 = match_req.rec.bank2;
    read_new.row2 = match_req.rec.row2;
  end

  // The first frame that waits on the sweeper's entry reads the buckets of
  // the key the sweeper locked once it is released. The sweeper holds one
  // entry at a time, so one register keeps that frame's bucket places and
  // key.
  vfw_read_t waiter_q;

  always_ff @(posedge clk) begin
    if (waiter_first) begin
      waiter_q <= read_new;
    end
  end

  always_comb begin
    reread        = waiter_q;
    reread.entry  = unlock_entry;
    reread.handle = reread_handle;
  end

  vfw_lookup_read #(
      .read_t    (vfw_read_t),
      .resolve_t (vfw_resolve_t),
      .bank_req_t(bank_req_t),
      .bank_rsp_t(bank_rsp_t)
  ) u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            ((match_valid && match_alloc) || reread_valid),
      .push_read       (reread_valid ? reread : read_new),
      .room            (read_room),
      .key_read        (key_read),
      .key_read_entry  (key_read_entry),
      .key_read_done   (key_read_done),
      .key_read_data   (key_read_data),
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
      .acl_req_valid   (path_acl_valid),
      .acl_req_ready   (path_acl_ready),
      .acl_req         (path_acl_req),
      .acl_rsp_valid   (path_acl_rsp_valid),
      .acl_rsp         (path_acl_rsp),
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

  // The sweeper's revalidating lookups share the ACL with the lookup path
  vfw_sweeper_acl #(
      .acl_req_t(acl_req_t),
      .acl_rsp_t(acl_rsp_t),
      .search_t (search_t)
  ) u_sweep_acl (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_valid     (sweep_acl_valid),
      .sweep_ready     (sweep_acl_ready),
      .sweep_req       (sweep_acl_req),
      .sweep_rsp_valid (sweep_acl_rsp_valid),
      .sweep_rsp       (sweep_acl_rsp),
      .path_valid      (path_acl_valid),
      .path_ready      (path_acl_ready),
      .path_req        (path_acl_req),
      .path_rsp_valid  (path_acl_rsp_valid),
      .path_rsp        (path_acl_rsp),
      .key_search_valid(key_search_valid),
      .key_search      (key_search),
      .search_valid    (search_valid),
      .search          (search),
      .acl_valid       (acl_req_valid),
      .acl_ready       (acl_req_ready),
      .acl_req         (acl_req),
      .acl_rsp_valid   (acl_rsp_valid),
      .acl_rsp         (acl_rsp)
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
      .insert_req_t(insert_req_t),
      .attach_rsp_t(attach_rsp_t)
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
      .op_valid            (writeback_valid_op),
      .op_ready            (writeback_ready_op),
      .op_req              (writeback_req_op),
      .decision_valid      (state_valid),
      .decision            (state_result),
      .event_valid         (event_valid),
      .event_out           (event_out),
      .attach_valid        (sweep_attach_valid),
      .attach_ready        (sweep_attach_ready),
      .attach              (sweep_attach),
      .attach_rsp          (sweep_attach_rsp),
      .reopen_busy         (reopen_busy)
  );

  // ==========================================================================
  // Table operations
  // ==========================================================================

  // Write-backs and deletes of the state stage go first. A request that the
  // table has not taken keeps the port, so that the request stays stable.
  // Tag bit 7 marks the sweeper's operations and routes their answers.
  localparam int unsigned SweepTagBit = BankTagBits - 1;

  // A sweeper operation that the table does not take at once waits in a
  // slice here, so that the sweeper's ready comes from a register and not
  // from the table's. The table sees each operation in the cycle it would
  // have seen it without the slice, and the slice is served before the
  // sweeper's next operation.
  logic      sweep_slice_q;
  bank_req_t sweep_slice_req_q;
  logic      sweep_valid;
  bank_req_t sweep_req;
  logic      sweep_taken;

  assign sweep_op_ready = !sweep_slice_q;
  assign sweep_valid    = sweep_slice_q || sweep_op_valid;
  assign sweep_req      = sweep_slice_q ? sweep_slice_req_q : sweep_op_req;

  logic op_waiting_q;
  logic op_sweep_q;
  logic op_sweep;

  assign op_sweep = op_waiting_q ? op_sweep_q : !writeback_valid_op;
  assign op_valid = op_sweep ? sweep_valid : writeback_valid_op;
  assign writeback_ready_op = op_ready && !op_sweep;
  assign sweep_taken = op_ready && op_sweep && sweep_valid;

  always_comb begin
    op_req = writeback_req_op;
    if (op_sweep) begin
      op_req                  = sweep_req;
      op_req.tag[SweepTagBit] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_waiting_q  <= 1'b0;
      op_sweep_q    <= 1'b0;
      sweep_slice_q <= 1'b0;
    end else begin
      op_waiting_q  <= op_valid && !op_ready;
      op_sweep_q    <= op_sweep;
      sweep_slice_q <= sweep_valid && !sweep_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (!sweep_slice_q) begin
      sweep_slice_req_q <= sweep_op_req;
    end
  end

  assign writeback_ack      = op_rsp_valid && !op_rsp.tag[SweepTagBit];
  assign sweep_op_rsp_valid = op_rsp_valid && op_rsp.tag[SweepTagBit];

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  // Write-back answers carry no data, and a lock's slot place stays with
  // the sweeper
  logic unused_fields;

  assign unused_fields = ^{miss_held_count, lock_source.bank, lock_source.row,
                           lock_source.way, op_rsp.ways, op_rsp.ok, op_rsp.way, op_rsp.bank, op_rsp.row,
                           op_rsp.tag[SweepTagBit-1:EntryBits]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A lock reaches the compare in the slot it took from the descriptors
  a_lock_compared :
  assert property (@(posedge clk) disable iff (!rst_n) key_lock |-> tracker_lock_ready)
  else $error("lookup: sweeper lock reached the tracker beside a lookup");

  a_lock_one :
  assert property (@(posedge clk) disable iff (!rst_n) lock_enter |-> lock_stage_q == '0)
  else $error("lookup: second sweeper lock in the key stages");

  // The key stages order a lock's endpoints as a frame's, which is right
  // only while no table key reads as an echo reply from its lower endpoint
  a_lock_not_reply :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_enter |-> !echo_reply(lock_desc.protocol, lock_desc.src_port, 1'b0))
  else $error("lookup: sweeper lock key reads as an echo reply");

  a_release_pending_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_pending_q && !unlock_ready |=> release_pending_q
      && $stable(
      release_entry_q
  ) && $stable(
      release_revalidated_q
  ))
  else $error("lookup: waiting sweeper release changed or lost");

  a_release_pending_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      !release_pending_q && sweep_release_valid && !unlock_ready
      |=> release_pending_q && release_entry_q == $past(
      sweep_release_entry
  ) && release_revalidated_q == $past(
      sweep_release_revalidated
  ))
  else $error("lookup: sweeper release not kept while the tracker was busy");

  a_release_lock_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_pending_q |-> !lock_accept && !lock_pending_q && lock_stage_q == '0)
  else $error("lookup: sweeper lock beside a waiting release");

  a_lock_pending_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_pending_q && !lock_enter |=> lock_pending_q && $stable(
      lock_pending_req_q
  ))
  else $error("lookup: waiting sweeper lock changed or lost");

  // Each lock taken enters the key stages once
  int unsigned lock_accepted_q;
  int unsigned lock_entered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_accepted_q <= 0;
      lock_entered_q  <= 0;
    end else begin
      lock_accepted_q <= lock_accepted_q + 32'(lock_accept);
      lock_entered_q  <= lock_entered_q + 32'(lock_enter);
    end
  end

  a_lock_entered_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_accepted_q - lock_entered_q == 32'(lock_pending_q))
  else $error("lookup: sweeper locks taken %0d, entered %0d", lock_accepted_q, lock_entered_q);

  // A waiting lock takes the first cycle without a descriptor. The stream
  // rules allow descriptors in every cycle, so the wait has no fixed bound.
  a_lock_first_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lock_pending_q || lock_accept) && !in_valid |=> lock_stage_q[0])
  else $error("lookup: sweeper lock passed over a cycle without a descriptor");

  // A bucket read that waits for its key fetches it in the first cycle in
  // which no compare reads a candidate from the tracker's key store. Like
  // the lock, it can wait as long as lookups of live keys come back to back.
  logic fetch_needed;
  logic candidate_read;

  assign fetch_needed = (u_read.head_valid_q && !u_read.head_keyed)
      || (u_read.next_valid_q && !u_read.next_keyed);
  assign candidate_read = u_tracker.u_match.candidate_read;

  a_fetch_first_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_needed && !candidate_read |=> key_read_done)
  else $error("lookup: key fetch passed over a cycle without a candidate read");

  a_acl_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      acl_req_valid && acl_req_ready |=> !(acl_req_valid && acl_req_ready) [* 3])
  else $error("lookup: ACL lookups closer than its period");

  a_op_answer_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_ack |-> op_rsp.op == BANK_WRITE || op_rsp.op == BANK_DELETE)
  else $error("lookup: table answered an operation that was not a write-back or delete");

  a_writeback_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_valid_op |-> !writeback_req_op.tag[SweepTagBit])
  else $error("lookup: write-back tag overlaps the sweeper's mark");

  // The sweeper writes or deletes only under its own lock, so no write-back
  // of the same slot can wait beside it
  a_sweep_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid && sweep_req.op != BANK_READ && writeback_valid_op
      |-> !(sweep_req.bank == writeback_req_op.bank && sweep_req.row == writeback_req_op.row
            && (sweep_req.way | WayBits'(sweep_req.pair))
               == (writeback_req_op.way | WayBits'(sweep_req.pair))))
  else $error("lookup: sweeper write beside a write-back of the same slot");

  // Every sweeper operation taken here reaches the table exactly once and
  // in order: the slice holds the one not yet taken, unchanged, and the
  // sweeper's next one waits behind it
  int unsigned sweep_accepted_q;
  int unsigned sweep_issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_accepted_q <= 0;
      sweep_issued_q   <= 0;
    end else begin
      sweep_accepted_q <= sweep_accepted_q + 32'(sweep_op_valid && sweep_op_ready);
      sweep_issued_q   <= sweep_issued_q + 32'(sweep_taken);
    end
  end

  a_sweep_slice_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_accepted_q - sweep_issued_q == 32'(sweep_slice_q))
  else
    $error(
        "lookup: sweeper operations taken %0d, sent %0d, slice %0d",
        sweep_accepted_q,
        sweep_issued_q,
        sweep_slice_q
    );

  a_sweep_slice_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_slice_q && !sweep_taken |=> sweep_slice_q && $stable(
      sweep_slice_req_q
  ))
  else $error("lookup: waiting sweeper operation changed or left untaken");

  a_sweep_slice_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sweep_slice_q && sweep_op_valid && !sweep_taken
      |=> sweep_slice_q && sweep_slice_req_q == $past(
      sweep_op_req
  ))
  else $error("lookup: sweeper operation not kept in the slice");

  a_flushing_state :
  assert property (@(posedge clk) disable iff (!rst_n) flushing_q == (flush_state_q != FLUSH_IDLE))
  else $error("lookup: flush flag differs from the flush state");

  a_sweep_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_op_valid && !sweep_op_ready |=> sweep_op_valid && $stable(
      sweep_op_req
  ))
  else $error("lookup: sweeper operation changed while waiting");

  a_reread_first_waiter :
  assert property (@(posedge clk) disable iff (!rst_n) reread_valid |-> reread_handle == waiter_q.handle)
  else $error("lookup: re-read for a frame other than the first to wait");

  a_reread_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(reread_valid && match_valid && match_alloc))
  else $error("lookup: bucket read of a new entry and a re-read in one cycle");

  a_one_decision_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_valid && state_valid |-> busy_result.decision.handle != state_result.decision.handle)
  else $error("lookup: two decisions for one frame in one cycle");
`endif

endmodule
