// ============================================================================
// vfw_lookup_queues.sv : per-port ACL queues, ACL and insert requests
// ============================================================================

// Sizes follow the handle and window widths, so the configuration is unused
/* verilator lint_off UNUSEDPARAM */
module vfw_lookup_queues
  import vfw_pkg::*;
  import vfw_conn_pkg::*;
  import vfw_lookup_pkg::*;
#(
    parameter  vfw_cfg_t    CFG          = VfwCfgDefault,
    parameter  type         acl_req_t    = vfw_acl_req_t,
    parameter  type         acl_rsp_t    = vfw_acl_rsp_t,
    parameter  type         insert_req_t = vfw_insert_req_t,
    parameter  type         insert_rsp_t = vfw_insert_rsp_t,
    localparam int unsigned Delay        = 4,
    localparam int unsigned StateDelay   = 2,
    localparam int unsigned Flights      = 4
) (
    input logic clk,
    input logic rst_n,

    // Frame keys, written for every lookup
    input logic         key_write,
    input vfw_handle_t  key_handle,
    input vfw_acl_key_t key_acl,
    input logic         key_upper,
    input logic         key_generation,

    // Inserts not yet taken by the table are cancelled by a flush
    input logic flushing,

    // Frames for the ACL: uncached ones from the match stage, which are
    // delayed to keep their search distance, and first frames from the state
    // stage
    input logic          match_push,
    input vfw_acl_wait_t match_wait,
    input logic          state_push,
    input vfw_acl_wait_t state_wait,
    input logic          open_push,
    input vfw_acl_wait_t open_wait,

    output logic     acl_req_valid,
    input  logic     acl_req_ready,
    output acl_req_t acl_req,
    input  logic     acl_rsp_valid,
    input  acl_rsp_t acl_rsp,

    output logic            result_valid,
    output vfw_acl_result_t result,
    input  logic            result_take,

    // Inserts
    input  logic                   insert_push,
    input  insert_req_t            insert_push_req,
    input  vfw_insert_info_t       insert_push_info,
    output logic             [1:0] insert_count,
    output logic                   insert_idle,

    output logic        insert_valid,
    input  logic        insert_ready,
    output insert_req_t insert_req,
    input  logic        insert_rsp_valid,
    input  insert_rsp_t insert_rsp,

    output logic          inserted_valid,
    output vfw_inserted_t inserted,
    input  logic          inserted_take
);

  localparam int unsigned WaitDepth = 2 ** WindowBits;
  localparam int unsigned WaitCountBits = $clog2(WaitDepth + 1);
  localparam int unsigned FlightBits = $clog2(Flights + 1);

  // ==========================================================================
  // Frame key store
  // ==========================================================================

  typedef struct packed {
    vfw_acl_key_t acl_key;
    logic         upper;
    logic         generation;
  } frame_key_t;

  logic                        key_read;
  logic       [HandleBits-1:0] key_raddr;
  frame_key_t                  key_rdata;
  frame_key_t                  key_wdata;

  assign key_wdata = '{acl_key: key_acl, upper: key_upper, generation: key_generation};

  vfw_ram_1r1w #(
      .WIDTH($bits(frame_key_t)),
      .DEPTH(Handles)
  ) u_keys (
      .clk  (clk),
      .read (key_read),
      .raddr(key_raddr),
      .rdata(key_rdata),
      .write(key_write),
      .waddr(HandleBits'(key_handle)),
      .wdata(key_wdata)
  );

  // ==========================================================================
  // Per-port queues
  // ==========================================================================

  logic          [Delay-1:0] delay_valid_q;
  vfw_acl_wait_t [Delay-1:0] delay_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[Delay-2:0], match_push};
    end
  end

  always_ff @(posedge clk) begin
    delay_wait_q <= {delay_wait_q[Delay-2:0], match_wait};
  end

  // A frame checked against a resident decision entry reaches the state
  // stage's ACL push two cycles before its search is stored, so it waits too
  logic          [StateDelay-1:0] state_valid_q;
  vfw_acl_wait_t [StateDelay-1:0] state_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid_q <= '0;
    end else begin
      state_valid_q <= {state_valid_q[StateDelay-2:0], state_push};
    end
  end

  always_ff @(posedge clk) begin
    state_wait_q <= {state_wait_q[StateDelay-2:0], state_wait};
  end

  logic          [Ports-1:0]                    wait_valid;
  vfw_acl_wait_t [Ports-1:0]                    wait_head;
  logic          [Ports-1:0]                    wait_pop;
  logic          [Ports-1:0][WaitCountBits-1:0] wait_count;

  // A queued frame without its port, which the queue implies
  typedef struct packed {
    logic [WindowBits-1:0]  index;
    logic                   has_entry;
    logic                   existing;
    logic [TrackerBits-1:0] entry;
  } queued_t;

  function automatic queued_t queued(input vfw_acl_wait_t wait_entry);
    queued_t entry;
    entry.index     = wait_entry.handle.index;
    entry.has_entry = wait_entry.has_entry;
    entry.existing  = wait_entry.existing;
    entry.entry     = wait_entry.entry;
    return entry;
  endfunction

  // Every queued frame holds its own handle of its port, so a queue as deep
  // as the reorder window never overflows.
  for (genvar p = 0; p < Ports; p++) begin : g_queue
    logic    [2:0] push;
    queued_t [2:0] push_data;
    queued_t       head;

    assign push[0] = delay_valid_q[Delay-1] && delay_wait_q[Delay-1].handle.port == 1'(p);
    assign push[1] = state_valid_q[StateDelay-1] && state_wait_q[StateDelay-1].handle.port == 1'(p);
    assign push[2] = open_push && open_wait.handle.port == 1'(p);
    assign push_data[0] = queued(delay_wait_q[Delay-1]);
    assign push_data[1] = queued(state_wait_q[StateDelay-1]);
    assign push_data[2] = queued(open_wait);

    vfw_lookup_fifo #(
        .DEPTH (WaitDepth),
        .WRITES(3),
        .data_t(queued_t),
        .BYPASS(1'b1)
    ) u_wait (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(push_data),
        .pop      (wait_pop[p]),
        .out_valid(wait_valid[p]),
        .out_data (head),
        .count    (wait_count[p])
    );

    assign wait_head[p] = '{
            handle: '{port: 1'(p), index: head.index},
            has_entry: head.has_entry,
            existing: head.existing,
            entry: head.entry
        };
  end

  // ==========================================================================
  // Request issue
  // ==========================================================================

  // A port gains a credit at every pick of the other and spends one at each
  // of its own, within -Credits and +Credits. When both ports wait, the one
  // in credit goes first, and they alternate at zero. A port with a few
  // misses behind a flood on the other thus finds up to Credits picks owed
  // to it, while two floods share the ACL evenly. The pick reads the frame
  // key, and the request register holds it until the ACL takes it.
  //
  // The balance is cleared after IdleCycles with no frame waiting. Credit
  // that a port gained while the other ran alone must not put it ahead when
  // it later floods.
  //
  // The ACL takes a request at most once in 4 cycles, so the pick is made
  // two cycles after the last request was taken, in time for the next slot.
  // A miss that comes in those two cycles still gets that slot.
  localparam int unsigned Credits = 6;
  localparam int unsigned BalanceBits = $clog2(Credits + 1) + 1;
  localparam int unsigned IdleCycles = 16;
  localparam int unsigned IdleBits = $clog2(IdleCycles + 1);

  typedef logic signed [BalanceBits-1:0] balance_t;

  logic                           last_port_q;
  balance_t                       balance_q;
  logic                           pick_port;
  logic                           pick;
  logic                           read_valid_q;
  vfw_acl_wait_t                  read_wait_q;
  logic                           req_valid_q;
  vfw_acl_wait_t                  req_wait_q;
  logic          [FlightBits-1:0] flight_count;
  logic                           req_fire;
  logic                           outstanding_room;
  logic                           slot_near_q;
  logic          [IdleBits-1:0]   idle_q;

  assign req_fire = req_valid_q && acl_req_ready;
  assign outstanding_room = 32'(flight_count) + 32'(req_valid_q) + 32'(read_valid_q) < Flights;

  // Balance above zero favours port 0
  always_comb begin
    if (wait_valid[0] && wait_valid[1]) begin
      if (balance_q > 0) begin
        pick_port = 1'b0;
      end else if (balance_q < 0) begin
        pick_port = 1'b1;
      end else begin
        pick_port = !last_port_q;
      end
    end else begin
      pick_port = wait_valid[1];
    end
    pick = (|wait_valid) && outstanding_room && !read_valid_q && !req_valid_q && slot_near_q;
    for (int p = 0; p < Ports; p++) begin
      wait_pop[p] = pick && pick_port == 1'(p);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_port_q  <= 1'b1;
      balance_q    <= '0;
      read_valid_q <= 1'b0;
      req_valid_q  <= 1'b0;
      slot_near_q  <= 1'b1;
      idle_q       <= '0;
    end else begin
      slot_near_q <= !req_fire;

      if (|wait_valid) begin
        idle_q <= '0;
      end else if (32'(idle_q) < IdleCycles) begin
        idle_q <= idle_q + 1'b1;
      end

      if (!(|wait_valid) && 32'(idle_q) == IdleCycles - 1) begin
        balance_q <= '0;
      end

      if (pick) begin
        last_port_q <= pick_port;
        if (pick_port && balance_q != balance_t'(Credits)) begin
          balance_q <= balance_q + balance_t'(1);
        end else if (!pick_port && balance_q != -balance_t'(Credits)) begin
          balance_q <= balance_q - balance_t'(1);
        end
      end
      read_valid_q <= pick;
      if (read_valid_q) begin
        req_valid_q <= 1'b1;
      end else if (req_fire) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  logic     req_upper_q;
  acl_req_t req_q;

  always_ff @(posedge clk) begin
    if (pick) begin
      read_wait_q <= wait_head[pick_port];
    end
    if (read_valid_q) begin
      req_wait_q       <= read_wait_q;
      req_upper_q      <= key_rdata.upper;
      req_q            <= '0;
      req_q.key        <= key_rdata.acl_key;
      req_q.tag        <= AclTagBits'(read_wait_q.handle);
      req_q.generation <= key_rdata.generation;
    end
  end

  assign acl_req_valid = req_valid_q;
  assign acl_req       = req_q;

  // ==========================================================================
  // Flights and answers
  // ==========================================================================

  // A flight keeps its frame and direction only. The frame keys of the two
  // oldest flights are read again from the key store, in flight order and
  // between picks, long before their answers return, so that the other
  // flights need no copy of their own.
  localparam int unsigned KeyedFlights = 2;
  localparam int unsigned KeyedBits = $clog2(KeyedFlights + 1);

  typedef struct packed {
    vfw_acl_wait_t wait_entry;
    logic          upper;
  } flight_t;

  logic                          flight_valid;
  flight_t                       flight_head;
  logic         [FlightBits-1:0] answer_count;
  flight_t                       flight_push;
  logic                          rsp_valid;
  acl_rsp_t                      rsp_head;
  logic                          unkeyed_valid;
  vfw_handle_t                   unkeyed_head;
  logic         [FlightBits-1:0] unkeyed_count;
  logic                          flight_key_read;
  logic                          flight_key_read_q;
  logic                          head_key_valid;
  vfw_acl_key_t                  head_key;
  logic         [ KeyedBits-1:0] keyed_count;

  assign flight_push = '{wait_entry: req_wait_q, upper: req_upper_q};

  vfw_lookup_fifo #(
      .DEPTH (Flights),
      .WRITES(1),
      .data_t(flight_t)
  ) u_flights (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_fire),
      .push_data(flight_push),
      .pop      (result_take),
      .out_valid(flight_valid),
      .out_data (flight_head),
      .count    (flight_count)
  );

  // Frames of the flights whose key is not yet read
  vfw_lookup_fifo #(
      .DEPTH (Flights),
      .WRITES(1),
      .data_t(vfw_handle_t)
  ) u_unkeyed (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_fire),
      .push_data(req_wait_q.handle),
      .pop      (flight_key_read),
      .out_valid(unkeyed_valid),
      .out_data (unkeyed_head),
      .count    (unkeyed_count)
  );

  assign flight_key_read = unkeyed_valid && !pick
      && 32'(keyed_count) + 32'(flight_key_read_q) < KeyedFlights;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_key_read_q <= 1'b0;
    end else begin
      flight_key_read_q <= flight_key_read;
    end
  end

  vfw_lookup_fifo #(
      .DEPTH (KeyedFlights),
      .WRITES(1),
      .data_t(vfw_acl_key_t)
  ) u_flight_keys (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (flight_key_read_q),
      .push_data(key_rdata.acl_key),
      .pop      (result_take),
      .out_valid(head_key_valid),
      .out_data (head_key),
      .count    (keyed_count)
  );

  // The key store's read port serves the pick first
  assign key_read  = pick || flight_key_read;
  assign key_raddr = pick ? HandleBits'(wait_head[pick_port].handle) : HandleBits'(unkeyed_head);

  vfw_lookup_fifo #(
      .DEPTH (Flights),
      .WRITES(1),
      .data_t(acl_rsp_t),
      .BYPASS(1'b1)
  ) u_answers (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (acl_rsp_valid),
      .push_data(acl_rsp),
      .pop      (result_take),
      .out_valid(rsp_valid),
      .out_data (rsp_head),
      .count    (answer_count)
  );

  assign result_valid     = rsp_valid && head_key_valid;
  assign result.handle    = flight_head.wait_entry.handle;
  assign result.has_entry = flight_head.wait_entry.has_entry;
  assign result.existing  = flight_head.wait_entry.existing;
  assign result.entry     = flight_head.wait_entry.entry;
  assign result.acl_key   = head_key;
  assign result.upper     = flight_head.upper;
  assign result.rsp       = rsp_head;

  // ==========================================================================
  // Inserts
  // ==========================================================================

  localparam int unsigned InsertDepth = 2;

  // The answer's copy of the bucket serves eviction only, so it is not kept
  typedef struct packed {
    vfw_insert_result_e       result;
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
  } answer_t;

  // The answer takes the new slot from the state copy, so an insert carries
  // only its frame and entry besides the request
  typedef struct packed {
    vfw_handle_t            handle;
    logic [TrackerBits-1:0] entry;
    logic                   cancelled;
  } ticket_t;

  typedef struct packed {
    insert_req_t req;
    ticket_t     ticket;
  } insert_t;

  logic    insert_head_valid;
  insert_t insert_head;
  logic    insert_cancel;
  ticket_t insert_flight_new;
  insert_t insert_new;

  assign insert_new = '{
          req: insert_push_req,
          ticket: '{
              handle: insert_push_info.handle,
              entry: insert_push_info.entry,
              cancelled: insert_push_info.cancelled
          }
      };
  logic                     insert_fire;
  logic    [FlightBits-1:0] insert_flight_count;
  logic                     insert_flight_valid;
  ticket_t                  insert_flight_head;
  logic                     insert_answer_valid;
  logic    [FlightBits-1:0] insert_answer_count;
  answer_t                  insert_answer;
  answer_t                  insert_answer_new;

  vfw_lookup_fifo #(
      .DEPTH  (InsertDepth),
      .WRITES (1),
      .data_t (insert_t),
      .OUT_REG(1'b0),
      .BYPASS (1'b1)
  ) u_inserts (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (insert_push),
      .push_data(insert_new),
      .pop      (insert_fire || insert_cancel),
      .out_valid(insert_head_valid),
      .out_data (insert_head),
      .count    (insert_count)
  );

  // An insert waiting for an eviction still counts as a flight
  logic                  flight_room;
  logic [FlightBits-1:0] late_ticket_count;
  logic                  defer;
  logic                  late_out;

  assign flight_room   = 32'(insert_flight_count) + 32'(late_ticket_count) < Flights;
  assign insert_idle   = !insert_head_valid && insert_flight_count == '0 && late_ticket_count == '0;
  assign insert_valid  = insert_head_valid && flight_room && !flushing;
  assign insert_req    = insert_head.req;
  assign insert_fire   = insert_valid && insert_ready;
  assign insert_cancel = insert_head_valid && flight_room && flushing;

  always_comb begin
    insert_flight_new           = insert_head.ticket;
    insert_flight_new.cancelled = insert_cancel;
  end

  vfw_lookup_fifo #(
      .DEPTH (Flights),
      .WRITES(1),
      .data_t(ticket_t)
  ) u_insert_flights (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (insert_fire || insert_cancel),
      .push_data(insert_flight_new),
      .pop      ((inserted_take && !late_out) || defer),
      .out_valid(insert_flight_valid),
      .out_data (insert_flight_head),
      .count    (insert_flight_count)
  );

  vfw_lookup_fifo #(
      .DEPTH (Flights),
      .WRITES(1),
      .data_t(answer_t),
      .BYPASS(1'b1)
  ) u_insert_answers (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (insert_rsp_valid && !insert_rsp.late),
      .push_data(insert_answer_new),
      .pop      ((inserted_take && !late_out && !insert_flight_head.cancelled) || defer),
      .out_valid(insert_answer_valid),
      .out_data (insert_answer),
      .count    (insert_answer_count)
  );

  assign insert_answer_new = '{
          result: insert_rsp.result,
          bank: insert_rsp.bank,
          row: insert_rsp.row,
          way: insert_rsp.way
      };

  // An insert answered as evicting steps out of the order, and its ticket
  // waits aside for the late answer that ends the eviction
  logic                     late_ticket_valid;
  ticket_t                  late_ticket;
  logic                     late_answer_valid;
  answer_t                  late_answer;
  logic    [FlightBits-1:0] late_answer_count;
  ticket_t                  out_ticket;
  answer_t                  out_answer;

  assign defer = insert_flight_valid && !insert_flight_head.cancelled && insert_answer_valid
      && insert_answer.result == INSERT_EVICT;
  assign late_out = late_ticket_valid && late_answer_valid;

  vfw_lookup_fifo #(
      .DEPTH (Flights),
      .WRITES(1),
      .data_t(ticket_t)
  ) u_late_tickets (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (defer),
      .push_data(insert_flight_head),
      .pop      (inserted_take && late_out),
      .out_valid(late_ticket_valid),
      .out_data (late_ticket),
      .count    (late_ticket_count)
  );

  vfw_lookup_fifo #(
      .DEPTH (Flights),
      .WRITES(1),
      .data_t(answer_t)
  ) u_late_answers (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (insert_rsp_valid && insert_rsp.late),
      .push_data(insert_answer_new),
      .pop      (inserted_take && late_out),
      .out_valid(late_answer_valid),
      .out_data (late_answer),
      .count    (late_answer_count)
  );

  assign out_ticket = late_out ? late_ticket : insert_flight_head;
  assign out_answer = late_out ? late_answer : insert_answer;

  assign inserted_valid = late_out || (insert_flight_valid
      && (insert_flight_head.cancelled || (insert_answer_valid && !defer)));
  assign inserted.cancelled = !late_out && insert_flight_head.cancelled;
  assign inserted.handle = out_ticket.handle;
  assign inserted.entry = out_ticket.entry;
  assign inserted.data = '0;
  assign inserted.written = !inserted.cancelled && out_answer.result == INSERT_WRITTEN;
  assign inserted.bank = out_answer.bank;
  assign inserted.row = out_answer.row;
  assign inserted.way = out_answer.way;

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  // The insert answer's bucket copy serves eviction, which is not built here
  logic unused_fields;

  assign unused_fields = ^{wait_count, answer_count, unkeyed_count, insert_answer_count,
                           late_answer_count, out_ticket.cancelled, insert_rsp.ways,
                           insert_rsp.tag, insert_rsp.pair, insert_push_info.data};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_result_paired :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> flight_valid)
  else $error("queues: ACL answer without a request");

  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> rsp_head.tag == AclTagBits'(flight_head.wait_entry.handle))
  else $error("queues: ACL answer for another frame");

  a_inserted_paired :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_answer_valid |-> insert_flight_valid && !insert_flight_head.cancelled)
  else $error("queues: insert answer without a request");

  a_late_paired :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert_rsp_valid && insert_rsp.late |-> insert_rsp.result != INSERT_EVICT
      && 32'(late_answer_count) < Flights)
  else $error("queues: late insert answer with no evicting insert");

  a_key_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_read && key_write |-> key_raddr != HandleBits'(key_handle))
  else $error("queues: frame key read in the cycle it is written");

  // A port that waits is passed over at most Credits times in a row
  logic [Ports-1:0][3:0] passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (pick) begin
      for (int p = 0; p < Ports; p++) begin
        if (pick_port == 1'(p) || !wait_valid[p]) begin
          passed_q[p] <= '0;
        end else if (passed_q[p] != '1) begin
          passed_q[p] <= passed_q[p] + 1'b1;
        end
      end
    end
  end

  a_pass_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(passed_q[0]) <= Credits && 32'(passed_q[1]) <= Credits)
  else $error("queues: a waiting port passed over more than %0d times", Credits);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      acl_req_valid && !acl_req_ready |=> acl_req_valid && $stable(
      acl_req
  ))
  else $error("queues: ACL request changed while waiting");
`endif

endmodule
/* verilator lint_on UNUSEDPARAM */
