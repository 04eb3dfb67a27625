// ============================================================================
// tb_lookup.sv : lookup path unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_lookup
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
  import vfw_conn_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
  import acl_tb_pkg::*;
  import tb_tcp_pkg::*;
  import tb_lookup_pkg::*;
#(
    parameter vfw_cfg_t CFG  = VfwCfgDefault,
    parameter string    NAME = "lookup"
);

  // verilog_format: off
  localparam int unsigned ParseDelay   = 12;
  localparam int unsigned Watchdog     = 400_000;
  localparam int unsigned FlowCount    = 48;
  localparam int unsigned FlowGuard    = 6;
  localparam int unsigned StatefulZone = 0;
  localparam int unsigned StatelessZone = 1;
  localparam int unsigned BypassZone   = 2;
  localparam int unsigned EchoZone     = 3;
  localparam int unsigned MissCap      = 24;
  localparam int unsigned KeepFree     = 16;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset, units
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #0.87 clk = !clk;

  logic                 [Ports-1:0]       desc_valid;
  vfw_desc_t            [Ports-1:0]       desc;
  logic                 [Ports-1:0]       decision_valid;
  vfw_decision_t        [Ports-1:0]       decision;
  logic                 [Ports-1:0]       eof_valid;
  vfw_eof_t             [Ports-1:0]       eof;
  vfw_zone_cfg_t        [Zones-1:0]       zone_cfg;
  logic                                   fail_open;
  logic                                   table_ready;
  logic                                   flush_request;
  logic                                   table_flush;
  logic                                   lookup_path_open;
  logic                 [Ports-1:0]       decision_room;
  logic                 [      1:0]       generation_busy;
  logic                 [      1:0]       reopen_busy;
  logic                 [      3:0][31:0] hash_key;

  logic                                   lookup_valid;
  vfw_desc_t                              lookup_desc;
  logic                                   lookup_generation;
  vfw_zone_cfg_t                          lookup_zone;
  logic                                   busy_valid;
  vfw_lookup_decision_t                   busy_result;
  logic                                   state_valid;
  vfw_lookup_decision_t                   state_result;
  vfw_handle_t          [Ports-1:0]       released_handle;

  vfw_flow_ctrl #(
      .CFG(CFG)
  ) u_flow_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc_valid       (desc_valid),
      .desc             (desc),
      .zone_cfg         (zone_cfg),
      .fail_open        (fail_open),
      .table_ready      (table_ready && lookup_path_open),
      .generation       (generation_in_force),
      .lookup_valid     (lookup_valid),
      .lookup_desc      (lookup_desc),
      .lookup_generation(lookup_generation),
      .lookup_zone      (lookup_zone),
      .busy_valid       (busy_valid),
      .busy_result      (busy_result),
      .state_valid      (state_valid),
      .state_result     (state_result),
      .generation_busy  (generation_busy),
      .decision_room    (decision_room),
      .decision_valid   (decision_valid),
      .decision         (decision)
  );

  for (genvar p = 0; p < Ports; p++) begin : g_released
    assign released_handle[p] = decision[p].handle;
  end

  logic                                                 search_valid;
  vfw_acl_search_t                                      search;
  logic                                                 acl_req_valid;
  logic                                                 acl_req_ready;
  vfw_acl_req_t                                         acl_req;
  logic                                                 acl_rsp_valid;
  vfw_acl_rsp_t                                         acl_rsp;
  logic                                                 cmd_valid;
  logic                                                 cmd_ready;
  vfw_acl_cmd_t                                         cmd;
  logic                                                 cmd_done;

  logic            [                         1:0]       lookup_bank_valid;
  logic            [                         1:0]       lookup_bank_ready;
  vfw_bank_req_t   [                         1:0]       lookup_bank_req;
  logic            [                         1:0]       lookup_bank_rsp_valid;
  vfw_bank_rsp_t   [                         1:0]       lookup_bank_rsp;
  logic                                                 insert_valid;
  logic                                                 insert_ready;
  vfw_insert_req_t                                      insert_req;
  logic                                                 insert_rsp_valid;
  vfw_insert_rsp_t                                      insert_rsp;
  logic                                                 op_valid;
  logic                                                 op_ready;
  vfw_bank_req_t                                        op_req;
  logic                                                 op_rsp_valid;
  vfw_bank_rsp_t                                        op_rsp;
  logic            [           TimestampBits-1:0]       now;
  logic            [           TimestampBits-1:0]       table_now;
  logic                                                 event_valid;
  vfw_event_t                                           event_out;
  logic                                                 tracker_empty;

  // Sweeper ports, driven by the shared tag and walk phases
  logic                                                 lock_valid;
  logic                                                 lock_ready;
  vfw_lock_req_t                                        lock_req;
  logic                                                 lock_rsp_valid;
  vfw_lock_rsp_t                                        lock_rsp;
  logic                                                 release_valid;
  logic                                                 release_ready;
  logic                 [TrackerBits-1:0]               release_entry;
  logic                                                 release_revalidated;
  logic                                                 sweep_op_valid;
  logic                                                 sweep_op_ready;
  vfw_bank_req_t                                        sweep_op_req;
  logic                                                 sweep_op_rsp_valid;
  logic                                                 attach_valid;
  logic                                                 attach_ready;
  vfw_attach_cmd_t                                      attach;
  logic                                                 attach_doomed;
  vfw_attach_rsp_t                                      attach_rsp;
  logic                                                 generation_in_force;
  logic            [$clog2(CFG.buckets * Ways):0]       occupancy;
  logic            [                   Zones-1:0][15:0] token_rate;
  logic            [                   Zones-1:0][15:0] token_burst;

  assign attach_doomed = attach_rsp.doomed;

  vfw_lookup #(
      .CFG(CFG)
  ) u_lookup (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (lookup_valid),
      .in_desc         (lookup_desc),
      .in_generation   (lookup_generation),
      .in_zone         (lookup_zone),
      .hash_key        (hash_key),
      .miss_cap        (6'(MissCap)),
      .fail_open       (fail_open),
      .flush           (flush_request),
      .table_flush     (table_flush),
      .table_ready     (table_ready),
      .open            (lookup_path_open),
      .flushing        (),
      .decision_room   (decision_room),
      .tick_divider    (16'd100),
      .overflow        (OVERFLOW_REFUSE),
      .random_threshold(16'hFFFF),
      .occupancy       (occupancy),
      .token_rate      (token_rate),
      .token_burst     (token_burst),
      .search_valid    (search_valid),
      .search          (search),
      .acl_req_valid   (acl_req_valid),
      .acl_req_ready   (acl_req_ready),
      .acl_req         (acl_req),
      .acl_rsp_valid   (acl_rsp_valid),
      .acl_rsp         (acl_rsp),
      .lookup_valid    (lookup_bank_valid),
      .lookup_ready    (lookup_bank_ready),
      .lookup_req      (lookup_bank_req),
      .lookup_rsp_valid(lookup_bank_rsp_valid),
      .lookup_rsp      (lookup_bank_rsp),
      .insert_valid    (insert_valid),
      .insert_ready    (insert_ready),
      .insert_req      (insert_req),
      .insert_rsp_valid(insert_rsp_valid),
      .insert_rsp      (insert_rsp),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op_req          (op_req),
      .op_rsp_valid    (op_rsp_valid),
      .op_rsp          (op_rsp),
      .sweep_lock_valid         (lock_valid),
      .sweep_lock_ready         (lock_ready),
      .sweep_lock_req           (lock_req),
      .sweep_lock_rsp_valid     (lock_rsp_valid),
      .sweep_lock_rsp           (lock_rsp),
      .sweep_release_valid      (release_valid),
      .sweep_release_ready      (release_ready),
      .sweep_release_entry      (release_entry),
      .sweep_release_revalidated(release_revalidated),
      .sweep_op_valid           (sweep_op_valid),
      .sweep_op_ready           (sweep_op_ready),
      .sweep_op_req             (sweep_op_req),
      .sweep_op_rsp_valid       (sweep_op_rsp_valid),
      .sweep_attach_valid       (attach_valid),
      .sweep_attach_ready       (attach_ready),
      .sweep_attach             (attach),
      .sweep_attach_rsp         (attach_rsp),
      .sweep_acl_valid          (1'b0),
      .sweep_acl_ready          (),
      .sweep_acl_req            ('0),
      .sweep_acl_rsp_valid      (),
      .sweep_acl_rsp            (),
      .now             (now),
      .table_now       (table_now),
      .eof_valid       (eof_valid),
      .eof             (eof),
      .released_valid  (decision_valid),
      .released_handle (released_handle),
      .busy_valid      (busy_valid),
      .busy_result     (busy_result),
      .state_valid     (state_valid),
      .state_result    (state_result),
      .event_valid     (event_valid),
      .event_out       (event_out),
      .reopen_busy     (reopen_busy),
      .tracker_empty   (tracker_empty)
  );

  vfw_acl #(
      .CFG(CFG)
  ) u_acl (
      .clk         (clk),
      .rst_n       (rst_n),
      .search_valid(search_valid),
      .search      (search),
      .req_valid   (acl_req_valid),
      .req_ready   (acl_req_ready),
      .req         (acl_req),
      .rsp_valid   (acl_rsp_valid),
      .rsp         (acl_rsp),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd         (cmd),
      .cmd_done    (cmd_done)
  );

  vfw_conn_table #(
      .CFG(CFG)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (table_flush),
      .ready           (table_ready),
      .overflow        (OVERFLOW_REFUSE),
      .now             (table_now),
      .evict_idle      (16'd0),
      .occupancy       (occupancy),
      .lookup_valid    (lookup_bank_valid),
      .lookup_ready    (lookup_bank_ready),
      .lookup_req      (lookup_bank_req),
      .lookup_rsp_valid(lookup_bank_rsp_valid),
      .lookup_rsp      (lookup_bank_rsp),
      .insert_valid    (insert_valid),
      .insert_ready    (insert_ready),
      .insert_req      (insert_req),
      .insert_rsp_valid(insert_rsp_valid),
      .insert_rsp      (insert_rsp),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op_req          (op_req),
      .op_rsp_valid    (op_rsp_valid),
      .op_rsp          (op_rsp),
      .spare           (),
      .insert_retry    (1'b0),
      .insert_slot     ('0),
      .insert_rsp_slot (),
      .insert_rsp_retry(),
      .insert_rsp_places(),
      .flush_valid     (),
      .flush_ways      ()
  );

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  tb_lookup_model model;
  acl_loader      loader;
  int unsigned    passed;
  int unsigned    failed;
  longint         cycle;
  int unsigned    next_id;

  tb_frame        by_handle        [Ports] [64];
  bit             handle_used      [Ports] [64];
  tb_frame        desc_queue       [Ports] [ $];
  tb_frame        eof_queue        [Ports] [ $];
  longint         rx_free_at       [Ports];
  longint         last_desc        [Ports];
  int unsigned    decided_count;
  int unsigned    sent_count;
  int unsigned    busy_count;
  int unsigned    busy_hit_count;
  int unsigned    full_count;
  int unsigned    full_ways_min;
  int unsigned    full_occupancy;
  int unsigned    inflight         [Ports];
  int unsigned    admission_count;
  int unsigned    created_events;
  int unsigned    deny_events;
  vfw_event_t     create_log[$];
  vfw_event_t     deny_log[$];
  int unsigned    max_queue;
  int unsigned    appended;
  int unsigned    popped;
  int unsigned    shared_behind;
  int unsigned    deferred;
  int unsigned    reopened_by_read;
  int unsigned    deletes;
  int unsigned    provisional_deletes;
  int unsigned    flushed_count;
  int unsigned    spilled_count;
  bit             spill_full_refused;
  vfw_lock_result_e lock_answers[$];
  bit             hold_sends;
  acl_rule        rule_set[$];
  acl_rule        tcp_upper_rule;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s: cycle %0d %s", NAME, cycle, what);
    end
  endfunction

  function automatic string show(vfw_decision_t d);
    return $sformatf(
        "action %0d reason %0d source %0d zone %0d rule %0d/%0d gen %0d mirror %0d",
        d.action,
        d.reason,
        d.source,
        d.zone,
        d.rule_valid,
        d.rule,
        d.generation,
        d.mirror
    );
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $error("%s: watchdog at cycle %0d", NAME, cycle);
      $fatal(1, "FAIL: %s", NAME);
    end
  end

  // ==========================================================================
  // Parser and packet buffer stand-ins
  // ==========================================================================

  // Descriptors leave at most every other cycle per port, the parse delay
  // after the first beat. Last beats follow the frame length.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid <= '0;
      eof_valid  <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        desc_valid[p] <= 1'b0;
        eof_valid[p]  <= 1'b0;
        if (desc_queue[p].size() != 0 && desc_queue[p][0].desc_cycle <= cycle
            && last_desc[p] + 2 <= cycle) begin
          tb_frame f;
          f = desc_queue[p].pop_front();
          desc_valid[p] <= 1'b1;
          desc[p]       <= f.desc;
          last_desc[p] = cycle;
        end
        if (eof_queue[p].size() != 0 && eof_queue[p][0].eof_cycle <= cycle) begin
          tb_frame f;
          f = eof_queue[p].pop_front();
          eof_valid[p]     <= 1'b1;
          eof[p].handle    <= f.desc.handle;
          eof[p].length    <= FrameLenBits'(f.beats * 32);
          eof[p].error     <= f.error;
          eof[p].no_buffer <= 1'b0;
          f.eof_sent = 1;
          finish(f);
        end
      end
    end
  end

  // ==========================================================================
  // Window stand-in
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        if (decision_valid[p]) begin
          tb_frame f;
          int      h;
          h = decision[p].handle.index;
          check(decision[p].handle.port == 1'(p), "decision on the wrong port");
          check(handle_used[p][h], $sformatf("decision for unused handle %0d/%0d", p, h));
          if (handle_used[p][h]) begin
            f = by_handle[p][h];
            check(!f.decided, $sformatf("second decision for frame %0d", f.id));
            f.decided = 1;
            f.got = decision[p];
            f.decided_cycle = cycle;
            if (cycle - f.first_cycle > latency_max[p]) latency_max[p] = cycle - f.first_cycle;
            judge(f);
            finish(f);
          end
        end
      end
      if (u_lookup.match_valid && u_lookup.match_append) appended++;
      if (u_lookup.u_tracker.alloc_now && u_lookup.u_tracker.collide) spilled_count++;
      if (u_lookup.pop_take) popped++;
      if (op_valid && op_ready && op_req.op == BANK_DELETE) deletes++;
      if (u_lookup.pop_take && u_lookup.u_tracker.phase_q[u_lookup.pop_entry] == PHASE_ACL)
        shared_behind++;
      if (u_lookup.u_state.read_valid_q && u_lookup.u_state.op.kind == OP_APPLY) deferred++;
      if (u_lookup.u_state.read_valid_q && u_lookup.u_state.op.kind == OP_RESOLVE
          && u_lookup.u_state.step_accept && u_lookup.u_state.step_reopen)
        reopened_by_read++;
      if (event_valid) begin
        if (event_out.kind == EVENT_CREATE) created_events++;
        if (event_out.kind == EVENT_CREATE) create_log.push_back(event_out);
        if (event_out.kind == EVENT_DENY) deny_events++;
        if (event_out.kind == EVENT_DENY) deny_log.push_back(event_out);
      end
      for (int p = 0; p < Ports; p++) begin
        if (32'(u_flow_ctrl.queue_count[p]) > max_queue)
          max_queue = 32'(u_flow_ctrl.queue_count[p]);
      end
    end
  end

  // Frames in flight beside each undecided frame
  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      for (int h = 0; h < 64; h++) begin
        if (handle_used[p][h] && !by_handle[p][h].decided) begin
          if (inflight[p] - 1 > by_handle[p][h].peak_port_inflight)
            by_handle[p][h].peak_port_inflight = inflight[p] - 1;
          if (inflight[0] + inflight[1] - 1 > by_handle[p][h].peak_inflight)
            by_handle[p][h].peak_inflight = inflight[0] + inflight[1] - 1;
        end
      end
    end
  end

  // Outcome against the model. A miss may be refused for want of a tracker
  // entry, and such a frame leaves no connection behind.
  function automatic void judge(tb_frame f);
    vfw_decision_t want;
    vfw_decision_t got;
    want = f.wanted;
    got  = f.got;
    decided_count++;
    if (f.flushed && got.reason == DROP_NOT_READY && got.action == ACT_DROP) begin
      flushed_count++;
      check(got.source == SRC_FAIL_MODE, "not_ready without the fail-mode source");
      return;
    end
    if (f.busy_allowed && got.reason == DROP_CLASSIFIER_BUSY && got.action == ACT_DROP) begin
      busy_count++;
      check(got.source == SRC_FAIL_MODE, "classifier_busy without the fail-mode source");
      return;
    end

    // A frame of a connection may find no tracker entry only while its port
    // holds MISS_CAP entries or no entry is free. Residency is not modelled,
    // so every hit is taken as one that needs an entry. Idle entries stay
    // only while KeepFree entries are free, so a full tracker holds at least
    // KeepFree entries of frames in flight.
    if (f.hit && got.reason == DROP_CLASSIFIER_BUSY && got.action == ACT_DROP
        && (f.peak_port_inflight >= MissCap || f.peak_inflight >= KeepFree)) begin
      busy_count++;
      busy_hit_count++;
      check(got.source == SRC_FAIL_MODE, "classifier_busy without the fail-mode source");
      return;
    end

    // An insert may be refused once enough ways are in use to fill its two
    // buckets. The refusal keeps the ACL's rule.
    if (f.inserts && got.reason == DROP_TABLE_FULL && got.action == ACT_DROP
        && want.action != ACT_DROP) begin
      int unsigned ways;
      ways = model.ways_used();
      if (f.entries_at_decide > ways) ways = f.entries_at_decide;
      if (ways >= tb_lookup_model::full_ways(f.desc.ipv6)) begin
        full_count++;
        if (ways < full_ways_min) begin
          full_ways_min = ways;
          full_occupancy = occupancy;
        end
        check(got.source == want.source && got.zone == want.zone
                && got.rule_valid == want.rule_valid && (!want.rule_valid || got.rule == want.rule)
                && got.generation == want.generation && !got.mirror,
              $sformatf("frame %0d refused as table_full: got %s, expected the decision of %s",
                        f.id, show(got), show(want)));
        return;
      end
    end
    if (got.reason == DROP_ADMISSION) admission_count++;
    check(
        got.action == want.action && got.reason == want.reason && got.source == want.source
          && got.zone == want.zone && got.rule_valid == want.rule_valid
          && (!want.rule_valid || got.rule == want.rule) && got.mirror == want.mirror
          && (want.source == SRC_BYPASS || got.generation == want.generation),
        $sformatf(
        "frame %0d flow %0d port %0d: got %s, expected %s",
        f.id,
        f.flow,
        f.desc.handle.port,
        show(
            got
        ),
        show(
            want
        )
        ));
  endfunction

  // A frame is done once decided and fully received; the model then takes
  // its effect and the flow may send again.
  int unsigned flow_busy    [int unsigned];
  longint      flow_ready_at[int unsigned];

  function automatic void finish(tb_frame f);
    if (!(f.decided && f.eof_sent)) return;
    if (!f.committed) model.commit(f);
    handle_used[f.desc.handle.port][f.desc.handle.index] = 0;
    inflight[f.desc.handle.port]--;
    if (f.flow >= 0) begin
      flow_busy[f.flow]     = 0;
      flow_ready_at[f.flow] = cycle + FlowGuard;
    end
  endfunction

  // ==========================================================================
  // Frame sending
  // ==========================================================================

  function automatic int free_handle(int port);
    for (int h = 0; h < 64; h++) begin
      int k;
      k = (h + int'(next_id)) % 64;
      if (!handle_used[port][k]) return k;
    end
    return -1;
  endfunction

  // Starts a frame on its port as soon as the port and a handle are free
  int unsigned pending_sends;

  task automatic send(tb_frame f, int port);
    int h;
    pending_sends++;
    while (rx_free_at[port] > cycle || free_handle(port) < 0 || hold_sends) @(posedge clk);
    h = free_handle(port);
    f.id = next_id++;
    f.desc.handle = '{port: 1'(port), index: WindowBits'(h)};
    handle_used[port][h] = 1;
    inflight[port]++;
    by_handle[port][h] = f;
    f.peak_port_inflight = 0;
    f.peak_inflight = 0;
    f.first_cycle = cycle;
    f.desc_cycle = cycle + ParseDelay;
    f.eof_cycle = cycle + f.beats - 1;
    rx_free_at[port] = f.eof_cycle + 1;
    if (!f.preset) model.decide(f);
    desc_queue[port].push_back(f);
    eof_queue[port].push_back(f);
    sent_count++;
    pending_sends--;
  endtask

  // ==========================================================================
  // Flows
  // ==========================================================================

  typedef struct {
    bit                tcp;
    bit [7:0]          protocol;
    bit                ipv6;
    bit [AddrBits-1:0] addr[2];
    bit [15:0]         port[2];
    int unsigned       zone;
    int unsigned       sent;
  } flow_t;

  flow_t flows[FlowCount];

  function automatic bit [AddrBits-1:0] v4(bit [31:0] a);
    return {80'd0, 16'hFFFF, a};
  endfunction

  function automatic void make_flows();
    for (int i = 0; i < FlowCount; i++) begin
      int kind;
      kind = $urandom_range(0, 9);
      flows[i].ipv6 = $urandom_range(0, 3) == 0;
      for (int s = 0; s < 2; s++) begin
        bit [31:0] host;
        host = 32'h0A00_0000 | 32'($urandom_range(1, 40));
        flows[i].addr[s] = flows[i].ipv6 ? {16'hFD00, 80'($urandom), host} : v4(host);
        flows[i].port[s] = 16'($urandom_range(1000, 1100));
      end
      flows[i].port[1] = (kind < 2) ? 16'd23 : (kind < 3) ? 16'd53 : flows[i].port[1];
      if (kind < 6) begin
        flows[i].tcp = 1;
        flows[i].protocol = ProtoTcp;
      end else if (kind < 9) begin
        flows[i].protocol = ProtoUdp;
      end else begin
        flows[i].protocol = ProtoIcmp;
      end
      flows[i].zone = ($urandom_range(0, 7) == 0) ? StatelessZone : StatefulZone;
      flows[i].sent = 0;
    end
  endfunction

  // Next segment of a flow, built from the model's view of the connection so
  // that most segments are valid, with some strays and bad ones mixed in
  function automatic tb_frame next_frame(int i, int side, int stray_percent);
    tb_frame     f;
    vfw_desc_t   d;
    string       key;
    bit          upper;
    tb_tcp_model tcp;
    f = new();
    f.flow = i;
    d = '0;
    d.status = PARSE_OK;
    d.zone = flows[i].zone;
    d.ipv6 = flows[i].ipv6;
    d.protocol = flows[i].protocol;
    d.l4_valid = 1;
    d.src_addr = flows[i].addr[side];
    d.dst_addr = flows[i].addr[1-side];
    d.src_port = flows[i].port[side];
    d.dst_port = flows[i].port[1-side];
    d.window = 16'($urandom_range(1000, 65535));
    d.payload_len = FrameLenBits'($urandom_range(0, 3) == 0 ? $urandom_range(1, 1400) : 0);
    d.frag = FRAG_NONE;
    if (flows[i].tcp) begin
      key = tb_lookup_model::key_of(d, upper);
      tcp = model.conns.exists(key) ? model.conns[key].tcp : null;
      if (tcp == null || tcp.code == TCP_NONE) begin
        d.tcp_flags = ($urandom_range(0, 99) < stray_percent) ? 8'h10 : 8'h02;
        d.seq = $urandom;
        d.wscale_valid = $urandom_range(0, 1);
        d.wscale = 4'($urandom_range(0, 14));
        d.payload_len = 0;
      end else begin
        int s;
        s = upper;
        if (tcp.code == TCP_SYN_SENT) begin
          d.tcp_flags = (upper != tcp.orig) ? 8'h12 : 8'h02;
          d.seq = (upper != tcp.orig) ? $urandom : tcp.edge_of[s] - 1;
          d.ack = tcp.edge_of[1-s];
          d.payload_len = 0;
        end else begin
          d.tcp_flags = 8'h10;
          d.seq = tcp.edge_of[s];
          d.ack = tcp.edge_of[1-s];
          if ($urandom_range(0, 19) == 0) d.tcp_flags = 8'h11;
          if ($urandom_range(0, 29) == 0) d.tcp_flags = 8'h14;
        end
        if ($urandom_range(0, 99) < stray_percent) d.seq = d.seq + 32'h4000_0000;
      end
    end else if (flows[i].protocol == ProtoIcmp) begin
      // Echo requests from side 0, replies from side 1, as the parser gives
      // them: {type, code} and the identifier
      d.src_port = side ? 16'h0000 : 16'h0800;
      d.dst_port = flows[i].port[0];
    end
    f.desc  = d;
    f.beats = ($urandom_range(0, 3) == 0) ? $urandom_range(6, 60) : $urandom_range(2, 3);
    return f;
  endfunction

  // ==========================================================================
  // Rules
  // ==========================================================================

  function automatic acl_rule rule_for(int zone, int protocol, int lo, int hi, vfw_action_e action,
                                       bit mirror);
    acl_rule r;
    r = new();
    if (zone >= 0) begin
      r.value.zone = ZoneBits'(zone);
      r.mask.zone  = '1;
    end
    if (protocol >= 0) begin
      r.value.protocol = 8'(protocol);
      r.mask.protocol  = '1;
    end
    r.lo[1]  = lo;
    r.hi[1]  = hi;
    r.action = action;
    r.mirror = mirror;
    return r;
  endfunction

  task automatic load_rules();
    acl_rule     set    [$];
    int unsigned slot_of[$];
    acl_rule     r;
    set.push_back(rule_for(StatefulZone, ProtoUdp, 7777, 7777, ACT_DROP, 0));
    r = rule_for(StatefulZone, ProtoUdp, 0, 65535, ACT_FORWARD, 0);
    r.lo[0] = 7777;
    r.hi[0] = 7777;
    set.push_back(r);
    set.push_back(rule_for(-1, ProtoTcp, 23, 23, ACT_DROP, 0));
    set.push_back(rule_for(StatefulZone, ProtoUdp, 53, 53, ACT_PUNT, 0));
    r = rule_for(-1, -1, 0, 65535, ACT_DROP, 0);
    r.value.src_addr = v4(32'h0A00_0007);
    r.mask.src_addr = '1;
    set.push_back(r);
    set.push_back(rule_for(StatefulZone, ProtoTcp, 1000, 1060, ACT_FORWARD, 1));
    set.push_back(rule_for(-1, ProtoUdp, 1000, 1040, ACT_FORWARD, 0));
    set.push_back(rule_for(StatelessZone, -1, 1050, 1100, ACT_FORWARD, 1));
    set.push_back(rule_for(StatefulZone, ProtoIcmp, 0, 65535, ACT_FORWARD, 0));
    r = rule_for(StatefulZone, ProtoTcp, 1061, 1100, ACT_FORWARD, 0);
    set.push_back(r);
    tcp_upper_rule = r;
    // Echo requests alone, by their {type, code}
    r = rule_for(EchoZone, ProtoIcmp, 0, 65535, ACT_FORWARD, 0);
    r.lo[0] = 16'h0800;
    r.hi[0] = 16'h08FF;
    set.push_back(r);
    r = rule_for(EchoZone, ProtoIcmpV6, 0, 65535, ACT_FORWARD, 0);
    r.lo[0] = 16'h8000;
    r.hi[0] = 16'h80FF;
    set.push_back(r);
    icmp_key_rules(set);
    rule_set = set;
    loader.init_tables();
    void'(loader.fresh_build(1'b0, set, slot_of));
    foreach (slot_of[k]) model.rules[slot_of[k]] = set[k];
    send_commands();
  endtask

  task automatic send_commands();
    while (loader.commands.size() != 0) begin
      cmd_valid <= 1'b1;
      cmd       <= loader.commands[0];
      @(posedge clk);
      while (!cmd_ready) @(posedge clk);
      void'(loader.commands.pop_front());
    end
    cmd_valid <= 1'b0;
    repeat (20) @(posedge clk);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic wait_idle(int limit = 20000);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = 0;
      for (int p = 0; p < Ports; p++) begin
        busy |= desc_queue[p].size() != 0 || eof_queue[p].size() != 0;
        for (int h = 0; h < 64; h++) busy |= handle_used[p][h];
      end
      if (!busy && pending_sends == 0) begin
        repeat (40) @(posedge clk);
        return;
      end
      @(posedge clk);
      waited++;
    end
    check(0, "lookup path did not go idle");
  endtask

  // Random flows on both ports; each flow sends a frame only when its
  // previous frame is done, so the model sees one order of events.
  task automatic random_phase(int frames, int stray_percent, int error_percent);
    int sent;
    sent = 0;
    while (sent < frames) begin
      int i;
      i = $urandom_range(0, FlowCount - 1);
      if (!flow_busy.exists(i)) flow_busy[i] = 0;
      if (!flow_ready_at.exists(i)) flow_ready_at[i] = 0;
      if (hold_sends || flow_busy[i] || flow_ready_at[i] > cycle) begin
        if ($urandom_range(0, 3) == 0) @(posedge clk);
        continue;
      end
      begin
        tb_frame f;
        int      side;
        side = $urandom_range(0, 1);
        f = next_frame(i, side, stray_percent);
        f.error = $urandom_range(0, 99) < error_percent;
        flow_busy[i] = 1;
        fork
          automatic tb_frame frame = f;
          automatic int port = $urandom_range(0, 1);
          send(frame, port);
        join_none
        sent++;
      end
      if ($urandom_range(0, 1) == 0) @(posedge clk);
    end
  endtask

  // Frames that need no lookup, mixed with lookups on the same ports
  task automatic bypass_phase(int frames);
    for (int k = 0; k < frames; k++) begin
      tb_frame f;
      f = next_frame($urandom_range(0, FlowCount - 1), 0, 0);
      f.flow = -1;
      f.desc.zone = BypassZone;
      f.beats = 2;
      fork
        automatic tb_frame frame = f;
        automatic int port = k % 2;
        send(frame, port);
      join_none
      @(posedge clk);
    end
  endtask

  // Non-first fragments go to the ACL with zero ports
  task automatic fragment_phase(int frames);
    for (int k = 0; k < frames; k++) begin
      tb_frame f;
      f = next_frame($urandom_range(0, FlowCount - 1), 0, 0);
      f.flow = -1;
      f.desc.frag = FRAG_NONFIRST;
      f.desc.src_port = 0;
      f.desc.dst_port = 0;
      f.desc.zone = StatefulZone;
      fork
        automatic tb_frame frame = f;
        automatic int port = k % 2;
        send(frame, port);
      join_none
      repeat (3) @(posedge clk);
    end
  endtask

  // ==========================================================================
  // Frames that meet on one flow
  // ==========================================================================

  function automatic tb_frame directed(bit [31:0] src, bit [15:0] sport, bit [31:0] dst,
                                       bit [15:0] dport, bit [7:0] protocol, bit [7:0] flags,
                                       bit [31:0] seq, bit [31:0] ack);
    tb_frame f;
    f = new();
    f.flow = -1;
    f.desc = '0;
    f.desc.status = PARSE_OK;
    f.desc.zone = StatefulZone;
    f.desc.protocol = protocol;
    f.desc.l4_valid = 1;
    f.desc.src_addr = v4(src);
    f.desc.dst_addr = v4(dst);
    f.desc.src_port = sport;
    f.desc.dst_port = dport;
    f.desc.tcp_flags = flags;
    f.desc.seq = seq;
    f.desc.ack = ack;
    f.desc.window = 16'd20000;
    f.beats = 2;
    return f;
  endfunction

  // The expected outcomes of a group are taken from the model in the order
  // the specification processes the frames, each seeing the effect of the
  // ones before it.
  function automatic void expect_in_order(tb_frame group[$]);
    foreach (group[k]) begin
      model.decide(group[k]);
      group[k].preset = 1;
      group[k].got = group[k].wanted;
      model.commit(group[k]);
      group[k].committed = 1;
    end
  endfunction

  task automatic send_group(tb_frame group[$], int ports[$], int gaps[$]);
    foreach (group[k]) begin
      fork
        automatic tb_frame frame = group[k];
        automatic int port = ports[k];
        send(frame, port);
      join_none
      repeat (gaps[k]) @(posedge clk);
    end
    @(posedge clk);
    wait_idle();
  endtask

  // A new flow's first frame on an idle path, first beat to decision
  longint syn_latency;

  task automatic idle_syn();
    tb_frame group[$];
    group = '{
        directed(32'h0A05_0001, 16'd1010, 32'h0A05_0002, 16'd1020, ProtoTcp, 8'h02, 32'd10, 32'd0)
    };
    expect_in_order(group);
    send_group(group, '{0}, '{0});
    syn_latency = group[0].decided_cycle - group[0].first_cycle;
    $display("%s: new flow on an idle path, first beat to decision %0d cycles", NAME, syn_latency);
  endtask

  // New flows of the stateful zone: an allowed SYN, an allowed UDP frame and
  // a denied UDP frame, on both ports
  task automatic admission_cases(int rounds);
    tb_frame group[$];
    bit [31:0] a;
    bit [31:0] b;
    for (int round = 0; round < rounds; round++) begin
      a = 32'h0A07_0000 + 32'(round * 4);
      b = a + 1;
      group = '{
          directed(a, 16'(1010 + round), b, 16'd1020, ProtoTcp, 8'h02, 32'd100, 32'd0),
          directed(a, 16'(5000 + round), b, 16'd6000, ProtoUdp, 8'h00, 32'd0, 32'd0),
          directed(b, 16'(5000 + round), a, 16'd7777, ProtoUdp, 8'h00, 32'd0, 32'd0)
      };
      expect_in_order(group);
      send_group(group, '{0, 1, 0}, '{0, 1, 0});
    end
  endtask

  // New UDP flows on both ports, enough to leave fewer than 16 tracker
  // entries free, so that every clean idle entry is released
  task automatic fill_tracker(int round);
    tb_frame group[$];
    int      ports[$];
    int      gaps [$];
    for (int k = 0; k < 56; k++) begin
      bit [31:0] a;
      a = 32'h0A0A_0000 + 32'(round * 256 + k * 2);
      group.push_back(directed(a, 16'd3000, a + 1, 16'd4000, ProtoUdp, 8'h00, 32'd0, 32'd0));
      ports.push_back(k % 2);
      gaps.push_back(1);
    end
    expect_in_order(group);
    send_group(group, ports, gaps);
  endtask

  task automatic merge_cases();
    tb_frame group[$];
    bit [31:0] a;
    bit [31:0] b;
    for (int round = 0; round < 8; round++) begin
      a = 32'h0A01_0000 + 32'(round * 4);
      b = a + 1;

      // SYN+ACK reaching the lookup while its SYN is still in the ACL
      group = '{
          directed(a, 16'd1010, b, 16'd1020, ProtoTcp, 8'h02, 32'd1000, 32'd0),
          directed(b, 16'd1020, a, 16'd1010, ProtoTcp, 8'h12, 32'd5000, 32'd1001)
      };
      expect_in_order(group);
      send_group(group, '{0, 1}, '{1, 0});
      group = '{directed(a, 16'd1010, b, 16'd1020, ProtoTcp, 8'h10, 32'd1001, 32'd5001)};
      expect_in_order(group);
      send_group(group, '{0}, '{0});

      // Stray ACK with a SYN of the same direction right behind it
      group = '{
          directed(a, 16'd1030, b, 16'd1040, ProtoTcp, 8'h10, 32'd7000, 32'd9),
          directed(a, 16'd1030, b, 16'd1040, ProtoTcp, 8'h02, 32'd7000, 32'd0)
      };
      expect_in_order(group);
      send_group(group, '{0, 0}, '{1, 0});

      // Asymmetric rules: A to B denied, B to A allowed. The second A to B
      // frame shares the deny, the reply opens the connection.
      group = '{
          directed(a, 16'd2000 + 16'(round), b, 16'd7777, ProtoUdp, 8'h00, 32'd0, 32'd0),
          directed(a, 16'd2000 + 16'(round), b, 16'd7777, ProtoUdp, 8'h00, 32'd0, 32'd0),
          directed(b, 16'd7777, a, 16'd2000 + 16'(round), ProtoUdp, 8'h00, 32'd0, 32'd0)
      };
      expect_in_order(group);
      send_group(group, '{0, 0, 1}, '{1, 1, 0});

      // The same with the TCP drop rule, whose slot is not 0, so that the
      // shared deny must carry the first frame's rule number
      group = '{
          directed(a, 16'd3000 + 16'(round), b, 16'd23, ProtoTcp, 8'h02, 32'd1, 32'd0),
          directed(a, 16'd3000 + 16'(round), b, 16'd23, ProtoTcp, 8'h02, 32'd1, 32'd0)
      };
      expect_in_order(group);
      send_group(group, '{0, 0}, '{1, 0});

      // A long SYN that ends in error while its SYN+ACK waits behind it: the
      // SYN+ACK is checked against the provisional connection, which is
      // deleted at the SYN's last beat, so a later ACK finds none
      group = '{
          directed(a, 16'd1044, b, 16'd1045, ProtoTcp, 8'h02, 32'd3000, 32'd0),
          directed(b, 16'd1045, a, 16'd1044, ProtoTcp, 8'h12, 32'd8000, 32'd3001)
      };
      group[0].beats = 70;
      group[0].error = 1;
      model.decide(group[0]);
      group[0].preset = 1;
      group[0].got = group[0].wanted;
      group[0].error = 0;
      model.commit(group[0]);
      group[0].error = 1;
      model.decide(group[1]);
      group[1].preset = 1;
      group[1].got = group[1].wanted;
      model.commit(group[1]);
      group[1].committed = 1;
      begin
        bit    upper;
        string key;
        key = tb_lookup_model::key_of(group[0].desc, upper);
        model.conns.delete(key);
      end
      group[0].committed = 1;
      send_group(group, '{0, 1}, '{2, 0});
      group = '{directed(a, 16'd1044, b, 16'd1045, ProtoTcp, 8'h10, 32'd3001, 32'd8001)};
      expect_in_order(group);
      send_group(group, '{0}, '{0});

      // A connection closed by a RST and reopened by a later SYN of its
      // originator, which is looked up in the ACL again
      group = '{
          directed(a, 16'd1050, b, 16'd1051, ProtoTcp, 8'h02, 32'd100, 32'd0),
          directed(b, 16'd1051, a, 16'd1050, ProtoTcp, 8'h12, 32'd900, 32'd101),
          directed(a, 16'd1050, b, 16'd1051, ProtoTcp, 8'h10, 32'd101, 32'd901),
          directed(a, 16'd1050, b, 16'd1051, ProtoTcp, 8'h04, 32'd101, 32'd0),
          directed(a, 16'd1050, b, 16'd1051, ProtoTcp, 8'h02, 32'd5000, 32'd0),
          directed(b, 16'd1051, a, 16'd1050, ProtoTcp, 8'h12, 32'd7000, 32'd5001)
      };
      foreach (group[k]) begin
        tb_frame one[$];
        // In the later rounds the closed connection leaves the tracker
        // before the SYN, which then finds it by a bucket read
        if (k == 4 && round >= 4) fill_tracker(round);
        one = '{group[k]};
        expect_in_order(one);
        send_group(one, '{k % 2}, '{0});
      end
      check(group[4].wanted.source == SRC_RULE, "reopening SYN not taken to the ACL by the model");

      // Both directions of a UDP flow back to back on both ports
      group.delete();
      for (int k = 0; k < 12; k++) begin
        group.push_back(directed(
                        k % 2 ? a : b,
                        k % 2 ? 16'd1001 : 16'd1002,
                        k % 2 ? b : a,
                        k % 2 ? 16'd1002 : 16'd1001,
                        ProtoUdp,
                        8'h00,
                        32'd0,
                        32'd0
                        ));
      end
      // The first frame opens the flow on its own, the rest follow at once
      expect_in_order(group);
      send_group(group[0:0], '{0}, '{0});
      send_group(group[1:$], '{1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1},
                 '{2, 0, 2, 0, 2, 0, 2, 0, 2, 0, 2});
    end
  endtask

  // ==========================================================================
  // Reopened connections
  // ==========================================================================

  function automatic bit [AddrBits-1:0] v6(bit [31:0] a);
    return {16'hFD00, 16'h1234, 32'h5678_9ABC, 32'hDEF0_1357, a};
  endfunction

  function automatic tb_frame directed6(bit [31:0] src, bit [15:0] sport, bit [31:0] dst,
                                        bit [15:0] dport, bit [7:0] flags, bit [31:0] seq,
                                        bit [31:0] ack);
    tb_frame f;
    f = directed(src, sport, dst, dport, ProtoTcp, flags, seq, ack);
    f.desc.ipv6 = 1;
    f.desc.src_addr = v6(src);
    f.desc.dst_addr = v6(dst);
    return f;
  endfunction

  // One frame at a time, each decided by the model after the one before
  task automatic send_one(tb_frame f, int port);
    tb_frame one[$];
    one = '{f};
    expect_in_order(one);
    send_group(one, '{port}, '{0});
  endtask

  // The create record of a frame's connection holds both endpoints of its
  // key in full, the lower one first as section 7.1 orders them
  function automatic void check_create(tb_frame f, vfw_event_t e, string what);
    bit [143:0] src;
    bit [143:0] dst;
    bit [143:0] lower;
    bit [143:0] upper;
    src   = {f.desc.src_addr, f.desc.src_port};
    dst   = {f.desc.dst_addr, f.desc.dst_port};
    lower = (src > dst) ? dst : src;
    upper = (src > dst) ? src : dst;
    check(e.kind == EVENT_CREATE && e.ipv6 == f.desc.ipv6 && e.protocol == f.desc.protocol
            && {e.lower_addr, e.lower_port} == lower && {e.upper_addr, e.upper_port} == upper,
          $sformatf("%s: create record %h/%h to %h/%h, expected %h to %h", what, e.lower_addr,
                    e.lower_port, e.upper_addr, e.upper_port, lower, upper));
  endfunction

  // A reopening SYN whose last beat carries the error flag, with its last
  // beat in before the ACL answer (2 beats) or after it (70 beats), leaves
  // the connection as it was, and the segment after it is checked by the
  // connection
  task automatic errored_reopen(tb_frame syn, int beats, tb_frame after, string what);
    int unsigned occupancy_before;
    int          creates_before;
    occupancy_before = occupancy;
    creates_before   = create_log.size();
    syn.beats = beats;
    syn.error = 1;
    send_one(syn, 0);
    check(syn.wanted.source == SRC_RULE && syn.wanted.action == ACT_FORWARD,
          $sformatf("%s, %0d beats: the model does not take the SYN to the ACL", what, beats));
    check(occupancy == occupancy_before, $sformatf(
          "%s, %0d beats: occupancy %0d after the SYN, %0d before", what, beats, occupancy,
          occupancy_before));
    check(create_log.size() == creates_before, $sformatf(
          "%s, %0d beats: %0d create records", what, beats, create_log.size() - creates_before));
    send_one(after, 0);
    check(after.wanted.source == SRC_CONN && after.wanted.action == ACT_FORWARD,
          $sformatf("%s, %0d beats: the model does not forward the next segment", what, beats));
  endtask

  // An ICMP (family 0) or ICMPv6 (family 1) message of the echo zone, with
  // {type, code} in the source port and the identifier in the destination port
  function automatic tb_frame echo_frame(int family, bit [31:0] src, bit [15:0] type_code,
                                         bit [31:0] dst, bit [15:0] ident);
    tb_frame f;
    f = directed(src, type_code, dst, ident, family ? ProtoIcmpV6 : ProtoIcmp, 8'h00, 32'd0,
                 32'd0);
    f.desc.zone = EchoZone;
    if (family) begin
      f.desc.ipv6     = 1;
      f.desc.src_addr = v6(src);
      f.desc.dst_addr = v6(dst);
    end
    return f;
  endfunction

  // An echo request and its reply share one key (section 7.1) in a zone
  // whose rules allow echo requests alone: the reply is forwarded by the
  // request's connection and takes no way of its own. Another ICMP message
  // of the same hosts has a key of its own and is denied.
  task automatic echo_cases();
    bit [31:0]   a;
    bit [31:0]   b;
    tb_frame     f;
    int unsigned occupancy_before;
    a = 32'h0A0F_0001;
    b = 32'h0A0F_0002;
    for (int family = 0; family < 2; family++) begin
      f = echo_frame(family, a, family ? 16'h8000 : 16'h0800, b, 16'h1234);
      send_one(f, 0);
      check(f.wanted.source == SRC_RULE && f.wanted.action == ACT_FORWARD,
            $sformatf("echo %0d: the model does not allow the request", family));
      occupancy_before = occupancy;

      f = echo_frame(family, b, family ? 16'h8100 : 16'h0000, a, 16'h1234);
      send_one(f, 1);
      check(f.wanted.source == SRC_CONN && f.wanted.action == ACT_FORWARD,
            $sformatf("echo %0d: the model does not forward the reply by the connection", family));
      check(occupancy == occupancy_before, $sformatf(
            "echo %0d: occupancy %0d after the reply, %0d before", family, occupancy,
            occupancy_before));

      f = echo_frame(family, b, family ? 16'h0104 : 16'h0301, a, 16'h0000);
      send_one(f, 1);
      check(f.wanted.reason == DROP_ACL_DENY,
            $sformatf("echo %0d: the model does not deny the other message", family));
    end
  endtask

  // An IPv4 connection closed by a RST and an IPv6 one taken to time_wait,
  // each met by errored reopening SYNs. The IPv6 one is then released from
  // the tracker and reopened by a SYN found by a bucket read.
  task automatic reopen_cases();
    bit [31:0] a;
    bit [31:0] b;
    tb_frame   syn;
    int        creates_before;
    a = 32'h0A0C_0011;
    b = 32'h0A0C_0012;
    send_one(directed(a, 16'd1054, b, 16'd1055, ProtoTcp, 8'h02, 32'd100, 32'd0), 0);
    send_one(directed(b, 16'd1055, a, 16'd1054, ProtoTcp, 8'h12, 32'd900, 32'd101), 1);
    send_one(directed(a, 16'd1054, b, 16'd1055, ProtoTcp, 8'h10, 32'd101, 32'd901), 0);
    send_one(directed(a, 16'd1054, b, 16'd1055, ProtoTcp, 8'h04, 32'd101, 32'd0), 0);
    for (int k = 0; k < 2; k++) begin
      if (k == 1) fill_tracker(9);
      errored_reopen(directed(a, 16'd1054, b, 16'd1055, ProtoTcp, 8'h02, 32'd5000, 32'd0),
                     k ? 70 : 2,
                     directed(a, 16'd1054, b, 16'd1055, ProtoTcp, 8'h04, 32'd101, 32'd0),
                     "SYN after a RST");
    end
    creates_before = create_log.size();
    syn = directed(a, 16'd1054, b, 16'd1055, ProtoTcp, 8'h02, 32'd5000, 32'd0);
    send_one(syn, 0);
    check(create_log.size() == creates_before + 1, $sformatf(
          "IPv4 reopen: %0d create records", create_log.size() - creates_before));
    if (create_log.size() > creates_before) check_create(syn, create_log[$], "IPv4 reopen");

    a = 32'h0A0C_0001;
    b = 32'h0A0C_0002;
    send_one(directed6(a, 16'd1052, b, 16'd1053, 8'h02, 32'd100, 32'd0), 0);
    send_one(directed6(b, 16'd1053, a, 16'd1052, 8'h12, 32'd900, 32'd101), 1);
    send_one(directed6(a, 16'd1052, b, 16'd1053, 8'h10, 32'd101, 32'd901), 0);
    send_one(directed6(a, 16'd1052, b, 16'd1053, 8'h11, 32'd101, 32'd901), 0);
    send_one(directed6(b, 16'd1053, a, 16'd1052, 8'h11, 32'd901, 32'd102), 1);
    send_one(directed6(a, 16'd1052, b, 16'd1053, 8'h10, 32'd102, 32'd902), 0);
    for (int k = 0; k < 2; k++) begin
      errored_reopen(directed6(a, 16'd1052, b, 16'd1053, 8'h02, 32'd100_102, 32'd0),
                     k ? 70 : 2, directed6(a, 16'd1052, b, 16'd1053, 8'h10, 32'd102, 32'd902),
                     "SYN in time_wait");
    end
    fill_tracker(8);

    creates_before = create_log.size();
    syn = directed6(a, 16'd1052, b, 16'd1053, 8'h02, 32'd100_102, 32'd0);
    syn.beats = 70;
    send_one(syn, 0);
    check(syn.wanted.source == SRC_RULE && syn.wanted.action == ACT_FORWARD,
          "IPv6 reopen: the model does not reopen the connection");
    check(create_log.size() == creates_before + 1, $sformatf(
          "IPv6 reopen: %0d create records", create_log.size() - creates_before));
    if (create_log.size() > creates_before) check_create(syn, create_log[$], "IPv6 reopen");
    syn = directed6(b, 16'd1053, a, 16'd1052, 8'h12, 32'd7000, 32'd100_103);
    send_one(syn, 1);
    check(syn.wanted.source == SRC_CONN && syn.wanted.action == ACT_FORWARD,
          "IPv6 reopen: the model does not take the SYN+ACK");
  endtask

  // ==========================================================================
  // Keys that share a tracker tag
  // ==========================================================================

  // The tag comes from the keyed hashes, so keys that share one are made by
  // forcing the key stage's tag to one value for every key of a round

  // Three flows whose keys share a tag, so that one entry holds the tag and
  // two take the spill slots. Each flow's reply follows at once, and a third
  // frame comes after the entries went idle.
  logic [31:0] shared_tag;

  task automatic tag_collision_cases();
    shared_tag = 32'h5EED_0000;
    force u_lookup.u_key.tag = shared_tag;
    for (int round = 0; round < 4; round++) begin
      tb_frame   group[$];
      bit [31:0] a;
      bit [31:0] b;
      bit [ 7:0] protocol;
      protocol = (round % 2) ? ProtoTcp : ProtoUdp;
      shared_tag = 32'h5EED_0000 + 32'(round);
      group.delete();
      for (int k = 0; k < 3; k++) begin
        a = 32'h0A0D_0000 + 32'(round * 256) ^ (k == 0 ? 32'h0 : 32'h8 << k);
        b = 32'h0A0E_0000 + 32'(round * 256) ^ (k == 0 ? 32'h0 : 32'h1 << (k - 1));
        group.push_back(directed(a, 16'd1010, b, 16'd1020, protocol, 8'h02, 32'd100, 32'd0));
      end
      for (int k = 0; k < 3; k++) begin
        group.push_back(directed(group[k].desc.dst_addr[31:0], 16'd1020,
                                 group[k].desc.src_addr[31:0], 16'd1010, protocol, 8'h12,
                                 32'd900, 32'd101));
      end
      expect_in_order(group);
      send_group(group, '{0, 1, 0, 1, 0, 1}, '{0, 1, 0, 0, 1, 0});
      group = group[0:2];
      foreach (group[k]) begin
        group[k] = directed(group[k].desc.src_addr[31:0], 16'd1010, group[k].desc.dst_addr[31:0],
                            16'd1020, protocol, 8'h10, 32'd101, 32'd901);
      end
      expect_in_order(group);
      send_group(group, '{1, 0, 1}, '{0, 1, 0});
    end
    release u_lookup.u_key.tag;
  endtask

  // A miss or a lock of a key whose tag a live entry holds, while both spill
  // slots hold live entries, gets no entry although entries are free. Four
  // new UDP flows share a tag: the first holds it, the next two take the
  // spill slots and the fourth is refused as classifier_busy. A lock of a
  // fifth key is answered as full while the three are live. Once they have
  // gone idle, only the first stays, and the lock is granted a spill slot.
  task automatic spill_full_cases();
    tb_frame     group[$];
    vfw_key_t    lock_key;
    int unsigned waited;
    bit          seen_full;

    shared_tag = 32'h5EED_F000;
    force u_lookup.u_key.tag = shared_tag;
    check(u_lookup.u_tracker.u_match.spill_used == '0, "spill slots in use before the round");
    group.delete();
    for (int k = 0; k < 4; k++) begin
      group.push_back(directed(32'h0A0F_0000 + 32'(k * 16), 16'd2010, 32'h0A0F_8000 + 32'(k),
                               16'd2020, ProtoUdp, 8'h00, 32'd0, 32'd0));
    end
    lock_key            = '0;
    lock_key.zone       = StatefulZone;
    lock_key.protocol   = ProtoUdp;
    lock_key.lower_addr = v4(32'h0A0F_4000);
    lock_key.upper_addr = v4(32'h0A0F_C000);
    lock_key.lower_port = 16'd2010;
    lock_key.upper_port = 16'd2020;
    expect_in_order(group);

    fork
      send_group(group, '{0, 1, 0, 1}, '{0, 1, 0, 0});
      begin
        // Lock once both slots hold live entries
        waited = 0;
        while (u_lookup.u_tracker.u_match.spill_used != '1 && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        check(waited < 2000, "spill slots never both in use");
        lock_request(lock_key, seen_full);
        check(seen_full, "lock of a shared tag with both spill slots in use was not answered full");
      end
    join

    foreach (group[k]) begin
      if (k < 3) begin
        check(group[k].got.reason != DROP_CLASSIFIER_BUSY, $sformatf(
              "flow %0d of a shared tag refused with a spill slot free", k));
      end else begin
        check(group[k].got.action == ACT_DROP && group[k].got.reason == DROP_CLASSIFIER_BUSY,
              $sformatf("fourth flow of a shared tag: got %s, expected classifier_busy",
                        show(group[k].got)));
      end
    end
    spill_full_refused = group[3].got.reason == DROP_CLASSIFIER_BUSY;

    // The spilled entries have gone, and the lock now takes a slot
    check(u_lookup.u_tracker.u_match.spill_used == '0, "spill slots still in use once idle");
    lock_request(lock_key, seen_full);
    check(!seen_full, "lock of a shared tag refused with a spill slot free");
    release u_lookup.u_key.tag;
  endtask

  // One lock request and its answer, driven and sampled at the falling edge.
  // A granted entry is released at once.
  task automatic lock_request(vfw_key_t key, output bit full);
    vfw_lock_rsp_t answer;
    int unsigned   waited;
    full = 0;
    @(negedge clk);
    lock_req     = '0;
    lock_req.key = key;
    lock_valid   = 1'b1;
    while (!lock_ready) @(negedge clk);
    @(negedge clk);
    lock_valid = 1'b0;
    waited     = 0;
    while (!lock_rsp_valid && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(lock_rsp_valid, "lock request not answered");
    answer = lock_rsp;
    full   = answer.result == LOCK_FULL;
    lock_answers.push_back(answer.result);
    if (answer.result == LOCK_GRANTED) begin
      @(negedge clk);
      release_valid = 1'b1;
      release_entry = answer.entry;
      while (!release_ready) @(negedge clk);
      @(negedge clk);
      release_valid = 1'b0;
    end
    repeat (4) @(posedge clk);
  endtask

  // ==========================================================================
  // Stateless entries
  // ==========================================================================

  // One frame on an idle path, with the number of ACL lookups it must make
  task automatic stateless_frame(tb_frame f, int port, int lookups, string what);
    tb_frame one[$];
    longint lookups_before;
    f.desc.zone = StatelessZone;
    one = '{f};
    expect_in_order(one);
    lookups_before = acl_starts;
    send_group(one, '{port}, '{0});
    check(f.got.action == f.wanted.action && f.got.reason == f.wanted.reason, $sformatf(
          "%s: got %s, expected %s", what, show(f.got), show(f.wanted)));
    check(acl_starts - lookups_before == lookups, $sformatf(
          "%s: %0d ACL lookups, expected %0d", what, acl_starts - lookups_before, lookups));
  endtask

  // A direction that holds a decision takes it with no ACL lookup, and only
  // the first frame of each direction is looked up. Twelve keys that differ
  // only in protocol are then placed, which needs more ways than one key's
  // two buckets hold, and their second frames take the entries' decisions.
  task automatic stateless_cases();
    bit [7:0] protocols[12] = '{2, 4, 41, 47, 50, 51, 88, 89, 103, 112, 115, 132};
    for (int round = 0; round < 2; round++) begin
      bit [31:0] a;
      bit [31:0] b;
      a = 32'h0A08_0000 + 32'(round * 4);
      b = a + 1;

      // Decisions per direction
      for (int k = 0; k < 6; k++) begin
        tb_frame f;
        bit      reply;
        reply = k inside {3, 4};
        f = reply ? directed(b, 16'd1060, a, 16'd1001, ProtoUdp, 8'h00, 32'd0, 32'd0) :
            directed(a, 16'd1001, b, 16'd1060, ProtoUdp, 8'h00, 32'd0, 32'd0);
        stateless_frame(f, (round + k) % 2, (k == 0 || k == 3) ? 1 : 0, $sformatf(
                        "stateless round %0d frame %0d", round, k));
      end

      // Keys that differ only in protocol
      a = 32'h0A08_0100 + 32'(round * 4);
      b = a + 1;
      for (int pass = 0; pass < 2; pass++) begin
        foreach (protocols[k]) begin
          tb_frame f;
          f = directed(a, 16'd0, b, 16'd0, protocols[k], 8'h00, 32'd0, 32'd0);
          stateless_frame(f, (round + k) % 2, pass == 0 ? 1 : 0, $sformatf(
                          "stateless round %0d protocol %0d pass %0d", round, protocols[k], pass));
        end
      end
    end
  endtask

  // ==========================================================================
  // Load
  // ==========================================================================

  // Established UDP flows at the full descriptor rate of both ports, with a
  // random-tuple SYN flood on port 1 when asked. Frames of an established
  // UDP flow decide alike in any order, so they need not wait for each other.
  longint latency_max [Ports];
  longint acl_starts;
  longint load_start;
  real    acl_rate;

  always @(posedge clk) begin
    if (acl_req_valid && acl_req_ready) acl_starts++;
  end

  task automatic load_phase(int frames, bit flood);
    tb_frame group [$];
    int      hosts;
    hosts = 24;
    for (int k = 0; k < hosts; k++) begin
      bit [31:0] a;
      a = 32'h0A02_0000 + 32'(k * 2);
      group = '{
          directed(a, 16'd1001, a + 1, 16'd1002, ProtoUdp, 8'h00, 32'd0, 32'd0),
          directed(a + 1, 16'd1002, a, 16'd1001, ProtoUdp, 8'h00, 32'd0, 32'd0)
      };
      expect_in_order(group);
      send_group(group, '{0, 1}, '{4, 0});
    end
    latency_max = '{0, 0};
    acl_starts  = 0;
    load_start  = cycle;
    fork
      for (int n = 0; n < frames; n++) begin
        for (int p = 0; p < Ports; p++) begin
          if (!(flood && p == 1)) begin
            tb_frame f;
            bit [31:0] a;
            a = 32'h0A02_0000 + 32'($urandom_range(0, hosts - 1) * 2);
            f = p == 0 ? directed(a, 16'd1001, a + 1, 16'd1002, ProtoUdp, 8'h00, 32'd0, 32'd0) :
                directed(a + 1, 16'd1002, a, 16'd1001, ProtoUdp, 8'h00, 32'd0, 32'd0);
            f.beats = 3;
            fork
              automatic tb_frame frame = f;
              automatic int port = p;
              send(frame, port);
            join_none
          end
        end
        repeat (3) @(posedge clk);
        if (n % 2 == 0) @(posedge clk);
      end
      if (flood) begin
        for (int n = 0; n < frames; n++) begin
          tb_frame f;
          f = directed(
              $urandom,
              16'($urandom_range(
                  1000, 1060
              )),
              32'h0A03_0000 | 32'($urandom_range(
                  0, 255
              )),
              16'($urandom_range(
                  1000, 1060
              )),
              ProtoTcp,
              8'h02,
              $urandom,
              32'd0
          );
          f.beats = 3;
          fork
            automatic tb_frame frame = f;
            send(frame, 1);
          join_none
          repeat (3) @(posedge clk);
          if (n % 2 == 0) @(posedge clk);
        end
      end
    join
    acl_rate = real'(acl_starts) / real'(cycle - load_start);
    @(posedge clk);
    wait_idle();
  endtask

  // ==========================================================================
  // ACL request choice
  // ==========================================================================

  // A few misses on port 0 beside a SYN flood on port 1 must each be picked
  // for the ACL within 4 cycles of reaching the head of their queue, that is
  // at the next pick. With both ports flooding, each port must still get a
  // fair share of the lookups.
  localparam int unsigned ChoiceWaitLimit = 4;

  bit          choice_measure;
  longint      choice_pushed  [$];
  longint      choice_last_pick;
  longint      choice_wait_max;
  longint      choice_queued_max;
  int unsigned choice_waits;
  int unsigned choice_picks   [Ports];

  always @(posedge clk) begin
    if (choice_measure) begin
      for (int b = 0; b < 3; b++) begin
        if (u_lookup.u_queues.g_queue[0].push[b]) choice_pushed.push_back(cycle);
      end
      for (int p = 0; p < Ports; p++) begin
        if (u_lookup.u_queues.wait_pop[p]) choice_picks[p]++;
      end
      if (u_lookup.u_queues.wait_pop[0] && choice_pushed.size() != 0) begin
        longint pushed;
        longint head_since;
        pushed = choice_pushed.pop_front();
        head_since = (choice_last_pick + 1 > pushed) ? choice_last_pick + 1 : pushed;
        if (cycle - head_since > choice_wait_max) choice_wait_max = cycle - head_since;
        if (cycle - pushed > choice_queued_max) choice_queued_max = cycle - pushed;
        choice_waits++;
      end
    end
    if (u_lookup.u_queues.wait_pop[0]) choice_last_pick = cycle;
  end

  function automatic tb_frame flood_syn();
    tb_frame f;
    f = directed($urandom, 16'($urandom_range(1000, 1060)),
                 32'h0A04_0000 | 32'($urandom_range(0, 255)),
                 16'($urandom_range(1000, 1060)), ProtoTcp, 8'h02, $urandom, 32'd0);
    f.beats = 3;
    return f;
  endfunction

  task automatic flood_port(int port, ref bit running);
    while (running) begin
      tb_frame f;
      f = flood_syn();
      fork
        automatic tb_frame frame = f;
        automatic int send_port = port;
        send(frame, send_port);
      join_none
      repeat (3) @(posedge clk);
      if ($urandom_range(0, 1) == 0) @(posedge clk);
    end
  endtask

  task automatic acl_choice_phase(int runs);
    bit flooding;
    choice_pushed.delete();
    choice_wait_max   = 0;
    choice_queued_max = 0;
    choice_waits      = 0;
    choice_picks      = '{0, 0};
    flooding          = 1;
    fork
      flood_port(1, flooding);
      begin
        repeat (200) @(posedge clk);
        choice_measure = 1;
        for (int r = 0; r < runs; r++) begin
          int count;
          count = $urandom_range(1, 3);
          for (int k = 0; k < count; k++) send(flood_syn(), 0);
          repeat ($urandom_range(30, 60)) @(posedge clk);
        end
        choice_measure = 0;
        flooding = 0;
      end
    join
    wait_idle();
    $display(
        "%s: misses on port 0 beside a flood on port 1, %0d picked, at most %0d cycles at the head, %0d queued",
        NAME, choice_waits, choice_wait_max, choice_queued_max);
    check(choice_waits != 0 && choice_waits == choice_picks[0],
          "port 0 misses not all picked while measured");
    check(choice_wait_max <= ChoiceWaitLimit, $sformatf(
          "a port 0 miss waited %0d cycles at its queue head beside a flood, limit %0d",
          choice_wait_max, ChoiceWaitLimit));

    acl_starts     = 0;
    load_start     = cycle;
    choice_picks   = '{0, 0};
    choice_measure = 1;
    flooding       = 1;
    fork
      flood_port(0, flooding);
      flood_port(1, flooding);
      begin
        repeat (3000) @(posedge clk);
        flooding = 0;
      end
    join
    choice_measure = 0;
    acl_rate = real'(acl_starts) / real'(cycle - load_start);
    choice_pushed.delete();
    wait_idle();
    $display("%s: floods on both ports, %0d and %0d lookups picked, %0.3f ACL lookups per cycle",
             NAME, choice_picks[0], choice_picks[1], acl_rate);
    check(acl_rate > 0.24, "ACL below one lookup every four cycles under two floods");
    check(choice_picks[0] * 5 >= (choice_picks[0] + choice_picks[1]) * 2
          && choice_picks[1] * 5 >= (choice_picks[0] + choice_picks[1]) * 2,
          "one port got less than 40% of the lookups under two floods");
  endtask

  // Runs of six misses on port 0 once a flood on port 1 has run alone, then
  // single misses as a flood starts right after port 0 used the ACL alone.
  // Every port 0 miss must still be picked within 4 cycles at its head.
  task automatic acl_credit_phase(int runs);
    bit     flooding;
    longint run_wait_max;

    choice_pushed.delete();
    choice_wait_max = 0;
    choice_waits    = 0;
    choice_picks    = '{0, 0};
    flooding        = 1;
    fork
      flood_port(1, flooding);
      begin
        repeat (200) @(posedge clk);
        choice_measure = 1;
        for (int r = 0; r < runs; r++) begin
          for (int k = 0; k < 6; k++) send(flood_syn(), 0);
          repeat ($urandom_range(80, 120)) @(posedge clk);
        end
        choice_measure = 0;
        flooding = 0;
      end
    join
    wait_idle();
    run_wait_max = choice_wait_max;
    $display("%s: runs of six port 0 misses beside a flood on port 1, %0d picked, at most %0d cycles at the head",
             NAME, choice_waits, run_wait_max);
    check(choice_waits == runs * 6 && choice_waits == choice_picks[0],
          "port 0 misses of the runs not all picked while measured");
    check(run_wait_max <= ChoiceWaitLimit, $sformatf(
          "a port 0 miss of a run of six waited %0d cycles at its queue head, limit %0d",
          run_wait_max, ChoiceWaitLimit));

    choice_pushed.delete();
    choice_wait_max = 0;
    choice_waits    = 0;
    choice_picks    = '{0, 0};
    for (int r = 0; r < runs; r++) begin
      for (int k = 0; k < 8; k++) send(flood_syn(), 0);
      wait_idle();
      choice_measure = 1;
      flooding       = 1;
      fork
        flood_port(1, flooding);
        begin
          repeat ($urandom_range(0, 8)) @(posedge clk);
          send(flood_syn(), 0);
          repeat (60) @(posedge clk);
          flooding = 0;
        end
      join
      choice_measure = 0;
      wait_idle();
    end
    $display("%s: port 0 misses as a flood starts on port 1 after port 0 ran alone, %0d picked, at most %0d cycles at the head",
             NAME, choice_waits, choice_wait_max);
    check(choice_waits == runs && choice_waits == choice_picks[0],
          "port 0 misses at the flood's start not all picked while measured");
    check(choice_wait_max <= ChoiceWaitLimit, $sformatf(
          "a port 0 miss at the flood's start waited %0d cycles at its queue head, limit %0d",
          choice_wait_max, ChoiceWaitLimit));
  endtask

  // ==========================================================================
  // Flush
  // ==========================================================================

  // New frames wait while the table is flushed. Frames in flight may be
  // dropped as not ready, and the table is empty afterwards.
  task automatic flush_table();
    int waited;
    hold_sends = 1;
    repeat (20) @(posedge clk);
    for (int p = 0; p < Ports; p++) begin
      for (int h = 0; h < 64; h++) begin
        if (handle_used[p][h]) by_handle[p][h].flushed = 1;
      end
    end
    flush_request <= 1'b1;
    @(posedge clk);
    flush_request <= 1'b0;
    waited = 0;
    while (lookup_path_open && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    check(!lookup_path_open, "flush did not close the lookup path");
    while (!(lookup_path_open && table_ready) && waited < 50000) begin
      @(posedge clk);
      waited++;
    end
    check(lookup_path_open && table_ready, "flush did not end");
    check(occupancy == 0, "table not empty after the flush");
    model.conns.delete();
    model.stateless_entries.delete();
    flushes++;
    hold_sends = 0;
  endtask

  int unsigned flushes;

  // ==========================================================================
  // Commit walk
  // ==========================================================================

  // The testbench takes the sweeper's part here. It locks a key, reads,
  // rewrites or deletes the slot through the sweeper's table port, gives an
  // attached entry its order and releases its lock, in the order the
  // sweeper does.
  typedef struct {
    vfw_key_t                 key;
    int unsigned              entry;
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
    vfw_desc_t                first;  // originator direction
  } walk_conn_t;

  vfw_key_t                 matched_key  [Ports][64];
  int unsigned              matched_entry[Ports][64];
  int unsigned              reread_count;
  int unsigned              doomed_orders;
  vfw_attach_rsp_t          doomed_answer;
  bit                       watch_on;
  logic [BankBits-1:0]      watch_bank;
  logic [BucketRowBits-1:0] watch_row;
  logic [WayBits-1:0]       watch_way;
  int unsigned              watch_deletes;
  int unsigned              watch_late_writes;

  // Write-back and delete answers of one watched tracker entry
  bit                       entry_watch_on;
  int unsigned              entry_watch;
  int unsigned              entry_takes;
  int unsigned              entry_writes;
  int unsigned              entry_writes_answered;
  bit                       entry_doom_behind_write;
  bit                       entry_doomed;
  bit                       entry_delete_answered;
  longint                   entry_edge;
  longint                   entry_answer_edge;
  longint                   entry_release_edge;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_lookup.match_valid) begin
        matched_key[u_lookup.match_req.handle.port][u_lookup.match_req.handle.index] =
            u_lookup.match_req.key;
        matched_entry[u_lookup.match_req.handle.port][u_lookup.match_req.handle.index] =
            u_lookup.match_entry;
      end
      if (u_lookup.reread_valid) reread_count++;
      if (attach_valid && attach_ready && attach_doomed) doomed_orders++;
      if (attach_valid && attach_ready && attach_doomed) doomed_answer = attach_rsp;

      // Deletes of the watched slot, and writes after them
      if (watch_on && op_valid && op_ready && op_req.bank == watch_bank && op_req.row == watch_row
          && op_req.way == watch_way) begin
        if (op_req.op == BANK_DELETE) watch_deletes++;
        if (op_req.op == BANK_WRITE && watch_deletes != 0) watch_late_writes++;
      end

      // A doom issued while the entry's write-back has no answer yet, and the
      // edges that take the delete's answer and free the entry. Flops are
      // read here as they were before the edge.
      if (entry_watch_on) begin
        entry_edge++;
        if (u_lookup.writeback_take && 32'(u_lookup.writeback_entry) == entry_watch) begin
          entry_takes++;
        end
        if (u_lookup.cmd.valid && 32'(u_lookup.cmd.entry) == entry_watch
            && u_lookup.cmd.writeback) begin
          if (u_lookup.cmd.set_phase && u_lookup.cmd.phase == PHASE_DOOMED) begin
            entry_doomed            = 1;
            entry_doom_behind_write = entry_writes != entry_writes_answered;
          end else begin
            entry_writes++;
          end
        end
        // The lookup core marks the sweeper's operations with the top tag bit
        if (op_rsp_valid && !op_rsp.tag[BankTagBits-1] && 32'(op_rsp.tag[TrackerBits-1:0])
            == entry_watch) begin
          if (op_rsp.op == BANK_WRITE) entry_writes_answered++;
          if (op_rsp.op == BANK_DELETE) begin
            entry_delete_answered = 1;
            entry_answer_edge     = entry_edge;
          end
        end
        if (entry_doomed && entry_release_edge < 0
            && u_lookup.u_tracker.phase_q[entry_watch] == PHASE_FREE) begin
          entry_release_edge = entry_edge - 1;
        end
      end
    end
  end

  // Deletes of a connection's slot and writes after them, counted from now
  task automatic watch_slot(walk_conn_t c, bit on);
    watch_bank        = c.bank;
    watch_row         = c.row;
    watch_way         = c.way;
    watch_deletes     = 0;
    watch_late_writes = 0;
    watch_on          = on;
  endtask

  // Sweeper port handshakes, driven and sampled at the falling edge
  // A walk lock of a connection that a frame holds, answered as attached,
  // and the order to its entry with the rule the walk read
  task automatic attach_lock(walk_conn_t c, vfw_slot_t slot, bit generation, string what,
                             output vfw_attach_cmd_t order);
    vfw_lock_rsp_t answer;
    sweep_lock(c.key, 1'b1, answer);
    check(answer.result == LOCK_ATTACH && 32'(answer.entry) == c.entry, $sformatf(
          "%s: walk lock answered %s", what, answer.result.name()));
    order                 = '0;
    order.entry           = TrackerBits'(c.entry);
    order.generation      = generation;
    order.seen_rule_valid = slot.rule_valid;
    order.seen_rule       = slot.rule;
  endtask

  task automatic sweep_lock(vfw_key_t key, bit walk, output vfw_lock_rsp_t answer);
    int unsigned waited;
    @(negedge clk);
    lock_req      = '0;
    lock_req.key  = key;
    lock_req.walk = walk;
    lock_valid    = 1'b1;
    while (!lock_ready) @(negedge clk);
    @(negedge clk);
    lock_valid = 1'b0;
    waited     = 0;
    while (!lock_rsp_valid && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(lock_rsp_valid, "walk phase lock request not answered");
    answer = lock_rsp;
  endtask

  task automatic sweep_release(int unsigned entry, bit revalidated);
    @(negedge clk);
    release_valid       = 1'b1;
    release_entry       = TrackerBits'(entry);
    release_revalidated = revalidated;
    while (!release_ready) @(negedge clk);
    @(negedge clk);
    release_valid       = 1'b0;
    release_revalidated = 1'b0;
  endtask

  task automatic sweep_table(vfw_bank_op_e op, walk_conn_t c, vfw_slot_t data,
                             output vfw_slot_t slot);
    int unsigned waited;
    @(negedge clk);
    sweep_op_req         = '0;
    sweep_op_req.op      = op;
    sweep_op_req.bank    = c.bank;
    sweep_op_req.row     = c.row;
    sweep_op_req.way     = c.way;
    sweep_op_req.data[0] = SlotBits'(data);
    sweep_op_req.tag     = BankTagBits'(1 << SweepTagAction);
    sweep_op_valid       = 1'b1;
    while (!sweep_op_ready) @(negedge clk);
    @(negedge clk);
    sweep_op_valid = 1'b0;
    waited         = 0;
    while (!sweep_op_rsp_valid && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(sweep_op_rsp_valid, "sweeper table operation not answered");
    slot = vfw_slot_t'(op_rsp.ways[c.way]);
  endtask

  // An order to an attached entry, and whether the entry was in the ACL
  // when the state stage took it
  task automatic sweep_order(vfw_attach_cmd_t order, output bit in_acl);
    @(negedge clk);
    attach       = order;
    attach_valid = 1'b1;
    while (!attach_ready) @(negedge clk);
    in_acl = u_lookup.u_tracker.phase_q[order.entry] == PHASE_ACL;
    @(negedge clk);
    attach_valid = 1'b0;
  endtask

  task automatic wait_waiting(int unsigned entry, int unsigned count, string what);
    int unsigned waited;
    waited = 0;
    while (32'(u_lookup.u_tracker.waiting_q[entry]) != count && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 2000, $sformatf("%s: %0d frames never waited on the lock", what, count));
  endtask

  // Frames sent one at a time, each expected from the model in turn. The
  // connection is named by the tracker entry and slot its last frame left.
  task automatic open_connection(tb_frame group[$], output walk_conn_t c);
    tb_frame last;
    int      e;
    foreach (group[k]) begin
      tb_frame one[$];
      one = '{group[k]};
      expect_in_order(one);
      send_group(one, '{k % 2}, '{0});
    end
    last    = group[group.size()-1];
    e       = matched_entry[last.desc.handle.port][last.desc.handle.index];
    c.key   = matched_key[last.desc.handle.port][last.desc.handle.index];
    c.entry = e;
    c.bank  = u_lookup.u_tracker.bank_q[e];
    c.row   = u_lookup.u_tracker.row_q[e];
    c.way   = u_lookup.u_tracker.way_q[e];
    c.first = group[0].desc;
    check(u_lookup.u_tracker.phase_q[e] == PHASE_RESIDENT, $sformatf(
          "connection of %0h not resident in the tracker", group[0].desc.src_addr[31:0]));
  endtask

  // The walk's slot read under the key, checked against the entry's place
  task automatic walk_read(walk_conn_t c, string what, output vfw_slot_t slot);
    vfw_slot_t none;
    none = '0;
    sweep_table(BANK_READ, c, none, slot);
    check(slot.valid && slot_key(slot, '0) == c.key, $sformatf(
          "%s: connection not found in the slot its entry names", what));
  endtask

  // An aging lock that takes over the idle entry and releases it at once,
  // so that the connection stays in the table only
  task automatic leave_tracker(walk_conn_t c, string what);
    vfw_lock_rsp_t answer;
    sweep_lock(c.key, 1'b0, answer);
    check(answer.result == LOCK_GRANTED && 32'(answer.entry) == c.entry, $sformatf(
          "%s: aging lock of the idle entry answered %s", what, answer.result.name()));
    if (answer.result == LOCK_GRANTED) sweep_release(answer.entry, 1'b0);
    repeat (4) @(posedge clk);
    check(u_lookup.u_tracker.phase_q[c.entry] == PHASE_FREE, $sformatf(
          "%s: entry still live after the release", what));
  endtask

  function automatic void forget(vfw_desc_t d);
    bit upper;
    model.conns.delete(tb_lookup_model::key_of(d, upper));
  endfunction

  // Walk read, lookup in the new generation and lock of a connection that
  // the new generation denies, and the doom order for its entry
  task automatic walk_lock_denied(walk_conn_t c, string what, output vfw_slot_t slot,
                                  output vfw_attach_cmd_t order);
    vfw_decision_t     walk_verdict;
    vfw_dir_decision_t denied;

    walk_read(c, what, slot);
    walk_verdict = model.acl(c.first);
    check(walk_verdict.action == ACT_DROP, $sformatf(
          "%s: new generation allows the originator, case set up wrongly", what));
    denied            = '0;
    denied.valid      = 1'b1;
    denied.action     = walk_verdict.action;
    denied.rule_valid = walk_verdict.rule_valid;
    denied.rule       = walk_verdict.rule;
    denied.generation = model.generation;
    attach_lock(c, slot, model.generation, {what, ", resident connection"}, order);
    order.doom                       = 1'b1;
    order.decisions_valid            = 1'b1;
    order.decisions[slot.orig_upper] = denied;
  endtask

  // One delete event, one delete and no later write of the doomed slot, and
  // the entry free once idle
  task automatic check_walk_delete(walk_conn_t c, string what, int unsigned orders_before);
    vfw_slot_t after;
    vfw_slot_t none;
    none = '0;

    check(doomed_orders - orders_before == 1, $sformatf(
          "%s: %0d delete events for one order", what, doomed_orders - orders_before));
    check(watch_deletes == 1, $sformatf("%s: %0d deletes of the slot", what, watch_deletes));
    check(watch_late_writes == 0, $sformatf(
          "%s: %0d writes of the slot after its delete", what, watch_late_writes));
    watch_on = 0;
    sweep_table(BANK_READ, c, none, after);
    check(!(after.valid && slot_key(after, '0) == c.key), $sformatf(
          "%s: slot holds the connection after the walk's delete", what));
    check(u_lookup.u_tracker.phase_q[c.entry] == PHASE_FREE, $sformatf(
          "%s: doomed entry still live once idle", what));
  endtask

  // A revalidating walk's order that dooms an attached entry while a frame
  // of its key is in the ACL through the entry (a reopening SYN, or the
  // first frame of a decision entry's other direction). The frame drops as
  // revalidated, the order gives one delete event and the state stage one
  // delete, and nothing writes the slot after it.
  task automatic walk_doom_in_acl(walk_conn_t c, tb_frame f, bit open_no_match, string what);
    vfw_slot_t       slot;
    vfw_attach_cmd_t order;
    bit              in_acl;
    int unsigned     orders_before;
    int unsigned     waited;

    // The walk reads the slot and looks its originator direction up in the
    // new generation before it locks the key
    walk_lock_denied(c, what, slot, order);

    // A zone no-match action changed after the walk's lookup lets the frame
    // be allowed by its own
    if (open_no_match) begin
      @(negedge clk);
      zone_cfg[StatefulZone].no_match_action = ACT_FORWARD;
      model.zone_cfg[StatefulZone].no_match_action = ACT_FORWARD;
    end

    watch_slot(c, 1);
    orders_before = doomed_orders;
    model.revalidated(f);
    f.preset    = 1;
    f.committed = 1;
    fork
      automatic tb_frame frame = f;
      send(frame, 0);
    join_none
    waited = 0;
    while (u_lookup.u_tracker.phase_q[c.entry] != PHASE_ACL && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 2000, $sformatf("%s: frame never went to the ACL through its entry", what));

    sweep_order(order, in_acl);
    check(in_acl && !f.decided, $sformatf("%s: order not taken while the frame was in the ACL",
                                          what));
    forget(f.desc);
    wait_idle();

    check_walk_delete(c, what, orders_before);
    $display("%s: walk order in the ACL (%s): frame reason %0d, %0d delete events, %0d deletes, %0d later writes",
             NAME, what, f.got.reason, doomed_orders - orders_before, watch_deletes,
             watch_late_writes);
  endtask

  // A revalidating walk's order that dooms an attached entry while the
  // entry's own write-back has no answer yet. The entry must stay until the
  // delete behind that write-back is answered as well, and the slot must be
  // written once and then deleted once.
  task automatic walk_doom_behind_writeback(walk_conn_t c, tb_frame f, string what);
    vfw_slot_t       slot;
    vfw_attach_cmd_t order;
    int unsigned     orders_before;
    int unsigned     waited;
    tb_frame         one[$];

    walk_lock_denied(c, what, slot, order);

    watch_slot(c, 1);
    entry_watch             = c.entry;
    entry_takes             = 0;
    entry_writes            = 0;
    entry_writes_answered   = 0;
    entry_doom_behind_write = 0;
    entry_doomed            = 0;
    entry_delete_answered   = 0;
    entry_edge              = 0;
    entry_answer_edge       = -1;
    entry_release_edge      = -1;
    entry_watch_on          = 1;
    orders_before           = doomed_orders;

    // The frame is decided by the connection as it stands and changes it.
    // The order is offered from the falling edge after the write-back was
    // taken, since an order offered beside the write-back would go first.
    one = '{f};
    expect_in_order(one);
    fork
      send_group(one, '{0}, '{0});
      begin
        waited = 0;
        while (entry_takes == 0 && waited < 2000) begin
          @(negedge clk);
          waited++;
        end
        check(waited < 2000, $sformatf("%s: the frame's change was never written back", what));
        attach       = order;
        attach_valid = 1'b1;
        while (!attach_ready) @(negedge clk);
        @(negedge clk);
        attach_valid = 1'b0;
      end
    join
    forget(f.desc);
    wait_idle();
    repeat (4) @(posedge clk);

    check(entry_doomed && entry_doom_behind_write, $sformatf(
          "%s: doom not issued behind an unanswered write-back, case set up wrongly", what));
    check(entry_delete_answered && entry_release_edge >= 0, $sformatf(
          "%s: delete of the doomed entry not answered, or the entry never freed", what));
    check(entry_release_edge > entry_answer_edge, $sformatf(
          "%s: entry freed %0d cycles before the edge that takes its delete's answer", what,
          entry_answer_edge - entry_release_edge));
    entry_watch_on = 0;
    check_walk_delete(c, what, orders_before);
    $display("%s: walk order behind a write-back (%s): %0d write-backs, doom behind one %0d, %0d deletes, entry freed %0d cycles after the delete's answer",
             NAME, what, entry_writes, entry_doom_behind_write, watch_deletes,
             entry_release_edge - entry_answer_edge);
  endtask

  // A fresh build of a rule set into the generation not in force, made while
  // the lookup path is idle
  task automatic build_generation(acl_rule set[$], bit generation);
    int unsigned slot_of[$];
    wait_idle();
    check(loader.fresh_build(generation, set, slot_of) == BUILD_OK, $sformatf(
          "generation %0d build refused", generation));
    if (generation) model.next_rules.delete();
    else model.rules.delete();
    foreach (slot_of[k]) begin
      if (generation) model.next_rules[slot_of[k]] = set[k];
      else model.rules[slot_of[k]] = set[k];
    end
    send_commands();
  endtask

  // An edit build into the generation not in force: the live set less the
  // removed slots, with the added rules
  task automatic edit_generation(int unsigned removed[$], acl_rule added[$], bit generation);
    int unsigned slot_of[$];
    acl_rule     kept   [int unsigned];
    wait_idle();
    kept = generation ? model.rules : model.next_rules;
    check(loader.edit_build(generation, removed, added, slot_of) == BUILD_OK, $sformatf(
          "generation %0d edit refused", generation));
    foreach (removed[k]) kept.delete(removed[k]);
    foreach (slot_of[k]) kept[slot_of[k]] = added[k];
    if (generation) model.next_rules = kept;
    else model.rules = kept;
    send_commands();
  endtask

  // The generation in force for new lookups, in the design and the model
  task automatic switch_generation(bit generation);
    @(negedge clk);
    generation_in_force = generation;
    model.generation    = generation;
  endtask

  // A fresh build made the one in force, generation 1 unless named
  task automatic commit_generation(acl_rule set[$], bit generation = 1'b1);
    build_generation(set, generation);
    switch_generation(generation);
    repeat (4) @(posedge clk);
  endtask

  // A rule slot of the generation in force
  function automatic bit in_force(int unsigned rule);
    return model.generation ? model.next_rules.exists(rule) : model.rules.exists(rule);
  endfunction

  task automatic walk_cases();
    walk_conn_t    reopen_denied;
    walk_conn_t    reopen_allowed;
    walk_conn_t    stateless;
    walk_conn_t    deleted;
    walk_conn_t    kept;
    walk_conn_t    aged;
    walk_conn_t    written;
    vfw_lock_rsp_t answer;
    vfw_slot_t     slot;
    vfw_slot_t     retagged;
    vfw_slot_t     none;
    tb_frame       group[$];
    tb_frame       f;
    acl_rule       set[$];
    acl_rule       r;
    bit [31:0]     a[7];
    longint        lookups_before;
    int unsigned   rereads_before;
    none = '0;
    foreach (a[k]) a[k] = 32'h0A21_0001 + 32'(k * 16);

    // Connections of the old generation, on an empty tracker and table
    flush_table();
    for (int k = 0; k < 2; k++) begin
      bit [15:0] port;
      port  = k == 0 ? 16'd1052 : 16'd1070;
      group = '{
          directed(a[k], port, a[k] + 1, port + 1, ProtoTcp, 8'h02, 32'd100, 32'd0),
          directed(a[k] + 1, port + 1, a[k], port, ProtoTcp, 8'h12, 32'd900, 32'd101),
          directed(a[k], port, a[k] + 1, port + 1, ProtoTcp, 8'h10, 32'd101, 32'd901),
          directed(a[k], port, a[k] + 1, port + 1, ProtoTcp, 8'h04, 32'd101, 32'd0)
      };
      if (k == 0) open_connection(group, reopen_denied);
      else open_connection(group, reopen_allowed);
    end
    f = directed(a[2], 16'd1001, a[2] + 1, 16'd1060, ProtoUdp, 8'h00, 32'd0, 32'd0);
    f.desc.zone = StatelessZone;
    open_connection('{f}, stateless);
    open_connection('{directed(a[3], 16'd3000, a[3] + 1, 16'd1020, ProtoUdp, 8'h00, 32'd0, 32'd0)},
                    deleted);
    open_connection('{directed(a[4], 16'd3000, a[4] + 1, 16'd1021, ProtoUdp, 8'h00, 32'd0, 32'd0)},
                    kept);
    open_connection('{directed(a[5], 16'd3000, a[5] + 1, 16'd1022, ProtoUdp, 8'h00, 32'd0, 32'd0)},
                    aged);
    group = '{
        directed(a[6], 16'd1090, a[6] + 1, 16'd1091, ProtoTcp, 8'h02, 32'd100, 32'd0),
        directed(a[6] + 1, 16'd1091, a[6], 16'd1090, ProtoTcp, 8'h12, 32'd900, 32'd101),
        directed(a[6], 16'd1090, a[6] + 1, 16'd1091, ProtoTcp, 8'h10, 32'd101, 32'd901)
    };
    open_connection(group, written);

    // The new generation denies every originator above except the kept
    // one's, and has no rule for the second TCP connection
    foreach (a[k]) begin
      if (k != 1 && k != 4) begin
        r = rule_for(-1, -1, 0, 65535, ACT_DROP, 0);
        r.value.src_addr = v4(a[k]);
        r.mask.src_addr = '1;
        set.push_back(r);
      end
    end
    foreach (rule_set[k]) if (rule_set[k] != tcp_upper_rule) set.push_back(rule_set[k]);
    commit_generation(set);

    // Reopening SYN in the ACL, denied there as well
    f = directed(a[0], 16'd1052, a[0] + 1, 16'd1053, ProtoTcp, 8'h02, 32'd5000, 32'd0);
    walk_doom_in_acl(reopen_denied, f, 1'b0, "reopening SYN, denied");
    group = '{directed(a[0], 16'd1052, a[0] + 1, 16'd1053, ProtoTcp, 8'h02, 32'd9000, 32'd0)};
    expect_in_order(group);
    send_group(group, '{1}, '{0});

    // Reopening SYN that its own lookup allows, after the zone's no-match
    // action changed behind the walk's lookup
    f = directed(a[1], 16'd1070, a[1] + 1, 16'd1071, ProtoTcp, 8'h02, 32'd5000, 32'd0);
    walk_doom_in_acl(reopen_allowed, f, 1'b1, "reopening SYN, allowed");
    group = '{directed(a[1], 16'd1070, a[1] + 1, 16'd1071, ProtoTcp, 8'h02, 32'd9000, 32'd0)};
    expect_in_order(group);
    send_group(group, '{1}, '{0});
    @(negedge clk);
    zone_cfg[StatefulZone].no_match_action = ACT_DROP;
    model.zone_cfg[StatefulZone].no_match_action = ACT_DROP;

    // First frame of a decision entry's other direction, allowed by its own
    // lookup while the walk denies the originator
    f = directed(a[2] + 1, 16'd1060, a[2], 16'd1001, ProtoUdp, 8'h00, 32'd0, 32'd0);
    f.desc.zone = StatelessZone;
    walk_doom_in_acl(stateless, f, 1'b0, "decision entry");
    group = '{
        directed(a[2], 16'd1001, a[2] + 1, 16'd1060, ProtoUdp, 8'h00, 32'd0, 32'd0),
        directed(a[2] + 1, 16'd1060, a[2], 16'd1001, ProtoUdp, 8'h00, 32'd0, 32'd0)
    };
    foreach (group[k]) group[k].desc.zone = StatelessZone;
    expect_in_order(group);
    send_group(group, '{0, 1}, '{4, 0});

    // A FIN of an established connection, whose write-back is still on its
    // way to the table when the walk's order dooms the entry
    f = directed(a[6], 16'd1090, a[6] + 1, 16'd1091, ProtoTcp, 8'h11, 32'd101, 32'd901);
    walk_doom_behind_writeback(written, f, "FIN");

    // Frames that wait for the walk's lock of a connection it deletes drop
    // as revalidated, and a later frame is a miss in the new generation
    leave_tracker(deleted, "walk delete");
    sweep_lock(deleted.key, 1'b1, answer);
    check(answer.result == LOCK_GRANTED, $sformatf(
          "walk delete: lock answered %s", answer.result.name()));
    walk_read(deleted, "walk delete", slot);
    group = '{
        directed(a[3], 16'd3000, a[3] + 1, 16'd1020, ProtoUdp, 8'h00, 32'd0, 32'd0),
        directed(a[3] + 1, 16'd1020, a[3], 16'd3000, ProtoUdp, 8'h00, 32'd0, 32'd0),
        directed(a[3], 16'd3000, a[3] + 1, 16'd1020, ProtoUdp, 8'h00, 32'd0, 32'd0)
    };
    foreach (group[k]) begin
      model.revalidated(group[k]);
      group[k].preset    = 1;
      group[k].committed = 1;
    end
    fork
      send_group(group, '{0, 1, 0}, '{1, 1, 0});
      begin
        wait_waiting(answer.entry, 3, "walk delete");
        sweep_table(BANK_DELETE, deleted, none, slot);
        forget(group[0].desc);
        sweep_release(answer.entry, 1'b1);
      end
    join
    group = '{directed(a[3], 16'd3000, a[3] + 1, 16'd1020, ProtoUdp, 8'h00, 32'd0, 32'd0)};
    expect_in_order(group);
    send_group(group, '{1}, '{0});

    // Frames that wait for a keeping walk's lock read the buckets again and
    // are decided by the retagged connection
    leave_tracker(kept, "walk keep");
    sweep_lock(kept.key, 1'b1, answer);
    check(answer.result == LOCK_GRANTED, $sformatf(
          "walk keep: lock answered %s", answer.result.name()));
    walk_read(kept, "walk keep", slot);
    begin
      bit     upper;
      tb_conn c;
      c = model.conns[tb_lookup_model::key_of(kept.first, upper)];
      c.generation = 1;
      c.rule_valid = 0;
      c.rule       = RetiredRule;
    end
    group = '{
        directed(a[4], 16'd3000, a[4] + 1, 16'd1021, ProtoUdp, 8'h00, 32'd0, 32'd0),
        directed(a[4] + 1, 16'd1021, a[4], 16'd3000, ProtoUdp, 8'h00, 32'd0, 32'd0),
        directed(a[4], 16'd3000, a[4] + 1, 16'd1021, ProtoUdp, 8'h00, 32'd0, 32'd0)
    };
    expect_in_order(group);
    lookups_before = acl_starts;
    rereads_before = reread_count;
    fork
      send_group(group, '{0, 1, 0}, '{1, 1, 0});
      begin
        wait_waiting(answer.entry, 3, "walk keep");
        retagged            = slot;
        retagged.generation = 1'b1;
        retagged.rule_valid = 1'b0;
        retagged.rule       = RetiredRule;
        sweep_table(BANK_WRITE, kept, retagged, slot);
        sweep_release(answer.entry, 1'b0);
      end
    join
    check(reread_count - rereads_before == 1, "walk keep: waiting frames did not read again");
    check(acl_starts == lookups_before, "walk keep: waiting frames looked up in the ACL");

    // Frames that wait for an aging delete read the buckets again, miss,
    // and the second shares the first one's deny in the new generation
    sweep_lock(aged.key, 1'b0, answer);
    check(answer.result == LOCK_GRANTED, $sformatf("aging delete: lock answered %s",
                                                   answer.result.name()));
    walk_read(aged, "aging delete", slot);
    forget(aged.first);
    group = '{
        directed(a[5], 16'd3000, a[5] + 1, 16'd1022, ProtoUdp, 8'h00, 32'd0, 32'd0),
        directed(a[5], 16'd3000, a[5] + 1, 16'd1022, ProtoUdp, 8'h00, 32'd0, 32'd0)
    };
    expect_in_order(group);
    check(group[1].wanted.reason == DROP_ACL_DENY && group[1].wanted.generation == 1'b1,
          "aging delete: model does not deny the key in the new generation");
    lookups_before = acl_starts;
    rereads_before = reread_count;
    fork
      send_group(group, '{0, 1}, '{1, 0});
      begin
        wait_waiting(answer.entry, 2, "aging delete");
        sweep_table(BANK_DELETE, aged, none, slot);
        sweep_release(answer.entry, 1'b0);
      end
    join
    check(reread_count - rereads_before == 1, "aging delete: waiting frames did not read again");
    check(acl_starts - lookups_before == 1, $sformatf(
          "aging delete: %0d ACL lookups, expected 1 shared by both frames",
          acl_starts - lookups_before));
    $display("%s: frames behind the sweeper's lock: %0d re-reads in all, aging delete reasons %0d and %0d",
             NAME, reread_count, group[0].got.reason, group[1].got.reason);

    walk_reopen_cases();
    walk_denied_direction();
  endtask

  // A connection opened and closed by an in-window RST, which a plain SYN
  // 4,900 past the originator's edge reopens
  task automatic close_for_reopen(bit [31:0] a, bit [15:0] port, output walk_conn_t c);
    tb_frame group[$];
    group = '{
        directed(a, port, a + 1, port + 1, ProtoTcp, 8'h02, 32'd100, 32'd0),
        directed(a + 1, port + 1, a, port, ProtoTcp, 8'h12, 32'd900, 32'd101),
        directed(a, port, a + 1, port + 1, ProtoTcp, 8'h10, 32'd101, 32'd901),
        directed(a, port, a + 1, port + 1, ProtoTcp, 8'h04, 32'd101, 32'd0)
    };
    open_connection(group, c);
  endtask

  // A reopening SYN of 120 beats on port 0, decided by the model as it is
  // sent, whose ACL answer is then held for its last beat. The model takes
  // its effect from the case.
  task automatic send_held_reopen(tb_frame syn, string what);
    int unsigned waited;
    syn.beats = 120;
    model.decide(syn);
    syn.preset    = 1;
    syn.committed = 1;
    check(syn.reopens && syn.wanted.action != ACT_DROP, $sformatf(
          "%s: the model does not reopen, case set up wrongly", what));
    fork
      automatic tb_frame frame = syn;
      send(frame, 0);
    join_none
    waited = 0;
    while (!u_lookup.u_state.reopen_valid_q[0] && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 2000, $sformatf("%s: the SYN's answer was never held", what));
  endtask

  // The walk's order, given while the SYN's answer is held and its last
  // beat is still to come
  task automatic order_held_reopen(vfw_attach_cmd_t order, tb_frame syn, string what);
    bit in_acl;
    bit held;
    held = u_lookup.u_state.reopen_valid_q[0];
    sweep_order(order, in_acl);
    check(held && !in_acl && !syn.eof_sent, $sformatf(
          "%s: order not taken while the answer was held (held %0d, in ACL %0d, last beat %0d)",
          what, held, in_acl, syn.eof_sent));
  endtask

  // The walk's decision of a direction as the order carries it
  function automatic vfw_dir_decision_t order_decision(vfw_decision_t d);
    vfw_dir_decision_t result;
    result            = '0;
    result.valid      = 1'b1;
    result.action     = d.action;
    result.mirror     = d.mirror;
    result.rule_valid = d.rule_valid;
    result.rule       = d.rule;
    result.generation = d.generation;
    return result;
  endfunction

  // The zone no-match action in the design and the model
  task automatic set_no_match(vfw_action_e action);
    @(negedge clk);
    zone_cfg[StatefulZone].no_match_action = action;
    model.zone_cfg[StatefulZone].no_match_action = action;
  endtask

  // The connections are closed in the generation in force, which a commit
  // then makes the old one, so that each walk order meets a copy of the old
  // generation. No rule of either generation matches the two revalidated
  // keys, whose connections the zone's no-match action opens.
  task automatic walk_reopen_cases();
    walk_conn_t kept;
    walk_conn_t allowed;
    walk_conn_t denied;
    acl_rule    set [$];
    set_no_match(ACT_FORWARD);
    close_for_reopen(32'h0A22_0001, 16'd1056, kept);
    close_for_reopen(32'h0A23_0001, 16'd1080, allowed);
    close_for_reopen(32'h0A24_0001, 16'd1080, denied);
    set_no_match(ACT_DROP);
    foreach (rule_set[k]) if (rule_set[k] != tcp_upper_rule) set.push_back(rule_set[k]);
    commit_generation(set, !model.generation);

    walk_keeps_reopen(kept);
    walk_revalidates_reopen(allowed, 1'b0);
    walk_revalidates_reopen(denied, 1'b1);
    reopen_drain();
  endtask

  // A keeping walk's order to a connection whose reopening SYN holds its ACL
  // answer for a last beat still to come. The restart is applied at that
  // last beat in the walk's generation, with one create record, and the
  // SYN+ACK and ACK that follow are forwarded by the connection.
  task automatic walk_keeps_reopen(walk_conn_t c);
    vfw_slot_t       slot;
    vfw_attach_cmd_t order;
    vfw_decision_t   none;
    tb_frame         syn;
    tb_frame         reply;
    int              creates_before;
    bit [31:0]       a;
    a    = c.first.src_addr[31:0];
    none = '0;
    walk_read(c, "keep and held reopen", slot);

    syn = directed(a, 16'd1056, a + 1, 16'd1057, ProtoTcp, 8'h02, 32'd5000, 32'd0);
    creates_before = create_log.size();
    send_held_reopen(syn, "keep and held reopen");
    attach_lock(c, slot, model.generation, "keep and held reopen", order);
    order.retire[0] = slot.rule_valid && !in_force(slot.rule);
    order_held_reopen(order, syn, "keep and held reopen");
    wait_idle();
    model.walked_restart(syn, model.generation, 1'b0, none);

    check(create_log.size() == creates_before + 1, $sformatf(
          "keep and held reopen: %0d create records", create_log.size() - creates_before));
    if (create_log.size() > creates_before) begin
      check_create(syn, create_log[$], "keep and held reopen");
      check(create_log[$].generation == model.generation && create_log[$].rule == syn.wanted.rule,
            $sformatf("keep and held reopen: create record of rule %0d in generation %0d",
                      create_log[$].rule, create_log[$].generation));
    end
    reply = directed(a + 1, 16'd1057, a, 16'd1056, ProtoTcp, 8'h12, 32'd7000, 32'd5001);
    send_one(reply, 1);
    check(reply.wanted.source == SRC_CONN && reply.wanted.action == ACT_FORWARD,
          "keep and held reopen: the model does not take the SYN+ACK");
    send_one(directed(a, 16'd1056, a + 1, 16'd1057, ProtoTcp, 8'h10, 32'd5001, 32'd7001), 0);
  endtask

  // A revalidating walk's order to a connection whose reopening SYN holds
  // its ACL answer for a last beat still to come. Neither lookup meets a
  // rule, so the walk's decision and the SYN's own answer are the zone's
  // no-match action as each found it. The walk's lookup is made first, the
  // action is changed, and the SYN is then looked up. An allowing walk
  // (forward, against the SYN's punt) restarts the connection with its own
  // decision at the last beat, and the SYN+ACK is forwarded. A denying walk
  // (drop, against the SYN's forward) deletes the connection, which is not
  // restarted, and the SYN+ACK finds no connection.
  task automatic walk_revalidates_reopen(walk_conn_t c, bit deny);
    vfw_slot_t       slot;
    vfw_attach_cmd_t order;
    vfw_decision_t   walk;
    tb_frame         syn;
    tb_frame         reply;
    tb_frame         later;
    int              creates_before;
    int unsigned     orders_before;
    string           what;
    bit [31:0]       a;
    bit [15:0]       port;
    what = deny ? "revalidate deny and held reopen" : "revalidate allow and held reopen";
    a    = c.first.src_addr[31:0];
    port = c.first.src_port;

    if (deny) begin
      set_no_match(ACT_DROP);
      walk_lock_denied(c, what, slot, order);
      walk = model.acl(c.first);
      set_no_match(ACT_FORWARD);
    end else begin
      set_no_match(ACT_FORWARD);
      walk_read(c, what, slot);
      walk = model.acl(c.first);
      check(walk.action == ACT_FORWARD && !walk.rule_valid, $sformatf(
            "%s: the walk's lookup does not take the no-match forward, case set up wrongly",
            what));
      attach_lock(c, slot, model.generation, what, order);
      order.decisions_valid            = 1'b1;
      order.decisions[slot.orig_upper] = order_decision(walk);
      set_no_match(ACT_PUNT);
    end

    watch_slot(c, deny);
    orders_before     = doomed_orders;
    creates_before    = create_log.size();
    syn = directed(a, port, a + 1, port + 1, ProtoTcp, 8'h02, 32'd5000, 32'd0);
    send_held_reopen(syn, what);
    check(syn.wanted.action == (deny ? ACT_FORWARD : ACT_PUNT), $sformatf(
          "%s: the SYN's own lookup gives %s, case set up wrongly", what, syn.wanted.action.name()));
    order_held_reopen(order, syn, what);
    wait_idle();
    set_no_match(ACT_DROP);
    model.walked_restart(syn, model.generation, 1'b1, walk);

    if (deny) begin
      check_walk_delete(c, what, orders_before);
      check(create_log.size() == creates_before, $sformatf(
            "%s: %0d create records", what, create_log.size() - creates_before));
    end else begin
      check(create_log.size() == creates_before + 1, $sformatf(
            "%s: %0d create records", what, create_log.size() - creates_before));
      if (create_log.size() > creates_before) begin
        check_create(syn, create_log[$], what);
        check(create_log[$].generation == model.generation && create_log[$].rule == walk.rule,
              $sformatf("%s: create record of rule %0d in generation %0d", what,
                        create_log[$].rule, create_log[$].generation));
      end
    end

    reply = directed(a + 1, port + 1, a, port, ProtoTcp, 8'h12, 32'd7000, 32'd5001);
    send_one(reply, 1);
    if (deny) begin
      check(reply.wanted.reason == DROP_TCP_NO_CONN, $sformatf(
            "%s: the model keeps the connection, case set up wrongly", what));
      later = directed(a, port, a + 1, port + 1, ProtoTcp, 8'h02, 32'd9000, 32'd0);
      send_one(later, 0);
      check(later.wanted.reason == DROP_ACL_DENY, $sformatf(
            "%s: the model does not deny the later SYN", what));
    end else begin
      check(reply.wanted.source == SRC_CONN && reply.wanted.action == ACT_FORWARD, $sformatf(
            "%s: the model does not forward the SYN+ACK by the connection", what));
      send_one(directed(a, port, a + 1, port + 1, ProtoTcp, 8'h10, 32'd5001, 32'd7001), 0);
    end
    $display("%s: %s: SYN %s, SYN+ACK %s", NAME, what, show(syn.got), show(reply.got));
  endtask

  // A commit while a reopening SYN answered in the generation in force waits
  // for its last beat. The old generation must stay busy, in the flow
  // controller's count or in the held answer, until that last beat has
  // restarted the connection, so that the loader cannot start the walk
  // before it. The commit here is a switch to the other generation, whose
  // tables are still loaded, and back.
  task automatic reopen_drain();
    walk_conn_t  c;
    tb_frame     syn;
    tb_frame     reply;
    int          creates_before;
    int unsigned waited;
    int unsigned held_alone;
    bit          live;
    bit [31:0]   a;
    a    = 32'h0A25_0001;
    live = model.generation;
    close_for_reopen(a, 16'd1058, c);

    creates_before = create_log.size();
    syn = directed(a, 16'd1058, a + 1, 16'd1059, ProtoTcp, 8'h02, 32'd5000, 32'd0);
    send_held_reopen(syn, "drain and held reopen");
    switch_generation(!live);

    // The loader's drain of the generation that was in force
    waited     = 0;
    held_alone = 0;
    while ((generation_busy[live] || reopen_busy[live]) && waited < 2000) begin
      if (!generation_busy[live]) held_alone++;
      @(negedge clk);
      waited++;
    end
    check(waited < 2000, $sformatf("drain and held reopen: generation %0d never drained", live));
    check(syn.eof_sent && !u_lookup.u_state.reopen_valid_q[0], $sformatf(
          "drain and held reopen: generation %0d drained %0d cycles before the SYN's last beat",
          live, syn.eof_cycle - cycle));
    check(held_alone != 0,
          "drain and held reopen: the flow controller counted the SYN to the end, case set up wrongly");
    $display(
        "%s: drain and held reopen: generation %0d busy for %0d cycles by the held answer alone",
        NAME, live, held_alone);
    wait_idle();
    switch_generation(live);
    model.commit(syn);

    check(create_log.size() == creates_before + 1, $sformatf(
          "drain and held reopen: %0d create records", create_log.size() - creates_before));
    reply = directed(a + 1, 16'd1059, a, 16'd1058, ProtoTcp, 8'h12, 32'd7000, 32'd5001);
    send_one(reply, 1);
    check(reply.wanted.source == SRC_CONN && reply.wanted.action == ACT_FORWARD
            && reply.wanted.generation == live,
          "drain and held reopen: the model does not take the SYN+ACK");
  endtask

  // Decision of a direction that the walk looks up in the generation in force
  function automatic vfw_dir_decision_t walk_verdict(vfw_desc_t d);
    vfw_decision_t answer;
    answer            = model.acl(d);
    answer.generation = model.generation;
    return order_decision(answer);
  endfunction

  // A reply of the stateless flow, with its ACL lookups and deny record
  task automatic reply_frame(bit [31:0] a, int lookups, string what);
    tb_frame     f;
    int unsigned denies_before;
    f = directed(a + 1, 16'd3000, a, 16'd1001, ProtoUdp, 8'h00, 32'd0, 32'd0);
    denies_before = deny_log.size();
    stateless_frame(f, 1, lookups, what);
    if (f.wanted.action == ACT_DROP) begin
      check(deny_log.size() == denies_before + 1, $sformatf(
            "%s: %0d deny records", what, deny_log.size() - denies_before));
      if (deny_log.size() > denies_before) begin
        check(deny_log[$].rule == f.wanted.rule && deny_log[$].generation == f.wanted.generation,
              $sformatf("%s: deny record of rule %0d gen %0d, expected rule %0d gen %0d", what,
                        deny_log[$].rule, deny_log[$].generation, f.wanted.rule,
                        f.wanted.generation));
      end
    end else begin
      check(deny_log.size() == denies_before, $sformatf(
            "%s: %0d deny records", what, deny_log.size() - denies_before));
    end
  endtask

  // A revalidating walk's order to a decision entry held in the tracker,
  // whose reply direction the new generation denies. The reply loses its
  // decision, so each of its frames is looked up and raises a deny record.
  // After a later keeping walk the reply is looked up in the generation then
  // in force, which forwards it.
  task automatic walk_denied_direction();
    walk_conn_t        c;
    vfw_slot_t         slot;
    vfw_attach_cmd_t   order;
    vfw_dir_decision_t verdict[2];
    vfw_dir_decision_t reply_dir;
    tb_frame           group[$];
    acl_rule           set[$];
    bit                in_acl;
    bit                reply_upper;
    bit [31:0]         a;
    a = 32'h0A24_0001;

    // Both directions decided in the generation in force
    flush_table();
    group = '{
        directed(a, 16'd1001, a + 1, 16'd3000, ProtoUdp, 8'h00, 32'd0, 32'd0),
        directed(a + 1, 16'd3000, a, 16'd1001, ProtoUdp, 8'h00, 32'd0, 32'd0)
    };
    foreach (group[k]) group[k].desc.zone = StatelessZone;
    open_connection(group, c);
    walk_read(c, "denied reply", slot);
    reply_upper = !slot.orig_upper;
    verdict[0]  = vfw_dir_decision_t'(slot.lower_dir);
    verdict[1]  = vfw_dir_decision_t'(slot.upper_dir);
    check(verdict[0].valid && verdict[1].valid,
          "denied reply: entry does not hold both decisions, case set up wrongly");

    // A fresh set in the other generation that denies UDP to ports 1,000 to
    // 1,999
    set.push_back(rule_for(StatelessZone, ProtoUdp, 1000, 1999, ACT_DROP, 0));
    set.push_back(rule_for(StatelessZone, ProtoUdp, 0, 65535, ACT_FORWARD, 0));
    commit_generation(set, !model.generation);

    // The walk looks both directions up before its lock, and the order
    // carries both answers
    verdict[slot.orig_upper] = walk_verdict(group[0].desc);
    verdict[reply_upper]     = walk_verdict(group[1].desc);
    check(verdict[slot.orig_upper].action != ACT_DROP && verdict[reply_upper].action == ACT_DROP,
          "denied reply: the new generation does not deny the reply alone, case set up wrongly");
    attach_lock(c, slot, model.generation, "denied reply, revalidating walk", order);
    order.decisions_valid = 1'b1;
    order.decisions[0]    = verdict[0];
    order.decisions[1]    = verdict[1];
    sweep_order(order, in_acl);
    wait_idle();

    // Each reply goes to the ACL and is denied there, and the originator
    // takes its new decision
    reply_frame(a, 1, "denied reply, first frame after the walk");
    reply_frame(a, 1, "denied reply, second frame after the walk");
    stateless_frame(directed(a, 16'd1001, a + 1, 16'd3000, ProtoUdp, 8'h00, 32'd0, 32'd0), 0, 0,
                    "denied reply, originator after the walk");

    // A keeping walk to a fresh set that forwards UDP. Its order retags the
    // copy, and the reply's next frame is looked up in the new generation.
    set.delete();
    set.push_back(rule_for(StatelessZone, ProtoUdp, 0, 65535, ACT_FORWARD, 0));
    commit_generation(set, !model.generation);
    walk_read(c, "denied reply, keep", slot);
    reply_dir = vfw_dir_decision_t'(reply_upper ? slot.upper_dir : slot.lower_dir);
    check(!reply_dir.valid, "denied reply: slot written back with a decision for the reply");
    attach_lock(c, slot, model.generation, "denied reply, keeping walk", order);
    for (int d = 0; d < 2; d++) begin
      vfw_dir_decision_t held;
      held = vfw_dir_decision_t'(d ? slot.upper_dir : slot.lower_dir);
      order.retire[d] = held.valid && held.rule_valid && !in_force(held.rule);
    end
    sweep_order(order, in_acl);
    wait_idle();
    reply_frame(a, 1, "denied reply, after a keeping walk");
  endtask

  // ==========================================================================
  // Walk orders to copies newer than the walk's read
  // ==========================================================================

  // A keeping walk that takes the key's lock itself, once the entry has been
  // released, and writes the slot back retagged, with a rule that left the
  // generation retired
  task automatic walk_retag(walk_conn_t c, string what);
    vfw_lock_rsp_t answer;
    vfw_slot_t     slot;
    vfw_slot_t     retagged;
    tb_conn        conn;
    bit            upper;
    leave_tracker(c, what);
    sweep_lock(c.key, 1'b1, answer);
    check(answer.result == LOCK_GRANTED, $sformatf(
          "%s: walk lock answered %s", what, answer.result.name()));
    walk_read(c, what, slot);
    retagged            = slot;
    retagged.generation = model.generation;
    if (slot.rule_valid && !in_force(slot.rule)) begin
      retagged.rule_valid = 1'b0;
      retagged.rule       = RetiredRule;
    end
    sweep_table(BANK_WRITE, c, retagged, slot);
    sweep_release(answer.entry, 1'b0);
    conn            = model.conns[tb_lookup_model::key_of(c.first, upper)];
    conn.generation = retagged.generation;
    conn.rule_valid = retagged.rule_valid;
    conn.rule       = retagged.rule;
  endtask

  // Slot of a rule of the generation in force
  function automatic int unsigned slot_in_force(acl_rule r);
    acl_rule set[int unsigned];
    set = model.generation ? model.next_rules : model.rules;
    foreach (set[slot]) if (set[slot] == r) return slot;
    check(0, "rule not in the generation in force");
    return 0;
  endfunction

  // A forwarding rule of one source address
  function automatic acl_rule source_rule(int zone, int protocol, bit [31:0] a);
    acl_rule r;
    r                = rule_for(zone, protocol, 0, 65535, ACT_FORWARD, 0);
    r.value.src_addr = v4(a);
    r.mask.src_addr  = '1;
    return r;
  endfunction

  // The tracker entry that a frame's key took
  function automatic int unsigned entry_of(tb_frame f);
    return matched_entry[f.desc.handle.port][f.desc.handle.index];
  endfunction

  // The walk reads a slot before it locks the key, and a changed copy is
  // written back only once no frame of its key is in flight, so the copy
  // that an order meets can be newer than the walk's read. Each slot here is
  // read before the frames of the old generation that change its copy.
  // A connection retagged into the old generation with its rule retired and
  // then reopened there must take the new generation from a keeping order
  // and keep its SYN's rule. Such a connection that the new generation
  // denies must be deleted by a revalidating order. A decision entry whose
  // reply was first decided after the read must lose that decision under a
  // revalidating order that carries the originator alone. A connection
  // reopened in the new generation after the walk's lookup denied it by the
  // zone's no-match action, which was then changed to forward, must be left
  // alone by the order.
  task automatic walk_newer_copies();
    walk_conn_t        kept;
    walk_conn_t        denied;
    walk_conn_t        entry;
    walk_conn_t        renewed;
    vfw_slot_t         kept_read;
    vfw_slot_t         denied_read;
    vfw_slot_t         entry_read;
    vfw_slot_t         renewed_read;
    vfw_slot_t         after;
    vfw_attach_cmd_t   order;
    vfw_dir_decision_t reply_dir;
    acl_rule           set      [$];
    acl_rule           added    [$];
    int unsigned       removed  [$];
    acl_rule           kept_rule;
    acl_rule           denied_rule;
    acl_rule           reply_rule;
    tb_frame           syn      [2];
    tb_frame           reply;
    tb_frame           f;
    bit                in_acl;
    bit                upper;
    bit                reply_upper;
    bit                old_generation;
    int unsigned       orders_before;
    int unsigned       kept_slot;
    bit         [31:0] a        [4];
    foreach (a[k]) a[k] = 32'h0A26_0001 + 32'(k * 16);

    // Two connections opened in one generation and retagged into the next
    // with their rules retired, since its rules are a fresh build
    flush_table();
    set.push_back(rule_for(StatefulZone, ProtoTcp, 1200, 1299, ACT_FORWARD, 0));
    commit_generation(set, !model.generation);
    close_for_reopen(a[0], 16'd1210, kept);
    close_for_reopen(a[1], 16'd1210, denied);
    kept_rule   = source_rule(StatefulZone, ProtoTcp, a[0]);
    denied_rule = source_rule(StatefulZone, ProtoTcp, a[1]);
    reply_rule  = source_rule(StatelessZone, ProtoUdp, a[2] + 1);
    set         = '{
        kept_rule, denied_rule, source_rule(StatelessZone, ProtoUdp, a[2]), reply_rule
    };
    commit_generation(set, !model.generation);
    old_generation = model.generation;
    walk_retag(kept, "newer copy, keep");
    walk_retag(denied, "newer copy, revalidate");

    // A decision entry of the old generation with its originator decided,
    // and a connection that the no-match action opened
    f = directed(a[2], 16'd1410, a[2] + 1, 16'd1411, ProtoUdp, 8'h00, 32'd0, 32'd0);
    f.desc.zone = StatelessZone;
    open_connection('{f}, entry);
    set_no_match(ACT_FORWARD);
    close_for_reopen(a[3], 16'd1310, renewed);
    set_no_match(ACT_DROP);

    // The new generation: the old one less the rules of the denied
    // connection and of the entry's reply
    removed = '{slot_in_force(denied_rule), slot_in_force(reply_rule)};
    edit_generation(removed, added, !old_generation);
    kept_slot = slot_in_force(kept_rule);

    // The walk's reads, then frames of the old generation that change the
    // copies: two reopening SYNs and the reply's first frame
    walk_read(kept, "newer copy, keep", kept_read);
    walk_read(denied, "newer copy, revalidate", denied_read);
    walk_read(entry, "newer copy, decision entry", entry_read);
    check(kept_read.generation == old_generation && !kept_read.rule_valid
            && denied_read.generation == old_generation && !denied_read.rule_valid,
          "newer copy: slots not retagged with their rules retired, case set up wrongly");
    reply_upper = !entry_read.orig_upper;
    reply_dir = vfw_dir_decision_t'(reply_upper ? entry_read.upper_dir : entry_read.lower_dir);
    check(!reply_dir.valid, "newer copy: the entry's reply decided in the walk's read");
    foreach (syn[k]) begin
      syn[k] = directed(a[k], 16'd1210, a[k] + 1, 16'd1211, ProtoTcp, 8'h02, 32'd5000, 32'd0);
      send_one(syn[k], k);
      check(syn[k].reopens && syn[k].wanted.action == ACT_FORWARD && syn[k].wanted.rule_valid
              && syn[k].wanted.generation == old_generation, $sformatf(
            "newer copy: SYN %0d does not reopen by a rule of the old generation", k));
    end
    kept.entry   = entry_of(syn[0]);
    denied.entry = entry_of(syn[1]);
    reply = directed(a[2] + 1, 16'd1411, a[2], 16'd1410, ProtoUdp, 8'h00, 32'd0, 32'd0);
    stateless_frame(reply, 1, 1, "newer copy, reply in the old generation");
    entry.entry = entry_of(reply);

    // The old generation has drained, and the walk of the new one starts
    switch_generation(!old_generation);

    // Keeping order: the new generation, and the SYN's rule kept, because
    // the retire bit was judged on the rule the walk read
    attach_lock(kept, kept_read, model.generation, "newer copy, keep", order);
    order.retire[0] = kept_read.rule_valid && !in_force(kept_read.rule);
    sweep_order(order, in_acl);
    wait_idle();
    model.conns[tb_lookup_model::key_of(kept.first, upper)].generation = model.generation;
    walk_read(kept, "newer copy, keep after the walk", after);
    check(after.generation == model.generation && after.rule_valid && after.rule == kept_slot,
          $sformatf("newer copy, keep: slot of rule %0d valid %0d in generation %0d, expected rule %0d in generation %0d",
                    after.rule, after.rule_valid, after.generation, kept_slot, model.generation));
    f = directed(a[0] + 1, 16'd1211, a[0], 16'd1210, ProtoTcp, 8'h12, 32'd7000, 32'd5001);
    send_one(f, 1);
    check(f.wanted.source == SRC_CONN && f.wanted.generation == model.generation,
          "newer copy, keep: the model does not take the SYN+ACK in the new generation");
    $display("%s: newer copy, keep: slot rule %0d generation %0d, SYN+ACK %s", NAME, after.rule,
             after.generation, show(f.got));

    // Revalidating order that denies the reopened connection
    attach_lock(denied, denied_read, model.generation, "newer copy, revalidate", order);
    order.doom                              = 1'b1;
    order.decisions_valid                   = 1'b1;
    order.decisions[denied_read.orig_upper] = walk_verdict(denied.first);
    check(order.decisions[denied_read.orig_upper].action == ACT_DROP,
          "newer copy, revalidate: the new generation allows the connection, case set up wrongly");
    watch_slot(denied, 1);
    orders_before = doomed_orders;
    doomed_answer = '0;
    sweep_order(order, in_acl);
    forget(denied.first);
    wait_idle();
    check_walk_delete(denied, "newer copy, revalidate", orders_before);

    // Interface section 7.10: the delete record names the connection's rule
    // and generation, which are the reopening SYN's and not the walk's read
    check(doomed_answer.rule == syn[1].wanted.rule && doomed_answer.generation == old_generation,
          $sformatf("newer copy, revalidate: doom answered with rule %0d generation %0d, expected the SYN's rule %0d generation %0d (the walk read rule %0d generation %0d)",
                    doomed_answer.rule, doomed_answer.generation, syn[1].wanted.rule,
                    old_generation, denied_read.rule, denied_read.generation));
    $display("%s: newer copy, revalidate: doom answered with rule %0d generation %0d", NAME,
             doomed_answer.rule, doomed_answer.generation);
    f = directed(a[1] + 1, 16'd1211, a[1], 16'd1210, ProtoTcp, 8'h12, 32'd7000, 32'd5001);
    send_one(f, 1);
    check(f.wanted.reason == DROP_TCP_NO_CONN,
          "newer copy, revalidate: the model keeps the connection");
    $display("%s: newer copy, revalidate: %0d delete records, SYN+ACK %s", NAME,
             doomed_orders - orders_before, show(f.got));

    // Revalidating order that carries the originator's decision alone
    attach_lock(entry, entry_read, model.generation, "newer copy, decision entry", order);
    order.decisions_valid                  = 1'b1;
    order.decisions[entry_read.orig_upper] = walk_verdict(entry.first);
    sweep_order(order, in_acl);
    wait_idle();
    reply = directed(a[2] + 1, 16'd1411, a[2], 16'd1410, ProtoUdp, 8'h00, 32'd0, 32'd0);
    stateless_frame(reply, 1, 1, "newer copy, reply after the walk");
    check(reply.wanted.generation == model.generation && !reply.wanted.rule_valid,
          "newer copy, decision entry: the model does not take the reply's no-match action");
    f = directed(a[2], 16'd1410, a[2] + 1, 16'd1411, ProtoUdp, 8'h00, 32'd0, 32'd0);
    stateless_frame(f, 0, 0, "newer copy, originator after the walk");
    $display("%s: newer copy, decision entry: reply %s, originator %s", NAME, show(reply.got),
             show(f.got));

    // Revalidating order that meets a copy reopened in the new generation
    walk_lock_denied(renewed, "newer copy, reopened in the new generation", renewed_read, order);
    set_no_match(ACT_FORWARD);
    f = directed(a[3], 16'd1310, a[3] + 1, 16'd1311, ProtoTcp, 8'h02, 32'd5000, 32'd0);
    send_one(f, 0);
    check(f.reopens && f.wanted.action == ACT_FORWARD && !f.wanted.rule_valid,
          "newer copy, reopened in the new generation: the SYN does not reopen, case set up wrongly");
    watch_slot(renewed, 1);
    orders_before = doomed_orders;
    sweep_order(order, in_acl);
    wait_idle();
    check(doomed_orders == orders_before && watch_deletes == 0, $sformatf(
          "newer copy, reopened in the new generation: %0d delete records and %0d deletes",
          doomed_orders - orders_before, watch_deletes));
    watch_on = 0;
    f = directed(a[3] + 1, 16'd1311, a[3], 16'd1310, ProtoTcp, 8'h12, 32'd7000, 32'd5001);
    send_one(f, 1);
    check(f.wanted.source == SRC_CONN && f.wanted.action == ACT_FORWARD,
          "newer copy, reopened in the new generation: the model does not take the SYN+ACK");
    set_no_match(ACT_DROP);
    $display("%s: newer copy, reopened in the new generation: SYN+ACK %s", NAME, show(f.got));
  endtask

  // ==========================================================================
  // ICMP keys
  // ==========================================================================

  // A stateful zone that drops a miss no rule matches. Its rules forward
  // destination unreachable messages of any host (types 3 and 1), and echo
  // requests and ICMPv6 type 0 messages of hosts whose address has bit 8
  // set.
  localparam int unsigned IcmpZone = 4;

  function automatic void icmp_key_rules(ref acl_rule set[$]);
    acl_rule r;
    for (int family = 0; family < 2; family++) begin
      int protocol;
      protocol = family ? ProtoIcmpV6 : ProtoIcmp;
      r = rule_for(IcmpZone, protocol, 0, 65535, ACT_FORWARD, 0);
      r.lo[0] = family ? 16'h0100 : 16'h0300;
      r.hi[0] = family ? 16'h01FF : 16'h03FF;
      set.push_back(r);
      r = rule_for(IcmpZone, protocol, 0, 65535, ACT_FORWARD, 0);
      r.lo[0] = family ? 16'h8000 : 16'h0800;
      r.hi[0] = family ? 16'h80FF : 16'h08FF;
      r.value.src_addr[8] = 1'b1;
      r.mask.src_addr[8] = 1'b1;
      set.push_back(r);
    end
    r = rule_for(IcmpZone, ProtoIcmpV6, 0, 65535, ACT_FORWARD, 0);
    r.lo[0] = 16'h0000;
    r.hi[0] = 16'h00FF;
    r.value.src_addr[8] = 1'b1;
    r.mask.src_addr[8] = 1'b1;
    set.push_back(r);
  endfunction

  function automatic tb_frame icmp_key_frame_of(int family, bit [31:0] src, bit [15:0] type_code,
                                                bit [31:0] dst, bit [15:0] ident);
    tb_frame f;
    f = echo_frame(family, src, type_code, dst, ident);
    f.desc.zone = IcmpZone;
    return f;
  endfunction

  // A create or deny record holds the model's key of the frame
  function automatic void check_record(tb_frame f, vfw_event_t e, vfw_event_e kind, string what);
    bit [143:0] lower;
    bit [143:0] higher;
    bit         upper;
    tb_lookup_model::key_endpoints(f.desc, lower, higher, upper);
    check(e.kind == kind && e.zone == f.desc.zone && e.protocol == f.desc.protocol
            && e.ipv6 == f.desc.ipv6 && {e.lower_addr, e.lower_port} == lower
            && {e.upper_addr, e.upper_port} == higher, $sformatf(
          "%s: %s record %h/%h to %h/%h, expected %s %h to %h", what, e.kind.name(),
          e.lower_addr, e.lower_port, e.upper_addr, e.upper_port, kind.name(), lower, higher));
  endfunction

  // One frame on an idle path, the outcome the model must give it, and the
  // records it must raise
  task automatic icmp_key_frame(tb_frame f, int port, bit by_connection, bit allowed,
                                string what);
    int unsigned creates_before;
    int unsigned denies_before;
    int unsigned occupancy_before;
    creates_before   = create_log.size();
    denies_before    = deny_log.size();
    occupancy_before = occupancy;
    send_one(f, port);
    if (by_connection) begin
      check(f.wanted.source == SRC_CONN && f.wanted.action == ACT_FORWARD, $sformatf(
            "%s: the model does not forward by the connection", what));
      check(occupancy == occupancy_before && create_log.size() == creates_before
              && deny_log.size() == denies_before, $sformatf(
            "%s: occupancy %0d from %0d, %0d create and %0d deny records", what, occupancy,
            occupancy_before, create_log.size() - creates_before,
            deny_log.size() - denies_before));
    end else if (allowed) begin
      check(f.wanted.source == SRC_RULE && f.wanted.action == ACT_FORWARD, $sformatf(
            "%s: the model does not allow it by a rule", what));
      check(create_log.size() == creates_before + 1 && deny_log.size() == denies_before,
            $sformatf("%s: %0d create and %0d deny records", what,
                      create_log.size() - creates_before, deny_log.size() - denies_before));
      if (create_log.size() > creates_before) check_record(f, create_log[$], EVENT_CREATE, what);
    end else begin
      check(f.wanted.reason == DROP_ACL_DENY && f.wanted.source == SRC_DEFAULT, $sformatf(
            "%s: the model does not deny it as a miss", what));
      check(create_log.size() == creates_before && deny_log.size() == denies_before + 1
              && occupancy == occupancy_before, $sformatf(
            "%s: %0d create and %0d deny records, occupancy %0d from %0d", what,
            create_log.size() - creates_before, deny_log.size() - denies_before, occupancy,
            occupancy_before));
      if (deny_log.size() > denies_before) check_record(f, deny_log[$], EVENT_DENY, what);
    end
  endtask

  // The model's key of a frame, as a sweeper lock carries it
  function automatic vfw_key_t model_key_of(tb_frame f);
    vfw_key_t   key;
    bit [143:0] lower;
    bit [143:0] higher;
    bit         upper;
    tb_lookup_model::key_endpoints(f.desc, lower, higher, upper);
    key                              = '0;
    key.zone                         = f.desc.zone;
    key.protocol                     = f.desc.protocol;
    key.ipv6                         = f.desc.ipv6;
    {key.lower_addr, key.lower_port} = lower;
    {key.upper_addr, key.upper_port} = higher;
    return key;
  endfunction

  // Host A (address bit 8 set) and host B of the zone, ICMP and ICMPv6, with
  // A's address below and above B's. A destination unreachable from A opens
  // a connection, and redirects either way are misses of keys of their own.
  // A's echo request with code 0 opens a connection that its reply finds,
  // and B's request with A's identifier is a miss. A reply with code 1 is a
  // miss until A's request with code 1 opens a connection of its own. In
  // ICMPv6 a type 0 message from A opens a connection and one from B is a
  // miss. A non-first fragment from B is a miss keyed from its source.
  // Aging locks of the keys that opened connections must then be granted
  // the entries that hold them.
  task automatic icmp_key_cases();
    zone_cfg[IcmpZone] = '{
        mode: ZONE_STATEFUL,
        non_ip_action: ACT_DROP,
        no_match_action: ACT_DROP,
        mirror: 1'b0
    };
    model.zone_cfg[IcmpZone] = zone_cfg[IcmpZone];
    repeat (4) @(posedge clk);
    for (int family = 0; family < 2; family++) begin
      for (int above = 0; above < 2; above++) begin
        bit [31:0]     a;
        bit [31:0]     b;
        bit [15:0]     ident;
        bit [15:0]     request;
        bit [15:0]     reply;
        tb_frame       f;
        vfw_key_t      keys[$];
        int unsigned   entries[$];
        string         names[$];
        vfw_lock_rsp_t answer;
        string         what;
        what    = $sformatf("ICMP keys, family %0d, A %s B", family, above ? "above" : "below");
        a       = 32'h0A14_0000 | (above ? 32'h0300 : 32'h0100) | 32'(2 * family + above + 1);
        b       = 32'h0A14_0200 | 32'(2 * family + above + 1);
        ident   = 16'h4A00 | 16'(2 * family + above);
        request = family ? 16'h8000 : 16'h0800;
        reply   = family ? 16'h8100 : 16'h0000;

        f = icmp_key_frame_of(family, a, family ? 16'h0101 : 16'h0301, b, 16'h0000);
        icmp_key_frame(f, 0, 0, 1, {what, ", destination unreachable"});
        keys.push_back(model_key_of(f));
        entries.push_back(matched_entry[0][f.desc.handle.index]);
        names.push_back("destination unreachable");

        f = icmp_key_frame_of(family, a, family ? 16'h8901 : 16'h0501, b, 16'h0000);
        icmp_key_frame(f, 0, 0, 0, {what, ", redirect from A"});
        f = icmp_key_frame_of(family, b, family ? 16'h8900 : 16'h0500, a, 16'h0000);
        icmp_key_frame(f, 1, 0, 0, {what, ", redirect from B"});

        f = icmp_key_frame_of(family, a, request, b, ident);
        icmp_key_frame(f, 0, 0, 1, {what, ", echo request from A"});
        keys.push_back(model_key_of(f));
        entries.push_back(matched_entry[0][f.desc.handle.index]);
        names.push_back("echo request");
        f = icmp_key_frame_of(family, b, reply, a, ident);
        icmp_key_frame(f, 1, 1, 0, {what, ", echo reply"});
        f = icmp_key_frame_of(family, b, request, a, ident);
        icmp_key_frame(f, 1, 0, 0, {what, ", echo request from B"});

        f = icmp_key_frame_of(family, b, reply | 16'h0001, a, ident);
        icmp_key_frame(f, 1, 0, 0, {what, ", echo reply with code 1 before its request"});
        f = icmp_key_frame_of(family, a, request | 16'h0001, b, ident);
        icmp_key_frame(f, 0, 0, 1, {what, ", echo request with code 1"});
        keys.push_back(model_key_of(f));
        entries.push_back(matched_entry[0][f.desc.handle.index]);
        names.push_back("echo request with code 1");
        f = icmp_key_frame_of(family, b, reply | 16'h0001, a, ident);
        icmp_key_frame(f, 1, 1, 0, {what, ", echo reply with code 1"});

        if (family) begin
          f = icmp_key_frame_of(family, a, 16'h0000, b, 16'h0000);
          icmp_key_frame(f, 0, 0, 1, {what, ", type 0 from A"});
          keys.push_back(model_key_of(f));
          entries.push_back(matched_entry[0][f.desc.handle.index]);
          names.push_back("type 0");
          f = icmp_key_frame_of(family, b, 16'h0000, a, 16'h0000);
          icmp_key_frame(f, 1, 0, 0, {what, ", type 0 from B"});
        end

        f = icmp_key_frame_of(family, b, 16'h0000, a, 16'h0000);
        f.desc.frag     = FRAG_NONFIRST;
        f.desc.l4_valid = 1'b0;
        icmp_key_frame(f, 1, 0, 0, {what, ", non-first fragment from B"});

        foreach (keys[k]) begin
          sweep_lock(keys[k], 1'b0, answer);
          check(answer.result == LOCK_GRANTED && 32'(answer.entry) == entries[k], $sformatf(
                "%s: aging lock of the %s key answered %s for entry %0d, not %0d", what,
                names[k], answer.result.name(), answer.entry, entries[k]));
          if (answer.result == LOCK_GRANTED) sweep_release(answer.entry, 1'b0);
        end
        repeat (4) @(posedge clk);
      end
    end
  endtask

  // ==========================================================================
  // Waits beside lookups in every cycle
  // ==========================================================================

  // Longest runs of lookups in consecutive cycles, of a sweeper lock waiting
  // beside them, and of a bucket read's key fetch left unanswered. The lock
  // is read from the lookup core's pending lock and its handshake.
  bit          run_watch_on;
  int unsigned lookup_run;
  int unsigned lookup_run_max;
  int unsigned lock_run;
  int unsigned lock_run_max;
  bit          fetch_asked;
  int unsigned fetch_run;
  int unsigned fetch_run_max;

  always @(posedge clk) begin
    if (rst_n && run_watch_on) begin
      lookup_run = lookup_valid ? lookup_run + 1 : 0;
      if (lookup_run > lookup_run_max) lookup_run_max = lookup_run;
      lock_run = ((u_lookup.lock_pending_q || u_lookup.lock_accept) && lookup_valid) ?
          lock_run + 1 : 0;
      if (lock_run > lock_run_max) lock_run_max = lock_run;
      fetch_run = (fetch_asked && !u_lookup.key_read_done) ? fetch_run + 1 : 0;
      if (fetch_run > fetch_run_max) fetch_run_max = fetch_run;
      fetch_asked = u_lookup.key_read;
    end
  end

  // Twelve connections that the table holds and the tracker does not, and
  // eight that the tracker holds, on alternating ports at one lookup a
  // cycle. Each first frame of the twelve follows a frame of the eight,
  // whose checks and updates fill the state stage, so that the bucket reads
  // of the twelve wait in the queue. Two more frames of each of the twelve
  // then join their entries, leaving the stage to the bucket results. The
  // reads issue again, and each read from the queue fetches its key while
  // every compare reads a candidate. A sweeper lock of a free key is
  // offered once the lookups have begun.
  task automatic back_to_back_cases();
    int unsigned   reads;
    int unsigned   held;
    tb_frame       group  [$];
    tb_frame       run    [$];
    walk_conn_t    c;
    vfw_lock_rsp_t answer;
    vfw_key_t      lock_key;
    reads = 12;
    held  = 8;

    flush_table();
    set_no_match(ACT_DROP);
    commit_generation(rule_set, !generation_in_force);
    for (int k = 0; k < reads + held; k++) begin
      bit [31:0] a;
      a     = 32'h0A30_0000 + 32'(k * 2);
      group = '{directed(a, 16'd1001, a + 1, 16'd1002, ProtoUdp, 8'h00, 32'd0, 32'd0)};
      open_connection(group, c);
      if (k < reads) leave_tracker(c, "back to back");
    end

    // Keys 0 to 11 read the buckets, keys 12 to 19 are held
    for (int n = 0; n < 4 * reads; n++) begin
      bit [31:0] a;
      if (n < 2 * reads) begin
        a = 32'h0A30_0000 + 32'(((n % 2 == 0) ? reads + (n / 2) % held : n / 2) * 2);
      end else begin
        a = 32'h0A30_0000 + 32'((n % reads) * 2);
      end
      run.push_back(directed(a, 16'd1001, a + 1, 16'd1002, ProtoUdp, 8'h00, 32'd0, 32'd0));
    end
    lock_key = model_key_of(
        directed(32'h0A31_0001, 16'd1001, 32'h0A31_0002, 16'd1002, ProtoUdp, 8'h00, 32'd0, 32'd0));

    lookup_run     = 0;
    lookup_run_max = 0;
    lock_run       = 0;
    lock_run_max   = 0;
    fetch_asked    = 0;
    fetch_run      = 0;
    fetch_run_max  = 0;
    run_watch_on   = 1;
    fork
      foreach (run[i]) if (i % 2 == 0) send(run[i], 0);
      begin
        @(posedge clk);
        foreach (run[i]) if (i % 2 == 1) send(run[i], 1);
      end
    join_none
    wait (lookup_run >= 3);
    sweep_lock(lock_key, 1'b0, answer);
    check(answer.result == LOCK_GRANTED, $sformatf(
          "back to back: lock of a free key answered %s", answer.result.name()));
    if (answer.result == LOCK_GRANTED) sweep_release(answer.entry, 1'b0);
    wait_idle();
    run_watch_on = 0;

    $display("%s: %0d lookups in consecutive cycles, lock waited %0d cycles, key fetch %0d cycles",
             NAME, lookup_run_max, lock_run_max, fetch_run_max);
    check(lookup_run_max > 10, "back to back: no run of more than ten lookups");
    check(lock_run_max > 10, "back to back: lock did not wait beside more than ten lookups");
    check(fetch_run_max > 10, "back to back: key fetch did not wait more than ten cycles");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    model  = new();
    model.capacity = CFG.buckets * Ways;
    full_ways_min = model.capacity;
    loader = new(CFG.rules);
    for (int z = 0; z < Zones; z++) begin
      zone_cfg[z] = '{
          mode: ZONE_BYPASS,
          non_ip_action: ACT_FORWARD,
          no_match_action: ACT_DROP,
          mirror: 1'b0
      };
    end
    zone_cfg[StatefulZone] = '{
        mode: ZONE_STATEFUL,
        non_ip_action: ACT_DROP,
        no_match_action: ACT_DROP,
        mirror: 1'b0
    };
    zone_cfg[EchoZone] = '{
        mode: ZONE_STATEFUL,
        non_ip_action: ACT_DROP,
        no_match_action: ACT_DROP,
        mirror: 1'b0
    };
    zone_cfg[StatelessZone] = '{
        mode: ZONE_STATELESS,
        non_ip_action: ACT_DROP,
        no_match_action: ACT_FORWARD,
        mirror: 1'b1
    };
    foreach (zone_cfg[z]) model.zone_cfg[z] = zone_cfg[z];
    fail_open = 1'b0;
    token_rate = '1;
    token_burst = '1;
    admission_count = 0;
    hash_key = {32'h1234_5678, 32'h9abc_def0, 32'h0f1e_2d3c, 32'h4b5a_6978};
    cmd_valid = 1'b0;
    cmd = '0;
    lock_valid = 1'b0;
    lock_req = '0;
    release_valid = 1'b0;
    release_entry = '0;
    release_revalidated = 1'b0;
    sweep_op_valid = 1'b0;
    sweep_op_req = '0;
    attach_valid = 1'b0;
    attach = '0;
    generation_in_force = 1'b0;
    flush_request = 1'b0;
    hold_sends = 0;
    for (int p = 0; p < Ports; p++) begin
      rx_free_at[p] = 0;
      last_desc[p]  = -10;
      inflight[p]   = 0;
      for (int h = 0; h < 64; h++) handle_used[p][h] = 0;
    end
    make_flows();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!table_ready) @(posedge clk);
    load_rules();

    idle_syn();
    $display("%s: phase merge", NAME);
    merge_cases();
    $display("%s: phase tag collisions", NAME);
    tag_collision_cases();
    $display("%s: %0d entries allocated with a tag another live entry held", NAME, spilled_count);
    check(spilled_count >= 8, "keys of a shared tag did not reach the spill slots");
    $display("%s: phase full spill slots", NAME);
    spill_full_cases();
    $display("%s: shared tag with both spill slots in use: miss refused %0d, lock answers %p",
             NAME, spill_full_refused, lock_answers);
    $display("%s: phase stateless", NAME);
    stateless_cases();
    $display("%s: phase reopen", NAME);
    reopen_cases();
    $display("%s: phase echo", NAME);
    echo_cases();
    $display("%s: phase ICMP keys", NAME);
    icmp_key_cases();
    $display("%s: phase random", NAME);
    random_phase(3000, 5, 5);
    wait_idle();
    $display("%s: phase admission", NAME);
    token_rate[StatefulZone] = '0;
    model.admission_closed[StatefulZone] = 1;
    repeat (4) @(posedge clk);
    admission_cases(6);
    random_phase(800, 5, 5);
    wait_idle();
    token_rate[StatefulZone] = '1;
    model.admission_closed[StatefulZone] = 0;
    repeat (4) @(posedge clk);
    admission_cases(6);
    $display("%s: %0d new connections refused at admission", NAME, admission_count);
    check(admission_count > 0, "no new connection of the closed zone was refused");
    $display("%s: phase flush", NAME);
    fork
      random_phase(1500, 5, 5);
      begin
        repeat (3000) @(posedge clk);
        flush_table();
        repeat (2000) @(posedge clk);
        flush_table();
      end
    join
    wait_idle();
    $display("%s: %0d flushes, %0d frames dropped as not ready by them", NAME, flushes,
             flushed_count);
    $display("%s: phase load", NAME);
    load_phase(1500, 0);
    $display("%s: hits on both ports, worst decision latency %0d and %0d cycles", NAME,
             latency_max[0], latency_max[1]);
    $display("%s: phase flood", NAME);
    load_phase(1500, 1);
    $display(
        "%s: hits on port 0 beside a flood on port 1, worst decision latency %0d cycles, %0.3f ACL lookups per cycle",
        NAME, latency_max[0], acl_rate);
    check(acl_rate > 0.24, "ACL below one lookup every four cycles under the flood");
    $display("%s: phase acl choice", NAME);
    acl_choice_phase(60);
    acl_credit_phase(20);
    $display("%s: phase bypass and fragments", NAME);
    bypass_phase(40);
    fragment_phase(40);
    random_phase(1000, 2, 2);
    wait_idle();
    provisional_deletes = deletes;
    $display("%s: phase walk", NAME);
    walk_cases();
    $display("%s: phase stale read", NAME);
    walk_newer_copies();
    $display("%s: phase back to back", NAME);
    back_to_back_cases();

    for (int e = 0; e < CFG.tracker_entries; e++) begin
      check(u_lookup.u_tracker.inflight_q[e] == 0 && u_lookup.u_tracker.waiting_q[e] == 0,
            $sformatf("tracker entry %0d still holds frames", e));
    end
    check(decided_count == sent_count, $sformatf(
          "%0d frames sent, %0d decided", sent_count, decided_count));
    check(generation_busy == 2'b00, "lookups still counted in flight");
    $display(
        "%s: %0d frames, %0d refused as busy, %0d create and %0d deny events, decision queue peak %0d",
        NAME, sent_count, busy_count, created_events, deny_events, max_queue);
    $display(
        "%s: %0d frames waited behind a lookup, %0d handed out, %0d of them while the entry was in the ACL again, %0d updates applied after the check",
        NAME, appended, popped + reread_count, shared_behind, deferred);
    $display("%s: %0d hits refused as classifier_busy", NAME, busy_hit_count);
    $display(
        "%s: %0d inserts refused as table_full, the first with %0d of %0d ways in use (table occupancy output %0d)",
        NAME, full_count, full_count == 0 ? 0 : full_ways_min, model.capacity, full_occupancy);
    $display("%s: %0d provisional connections deleted", NAME, provisional_deletes);
    $display("%s: %0d reopening SYNs found their connection by a bucket read", NAME,
             reopened_by_read);
    check(reopened_by_read != 0, "no reopening SYN found its connection by a bucket read");
    check(
        appended != 0 && popped + reread_count == appended && shared_behind != 0 && deferred != 0
          && provisional_deletes != 0,
        "merge, re-lookup, deferred update or provisional delete never exercised");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS: %s", NAME);
    else $display("FAIL: %s", NAME);
    $finish;
  end

endmodule
