// ============================================================================
// vfw_parser_desc.sv : parser descriptor stage
// ============================================================================

module vfw_parser_desc
  import vfw_pkg::*;
  import vfw_parser_pkg::*;
#(
    parameter type info_t  = vfw_parse_info_t,
    parameter type fixed_t = vfw_parse_fixed_t,
    parameter type desc_t  = vfw_desc_t
) (
    input logic clk,

    input logic               load,
    // The final age reads only some of the fields carried by every age
    /* verilator lint_off UNUSEDSIGNAL */
    input info_t              last,
    /* verilator lint_on UNUSEDSIGNAL */
    input fixed_t             fixed,
    input logic   [15:0][7:0] head_late,
    input logic               option_found,
    input logic   [ 6:0]      option_position,
    input logic   [ 3:0]      option_value,

    output desc_t desc
);

  // ==========================================================================
  // Status and ports
  // ==========================================================================

  vfw_parse_status_e status;
  logic              status_ok;
  logic              l4_valid;
  logic              tcp_valid;
  logic              scale_valid;

  assign status_ok = !last.nonip && !last.malformed && !last.too_deep;
  assign l4_valid  = status_ok && last.parse_l4;
  assign tcp_valid = l4_valid && last.tcp;

  always_comb begin
    if (last.nonip) begin
      status = PARSE_NON_IP;
    end else if (last.malformed) begin
      status = PARSE_MALFORMED;
    end else if (last.too_deep) begin
      status = PARSE_TOO_DEEP;
    end else begin
      status = PARSE_OK;
    end
  end

  assign scale_valid = tcp_valid && head_late[13][TcpSyn] && option_found
                    && ((9'(option_position) + 9'd3) <= last.option_end);

  // ICMP carries the echo identifier where a transport header has its port
  logic [L4PortBits-1:0] dst_port;

  always_comb begin
    dst_port = '0;
    if (l4_valid && (last.tcp || (last.protocol == ProtoUdp))) begin
      dst_port = {head_late[2], head_late[3]};
    end else if (l4_valid && last.icmp_echo) begin
      dst_port = {head_late[4], head_late[5]};
    end
  end

  // ==========================================================================
  // Descriptor registers
  // ==========================================================================

  vfw_parse_status_e                    status_q;
  logic              [             7:0] protocol_q;
  logic                                 l4_valid_q;
  logic              [  L4PortBits-1:0] src_port_q;
  logic              [  L4PortBits-1:0] dst_port_q;
  logic              [             7:0] tcp_flags_q;
  logic              [            31:0] seq_q;
  logic              [            31:0] ack_q;
  logic              [            15:0] window_q;
  logic                                 wscale_valid_q;
  logic              [             3:0] wscale_q;
  logic              [FrameLenBits-1:0] payload_len_q;
  vfw_frag_e                            frag_q;

  always_ff @(posedge clk) begin
    if (load) begin
      status_q       <= status;
      protocol_q     <= status_ok ? last.protocol : '0;
      l4_valid_q     <= l4_valid;
      src_port_q     <= l4_valid ? {head_late[0], head_late[1]} : '0;
      dst_port_q     <= dst_port;
      tcp_flags_q    <= tcp_valid ? head_late[13] : '0;
      seq_q          <= tcp_valid ? {head_late[4], head_late[5], head_late[6], head_late[7]} : '0;
      ack_q          <= tcp_valid ? {head_late[8], head_late[9], head_late[10], head_late[11]} : '0;
      window_q       <= tcp_valid ? {head_late[14], head_late[15]} : '0;
      wscale_valid_q <= scale_valid;
      wscale_q       <= scale_valid ? option_value : '0;
      payload_len_q  <= status_ok ? last.payload_len : '0;
      frag_q         <= status_ok ? last.frag : FRAG_NONE;
    end
  end

  vfw_desc_t descriptor;

  always_comb begin
    descriptor              = '0;
    descriptor.handle       = fixed.early.handle;
    descriptor.status       = status_q;
    descriptor.zone         = fixed.early.zone;
    descriptor.vlan_outer   = fixed.early.vlan_outer;
    descriptor.vlan_inner   = fixed.early.vlan_inner;
    descriptor.ipv6         = fixed.early.ipv6;
    descriptor.src_addr     = fixed.src_addr;
    descriptor.dst_addr     = fixed.dst_addr;
    descriptor.protocol     = protocol_q;
    descriptor.l4_valid     = l4_valid_q;
    descriptor.src_port     = src_port_q;
    descriptor.dst_port     = dst_port_q;
    descriptor.tcp_flags    = tcp_flags_q;
    descriptor.seq          = seq_q;
    descriptor.ack          = ack_q;
    descriptor.window       = window_q;
    descriptor.wscale_valid = wscale_valid_q;
    descriptor.wscale       = wscale_q;
    descriptor.payload_len  = payload_len_q;
    descriptor.frag         = frag_q;
  end

  // Not needed: the late copy of the TCP data offset
  logic unused_bits;

  assign unused_bits = ^head_late[12];
  assign desc        = descriptor;

endmodule
