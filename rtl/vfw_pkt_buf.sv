// ============================================================================
// vfw_pkt_buf.sv : paged packet buffer with two writers and two lanes
// ============================================================================

module vfw_pkt_buf
  import vfw_pkg::*;
#(
    parameter  vfw_cfg_t    CFG         = VfwCfgFull,
    parameter  type         eof_t       = vfw_eof_t,
    parameter  type         cmd_t       = vfw_lane_cmd_t,
    parameter  type         lane_beat_t = vfw_lane_beat_t,
    localparam int unsigned CountBits   = $clog2(CFG.pages) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic        [Ports-1:0] wr_valid,
    input logic        [Ports-1:0] wr_sof,
    input vfw_beat_t   [Ports-1:0] wr_beat,
    input vfw_handle_t [Ports-1:0] wr_handle,

    output logic [Ports-1:0] eof_valid,
    output eof_t [Ports-1:0] eof,

    input  logic       [Ports-1:0]                 lane_cmd_valid,
    output logic       [Ports-1:0]                 lane_cmd_ready,
    input  cmd_t       [Ports-1:0]                 lane_cmd,
    output logic       [Ports-1:0]                 lane_valid,
    input  logic       [Ports-1:0]                 lane_ready,
    output lane_beat_t [Ports-1:0]                 lane_beat,
    output logic       [Ports-1:0]                 lane_done_valid,
    output logic       [Ports-1:0][WindowBits-1:0] lane_done_index,

    input  logic [    Ports-1:0][CountBits-1:0] reserve_pages,
    output logic [CountBits-1:0]                free_pages,
    output logic [    Ports-1:0][CountBits-1:0] used_pages
);

  // ==========================================================================
  // Types
  // ==========================================================================

  localparam int unsigned PageIndexBits = $clog2(CFG.pages);
  localparam int unsigned BeatCountBits = FrameLenBits - 5;
  localparam int unsigned Slots = 4;
  localparam int unsigned Entries = 2 ** WindowBits;

  typedef struct packed {
    logic [PageIndexBits-1:0] head;
    logic [PageIndexBits-1:0] second;
    logic [PageIndexBits-1:0] tail;
    logic [1:0]               start;
    logic [BeatCountBits-1:0] written;
    logic                     done;
    logic                     no_buffer;
    logic                     error;
    logic [4:0]               last_bytes;  // 0 stands for 32
  } record_t;

  // ==========================================================================
  // Phase counter
  // ==========================================================================

  logic [1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 2'd1;
    end
  end

  // ==========================================================================
  // Stream signals
  // ==========================================================================

  logic    [        Ports-1:0]                                    page_need;
  logic    [        Ports-1:0]                                    page_grant;
  logic    [        Ports-1:0][PageIndexBits-1:0]                 page_new;
  logic    [        Ports-1:0]                                    writer_write;
  logic    [        Ports-1:0][              1:0]                 writer_bank;
  logic    [        Ports-1:0][PageIndexBits-1:0]                 writer_addr;
  logic    [        Ports-1:0][     BeatBits-1:0]                 writer_data;
  logic    [        Ports-1:0]                                    writer_link;
  logic    [        Ports-1:0][PageIndexBits-1:0]                 writer_link_addr;
  logic    [        Ports-1:0][PageIndexBits-1:0]                 writer_link_data;
  logic    [        Ports-1:0]                                    record_write;
  logic    [        Ports-1:0]                                    record_start;
  logic    [        Ports-1:0][   WindowBits-1:0]                 record_write_index;
  record_t [        Ports-1:0]                                    record_write_data;
  logic    [        Ports-1:0][              1:0][WindowBits-1:0] record_read_index;
  logic    [        Ports-1:0]                                    record_pick;
  logic    [        Ports-1:0]                                    record_started;
  record_t [        Ports-1:0]                                    record_read_data;
  logic    [        Ports-1:0]                                    record_clear;
  logic    [        Ports-1:0][   WindowBits-1:0]                 record_clear_index;
  logic    [        Ports-1:0]                                    lane_read;
  logic    [        Ports-1:0][              1:0]                 lane_bank;
  logic    [        Ports-1:0][PageIndexBits-1:0]                 lane_addr;
  logic    [        Ports-1:0][     BeatBits-1:0]                 lane_data;
  logic    [        Ports-1:0]                                    lane_link;
  logic    [        Ports-1:0][PageIndexBits-1:0]                 lane_link_addr;
  logic    [        Ports-1:0]                                    lane_splice;
  logic    [        Ports-1:0][PageIndexBits-1:0]                 lane_splice_addr;
  logic    [        Ports-1:0][PageIndexBits-1:0]                 lane_splice_data;
  logic    [PageIndexBits-1:0]                                    link_rdata;
  logic    [        Ports-1:0]                                    free_valid;
  logic    [        Ports-1:0][PageIndexBits-1:0]                 free_page;

  // ==========================================================================
  // Writers, records and lanes
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_port

    vfw_pkt_buf_writer #(
        .CFG     (CFG),
        .PHASE   (p),
        .eof_t   (eof_t),
        .record_t(record_t)
    ) u_writer (
        .clk         (clk),
        .rst_n       (rst_n),
        .cycle       (cycle_q),
        .in_valid    (wr_valid[p]),
        .in_sof      (wr_sof[p]),
        .in_beat     (wr_beat[p]),
        .in_handle   (wr_handle[p]),
        .page_need   (page_need[p]),
        .page_grant  (page_grant[p]),
        .page_new    (page_new[p]),
        .bank_write  (writer_write[p]),
        .bank        (writer_bank[p]),
        .bank_addr   (writer_addr[p]),
        .bank_data   (writer_data[p]),
        .link_write  (writer_link[p]),
        .link_addr   (writer_link_addr[p]),
        .link_data   (writer_link_data[p]),
        .record_write(record_write[p]),
        .record_start(record_start[p]),
        .record_index(record_write_index[p]),
        .record_data (record_write_data[p]),
        .eof_valid   (eof_valid[p]),
        .eof         (eof[p])
    );

    vfw_pkt_buf_records #(
        .ENTRIES (Entries),
        .record_t(record_t)
    ) u_records (
        .clk         (clk),
        .rst_n       (rst_n),
        .write       (record_write[p]),
        .write_start (record_start[p]),
        .write_index (record_write_index[p]),
        .write_record(record_write_data[p]),
        .clear       (record_clear[p]),
        .clear_index (record_clear_index[p]),
        .read_index  (record_read_index[p]),
        .read_pick   (record_pick[p]),
        .read_started(record_started[p]),
        .read_record (record_read_data[p])
    );

    vfw_pkt_buf_lane #(
        .CFG        (CFG),
        .PHASE      (Ports + p),
        .cmd_t      (cmd_t),
        .lane_beat_t(lane_beat_t),
        .record_t   (record_t)
    ) u_lane (
        .clk               (clk),
        .rst_n             (rst_n),
        .cycle             (cycle_q),
        .cmd_valid         (lane_cmd_valid[p]),
        .cmd_ready         (lane_cmd_ready[p]),
        .cmd               (lane_cmd[p]),
        .record_index      (record_read_index[p]),
        .record_pick       (record_pick[p]),
        .record_started    (record_started[p]),
        .record_data       (record_read_data[p]),
        .record_clear      (record_clear[p]),
        .record_clear_index(record_clear_index[p]),
        .bank_read         (lane_read[p]),
        .bank              (lane_bank[p]),
        .bank_addr         (lane_addr[p]),
        .bank_data         (lane_data[p]),
        .link_read         (lane_link[p]),
        .link_addr         (lane_link_addr[p]),
        .link_data         (link_rdata),
        .link_write        (lane_splice[p]),
        .link_write_addr   (lane_splice_addr[p]),
        .link_write_data   (lane_splice_data[p]),
        .free_valid        (free_valid[p]),
        .free_page         (free_page[p]),
        .lane_valid        (lane_valid[p]),
        .lane_ready        (lane_ready[p]),
        .lane_beat         (lane_beat[p]),
        .done_valid        (lane_done_valid[p]),
        .done_index        (lane_done_index[p])
    );

  end

  // ==========================================================================
  // Free list and page quota
  // ==========================================================================

  localparam int unsigned QuotaBits = CountBits + 2;
  localparam int unsigned Thresholds = 6;
  localparam int signed LowestThreshold = -2;

  logic                                            free_ready;
  logic        [           1:0]                    take_avail;
  logic        [           1:0][PageIndexBits-1:0] take_page;
  logic        [           1:0]                    take_count;
  logic        [     Ports-1:0][    CountBits-1:0] used_q;
  logic        [     Ports-1:0]                    own_reserve;
  logic        [     Ports-1:0]                    past_reserve;
  logic signed [ QuotaBits-1:0]                    pool;
  logic signed [ QuotaBits-1:0]                    shared_left;
  logic        [     Ports-1:0][    QuotaBits-1:0] excess;
  logic        [Thresholds-1:0]                    above_q;
  logic signed [           2:0]                    step;
  logic signed [           2:0]                    step_q;
  logic        [           2:0]                    step_index;
  logic                                            pool_one;
  logic                                            pool_two;

  vfw_pkt_buf_free_list #(
      .PAGES(CFG.pages)
  ) u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .ready     (free_ready),
      .put_valid (free_valid),
      .put_page  (free_page),
      .take_avail(take_avail),
      .take_page (take_page),
      .take_count(take_count),
      .free_count(free_pages)
  );

  // Shared pool is what the two reserves leave, and a port uses it once its
  // own reserve is spent.
  always_comb begin
    pool = QuotaBits'(CFG.pages) - QuotaBits'(reserve_pages[0]) - QuotaBits'(reserve_pages[1]);
    if (pool < 0) begin
      pool = '0;
    end
    for (int unsigned p = 0; p < Ports; p++) begin
      own_reserve[p]  = used_q[p] < reserve_pages[p];
      past_reserve[p] = used_q[p] > reserve_pages[p];
      excess[p]       = own_reserve[p] ? '0 : QuotaBits'(used_q[p]) - QuotaBits'(reserve_pages[p]);
    end
    shared_left = pool - $signed(excess[0]) - $signed(excess[1]);
  end

  // The pool sum is too deep to sit in front of the grants, so it is compared
  // one cycle early against every value it can have moved by, and the last
  // step picks the answer. A reserve write reaches this check a cycle late.
  always_comb begin
    step = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      if (page_grant[p] && !free_valid[p] && !own_reserve[p]) begin
        step = step + 3'sd1;
      end else if (free_valid[p] && !page_grant[p] && past_reserve[p]) begin
        step = step - 3'sd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= '0;
      step_q  <= '0;
    end else begin
      for (int i = 0; i < Thresholds; i++) begin
        above_q[i] <= shared_left > QuotaBits'(i + LowestThreshold);
      end
      step_q <= step;
    end
  end

  assign step_index = 3'(step_q - 3'(LowestThreshold));

  // Pick by compare, so that no index value reads past the six thresholds
  always_comb begin
    pool_one = 1'b0;
    pool_two = 1'b0;
    for (int unsigned i = 0; i < Thresholds; i++) begin
      if (step_index == 3'(i)) begin
        pool_one = above_q[i];
      end
      if (step_index + 3'd1 == 3'(i)) begin
        pool_two = above_q[i];
      end
    end
  end

  assign page_grant[0] = page_need[0] && take_avail[0] && (own_reserve[0] || pool_one);
  assign page_grant[1] = page_need[1]
                      && (page_grant[0] ? take_avail[1] : take_avail[0])
                      && (own_reserve[1]
                          || ((page_grant[0] && !own_reserve[0]) ? pool_two : pool_one));
  assign page_new[0] = take_page[0];
  assign page_new[1] = page_grant[0] ? take_page[1] : take_page[0];
  assign take_count = 2'(page_grant[0]) + 2'(page_grant[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      for (int unsigned p = 0; p < Ports; p++) begin
        used_q[p] <= used_q[p] + CountBits'(page_grant[p]) - CountBits'(free_valid[p]);
      end
    end
  end

  assign used_pages = used_q;

  // ==========================================================================
  // Data banks
  // ==========================================================================

  // Bank b serves in each cycle the stream whose phase is b - cycle
  logic [Slots-1:0]                    bank_enable;
  logic [Slots-1:0]                    bank_write;
  logic [Slots-1:0][PageIndexBits-1:0] bank_addr;
  logic [Slots-1:0][     BeatBits-1:0] bank_wdata;
  logic [Slots-1:0][     BeatBits-1:0] bank_rdata;

  always_comb begin
    for (int unsigned b = 0; b < Slots; b++) begin
      logic [1:0] owner;
      owner          = 2'(b) - cycle_q;
      bank_enable[b] = 1'b0;
      bank_write[b]  = 1'b0;
      bank_addr[b]   = '0;
      bank_wdata[b]  = '0;
      case (owner)
        2'd0, 2'd1: begin
          bank_enable[b] = writer_write[owner[0]];
          bank_write[b]  = 1'b1;
          bank_addr[b]   = writer_addr[owner[0]];
          bank_wdata[b]  = writer_data[owner[0]];
        end
        default: begin
          bank_enable[b] = lane_read[owner[0]];
          bank_addr[b]   = lane_addr[owner[0]];
        end
      endcase
    end
  end

  for (genvar b = 0; b < Slots; b++) begin : g_bank
    vfw_ram_1p #(
        .WIDTH(BeatBits),
        .DEPTH(CFG.pages)
    ) u_ram (
        .clk   (clk),
        .enable(bank_enable[b]),
        .write (bank_write[b]),
        .addr  (bank_addr[b]),
        .wdata (bank_wdata[b]),
        .rdata (bank_rdata[b])
    );
  end

  // Read data returns from the bank the lane held one cycle earlier
  logic [Ports-1:0][1:0] lane_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_bank_q <= '0;
    end else begin
      lane_bank_q <= lane_bank;
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_lane_data
    assign lane_data[p] = bank_rdata[lane_bank_q[p]];
  end

  // ==========================================================================
  // Page links
  // ==========================================================================

  // Writer p links at its slot-0 cycle and lane p reads links in the same
  // cycle, so a same-address read takes the written value from a bypass. The
  // lanes splice discarded pages in the two other cycles.
  logic                     link_write;
  logic [PageIndexBits-1:0] link_waddr;
  logic [PageIndexBits-1:0] link_wdata;
  logic                     link_read;
  logic [PageIndexBits-1:0] link_raddr;
  logic [PageIndexBits-1:0] link_ram_rdata;
  logic                     link_bypass_q;
  logic [PageIndexBits-1:0] link_bypass_data_q;

  always_comb begin
    link_waddr = '0;
    link_wdata = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      link_waddr |= {PageIndexBits{writer_link[p]}} & writer_link_addr[p];
      link_wdata |= {PageIndexBits{writer_link[p]}} & writer_link_data[p];
      link_waddr |= {PageIndexBits{lane_splice[p]}} & lane_splice_addr[p];
      link_wdata |= {PageIndexBits{lane_splice[p]}} & lane_splice_data[p];
    end
  end

  assign link_write = |{writer_link, lane_splice};
  assign link_read  = |lane_link;
  assign link_raddr = lane_link[1] ? lane_link_addr[1] : lane_link_addr[0];

  vfw_ram_1r1w #(
      .WIDTH(PageIndexBits),
      .DEPTH(CFG.pages)
  ) u_links (
      .clk  (clk),
      .read (link_read),
      .raddr(link_raddr),
      .rdata(link_ram_rdata),
      .write(link_write),
      .waddr(link_waddr),
      .wdata(link_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_bypass_q      <= 1'b0;
      link_bypass_data_q <= '0;
    end else begin
      link_bypass_q      <= link_read && link_write && (link_raddr == link_waddr);
      link_bypass_data_q <= link_wdata;
    end
  end

  assign link_rdata = link_bypass_q ? link_bypass_data_q : link_ram_rdata;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */

  logic [3:0][1:0] stream_bank;

  assign stream_bank = {lane_bank[1], lane_bank[0], writer_bank[1], writer_bank[0]};

  a_streams_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stream_bank[0] != stream_bank[1]) && (stream_bank[0] != stream_bank[2])
      && (stream_bank[0] != stream_bank[3]) && (stream_bank[1] != stream_bank[2])
      && (stream_bank[1] != stream_bank[3]) && (stream_bank[2] != stream_bank[3]))
  else $error("two streams on one bank");

  a_streams_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writer_bank[0] == cycle_q) && (writer_bank[1] == cycle_q + 2'd1)
      && (lane_bank[0] == cycle_q + 2'd2) && (lane_bank[1] == cycle_q + 2'd3))
  else $error("stream outside its phase");

  a_one_link_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({writer_link, lane_splice}))
  else $error("two link writes in one cycle");

  a_one_link_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(&lane_link))
  else $error("two link reads in one cycle");

  a_link_bypass_own_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (link_read && link_write && (link_raddr == link_waddr))
      |-> ((writer_link[0] && lane_link[0]) || (writer_link[1] && lane_link[1])))
  else $error("link read meets another port's link write");

  // Page ownership and written beats, kept apart from the design state
  logic [CFG.pages-1:0]                owned_q;
  logic [CFG.pages-1:0]                owner_port_q;
  logic [    Slots-1:0][CFG.pages-1:0] beat_written_q;
  logic [CountBits+1:0]                page_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q        <= '0;
      owner_port_q   <= '0;
      beat_written_q <= '0;
    end else begin
      for (int unsigned p = 0; p < Ports; p++) begin
        if (free_valid[p]) begin
          owned_q[free_page[p]] <= 1'b0;
          for (int unsigned b = 0; b < Slots; b++) begin
            beat_written_q[b][free_page[p]] <= 1'b0;
          end
        end
      end
      for (int unsigned p = 0; p < Ports; p++) begin
        if (page_grant[p]) begin
          owned_q[page_new[p]]      <= 1'b1;
          owner_port_q[page_new[p]] <= 1'(p);
        end
        if (writer_write[p]) begin
          beat_written_q[writer_bank[p]][writer_addr[p]] <= 1'b1;
        end
      end
    end
  end

  assign page_total = (CountBits + 2)'(free_pages) + (CountBits + 2)'(used_q[0])
                    + (CountBits + 2)'(used_q[1]);

  for (genvar p = 0; p < Ports; p++) begin : g_check

    a_alloc_once :
    assert property (@(posedge clk) disable iff (!rst_n) page_grant[p] |-> !owned_q[page_new[p]])
    else $error("page allocated twice");

    a_free_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[p] |-> (owned_q[free_page[p]] && (owner_port_q[free_page[p]] == 1'(p))))
    else $error("page freed by a lane that does not own it");

    a_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        writer_write[p] |-> (owned_q[writer_addr[p]] || (page_grant[p] && writer_addr[p] == page_new[p])))
    else $error("beat written to a page the writer does not own");

    a_splice_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_splice[p] |-> (owned_q[lane_splice_addr[p]] && owned_q[lane_splice_data[p]]
                            && (owner_port_q[lane_splice_addr[p]] == 1'(p))
                            && (owner_port_q[lane_splice_data[p]] == 1'(p))))
    else $error("lane linked a page it does not hold");

    a_link_read_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_link[p] |-> (owned_q[lane_link_addr[p]] && (owner_port_q[lane_link_addr[p]] == 1'(p))))
    else $error("lane read the link of a page it does not hold");

    a_read_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_read[p] |-> beat_written_q[lane_bank[p]][lane_addr[p]])
    else $error("lane read a beat the writer has not written");

    a_used_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(used_q[p]) <= CFG.pages)
    else $error("used page count out of range");

  end

  a_pool_check_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rst_n
  ) && $stable(
      reserve_pages
  )) |-> ((pool_one == (shared_left > 0)) && (pool_two == (shared_left > 1))))
  else $error("registered shared pool check differs from the pool sum");

  a_pages_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_ready |-> (32'(page_total) == CFG.pages))
  else $error("free and used pages do not add up");

  /* verilator lint_on SYNCASYNCNET */

`endif

endmodule
