// ============================================================================
// vfw_miss_tracker_harness.sv : tracker at proof size, every port free
// ============================================================================

module vfw_miss_tracker_harness
  import vfw_pkg::*;
  import vfw_lookup_pkg::*;
#(
    parameter  int unsigned ENTRIES    = 3,
    parameter  int unsigned INDEX_BITS = 2,
    parameter  int unsigned KEY_BITS   = 2,
    parameter  int unsigned TAG_BITS   = 1,
    parameter  int unsigned SPILLS     = 1,
    parameter  int unsigned SPARE      = 1,
    localparam int unsigned EntryBits  = TrackerBits,
    localparam int unsigned BusyPoints = 2,
    localparam int unsigned HandleBits = 1 + INDEX_BITS,
    localparam int unsigned ReqBits    = HandleBits + KEY_BITS + 3
) (
    input logic clk,
    input logic rst_n,

    // Every other port of the tracker is an input of the proof, free in
    // every cycle
    input logic           [           5:0]                miss_cap,
    input logic                                           flushing,
    input logic                                           req_valid,
    input logic           [   ReqBits-1:0]                req_bits,
    input logic                                           read_room,
    input vfw_entry_cmd_t                                 cmd,
    input logic                                           open_valid,
    input logic           [ EntryBits-1:0]                open_entry,
    input logic           [BusyPoints-1:0]                busy_valid,
    input logic           [BusyPoints-1:0][EntryBits-1:0] busy_entry,
    input logic                                           pop_take,
    input logic                                           writeback_take,
    input logic                                           writeback_ack,
    input logic           [ EntryBits-1:0]                writeback_ack_entry,

    // Sweeper side and bucket read key fetches, tied off unless the proof
    // takes them
    input logic                 lock_in_valid,
    input logic [ KEY_BITS-1:0] lock_in_key,
    input logic                 lock_in_walk,
    input logic                 unlock_in_valid,
    input logic [EntryBits-1:0] unlock_in_entry,
    input logic                 unlock_in_revalidated,
    input logic                 attach_in_taken,
    input logic [EntryBits-1:0] attach_in_entry,
    input logic                 key_in_read,
    input logic [EntryBits-1:0] key_in_entry
);

  // ==========================================================================
  // Proof sizes
  // ==========================================================================

  // Only the fields the tracker reads are kept
  typedef struct packed {
    logic                  port;
    logic [INDEX_BITS-1:0] index;
  } handle_t;

  typedef logic [KEY_BITS-1:0] key_t;

  typedef struct packed {
    key_t                     key;
    logic                     walk;
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
  } lock_req_t;

  typedef struct packed {
    logic [1:0]           result;
    logic [EntryBits-1:0] entry;
  } lock_rsp_t;

  typedef struct packed {
    logic generation;
    logic fragment;
  } rec_t;

  typedef struct packed {
    handle_t handle;
    key_t    key;
    logic    upper;
    rec_t    rec;
  } req_t;

  localparam vfw_cfg_t Cfg = '{
      rules: 256,
      buckets: 512,
      pages: 512,
      reserve_pages: 64,
      tracker_entries: ENTRIES,
      miss_cap: 24,
      window_depth: 64,
      intervals: 256,
      host_fifo_beats: 64,
      lane_out_entries: 6,
      event_fifo_beats: 64
  };

  req_t req;

  assign req = req_t'(req_bits);

  // The key pipeline's tag is a function of the key. Here it is a fold that
  // lands key bit j on tag bit (j + 7 * chunk) modulo the tag width, where
  // chunk is j over the tag width, so that keys share tags at these sizes.
  logic [TAG_BITS-1:0] req_tag;

  always_comb begin
    req_tag = '0;
    for (int j = 0; j < KEY_BITS; j++) begin
      req_tag[(j%TAG_BITS+7*(j/TAG_BITS))%TAG_BITS] ^= req.key[j];
    end
  end

  // Sweeper side
  logic                      lock_valid;
  lock_req_t                 lock_req;
  logic      [ TAG_BITS-1:0] lock_tag;
  logic                      unlock_valid;
  logic      [EntryBits-1:0] unlock_entry;
  logic                      unlock_revalidated;
  logic                      attach_taken;
  logic      [EntryBits-1:0] attach_taken_entry;
  logic                      key_read;
  logic      [EntryBits-1:0] key_read_entry;

`ifdef MERGE_PROOF_SWEEP
  assign lock_valid         = lock_in_valid;
  assign unlock_valid       = unlock_in_valid;
  assign unlock_entry       = unlock_in_entry;
  assign unlock_revalidated = unlock_in_revalidated;
  assign attach_taken       = attach_in_taken;
  assign attach_taken_entry = attach_in_entry;
  assign key_read           = key_in_read;
  assign key_read_entry     = key_in_entry;
`else
  assign lock_valid         = 1'b0;
  assign unlock_valid       = 1'b0;
  assign unlock_entry       = '0;
  assign unlock_revalidated = 1'b0;
  assign attach_taken       = 1'b0;
  assign attach_taken_entry = '0;
  assign key_read           = 1'b0;
  assign key_read_entry     = '0;
`endif

  always_comb begin
    lock_req      = '0;
    lock_req.key  = lock_in_key;
    lock_req.walk = lock_in_walk;
  end

  // A lock's tag comes from the same fold as a lookup's
  always_comb begin
    lock_tag = '0;
    for (int j = 0; j < KEY_BITS; j++) begin
      lock_tag[(j%TAG_BITS+7*(j/TAG_BITS))%TAG_BITS] ^= lock_req.key[j];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic                                         match_valid;
  req_t                                         match_req;
  logic                                         match_check;
  logic                                         match_append;
  logic                                         match_alloc;
  logic                                         match_uncached;
  logic                                         match_busy;
  logic        [    EntryBits-1:0]              match_entry;
  logic                                         pop_valid;
  logic        [    EntryBits-1:0]              pop_entry;
  handle_t                                      pop_handle;
  logic                                         pop_dropped;
  logic                                         pop_doomed;
  vfw_reason_e                                  pop_reason;
  logic                                         pop_first_upper;
  logic                                         pop_first_generation;
  logic                                         pop_rule_valid;
  logic        [     RuleBits-1:0]              pop_rule;
  logic                                         writeback_valid;
  logic        [    EntryBits-1:0]              writeback_entry;
  logic        [     BankBits-1:0]              writeback_bank;
  logic        [BucketRowBits-1:0]              writeback_row;
  logic        [      WayBits-1:0]              writeback_way;
  logic                                         empty;
  logic        [        Ports-1:0][EntryBits:0] miss_held_count;

  vfw_miss_tracker #(
      .CFG       (Cfg),
      .req_t     (req_t),
      .cmd_t     (vfw_entry_cmd_t),
      .key_t     (key_t),
      .handle_t  (handle_t),
      .lock_req_t(lock_req_t),
      .lock_rsp_t(lock_rsp_t),
      .SPARE     (SPARE),
      .TAG_BITS  (TAG_BITS),
      .SPILLS    (SPILLS)
  ) u_tracker (
      .clk                 (clk),
      .rst_n               (rst_n),
      .miss_cap            (miss_cap),
      .flushing            (flushing),
      .req_valid           (req_valid),
      .req                 (req),
      .req_tag             (req_tag),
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
      .busy_valid          (busy_valid),
      .busy_entry          (busy_entry),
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
      .writeback_ack_entry (writeback_ack_entry),
      .lock_valid          (lock_valid),
      .lock_ready          (),
      .lock_req            (lock_req),
      .lock_tag            (lock_tag),
      .lock_rsp_valid      (),
      .lock_rsp            (),
      .unlock_valid        (unlock_valid),
      .unlock_ready        (),
      .unlock_entry        (unlock_entry),
      .unlock_revalidated  (unlock_revalidated),
      .reread_valid        (),
      .reread_handle       (),
      .waiter_first        (),
      .attach_taken        (attach_taken),
      .attach_taken_entry  (attach_taken_entry),
      .key_read            (key_read),
      .key_read_entry      (key_read_entry),
      .key_read_done       (),
      .key_read_data       (),
      .empty               (empty),
      .miss_held_count     (miss_held_count)
  );

endmodule
