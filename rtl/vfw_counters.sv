// ============================================================================
// vfw_counters.sv : per-port frame, byte and drop counters
// ============================================================================

module vfw_counters
  import vfw_pkg::*;
#(
    // Counter layout does not depend on the configuration
    /* verilator lint_off UNUSEDPARAM */
    parameter vfw_cfg_t CFG    = VfwCfgFull,
    /* verilator lint_on UNUSEDPARAM */
    parameter type      fate_t = vfw_fate_t,
    parameter type      eof_t  = vfw_eof_t
) (
    input logic clk,
    input logic rst_n,

    input logic  [Ports-1:0] fate_valid,
    input fate_t [Ports-1:0] fate,
    input logic  [Ports-1:0] window_full,
    input logic  [Ports-1:0] eof_valid,
    input eof_t  [Ports-1:0] eof,
    input logic  [Ports-1:0] host_cut,

    input  logic        rd_req,
    input  logic        rd_port,
    input  logic [ 4:0] rd_index,
    output logic        rd_valid,
    output logic [63:0] rd_data,

    output logic half_irq
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned Entries = Ports * CntPerPort;
  localparam int unsigned EntryBits = $clog2(Entries);
  localparam int unsigned IndexBits = $clog2(CntPerPort);
  localparam int unsigned CountBits = 64;
  localparam int unsigned HalfBits = CountBits / 2;
  localparam int unsigned HalfFlagBit = 62;

  // Pending increments drain into the RAM once per walk. A walk takes at most
  // 128 cycles while reads are served, so 9 bits hold two frames a cycle and
  // 22 bits hold a 16,383-byte frame every cycle.
  localparam int unsigned FrameDeltaBits = 9;
  localparam int unsigned ByteDeltaBits = 22;

  // The 4,096-bit array would stay in flops by size, but the register-file
  // macro is far smaller than 4,096 flops.
  localparam bit CounterRamMacro = 1'b1;

  // ==========================================================================
  // Increments
  // ==========================================================================

  logic [Ports-1:0][CntPerPort-1:0][ByteDeltaBits-1:0] increment;

  always_comb begin
    increment = '0;
    for (int p = 0; p < Ports; p++) begin
      if (fate_valid[p]) begin
        if (fate[p].dropped) begin
          if (fate[p].reason != DROP_NONE) begin
            increment[p][fate[p].reason] = ByteDeltaBits'(1);
          end
        end else if (fate[p].to_tx) begin
          increment[p][CntTxFrames] = ByteDeltaBits'(1);
          increment[p][CntTxBytes]  = ByteDeltaBits'(fate[p].length);
        end

        // Every copy due counts, also one ended by a tail drop
        if (fate[p].to_host) begin
          increment[p][CntHostFrames] = ByteDeltaBits'(1);
        end
      end

      // A refused frame can meet a dropped frame of the same reason
      if (window_full[p]) begin
        increment[p][DROP_WINDOW_FULL] = increment[p][DROP_WINDOW_FULL] + ByteDeltaBits'(1);
      end

      if (eof_valid[p]) begin
        increment[p][CntRxFrames] = ByteDeltaBits'(1);
        increment[p][CntRxBytes]  = ByteDeltaBits'(eof[p].length);
      end

      if (host_cut[p]) begin
        increment[p][CntHostCut] = ByteDeltaBits'(1);
      end
    end
  end

  // ==========================================================================
  // Slot arbitration
  // ==========================================================================

  // One counter is visited per slot. The walker visits every entry in turn
  // and the first pass after reset writes zeros. A read takes the slot ahead
  // of the walker, which cannot starve because only one read is outstanding.
  logic                                clearing_q;
  logic [EntryBits-1:0]                walk_index_q;
  logic                                read_pending_q;
  logic [EntryBits-1:0]                read_addr_q;

  logic                                p1_valid_q;
  logic [EntryBits-1:0]                p1_addr_q;
  logic                                p2_valid_q;
  logic [EntryBits-1:0]                p2_addr_q;

  logic                                walk_ok;
  logic                                read_ok;
  logic                                take_read;
  logic                                take_walk;
  logic                                slot_take;
  logic [EntryBits-1:0]                slot_addr;

  logic [          1:0]                stage_valid;
  logic [          1:0][EntryBits-1:0] stage_addrs;

  // A counter in the pipeline has not been written back yet
  function automatic logic in_flight(logic [EntryBits-1:0] addr, logic [1:0] valid,
                                     logic [1:0][EntryBits-1:0] addrs);
    logic hit;
    hit = 1'b0;
    for (int stage = 0; stage < 2; stage++) begin
      hit |= valid[stage] && (addrs[stage] == addr);
    end
    return hit;
  endfunction

  assign stage_valid = {p2_valid_q, p1_valid_q};
  assign stage_addrs = {p2_addr_q, p1_addr_q};

  assign walk_ok = !in_flight(walk_index_q, stage_valid, stage_addrs);
  assign read_ok = read_pending_q && !clearing_q && !in_flight(
      read_addr_q, stage_valid, stage_addrs
  );
  assign take_read = read_ok;
  assign take_walk = !take_read && walk_ok;
  assign slot_take = take_read || take_walk;
  assign slot_addr = take_read ? read_addr_q : walk_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q     <= 1'b1;
      walk_index_q   <= '0;
      read_pending_q <= 1'b0;
      read_addr_q    <= '0;
    end else begin
      if (take_walk) begin
        walk_index_q <= walk_index_q + EntryBits'(1);
        if (walk_index_q == EntryBits'(Entries - 1)) begin
          clearing_q <= 1'b0;
        end
      end

      if (rd_req) begin
        read_pending_q <= 1'b1;
        read_addr_q    <= {rd_port, IndexBits'(rd_index)};
      end else if (take_read) begin
        read_pending_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Pending increments
  // ==========================================================================

  logic [Ports-1:0][CntPerPort-1:0][ByteDeltaBits-1:0] delta_value;

  for (genvar p = 0; p < Ports; p++) begin : g_port
    for (genvar k = 0; k < CntPerPort; k++) begin : g_counter

      localparam bit Used = (k >= DROP_WINDOW_FULL) && (k <= CntHostCut);
      localparam bit Bytes = (k == CntRxBytes) || (k == CntTxBytes);
      localparam int unsigned DeltaBits = Bytes ? ByteDeltaBits : FrameDeltaBits;
      localparam logic [EntryBits-1:0] Entry = EntryBits'(p * CntPerPort + k);

      if (Used) begin : g_used

        logic                 visit;
        logic [DeltaBits-1:0] delta_q;
        logic [DeltaBits-1:0] delta_sum;

        assign visit     = slot_take && (slot_addr == Entry);
        assign delta_sum = (visit ? '0 : delta_q) + DeltaBits'(increment[p][k]);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            delta_q <= '0;
          end else begin
            delta_q <= delta_sum;
          end
        end

        assign delta_value[p][k] = ByteDeltaBits'(delta_q);

`ifndef SYNTHESIS
        logic [DeltaBits:0] delta_wide;

        assign delta_wide = (visit ? '0 : {1'b0, delta_q}) + (DeltaBits + 1)'(increment[p][k]);

        /* verilator lint_off SYNCASYNCNET */
        a_no_lost_increment :
        assert property (@(posedge clk) disable iff (!rst_n) !delta_wide[DeltaBits])
        else $error("pending increment overflow on port %0d counter %0d", p, k);
        /* verilator lint_on SYNCASYNCNET */
`endif

      end else begin : g_unused
        assign delta_value[p][k] = '0;
      end

    end
  end

  // ==========================================================================
  // Read-modify-write pipeline
  // ==========================================================================

  logic                     p1_read_q;
  logic                     p1_clear_q;
  logic [ByteDeltaBits-1:0] p1_delta_q;

  logic                     p2_read_q;
  logic [     HalfBits-1:0] p2_low_q;
  logic                     p2_carry_q;
  logic [     HalfBits-1:0] p2_high_q;

  logic [    CountBits-1:0] ram_rdata;
  logic [    CountBits-1:0] old_count;
  logic [       HalfBits:0] low_sum;
  logic [     HalfBits-1:0] new_high;
  logic [    CountBits-1:0] new_count;

  logic                     half_irq_q;

  // The clearing pass writes the pending count over whatever the RAM holds
  vfw_ram_1r1w #(
      .WIDTH      (CountBits),
      .DEPTH      (Entries),
      .FORCE_MACRO(CounterRamMacro)
  ) u_ram (
      .clk  (clk),
      .read (slot_take && !clearing_q),
      .raddr(slot_addr),
      .rdata(ram_rdata),
      .write(p2_valid_q),
      .waddr(p2_addr_q),
      .wdata(new_count)
  );

  // Split add, low half from the read data, then carry into the high half
  assign old_count = p1_clear_q ? '0 : ram_rdata;
  assign low_sum   = {1'b0, old_count[HalfBits-1:0]} + (HalfBits + 1)'(p1_delta_q);
  assign new_high  = p2_high_q + HalfBits'(p2_carry_q);
  assign new_count = {new_high, p2_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_addr_q  <= '0;
      p2_valid_q <= 1'b0;
      p2_addr_q  <= '0;
      p1_read_q  <= 1'b0;
      p2_read_q  <= 1'b0;
      half_irq_q <= 1'b0;
    end else begin
      p1_valid_q <= slot_take;
      p1_addr_q <= slot_addr;
      p1_read_q <= take_read;

      p2_valid_q <= p1_valid_q;
      p2_addr_q <= p1_addr_q;
      p2_read_q <= p1_read_q;

      half_irq_q <= p2_valid_q && new_high[HalfFlagBit-HalfBits] &&
          !p2_high_q[HalfFlagBit-HalfBits];
    end
  end

  // Data stages
  always_ff @(posedge clk) begin
    p1_clear_q <= clearing_q;
    p1_delta_q <= delta_value[slot_addr[EntryBits-1]][slot_addr[IndexBits-1:0]];

    p2_low_q   <= low_sum[HalfBits-1:0];
    p2_carry_q <= low_sum[HalfBits];
    p2_high_q  <= old_count[CountBits-1:HalfBits];
  end

  // The answer is the word being written back, taken by the slave at once
  assign rd_valid = p2_valid_q && p2_read_q;
  assign rd_data  = new_count;
  assign half_irq = half_irq_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  logic read_busy;

  assign read_busy = read_pending_q || (p1_valid_q && p1_read_q) || (p2_valid_q && p2_read_q);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> !read_busy)
  else $error("counter read requested while one is outstanding");

  a_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> !$isunknown({rd_port, rd_index}))
  else $error("counter read address unknown");

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fate_valid, window_full, eof_valid, host_cut, rd_req}
  ))
  else $error("counter strobe unknown");

  a_no_write_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_take && !clearing_q && p2_valid_q) |-> (slot_addr != p2_addr_q))
  else $error("counter read meets its own write-back");

  // Reads are answered within the clearing pass and one pipeline pass
  int unsigned read_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait <= 0;
    end else if (rd_valid) begin
      read_wait <= 0;
    end else if (read_busy) begin
      read_wait <= read_wait + 1;
    end
  end

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) read_wait < Entries + 16)
  else $error("counter read not answered");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
