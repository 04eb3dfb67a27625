// ============================================================================
// tb_loader_model.sv : loader model against written-out cases
// ============================================================================

module tb_loader_model;

  import vfw_pkg::*;
  import vfw_acl_pkg::*;
  import loader_tb_pkg::*;

  localparam int unsigned Rules = 1024;

  loader_model model;
  int unsigned passed;
  int unsigned failed;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("loader_model: FAIL %s", what);
    end
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void stage(loader_rule rule, int unsigned slot);
    int unsigned offsets[$];
    logic [31:0] words  [$];
    loader_model::rule_words(rule, slot, offsets, words);
    foreach (offsets[k]) model.write(offsets[k], words[k], 4'hF);
  endfunction

  // Command with exactly one allowed result, applied
  task automatic command(int unsigned code, result_set_t wanted, string what);
    result_set_t allowed;
    allowed = model.allowed(code);
    check(allowed == wanted, $sformatf("%s: allowed %s, written %s", what, set_name(allowed),
                                       set_name(wanted)));
    for (int k = 0; k < 16; k++) begin
      if (allowed[k]) begin
        model.apply(code, vfw_load_error_e'(k));
        break;
      end
    end
  endtask

  task automatic rows_are(int unsigned source_rows, int unsigned destination_rows, string what);
    int unsigned least;
    int unsigned most;
    model.free_rows(0, least, most);
    check(least == source_rows && most == source_rows, $sformatf(
          "%s: source rows %0d to %0d, written %0d", what, least, most, source_rows));
    model.free_rows(1, least, most);
    check(least == destination_rows && most == destination_rows, $sformatf(
          "%s: destination rows %0d to %0d, written %0d", what, least, most,
          destination_rows));
  endtask

  // ==========================================================================
  // Case file
  // ==========================================================================

  task automatic run_case_file(string path);
    int          fd;
    string       line;
    string       word;
    int unsigned line_number;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "loader_model: cannot open %s", path);
    line_number = 0;
    while ($fgets(line, fd)) begin
      line_number++;
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s", word) != 1) continue;
      if (word == "begin") begin
        string kind;
        void'($sscanf(line, "%s %s", word, kind));
        command((kind == "fresh") ? LOAD_BEGIN_FRESH : LOAD_BEGIN_EDIT, only(LOAD_OK),
                $sformatf("line %0d", line_number));
      end else if (word == "rule") begin
        loader_rule          rule;
        int                  slot;
        logic [         3:0] zone;
        logic [         3:0] zone_mask;
        logic [         7:0] proto;
        logic [         7:0] proto_mask;
        logic [AddrBits-1:0] src;
        logic [AddrBits-1:0] src_mask;
        logic [AddrBits-1:0] dst;
        logic [AddrBits-1:0] dst_mask;
        logic [         3:0] flags;
        logic [         3:0] flags_mask;
        int                  ports    [4];
        int                  action;
        int                  mirror;
        int                  fields;
        fields = $sscanf(line, "%s %d %h %h %h %h %h %h %h %h %h %h %d %d %d %d %d %d", word, slot,
                         zone, zone_mask, proto, proto_mask, src, src_mask, dst, dst_mask, flags,
                         flags_mask, ports[0], ports[1], ports[2], ports[3], action, mirror);
        if (fields != 18) $fatal(1, "loader_model: line %0d has %0d fields", line_number, fields);
        rule                = new();
        rule.value.zone     = zone;
        rule.mask.zone      = zone_mask;
        rule.value.protocol = proto;
        rule.mask.protocol  = proto_mask;
        rule.value.src_addr = src;
        rule.mask.src_addr  = src_mask;
        rule.value.dst_addr = dst;
        rule.mask.dst_addr  = dst_mask;
        rule.value.flags    = flags;
        rule.mask.flags     = flags_mask;
        rule.lo             = '{ports[0], ports[2]};
        rule.hi             = '{ports[1], ports[3]};
        rule.action         = vfw_action_e'(action);
        rule.mirror         = mirror[0];
        stage(rule, slot);
        command(LOAD_ADD, only(LOAD_OK), $sformatf("line %0d", line_number));
      end else if (word == "remove") begin
        int slot;
        void'($sscanf(line, "%s %d", word, slot));
        model.write('h08, 32'(slot), 4'hF);
        command(LOAD_REMOVE, only(LOAD_OK), $sformatf("line %0d", line_number));
      end else if (word == "commit") begin
        command(LOAD_COMMIT, only(LOAD_OK), $sformatf("line %0d", line_number));
        model.drain_done();
      end else if (word == "members") begin
        int count;
        void'($sscanf(line, "%s %d", word, count));
        check(model.members(model.live) == count && model.free_slots() == Rules - count,
              $sformatf("line %0d: %0d members, %0d free, written %0d members", line_number,
                        model.members(model.live), model.free_slots(), count));
      end else if (word == "rows") begin
        int source_rows;
        int destination_rows;
        void'($sscanf(line, "%s %d %d", word, source_rows, destination_rows));
        rows_are(source_rows, destination_rows, $sformatf("line %0d", line_number));
      end else if (word == "key") begin
        vfw_acl_key_t        key;
        logic [         3:0] zone;
        logic [         7:0] proto;
        logic [AddrBits-1:0] src;
        logic [AddrBits-1:0] dst;
        logic [         3:0] flags;
        int                  sport;
        int                  dport;
        int                  expected;
        lookup_result_t      found;
        if ($sscanf(line, "%s %h %h %h %h %h %d %d %d", word, zone, proto, src, dst, flags, sport,
                    dport, expected) != 9) begin
          $fatal(1, "loader_model: bad key on line %0d", line_number);
        end
        key                  = '0;
        key.ternary.zone     = zone;
        key.ternary.protocol = proto;
        key.ternary.src_addr = src;
        key.ternary.dst_addr = dst;
        key.ternary.flags    = flags;
        key.src_port         = L4PortBits'(sport);
        key.dst_port         = L4PortBits'(dport);
        found                = model.lookup(key, model.live);
        check(found.hit == (expected >= 0) && (!found.hit || found.rule == expected), $sformatf(
              "line %0d: hit %0d rule %0d, written %0d", line_number, found.hit, found.rule,
              expected));
      end else begin
        $fatal(1, "loader_model: unknown line %0d: %s", line_number, line);
      end
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Directed command cases
  // ==========================================================================

  task automatic run_command_cases();
    loader_rule rule;
    model = new(Rules);

    // No build, unknown codes, staging reset values
    check(model.staged['h08] == 0 && model.staged['h5C] == 0, "staging not zero after reset");
    command(LOAD_ADD, only(LOAD_ERR_NO_BUILD), "ADD with no build");
    command(LOAD_REMOVE, only(LOAD_ERR_NO_BUILD), "REMOVE with no build");
    command(LOAD_COMMIT, only(LOAD_ERR_NO_BUILD), "COMMIT with no build");
    command(LOAD_ABORT, only(LOAD_ERR_NO_BUILD), "ABORT with no build");
    command(0, only(LOAD_ERR_OP), "code 0");
    command(9, only(LOAD_ERR_OP), "code 9");
    check(model.free_slots() == Rules, "free slots after reset");
    rows_are(255, 255, "after reset");

    // Byte strobes and field masks
    model.write('h50, 32'hFFFF_FFFF, 4'b0101);
    check(model.staged['h50] == 32'h000F_000F, $sformatf("RULE_MISC strobed write 0x%08h",
                                                          model.staged['h50]));
    model.write('h08, 32'hFFFF_FFFF, 4'hF);
    check(model.staged['h08] == 32'h3FF, "RULE_SLOT mask");

    // Build errors
    command(LOAD_BEGIN_FRESH, only(LOAD_OK), "BEGIN_FRESH");
    command(LOAD_BEGIN_EDIT, only(LOAD_ERR_BUSY), "BEGIN_EDIT in a build");
    rule = new();
    stage(rule, 10);
    command(LOAD_ADD, only(LOAD_OK), "ADD");
    command(LOAD_ADD, only(LOAD_ERR_SLOT), "ADD of a member slot");
    rule.lo[1] = 9;
    rule.hi[1] = 8;
    stage(rule, 11);
    command(LOAD_ADD, only(LOAD_ERR_RANGE), "ADD with low above high");
    stage(rule, 10);
    command(LOAD_ADD, only(LOAD_ERR_SLOT), "ADD with two faults");
    model.write('h08, 32'd11, 4'hF);
    command(LOAD_REMOVE, only(LOAD_ERR_NOT_MEMBER), "REMOVE of a free slot");
    check(model.free_slots() == Rules - 1, "free slots with one rule in a fresh build");
    command(LOAD_COMMIT, only(LOAD_OK), "COMMIT");
    check(model.draining, "no drain after COMMIT");
    command(LOAD_BEGIN_FRESH, only(LOAD_ERR_DRAINING), "BEGIN while draining");
    command(LOAD_ADD, only(LOAD_ERR_NO_BUILD), "ADD while draining");
    model.drain_done();

    // Boundary limit: 127 single ports take 254 boundaries, a 128th takes
    // two more, a floor takes one
    command(LOAD_BEGIN_FRESH, only(LOAD_OK), "BEGIN_FRESH for boundaries");
    for (int k = 0; k < 127; k++) begin
      rule       = new();
      rule.lo[0] = 100 + 2 * k;
      rule.hi[0] = 100 + 2 * k;
      stage(rule, 20 + k);
      command(LOAD_ADD, only(LOAD_OK), $sformatf("single port %0d", k));
    end
    rule       = new();
    rule.lo[0] = 5000;
    rule.hi[0] = 5000;
    stage(rule, 200);
    command(LOAD_ADD, only(LOAD_ERR_NO_BOUNDARY), "256th source boundary");
    rule.hi[0] = PortMax;
    stage(rule, 200);
    command(LOAD_ADD, only(LOAD_OK), "255th source boundary");
    command(LOAD_ABORT, only(LOAD_OK), "ABORT");
    check(model.free_slots() == Rules - 1, "free slots after ABORT");
    rows_are(255, 255, "after ABORT");

    // Design review R11: 255 floors fill the destination rows
    command(LOAD_BEGIN_FRESH, only(LOAD_OK), "BEGIN_FRESH for R11");
    for (int k = 0; k < 255; k++) begin
      rule       = new();
      rule.lo[1] = 1 + 250 * k;
      stage(rule, 300 + k);
      command(LOAD_ADD, only(LOAD_OK), $sformatf("floor %0d", k));
    end
    command(LOAD_COMMIT, only(LOAD_OK), "R11 COMMIT");
    model.drain_done();
    rows_are(255, 0, "R11 live");
    command(LOAD_BEGIN_EDIT, only(LOAD_OK), "R11 edit");
    rule       = new();
    rule.lo[1] = 443;
    stage(rule, 600);
    command(LOAD_ADD, only(LOAD_ERR_NO_BOUNDARY), "floor 443 in the edit");
    model.write('h08, 32'd300, 4'hF);
    command(LOAD_REMOVE, only(LOAD_OK), "first floor out");
    model.write('h08, 32'd301, 4'hF);
    command(LOAD_REMOVE, only(LOAD_OK), "second floor out");
    stage(rule, 600);
    command(LOAD_ADD, only(LOAD_ERR_NO_ROW), "floor 443 after two removals");
    rows_are(255, 0, "R11 edit after no_row");
    command(LOAD_ABORT, only(LOAD_OK), "R11 ABORT");
    command(LOAD_BEGIN_FRESH, only(LOAD_OK), "R11 fresh");
    for (int k = 2; k < 255; k++) begin
      rule       = new();
      rule.lo[1] = 1 + 250 * k;
      stage(rule, 600 + k);
      command(LOAD_ADD, only(LOAD_OK), $sformatf("fresh floor %0d", k));
    end
    rule       = new();
    rule.lo[1] = 443;
    stage(rule, 599);
    command(LOAD_ADD, only(LOAD_OK), "fresh floor 443");
    command(LOAD_COMMIT, only(LOAD_OK), "R11 fresh COMMIT");
    model.drain_done();
    rows_are(255, 1, "R11 fresh live");
  endtask

  initial begin
    string path;
    passed = 0;
    failed = 0;
    run_command_cases();
    if (!$value$plusargs("CASES=%s", path)) path = "dv/tests/cases/loader/directed_rules.txt";
    model = new(Rules);
    run_case_file(path);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed < 100) $fatal(1, "FAIL: loader_model");
    $display("PASS: loader_model");
    $finish;
  end

endmodule
