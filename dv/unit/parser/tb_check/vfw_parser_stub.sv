// ============================================================================
// vfw_parser_stub.sv : behavioral parser for testbench checks
// ============================================================================

// Stands in for the design when the testbench itself is checked. It rebuilds
// the first 128 bytes of each frame and parses them with a copy of the
// reference model that carries one deliberate fault.
module vfw_parser
  import vfw_pkg::*;
  import vfw_parser_mut_pkg::*;
#(
  parameter vfw_cfg_t CFG    = VfwCfgFull,
  parameter bit       PORT   = 1'b0,
  parameter type      desc_t = vfw_desc_t
) (
  input  logic          clk,
  input  logic          rst_n,
  input  logic          rx_valid,
  input  logic          rx_sof,
  input  vfw_beat_t     rx_beat,
  input  vfw_handle_t   rx_handle,
  input  vfw_zone_map_t zone_map,
  output logic          desc_valid,
  output desc_t         desc
);

  localparam int Delay = 3;

  vfw_parser_model model = new();
  vfw_bytes_t      head;
  vfw_handle_t     handle;
  int              beat;
  longint          cycle;
  vfw_desc_t       pending[$];
  longint          due[$];

  always @(posedge clk or negedge rst_n) begin
    vfw_expect_t result;
    if (!rst_n) begin
      desc_valid <= 1'b0;
      desc       <= '0;
      pending.delete();
      due.delete();
      beat  = 0;
      cycle = 0;
    end else begin
      cycle++;
      desc_valid <= 1'b0;
      if (due.size() > 0 && due[0] == cycle) begin
        desc_valid <= 1'b1;
        desc       <= pending.pop_front();
        void'(due.pop_front());
      end
      if (rx_valid) begin
        if (rx_sof) begin
          head.delete();
          beat   = 0;
          handle = rx_handle;
        end
        if (beat < 4)
          for (int k = 0; k < BeatBytes; k++) if (rx_beat.keep[k]) head.push_back(rx_beat.data[8*k+:8]);
        if (beat == 3 && !rx_beat.last) head.push_back(8'h00);
        if ((rx_beat.last && beat < 3) || beat == 3) begin
          result = model.parse(head, handle, zone_map);
          pending.push_back(result.desc);
          due.push_back(cycle + Delay);
        end
        beat++;
      end
    end
  end

endmodule
