// ============================================================================
// vfw_csr_lookup.sv : lookup path and event control registers
// ============================================================================

module vfw_csr_lookup
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG = VfwCfgFull
) (
    input logic clk,
    input logic rst_n,

    // Write performed by the slave, and the address of the current read
    input  logic                      write,
    input  logic [  AxilAddrBits-1:2] write_addr,
    input  logic [  AxilDataBits-1:0] write_data,
    input  logic [AxilDataBits/8-1:0] write_strb,
    output logic                      write_hit,
    output logic                      write_refused,
    input  logic [  AxilAddrBits-1:2] read_addr,
    output logic                      read_hit,
    output logic [  AxilDataBits-1:0] read_value,

    input logic [15:0] occupancy,
    input logic        table_empty,
    input logic [31:0] event_drops,

    output logic [ 3:0][31:0] hash_key,
    output logic [ 7:0][15:0] timeout,
    output logic [15:0]       evict_idle,
    output logic [15:0]       random_limit,
    output logic [ 5:0]       miss_cap,
    output logic [15:0][15:0] token_rate,
    output logic [15:0][15:0] token_burst,
    output logic [ 3:0]       event_enable
);

  // verilog_format: off
  localparam int unsigned HashKeys = 4;
  localparam int unsigned Timeouts = 8;
  localparam int unsigned Buckets  = Zones;

  localparam logic [HashKeys-1:0][31:0] HashKeyReset = {
    32'hC2B2_AE35, 32'h85EB_CA6B, 32'h7F4A_7C15, 32'h9E37_79B9
  };
  localparam logic [Timeouts-1:0][15:0] TimeoutReset = {
    16'd300, 16'd30, 16'd180, 16'd30, 16'd10, 16'd60, 16'd3600, 16'd5
  };
  localparam logic [15:0] EvictIdleReset   = 16'd10;
  localparam logic [15:0] RandomLimitReset = 16'(CFG.buckets * Ways * 3 / 4);
  localparam logic [5:0]  MissCapReset     = 6'(CFG.miss_cap);
  localparam logic [3:0]  EventMaskReset   = 4'hE;
  localparam logic [15:0] TokenReset       = 16'hFFFF;
  // verilog_format: on

  typedef enum logic [3:0] {
    REG_NONE,
    REG_OCCUPANCY,
    REG_HASH_KEY,
    REG_TIMEOUT,
    REG_EVICT_IDLE,
    REG_RANDOM_LIMIT,
    REG_MISS_CAP,
    REG_EVENT_MASK,
    REG_EVENT_DROPS,
    REG_TOKEN_RATE,
    REG_TOKEN_BURST
  } vfw_csr_lookup_e;

  function automatic vfw_csr_lookup_e decode(logic [AxilAddrBits-1:2] addr);
    logic [AxilAddrBits-1:0] word;
    word = {addr, 2'b00};
    if (word == RegOccupancy) return REG_OCCUPANCY;
    if (word >= RegHashKeyBase && word < RegHashKeyBase + AxilAddrBits'(4 * HashKeys)) begin
      return REG_HASH_KEY;
    end
    if (word >= RegTimeoutBase && word < RegTimeoutBase + AxilAddrBits'(4 * Timeouts)) begin
      return REG_TIMEOUT;
    end
    if (word == RegEvictIdle) return REG_EVICT_IDLE;
    if (word == RegRandomLimit) return REG_RANDOM_LIMIT;
    if (word == RegMissCap) return REG_MISS_CAP;
    if (word == RegEventMask) return REG_EVENT_MASK;
    if (word == RegEventDrops) return REG_EVENT_DROPS;
    if (word >= RegTokenRate && word < RegTokenRate + AxilAddrBits'(4 * Buckets)) begin
      return REG_TOKEN_RATE;
    end
    if (word >= RegTokenBurst && word < RegTokenBurst + AxilAddrBits'(4 * Buckets)) begin
      return REG_TOKEN_BURST;
    end
    return REG_NONE;
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic [HashKeys-1:0][31:0] hash_key_q;
  logic [Timeouts-1:0][15:0] timeout_q;
  logic [        15:0]       evict_idle_q;
  logic [        15:0]       random_limit_q;
  logic [         5:0]       miss_cap_q;
  logic [         3:0]       event_mask_q;
  logic [ Buckets-1:0][15:0] token_rate_q;
  logic [ Buckets-1:0][15:0] token_burst_q;

  function automatic logic [31:0] view(vfw_csr_lookup_e kind, logic [3:0] entry);
    unique case (kind)
      REG_OCCUPANCY:    return 32'(occupancy);
      REG_HASH_KEY:     return hash_key_q[entry[1:0]];
      REG_TIMEOUT:      return 32'(timeout_q[entry[2:0]]);
      REG_EVICT_IDLE:   return 32'(evict_idle_q);
      REG_RANDOM_LIMIT: return 32'(random_limit_q);
      REG_MISS_CAP:     return 32'(miss_cap_q);
      REG_EVENT_MASK:   return 32'(event_mask_q);
      REG_EVENT_DROPS:  return event_drops;
      REG_TOKEN_RATE:   return 32'(token_rate_q[entry]);
      REG_TOKEN_BURST:  return 32'(token_burst_q[entry]);
      default:          return '0;
    endcase
  endfunction

  vfw_csr_lookup_e       write_kind;
  vfw_csr_lookup_e       read_kind;
  logic            [3:0] write_entry;

  assign write_kind  = decode(write_addr);
  assign read_kind   = decode(read_addr);
  assign write_entry = write_addr[5:2];
  assign write_hit   = write_kind != REG_NONE;
  assign read_hit    = read_kind != REG_NONE;
  always_comb read_value = view(read_kind, read_addr[5:2]);

  // The hash keys may change only while no entry was placed with them
  assign write_refused = (write_kind == REG_HASH_KEY) && !table_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_key_q     <= HashKeyReset;
      timeout_q      <= TimeoutReset;
      evict_idle_q   <= EvictIdleReset;
      random_limit_q <= RandomLimitReset;
      miss_cap_q     <= MissCapReset;
      event_mask_q   <= EventMaskReset;
      token_rate_q   <= {Buckets{TokenReset}};
      token_burst_q  <= {Buckets{TokenReset}};
    end else if (write) begin
      // Each byte lane with its strobe set is written on its own, so no
      // register is read back for the write
      for (int lane = 0; lane < 4; lane++) begin
        if (write_strb[lane]) begin
          if (write_kind == REG_HASH_KEY && table_empty) begin
            hash_key_q[write_entry[1:0]][lane*8+:8] <= write_data[lane*8+:8];
          end
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (write_strb[lane]) begin
          unique case (write_kind)
            REG_TIMEOUT:      timeout_q[write_entry[2:0]][lane*8+:8] <= write_data[lane*8+:8];
            REG_EVICT_IDLE:   evict_idle_q[lane*8+:8] <= write_data[lane*8+:8];
            REG_RANDOM_LIMIT: random_limit_q[lane*8+:8] <= write_data[lane*8+:8];
            REG_TOKEN_RATE:   token_rate_q[write_entry][lane*8+:8] <= write_data[lane*8+:8];
            REG_TOKEN_BURST:  token_burst_q[write_entry][lane*8+:8] <= write_data[lane*8+:8];
            default: begin
            end
          endcase
        end
      end
      if (write_strb[0]) begin
        if (write_kind == REG_MISS_CAP && write_data[5:0] != '0) begin
          miss_cap_q <= write_data[5:0];
        end
        if (write_kind == REG_EVENT_MASK) begin
          event_mask_q <= write_data[3:0];
        end
      end
    end
  end

  assign hash_key     = hash_key_q;
  assign timeout      = timeout_q;
  assign evict_idle   = evict_idle_q;
  assign random_limit = random_limit_q;
  assign miss_cap     = miss_cap_q;
  assign event_enable = event_mask_q;
  assign token_rate   = token_rate_q;
  assign token_burst  = token_burst_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_miss_cap_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) miss_cap != '0)
  else $error("miss cap of zero");

  a_key_kept_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) write && write_refused |=> $stable(hash_key))
  else $error("hash key changed while the table holds entries");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
