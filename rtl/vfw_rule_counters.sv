// ============================================================================
// vfw_rule_counters.sv : per-rule packet and byte counters
// ============================================================================

module vfw_rule_counters
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG       = VfwCfgDefault,
    parameter type      fate_t    = vfw_fate_t,
    parameter type      reg_req_t = vfw_reg_req_t,
    parameter type      reg_rsp_t = vfw_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Released frames, one per port per cycle
    input logic  [Ports-1:0] fate_valid,
    input fate_t [Ports-1:0] fate,
    input logic  [Ports-1:0] fate_retired,

    // Counters of a slot taken by a new rule
    input  logic                clear_valid,
    output logic                clear_ready,
    input  logic [RuleBits-1:0] clear_slot,

    // Register window RegRuleCntBase to RegRuleCntLast
    input  logic     reg_valid,
    output logic     reg_ready,
    input  reg_req_t reg_req,
    output logic     reg_rsp_valid,
    output reg_rsp_t reg_rsp,

    output logic half_irq
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // The counters are banked by the low rule bits, so the two ports mostly
  // reach different banks. Each bank makes one read-modify-write per cycle.
  // verilog_format: off
  localparam int unsigned CounterBanks    = 4;
  localparam int unsigned CounterBankBits = $clog2(CounterBanks);
  localparam int unsigned Entries         = CFG.rules / CounterBanks;
  localparam int unsigned IndexBits       = $clog2(Entries);
  localparam int unsigned RuleSlotBits    = CounterBankBits + IndexBits;
  localparam int unsigned PacketBits      = 2;
  localparam int unsigned LengthBits      = FrameLenBits + 1;
  localparam int unsigned CountBits       = 64;
  localparam int unsigned HalfBits        = 32;
  localparam int unsigned ReadBound       = 8;
  localparam int unsigned QueueDepth      = 64;
  localparam int unsigned QueueCountBits  = $clog2(QueueDepth + 2);
  // verilog_format: on

  // Register window
  // verilog_format: off
  localparam logic [15:0] RetiredBlock = RegRuleCntBase;
  localparam logic [15:0] SlotBase     = 16'h4000;
  localparam int unsigned WordSelect   = 2;
  localparam int unsigned BytesSelect  = 3;
  localparam int unsigned SlotLow      = 4;
  // verilog_format: on

  typedef enum logic [1:0] {
    ACCESS_ERROR   = 2'd0,
    ACCESS_HIGH    = 2'd1,
    ACCESS_RETIRED = 2'd2,
    ACCESS_RULE    = 2'd3
  } access_e;

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic [Ports-1:0]                   in_rule_q;
  logic [Ports-1:0]                   in_retired_q;
  logic [Ports-1:0][    RuleBits-1:0] in_slot_q;
  logic [Ports-1:0][FrameLenBits-1:0] in_length_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_rule_q    <= '0;
      in_retired_q <= '0;
      in_slot_q    <= '0;
      in_length_q  <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        in_rule_q[p]    <= fate_valid[p] && !fate_retired[p] && fate[p].rule_valid;
        in_retired_q[p] <= fate_valid[p] && fate_retired[p];
        in_slot_q[p]    <= fate[p].rule;
        in_length_q[p]  <= fate[p].length;
      end
    end
  end

  // ==========================================================================
  // Port queues
  // ==========================================================================

  // A port's update waits in its queue when its bank has no slot for it,
  // and every later update of the port then goes through the queue as well.
  // The head of a non-empty queue is offered in place of the port's frame.
  typedef struct packed {
    logic [RuleBits-1:0]     rule;
    logic [FrameLenBits-1:0] length;
  } update_t;

  logic    [Ports-1:0]                     queue_push;
  logic    [Ports-1:0]                     queue_pop;
  logic    [Ports-1:0]                     queue_head_valid;
  update_t [Ports-1:0]                     queue_head;
  logic    [Ports-1:0][QueueCountBits-1:0] queue_count;
  logic    [Ports-1:0][QueueCountBits-1:0] queue_count_next;
  update_t [Ports-1:0]                     live;
  logic    [Ports-1:0]                     offer_valid;
  update_t [Ports-1:0]                     offer;
  logic    [Ports-1:0]                     taken;
  logic                                    swap_q;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      live[p].rule = in_slot_q[p];
      live[p].length = in_length_q[p];
      offer_valid[p] = queue_head_valid[p] || in_rule_q[p];
      offer[p] = queue_head_valid[p] ? queue_head[p] : live[p];
      queue_pop[p] = queue_head_valid[p] && taken[p];
      queue_push[p] = in_rule_q[p] && (queue_head_valid[p] || !taken[p]);
      queue_count_next[p] = queue_count[p] + QueueCountBits'(queue_push[p]) -
          QueueCountBits'(queue_pop[p]);
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_queue
    vfw_rule_counters_queue #(
        .WIDTH($bits(update_t)),
        .DEPTH(QueueDepth)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (queue_push[p]),
        .push_entry(live[p]),
        .head_valid(queue_head_valid[p]),
        .head_entry(queue_head[p]),
        .pop       (queue_pop[p]),
        .count     (queue_count[p])
    );
  end

  // Alternate which port's new word takes a free slot first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q <= 1'b0;
    end else begin
      swap_q <= !swap_q;
    end
  end

  // ==========================================================================
  // Port merge and bank routing
  // ==========================================================================

  // Both ports on one rule in one cycle become a single update
  logic                                                    same_rule;
  logic [       Ports-1:0]                                 update_valid;
  logic [       Ports-1:0][PacketBits-1:0]                 update_packets;
  logic [       Ports-1:0][LengthBits-1:0]                 update_bytes;
  logic [       Ports-1:0]                                 refused;

  logic [CounterBanks-1:0][     Ports-1:0]                 bank_arrival_valid;
  logic [CounterBanks-1:0][     Ports-1:0][ IndexBits-1:0] bank_arrival_index;
  logic [CounterBanks-1:0][     Ports-1:0][PacketBits-1:0] bank_arrival_packets;
  logic [CounterBanks-1:0][     Ports-1:0][LengthBits-1:0] bank_arrival_bytes;
  logic [CounterBanks-1:0][     Ports-1:0]                 bank_refused;

  assign same_rule = offer_valid[0] && offer_valid[1] && (offer[0].rule == offer[1].rule);

  always_comb begin
    update_valid = offer_valid;
    update_packets[0] = same_rule ? PacketBits'(2) : PacketBits'(1);
    update_packets[1] = PacketBits'(1);
    update_bytes[0]   = LengthBits'(offer[0].length) +
        (same_rule ? LengthBits'(offer[1].length) : LengthBits'(0));
    update_bytes[1] = LengthBits'(offer[1].length);
    if (same_rule) begin
      update_valid[1] = 1'b0;
    end
  end

  always_comb begin
    for (int b = 0; b < CounterBanks; b++) begin
      for (int p = 0; p < Ports; p++) begin
        bank_arrival_valid[b][p] = update_valid[p] &&
            (offer[p].rule[CounterBankBits-1:0] == CounterBankBits'(b));
        bank_arrival_index[b][p] = offer[p].rule[CounterBankBits+:IndexBits];
        bank_arrival_packets[b][p] = update_packets[p];
        bank_arrival_bytes[b][p] = update_bytes[p];
      end
    end
  end

  // A merged update is taken or refused for both ports
  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      refused[p] = 1'b0;
      for (int b = 0; b < CounterBanks; b++) begin
        refused[p] |= bank_refused[b][p];
      end
    end
    taken[0] = offer_valid[0] && !refused[0];
    taken[1] = same_rule ? taken[0] : (offer_valid[1] && !refused[1]);
  end

  // ==========================================================================
  // Retired-rule counters
  // ==========================================================================

  // Flops, added in two 32-bit halves. The true value is the high word plus
  // the pending carry, which a read folds in.
  logic [PacketBits-1:0] retired_packets;
  logic [LengthBits-1:0] retired_bytes;
  logic [  HalfBits-1:0] retired_packets_low_q;
  logic [  HalfBits-1:0] retired_packets_high_q;
  logic                  retired_packets_carry_q;
  logic [  HalfBits-1:0] retired_bytes_low_q;
  logic [  HalfBits-1:0] retired_bytes_high_q;
  logic                  retired_bytes_carry_q;
  logic [    HalfBits:0] retired_packets_sum;
  logic [    HalfBits:0] retired_bytes_sum;

  always_comb begin
    retired_packets = '0;
    retired_bytes   = '0;
    for (int p = 0; p < Ports; p++) begin
      if (in_retired_q[p]) begin
        retired_packets = retired_packets + PacketBits'(1);
        retired_bytes   = retired_bytes + LengthBits'(in_length_q[p]);
      end
    end
  end

  assign retired_packets_sum = {1'b0, retired_packets_low_q} + (HalfBits + 1)'(retired_packets);
  assign retired_bytes_sum   = {1'b0, retired_bytes_low_q} + (HalfBits + 1)'(retired_bytes);

  // Bit 62 is bit 30 of a high word, which moves by its carry
  logic retired_half;

  assign retired_half =
      (retired_packets_carry_q && (retired_packets_high_q[HalfBits-3:0] == '1) &&
       !retired_packets_high_q[HalfBits-2]) ||
      (retired_bytes_carry_q && (retired_bytes_high_q[HalfBits-3:0] == '1) &&
       !retired_bytes_high_q[HalfBits-2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_packets_low_q   <= '0;
      retired_packets_high_q  <= '0;
      retired_packets_carry_q <= 1'b0;
      retired_bytes_low_q     <= '0;
      retired_bytes_high_q    <= '0;
      retired_bytes_carry_q   <= 1'b0;
    end else begin
      retired_packets_low_q   <= retired_packets_sum[HalfBits-1:0];
      retired_packets_carry_q <= retired_packets_sum[HalfBits];
      retired_packets_high_q  <= retired_packets_high_q + HalfBits'(retired_packets_carry_q);
      retired_bytes_low_q     <= retired_bytes_sum[HalfBits-1:0];
      retired_bytes_carry_q   <= retired_bytes_sum[HalfBits];
      retired_bytes_high_q    <= retired_bytes_high_q + HalfBits'(retired_bytes_carry_q);
    end
  end

  // ==========================================================================
  // Register requests
  // ==========================================================================

  logic                       busy_q;
  logic                       request_q;
  access_e                    access_q;
  logic                       bytes_q;
  logic    [RuleSlotBits-1:0] slot_q;
  logic                       read_pending_q;
  logic                       accept;
  access_e                    access;
  logic    [    RuleBits-1:0] access_slot;
  logic    [CounterBanks-1:0] bank_read_issue;

  assign reg_ready = !busy_q;
  assign accept    = reg_valid && reg_ready;

  assign access_slot = reg_req.addr[SlotLow+:RuleBits];

  always_comb begin
    access = ACCESS_ERROR;
    if (!reg_req.write) begin
      if (reg_req.addr[WordSelect]) begin
        if ((reg_req.addr >= RetiredBlock) &&
            (32'(reg_req.addr[15:SlotLow]) < 32'(SlotBase[15:SlotLow]) + CFG.rules)) begin
          access = ACCESS_HIGH;
        end
      end else if (reg_req.addr[15:SlotLow] == RetiredBlock[15:SlotLow]) begin
        access = ACCESS_RETIRED;
      end else if ((reg_req.addr >= SlotBase) && (32'(access_slot) < CFG.rules) &&
                   (reg_req.addr[15:SlotLow+RuleBits] == SlotBase[15:SlotLow+RuleBits])) begin
        access = ACCESS_RULE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= 1'b0;
      request_q      <= 1'b0;
      access_q       <= ACCESS_ERROR;
      bytes_q        <= 1'b0;
      slot_q         <= '0;
      read_pending_q <= 1'b0;
    end else begin
      request_q <= accept;
      if (accept) begin
        busy_q         <= 1'b1;
        access_q       <= access;
        bytes_q        <= reg_req.addr[BytesSelect];
        slot_q         <= RuleSlotBits'(access_slot);
        read_pending_q <= (access == ACCESS_RULE);
      end else begin
        if (|bank_read_issue) begin
          read_pending_q <= 1'b0;
        end
        if (reg_rsp_valid) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // A read waits until the updates queued before its request have left the
  // queues, because it must count them
  logic [Ports-1:0][QueueCountBits-1:0] ahead_q;
  logic                                 read_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (accept) begin
          ahead_q[p] <= queue_count_next[p];
        end else if (queue_pop[p] && (ahead_q[p] != '0)) begin
          ahead_q[p] <= ahead_q[p] - QueueCountBits'(1);
        end
      end
    end
  end

  assign read_clear = (ahead_q == '0);

  // ==========================================================================
  // Loader clears
  // ==========================================================================

  // A clear is issued in the cycle after its handshake, ahead of everything
  // else in its bank, so updates presented up to the handshake cycle are
  // lost and later ones are counted. Clears are refused while a read waits
  // and in the cycle after a clear, so neither reads nor pending updates
  // starve. They are also refused while an update is queued, or while a
  // bank is short of the slots that would keep this cycle's updates out of
  // the queues, because a queued update of the slot would outlive the clear.
  logic                    banks_ready;
  logic [CounterBanks-1:0] bank_roomy;
  logic                    clear_q;
  logic [RuleSlotBits-1:0] clear_slot_q;

  assign clear_ready = banks_ready && !read_pending_q && !clear_q && (queue_head_valid == '0) &&
      (&bank_roomy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q      <= 1'b0;
      clear_slot_q <= '0;
    end else begin
      clear_q      <= clear_valid && clear_ready;
      clear_slot_q <= RuleSlotBits'(clear_slot);
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic [CounterBanks-1:0]                bank_ready;
  logic [CounterBanks-1:0]                bank_done;
  logic [CounterBanks-1:0][CountBits-1:0] bank_done_packets;
  logic [CounterBanks-1:0][CountBits-1:0] bank_done_bytes;
  logic [CounterBanks-1:0]                bank_half;

  for (genvar b = 0; b < CounterBanks; b++) begin : g_bank

    logic here_clear;
    logic here_read;

    assign here_clear = clear_q && (clear_slot_q[CounterBankBits-1:0] == CounterBankBits'(b));
    assign here_read  = read_pending_q && read_clear &&
        (slot_q[CounterBankBits-1:0] == CounterBankBits'(b));

    vfw_rule_counters_bank #(
        .ENTRIES         (Entries),
        .ARRIVALS        (Ports),
        .ARRIVAL_PKT_BITS(PacketBits),
        .ARRIVAL_LEN_BITS(LengthBits)
    ) u_bank (
        .clk            (clk),
        .rst_n          (rst_n),
        .arrival_valid  (bank_arrival_valid[b]),
        .arrival_index  (bank_arrival_index[b]),
        .arrival_packets(bank_arrival_packets[b]),
        .arrival_bytes  (bank_arrival_bytes[b]),
        .arrival_swap   (swap_q),
        .arrival_refused(bank_refused[b]),
        .clear_valid    (here_clear),
        .clear_index    (clear_slot_q[CounterBankBits+:IndexBits]),
        .read_valid     (here_read),
        .read_index     (slot_q[CounterBankBits+:IndexBits]),
        .read_issue     (bank_read_issue[b]),
        .done_valid     (bank_done[b]),
        .done_packets   (bank_done_packets[b]),
        .done_bytes     (bank_done_bytes[b]),
        .half           (bank_half[b]),
        .roomy          (bank_roomy[b]),
        .ready          (bank_ready[b])
    );

  end

  assign banks_ready = &bank_ready;

  // ==========================================================================
  // Responses and snapshot
  // ==========================================================================

  logic                     half_irq_q;
  logic                     answer;
  logic     [CountBits-1:0] answer_count;
  logic     [ HalfBits-1:0] snapshot_q;
  logic                     rsp_valid_q;
  reg_rsp_t                 rsp_q;

  always_comb begin
    answer       = 1'b0;
    answer_count = '0;
    if (request_q && (access_q != ACCESS_RULE)) begin
      answer = 1'b1;
      if (bytes_q) begin
        answer_count = {
          retired_bytes_high_q + HalfBits'(retired_bytes_carry_q), retired_bytes_low_q
        };
      end else begin
        answer_count = {
          retired_packets_high_q + HalfBits'(retired_packets_carry_q), retired_packets_low_q
        };
      end
    end
    for (int b = 0; b < CounterBanks; b++) begin
      if (bank_done[b]) begin
        answer       = 1'b1;
        answer_count = bytes_q ? bank_done_bytes[b] : bank_done_packets[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
      snapshot_q  <= '0;
    end else begin
      rsp_valid_q <= answer;
      if (answer) begin
        rsp_q.error <= 1'b0;
        case (access_q)
          ACCESS_ERROR: begin
            rsp_q.data  <= '0;
            rsp_q.error <= 1'b1;
          end
          ACCESS_HIGH: begin
            rsp_q.data <= snapshot_q;
          end
          default: begin
            rsp_q.data <= answer_count[HalfBits-1:0];
            snapshot_q <= answer_count[CountBits-1:HalfBits];
          end
        endcase
      end
    end
  end

  assign reg_rsp_valid = rsp_valid_q;
  assign reg_rsp       = rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_irq_q <= 1'b0;
    end else begin
      half_irq_q <= (|bank_half) || retired_half;
    end
  end

  assign half_irq = half_irq_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_reg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_valid && !reg_ready) |=> (reg_valid && $stable(
      reg_req
  )))
  else $error("register request dropped or changed before it was taken");

  a_clear_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clear_valid && !clear_ready) |=> (clear_valid && $stable(
      clear_slot
  )))
  else $error("clear request dropped or changed before it was taken");

  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_valid |-> busy_q)
  else $error("register response without a request");

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {bank_done, request_q && (access_q != ACCESS_RULE)}
  ))
  else $error("two register answers in one cycle");

  a_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (accept && banks_ready && (queue_count_next == '0)) |-> ##[1:ReadBound] reg_rsp_valid)
  else $error("register read not answered within %0d cycles", ReadBound);

  a_clear_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      (clear_valid && clear_ready) |-> (queue_push == '0))
  else $error("rule counter update queued in the cycle a clear was taken");

  a_queued_read_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_pending_q && read_clear && banks_ready) |-> ##[0:4] (|bank_read_issue))
  else $error("rule counter read not issued once the queues ahead of it drained");

  a_rule_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fate_valid[0] && fate[0].rule_valid && !fate_retired[0]) |-> (32'(fate[0].rule) < CFG.rules))
  else $error("port 0 rule slot beyond the configured rules");

  a_rule_in_range_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fate_valid[1] && fate[1].rule_valid && !fate_retired[1]) |-> (32'(fate[1].rule) < CFG.rules))
  else $error("port 1 rule slot beyond the configured rules");

  a_clear_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> (32'(clear_slot) < CFG.rules))
  else $error("clear slot beyond the configured rules");

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fate_valid, clear_valid, reg_valid}
  ))
  else $error("rule counter strobe unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
