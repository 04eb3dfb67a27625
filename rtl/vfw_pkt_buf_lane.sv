// ============================================================================
// vfw_pkt_buf_lane.sv : packet buffer read lane of one ingress port
// ============================================================================

module vfw_pkt_buf_lane
  import vfw_pkg::*;
#(
    parameter  vfw_cfg_t    CFG           = VfwCfgFull,
    parameter  int unsigned PHASE         = 2,
    parameter  type         cmd_t         = vfw_lane_cmd_t,
    parameter  type         lane_beat_t   = vfw_lane_beat_t,
    parameter  type         record_t      = logic,
    localparam int unsigned PageIndexBits = $clog2(CFG.pages),
    localparam int unsigned BeatCountBits = FrameLenBits - 5
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic       [              1:0]                 cycle,
    input  logic                                           cmd_valid,
    output logic                                           cmd_ready,
    input  cmd_t                                           cmd,
    output logic       [              1:0][WindowBits-1:0] record_index,
    output logic                                           record_pick,
    input  logic                                           record_started,
    input  record_t                                        record_data,
    output logic                                           record_clear,
    output logic       [   WindowBits-1:0]                 record_clear_index,
    output logic                                           bank_read,
    output logic       [              1:0]                 bank,
    output logic       [PageIndexBits-1:0]                 bank_addr,
    input  logic       [     BeatBits-1:0]                 bank_data,
    output logic                                           link_read,
    output logic       [PageIndexBits-1:0]                 link_addr,
    input  logic       [PageIndexBits-1:0]                 link_data,
    output logic                                           link_write,
    output logic       [PageIndexBits-1:0]                 link_write_addr,
    output logic       [PageIndexBits-1:0]                 link_write_data,
    output logic                                           free_valid,
    output logic       [PageIndexBits-1:0]                 free_page,
    output logic                                           lane_valid,
    input  logic                                           lane_ready,
    output lane_beat_t                                     lane_beat,
    output logic                                           done_valid,
    output logic       [   WindowBits-1:0]                 done_index
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // Six entries cover a restart after a full stop, which needs up to three
  // cycles to reach the next beat's bank and two cycles of read latency.
  // The count must hold OutDepth itself, and the store, which holds every
  // entry but the head, is kept larger than that so that its read and write
  // never meet on one word.
  localparam int unsigned OutDepth = CFG.lane_out_entries;
  localparam int unsigned OutBits = $clog2(OutDepth + 1);
  localparam int unsigned OutIndexBits = $clog2(OutDepth);
  localparam int unsigned OutStoreDepth = 2 ** OutIndexBits;

  // The writers link at cycles 0 and 3 and the lanes read links for their
  // frames at cycles 0 and 3, so the chain of discarded pages reads and
  // splices in the two cycles left, lane 0 reading in cycle 1 and lane 1 in
  // cycle 2.
  localparam logic [1:0] ChainReadCycle = 2'(PHASE - 1);
  localparam logic [1:0] ChainSpliceCycle = 2'(4 - PHASE);

  if (OutDepth < 6) begin : g_config_check
    $error("vfw_pkt_buf_lane: %0d output entries, fewer than a restart needs", OutDepth);
  end

  if (PHASE != 2 && PHASE != 3) begin : g_phase_check
    $error("vfw_pkt_buf_lane: phase %0d, a lane takes phase 2 or 3", PHASE);
  end

  // ==========================================================================
  // Commands
  // ==========================================================================

  logic    act_valid_q;
  cmd_t    act_cmd_q;
  logic    next_valid_q;
  cmd_t    next_cmd_q;
  logic    promote;
  logic    act_end;
  logic    accept;
  record_t rec_q;
  logic    rec_started_q;

  assign cmd_ready = !next_valid_q;
  assign accept    = cmd_valid && cmd_ready;
  assign promote   = next_valid_q && (!act_valid_q || act_end);

  assign record_index[0] = act_cmd_q.index;
  assign record_index[1] = next_cmd_q.index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_q  <= 1'b0;
      act_cmd_q    <= '0;
      next_valid_q <= 1'b0;
      next_cmd_q   <= '0;
    end else begin
      if (promote) begin
        act_valid_q <= 1'b1;
        act_cmd_q   <= next_cmd_q;
      end else if (act_end) begin
        act_valid_q <= 1'b0;
      end
      if (accept) begin
        next_valid_q <= 1'b1;
        next_cmd_q   <= cmd;
      end else if (promote) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  // Record of the command active in the next cycle, read a cycle ahead
  assign record_pick   = promote;
  assign rec_q         = record_data;
  assign rec_started_q = record_started;

  // ==========================================================================
  // Forward
  // ==========================================================================

  logic [              1:0] lane_bank;
  logic [      OutBits-1:0] out_count_q;
  logic                     stage_valid_q;
  logic                     room;
  logic                     forward;
  logic                     closing_q;
  logic                     beat_ready;
  logic                     is_last;
  logic                     read_now;
  logic                     truncate_now;
  logic                     forward_end;
  logic [              1:0] slot;
  logic [PageIndexBits-1:0] read_page;
  logic [BeatCountBits-1:0] beat_q;
  logic [              1:0] slot_q;
  logic [PageIndexBits-1:0] page_q;
  logic                     first_page_q;
  logic [PageIndexBits-1:0] link_q;
  logic                     link_read_q;
  logic                     forward_link;

  assign lane_bank  = cycle + 2'(PHASE);
  assign room       = (32'(out_count_q) + 32'(stage_valid_q)) < OutDepth;
  assign forward    = act_valid_q && !act_cmd_q.discard && rec_started_q && !closing_q;

  assign beat_ready = rec_q.written > beat_q;
  assign is_last    = rec_q.done && !rec_q.no_buffer && (rec_q.written == beat_q + 1'b1);
  assign slot       = (beat_q == '0) ? rec_q.start : slot_q;

  // Pages after the second come from the link read two cycles earlier
  always_comb begin
    if (beat_q == '0) begin
      read_page = rec_q.head;
    end else if (slot == 2'd0) begin
      read_page = first_page_q ? rec_q.second : link_q;
    end else begin
      read_page = page_q;
    end
  end

  assign read_now     = forward && room && beat_ready && (lane_bank == slot);
  assign truncate_now = forward && room && !beat_ready && rec_q.no_buffer;
  assign forward_end  = read_now && is_last;

  assign bank_read    = read_now;
  assign bank         = lane_bank;
  assign bank_addr    = read_page;

  // ==========================================================================
  // Discard
  // ==========================================================================

  // A discarded frame frees its head page at once and hands the rest over to
  // the chain below, so the lane goes on with later frames while they are
  // freed.
  logic discard;
  logic discard_ready;
  logic hand_over;
  logic discard_free;
  logic output_empty;
  logic close_done;
  logic lane_valid_q;
  logic forward_free;
  logic chain_offer;
  logic chain_load;
  logic chain_splice;

  assign discard       = act_valid_q && act_cmd_q.discard && !closing_q;
  assign discard_ready = discard && rec_started_q && rec_q.done;
  assign output_empty  = (out_count_q == '0) && !stage_valid_q && !lane_valid_q;
  assign chain_offer   = discard_ready && (rec_q.written != '0) && (rec_q.head != rec_q.tail);
  assign hand_over     = discard_ready && (!chain_offer || chain_load || chain_splice);
  assign discard_free  = hand_over && (rec_q.written != '0);

  // A discarded or truncated frame is done once its beats have left and the
  // writer has reported its end, so the window never sees lane_done first.
  assign close_done = (hand_over && output_empty) || (closing_q && rec_q.done && output_empty);

  assign act_end = forward_end || close_done;

  // ==========================================================================
  // Frame state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= '0;
      slot_q       <= '0;
      page_q       <= '0;
      first_page_q <= 1'b1;
      link_q       <= '0;
      link_read_q  <= 1'b0;
      closing_q    <= 1'b0;
    end else begin
      // The link store's output is shared with the other lane, so only an
      // answer to this lane's own read is taken.
      link_read_q <= forward_link;
      if (lane_bank == 2'd3 && link_read_q) begin
        link_q <= link_data;
      end

      if (promote) begin
        beat_q       <= '0;
        first_page_q <= 1'b1;
        closing_q    <= 1'b0;
      end else begin
        if (read_now) begin
          beat_q <= beat_q + 1'b1;
          slot_q <= slot + 2'd1;
          page_q <= read_page;
          if (slot == 2'd0 && beat_q != '0) begin
            first_page_q <= 1'b0;
          end
        end
        closing_q <= closing_q ? !close_done : ((hand_over && !close_done) || truncate_now);
      end
    end
  end

  // ==========================================================================
  // Chain of discarded pages
  // ==========================================================================

  // The chain runs from chain_page_q to chain_tail_q over the page links and
  // frees one page per rotation in cycles the lane does not free one. The
  // pages after the head of a frame discarded while the chain runs are
  // spliced behind its tail with one link write, which never meets this
  // lane's link read.
  logic                     chain_busy_q;
  logic [PageIndexBits-1:0] chain_page_q;
  logic [PageIndexBits-1:0] chain_tail_q;
  logic [PageIndexBits-1:0] chain_next_q;
  logic                     chain_armed_q;
  logic                     chain_read_q;
  logic                     chain_last;
  logic                     chain_step;
  logic                     chain_read;

  assign chain_last   = chain_page_q == chain_tail_q;
  assign chain_step   = chain_busy_q && (chain_last || chain_armed_q) && !forward_free
                     && !discard_free;
  assign chain_read   = chain_busy_q && !chain_last && !chain_armed_q && (cycle == ChainReadCycle);
  assign chain_load   = chain_offer && !chain_busy_q;
  assign chain_splice = chain_offer && chain_busy_q && (cycle == ChainSpliceCycle);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_busy_q  <= 1'b0;
      chain_page_q  <= '0;
      chain_tail_q  <= '0;
      chain_next_q  <= '0;
      chain_armed_q <= 1'b0;
      chain_read_q  <= 1'b0;
    end else begin
      chain_read_q <= chain_read;
      if (chain_load) begin
        chain_busy_q  <= 1'b1;
        chain_page_q  <= rec_q.second;
        chain_tail_q  <= rec_q.tail;
        chain_armed_q <= 1'b0;
      end else begin
        if (chain_step) begin
          chain_busy_q  <= !chain_last;
          chain_page_q  <= chain_next_q;
          chain_armed_q <= 1'b0;
        end else if (chain_read_q) begin
          chain_next_q  <= link_data;
          chain_armed_q <= 1'b1;
        end
        if (chain_splice) begin
          chain_tail_q <= rec_q.tail;
        end
      end
    end
  end

  assign link_write      = chain_splice;
  assign link_write_addr = chain_tail_q;
  assign link_write_data = rec_q.second;

  // A page is returned as soon as its last slot has been read, and may be
  // taken and linked again by a writer while the lane waits for room. Its
  // link is therefore read only while the lane still holds it. The read in
  // the cycle before the last slot's read always sees the link, because the
  // writer links a page one cycle after writing its last slot.
  assign forward_link = (lane_bank == 2'd2) && forward && !first_page_q && (slot_q != 2'd0);
  assign link_read    = forward_link || chain_read;
  assign link_addr    = (cycle == ChainReadCycle) ? chain_page_q : page_q;

  // ==========================================================================
  // Page returns and record release
  // ==========================================================================

  assign forward_free = read_now && (slot == 2'd3 || is_last);
  assign free_valid   = forward_free || discard_free || chain_step;

  always_comb begin
    if (forward_free) begin
      free_page = read_page;
    end else if (discard_free) begin
      free_page = rec_q.head;
    end else begin
      free_page = chain_page_q;
    end
  end

  assign record_clear       = forward_end || close_done;
  assign record_clear_index = act_cmd_q.index;

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  // The byte enables are stored as the byte count of a last beat, zero for a
  // full beat, and expanded at the FIFO output
  localparam int unsigned KeepCodeBits = $clog2(KeepBits);

  typedef struct packed {
    logic [BeatBits-1:0]     data;
    logic [KeepCodeBits-1:0] keep_bytes;
    logic                    last;
    logic                    error;
    logic                    to_tx;
    logic                    to_host;
    logic                    first;
    logic                    truncated;
    logic                    frame_end;
    logic [WindowBits-1:0]   index;
  } out_entry_t;

  out_entry_t stage_q;
  logic       stage_zero_q;
  out_entry_t stage;

  always_comb begin
    stage         = '0;
    stage.to_tx   = act_cmd_q.to_tx;
    stage.to_host = act_cmd_q.to_host;
    stage.first   = beat_q == '0;
    stage.index   = act_cmd_q.index;
    if (truncate_now) begin
      stage.last      = 1'b1;
      stage.error     = 1'b1;
      stage.truncated = 1'b1;
    end else begin
      stage.keep_bytes = is_last ? KeepCodeBits'(rec_q.last_bytes) : '0;
      stage.last       = is_last;
      stage.error      = is_last && rec_q.error;
      stage.frame_end  = is_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_zero_q  <= 1'b0;
      stage_q       <= '0;
    end else begin
      stage_valid_q <= read_now || truncate_now;
      stage_zero_q  <= truncate_now;
      if (read_now || truncate_now) begin
        stage_q <= stage;
      end
    end
  end

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  // The head is either a register loaded straight from the read stage or the
  // read register of a register-file store that holds the entries behind
  // it, so an entry shows at the output in the cycle after it arrives, as
  // from flops. out_count_q counts every entry not yet popped, the head
  // included.
  logic       [OutIndexBits-1:0] out_read_q;
  logic       [OutIndexBits-1:0] out_write_q;
  logic       [     OutBits-1:0] out_stored_q;
  logic                          head_valid_q;
  logic                          head_stored_q;
  logic                          head_free;
  logic                          out_read;
  logic                          out_bypass;
  logic                          out_write;
  out_entry_t                    out_push;
  out_entry_t                    bypass_q;
  out_entry_t                    stored_head;
  logic                          out_pop;
  out_entry_t                    out_head;

  always_comb begin
    out_push = stage_q;
    out_push.data = stage_zero_q ? '0 : bank_data;
  end

  assign head_free  = !head_valid_q || out_pop;
  assign out_read   = head_free && (out_stored_q != '0);
  assign out_bypass = head_free && (out_stored_q == '0) && stage_valid_q;
  assign out_write  = stage_valid_q && !out_bypass;
  assign out_head   = head_stored_q ? stored_head : bypass_q;

  vfw_ram_1r1w #(
      .WIDTH      ($bits(out_entry_t)),
      .DEPTH      (OutStoreDepth),
      .FORCE_MACRO(1'b1)
  ) u_out (
      .clk  (clk),
      .read (out_read),
      .raddr(out_read_q),
      .rdata(stored_head),
      .write(out_write),
      .waddr(out_write_q),
      .wdata(out_push)
  );

  always_ff @(posedge clk) begin
    if (out_bypass) begin
      bypass_q <= out_push;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_q    <= '0;
      out_write_q   <= '0;
      out_stored_q  <= '0;
      out_count_q   <= '0;
      head_valid_q  <= 1'b0;
      head_stored_q <= 1'b0;
    end else begin
      if (out_read) begin
        out_read_q <= out_read_q + 1'b1;
      end
      if (out_write) begin
        out_write_q <= out_write_q + 1'b1;
      end
      if (head_free) begin
        head_valid_q  <= out_read || out_bypass;
        head_stored_q <= out_read;
      end
      out_stored_q <= out_stored_q + OutBits'(out_write) - OutBits'(out_read);
      out_count_q  <= out_count_q + OutBits'(stage_valid_q) - OutBits'(out_pop);
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  // The beat leaves from a register, because the store's read data and the
  // byte enable expansion left no margin at the port. The register is not
  // counted in out_count_q, so it adds one entry to those that cover a
  // restart, and every beat reaches the port one cycle later.
  lane_beat_t head_beat;
  lane_beat_t lane_beat_q;
  logic       lane_end_q;
  logic       lane_pop;

  assign lane_pop = lane_valid_q && lane_ready;
  assign out_pop  = head_valid_q && (!lane_valid_q || lane_ready);

  always_comb begin
    head_beat = '0;
    head_beat.beat.data = out_head.data;
    head_beat.beat.keep      = (out_head.keep_bytes == '0) ? '1
        : KeepBits'((32'd1 << out_head.keep_bytes) - 32'd1);
    head_beat.beat.last = out_head.last;
    head_beat.beat.error = out_head.error;
    head_beat.to_tx = out_head.to_tx;
    head_beat.to_host = out_head.to_host;
    head_beat.first = out_head.first;
    head_beat.truncated = out_head.truncated;
    head_beat.index = out_head.index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
    end else if (out_pop) begin
      lane_valid_q <= 1'b1;
    end else if (lane_pop) begin
      lane_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop) begin
      lane_beat_q <= head_beat;
      lane_end_q  <= out_head.frame_end;
    end
  end

  assign lane_valid = lane_valid_q;
  assign lane_beat  = lane_beat_q;

  // ==========================================================================
  // Done
  // ==========================================================================

  always_comb begin
    done_valid = 1'b0;
    done_index = act_cmd_q.index;
    if (lane_pop && lane_end_q) begin
      done_valid = 1'b1;
      done_index = lane_beat_q.index;
    end else if (close_done) begin
      done_valid = 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_q |-> ((32'(out_count_q) < OutDepth) || out_pop))
  else $error("lane output FIFO overflow");

  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_count_q == out_stored_q + OutBits'(head_valid_q))
  else $error("lane output FIFO count apart from its store and head");

  a_out_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_count_q) <= OutDepth)
  else $error("lane output FIFO holds more than its entries");

  a_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_valid && !lane_ready) |=> (lane_valid && $stable(
      lane_beat
  )))
  else $error("lane beat changed while not accepted");

  a_one_done_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((lane_pop && lane_end_q) && close_done))
  else $error("two frames done in one cycle");

  a_truncate_at_page_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      (truncate_now && beat_q != '0) |-> (slot == 2'd0))
  else $error("frame truncated inside a page");

  a_lane_bank :
  assert property (@(posedge clk) disable iff (!rst_n) read_now |-> (bank == cycle + 2'(PHASE)))
  else $error("lane read outside its phase");

  a_free_while_discard :
  assert property (@(posedge clk) disable iff (!rst_n) !(forward_free && discard_free))
  else $error("frame read and discarded in one cycle");

  a_chain_answer_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_read_q |-> !(chain_step || chain_load))
  else $error("chain link answer arrived while the chain moved");

`endif

endmodule
