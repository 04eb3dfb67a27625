// ============================================================================
// vfw_pkt_buf_records.sv : frame records of one ingress port
// ============================================================================

module vfw_pkt_buf_records #(
    parameter  int unsigned ENTRIES   = 64,
    parameter  type         record_t  = logic,
    localparam int unsigned IndexBits = $clog2(ENTRIES)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   write,
    input  logic                                   write_start,
    input  logic    [IndexBits-1:0]                write_index,
    input  record_t                                write_record,
    input  logic                                   clear,
    input  logic    [IndexBits-1:0]                clear_index,
    input  logic    [          1:0][IndexBits-1:0] read_index,
    input  logic                                   read_pick,
    output logic                                   read_started,
    output record_t                                read_record
);

  // ==========================================================================
  // Started flags
  // ==========================================================================

  // Fields are valid only while the started flag is set, and the writer fills
  // every field on a frame's first beat, so only the flags are reset.
  logic [  ENTRIES-1:0] started_q;
  logic [IndexBits-1:0] read_at;

  assign read_at = read_index[read_pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q    <= '0;
      read_started <= 1'b0;
    end else begin
      if (clear) begin
        started_q[clear_index] <= 1'b0;
      end
      if (write && write_start) begin
        started_q[write_index] <= 1'b1;
      end
      read_started <= started_q[read_at];
    end
  end

  // ==========================================================================
  // Record RAM
  // ==========================================================================

  // A read returns the entry as it stood before the writes of its own cycle.
  // Writes reach the RAM a cycle late, and the staged write is forwarded to a
  // read of its entry, because the RAM returns an unknown word when a read
  // meets a write of the same entry.
  logic                          stage_write_q;
  logic    [      IndexBits-1:0] stage_index_q;
  record_t                       stage_record_q;
  logic                          forward_q;
  record_t                       forward_record_q;
  logic    [$bits(record_t)-1:0] ram_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_write_q <= 1'b0;
      forward_q     <= 1'b0;
    end else begin
      stage_write_q <= write;
      forward_q     <= stage_write_q && (stage_index_q == read_at);
    end
  end

  always_ff @(posedge clk) begin
    stage_index_q    <= write_index;
    stage_record_q   <= write_record;
    forward_record_q <= stage_record_q;
  end

  vfw_ram_1r1w #(
      .WIDTH      ($bits(record_t)),
      .DEPTH      (ENTRIES),
      .FORCE_MACRO(1'b1)
  ) u_ram (
      .clk  (clk),
      .read (1'b1),
      .raddr(read_at),
      .rdata(ram_rdata),
      .write(stage_write_q),
      .waddr(stage_index_q),
      .wdata(stage_record_q)
  );

  assign read_record = forward_q ? forward_record_q : record_t'(ram_rdata);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  a_start_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write && write_start && clear && (write_index == clear_index)))
  else $error("record started and cleared in one cycle");

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write && write_start) |-> !started_q[write_index])
  else $error("record started while still in use");

  a_clear_started :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> started_q[clear_index])
  else $error("record cleared that was not started");

`endif

endmodule
