// ============================================================================
// tb_pkt_buf_pkg.sv : packet buffer testbench frames and settings
// ============================================================================

package tb_pkt_buf_pkg;

  import vfw_pkg::*;

  // ==========================================================================
  // Traffic settings
  // ==========================================================================

  typedef enum int {
    LEN_RANDOM,
    LEN_FIXED,
    LEN_EDGES,
    LEN_SWEEP
  } len_mode_e;

  // Stream lengths of 64, 66, 129 and 153-byte wire frames
  localparam int unsigned EdgeLengths[4] = '{60, 62, 125, 149};

  typedef enum int {
    GAP_RANDOM,
    GAP_LINE_RATE,
    GAP_START_EVERY
  } gap_mode_e;

  typedef enum int {
    CMD_HOLD,
    CMD_FORWARD,
    CMD_FORWARD_EARLY,
    CMD_DISCARD,
    CMD_RANDOM
  } cmd_mode_e;

  typedef enum int {
    READY_HIGH,
    READY_LOW,
    READY_RANDOM,
    READY_PAUSES
  } ready_mode_e;

  // ==========================================================================
  // Frame
  // ==========================================================================

  class tb_frame;
    int unsigned port;
    int unsigned index;
    int unsigned length;
    bit          error;
    vfw_beat_t   beats          [$];
    int          sof_cycle;
    int unsigned decision_delay;
    bit          want_discard;
    bit          to_tx;
    bit          to_host;
    bit          eof_seen;
    bit          no_buffer;
    bit          commanded;
    bit          discard;
    bit          output_done;
    bit          truncated;
    bit          done_seen;

    function new(int unsigned port, int unsigned index, int unsigned length, bit error);
      int unsigned beat_count;
      this.port   = port;
      this.index  = index;
      this.length = length;
      this.error  = error;
      beat_count  = (length + BeatBytes - 1) / BeatBytes;
      for (int unsigned b = 0; b < beat_count; b++) begin
        vfw_beat_t   beat;
        int unsigned bytes;
        for (int unsigned w = 0; w < BeatBits / 32; w++) begin
          beat.data[w*32+:32] = $urandom;
        end
        bytes = (b == beat_count - 1) ? length - b * BeatBytes : BeatBytes;
        beat.keep = (bytes == BeatBytes) ? '1 : ((KeepBits'(1) << bytes) - 1'b1);
        beat.last = (b == beat_count - 1);
        beat.error = beat.last && error;
        // Bytes beyond keep carry no meaning, so they are zero in the model
        for (int unsigned k = 0; k < BeatBytes; k++) begin
          if (!beat.keep[k]) beat.data[k*8+:8] = 8'h00;
        end
        beats.push_back(beat);
      end
    endfunction
  endclass

endpackage
