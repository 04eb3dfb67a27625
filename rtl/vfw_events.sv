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

  // Whole records are kept in two register-file banks of alternate entries,
  // so the two sources can be written in one cycle.
  // verilog_format: off
  localparam int unsigned BankDepth   = CFG.event_fifo_beats / (2 * EventBeats);
  localparam int unsigned Records     = 2 * BankDepth;
  localparam int unsigned RecordBits  = $clog2(Records);
  localparam int unsigned CountBits   = $clog2(Records + 1);
  localparam int unsigned RowBits     = $clog2(BankDepth);
  localparam int unsigned BeatIndexBits    = $clog2(EventBeats);
  localparam int unsigned LastBeat    = EventBeats - 1;
  localparam int unsigned KindBits    = 4;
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
  logic [  RecordBits-1:0] write_slot_q;
  logic [   CountBits-1:0] accepted_count;
  logic [             1:0] dropped_count;

  function automatic logic [RecordBits-1:0] next_slot(logic [RecordBits-1:0] slot);
    return (32'(slot) == Records - 1) ? '0 : slot + RecordBits'(1);
  endfunction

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
  // Record banks
  // ==========================================================================

  logic    [RecordBits-1:0]                  first_slot;
  logic    [RecordBits-1:0]                  second_slot;
  logic                                      read_issue;
  logic    [RecordBits-1:0]                  read_slot_q;
  logic                                      read_bank_q;
  logic    [           1:0][RecordWidth-1:0] bank_rdata;
  record_t                                   current;

  // The first accepted record takes the write slot and the second the next
  assign first_slot  = write_slot_q;
  assign second_slot = next_slot(write_slot_q);

  for (genvar b = 0; b < 2; b++) begin : g_bank

    logic                   write;
    logic [    RowBits-1:0] waddr;
    logic [RecordWidth-1:0] wdata;

    always_comb begin
      write = 1'b0;
      waddr = RowBits'(first_slot[RecordBits-1:1]);
      wdata = make_record(event_in[0], now);
      for (int s = 0; s < EventSources; s++) begin
        logic [RecordBits-1:0] slot;
        slot = (s == 1 && accepted[0]) ? second_slot : first_slot;
        if (accepted[s] && (slot[0] == b[0])) begin
          write = 1'b1;
          waddr = RowBits'(slot[RecordBits-1:1]);
          wdata = make_record(event_in[s], now);
        end
      end
    end

    vfw_ram_1r1w #(
        .WIDTH      (RecordWidth),
        .DEPTH      (BankDepth),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .clk  (clk),
        .read (read_issue && (read_slot_q[0] == b[0])),
        .raddr(RowBits'(read_slot_q[RecordBits-1:1])),
        .rdata(bank_rdata[b]),
        .write(write),
        .waddr(waddr),
        .wdata(wdata)
    );

  end

  assign current = record_t'(bank_rdata[read_bank_q]);

  // ==========================================================================
  // Output beats
  // ==========================================================================

  logic [    CountBits-1:0] unread_q;
  logic                     loaded_q;
  logic [BeatIndexBits-1:0] beat_q;
  logic                     load;
  logic                     load_last;
  logic                     tvalid_q;
  logic                     tlast_q;
  logic [    EventBits-1:0] tdata_q;
  logic [    EventBits-1:0] beat_data;
  logic                     sent_last;

  assign load       = loaded_q && (!tvalid_q || m_axis_event_tready);
  assign load_last  = load && (32'(beat_q) == LastBeat);
  assign read_issue = (unread_q != '0) && (!loaded_q || load_last);
  assign sent_last  = tvalid_q && m_axis_event_tready && tlast_q;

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
      held_q       <= '0;
      unread_q     <= '0;
      write_slot_q <= '0;
      read_slot_q  <= '0;
      read_bank_q  <= 1'b0;
      loaded_q     <= 1'b0;
      beat_q       <= '0;
      tvalid_q     <= 1'b0;
      tlast_q      <= 1'b0;
      tdata_q      <= '0;
    end else begin
      held_q   <= held_q + accepted_count - CountBits'(sent_last);
      unread_q <= unread_q + accepted_count - CountBits'(read_issue);

      if (accepted[0] && accepted[1]) begin
        write_slot_q <= next_slot(second_slot);
      end else if (accepted != '0) begin
        write_slot_q <= second_slot;
      end

      if (read_issue) begin
        read_slot_q <= next_slot(read_slot_q);
        read_bank_q <= read_slot_q[0];
        loaded_q    <= 1'b1;
      end else if (load_last) begin
        loaded_q <= 1'b0;
      end

      if (load) begin
        beat_q   <= load_last ? '0 : beat_q + BeatIndexBits'(1);
        tvalid_q <= 1'b1;
        tlast_q  <= load_last;
        tdata_q  <= beat_data;
      end else if (m_axis_event_tready) begin
        tvalid_q <= 1'b0;
      end
    end
  end

  assign m_axis_event_tvalid = tvalid_q;
  assign m_axis_event_tdata  = tdata_q;
  assign m_axis_event_tlast  = tlast_q;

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

  a_no_write_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(accepted[0] && accepted[1] && (first_slot[0] == second_slot[0])))
  else $error("two event records written to one bank");

  // The macros return an unknown word when a read meets a write of the same
  // row. A slot is written only while free and read only while unread, so
  // the two never meet.
  a_no_read_write_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_issue && (accepted != '0) && (
      ((first_slot == read_slot_q) && (accepted[0] || accepted[1])) ||
      ((second_slot == read_slot_q) && accepted[0] && accepted[1]))))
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
