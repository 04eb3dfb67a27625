// ============================================================================
// vfw_acl_pkg.sv : ACL engine search and programming types
// ============================================================================

// Package constants serve every ACL unit and the loader, so a single unit's
// lint run sees some of them unused.
/* verilator lint_off UNUSEDPARAM */
package vfw_acl_pkg;

  import vfw_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned AclSlices         = 68;
  localparam int unsigned AclSliceRows      = 16;
  localparam int unsigned AclGroupRules     = 256;
  localparam int unsigned AclGroupBits      = 2;
  localparam int unsigned AclPortRows       = 256;
  localparam int unsigned AclRowBits        = 8;
  localparam int unsigned AclIntervalBits   = 8;
  localparam int unsigned AclSearchLevels   = 8;
  localparam int unsigned AclStoreTagBits   = 7;
  localparam int unsigned AclLookupPeriod   = 4;
  localparam int unsigned AclClusterSlices  = 68;
  localparam int unsigned AclClusters       = (AclSlices + AclClusterSlices - 1) / AclClusterSlices;

  // Search result is stored per tag this many cycles after the search is
  // accepted, so a lookup of the same tag may start this many cycles later.
  localparam int unsigned AclSearchDistance = 10;
  // verilog_format: on

  // ==========================================================================
  // Boundary search request
  // ==========================================================================

  typedef struct packed {
    logic [L4PortBits-1:0] src_port;
    logic [L4PortBits-1:0] dst_port;
    logic                  generation;
    logic [AclTagBits-1:0] tag;
  } vfw_acl_search_t;

  // ==========================================================================
  // Programming commands
  // ==========================================================================

  typedef enum logic [2:0] {
    ACL_CMD_COLUMN   = 3'd0,
    ACL_CMD_ROW_BIT  = 3'd1,
    ACL_CMD_ROW_WORD = 3'd2,
    ACL_CMD_ROW_COPY = 3'd3,
    ACL_CMD_BOUNDARY = 3'd4,
    ACL_CMD_POINTER  = 3'd5,
    ACL_CMD_MEMBER   = 3'd6,
    ACL_CMD_ACTION   = 3'd7
  } vfw_acl_op_e;

  // Fields used by each operation:
  //   COLUMN    slot, value, mask
  //   ROW_BIT   field, row, slot, bit_value
  //   ROW_WORD  field, row, slot (upper bits pick the group), word
  //   ROW_COPY  field, source_row, row, bit_value, generation
  //   BOUNDARY  field, generation, index, boundary
  //   POINTER   field, generation, index, row
  //   MEMBER    generation, slot, bit_value, field, word
  //   ACTION    slot, action, mirror
  typedef struct packed {
    vfw_acl_op_e                op;
    logic [RuleBits-1:0]        slot;
    logic                       field;
    logic                       generation;
    logic [AclIntervalBits-1:0] index;
    logic [AclRowBits-1:0]      row;
    logic [AclRowBits-1:0]      source_row;
    logic                       bit_value;
    logic [L4PortBits-1:0]      boundary;
    vfw_action_e                action;
    logic                       mirror;
    vfw_acl_ternary_t           value;
    vfw_acl_ternary_t           mask;
    logic [AclGroupRules-1:0]   word;
  } vfw_acl_cmd_t;

  // ROW_COPY with bit_value set copies only the columns that are members of
  // the generation and keeps the others, so a row shared with the other
  // generation keeps that generation's bits. MEMBER with field set writes
  // the whole group of the slot from word.

  // One group of one lookup on its way down the match pipeline
  typedef struct packed {
    logic                    valid;
    logic [AclGroupBits-1:0] group;
    logic                    last;
    logic                    generation;
    logic [AclTagBits-1:0]   tag;
  } vfw_acl_token_t;

  // Row RAM write data source
  typedef enum logic [1:0] {
    ACL_ROW_BIT  = 2'd0,
    ACL_ROW_WORD = 2'd1,
    ACL_ROW_COPY = 2'd2
  } vfw_acl_row_mode_e;

endpackage
/* verilator lint_on UNUSEDPARAM */
