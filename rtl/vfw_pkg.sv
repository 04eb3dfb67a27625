// ============================================================================
// vfw_pkg.sv : shared types, configuration and register map
// ============================================================================

// Package constants serve every unit, so a single unit's lint run sees most
// of them unused.
/* verilator lint_off UNUSEDPARAM */
package vfw_pkg;

  // ==========================================================================
  // Fixed widths
  // ==========================================================================

  // Struct fields are sized for the full configuration. A smaller
  // configuration only changes table depths, so unused upper bits are zero.
  // verilog_format: off
  localparam int unsigned BeatBits       = 256;
  localparam int unsigned BeatBytes      = 32;
  localparam int unsigned KeepBits       = BeatBytes;
  localparam int unsigned Ports          = 2;
  localparam int unsigned WindowBits     = 6;
  localparam int unsigned ZoneBits       = 4;
  localparam int unsigned Zones          = 16;
  localparam int unsigned VlanIdBits     = 12;
  localparam int unsigned AddrBits       = 128;
  localparam int unsigned L4PortBits     = 16;
  localparam int unsigned FrameLenBits   = 14;
  localparam int unsigned MaxFrameBytes  = 9212;
  localparam int unsigned ParseDepth     = 128;
  localparam int unsigned RuleBits       = 10;
  localparam int unsigned PageBits       = 9;
  localparam int unsigned BankBits       = 3;
  localparam int unsigned Banks          = 8;
  localparam int unsigned BucketRowBits  = 9;
  localparam int unsigned Ways           = 4;
  localparam int unsigned WayBits        = 2;
  localparam int unsigned SlotBits       = 256;
  localparam int unsigned TrackerBits    = 6;
  localparam int unsigned TimestampBits  = 16;
  localparam int unsigned TcpStateBits   = 4;
  localparam int unsigned VlanMapEntries = 16;
  localparam int unsigned HostUserBits   = 32;
  localparam int unsigned EventBits      = 64;
  localparam int unsigned EventBeats     = 6;
  localparam int unsigned AxilAddrBits   = 16;
  localparam int unsigned AxilDataBits   = 32;
  localparam int unsigned DropReasons    = 16;
  localparam int unsigned ReasonBits     = 4;
  localparam int unsigned FlagsBits      = 4;
  // verilog_format: on

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // The lane depth can be given on the command line to test another size
`ifndef VFW_LANE_OUT_ENTRIES
  `define VFW_LANE_OUT_ENTRIES 6
`endif

  typedef struct packed {
    int unsigned rules;             // ACL rule slots, multiple of 256
    int unsigned buckets;           // connection table buckets over all banks
    int unsigned pages;             // packet buffer pages of 128 bytes
    int unsigned reserve_pages;     // per-port reserve after reset
    int unsigned tracker_entries;   // miss tracker entries
    int unsigned miss_cap;          // tracker entries one port's misses may hold
    int unsigned window_depth;      // reorder window entries per port
    int unsigned intervals;         // port intervals per field and generation
    int unsigned host_fifo_beats;   // host copy FIFO per lane
    int unsigned lane_out_entries;  // packet buffer read lane output entries
    int unsigned event_fifo_beats;  // event record FIFO
  } vfw_cfg_t;

  // verilog_format: off
  localparam vfw_cfg_t VfwCfgFull = '{
    rules:            1024,
    buckets:          4096,
    pages:            512,
    reserve_pages:    64,
    tracker_entries:  64,
    miss_cap:         24,
    window_depth:     64,
    intervals:        256,
    host_fifo_beats:  64,
    lane_out_entries: `VFW_LANE_OUT_ENTRIES,
    event_fifo_beats: 64
  };
  // verilog_format: on

  // verilog_format: off
  localparam vfw_cfg_t VfwCfgLayout = '{
    rules:            256,
    buckets:          512,
    pages:            512,
    reserve_pages:    64,
    tracker_entries:  64,
    miss_cap:         24,
    window_depth:     64,
    intervals:        256,
    host_fifo_beats:  64,
    lane_out_entries: `VFW_LANE_OUT_ENTRIES,
    event_fifo_beats: 64
  };
  // verilog_format: on

  // The layout build selects the reduced size for the whole engine
`ifdef VFW_LAYOUT
  localparam vfw_cfg_t VfwCfgDefault = VfwCfgLayout;
`else
  localparam vfw_cfg_t VfwCfgDefault = VfwCfgFull;
`endif

  // ==========================================================================
  // Stream beats
  // ==========================================================================

  typedef struct packed {
    logic [BeatBits-1:0] data;
    logic [KeepBits-1:0] keep;
    logic                last;
    logic                error;
  } vfw_beat_t;

  // ==========================================================================
  // Packet handle, descriptor
  // ==========================================================================

  typedef struct packed {
    logic                  port;
    logic [WindowBits-1:0] index;
  } vfw_handle_t;

  typedef enum logic [1:0] {
    PARSE_OK        = 2'd0,
    PARSE_NON_IP    = 2'd1,
    PARSE_MALFORMED = 2'd2,
    PARSE_TOO_DEEP  = 2'd3
  } vfw_parse_status_e;

  typedef enum logic [1:0] {
    FRAG_NONE     = 2'd0,
    FRAG_FIRST    = 2'd1,
    FRAG_NONFIRST = 2'd2
  } vfw_frag_e;

  typedef struct packed {
    logic                  valid;
    logic [VlanIdBits-1:0] vid;
  } vfw_vlan_t;

  // verilog_format: off
  localparam logic [7:0] ProtoIcmp   = 8'd1;
  localparam logic [7:0] ProtoTcp    = 8'd6;
  localparam logic [7:0] ProtoUdp    = 8'd17;
  localparam logic [7:0] ProtoIcmpV6 = 8'd58;
  // verilog_format: on

  // TCP flag bits as they sit in the header byte
  // verilog_format: off
  localparam int unsigned TcpFin = 0;
  localparam int unsigned TcpSyn = 1;
  localparam int unsigned TcpRst = 2;
  localparam int unsigned TcpPsh = 3;
  localparam int unsigned TcpAck = 4;
  localparam int unsigned TcpUrg = 5;
  // verilog_format: on

  typedef struct packed {
    vfw_handle_t             handle;
    vfw_parse_status_e       status;
    logic [ZoneBits-1:0]     zone;
    vfw_vlan_t               vlan_outer;
    vfw_vlan_t               vlan_inner;
    logic                    ipv6;
    logic [AddrBits-1:0]     src_addr;
    logic [AddrBits-1:0]     dst_addr;
    logic [7:0]              protocol;
    logic                    l4_valid;
    logic [L4PortBits-1:0]   src_port;
    logic [L4PortBits-1:0]   dst_port;
    logic [7:0]              tcp_flags;
    logic [31:0]             seq;
    logic [31:0]             ack;
    logic [15:0]             window;
    logic                    wscale_valid;
    logic [3:0]              wscale;
    logic [FrameLenBits-1:0] payload_len;
    vfw_frag_e               frag;
  } vfw_desc_t;

  // ==========================================================================
  // Decision, end-of-frame report
  // ==========================================================================

  typedef enum logic [1:0] {
    ACT_FORWARD = 2'd0,
    ACT_DROP    = 2'd1,
    ACT_PUNT    = 2'd2
  } vfw_action_e;

  // Drop reasons, also the counter index within a port's drop block
  typedef enum logic [ReasonBits-1:0] {
    DROP_NONE            = 4'd0,
    DROP_WINDOW_FULL     = 4'd1,
    DROP_NO_BUFFER       = 4'd2,
    DROP_RX_ERROR        = 4'd3,
    DROP_MALFORMED       = 4'd4,
    DROP_TOO_DEEP        = 4'd5,
    DROP_NON_IP          = 4'd6,
    DROP_ACL_DENY        = 4'd7,
    DROP_TCP_NO_CONN     = 4'd8,
    DROP_TCP_INVALID     = 4'd9,
    DROP_TABLE_FULL      = 4'd10,
    DROP_CLASSIFIER_BUSY = 4'd11,
    DROP_NOT_READY       = 4'd12,
    DROP_ADMISSION       = 4'd13,
    DROP_REVALIDATED     = 4'd14,
    DROP_ZONE_DEFAULT    = 4'd15
  } vfw_reason_e;

  // Where a decision came from, reported to the host with a copy
  typedef enum logic [2:0] {
    SRC_BYPASS    = 3'd0,
    SRC_NON_IP    = 3'd1,
    SRC_FAIL_MODE = 3'd2,
    SRC_RULE      = 3'd3,
    SRC_CONN      = 3'd4,
    SRC_DEFAULT   = 3'd5
  } vfw_source_e;

  typedef struct packed {
    vfw_handle_t         handle;
    vfw_action_e         action;
    logic                mirror;
    vfw_reason_e         reason;
    vfw_source_e         source;
    logic [ZoneBits-1:0] zone;
    logic                rule_valid;
    logic [RuleBits-1:0] rule;
    logic                generation;
  } vfw_decision_t;

  typedef struct packed {
    vfw_handle_t             handle;
    logic [FrameLenBits-1:0] length;
    logic                    error;
    logic                    no_buffer;
  } vfw_eof_t;

  // Window release: one frame's fate, reported to the counters
  typedef struct packed {
    logic                    port;
    logic                    dropped;
    vfw_reason_e             reason;
    logic                    to_tx;
    logic                    to_host;
    logic                    rule_valid;
    logic [RuleBits-1:0]     rule;
    logic [FrameLenBits-1:0] length;
  } vfw_fate_t;

  // ==========================================================================
  // Packet buffer read lane
  // ==========================================================================

  typedef struct packed {
    logic [WindowBits-1:0] index;
    logic                  discard;
    logic                  to_tx;
    logic                  to_host;
  } vfw_lane_cmd_t;

  typedef struct packed {
    vfw_beat_t             beat;
    logic                  to_tx;
    logic                  to_host;
    logic                  first;
    logic                  truncated;
    logic [WindowBits-1:0] index;
  } vfw_lane_beat_t;

  // ==========================================================================
  // Host copy metadata (tuser on the first beat)
  // ==========================================================================

  typedef struct packed {
    logic [4:0]          reserved;
    logic                generation;
    logic                rule_valid;
    logic [RuleBits-1:0] rule;
    vfw_source_e         source;
    logic [ZoneBits-1:0] zone;
    logic                mirror;
    logic                port;
    logic                error;
  } vfw_host_user_t;

  // ==========================================================================
  // Connection key, connection table slot
  // ==========================================================================

  typedef struct packed {
    logic [ZoneBits-1:0]   zone;
    logic [7:0]            protocol;
    logic                  ipv6;
    logic [AddrBits-1:0]   lower_addr;
    logic [AddrBits-1:0]   upper_addr;
    logic [L4PortBits-1:0] lower_port;
    logic [L4PortBits-1:0] upper_port;
  } vfw_key_t;

  typedef enum logic [1:0] {
    OVERFLOW_REFUSE = 2'd0,
    OVERFLOW_EVICT  = 2'd1,
    OVERFLOW_RANDOM = 2'd2
  } vfw_overflow_e;

  typedef enum logic [1:0] {
    ZONE_BYPASS    = 2'd0,
    ZONE_STATELESS = 2'd1,
    ZONE_STATEFUL  = 2'd2
  } vfw_zone_mode_e;

  // Per-direction TCP tracking fields
  typedef struct packed {
    logic [31:0] seq_edge;
    logic [15:0] window;
    logic [3:0]  scale;
  } vfw_dir_state_t;

  // One way of a bucket. An IPv6 entry spans an aligned pair of ways, and
  // the upper addresses' top 96 bits sit in the second way.
  typedef struct packed {
    logic                     valid;
    logic                     decision_entry;
    logic                     ipv6;
    logic                     second_half;
    logic                     orig_upper;
    logic [ZoneBits-1:0]      zone;
    logic [7:0]               protocol;
    logic                     generation;
    logic [RuleBits-1:0]      rule;
    logic                     rule_valid;
    vfw_action_e              action;
    logic                     mirror;
    logic [TimestampBits-1:0] last_seen;
    logic [TcpStateBits-1:0]  state;
    logic [31:0]              lower_addr;
    logic [31:0]              upper_addr;
    logic [L4PortBits-1:0]    lower_port;
    logic [L4PortBits-1:0]    upper_port;
    vfw_dir_state_t           lower_dir;
    vfw_dir_state_t           upper_dir;
    logic [3:0]               spare;
  } vfw_slot_t;

  // ==========================================================================
  // Connection table bank operations
  // ==========================================================================

  typedef enum logic [1:0] {
    BANK_READ   = 2'd0,
    BANK_WRITE  = 2'd1,
    BANK_INSERT = 2'd2,
    BANK_DELETE = 2'd3
  } vfw_bank_op_e;

  localparam int unsigned BankTagBits = 8;

  typedef struct packed {
    vfw_bank_op_e             op;
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
    logic                     pair;
    logic [1:0][SlotBits-1:0] data;
    logic [BankTagBits-1:0]   tag;
  } vfw_bank_req_t;

  typedef struct packed {
    vfw_bank_op_e                  op;
    logic [BankBits-1:0]           bank;
    logic [BucketRowBits-1:0]      row;
    logic [Ways-1:0][SlotBits-1:0] ways;
    logic                          ok;
    logic [WayBits-1:0]            way;
    logic [BankTagBits-1:0]        tag;
  } vfw_bank_rsp_t;

  // ==========================================================================
  // ACL lookup
  // ==========================================================================

  localparam int unsigned AclTagBits = 8;

  // Ternary fields, read as 68 slice nibbles with the flags in slice 0
  typedef struct packed {
    logic [ZoneBits-1:0]  zone;
    logic [7:0]           protocol;
    logic [AddrBits-1:0]  src_addr;
    logic [AddrBits-1:0]  dst_addr;
    logic [FlagsBits-1:0] flags;
  } vfw_acl_ternary_t;

  typedef struct packed {
    vfw_acl_ternary_t      ternary;
    logic [L4PortBits-1:0] src_port;
    logic [L4PortBits-1:0] dst_port;
  } vfw_acl_key_t;

  // Flags nibble of the ACL key
  // verilog_format: off
  localparam int unsigned AclFlagIpv6     = 0;
  localparam int unsigned AclFlagFirst    = 1;
  localparam int unsigned AclFlagNonFirst = 2;
  // verilog_format: on

  typedef struct packed {
    vfw_acl_key_t          key;
    logic                  generation;
    logic [AclTagBits-1:0] tag;
  } vfw_acl_req_t;

  typedef struct packed {
    logic                  hit;
    logic [RuleBits-1:0]   rule;
    vfw_action_e           action;
    logic                  mirror;
    logic                  generation;
    logic [AclTagBits-1:0] tag;
  } vfw_acl_rsp_t;

  // ==========================================================================
  // Event records
  // ==========================================================================

  typedef enum logic [3:0] {
    EVENT_CREATE = 4'd1,
    EVENT_DELETE = 4'd2,
    EVENT_DENY   = 4'd3
  } vfw_event_e;

  typedef enum logic [3:0] {
    DELETE_IDLE       = 4'd0,
    DELETE_TCP_CLOSE  = 4'd1,
    DELETE_EVICT      = 4'd2,
    DELETE_REVALIDATE = 4'd3,
    DELETE_FLUSH      = 4'd4,
    DELETE_HOST       = 4'd5
  } vfw_delete_e;

  // Event sources: the lookup path and the sweeper
  localparam int unsigned EventSources = 2;

  // One event as its source raises it. The events unit adds the timestamp.
  typedef struct packed {
    vfw_event_e            kind;
    logic [3:0]            detail;
    logic [ZoneBits-1:0]   zone;
    logic [7:0]            protocol;
    logic                  ipv6;
    logic                  port;
    logic [RuleBits-1:0]   rule;
    logic                  generation;
    logic [AddrBits-1:0]   lower_addr;
    logic [AddrBits-1:0]   upper_addr;
    logic [L4PortBits-1:0] lower_port;
    logic [L4PortBits-1:0] upper_port;
  } vfw_event_t;

  // ==========================================================================
  // Control
  // ==========================================================================

  // Register window access, from the AXI4-Lite slave to a unit that owns a
  // block of addresses. One response per accepted request, in order.
  typedef struct packed {
    logic                      write;
    logic [AxilAddrBits-1:0]   addr;
    logic [AxilDataBits-1:0]   data;
    logic [AxilDataBits/8-1:0] strb;
  } vfw_reg_req_t;

  typedef struct packed {
    logic [AxilDataBits-1:0] data;
    logic                    error;
  } vfw_reg_rsp_t;

  typedef struct packed {
    vfw_zone_mode_e mode;
    vfw_action_e    non_ip_action;
    vfw_action_e    no_match_action;
    logic           mirror;
  } vfw_zone_cfg_t;

  typedef struct packed {
    logic                  valid;
    logic [VlanIdBits-1:0] vid;
    logic [ZoneBits-1:0]   zone;
  } vfw_vlan_map_t;

  typedef struct packed {
    vfw_vlan_map_t [VlanMapEntries-1:0] entries;
    logic [ZoneBits-1:0]                untagged_zone;
    logic [ZoneBits-1:0]                default_zone;
  } vfw_zone_map_t;

  // ==========================================================================
  // Register map (byte offsets on the AXI4-Lite port)
  // ==========================================================================

  // verilog_format: off
  localparam logic [15:0] RegId            = 16'h0000;
  localparam logic [15:0] RegConfigRules   = 16'h0004;
  localparam logic [15:0] RegConfigSlots   = 16'h0008;
  localparam logic [15:0] RegCtrl          = 16'h0010;
  localparam logic [15:0] RegStatus        = 16'h0014;
  localparam logic [15:0] RegIrqStatus     = 16'h0018;
  localparam logic [15:0] RegIrqEnable     = 16'h001C;
  localparam logic [15:0] RegBufReserve0   = 16'h0020;
  localparam logic [15:0] RegBufReserve1   = 16'h0024;
  localparam logic [15:0] RegBufFree       = 16'h0028;
  localparam logic [15:0] RegTickDivider   = 16'h0030;
  localparam logic [15:0] RegOccupancy     = 16'h0034;
  localparam logic [15:0] RegZoneCfgBase   = 16'h0100;
  localparam logic [15:0] RegVlanMap0Base  = 16'h0200;
  localparam logic [15:0] RegVlanMap1Base  = 16'h0240;
  localparam logic [15:0] RegZoneDefaults  = 16'h0280;
  localparam logic [15:0] RegHashKeyBase   = 16'h0300;
  localparam logic [15:0] RegTimeoutBase   = 16'h0340;
  localparam logic [15:0] RegEvictIdle     = 16'h0360;
  localparam logic [15:0] RegRandomLimit   = 16'h0364;
  localparam logic [15:0] RegMissCap       = 16'h0368;
  localparam logic [15:0] RegTokenRate     = 16'h0380;
  localparam logic [15:0] RegTokenBurst    = 16'h03C0;
  localparam logic [15:0] RegLoaderBase    = 16'h0400;
  localparam logic [15:0] RegLoaderLast    = 16'h04FF;
  localparam logic [15:0] RegEventMask     = 16'h0500;
  localparam logic [15:0] RegEventDrops    = 16'h0504;
  localparam logic [15:0] RegCounterBase   = 16'h1000;
  localparam logic [15:0] RegCounterPort   = 16'h0200;
  localparam logic [15:0] RegRuleCntBase   = 16'h3FF0;
  localparam logic [15:0] RegRuleCntLast   = 16'h7FFF;
  // verilog_format: on

  localparam logic [31:0] VfwIdValue = 32'h5646_5701;

  // Per-port counter indices after the drop reasons
  // verilog_format: off
  localparam int unsigned CntRxFrames   = 16;
  localparam int unsigned CntRxBytes    = 17;
  localparam int unsigned CntTxFrames   = 18;
  localparam int unsigned CntTxBytes    = 19;
  localparam int unsigned CntHostFrames = 20;
  localparam int unsigned CntHostCut    = 21;
  localparam int unsigned CntPerPort    = 32;
  // verilog_format: on

  // Control register fields
  // verilog_format: off
  localparam int unsigned CtrlFailOpen   = 0;
  localparam int unsigned CtrlRevalidate = 1;
  localparam int unsigned CtrlOverflowLo = 2;
  localparam int unsigned CtrlFlush      = 8;
  // verilog_format: on

  // Rule loader registers, inside its window
  // verilog_format: off
  localparam logic [15:0] RegLoadCmd       = 16'h0400;
  localparam logic [15:0] RegLoadStatus    = 16'h0404;
  localparam logic [15:0] RegRuleSlot      = 16'h0408;
  localparam logic [15:0] RegRuleAction    = 16'h040C;
  localparam logic [15:0] RegRuleSrcBase   = 16'h0410;
  localparam logic [15:0] RegRuleSrcMask   = 16'h0420;
  localparam logic [15:0] RegRuleDstBase   = 16'h0430;
  localparam logic [15:0] RegRuleDstMask   = 16'h0440;
  localparam logic [15:0] RegRuleMisc      = 16'h0450;
  localparam logic [15:0] RegRuleMiscMask  = 16'h0454;
  localparam logic [15:0] RegRuleSport     = 16'h0458;
  localparam logic [15:0] RegRuleDport     = 16'h045C;
  localparam logic [15:0] RegLoadFree      = 16'h0460;
  localparam logic [15:0] RegLoadRows      = 16'h0464;
  // verilog_format: on

  typedef enum logic [3:0] {
    LOAD_NONE        = 4'd0,
    LOAD_BEGIN_FRESH = 4'd1,
    LOAD_BEGIN_EDIT  = 4'd2,
    LOAD_ADD         = 4'd3,
    LOAD_REMOVE      = 4'd4,
    LOAD_COMMIT      = 4'd5,
    LOAD_ABORT       = 4'd6
  } vfw_load_cmd_e;

  typedef enum logic [3:0] {
    LOAD_OK              = 4'd0,
    LOAD_ERR_BUSY        = 4'd1,
    LOAD_ERR_NO_BUILD    = 4'd2,
    LOAD_ERR_SLOT        = 4'd3,
    LOAD_ERR_NO_ROW      = 4'd4,
    LOAD_ERR_DRAINING    = 4'd5,
    LOAD_ERR_RANGE       = 4'd6,
    LOAD_ERR_OP          = 4'd7,
    LOAD_ERR_NO_BOUNDARY = 4'd8,
    LOAD_ERR_NOT_MEMBER  = 4'd9
  } vfw_load_error_e;

  // Status and interrupt bits
  // verilog_format: off
  localparam int unsigned StatusTableReady = 0;
  localparam int unsigned StatusTableEmpty = 1;
  localparam int unsigned IrqHostCut       = 0;
  localparam int unsigned IrqEventDrop     = 1;
  localparam int unsigned IrqCounterHalf   = 2;
  // verilog_format: on

  // ==========================================================================
  // Policy loader
  // ==========================================================================

  // One interval of a port field: its first port, its row, and the number
  // of shadow rules whose bounds make its first port a boundary
  typedef struct packed {
    logic [L4PortBits-1:0] start;
    logic [7:0]            row;
    logic [RuleBits:0]     uses;
  } vfw_load_interval_t;

  // Sequencer steps
  typedef enum logic [5:0] {
    STEP_IDLE,
    STEP_INIT,
    STEP_TABLE_READ,
    STEP_TABLE_LATCH,
    STEP_TABLE_POINTER,
    STEP_TABLE_BOUNDARY,
    STEP_FLIP,
    STEP_DRAIN,
    STEP_WALK,
    STEP_WALK_WAIT,
    STEP_GROUP,
    STEP_FRESH,
    STEP_COPY_READ,
    STEP_COPY_WRITE,
    STEP_RANGE_READ,
    STEP_RANGE_LATCH,
    STEP_SCAN_READ,
    STEP_SCAN_LATCH,
    STEP_SCAN_BIT,
    STEP_CHECK,
    STEP_SETTLE,
    STEP_ALLOC,
    STEP_SPLIT_COPY,
    STEP_SPLIT_BIT,
    STEP_USE_READ,
    STEP_USE_WRITE,
    STEP_MERGE_STEP,
    STEP_MERGE_MOVE,
    STEP_SHIFT_READ,
    STEP_SHIFT_WRITE,
    STEP_COLUMN,
    STEP_ACTION,
    STEP_MEMBER,
    STEP_CLEAR,
    STEP_REMOVE
  } vfw_load_step_e;

endpackage
/* verilator lint_on UNUSEDPARAM */
