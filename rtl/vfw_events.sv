// ============================================================================
// vfw_events.sv : event records onto the event stream
// ============================================================================

module vfw_events
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG     = VfwCfgDefault,
    parameter type      event_t = vfw_event_t
) (
    input logic clk,
    input logic rst_n,

    input logic   [EventSources-1:0] event_valid,
    input event_t [EventSources-1:0] event_in,

    input logic [TimestampBits-1:0] now,
    input logic [              3:0] type_enable,

    output logic                 m_axis_event_tvalid,
    input  logic                 m_axis_event_tready,
    output logic [EventBits-1:0] m_axis_event_tdata,
    output logic                 m_axis_event_tlast,

    output logic        drop,
    output logic [31:0] drop_count
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // Each source writes whole records into a register-file bank of its own,
  // so two records can be written in one cycle without a data select. The
  // record count is shared, and an order ring says which bank holds each
  // record in turn.
  // verilog_format: off
  localparam int unsigned Records       = CFG.event_fifo_beats / EventBeats;
  localparam int unsigned CountBits     = $clog2(Records + 1);
  localparam int unsigned RowBits       = $clog2(Records);
  localparam int unsigned BankRows      = 2 ** RowBits;
  localparam int unsigned BeatIndexBits = $clog2(EventBeats);
  localparam int unsigned LastBeat      = EventBeats - 1;
  localparam int unsigned KindBits      = 4;
  // verilog_format: on

  typedef struct packed {
    logic [TimestampBits-1:0] timestamp;
    vfw_event_e               kind;
    logic [3:0]               detail;
    logic [ZoneBits-1:0]      zone;
    logic [7:0]               protocol;
    logic                     ipv6;
    logic                     port;
    logic [RuleBits-1:0]      rule;
    logic                     generation;
    logic [AddrBits-1:0]      lower_addr;
    logic [AddrBits-1:0]      upper_addr;
    logic [L4PortBits-1:0]    lower_port;
    logic [L4PortBits-1:0]    upper_port;
  } record_t;

  localparam int unsigned RecordWidth = $bits(record_t);

  // ==========================================================================
  // Admission
  // ==========================================================================

  // Source 0 is served first. With room for one record only, source 1 is
  // dropped. An entry freed by a last beat in the same cycle is not yet free.
  logic [EventSources-1:0] offered;
  logic [EventSources-1:0] accepted;
  logic [EventSources-1:0] dropped;
  logic [   CountBits-1:0] held_q;
  logic [   CountBits-1:0] room;
  logic [   CountBits-1:0] accepted_count;
  logic [             1:0] dropped_count;

  function automatic record_t make_record(event_t source, logic [TimestampBits-1:0] stamp);
    record_t record;
    record.timestamp  = stamp;
    record.kind       = source.kind;
    record.detail     = source.detail;
    record.zone       = source.zone;
    record.protocol   = source.protocol;
    record.ipv6       = source.ipv6;
    record.port       = source.port;
    record.rule       = source.rule;
    record.generation = source.generation;
    record.lower_addr = source.lower_addr;
    record.upper_addr = source.upper_addr;
    record.lower_port = source.lower_port;
    record.upper_port = source.upper_port;
    return record;
  endfunction

  always_comb begin
    for (int s = 0; s < EventSources; s++) begin
      offered[s] = event_valid[s] && (event_in[s].kind[KindBits-1:2] == '0) &&
          type_enable[event_in[s].kind[1:0]];
    end
  end

  assign room = CountBits'(Records) - held_q;

  always_comb begin
    accepted[0] = offered[0] && (room != '0);
    accepted[1] = offered[1] && (room > (accepted[0] ? CountBits'(1) : CountBits'(0)));
    dropped     = offered & ~accepted;
  end

  assign accepted_count = CountBits'(accepted[0]) + CountBits'(accepted[1]);
  assign dropped_count  = 2'(dropped[0]) + 2'(dropped[1]);

  // ==========================================================================
  // Record banks and order ring
  // ==========================================================================

  // A bank never holds more than Records rows, so its ring of BankRows rows
  // never wraps onto a row still unread, and a row is never read and
  // written in one cycle.
  logic    [EventSources-1:0][    RowBits-1:0] write_row_q;
  logic    [EventSources-1:0][    RowBits-1:0] read_row_q;
  logic    [    BankRows-1:0]                  order_q;
  logic    [     RowBits-1:0]                  order_write_q;
  logic    [     RowBits-1:0]                  order_read_q;
  logic                                        read_issue;
  logic                                        read_bank;
  logic                                        current_bank_q;
  logic    [EventSources-1:0][RecordWidth-1:0] bank_rdata;
  record_t                                     current;

  assign read_bank = order_q[order_read_q];

  for (genvar b = 0; b < EventSources; b++) begin : g_bank
    vfw_ram_1r1w #(
        .WIDTH      (RecordWidth),
        .DEPTH      (BankRows),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .clk  (clk),
        .read (read_issue && (read_bank == b[0])),
        .raddr(read_row_q[b]),
        .rdata(bank_rdata[b]),
        .write(accepted[b]),
        .waddr(write_row_q[b]),
        .wdata(make_record(event_in[b], now))
    );
  end

  assign current = record_t'(bank_rdata[current_bank_q]);

  // ==========================================================================
  // Output beats
  // ==========================================================================

  // The stream is driven from the bank's held read data, which changes only
  // when the next record is read after a last beat
  logic [    CountBits-1:0] unread_q;
  logic                     loaded_q;
  logic [BeatIndexBits-1:0] beat_q;
  logic                     last_beat;
  logic                     beat_taken;
  logic                     sent_last;
  logic [    EventBits-1:0] beat_data;

  assign last_beat  = 32'(beat_q) == LastBeat;
  assign beat_taken = loaded_q && m_axis_event_tready;
  assign sent_last  = beat_taken && last_beat;
  assign read_issue = (unread_q != '0) && (!loaded_q || sent_last);

  // Beat layout of the record
  always_comb begin
    case (32'(beat_q))
      0: begin
        beat_data        = '0;
        beat_data[63:48] = current.timestamp;
        beat_data[32]    = current.generation;
        beat_data[31:22] = current.rule;
        beat_data[21]    = current.port;
        beat_data[20]    = current.ipv6;
        beat_data[19:12] = current.protocol;
        beat_data[11:8]  = current.zone;
        beat_data[7:4]   = current.detail;
        beat_data[3:0]   = current.kind;
      end
      1:       beat_data = current.lower_addr[127:64];
      2:       beat_data = current.lower_addr[63:0];
      3:       beat_data = current.upper_addr[127:64];
      4:       beat_data = current.upper_addr[63:0];
      default: beat_data = {current.lower_port, current.upper_port, 32'd0};
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q         <= '0;
      unread_q       <= '0;
      write_row_q    <= '0;
      read_row_q     <= '0;
      order_q        <= '0;
      order_write_q  <= '0;
      order_read_q   <= '0;
      current_bank_q <= 1'b0;
      loaded_q       <= 1'b0;
      beat_q         <= '0;
    end else begin
      held_q   <= held_q + accepted_count - CountBits'(sent_last);
      unread_q <= unread_q + accepted_count - CountBits'(read_issue);

      for (int b = 0; b < EventSources; b++) begin
        if (accepted[b]) begin
          write_row_q[b] <= write_row_q[b] + RowBits'(1);
        end
      end

      // Source 0 goes ahead of source 1 in the order ring
      if (accepted[0]) begin
        order_q[order_write_q] <= 1'b0;
      end
      if (accepted[1]) begin
        order_q[order_write_q+RowBits'(accepted[0])] <= 1'b1;
      end
      order_write_q <= order_write_q + RowBits'(accepted_count);

      if (read_issue) begin
        read_row_q[read_bank] <= read_row_q[read_bank] + RowBits'(1);
        order_read_q          <= order_read_q + RowBits'(1);
        current_bank_q        <= read_bank;
        loaded_q              <= 1'b1;
      end else if (sent_last) begin
        loaded_q <= 1'b0;
      end

      if (beat_taken) begin
        beat_q <= last_beat ? '0 : beat_q + BeatIndexBits'(1);
      end
    end
  end

  assign m_axis_event_tvalid = loaded_q;
  assign m_axis_event_tdata  = beat_data;
  assign m_axis_event_tlast  = loaded_q && last_beat;

  // ==========================================================================
  // Drops
  // ==========================================================================

  logic        drop_q;
  logic [31:0] drop_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q       <= 1'b0;
      drop_count_q <= '0;
    end else begin
      drop_q       <= dropped != '0;
      drop_count_q <= drop_count_q + 32'(dropped_count);
    end
  end

  assign drop       = drop_q;
  assign drop_count = drop_count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_q) <= Records)
  else $error("event buffer holds more records than it has");

  a_unread_held :
  assert property (@(posedge clk) disable iff (!rst_n) unread_q <= held_q)
  else $error("event buffer reads a record it does not hold");

  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axis_event_tvalid && !m_axis_event_tready) |=>
      (m_axis_event_tvalid && $stable(
      m_axis_event_tdata
  ) && $stable(
      m_axis_event_tlast
  )))
  else $error("event beat changed or withdrawn before it was taken");

  // The macros return an unknown word when a read meets a write of the same
  // row. A row is written only while free and read only while unread, so
  // the two never meet.
  a_no_read_write_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_issue && accepted[read_bank] && (read_row_q[read_bank] == write_row_q[read_bank])))
  else $error("event record read and written in one cycle");

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {event_valid, m_axis_event_tready}
  ))
  else $error("event strobe unknown");

  // Records are whole: tlast on every sixth beat and no other
  int unsigned beats_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_sent <= 0;
    end else if (m_axis_event_tvalid && m_axis_event_tready) begin
      beats_sent <= m_axis_event_tlast ? 0 : beats_sent + 1;
    end
  end

  a_whole_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axis_event_tvalid && m_axis_event_tready) |-> (m_axis_event_tlast == (beats_sent == LastBeat)))
  else $error("event record not six beats long");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
