// ============================================================================
// loader_tb_pkg.sv : policy loader reference model and rule generator
// ============================================================================

package loader_tb_pkg;

  import vfw_pkg::*;
  import vfw_acl_pkg::*;

  // verilog_format: off
  localparam int unsigned PortMax     = 65535;
  localparam int unsigned MaxBounds   = 255;
  localparam int unsigned PoolRows    = 256;
  localparam int unsigned TernaryBits = $bits(vfw_acl_ternary_t);
  // verilog_format: on

  // Status fields
  // verilog_format: off
  localparam int unsigned StBusy       = 0;
  localparam int unsigned StOpen       = 1;
  localparam int unsigned StFresh      = 2;
  localparam int unsigned StDraining   = 3;
  localparam int unsigned StGeneration = 4;
  localparam int unsigned StResultLo   = 8;
  localparam int unsigned StCommitsLo  = 16;
  // verilog_format: on

  // Result codes are those of vfw_load_error_e. Bit k of a result set allows
  // code k.
  typedef logic [15:0] result_set_t;

  // Staging registers, by word offset within the window
  localparam int unsigned StagedCount = 22;
  localparam int unsigned StagedOffsets[StagedCount] = '{
      'h08, 'h0C,
      'h10, 'h14, 'h18, 'h1C, 'h20, 'h24, 'h28, 'h2C,
      'h30, 'h34, 'h38, 'h3C, 'h40, 'h44, 'h48, 'h4C,
      'h50, 'h54, 'h58, 'h5C
  };

  function automatic bit staging(int unsigned offset);
    foreach (StagedOffsets[k]) if (StagedOffsets[k] == offset) return 1'b1;
    return 1'b0;
  endfunction

  function automatic result_set_t only(vfw_load_error_e code);
    return result_set_t'(1) << code;
  endfunction

  function automatic string set_name(result_set_t set);
    string           text;
    vfw_load_error_e code;
    text = "";
    for (int k = 0; k < 16; k++) begin
      code = vfw_load_error_e'(k);
      if (set[k]) text = {text, (text == "") ? "" : "|", code.name()};
    end
    return text;
  endfunction

  // ==========================================================================
  // Rule
  // ==========================================================================

  class loader_rule;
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

    function loader_rule copy();
      loader_rule other;
      other        = new();
      other.value  = value;
      other.mask   = mask;
      other.lo     = lo;
      other.hi     = hi;
      other.action = action;
      other.mirror = mirror;
      return other;
    endfunction

    function bit ranges_valid();
      return lo[0] <= hi[0] && lo[1] <= hi[1];
    endfunction

    // Bits outside the mask are left in the value on purpose
    function bit hits(vfw_acl_key_t key);
      int unsigned port[2];
      port[0] = key.src_port;
      port[1] = key.dst_port;
      if (((key.ternary ^ value) & mask) != '0) return 1'b0;
      for (int f = 0; f < 2; f++) begin
        if (port[f] < lo[f] || port[f] > hi[f]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Boundaries a rule needs in one port field: the start of its range and
    // the port after its end, unless they fall at the ends of the port space
    function void bounds(int unsigned field, ref int unsigned list[$]);
      list.delete();
      if (lo[field] > 0) list.push_back(lo[field]);
      if (hi[field] < PortMax) list.push_back(hi[field] + 1);
    endfunction

    function string describe();
      return $sformatf(
          "zone %h/%h proto %h/%h src %h/%h dst %h/%h flags %h/%h sport %0d..%0d dport %0d..%0d act %0d mir %0d",
          value.zone,
          mask.zone,
          value.protocol,
          mask.protocol,
          value.src_addr,
          mask.src_addr,
          value.dst_addr,
          mask.dst_addr,
          value.flags,
          mask.flags,
          lo[0],
          hi[0],
          lo[1],
          hi[1],
          action,
          mirror
      );
    endfunction
  endclass

  typedef struct {
    bit          hit;
    int unsigned rule;
    vfw_action_e action;
    bit          mirror;
  } lookup_result_t;

  // ==========================================================================
  // Loader model
  // ==========================================================================

  // Boundaries of one generation and port field, each with the number of
  // rules that use it. A boundary is deleted when its last rule goes. In an
  // edit build the boundaries placed by the build hold rows of their own,
  // while the others share the live generation's rows.
  class field_bounds;
    int unsigned used   [int unsigned];
    bit          placed [int unsigned];

    function void clear();
      used.delete();
      placed.delete();
    endfunction

    function void assign_from(field_bounds other);
      used = other.used;
      placed.delete();
    endfunction

    function void add(int unsigned list[$]);
      foreach (list[k]) begin
        if (used.exists(list[k])) begin
          used[list[k]]++;
        end else begin
          used[list[k]]   = 1;
          placed[list[k]] = 1'b1;
        end
      end
    endfunction

    function void remove(int unsigned list[$]);
      foreach (list[k]) begin
        if (used[list[k]] == 1) begin
          used.delete(list[k]);
          placed.delete(list[k]);
        end else begin
          used[list[k]]--;
        end
      end
    endfunction

    function int unsigned count();
      return used.num();
    endfunction

    function int unsigned new_in(int unsigned list[$]);
      int unsigned total;
      total = 0;
      foreach (list[k]) if (!used.exists(list[k])) total++;
      return total;
    endfunction
  endclass

  class loader_model;
    int unsigned rules;

    // Staging registers by word offset within the window
    logic        [31:0] staged     [int unsigned];

    // Build state
    bit                 live;
    bit                 open;
    bit                 fresh;
    bit                 draining;
    int unsigned        commits;
    vfw_load_error_e    result;

    // Membership and slot contents
    bit                 member     [2]            [];
    loader_rule         slot_rule  [int unsigned];
    field_bounds        bounds_of      [2]            [2];

    // Slots whose counters must be cleared, in ADD order
    int unsigned        clears     [$];

    function new(int unsigned rules);
      this.rules = rules;
      for (int g = 0; g < 2; g++) begin
        member[g] = new[rules];
        for (int f = 0; f < 2; f++) bounds_of[g][f] = new();
      end
      reset();
    endfunction

    function void reset();
      staged.delete();
      foreach (StagedOffsets[k]) staged[StagedOffsets[k]] = '0;
      live     = 1'b0;
      open     = 1'b0;
      fresh    = 1'b0;
      draining = 1'b0;
      commits  = 0;
      result   = LOAD_OK;
      for (int g = 0; g < 2; g++) begin
        for (int s = 0; s < rules; s++) member[g][s] = 1'b0;
        for (int f = 0; f < 2; f++) bounds_of[g][f].clear();
      end
      slot_rule.delete();
      clears.delete();
      drain_rows = '{-1, -1};
    endfunction

    // ------------------------------------------------------------------------
    // Register map
    // ------------------------------------------------------------------------

    static function logic [31:0] staged_mask(int unsigned offset);
      case (offset)
        'h08: return 32'h0000_03FF;
        'h0C: return 32'h0000_0007;
        'h50, 'h54: return 32'h000F_FF0F;
        default: return 32'hFFFF_FFFF;
      endcase
    endfunction

    static function bit mapped(int unsigned offset);
      return offset inside {'h00, 'h04, 'h60, 'h64} || staging(offset);
    endfunction

    static function bit read_only(int unsigned offset);
      return offset inside {'h04, 'h60, 'h64};
    endfunction

    // A write to a staging register keeps the bytes whose strobe is clear.
    // The two low address bits are ignored, and the action field keeps its
    // value when written with the reserved code 3.
    function void write(int unsigned address, logic [31:0] data, logic [3:0] strb);
      logic [31:0] bytes;
      int unsigned offset;
      offset = address & ~3;
      if (!staged.exists(offset)) return;
      for (int b = 0; b < 4; b++) bytes[8*b+:8] = {8{strb[b]}};
      if (offset == 'h0C && strb[0] && data[1:0] == 2'd3) data[1:0] = staged[offset][1:0];
      staged[offset] = ((staged[offset] & ~bytes) | (data & bytes)) & staged_mask(offset);
    endfunction

    function loader_rule staged_rule();
      loader_rule rule;
      rule                = new();
      rule.value.src_addr = {staged['h1C], staged['h18], staged['h14], staged['h10]};
      rule.mask.src_addr  = {staged['h2C], staged['h28], staged['h24], staged['h20]};
      rule.value.dst_addr = {staged['h3C], staged['h38], staged['h34], staged['h30]};
      rule.mask.dst_addr  = {staged['h4C], staged['h48], staged['h44], staged['h40]};
      rule.value.zone     = staged['h50][3:0];
      rule.value.protocol = staged['h50][15:8];
      rule.value.flags    = staged['h50][19:16];
      rule.mask.zone      = staged['h54][3:0];
      rule.mask.protocol  = staged['h54][15:8];
      rule.mask.flags     = staged['h54][19:16];
      rule.lo[0]          = staged['h58][15:0];
      rule.hi[0]          = staged['h58][31:16];
      rule.lo[1]          = staged['h5C][15:0];
      rule.hi[1]          = staged['h5C][31:16];
      rule.action         = vfw_action_e'(staged['h0C][1:0]);
      rule.mirror         = staged['h0C][2];
      return rule;
    endfunction

    // Register image of a rule, in staging order
    static function void rule_words(loader_rule rule, int unsigned slot,
                                    ref int unsigned offsets[$], ref logic [31:0] words[$]);
      offsets.delete();
      foreach (StagedOffsets[k]) offsets.push_back(StagedOffsets[k]);
      words.delete();
      words.push_back(32'(slot));
      words.push_back({29'b0, rule.mirror, rule.action});
      for (int w = 0; w < 4; w++) words.push_back(rule.value.src_addr[32*w+:32]);
      for (int w = 0; w < 4; w++) words.push_back(rule.mask.src_addr[32*w+:32]);
      for (int w = 0; w < 4; w++) words.push_back(rule.value.dst_addr[32*w+:32]);
      for (int w = 0; w < 4; w++) words.push_back(rule.mask.dst_addr[32*w+:32]);
      words.push_back({12'b0, rule.value.flags, rule.value.protocol, 4'b0, rule.value.zone});
      words.push_back({12'b0, rule.mask.flags, rule.mask.protocol, 4'b0, rule.mask.zone});
      words.push_back({16'(rule.hi[0]), 16'(rule.lo[0])});
      words.push_back({16'(rule.hi[1]), 16'(rule.lo[1])});
    endfunction

    // ------------------------------------------------------------------------
    // Counts
    // ------------------------------------------------------------------------

    function bit shadow();
      return !live;
    endfunction

    function int unsigned members(bit generation);
      int unsigned count;
      count = 0;
      for (int s = 0; s < rules; s++) count += member[generation][s];
      return count;
    endfunction

    // Slots in neither generation. Outside a build and a drain the
    // generation not in force holds nothing.
    function int unsigned free_slots();
      int unsigned count;
      count = 0;
      for (int s = 0; s < rules; s++) begin
        if (!member[live][s] && !((open || draining) && member[!live][s])) count++;
      end
      return count;
    endfunction

    // Free rows of one field. A fresh build counts the rows its own
    // intervals leave. Otherwise a row is free when no interval of either
    // generation uses it, which during the drain after a fresh build depends
    // on where that build put its rows, so every count is allowed then.
    int drain_rows[2];

    function int unsigned edit_rows(int unsigned field);
      int used_rows;
      used_rows = bounds_of[live][field].count() + 1 + bounds_of[!live][field].placed.num();
      return (used_rows >= PoolRows) ? 0 : PoolRows - used_rows;
    endfunction

    function void free_rows(int unsigned field, output int unsigned least, output int unsigned most);
      if (draining) begin
        least = (drain_rows[field] < 0) ? 0 : drain_rows[field];
        most  = (drain_rows[field] < 0) ? PoolRows : drain_rows[field];
      end else if (open && fresh) begin
        least = PoolRows - 1 - bounds_of[!live][field].count();
        most  = least;
      end else if (open) begin
        least = edit_rows(field);
        most  = least;
      end else begin
        least = PoolRows - 1 - bounds_of[live][field].count();
        most  = least;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Commands
    // ------------------------------------------------------------------------

    // Result of a command issued while no command runs, the first that
    // applies in the order of the result table
    function result_set_t allowed(int unsigned code);
      case (code)
        LOAD_BEGIN_FRESH, LOAD_BEGIN_EDIT: begin
          if (open) return only(LOAD_ERR_BUSY);
          if (draining) return only(LOAD_ERR_DRAINING);
          return only(LOAD_OK);
        end
        LOAD_ADD: return add_allowed(staged_rule(), staged['h08]);
        LOAD_REMOVE: begin
          if (!open) return only(LOAD_ERR_NO_BUILD);
          if (staged['h08] >= rules || !member[!live][staged['h08]]) return only(
              LOAD_ERR_NOT_MEMBER
          );
          return only(LOAD_OK);
        end
        LOAD_COMMIT, LOAD_ABORT: begin
          if (!open) return only(LOAD_ERR_NO_BUILD);
          return only(LOAD_OK);
        end
        default: return only(LOAD_ERR_OP);
      endcase
    endfunction

    function result_set_t add_allowed(loader_rule rule, int unsigned slot);
      int unsigned list[2][$];
      if (!open) return only(LOAD_ERR_NO_BUILD);
      if (slot >= rules || member[0][slot] || member[1][slot]) return only(LOAD_ERR_SLOT);
      if (!rule.ranges_valid()) return only(LOAD_ERR_RANGE);
      for (int f = 0; f < 2; f++) begin
        rule.bounds(f, list[f]);
        if (bounds_of[!live][f].count() + bounds_of[!live][f].new_in(list[f]) > MaxBounds) begin
          return only(LOAD_ERR_NO_BOUNDARY);
        end
      end
      if (!fresh) begin
        for (int f = 0; f < 2; f++) begin
          if (bounds_of[!live][f].new_in(list[f]) > edit_rows(f)) return only(LOAD_ERR_NO_ROW);
        end
      end
      return only(LOAD_OK);
    endfunction

    // State change of a command that returned the given result
    function void apply(int unsigned code, vfw_load_error_e outcome);
      bit building;
      result = outcome;
      if (outcome != LOAD_OK) return;
      building = !live;
      case (code)
        LOAD_BEGIN_FRESH: begin
          open  = 1'b1;
          fresh = 1'b1;
          for (int s = 0; s < rules; s++) member[building][s] = 1'b0;
          for (int f = 0; f < 2; f++) bounds_of[building][f].clear();
        end
        LOAD_BEGIN_EDIT: begin
          open   = 1'b1;
          fresh  = 1'b0;
          member[building] = member[live];
          for (int f = 0; f < 2; f++) bounds_of[building][f].assign_from(bounds_of[live][f]);
        end
        LOAD_ADD: begin
          loader_rule  rule;
          int unsigned slot;
          rule = staged_rule();
          slot = staged['h08];
          member[building][slot] = 1'b1;
          slot_rule[slot] = rule;
          for (int f = 0; f < 2; f++) begin
            int unsigned list[$];
            rule.bounds(f, list);
            bounds_of[building][f].add(list);
          end
          clears.push_back(slot);
        end
        LOAD_REMOVE: begin
          int unsigned slot;
          slot = staged['h08];
          member[building][slot] = 1'b0;
          for (int f = 0; f < 2; f++) begin
            int unsigned list[$];
            slot_rule[slot].bounds(f, list);
            bounds_of[building][f].remove(list);
          end
        end
        LOAD_COMMIT: begin
          for (int f = 0; f < 2; f++) drain_rows[f] = fresh ? -1 : int'(edit_rows(f));
          open     = 1'b0;
          live     = building;
          draining = 1'b1;
          commits  = (commits + 1) % 65536;
        end
        LOAD_ABORT: begin
          open = 1'b0;
        end
        default: ;
      endcase
    endfunction

    function void drain_done();
      draining = 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // Lookup: first matching member, lowest slot first
    // ------------------------------------------------------------------------

    function lookup_result_t lookup(vfw_acl_key_t key, bit generation);
      lookup_result_t found;
      found = '{hit: 1'b0, rule: 0, action: ACT_FORWARD, mirror: 1'b0};
      for (int s = 0; s < rules; s++) begin
        if (member[generation][s] && slot_rule[s].hits(key)) begin
          found.hit    = 1'b1;
          found.rule   = s;
          found.action = slot_rule[s].action;
          found.mirror = slot_rule[s].mirror;
          return found;
        end
      end
      return found;
    endfunction

    // Members of a generation in slot order
    function void member_slots(bit generation, ref int unsigned list[$]);
      list.delete();
      for (int s = 0; s < rules; s++) if (member[generation][s]) list.push_back(s);
    endfunction
  endclass

  // ==========================================================================
  // Rule and key generation
  // ==========================================================================

  class rule_source;
    int unsigned      port_pool[$];
    vfw_acl_ternary_t base_pool[$];

    function new(int unsigned pool_size);
      int unsigned picks[$];
      picks = '{0, 1, 2, 53, 80, 443, 1023, 1024, 8080, 32767, 32768, 49152, 65534, 65535};
      port_pool = picks;
      while (port_pool.size() < pool_size) port_pool.push_back($urandom_range(PortMax));
      for (int k = 0; k < 8; k++) base_pool.push_back(random_ternary());
    endfunction

    static function vfw_acl_ternary_t random_ternary();
      vfw_acl_ternary_t t;
      t.zone     = ZoneBits'($urandom_range(3));
      t.protocol = ($urandom_range(3) == 0) ? ProtoIcmp : (($urandom_range(1)) ? ProtoTcp : ProtoUdp);
      t.src_addr = {$urandom, $urandom, $urandom, $urandom};
      t.dst_addr = {$urandom, $urandom, $urandom, $urandom};
      t.flags    = '0;
      if ($urandom_range(1)) begin
        t.src_addr[127:32] = 96'h0000_0000_0000_0000_FFFF;
        t.dst_addr[127:32] = 96'h0000_0000_0000_0000_FFFF;
      end else begin
        t.flags[AclFlagIpv6] = 1'b1;
      end
      t.flags[AclFlagFirst]    = ($urandom_range(5) == 0);
      t.flags[AclFlagNonFirst] = !t.flags[AclFlagFirst] && ($urandom_range(5) == 0);
      return t;
    endfunction

    static function logic [AddrBits-1:0] prefix_mask(int unsigned length);
      logic [AddrBits-1:0] m;
      m = '0;
      for (int k = 0; k < length; k++) m[AddrBits-1-k] = 1'b1;
      return m;
    endfunction

    // IPv4 rules mask the mapped prefix and a prefix of the address
    function logic [AddrBits-1:0] address_mask(bit ipv6);
      case ($urandom_range(5))
        0: return '0;
        1: return '1;
        2: return {$urandom, $urandom, $urandom, $urandom};
        default: begin
          if (ipv6) return prefix_mask($urandom_range(128));
          return prefix_mask(96 + $urandom_range(32));
        end
      endcase
    endfunction

    function void random_range(output int unsigned lo, output int unsigned hi);
      int unsigned a;
      int unsigned b;
      case ($urandom_range(5))
        0, 1: begin
          lo = 0;
          hi = PortMax;
        end
        2: begin
          lo = port_pool[$urandom_range(port_pool.size()-1)];
          hi = lo;
        end
        3: begin
          lo = port_pool[$urandom_range(port_pool.size()-1)];
          hi = PortMax;
        end
        default: begin
          a  = port_pool[$urandom_range(port_pool.size()-1)];
          b  = port_pool[$urandom_range(port_pool.size()-1)];
          lo = (a < b) ? a : b;
          hi = (a < b) ? b : a;
        end
      endcase
    endfunction

    function loader_rule random_rule();
      loader_rule       rule;
      vfw_acl_ternary_t base;
      vfw_acl_ternary_t m;
      bit               ipv6;
      rule = new();
      base = base_pool[$urandom_range(base_pool.size() - 1)];
      ipv6 = base.flags[AclFlagIpv6];
      m    = '0;
      if ($urandom_range(1)) m.zone = '1;
      if ($urandom_range(1)) m.protocol = '1;
      m.src_addr = address_mask(ipv6);
      m.dst_addr = address_mask(ipv6);
      m.flags    = FlagsBits'($urandom_range(7));
      rule.mask  = m;
      // Unmasked value bits are random, because they must not matter
      rule.value = (base & m) | (random_ternary() & ~m);
      random_range(rule.lo[0], rule.hi[0]);
      random_range(rule.lo[1], rule.hi[1]);
      rule.action = vfw_action_e'($urandom_range(2));
      rule.mirror = $urandom_range(3) == 0;
      return rule;
    endfunction

    // Key near a rule: its masked bits with a few flipped, ports on and
    // next to its range edges
    function vfw_acl_key_t key_near(loader_rule rule);
      vfw_acl_key_t     key;
      vfw_acl_ternary_t t;
      int unsigned      port[2];
      t = (rule.value & rule.mask) | (random_ternary() & ~rule.mask);
      if ($urandom_range(7) == 0) t ^= vfw_acl_ternary_t'(1) << $urandom_range(TernaryBits - 1);
      for (int f = 0; f < 2; f++) begin
        case ($urandom_range(6))
          0: port[f] = rule.lo[f];
          1: port[f] = rule.hi[f];
          2: port[f] = (rule.lo[f] > 0) ? rule.lo[f] - 1 : 0;
          3: port[f] = (rule.hi[f] < PortMax) ? rule.hi[f] + 1 : PortMax;
          4, 5: port[f] = $urandom_range(rule.hi[f], rule.lo[f]);
          default: port[f] = $urandom_range(PortMax);
        endcase
      end
      key          = '0;
      key.ternary  = t;
      key.src_port = L4PortBits'(port[0]);
      key.dst_port = L4PortBits'(port[1]);
      return key;
    endfunction

    function vfw_acl_key_t random_key();
      vfw_acl_key_t key;
      key          = '0;
      key.ternary  = random_ternary();
      key.src_port = L4PortBits'($urandom_range(PortMax));
      key.dst_port = L4PortBits'(port_pool[$urandom_range(port_pool.size()-1)]);
      return key;
    endfunction
  endclass

endpackage
