// ============================================================================
// vfw_parser_pkg.sv : parser pipeline records
// ============================================================================

package vfw_parser_pkg;

  import vfw_pkg::*;

  // ==========================================================================
  // Frame information carried by age
  // ==========================================================================

  typedef struct packed {
    logic                    nonip;
    logic                    ipv6;
    logic [1:0]              offset_select;
    logic                    length_known;
    logic [7:0]              frame_length;
    logic                    malformed;
    logic                    too_deep;
    logic                    version_bad;
    logic [3:0]              ihl;
    logic [15:0]             ip_length;
    logic                    fragment_nonzero;
    logic                    more_fragments;
    logic [7:0]              protocol;
    vfw_frag_e               frag;
    logic [16:0]             l3_end;
    logic [16:0]             ip_payload;
    logic [7:0]              option_start;
    logic [8:0]              l4_start;
    logic                    parse_l4;
    logic                    tcp;
    logic                    icmp_echo;
    logic [8:0]              option_end;
    logic [FrameLenBits-1:0] payload_len;
  } vfw_parse_info_t;

  // ==========================================================================
  // Fields final at age 1, and the addresses that join them at age 7
  // ==========================================================================

  typedef struct packed {
    vfw_handle_t         handle;
    logic [ZoneBits-1:0] zone;
    vfw_vlan_t           vlan_outer;
    vfw_vlan_t           vlan_inner;
    logic                ipv6;
  } vfw_parse_early_t;

  typedef struct packed {
    vfw_parse_early_t    early;
    logic [AddrBits-1:0] src_addr;
    logic [AddrBits-1:0] dst_addr;
  } vfw_parse_fixed_t;

endpackage
