// ============================================================================
// vfw_events.sv : event records onto the event stream
// ============================================================================

module vfw_events
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG     = VfwCfgDefault,
    parameter type      event_t = vfw_event_t
) (
    input logic clk,
    input logic rst_n,

    input logic   [EventSources-1:0] event_valid,
    input event_t [EventSources-1:0] event_in,

    input logic [TimestampBits-1:0] now,
    input logic [              3:0] type_enable,

    output logic                 m_axis_event_tvalid,
    input  logic                 m_axis_event_tready,
    output logic [EventBits-1:0] m_axis_event_tdata,
    output logic                 m_axis_event_tlast,

    output logic        drop,
    output logic [31:0] drop_count
);

endmodule
