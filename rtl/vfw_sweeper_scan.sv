// ============================================================================
// vfw_sweeper_scan.sv : sweeper scan cursors and their answers
// ============================================================================

module vfw_sweeper_scan
  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter vfw_cfg_t    CFG          = VfwCfgDefault,
    parameter int unsigned FORCE_CYCLES = 64,
    parameter type         bank_req_t   = vfw_bank_req_t,
    parameter type         bank_rsp_t   = vfw_bank_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [TimestampBits-1:0]                    now,
    input logic [ TimeoutCount-1:0][TimestampBits-1:0] timeouts,
    input logic                                        table_ready,
    input logic                                        flushing,

    // Commit walk
    input  logic walk_start,
    input  logic walk_revalidate,
    output logic walk_done,
    output logic revalidate,

    // Scan reads and their answers on the table port
    input  logic      [Banks-1:0] bank_spare,
    output logic                  scan_valid,
    output bank_req_t             scan_req,
    input  logic                  scan_load,
    input  logic                  op_rsp_valid,
    input  bank_rsp_t             op_rsp,

    // Action stages of aging and of the walk
    input  logic            age_idle,
    input  logic            walk_idle,
    input  logic            walk_bucket_done,
    input  logic            evict_take,
    output logic            capture_age,
    output logic            capture_walk,
    output logic [Ways-1:0] candidates,
    output logic            capture_last
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Buckets = CFG.buckets;
  localparam int unsigned IndexBits = $clog2(Buckets);
  localparam int unsigned RowBits = IndexBits - BankBits;
  localparam int unsigned ScanDepth = 4;
  localparam int unsigned DepthBits = $clog2(ScanDepth + 1);
  localparam int unsigned ForceBits = $clog2(FORCE_CYCLES + 1);
  localparam int unsigned PassTickBits = TimestampBits - 2;
  localparam int unsigned ScheduleBits = TimestampBits + IndexBits - PassTickBits;

  typedef logic [IndexBits-1:0] index_t;

  // ==========================================================================
  // Scan cursors
  // ==========================================================================

  // Aging reads every bucket in turn for ever. The walk reads every bucket
  // once per commit. The two share the read port a read at a time, and each
  // cursor reads only while its own action stage is idle.
  index_t                     age_cursor_q;
  logic                       age_epoch_q;
  index_t                     walk_cursor_q;
  logic                       walk_issued_q;
  logic                       walk_epoch_q;
  logic                       walk_active_q;
  logic                       walk_finished_q;
  logic                       revalidate_q;
  logic                       turn_walk_q;
  logic   [    DepthBits-1:0] scan_count_q;
  logic   [    ForceBits-1:0] wait_q;

  logic                       scan_walk;
  index_t                     scan_index;
  logic   [     BankBits-1:0] scan_bank;
  logic   [BucketRowBits-1:0] scan_row;
  logic                       scan_want;
  logic                       scan_forced;

  // Aging schedule: a pass must end within a quarter of the timestamp wrap,
  // so the cursor is due at bucket elapsed * Buckets / 2^14. Behind that, its
  // reads are forced. Buckets is a power of two, so the scale is a shift.
  logic   [TimestampBits-1:0] pass_start_q;
  logic   [TimestampBits-1:0] elapsed;
  logic   [ ScheduleBits-1:0] due_index;
  logic                       behind;

  assign elapsed   = now - pass_start_q;
  assign due_index = ScheduleBits'(({elapsed, {IndexBits{1'b0}}}) >> PassTickBits);
  assign behind    = due_index > ScheduleBits'(age_cursor_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_start_q <= '0;
    end else if (scan_load && !scan_walk && age_cursor_q == index_t'(Buckets - 1)) begin
      pass_start_q <= now;
    end
  end

  logic walk_can_scan;

  assign walk_can_scan = walk_active_q && !walk_issued_q && walk_idle;
  assign scan_walk = walk_can_scan && (turn_walk_q || !age_idle);
  assign scan_index = scan_walk ? walk_cursor_q : age_cursor_q;
  assign scan_bank = scan_index[BankBits-1:0];
  assign scan_row = BucketRowBits'(scan_index[IndexBits-1:BankBits]);
  assign scan_forced = wait_q == ForceBits'(FORCE_CYCLES) || (!scan_walk && behind);
  assign scan_want = table_ready && (scan_walk || age_idle) && scan_count_q < DepthBits'(ScanDepth);
  assign scan_valid = scan_want && (bank_spare[scan_bank] || scan_forced);

  // Scan read request
  always_comb begin
    scan_req                    = '0;
    scan_req.op                 = BANK_READ;
    scan_req.bank               = scan_bank;
    scan_req.row                = scan_row;
    scan_req.tag[SweepTagWalk]  = scan_walk;
    scan_req.tag[SweepTagEpoch] = scan_walk ? walk_epoch_q : age_epoch_q;
  end

  // Forcing: a scan that has waited FORCE_CYCLES for a spare bank asks anyway
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (scan_load || !scan_want) begin
      wait_q <= '0;
    end else if (!scan_forced) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Scan answers
  // ==========================================================================

  logic   scan_rsp;
  logic   scan_rsp_walk;
  logic   scan_rsp_current;
  index_t rsp_index;
  logic   last_bucket;
  logic   rewind;
  logic   walk_last_seen;

  assign scan_rsp = op_rsp_valid && !op_rsp.tag[SweepTagAction];
  assign scan_rsp_walk = op_rsp.tag[SweepTagWalk];
  assign scan_rsp_current = scan_rsp
      && (op_rsp.tag[SweepTagEpoch] == (scan_rsp_walk ? walk_epoch_q : age_epoch_q));
  assign rsp_index = index_t'({op_rsp.row[RowBits-1:0], op_rsp.bank});
  assign last_bucket = rsp_index == index_t'(Buckets - 1);

  // Aging takes first ways idle past their state's timeout. The walk takes
  // every first way.
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      vfw_slot_t way_slot;
      way_slot = vfw_slot_t'(op_rsp.ways[w]);
      candidates[w] = way_slot.valid && !way_slot.second_half &&
          (scan_rsp_walk || idle_past(way_slot, now, timeouts[timeout_index(way_slot)]));
    end
  end

  // The walk ends at its last bucket only once no earlier bucket of it is
  // still in the action stage, so that last bucket is read again otherwise.
  logic walk_last;

  assign walk_last = scan_rsp_walk && last_bucket;

  // An eviction is taken ahead of an aging answer
  logic capture;
  logic walk_behind;

  assign walk_behind = !walk_idle;
  assign capture_age = scan_rsp_current && !scan_rsp_walk && candidates != '0 && age_idle
      && !flushing && !evict_take;
  assign capture_walk = scan_rsp_current && scan_rsp_walk && candidates != '0 && walk_idle
      && !flushing;
  assign capture = capture_age || capture_walk;
  assign capture_last = last_bucket;
  assign rewind = scan_rsp_current && !capture && (candidates != '0 || (walk_last && walk_behind));
  assign walk_last_seen = scan_rsp_current && walk_last && candidates == '0 && !walk_behind;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_count_q <= '0;
    end else begin
      scan_count_q <= scan_count_q + DepthBits'(scan_load) - DepthBits'(scan_rsp);
    end
  end

  // Cursors step at each scan read. An answer with candidates that the
  // action stage cannot take sends its cursor back to that bucket, and later
  // answers of the same cursor are dropped by the epoch flip.
  logic walk_end;

  assign walk_end = walk_active_q && (walk_bucket_done || walk_last_seen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_cursor_q    <= '0;
      age_epoch_q     <= 1'b0;
      walk_cursor_q   <= '0;
      walk_issued_q   <= 1'b0;
      walk_epoch_q    <= 1'b0;
      walk_active_q   <= 1'b0;
      walk_finished_q <= 1'b0;
      revalidate_q    <= 1'b0;
      turn_walk_q     <= 1'b0;
    end else begin
      if (scan_load) begin
        turn_walk_q <= !scan_walk;
        if (scan_walk) begin
          walk_cursor_q <= walk_cursor_q + 1'b1;
          walk_issued_q <= walk_cursor_q == index_t'(Buckets - 1);
        end else begin
          age_cursor_q <= age_cursor_q + 1'b1;
        end
      end
      if (rewind) begin
        if (scan_rsp_walk) begin
          walk_cursor_q <= rsp_index;
          walk_issued_q <= 1'b0;
          walk_epoch_q  <= !walk_epoch_q;
        end else begin
          age_cursor_q <= rsp_index;
          age_epoch_q  <= !age_epoch_q;
        end
      end

      if (walk_start && !walk_active_q && !walk_finished_q) begin
        walk_active_q <= 1'b1;
        walk_cursor_q <= '0;
        walk_issued_q <= 1'b0;
        walk_epoch_q  <= !walk_epoch_q;
        revalidate_q  <= walk_revalidate;
      end else if (walk_end) begin
        walk_active_q   <= 1'b0;
        walk_finished_q <= 1'b1;
      end
      if (!walk_start) begin
        walk_finished_q <= 1'b0;
      end
    end
  end

  assign revalidate = revalidate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_done <= 1'b0;
    end else begin
      walk_done <= walk_end;
    end
  end

  // Answer fields the scan has no use for
  logic unused_fields;

  assign unused_fields = ^{op_rsp.op, op_rsp.ok, op_rsp.way, op_rsp.row};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  a_scan_depth :
  assert property (@(posedge clk) disable iff (!rst_n) scan_count_q <= DepthBits'(ScanDepth))
  else $error("more scan reads in flight than the depth");

  a_walk_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> $past(
      walk_active_q
  ) && !walk_active_q)
  else $error("walk done without a walk");

`endif

endmodule
