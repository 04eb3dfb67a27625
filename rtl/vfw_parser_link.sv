// ============================================================================
// vfw_parser_link.sv : parser link layer and zone lookup
// ============================================================================

module vfw_parser_link
  import vfw_pkg::*;
#(
    parameter int unsigned HeadFirst = 14,
    parameter int unsigned HeadBytes = 18
) (
    input logic clk,

    input logic                               start,
    input logic                               beat_ends,
    input logic          [BeatBytes-1:0][7:0] beat_bytes,
    input logic          [          5:0]      beat_count,
    input vfw_handle_t                        rx_handle,
    input vfw_zone_map_t                      zone_map,

    output vfw_handle_t                      handle,
    output vfw_vlan_t                        vlan_outer,
    output vfw_vlan_t                        vlan_inner,
    output logic                             ipv4,
    output logic                             ipv6,
    output logic        [          1:0]      offset_select,
    output logic        [HeadBytes-1:0][7:0] head_bytes,
    output logic                             length_known,
    output logic        [          7:0]      frame_length,
    output logic        [ ZoneBits-1:0]      zone
);

  // ==========================================================================
  // Age 0: tags and network type
  // ==========================================================================

  localparam logic [15:0] EtherTag = 16'h8100;
  localparam logic [15:0] EtherServiceTag = 16'h88A8;
  localparam logic [15:0] EtherIpv4 = 16'h0800;
  localparam logic [15:0] EtherIpv6 = 16'h86DD;

  function automatic logic is_tag(logic [15:0] ether_type);
    return (ether_type == EtherTag) || (ether_type == EtherServiceTag);
  endfunction

  logic [15:0] ether_type [3];
  logic [15:0] tag_control[2];
  logic        outer_tag;
  logic        inner_tag;
  logic [15:0] l3_type;

  always_comb begin
    for (int t = 0; t < 3; t++) begin
      ether_type[t] = {beat_bytes[12+4*t], beat_bytes[13+4*t]};
    end
    for (int t = 0; t < 2; t++) begin
      tag_control[t] = {beat_bytes[14+4*t], beat_bytes[15+4*t]};
    end
  end

  assign outer_tag = is_tag(ether_type[0]);
  assign inner_tag = outer_tag && is_tag(ether_type[1]);
  assign l3_type   = inner_tag ? ether_type[2] : (outer_tag ? ether_type[1] : ether_type[0]);

  vfw_handle_t                      handle_q;
  vfw_vlan_t                        vlan_outer_q;
  vfw_vlan_t                        vlan_inner_q;
  logic                             ipv4_q;
  logic                             ipv6_q;
  logic        [          1:0]      offset_select_q;
  logic        [HeadBytes-1:0][7:0] head_bytes_q;
  logic                             length_known_q;
  logic        [          7:0]      frame_length_q;

  always_ff @(posedge clk) begin
    if (start) begin
      handle_q        <= rx_handle;
      vlan_outer_q    <= '{valid: outer_tag, vid: outer_tag ? tag_control[0][11:0] : '0};
      vlan_inner_q    <= '{valid: inner_tag, vid: inner_tag ? tag_control[1][11:0] : '0};
      ipv4_q          <= (l3_type == EtherIpv4) && !(inner_tag && is_tag(ether_type[2]));
      ipv6_q          <= (l3_type == EtherIpv6) && !(inner_tag && is_tag(ether_type[2]));
      offset_select_q <= {inner_tag, outer_tag && !inner_tag};
      head_bytes_q    <= beat_bytes[HeadFirst+:HeadBytes];
      length_known_q  <= beat_ends;
      frame_length_q  <= {2'b00, beat_count};
    end
  end

  assign handle        = handle_q;
  assign vlan_outer    = vlan_outer_q;
  assign vlan_inner    = vlan_inner_q;
  assign ipv4          = ipv4_q;
  assign ipv6          = ipv6_q;
  assign offset_select = offset_select_q;
  assign head_bytes    = head_bytes_q;
  assign length_known  = length_known_q;
  assign frame_length  = frame_length_q;

  // ==========================================================================
  // Age 1: zone
  // ==========================================================================

  // Zone of a tagged frame from its lowest matching map entry
  logic [VlanMapEntries-1:0] zone_match;
  logic [VlanMapEntries-1:0] zone_first;
  logic [      ZoneBits-1:0] zone_hit;

  always_comb begin
    for (int e = 0; e < VlanMapEntries; e++) begin
      zone_match[e] = zone_map.entries[e].valid && (zone_map.entries[e].vid == vlan_outer_q.vid);
    end
  end

  assign zone_first = zone_match & (~zone_match + VlanMapEntries'(1));

  always_comb begin
    zone_hit = '0;
    for (int e = 0; e < VlanMapEntries; e++) begin
      zone_hit = zone_hit | ({ZoneBits{zone_first[e]}} & zone_map.entries[e].zone);
    end
  end

  always_comb begin
    if (!vlan_outer_q.valid) begin
      zone = zone_map.untagged_zone;
    end else if (zone_match != '0) begin
      zone = zone_hit;
    end else begin
      zone = zone_map.default_zone;
    end
  end

endmodule
