// ============================================================================
// tb_egress_pkg.sv : frame record and contract model for the egress test
// ============================================================================

package tb_egress_pkg;

  import vfw_pkg::*;

  // Cycle boundaries of the three traffic phases
  localparam int QuietEnd = 12000;
  localparam int MixedEnd = 26000;
  localparam int TrafficEnd = 40000;
  localparam int Watchdog = 200000;

  // TX pause case: port 1's TX holds tready low between frames over these
  // cycles while port 0 sends short copies and punts
  localparam int PauseStart = 60;
  localparam int PauseEnd = 3060;
  localparam int PauseCopies = 20;
  localparam int PausePunts = 20;

  function automatic bit pause_case();
    return $test$plusargs("PAUSE");
  endfunction

  // ==========================================================================
  // Frame record
  // ==========================================================================

  class tb_frame;

    int                         id;
    bit                         port;
    int                         index;
    int                         length;
    int                         beats;
    bit                         rx_error;
    bit                         no_buffer;
    int                         cut_beat;
    logic        [BeatBits-1:0] data          [];

    // Arrival timing as the writer would see it
    int                         start;
    int                         write_lag;
    int                         eof_time;
    int                         decision_time;

    // Decision
    vfw_action_e                action;
    bit                         mirror;
    vfw_reason_e                reason;
    vfw_source_e                source;
    bit          [ZoneBits-1:0] zone;
    bit                         rule_valid;
    bit          [RuleBits-1:0] rule;
    bit                         generation;

    // Progress seen by the testbench
    int                         decision_cycle    = -1;
    int                         eof_cycle         = -1;
    int                         command_cycle     = -1;
    int                         accept_cycle      = -1;
    int                         done_cycle        = -1;
    bit                         discard;
    bit                         to_tx;
    bit                         to_host;
    bit                         fated;
    int                         host_in;
    bit                         host_settled;
    int                         tx_first_cycle    = -1;
    int                         host_last_cycle   = -1;
    int                         host_done_cycle   = -1;

    function new(int id, bit port);
      this.id   = id;
      this.port = port;
    endfunction

    function bit passes();
      return (action == ACT_FORWARD) || (action == ACT_PUNT);
    endfunction

    // Beats the lane puts out for this frame when it reads it
    function int out_beats();
      return no_buffer ? cut_beat + 1 : beats;
    endfunction

    function vfw_beat_t out_beat(int j);
      vfw_beat_t beat;
      if (no_buffer && (j == cut_beat)) begin
        beat.data  = '0;
        beat.keep  = '1;
        beat.last  = 1'b1;
        beat.error = 1'b1;
      end else begin
        beat.data  = data[j];
        beat.last  = j == beats - 1;
        beat.error = beat.last && rx_error;
        if (beat.last && (length % BeatBytes != 0)) begin
          beat.keep = KeepBits'((64'd1 << (length % BeatBytes)) - 1);
        end else begin
          beat.keep = '1;
        end
      end
      return beat;
    endfunction

    function vfw_host_user_t user();
      vfw_host_user_t value;
      value            = '0;
      value.generation = generation;
      value.rule_valid = rule_valid;
      value.rule       = rule;
      value.source     = source;
      value.zone       = zone;
      value.mirror     = action == ACT_FORWARD;
      value.port       = port;
      return value;
    endfunction

    // A tail-dropped frame counts as no_buffer even when it was cut short on TX
    function bit lost();
      return discard || no_buffer;
    endfunction

    // Outcome after the contract's precedence, given the release
    function vfw_reason_e drop_reason();
      if (!lost()) return DROP_NONE;
      if (no_buffer) return DROP_NO_BUFFER;
      if (!passes()) return reason;
      return DROP_RX_ERROR;
    endfunction

  endclass

endpackage
