// ============================================================================
// acl_tb_pkg.sv : ACL rules, loader model and linear-scan model
// ============================================================================

package acl_tb_pkg;

  import vfw_pkg::*;
  import vfw_acl_pkg::*;

  localparam int unsigned TernaryBits = $bits(vfw_acl_ternary_t);
  localparam int unsigned PortMax = 65535;
  localparam int unsigned MaxBounds = 255;

  // ==========================================================================
  // Rule
  // ==========================================================================

  class acl_rule;
    vfw_acl_ternary_t value;
    vfw_acl_ternary_t mask;
    int unsigned      lo     [2];
    int unsigned      hi     [2];
    vfw_action_e      action;
    bit               mirror;

    function new();
      value  = '0;
      mask   = '0;
      lo     = '{0, 0};
      hi     = '{PortMax, PortMax};
      action = ACT_FORWARD;
      mirror = 1'b0;
    endfunction

    function bit match_key(vfw_acl_key_t key);
      vfw_acl_ternary_t ternary;
      int unsigned      port    [2];
      ternary = key.ternary;
      port[0] = key.src_port;
      port[1] = key.dst_port;
      if (((ternary ^ value) & mask) != '0) return 1'b0;
      for (int f = 0; f < 2; f++) begin
        if (port[f] < lo[f] || port[f] > hi[f]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function string describe();
      return $sformatf(
          "src %0d..%0d dst %0d..%0d action %0d mirror %0d",
          lo[0],
          hi[0],
          lo[1],
          hi[1],
          action,
          mirror
      );
    endfunction
  endclass

  // ==========================================================================
  // Linear-scan reference model
  // ==========================================================================

  typedef struct {
    bit          hit;
    int unsigned rule;
    vfw_action_e action;
    bit          mirror;
  } acl_result_t;

  class acl_ref_model;
    acl_rule member[2][int unsigned];

    function void clear(bit generation);
      member[generation].delete();
    endfunction

    function void set(bit generation, int unsigned slot, acl_rule rule);
      member[generation][slot] = rule;
    endfunction

    // Slots are scanned in ascending order, so the first match is the
    // highest-priority rule.
    function acl_result_t lookup(vfw_acl_key_t key, bit generation);
      acl_result_t result;
      result = '{hit: 1'b0, rule: 0, action: ACT_FORWARD, mirror: 1'b0};
      foreach (member[generation][slot]) begin
        if (member[generation][slot].match_key(key)) begin
          result.hit    = 1'b1;
          result.rule   = slot;
          result.action = member[generation][slot].action;
          result.mirror = member[generation][slot].mirror;
          return result;
        end
      end
      return result;
    endfunction
  endclass

  // ==========================================================================
  // Loader model
  // ==========================================================================

  typedef enum int {
    BUILD_OK,
    BUILD_NO_SLOTS,
    BUILD_NO_BOUNDARIES,
    BUILD_NO_ROWS
  } build_status_e;

  class acl_loader;
    int unsigned          rules;
    int unsigned          groups;
    vfw_acl_cmd_t         commands                [$];

    // Engine state as the loader has written it
    bit                   member                  [2] [];
    acl_rule              slot_rule[int unsigned];
    int unsigned          bounds                  [2] [2          ][          $];
    int unsigned          pointer                 [2] [2          ][AclPortRows];
    logic         [255:0] image                   [2] [AclPortRows][         ];

    int unsigned          row_copies;
    int unsigned          row_bits;

    function new(int unsigned rules);
      this.rules  = rules;
      this.groups = rules / AclGroupRules;
      for (int g = 0; g < 2; g++) begin
        member[g] = new[rules];
      end
      for (int f = 0; f < 2; f++) begin
        for (int r = 0; r < AclPortRows; r++) begin
          image[f][r] = new[groups];
          foreach (image[f][r][k]) image[f][r][k] = '0;
        end
      end
      for (int g = 0; g < 2; g++) begin
        for (int f = 0; f < 2; f++) begin
          bounds[g][f].delete();
          foreach (pointer[g][f][i]) pointer[g][f][i] = 0;
        end
      end
    endfunction

    // Reset clears every membership bit. Tables and RAM contents stay.
    function void engine_reset();
      for (int g = 0; g < 2; g++) begin
        foreach (member[g][s]) member[g][s] = 1'b0;
      end
      commands.delete();
    endfunction

    // ------------------------------------------------------------------------
    // Command builders
    // ------------------------------------------------------------------------

    function vfw_acl_cmd_t blank(vfw_acl_op_e op);
      vfw_acl_cmd_t cmd;
      cmd    = '0;
      cmd.op = op;
      return cmd;
    endfunction

    function void put_column(int unsigned slot, acl_rule rule);
      vfw_acl_cmd_t cmd;
      cmd       = blank(ACL_CMD_COLUMN);
      cmd.slot  = RuleBits'(slot);
      cmd.value = rule.value;
      cmd.mask  = rule.mask;
      commands.push_back(cmd);
      cmd        = blank(ACL_CMD_ACTION);
      cmd.slot   = RuleBits'(slot);
      cmd.action = rule.action;
      cmd.mirror = rule.mirror;
      commands.push_back(cmd);
      slot_rule[slot] = rule;
    endfunction

    function void put_member(bit generation, int unsigned slot, bit value);
      vfw_acl_cmd_t cmd;
      cmd            = blank(ACL_CMD_MEMBER);
      cmd.generation = generation;
      cmd.slot       = RuleBits'(slot);
      cmd.bit_value  = value;
      commands.push_back(cmd);
      member[generation][slot] = value;
    endfunction

    function void put_word(int unsigned field, int unsigned row, int unsigned group);
      vfw_acl_cmd_t cmd;
      cmd       = blank(ACL_CMD_ROW_WORD);
      cmd.field = field[0];
      cmd.row   = AclRowBits'(row);
      cmd.slot  = RuleBits'(group * AclGroupRules);
      cmd.word  = image[field][row][group];
      commands.push_back(cmd);
    endfunction

    function void put_bit(int unsigned field, int unsigned row, int unsigned slot, bit value);
      vfw_acl_cmd_t cmd;
      cmd           = blank(ACL_CMD_ROW_BIT);
      cmd.field     = field[0];
      cmd.row       = AclRowBits'(row);
      cmd.slot      = RuleBits'(slot);
      cmd.bit_value = value;
      commands.push_back(cmd);
      image[field][row][slot/AclGroupRules][slot%AclGroupRules] = value;
      row_bits++;
    endfunction

    function void put_copy(int unsigned field, int unsigned source, int unsigned row);
      vfw_acl_cmd_t cmd;
      cmd            = blank(ACL_CMD_ROW_COPY);
      cmd.field      = field[0];
      cmd.source_row = AclRowBits'(source);
      cmd.row        = AclRowBits'(row);
      commands.push_back(cmd);
      for (int k = 0; k < groups; k++) image[field][row][k] = image[field][source][k];
      row_copies++;
    endfunction

    // Copy of one generation's columns only, the other columns kept
    function void put_masked_copy(bit generation, int unsigned field, int unsigned source,
                                  int unsigned row);
      vfw_acl_cmd_t cmd;
      cmd            = blank(ACL_CMD_ROW_COPY);
      cmd.field      = field[0];
      cmd.source_row = AclRowBits'(source);
      cmd.row        = AclRowBits'(row);
      cmd.bit_value  = 1'b1;
      cmd.generation = generation;
      commands.push_back(cmd);
      for (int s = 0; s < rules; s++) begin
        if (member[generation][s]) begin
          image[field][row][s/AclGroupRules][s%AclGroupRules] =
              image[field][source][s/AclGroupRules][s%AclGroupRules];
        end
      end
      row_copies++;
    endfunction

    function void put_pointer(bit generation, int unsigned field, int unsigned index,
                              int unsigned row);
      vfw_acl_cmd_t cmd;
      cmd                               = blank(ACL_CMD_POINTER);
      cmd.field                         = field[0];
      cmd.generation                    = generation;
      cmd.index                         = AclIntervalBits'(index);
      cmd.row                           = AclRowBits'(row);
      pointer[generation][field][index] = row;
      commands.push_back(cmd);
    endfunction

    // Membership of a whole group of 256 slots in one command
    function void put_group(bit generation, int unsigned group, logic [255:0] word);
      vfw_acl_cmd_t cmd;
      cmd            = blank(ACL_CMD_MEMBER);
      cmd.generation = generation;
      cmd.field      = 1'b1;
      cmd.slot       = RuleBits'(group * AclGroupRules);
      cmd.word       = word;
      commands.push_back(cmd);
      for (int k = 0; k < AclGroupRules; k++) member[generation][group*AclGroupRules+k] = word[k];
    endfunction

    // Tables of both generations filled before the first search, as the
    // loader does after power-up: one interval, on row 0
    function void init_tables();
      int unsigned row_of[$];
      row_of = '{0};
      for (int g = 0; g < 2; g++) begin
        for (int f = 0; f < 2; f++) begin
          bounds[g][f].delete();
          put_tables(g[0], f, row_of);
        end
      end
    endfunction

    // Boundary table and pointers of one field. Unused entries hold the top
    // port, so the empty intervals past the last boundary and port 65535
    // all point at the last real interval's row.
    function void put_tables(bit generation, int unsigned field, int unsigned row_of[$]);
      vfw_acl_cmd_t cmd;
      int unsigned  n;
      n = bounds[generation][field].size();
      for (int j = 0; j < MaxBounds; j++) begin
        cmd            = blank(ACL_CMD_BOUNDARY);
        cmd.field      = field[0];
        cmd.generation = generation;
        cmd.index      = AclIntervalBits'(j);
        cmd.boundary   = (j < n) ? L4PortBits'(bounds[generation][field][j]) : 16'hFFFF;
        commands.push_back(cmd);
      end
      for (int i = 0; i < AclPortRows; i++) begin
        cmd                           = blank(ACL_CMD_POINTER);
        cmd.field                     = field[0];
        cmd.generation                = generation;
        cmd.index                     = AclIntervalBits'(i);
        cmd.row                       = AclRowBits'(row_of[(i<=n)?i : n]);
        pointer[generation][field][i] = row_of[(i<=n)?i : n];
        commands.push_back(cmd);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Interval helpers
    // ------------------------------------------------------------------------

    static function void add_bounds(ref int unsigned list[$], input acl_rule rule,
                                    input int unsigned field);
      if (rule.lo[field] > 0) list.push_back(rule.lo[field]);
      if (rule.hi[field] < PortMax) list.push_back(rule.hi[field] + 1);
    endfunction

    static function void sort_unique(ref int unsigned list[$]);
      int unsigned out[$];
      list.sort();
      foreach (list[k]) begin
        if (out.size() == 0 || out[$] != list[k]) out.push_back(list[k]);
      end
      list = out;
    endfunction

    static function int unsigned interval_start(int unsigned list[$], int unsigned i);
      return (i == 0) ? 0 : list[i-1];
    endfunction

    // Count of boundaries at or below the port
    static function int unsigned interval_of(int unsigned list[$], int unsigned port);
      int unsigned count;
      count = 0;
      foreach (list[k]) if (list[k] <= port) count++;
      return count;
    endfunction

    function void rows_in_use(bit generation, ref bit used[2][AclPortRows]);
      for (int f = 0; f < 2; f++) begin
        int unsigned n;
        n = bounds[generation][f].size();
        for (int i = 0; i <= n; i++) used[f][pointer[generation][f][i]] = 1'b1;
      end
    endfunction

    // Free slots in ascending order. When spread is set, a random choice of
    // them, still ascending, so new rules land in every group.
    bit spread;

    function int unsigned free_slots(bit live, ref int unsigned list[$]);
      list.delete();
      for (int s = 0; s < rules; s++) if (!member[live][s]) list.push_back(s);
      return list.size();
    endfunction

    function void pick_slots(ref int unsigned free[$], input int unsigned count);
      int unsigned keep[$];
      if (!spread || count >= free.size()) return;
      keep = free;
      keep.shuffle();
      keep = keep[0:count-1];
      keep.sort();
      free = keep;
    endfunction

    // ------------------------------------------------------------------------
    // Fresh build: every rule into a free slot, interval i on row i
    // ------------------------------------------------------------------------

    function build_status_e fresh_build(bit generation, acl_rule set[$],
                                        ref int unsigned slot_of[$]);
      int unsigned free [$];
      int unsigned list [2] [$];
      bit          live;
      live = !generation;

      if (free_slots(live, free) < set.size()) return BUILD_NO_SLOTS;
      for (int f = 0; f < 2; f++) begin
        list[f].delete();
        foreach (set[k]) add_bounds(list[f], set[k], f);
        sort_unique(list[f]);
        if (list[f].size() > MaxBounds) return BUILD_NO_BOUNDARIES;
      end

      for (int s = 0; s < rules; s++) if (member[generation][s]) put_member(generation, s, 1'b0);

      pick_slots(free, set.size());
      slot_of.delete();
      foreach (set[k]) begin
        slot_of.push_back(free[k]);
        put_column(free[k], set[k]);
      end

      for (int f = 0; f < 2; f++) begin
        int unsigned row_of [ $];
        bit          touched[];
        touched = new[groups];
        foreach (slot_of[k]) touched[slot_of[k]/AclGroupRules] = 1'b1;
        bounds[generation][f] = list[f];
        for (int i = 0; i <= list[f].size(); i++) begin
          int unsigned start;
          row_of.push_back(i);
          start = interval_start(list[f], i);
          foreach (slot_of[k]) begin
            image[f][i][slot_of[k]/AclGroupRules][slot_of[k]%AclGroupRules] =
                start >= set[k].lo[f] && start <= set[k].hi[f];
          end
          for (int g = 0; g < groups; g++) if (touched[g]) put_word(f, i, g);
        end
        put_tables(generation, f, row_of);
      end

      foreach (slot_of[k]) put_member(generation, slot_of[k], 1'b1);
      return BUILD_OK;
    endfunction

    // ------------------------------------------------------------------------
    // Edit build: live tables less removed rules plus added rules
    // ------------------------------------------------------------------------

    function build_status_e edit_build(bit generation, int unsigned removed[$], acl_rule added[$],
                                       ref int unsigned slot_of[$]);
      int unsigned free     [$];
      int unsigned list     [2] [          $];
      int unsigned row_of   [2] [          $];
      int unsigned copy_from[2] [          $];
      bit          used     [2] [AclPortRows];
      bit          live;
      int unsigned next_row [2];
      live = !generation;

      if (free_slots(live, free) < added.size()) return BUILD_NO_SLOTS;
      rows_in_use(live, used);

      // Plan rows first, so a refused edit writes nothing. Boundaries that
      // no kept or added rule needs are dropped, and a merged interval keeps
      // the row of its first part.
      for (int f = 0; f < 2; f++) begin
        int unsigned old[$];
        old = bounds[live][f];
        list[f].delete();
        for (int s = 0; s < rules; s++) begin
          if (member[live][s] && !(s inside {removed})) add_bounds(list[f], slot_rule[s], f);
        end
        foreach (added[k]) add_bounds(list[f], added[k], f);
        sort_unique(list[f]);
        if (list[f].size() > MaxBounds) return BUILD_NO_BOUNDARIES;
        next_row[f] = 0;
        for (int i = 0; i <= list[f].size(); i++) begin
          int unsigned start;
          int unsigned old_interval;
          start        = interval_start(list[f], i);
          old_interval = interval_of(old, start);
          if (interval_start(old, old_interval) == start) begin
            row_of[f].push_back(pointer[live][f][old_interval]);
            copy_from[f].push_back(AclPortRows);
          end else begin
            while (next_row[f] < AclPortRows && used[f][next_row[f]]) next_row[f]++;
            if (next_row[f] == AclPortRows) return BUILD_NO_ROWS;
            used[f][next_row[f]] = 1'b1;
            row_of[f].push_back(next_row[f]);
            copy_from[f].push_back(pointer[live][f][old_interval]);
          end
        end
      end

      for (int s = 0; s < rules; s++) if (member[generation][s]) put_member(generation, s, 1'b0);

      pick_slots(free, added.size());
      slot_of.delete();
      foreach (added[k]) begin
        slot_of.push_back(free[k]);
        put_column(free[k], added[k]);
      end

      for (int f = 0; f < 2; f++) begin
        // Split rows are copied before any new column bit goes in
        foreach (row_of[f][i]) begin
          if (copy_from[f][i] != AclPortRows) put_copy(f, copy_from[f][i], row_of[f][i]);
        end
        foreach (row_of[f][i]) begin
          int unsigned start;
          start = interval_start(list[f], i);
          foreach (slot_of[k]) begin
            put_bit(f, row_of[f][i], slot_of[k],
                    start >= added[k].lo[f] && start <= added[k].hi[f]);
          end
        end
        bounds[generation][f] = list[f];
        put_tables(generation, f, row_of[f]);
      end

      for (int s = 0; s < rules; s++) begin
        if (member[live][s] && !(s inside {removed})) put_member(generation, s, 1'b1);
      end
      foreach (slot_of[k]) put_member(generation, slot_of[k], 1'b1);
      return BUILD_OK;
    endfunction

    // Members of one generation with their rules, for the reference model
    function void export_members(bit generation, acl_ref_model model);
      model.clear(generation);
      for (int s = 0; s < rules; s++) begin
        if (member[generation][s]) model.set(generation, s, slot_rule[s]);
      end
    endfunction
  endclass

  // ==========================================================================
  // Rule and key generation
  // ==========================================================================

  class acl_rule_gen;
    int unsigned      port_pool[$];
    vfw_acl_ternary_t base_pool[$];

    function new();
      int unsigned picks[$];
      picks = '{0, 1, 53, 80, 443, 1023, 1024, 8080, 32767, 49152, 65534, 65535};
      port_pool = picks;
      for (int k = 0; k < 40; k++) port_pool.push_back($urandom_range(PortMax));
      for (int k = 0; k < 6; k++) base_pool.push_back(random_ternary());
    endfunction

    static function vfw_acl_ternary_t random_ternary();
      vfw_acl_ternary_t t;
      t.zone     = ZoneBits'($urandom_range(3));
      t.protocol = ($urandom_range(1)) ? ProtoTcp : ProtoUdp;
      t.src_addr = {$urandom, $urandom, $urandom, $urandom};
      t.dst_addr = {$urandom, $urandom, $urandom, $urandom};
      if ($urandom_range(1)) begin
        t.src_addr[127:32] = 96'h0000_0000_0000_0000_FFFF;
        t.dst_addr[127:32] = 96'h0000_0000_0000_0000_FFFF;
        t.flags            = 4'b0000;
      end else begin
        t.flags = 4'b0001;
      end
      t.flags[AclFlagFirst]    = ($urandom_range(7) == 0);
      t.flags[AclFlagNonFirst] = !t.flags[AclFlagFirst] && ($urandom_range(7) == 0);
      return t;
    endfunction

    static function logic [AddrBits-1:0] prefix_mask(int unsigned length);
      logic [AddrBits-1:0] m;
      m = '0;
      for (int k = 0; k < length; k++) m[AddrBits-1-k] = 1'b1;
      return m;
    endfunction

    function void random_range(output int unsigned lo, output int unsigned hi);
      int unsigned a;
      int unsigned b;
      unique case ($urandom_range(
          4
      ))
        0, 1: begin
          lo = 0;
          hi = PortMax;
        end
        2: begin
          lo = port_pool[$urandom_range(port_pool.size()-1)];
          hi = lo;
        end
        default: begin
          a  = port_pool[$urandom_range(port_pool.size()-1)];
          b  = port_pool[$urandom_range(port_pool.size()-1)];
          lo = (a < b) ? a : b;
          hi = (a < b) ? b : a;
        end
      endcase
    endfunction

    function acl_rule random_rule();
      acl_rule          rule;
      vfw_acl_ternary_t base;
      vfw_acl_ternary_t m;
      rule = new();
      base = base_pool[$urandom_range(base_pool.size() - 1)];
      m    = '0;
      if ($urandom_range(1)) m.zone = '1;
      if ($urandom_range(1)) m.protocol = '1;
      if ($urandom_range(3) != 0) m.src_addr = prefix_mask($urandom_range(128));
      if ($urandom_range(3) != 0) m.dst_addr = prefix_mask($urandom_range(128));
      m.flags = FlagsBits'($urandom_range(15)) & 4'b0111;
      // A sprinkle of odd masks that no prefix gives
      if ($urandom_range(7) == 0) m.src_addr ^= {$urandom, $urandom, $urandom, $urandom};
      rule.mask  = m;
      rule.value = base & m;
      random_range(rule.lo[0], rule.hi[0]);
      random_range(rule.lo[1], rule.hi[1]);
      rule.action = vfw_action_e'($urandom_range(2));
      rule.mirror = $urandom_range(3) == 0;
      return rule;
    endfunction

    function void random_set(int unsigned count, ref acl_rule set[$]);
      set.delete();
      repeat (count) set.push_back(random_rule());
    endfunction

    // Key near a rule: masked bits from the rule, ports on or next to its
    // range edges, or anywhere
    function vfw_acl_key_t key_near(acl_rule rule);
      vfw_acl_key_t     key;
      vfw_acl_ternary_t t;
      int unsigned      port[2];
      t = (rule.value & rule.mask) | (random_ternary() & ~rule.mask);
      if ($urandom_range(9) == 0) t ^= vfw_acl_ternary_t'(1) << $urandom_range(TernaryBits - 1);
      for (int f = 0; f < 2; f++) begin
        unique case ($urandom_range(
            5
        ))
          0: port[f] = rule.lo[f];
          1: port[f] = rule.hi[f];
          2: port[f] = (rule.lo[f] > 0) ? rule.lo[f] - 1 : 0;
          3: port[f] = (rule.hi[f] < PortMax) ? rule.hi[f] + 1 : PortMax;
          4: port[f] = $urandom_range(rule.hi[f], rule.lo[f]);
          default: port[f] = $urandom_range(PortMax);
        endcase
      end
      key = '0;
      key.ternary = t;
      key.src_port = L4PortBits'(port[0]);
      key.dst_port = L4PortBits'(port[1]);
      return key;
    endfunction

    function vfw_acl_key_t random_key();
      vfw_acl_key_t key;
      key = '0;
      key.ternary = random_ternary();
      key.src_port = L4PortBits'($urandom_range(PortMax));
      key.dst_port = L4PortBits'(port_pool[$urandom_range(port_pool.size()-1)]);
      return key;
    endfunction
  endclass

endpackage
