// ============================================================================
// vfw_pkt_buf_writer.sv : packet buffer writer of one ingress port
// ============================================================================

module vfw_pkt_buf_writer
  import vfw_pkg::*;
#(
    parameter  vfw_cfg_t    CFG           = VfwCfgFull,
    parameter  int unsigned PHASE         = 0,
    parameter  type         eof_t         = vfw_eof_t,
    parameter  type         record_t      = logic,
    localparam int unsigned PageIndexBits = $clog2(CFG.pages),
    localparam int unsigned BeatCountBits = FrameLenBits - 5
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [              1:0] cycle,
    input  logic                            in_valid,
    input  logic                            in_sof,
    input  vfw_beat_t                       in_beat,
    input  vfw_handle_t                     in_handle,
    output logic                            page_need,
    input  logic                            page_grant,
    input  logic        [PageIndexBits-1:0] page_new,
    output logic                            bank_write,
    output logic        [              1:0] bank,
    output logic        [PageIndexBits-1:0] bank_addr,
    output logic        [     BeatBits-1:0] bank_data,
    output logic                            link_write,
    output logic        [PageIndexBits-1:0] link_addr,
    output logic        [PageIndexBits-1:0] link_data,
    output logic                            record_write,
    output logic                            record_start,
    output logic        [   WindowBits-1:0] record_index,
    output record_t                         record_data,
    output logic                            eof_valid,
    output eof_t                            eof
);

  // ==========================================================================
  // Input FIFO
  // ==========================================================================

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoBits = 2;

  // Only the byte count of the enables is used, so the count is stored
  typedef struct packed {
    logic                sof;
    logic [BeatBits-1:0] data;
    logic [5:0]          bytes;
    logic                last;
    logic                error;
    vfw_handle_t         handle;
  } entry_t;

  entry_t                fifo_q       [FifoDepth];
  logic   [FifoBits-1:0] fifo_read_q;
  logic   [FifoBits-1:0] fifo_write_q;
  logic   [  FifoBits:0] fifo_count_q;
  logic                  fifo_pop;
  entry_t                head;
  logic   [         1:0] write_bank;
  logic   [         1:0] next_bank_q;

  assign head       = fifo_q[fifo_read_q];
  assign write_bank = cycle + 2'(PHASE);
  assign fifo_pop   = (fifo_count_q != '0) && (write_bank == next_bank_q);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      fifo_q[fifo_write_q] <= '{
          sof: in_sof,
          data: in_beat.data,
          bytes: 6'($countones(in_beat.keep)),
          last: in_beat.last,
          error: in_beat.error,
          handle: in_handle
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_read_q  <= '0;
      fifo_write_q <= '0;
      fifo_count_q <= '0;
    end else begin
      fifo_read_q  <= fifo_read_q + FifoBits'(fifo_pop);
      fifo_write_q <= fifo_write_q + FifoBits'(in_valid);
      fifo_count_q <= fifo_count_q + (FifoBits + 1)'(in_valid) - (FifoBits + 1)'(fifo_pop);
    end
  end

  // ==========================================================================
  // Frame state
  // ==========================================================================

  logic                            open_q;
  logic                            drop_q;
  vfw_handle_t                     handle_q;
  logic        [PageIndexBits-1:0] head_page_q;
  logic        [PageIndexBits-1:0] second_page_q;
  logic        [PageIndexBits-1:0] page_q;
  logic                            one_page_q;
  logic        [              1:0] start_q;
  logic        [BeatCountBits-1:0] written_q;
  logic        [ FrameLenBits-1:0] length_q;

  logic                            sof;
  logic                            wrote;
  logic                            drop_next;
  logic        [PageIndexBits-1:0] page_use;
  logic        [BeatCountBits-1:0] written_next;
  logic        [              5:0] last_bytes;
  vfw_handle_t                     handle;

  assign sof          = head.sof;
  assign handle       = sof ? head.handle : handle_q;

  // A page is needed for the first beat and for every slot-0 beat after it
  assign page_need    = fifo_pop && (sof || (!drop_q && (write_bank == 2'd0)));

  assign wrote        = fifo_pop && (page_need ? page_grant : !drop_q);
  assign drop_next    = sof ? !page_grant : (drop_q || (page_need && !page_grant));
  assign page_use     = page_need ? page_new : page_q;
  assign written_next = (sof ? '0 : written_q) + BeatCountBits'(wrote);
  assign last_bytes   = head.bytes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_bank_q   <= '0;
      open_q        <= 1'b0;
      drop_q        <= 1'b0;
      handle_q      <= '0;
      head_page_q   <= '0;
      second_page_q <= '0;
      page_q        <= '0;
      one_page_q    <= 1'b0;
      start_q       <= '0;
      written_q     <= '0;
      length_q      <= '0;
    end else if (fifo_pop) begin
      next_bank_q <= write_bank + 2'd1;
      open_q      <= !head.last;
      drop_q      <= drop_next;
      handle_q    <= handle;
      written_q   <= written_next;
      length_q    <= (sof ? '0 : length_q) + FrameLenBits'(BeatBytes);
      if (sof) begin
        start_q     <= write_bank;
        head_page_q <= page_new;
        one_page_q  <= 1'b1;
      end else if (page_need && page_grant) begin
        one_page_q <= 1'b0;
        if (one_page_q) begin
          second_page_q <= page_new;
        end
      end
      if (page_need && page_grant) begin
        page_q <= page_new;
      end
    end
  end

  // ==========================================================================
  // Bank and link writes
  // ==========================================================================

  assign bank_write   = wrote;
  assign bank         = write_bank;
  assign bank_addr    = page_use;
  assign bank_data    = head.data;

  // Linking at slot 0 puts every link write of this writer in one phase
  assign link_write   = fifo_pop && !sof && page_need && page_grant;
  assign link_addr    = page_q;
  assign link_data    = page_new;

  // ==========================================================================
  // Record
  // ==========================================================================

  assign record_write = fifo_pop;
  assign record_start = sof;
  assign record_index = handle.index;

  always_comb begin
    record_data            = '0;
    record_data.head       = sof ? page_new : head_page_q;
    record_data.second     = (!sof && page_need && one_page_q) ? page_new : second_page_q;
    record_data.tail       = page_grant ? page_new : page_q;
    record_data.start      = sof ? write_bank : start_q;
    record_data.written    = written_next;
    record_data.done       = head.last;
    record_data.no_buffer  = drop_next;
    record_data.error      = head.error;
    record_data.last_bytes = last_bytes[4:0];
  end

  // ==========================================================================
  // End-of-frame report
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eof_valid <= 1'b0;
      eof       <= '0;
    end else begin
      eof_valid <= fifo_pop && head.last;
      if (fifo_pop && head.last) begin
        eof.handle    <= handle;
        eof.length    <= (sof ? '0 : length_q) + FrameLenBits'(last_bytes);
        eof.error     <= head.error;
        eof.no_buffer <= drop_next;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> ((fifo_count_q < (FifoBits + 1)'(FifoDepth)) || fifo_pop))
  else $error("writer FIFO overflow");

  a_sof_opens :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> (sof == !open_q))
  else $error("first beat inside a frame or frame without first beat");

  // Frames opened and reported, counted apart from the frame state
  int unsigned frames_started_q;
  int unsigned frames_reported_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_started_q  <= 0;
      frames_reported_q <= 0;
    end else begin
      frames_started_q  <= frames_started_q + int'(fifo_pop && sof);
      frames_reported_q <= frames_reported_q + int'(eof_valid);
    end
  end

  a_one_eof_per_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frames_started_q - frames_reported_q) == int'(open_q || eof_valid))
  else $error("end-of-frame reports do not match first beats");

  a_link_phase :
  assert property (@(posedge clk) disable iff (!rst_n) link_write |-> (write_bank == 2'd0))
  else $error("link written outside slot 0");

  a_grant_needed :
  assert property (@(posedge clk) disable iff (!rst_n) page_grant |-> page_need)
  else $error("page granted without a request");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_pop |-> (head.last || (head.bytes == 6'(KeepBits))))
  else $error("partial keep before the last beat");

`endif

endmodule
