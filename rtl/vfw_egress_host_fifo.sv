// ============================================================================
// vfw_egress_host_fifo.sv : host copy queue that cuts instead of stalling
// ============================================================================

module vfw_egress_host_fifo
  import vfw_pkg::*;
#(
    parameter  int unsigned DEPTH     = 64,
    localparam int unsigned IndexBits = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic           in_valid,
    input logic           in_first,
    input logic           in_tx,
    input vfw_beat_t      in_beat,
    input vfw_host_user_t in_user,
    input logic           tx_waiting,

    output logic           out_valid,
    input  logic           out_ready,
    output vfw_beat_t      out_beat,
    output vfw_host_user_t out_user,

    output logic cut
);

  typedef logic [IndexBits:0] pointer_t;

  typedef struct packed {
    vfw_beat_t      beat;
    vfw_host_user_t user;
  } word_t;

  localparam int unsigned WordBits = $bits(word_t);

  // ==========================================================================
  // Admission and cutting
  // ==========================================================================

  pointer_t write_q;
  pointer_t read_q;
  pointer_t used;
  logic     room_one;
  logic     room_two;
  logic     copy_q;

  logic     write;
  logic     terminate;
  word_t    write_word;

  assign used     = write_q - read_q;
  assign room_one = used < pointer_t'(DEPTH);
  assign room_two = used < pointer_t'(DEPTH - 1);

  // A copy keeps one entry in hand for its terminator. A beat that would take
  // that entry is written as the copy's last beat with its error flag set.
  // Beats of a copy that was dropped or cut find copy_q low and are skipped.
  always_comb begin
    write     = 1'b0;
    terminate = 1'b0;
    cut       = 1'b0;
    if (in_valid) begin
      if (in_first) begin
        write = in_beat.last ? room_one : room_two;
        cut   = !write;
      end else if (copy_q) begin
        write     = 1'b1;
        terminate = !in_beat.last && !room_two;
        cut       = terminate;
      end
    end
  end

  always_comb begin
    write_word = '{beat: in_beat, user: '0};
    if (in_first) begin
      write_word.user       = in_user;
      write_word.user.error = 1'b0;
    end
    if (terminate) begin
      write_word.beat.last  = 1'b1;
      write_word.beat.error = 1'b1;
    end
  end

  logic copy_tx_q;
  logic copy_next;
  logic copy_tx_next;

  assign copy_next    = in_valid ? (write && !write_word.beat.last) : copy_q;
  assign copy_tx_next = (in_valid && in_first) ? in_tx : copy_tx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q    <= 1'b0;
      copy_tx_q <= 1'b0;
    end else begin
      copy_q    <= copy_next;
      copy_tx_q <= copy_tx_next;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic                read;
  logic [WordBits-1:0] read_data;

  vfw_ram_1r1w #(
      .WIDTH(WordBits),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .read (read),
      .raddr(read_q[IndexBits-1:0]),
      .rdata(read_data),
      .write(write),
      .waddr(write_q[IndexBits-1:0]),
      .wdata(write_word)
  );

  // ==========================================================================
  // Output buffer
  // ==========================================================================

  // Two words are held after the RAM's read cycle so the stream can move one
  // beat per cycle.
  word_t       hold_q       [2];
  logic        hold_write_q;
  logic        hold_read_q;
  logic  [1:0] hold_count_q;
  logic        pending_q;
  logic        take;
  logic  [1:0] committed;

  assign take      = out_valid && out_ready;
  assign committed = hold_count_q + 2'(pending_q) - 2'(take);
  assign read      = (used != '0) && (committed < 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= '0;
      read_q       <= '0;
      pending_q    <= 1'b0;
      hold_write_q <= 1'b0;
      hold_read_q  <= 1'b0;
      hold_count_q <= '0;
    end else begin
      if (write) begin
        write_q <= write_q + 1'b1;
      end
      if (read) begin
        read_q <= read_q + 1'b1;
      end
      pending_q <= read;
      if (pending_q) begin
        hold_write_q <= !hold_write_q;
      end
      if (take) begin
        hold_read_q <= !hold_read_q;
      end
      hold_count_q <= committed;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_q) begin
      hold_q[hold_write_q] <= read_data;
    end
  end

  assign out_beat = hold_q[hold_read_q].beat;
  assign out_user = hold_q[hold_read_q].user;

  // ==========================================================================
  // Run flag
  // ==========================================================================

  // A copy is offered to the multiplexer only once it cannot stall on TX.
  // Copies enter in lane order, so only the copy being written can still
  // wait for its TX port, and it is at the head exactly when no copy whose
  // last beat is in the buffer lies ahead of it. Once a head copy may run it
  // stays so, and the offer is never withdrawn. tx_waiting comes from a
  // register, so a copy may run one cycle after TX took its first beat.
  localparam int unsigned ClosedBits = $clog2(DEPTH + 3);

  logic [ClosedBits-1:0] closed_q;
  logic                  closed_in;
  logic                  closed_out;
  logic [ClosedBits-1:0] closed_next;
  logic                  waits_next;
  logic                  run_q;
  logic                  out_open_q;

  assign closed_in   = write && write_word.beat.last;
  assign closed_out  = take && out_beat.last;
  assign closed_next = closed_q + ClosedBits'(closed_in) - ClosedBits'(closed_out);
  assign waits_next  = copy_next && copy_tx_next && tx_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q   <= '0;
      run_q      <= 1'b1;
      out_open_q <= 1'b0;
    end else begin
      closed_q <= closed_next;
      run_q    <= (closed_next != '0) || !waits_next;
      if (take) begin
        out_open_q <= !out_beat.last;
      end
    end
  end

  assign out_valid = (hold_count_q != '0) && (out_open_q || run_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  initial begin
    assert (DEPTH == (1 << IndexBits))
    else $error("host queue depth must be a power of two");
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> room_one);

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used <= pointer_t'(DEPTH));

  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold_count_q + 2'(pending_q) <= 2'd2);

  a_closed_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(closed_q) <= 32'(used) + 32'(hold_count_q) + 32'(pending_q));

  a_copy_terminated :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> !copy_q);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ) && $stable(
      out_user
  ));

  // A read takes only words written in earlier cycles, so the RAM never sees
  // a read and a write of one word together
  a_no_read_of_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && write |-> (read_q[IndexBits-1:0] != write_q[IndexBits-1:0]));

`endif

endmodule
