// ============================================================================
// loader_standin.sv : behavioural loader for the testbench self-check
// ============================================================================

// Stands in for the loader RTL when the testbench itself is checked. It
// follows the register interface with plain behavioural code, defers every
// row, boundary and membership write to COMMIT, and can carry one deliberate
// fault chosen by +FAULT=name.
module vfw_policy_loader
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter vfw_cfg_t CFG       = VfwCfgDefault,
    parameter type      reg_req_t = vfw_reg_req_t,
    parameter type      reg_rsp_t = vfw_reg_rsp_t,
    parameter type      cmd_t     = vfw_acl_cmd_t
) (
    input logic clk,
    input logic rst_n,

    input  logic     reg_valid,
    output logic     reg_ready,
    input  reg_req_t reg_req,
    output logic     reg_rsp_valid,
    output reg_rsp_t reg_rsp,

    output logic cmd_valid,
    input  logic cmd_ready,
    output cmd_t cmd,
    input  logic cmd_done,

    output logic tables_ready,

    output logic       generation,
    input  logic [1:0] generation_busy,
    input  logic [1:0] acl_busy,

    input  logic revalidate,
    output logic walk_start,
    output logic walk_revalidate,
    input  logic walk_done,

    output logic                clear_valid,
    input  logic                clear_ready,
    output logic [RuleBits-1:0] clear_slot
);

  localparam int unsigned Rules = CFG.rules;
  localparam int unsigned Rows = AclPortRows;
  localparam int unsigned Groups = Rules / AclGroupRules;

  string fault;

  initial begin
    if (!$value$plusargs("FAULT=%s", fault)) fault = "none";
  end

  // ==========================================================================
  // State
  // ==========================================================================

  logic [31:0] staged[int unsigned];

  bit          busy;
  bit          open;
  bit          fresh;
  bit          draining;
  bit          live;
  int unsigned commits;
  int unsigned result;

  // Per slot: membership by generation and the written rule
  bit          member[2][Rules];
  int unsigned lo[Rules][2];
  int unsigned hi[Rules][2];

  // Per generation and field: interval starts and their rows
  int unsigned starts[2][2][$];
  int unsigned rows[2][2][$];
  int unsigned copy_from[2][2][$];
  bit          added[Rules];

  // Image of what has been written to the row RAMs
  bit          image[2][Rows][Rules];
  bit          member_image[2][Rules];

  cmd_t        acl_queue[$];
  int unsigned acl_sent;
  int unsigned acl_done;
  int unsigned clear_queue[$];
  int unsigned work_queue[$];

  function automatic cmd_t blank(vfw_acl_op_e op);
    cmd_t c;
    c    = '0;
    c.op = op;
    return c;
  endfunction

  // ==========================================================================
  // Counts
  // ==========================================================================

  function automatic int unsigned free_slots();
    int unsigned count;
    count = 0;
    for (int s = 0; s < Rules; s++) begin
      if (!member[live][s] && !((open || draining) && member[!live][s])) count++;
    end
    if (fault == "free_off") count++;
    return count;
  endfunction

  function automatic int unsigned free_rows(int unsigned field);
    bit          used [Rows];
    int unsigned count;
    if (!(open && fresh)) foreach (rows[live][field][k]) used[rows[live][field][k]] = 1'b1;
    if (open || draining) foreach (rows[!live][field][k]) used[rows[!live][field][k]] = 1'b1;
    count = 0;
    foreach (used[r]) if (!used[r]) count++;
    return count;
  endfunction

  function automatic logic [31:0] status_word();
    return {16'(commits), 4'b0, 4'(result), 3'b0, live, draining, open && fresh, open, busy};
  endfunction

  // ==========================================================================
  // Register window
  // ==========================================================================

  typedef struct {
    reg_rsp_t rsp;
    longint   due;
  } answer_t;

  answer_t answers[$];
  longint  now;
  logic    ready_draw;

  // Staging writes wait while a command runs
  always_comb begin
    int unsigned offset;
    offset    = int'(reg_req.addr - RegLoaderBase) & ~3;
    reg_ready = ready_draw && !(busy && reg_valid && reg_req.write && offset >= 'h08 &&
                                offset <= 'h5C);
  end

  function automatic bit rw_offset(int unsigned offset, output logic [31:0] mask);
    case (offset)
      'h08: mask = 32'h3FF;
      'h0C: mask = 32'h7;
      'h50, 'h54: mask = 32'h000F_FF0F;
      default: mask = 32'hFFFF_FFFF;
    endcase
    return offset >= 'h08 && offset <= 'h5C;
  endfunction

  function automatic reg_rsp_t access(reg_req_t request);
    reg_rsp_t    answer;
    int unsigned offset;
    logic [31:0] mask;
    logic [31:0] bytes;
    answer = '0;
    offset = int'(request.addr - RegLoaderBase) & ~3;
    for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{request.strb[b]}};
    if (rw_offset(offset, mask)) begin
      if (request.write) begin
        logic [31:0] data;
        data = request.data;
        if (offset == 'h0C && data[1:0] == 2'd3) data[1:0] = staged[offset][1:0];
        staged[offset] = ((staged[offset] & ~bytes) | (data & bytes)) & mask;
      end
      else answer.data = staged[offset];
    end else if (offset == 'h00) begin
      if (request.write && request.strb[0]) command(request.data[3:0]);
    end else if (offset == 'h04) begin
      if (!request.write) answer.data = status_word();
    end else if (offset == 'h60) begin
      if (!request.write) answer.data = free_slots();
    end else if (offset == 'h64) begin
      if (!request.write) answer.data = {7'b0, 9'(free_rows(1)), 7'b0, 9'(free_rows(0))};
    end else begin
      answer.error = 1'b1;
    end
    return answer;
  endfunction

  function automatic void command(int unsigned code);
    if (busy && fault != "busy_accept") begin
      result = LOAD_ERR_BUSY;
      return;
    end
    busy = 1'b1;
    work_queue.push_back(code);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_draw    <= 1'b0;
      reg_rsp_valid <= 1'b0;
      reg_rsp       <= '0;
      answers.delete();
      now = 0;
    end else begin
      now++;
      if (reg_valid && reg_ready) begin
        answers.push_back(answer_t'{rsp: access(reg_req), due: now + $urandom_range(2)});
      end
      reg_rsp_valid <= 1'b0;
      if (answers.size() != 0 && answers[0].due <= now) begin
        answer_t next;
        next = answers.pop_front();
        reg_rsp_valid <= 1'b1;
        reg_rsp       <= next.rsp;
      end
      ready_draw <= $urandom_range(3) != 0;
    end
  end

  // ==========================================================================
  // ACL writes and counter clears
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid   <= 1'b0;
      cmd         <= '0;
      clear_valid <= 1'b0;
      clear_slot  <= '0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        void'(acl_queue.pop_front());
        acl_sent++;
      end
      if (cmd_done) acl_done++;
      cmd_valid <= acl_queue.size() != 0;
      if (acl_queue.size() != 0) cmd <= acl_queue[0];

      if (clear_valid && clear_ready) void'(clear_queue.pop_front());
      clear_valid <= clear_queue.size() != 0;
      if (clear_queue.size() != 0) clear_slot <= RuleBits'(clear_queue[0]);
    end
  end

  task automatic acl_wait();
    while (acl_queue.size() != 0 || acl_done != acl_sent) @(posedge clk);
  endtask

  function automatic void put_tables(bit g, int unsigned f);
    cmd_t c;
    int unsigned n;
    n = starts[g][f].size() - 1;
    for (int j = 0; j < AclPortRows - 1; j++) begin
      c            = blank(ACL_CMD_BOUNDARY);
      c.field      = f[0];
      c.generation = g;
      c.index      = AclIntervalBits'(j);
      c.boundary   = (j < n) ? L4PortBits'(starts[g][f][j+1]) : 16'hFFFF;
      acl_queue.push_back(c);
    end
    for (int i = 0; i < AclPortRows; i++) begin
      c            = blank(ACL_CMD_POINTER);
      c.field      = f[0];
      c.generation = g;
      c.index      = AclIntervalBits'(i);
      c.row        = AclRowBits'(rows[g][f][(i <= n) ? i : n]);
      acl_queue.push_back(c);
    end
  endfunction

  function automatic void put_word(int unsigned f, int unsigned row, int unsigned group);
    cmd_t c;
    c       = blank(ACL_CMD_ROW_WORD);
    c.field = f[0];
    c.row   = AclRowBits'(row);
    c.slot  = RuleBits'(group * AclGroupRules);
    for (int k = 0; k < AclGroupRules; k++) c.word[k] = image[f][row][group*AclGroupRules+k];
    acl_queue.push_back(c);
  endfunction

  function automatic bit covers(int unsigned slot, int unsigned f, int unsigned start);
    int unsigned top;
    top = hi[slot][f];
    if (fault == "range_edge" && top > lo[slot][f]) top--;
    return start >= lo[slot][f] && start <= top;
  endfunction

  // ==========================================================================
  // Commands
  // ==========================================================================

  function automatic int unsigned find_interval(bit g, int unsigned f, int unsigned port);
    int unsigned k;
    k = 0;
    while (k + 1 < starts[g][f].size() && starts[g][f][k+1] <= port) k++;
    return k;
  endfunction

  function automatic bit has_start(bit g, int unsigned f, int unsigned port);
    foreach (starts[g][f][k]) if (starts[g][f][k] == port) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void needed(int unsigned l, int unsigned h, ref int unsigned list[$]);
    list.delete();
    if (l > 0) list.push_back(l);
    if (h < 65535) list.push_back(h + 1);
  endfunction

  // Boundaries that no member of the shadow needs any more are dropped. The
  // merged interval keeps the row of its first part, and the row of the
  // second stays with the live generation.
  function automatic void prune(int unsigned slot);
    bit g;
    g = !live;
    for (int f = 0; f < 2; f++) begin
      int unsigned list[$];
      needed(lo[slot][f], hi[slot][f], list);
      foreach (list[k]) begin
        bit still;
        still = 1'b0;
        for (int s = 0; s < Rules; s++) begin
          if (member[g][s] && (lo[s][f] == list[k] || (hi[s][f] < 65535 && hi[s][f] + 1 == list[k])))
            still = 1'b1;
        end
        if (!still) begin
          for (int j = 1; j < starts[g][f].size(); j++) begin
            if (starts[g][f][j] == list[k]) begin
              starts[g][f].delete(j);
              rows[g][f].delete(j);
              copy_from[g][f].delete(j);
              break;
            end
          end
        end
      end
      if (fresh) foreach (rows[g][f][j]) rows[g][f][j] = j;
    end
  endfunction

  task automatic do_add();
    int unsigned slot;
    int unsigned l[2];
    int unsigned h[2];
    int unsigned fresh_bounds[2][$];
    bit          g;
    cmd_t        c;
    g    = !live;
    slot = staged['h08];
    l[0] = staged['h58][15:0];
    h[0] = staged['h58][31:16];
    l[1] = staged['h5C][15:0];
    h[1] = staged['h5C][31:16];
    if (slot >= Rules || member[0][slot] || member[1][slot]) begin
      result = LOAD_ERR_SLOT;
      return;
    end
    if (l[0] > h[0] || l[1] > h[1]) begin
      result = LOAD_ERR_RANGE;
      return;
    end
    for (int f = 0; f < 2; f++) begin
      int unsigned list[$];
      needed(l[f], h[f], list);
      foreach (list[k]) if (!has_start(g, f, list[k])) fresh_bounds[f].push_back(list[k]);
      if (starts[g][f].size() - 1 + fresh_bounds[f].size() > AclPortRows - 1) begin
        result = LOAD_ERR_NO_BOUNDARY;
        return;
      end
      if (!fresh && fresh_bounds[f].size() > free_rows(f) && fault != "no_row_missing") begin
        result = LOAD_ERR_NO_ROW;
        return;
      end
    end

    // Place the new boundaries
    for (int f = 0; f < 2; f++) begin
      foreach (fresh_bounds[f][k]) begin
        int unsigned at;
        int unsigned row;
        at = find_interval(g, f, fresh_bounds[f][k]);
        if (fresh) begin
          row = 0;
        end else begin
          bit used[Rows];
          foreach (rows[live][f][j]) used[rows[live][f][j]] = 1'b1;
          foreach (rows[g][f][j]) used[rows[g][f][j]] = 1'b1;
          row = 0;
          while (row < Rows && used[row]) row++;
          if (row == Rows) row = rows[g][f][at];
        end
        starts[g][f].insert(at + 1, fresh_bounds[f][k]);
        rows[g][f].insert(at + 1, row);
        copy_from[g][f].insert(at + 1, (copy_from[g][f][at] != Rows) ? copy_from[g][f][at] :
                                       rows[g][f][at]);
      end
      if (fresh) foreach (rows[g][f][k]) rows[g][f][k] = k;
    end

    for (int f = 0; f < 2; f++) begin
      lo[slot][f] = l[f];
      hi[slot][f] = h[f];
    end
    member[g][slot] = 1'b1;
    added[slot]     = 1'b1;
    c               = blank(ACL_CMD_COLUMN);
    c.slot          = RuleBits'(slot);
    c.value         = {staged['h50][3:0], staged['h50][15:8],
                       staged['h1C], staged['h18], staged['h14], staged['h10],
                       staged['h3C], staged['h38], staged['h34], staged['h30],
                       staged['h50][19:16]};
    c.mask          = {staged['h54][3:0], staged['h54][15:8],
                       staged['h2C], staged['h28], staged['h24], staged['h20],
                       staged['h4C], staged['h48], staged['h44], staged['h40],
                       staged['h54][19:16]};
    acl_queue.push_back(c);
    c               = blank(ACL_CMD_ACTION);
    c.slot          = RuleBits'(slot);
    c.action        = vfw_action_e'(staged['h0C][1:0]);
    c.mirror        = staged['h0C][2];
    acl_queue.push_back(c);
    clear_queue.push_back((fault == "clear_wrong") ? (slot + 1) % Rules : slot);
    acl_wait();
    result = LOAD_OK;
  endtask

  task automatic do_commit();
    bit g;
    g = !live;
    for (int f = 0; f < 2; f++) begin
      if (fresh) begin
        foreach (rows[g][f][i]) begin
          bit touched[Groups];
          for (int s = 0; s < Rules; s++) begin
            if (member[g][s]) begin
              image[f][i][s] = covers(s, f, starts[g][f][i]);
              touched[s/AclGroupRules] = 1'b1;
            end
          end
          for (int k = 0; k < Groups; k++) if (touched[k]) put_word(f, i, k);
        end
      end else begin
        foreach (rows[g][f][i]) begin
          if (copy_from[g][f][i] != Rows) begin
            cmd_t c;
            c            = blank(ACL_CMD_ROW_COPY);
            c.field      = f[0];
            c.source_row = AclRowBits'(copy_from[g][f][i]);
            c.row        = AclRowBits'(rows[g][f][i]);
            acl_queue.push_back(c);
            image[f][rows[g][f][i]] = image[f][copy_from[g][f][i]];
          end
        end
        foreach (rows[g][f][i]) begin
          for (int s = 0; s < Rules; s++) begin
            if (added[s] && member[g][s]) begin
              cmd_t c;
              c           = blank(ACL_CMD_ROW_BIT);
              c.field     = f[0];
              c.row       = AclRowBits'(rows[g][f][i]);
              c.slot      = RuleBits'(s);
              c.bit_value = covers(s, f, starts[g][f][i]);
              acl_queue.push_back(c);
              image[f][rows[g][f][i]][s] = c.bit_value;
            end
          end
        end
      end
      put_tables(g, f);
    end
    for (int s = 0; s < Rules; s++) begin
      if (member_image[g][s] != member[g][s]) begin
        cmd_t c;
        c               = blank(ACL_CMD_MEMBER);
        c.generation    = g;
        c.slot          = RuleBits'(s);
        c.bit_value     = member[g][s];
        member_image[g][s] = member[g][s];
        acl_queue.push_back(c);
      end
    end
    if (fault != "early_flip") acl_wait();
    @(posedge clk);
    live       = g;
    generation <= g;
    open       = 1'b0;
    draining   = 1'b1;
    if (fault != "commits_stuck") commits = (commits + 1) % 65536;
    result     = LOAD_OK;
    @(posedge clk);
    fork
      drain(!g);
    join_none
  endtask

  task automatic drain(bit old);
    @(posedge clk);
    if (fault != "walk_early") begin
      while (generation_busy[old] || acl_busy[old]) @(posedge clk);
    end
    walk_start      <= 1'b1;
    walk_revalidate <= revalidate;
    @(posedge clk);
    walk_start <= 1'b0;
    while (!walk_done) @(posedge clk);
    @(posedge clk);
    acl_wait();
    draining = 1'b0;
  endtask

  task automatic open_build(bit edit);
    bit g;
    g = !live;
    if (open) begin
      result = LOAD_ERR_BUSY;
      return;
    end
    if (draining) begin
      result = LOAD_ERR_DRAINING;
      return;
    end
    for (int s = 0; s < Rules; s++) begin
      member[g][s] = edit ? member[live][s] : 1'b0;
      added[s]     = 1'b0;
    end
    for (int f = 0; f < 2; f++) begin
      if (edit) begin
        starts[g][f] = starts[live][f];
        rows[g][f]   = rows[live][f];
      end else begin
        starts[g][f] = '{0};
        rows[g][f]   = '{0};
      end
      copy_from[g][f].delete();
      foreach (starts[g][f][k]) copy_from[g][f].push_back(Rows);
    end
    open   = 1'b1;
    fresh  = !edit;
    result = LOAD_OK;
    repeat (20) @(posedge clk);
  endtask

  task automatic run(int unsigned code);
    case (code)
      LOAD_BEGIN_FRESH: open_build(1'b0);
      LOAD_BEGIN_EDIT:  open_build(1'b1);
      LOAD_ADD: begin
        if (!open) result = LOAD_ERR_NO_BUILD;
        else do_add();
      end
      LOAD_REMOVE: begin
        if (!open) result = LOAD_ERR_NO_BUILD;
        else if (staged['h08] >= Rules || !member[!live][staged['h08]]) result = LOAD_ERR_NOT_MEMBER;
        else begin
          member[!live][staged['h08]] = 1'b0;
          prune(staged['h08]);
          result = LOAD_OK;
        end
      end
      LOAD_COMMIT: begin
        if (!open) result = LOAD_ERR_NO_BUILD;
        else do_commit();
      end
      LOAD_ABORT: begin
        if (!open) begin
          result = LOAD_ERR_NO_BUILD;
        end else begin
          open   = 1'b0;
          result = LOAD_OK;
        end
      end
      default: result = LOAD_ERR_OP;
    endcase
  endtask

  // ==========================================================================
  // Command worker, and table set-up after reset
  // ==========================================================================

  always @(negedge rst_n) begin
    tables_ready    <= 1'b0;
    generation      <= 1'b0;
    walk_start      <= 1'b0;
    walk_revalidate <= 1'b0;
  end

  function automatic void reset_state();
    staged.delete();
    for (int k = 'h08; k <= 'h5C; k += 4) staged[k] = '0;
    busy     = 1'b1;
    open     = 1'b0;
    fresh    = 1'b0;
    draining = 1'b0;
    live     = 1'b0;
    commits  = 0;
    result   = LOAD_OK;
    acl_queue.delete();
    clear_queue.delete();
    work_queue.delete();
    acl_sent = 0;
    acl_done = 0;
    for (int g = 0; g < 2; g++) begin
      for (int s = 0; s < Rules; s++) begin
        member[g][s]       = 1'b0;
        member_image[g][s] = 1'b0;
      end
      for (int f = 0; f < 2; f++) begin
        starts[g][f] = '{0};
        rows[g][f]   = '{0};
      end
    end
  endfunction

  task automatic serve();
    @(posedge clk);
    for (int g = 0; g < 2; g++) for (int f = 0; f < 2; f++) put_tables(g, f);
    acl_wait();
    tables_ready <= 1'b1;
    busy = 1'b0;
    forever begin
      @(posedge clk);
      if (work_queue.size() != 0) begin
        run(work_queue.pop_front());
        busy = 1'b0;
      end
    end
  endtask

  initial begin
    forever begin
      reset_state();
      wait (rst_n === 1'b1);
      fork
        serve();
        @(negedge rst_n);
      join_any
      disable fork;
    end
  end

endmodule
