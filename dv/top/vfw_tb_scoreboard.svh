// ============================================================================
// vfw_tb_scoreboard.svh : frame accounting, order and content checks
// ============================================================================

// Count buckets of one port: drop reasons by index, and host_cut
localparam int SbBuckets = 22;
localparam int SbHostCut = CntHostCut;

class vfw_sb_item;
  vfw_frame         frame;
  vfw_tb_decision_t decision;
  vfw_tb_desc_t     desc;
  int               seq;
  bit               to_tx;
  bit               to_host;
  bit               error_free;   // error frame over 128 bytes: leaves or rx_error
  bit               may_drop;     // may be dropped for a reason other than its decision
  int               drop_alts[$]; // further reasons the specification leaves open
  bit               alt_forward;  // a drop decision that may also be forwarded
  bit               tx_optional;  // a forward decision that may also stay off TX
  bit               alt_host;     // host copy offered by an alternative decision only
  vfw_tb_decision_t alts[$];      // other decisions the specification leaves open
  bit               retag_open;   // connection rule and generation as of any commit
  bit               early;        // arrived while the free list was being built
  bit               tx_seen;
  bit               tx_truncated;
  bit               host_truncated;
  bit               host_seen;
  bit               host_cut;
  bit               host_skipped;
  bit               tx_skipped;
  longint           tx_cycle;
endclass

class vfw_scoreboard;
  vfw_model         model;
  vfw_sb_item       items[Ports][$];
  vfw_sb_item       tx_queue[Ports][$];
  vfw_sb_item       host_queue[Ports][$];
  int               received[Ports];
  longint           received_bytes[Ports];
  int               errors;
  string            name = "scoreboard";
  bit               quiet;
  longint           accept_from;
  longint           free_list_ready;

  // What the test allows beyond each frame's own decision
  bit               allow_window_full;
  bit               allow_no_buffer;
  bit               allow_host_cut;
  bit               port_window_full[Ports];
  bit               port_no_buffer[Ports];

  // Latency, first beat in to first beat out, per ingress port
  longint           latency_max[Ports];
  longint           latency_sum[Ports];
  int               latency_count[Ports];
  int               tx_frames[Ports];
  int               host_frames;
  int               events;

  function new(vfw_model model);
    this.model = model;
  endfunction

  function void fail(string text);
    errors++;
    if (quiet) $display("%s: %s", name, text);
    else if (errors <= 20) $error("%s: %s", name, text);
  endfunction

  function void clear();
    foreach (items[p]) begin
      items[p].delete();
      tx_queue[p].delete();
      host_queue[p].delete();
      received[p]       = 0;
      received_bytes[p] = 0;
      port_window_full[p] = 0;
      port_no_buffer[p]   = 0;
      latency_max[p]    = 0;
      latency_sum[p]    = 0;
      latency_count[p]  = 0;
      tx_frames[p]      = 0;
    end
    host_frames = 0;
    // Reset empties the table, so no key is live any more
    live_keys.delete();
    event_log.delete();
    event_frames.delete();
  endfunction

  // ==========================================================================
  // RX side: the model decides each frame as it starts
  // ==========================================================================

  function void rx_frame(vfw_frame f);
    vfw_sb_item item;
    if (f.first_cycle < accept_from) return;
    item = new();
    item.frame    = f;
    item.seq      = received[f.port];
    model.window_open = may_window_full(f.port);
    item.decision = model.decide(f, item.desc);
    item.to_tx    = (item.decision.action == ACT_FORWARD);
    item.to_host  = (item.decision.action == ACT_PUNT) || item.decision.mirror;
    if (f.error && item.decision.action != ACT_DROP) begin
      if (f.length() > ParseDepth) item.error_free = 1;
      else begin
        item.to_tx   = 0;
        item.to_host = 0;
      end
    end
    // A frame that needs a page before the free list is built may be
    // tail-dropped (section 4.4)
    item.early    = (f.first_cycle < free_list_ready);
    item.may_drop = may_window_full(f.port) || may_no_buffer(f.port) || item.early;
    received[f.port]++;
    received_bytes[f.port] += f.length();
    items[f.port].push_back(item);
    if (item.to_tx) tx_queue[f.port].push_back(item);
    if (item.to_host) host_queue[f.port].push_back(item);
    item.retag_open = model.retag_open;
    foreach (model.alts[i]) apply_alternative(item, model.alts[i]);
    foreach (model.late_frames[i]) allow_outcome(model.late_frames[i], model.late_alts[i]);
    model.late_frames.delete();
    model.late_alts.delete();
  endfunction

  // A second outcome that the specification allows for this frame
  function void apply_alternative(vfw_sb_item item, vfw_tb_decision_t alt);
    int p = item.frame.port;
    bit alt_tx = (alt.action == ACT_FORWARD);
    bit alt_to_host = (alt.action == ACT_PUNT) || (alt.action == ACT_FORWARD && alt.mirror);
    item.alts.push_back(alt);
    if (item.frame.error && item.frame.length() <= ParseDepth) begin
      alt_tx      = 0;
      alt_to_host = 0;
    end
    if (alt.action == ACT_DROP && item.decision.action != ACT_DROP) begin
      item.may_drop = 1;
      item.drop_alts.push_back(alt.reason);
    end
    if (alt.action == ACT_DROP && item.decision.action == ACT_DROP &&
        alt.reason != item.decision.reason)
      item.drop_alts.push_back(alt.reason);
    if (alt_tx && !item.to_tx && !item.alt_forward) begin
      int k = tx_queue[p].size();
      item.alt_forward = 1;
      item.may_drop    = 1;
      item.to_tx       = 1;
      while (k > 0 && tx_queue[p][k-1].seq > item.seq) k--;
      tx_queue[p].insert(k, item);
    end
    if (!alt_tx && item.to_tx) item.tx_optional = 1;
    if (alt_to_host && !item.to_host) begin
      int k = host_queue[p].size();
      item.alt_host = 1;
      item.to_host  = 1;
      while (k > 0 && host_queue[p][k-1].seq > item.seq) k--;
      host_queue[p].insert(k, item);
    end
  endfunction

  // Let a test name an open outcome for a frame already received
  function void allow_outcome(vfw_frame f, vfw_tb_decision_t alt);
    foreach (items[f.port][i])
      if (items[f.port][i].frame == f) apply_alternative(items[f.port][i], alt);
  endfunction

  function bit may_window_full(int p);
    return allow_window_full || port_window_full[p];
  endfunction

  function bit may_no_buffer(int p);
    return allow_no_buffer || port_no_buffer[p];
  endfunction

  // ==========================================================================
  // TX: port q carries ingress port 1 - q, in arrival order
  // ==========================================================================

  function bit truncated_match(vfw_frame wanted, vfw_frame seen);
    int k = seen.beats() - 1;
    if (seen.length() % 32 != 0 || k < 0 || k >= wanted.beats() || !seen.error) return 0;
    for (int i = 0; i < k * 32; i++) if (seen.bytes[i] != wanted.bytes[i]) return 0;
    for (int i = k * 32; i < seen.length(); i++) if (seen.bytes[i] != 0) return 0;
    return 1;
  endfunction

  function void tx_frame(int tx_port, vfw_frame seen);
    int         p = 1 - tx_port;
    vfw_sb_item e;
    tx_frames[p]++;
    while (tx_queue[p].size() > 0) begin
      e = tx_queue[p][0];
      if (e.frame.same_bytes(seen)) begin
        void'(tx_queue[p].pop_front());
        e.tx_seen  = 1;
        e.tx_cycle = seen.first_cycle;
        if (seen.error != e.frame.error)
          fail($sformatf("TX%0d: %s left with error flag %0d", tx_port, e.frame.describe(),
                         seen.error));
        latency(p, seen.first_cycle - e.frame.first_cycle);
        return;
      end
      if ((may_no_buffer(p) || e.early) && truncated_match(e.frame, seen)) begin
        void'(tx_queue[p].pop_front());
        e.tx_seen      = 1;
        e.tx_truncated = 1;
        $display("TRUNCATED: TX%0d %s after %0d beats", tx_port, e.frame.describe(),
                 seen.beats() - 1);
        return;
      end
      if (e.error_free || e.may_drop || e.tx_optional) begin
        void'(tx_queue[p].pop_front());
        e.tx_skipped = 1;
        continue;
      end
      fail($sformatf("TX%0d: expected %s, saw %0d bytes (first %02h %02h ...)", tx_port,
                     e.frame.describe(), seen.length(), seen.bytes[0], seen.bytes[1]));
      void'(tx_queue[p].pop_front());
      e.tx_skipped = 1;
      return;
    end
    fail($sformatf("TX%0d: unexpected frame of %0d bytes, error flag %0d, first %02h %02h", tx_port,
                   seen.length(), seen.error, seen.bytes[0], seen.bytes[1]));
  endfunction

  function void latency(int p, longint cycles);
    if (cycles > latency_max[p]) latency_max[p] = cycles;
    latency_sum[p] += cycles;
    latency_count[p]++;
  endfunction

  // ==========================================================================
  // Host copies: per ingress port in arrival order
  // ==========================================================================

  function bit user_fields_ok(vfw_sb_item e, vfw_tb_decision_t d, logic [31:0] user, bit mirror,
                              output string why);
    why = "";
    if (user[1] !== e.frame.port[0]) why = {why, " port"};
    if (user[2] !== mirror) why = {why, " mirror"};
    if (user[6:3] !== d.zone) why = {why, " zone"};
    if (user[9:7] !== 3'(d.source)) why = {why, " source"};
    if (user[20] !== d.rule_valid && !e.retag_open) why = {why, " rule_valid"};
    if (!e.retag_open) begin
      if (d.rule_valid && user[19:10] !== 10'(d.rule)) why = {why, " rule"};
      if (user[21] !== d.generation) why = {why, " generation"};
    end
    if (user[31:22] !== 0) why = {why, " reserved"};
    return why == "";
  endfunction

  // The copy may match the decision or any open alternative of it
  function bit host_user_ok(vfw_sb_item e, logic [31:0] user, output string why);
    string other;
    if (user_fields_ok(e, e.decision, user, e.decision.action == ACT_FORWARD, why)) return 1;
    foreach (e.alts[i])
      if (e.alts[i].action != ACT_DROP &&
          user_fields_ok(e, e.alts[i], user, e.alts[i].action == ACT_FORWARD, other)) return 1;
    return 0;
  endfunction

  function void host_frame(vfw_frame seen, logic [31:0] first_user, longint user_words[$]);
    int         p = first_user[1];
    vfw_sb_item e;
    string      why;
    bit         complete;
    bit         cut;
    host_frames++;

    // Later beats carry only the error bit on the last beat
    foreach (user_words[i]) begin
      if (i == 0) continue;
      if (i < user_words.size() - 1 && user_words[i] != 0)
        fail($sformatf("host: tuser %08h on a middle beat", user_words[i]));
      if (i == user_words.size() - 1 && (user_words[i] & ~64'h1) != 0)
        fail($sformatf("host: tuser %08h on the last beat", user_words[i]));
    end

    while (host_queue[p].size() > 0) begin
      e = host_queue[p][0];
      complete = e.frame.same_bytes(seen);
      cut = 0;
      if (!complete && seen.error && seen.length() % 32 == 0 &&
          seen.length() < e.frame.length() && seen.length() > 0) begin
        cut = 1;
        for (int i = 0; i < seen.length(); i++) if (seen.bytes[i] != e.frame.bytes[i]) cut = 0;
      end
      // A tail-dropped frame ends on the host as on TX
      if ((may_no_buffer(p) || e.early) && truncated_match(e.frame, seen)) begin
        void'(host_queue[p].pop_front());
        e.host_seen      = 1;
        e.host_truncated = 1;
        return;
      end
      if (complete || cut) begin
        void'(host_queue[p].pop_front());
        e.host_seen = 1;
        e.host_cut  = cut;
        if (cut && !allow_host_cut)
          fail($sformatf("host: copy of %s cut short", e.frame.describe()));
        if (complete && seen.error != e.frame.error)
          fail($sformatf("host: copy of %s with error flag %0d", e.frame.describe(), seen.error));
        if (!host_user_ok(e, first_user, why))
          fail($sformatf("host: copy of %s tuser %08h wrong:%s", e.frame.describe(), first_user,
                         why));
        return;
      end
      if (allow_host_cut || e.error_free || e.may_drop || e.alt_host || e.tx_optional) begin
        void'(host_queue[p].pop_front());
        e.host_skipped = 1;
        continue;
      end
      fail($sformatf("host: expected copy of %s, saw %0d bytes", e.frame.describe(),
                     seen.length()));
      void'(host_queue[p].pop_front());
      e.host_skipped = 1;
      return;
    end
    fail($sformatf("host: unexpected copy of %0d bytes from port %0d", seen.length(), p));
  endfunction

  // Event records: six 64-bit beats. A key is live from its create event to
  // its delete event, and may be created twice while live only by a reopen.
  bit [63:0] event_log[$];
  vfw_frame  event_frames[$];
  bit        live_keys[string];
  int        creates;
  int        deletes;
  int        denies;

  function bit [63:0] event_word(vfw_frame seen, int k);
    bit [63:0] word;
    for (int i = 0; i < 8; i++) word[8*(7-i)+:8] = seen.bytes[8*k+i];
    return word;
  endfunction

  function void event_record(vfw_frame seen);
    bit [63:0] head;
    string     key;
    events++;
    if (seen.length() != 48) begin
      fail($sformatf("event record of %0d beats", seen.length() / 8));
      return;
    end
    if (!model.ready_for(seen.first_cycle))
      fail("event record while the connection table was never ready");
    head = event_word(seen, 0);
    event_log.push_back(head);
    event_frames.push_back(seen);
    if (head[47:33] != 0) fail($sformatf("event reserved bits set: %016h", head));
    key = $sformatf("%0h/%0h/%0h/%0h%0h/%0h%0h/%0h", head[11:8], head[19:12], head[20],
                    event_word(seen, 1), event_word(seen, 2), event_word(seen, 3),
                    event_word(seen, 4), event_word(seen, 5));
    case (head[3:0])
      EVENT_CREATE: begin
        creates++;
        if (live_keys.exists(key) && model.reopen_creates > 0) model.reopen_creates--;
        else if (live_keys.exists(key)) fail({"second create of a live key ", key});
        live_keys[key] = 1;
      end
      EVENT_DELETE: begin
        bit [63:0] word[6];
        for (int k = 0; k < 6; k++) word[k] = event_word(seen, k);
        model.delete_record(word);
        deletes++;
        if (!live_keys.exists(key)) fail({"delete of a key with no entry ", key});
        else live_keys.delete(key);
      end
      EVENT_DENY: denies++;
      default: fail($sformatf("event type %0d", head[3:0]));
    endcase
  endfunction

  // ==========================================================================
  // End of test: resolve every frame, then compare the counters
  // ==========================================================================

  // Expected counts per port: definite[b] must be counted, flexible frames
  // may land in any of their buckets.
  int definite[Ports][SbBuckets];
  int flexible_total[Ports];
  int flexible_in[Ports][SbBuckets];
  int left_tx[Ports];
  longint left_tx_bytes[Ports];
  int left_host[Ports];
  int host_whole[Ports];
  int host_partial[Ports];
  int host_unsent[Ports];
  int host_tail[Ports];
  int host_tail_open[Ports];
  longint lost_bytes[Ports];

  function void add_flexible(int p, int buckets[$]);
    flexible_total[p]++;
    foreach (buckets[i]) flexible_in[p][buckets[i]]++;
  endfunction

  int unseen_shown;

  function void resolve();
    for (int p = 0; p < Ports; p++) begin
      for (int b = 0; b < SbBuckets; b++) begin
        definite[p][b]    = 0;
        flexible_in[p][b] = 0;
      end
      flexible_total[p] = 0;
      left_tx[p]        = 0;
      left_tx_bytes[p]  = 0;
      left_host[p]      = 0;
      host_whole[p]     = 0;
      host_partial[p]   = 0;
      host_unsent[p]    = 0;
      host_tail[p]      = 0;
      host_tail_open[p] = 0;
      lost_bytes[p]     = 0;
    end
    for (int p = 0; p < Ports; p++) begin
      foreach (items[p][i]) begin
        vfw_sb_item e = items[p][i];
        int         alt[$];
        consistency_check(e);
        if (e.host_seen && !e.host_cut && !e.host_truncated) host_whole[p]++;
        if (e.host_seen && e.host_cut) host_partial[p]++;
        if (!e.tx_seen && !e.host_seen) lost_bytes[p] += e.frame.length();
        if (!e.tx_seen && !e.host_seen && e.decision.action != ACT_DROP && unseen_shown++ < 10)
          $display("UNSEEN: %s first beat at %0d, decision %s", e.frame.describe(),
                   e.frame.first_cycle, e.decision.action.name());
        if (may_window_full(p)) alt.push_back(DROP_WINDOW_FULL);
        if (may_no_buffer(p) || e.early) alt.push_back(DROP_NO_BUFFER);
        foreach (e.drop_alts[k]) alt.push_back(e.drop_alts[k]);
        if (e.tx_truncated || e.host_truncated) begin
          definite[p][DROP_NO_BUFFER]++;
          if (e.host_seen) host_tail[p]++;
          else if (e.to_host) host_tail_open[p]++;
          continue;
        end
        if (e.tx_seen) begin
          left_tx[p]++;
          left_tx_bytes[p] += e.frame.length();
          if (e.to_host && !e.host_seen && !e.alt_host && e.alts.size() == 0) begin
            definite[p][SbHostCut]++;
            host_unsent[p]++;
          end
          if (e.host_cut) definite[p][SbHostCut]++;
          continue;
        end
        // Left on the host, also where the decision drops and an open
        // alternative punts, as the old generation can inside a commit window
        if ((e.decision.action == ACT_PUNT || e.alt_host || e.tx_optional) && e.host_seen) begin
          left_host[p]++;
          if (e.host_cut) definite[p][SbHostCut]++;
          continue;
        end
        if (e.decision.action == ACT_DROP) begin
          // An open punt whose copy was cut whole counts as host_cut instead
          if (e.alt_host && allow_host_cut) begin
            alt.push_back(SbHostCut);
            host_unsent[p]++;
          end
          if (alt.size() == 0) definite[p][e.decision.reason]++;
          else begin
            alt.push_back(e.decision.reason);
            add_flexible(p, alt);
          end
          continue;
        end
        if (e.frame.error && !e.error_free) begin
          if (alt.size() == 0) definite[p][DROP_RX_ERROR]++;
          else begin
            alt.push_back(DROP_RX_ERROR);
            add_flexible(p, alt);
          end
          continue;
        end
        // Not seen anywhere: only an optional drop explains it
        if (e.decision.action == ACT_PUNT && (e.error_free || alt.size() > 0 || allow_host_cut))
          begin
          if (e.error_free) alt.push_back(DROP_RX_ERROR);
          if (allow_host_cut) begin
            alt.push_back(SbHostCut);
            host_unsent[p]++;
          end
          if (alt.size() == 1) definite[p][alt[0]]++;
          else add_flexible(p, alt);
          continue;
        end
        if (e.error_free) alt.push_back(DROP_RX_ERROR);
        if (alt.size() == 0) fail($sformatf("%s never left and no drop explains it",
                                            e.frame.describe()));
        else if (alt.size() == 1) definite[p][alt[0]]++;
        else add_flexible(p, alt);
      end
    end
  endfunction

  // A frame that left on TX while its host copy was expected to be dropped,
  // or the reverse, is an error.
  function void consistency_check(vfw_sb_item e);
    if (e.tx_seen && e.decision.action != ACT_FORWARD && !e.alt_forward)
      fail($sformatf("%s left on TX against its decision", e.frame.describe()));
    if (e.host_seen && e.frame.error && e.error_free && !e.tx_seen &&
        e.decision.action == ACT_FORWARD)
      fail($sformatf("%s: host copy of an errored frame that was dropped",
                     e.frame.describe()));
  endfunction

  // Compare one port's counter values with the expected counts
  function void check_counts(int p, longint counts[SbBuckets]);
    int extra = 0;
    for (int b = 1; b < SbBuckets; b++) begin
      if (b > DROP_ZONE_DEFAULT && b != SbHostCut) continue;
      if (counts[b] < definite[p][b] || counts[b] > definite[p][b] + flexible_in[p][b])
        fail($sformatf("port %0d counter %0d = %0d, expected %0d (+ up to %0d optional)", p, b,
                       counts[b], definite[p][b], flexible_in[p][b]));
      else extra += int'(counts[b]) - definite[p][b];
    end
    if (extra != flexible_total[p])
      fail($sformatf("port %0d: %0d optional outcomes counted, %0d frames had one", p, extra,
                     flexible_total[p]));
  endfunction

  function void final_check();
    for (int p = 0; p < Ports; p++) foreach (tx_queue[p][i]) begin
      vfw_sb_item e = tx_queue[p][i];
      if (!(e.error_free || e.may_drop || e.tx_optional))
        fail($sformatf("%s never left on TX%0d", e.frame.describe(), 1 - p));
      else e.tx_skipped = 1;
    end
    for (int p = 0; p < Ports; p++) foreach (host_queue[p][i]) begin
      vfw_sb_item e = host_queue[p][i];
      if (!(allow_host_cut || e.error_free || e.may_drop || e.alt_host || e.tx_optional))
        fail($sformatf("host copy of %s never came", e.frame.describe()));
      else e.host_skipped = 1;
    end
    resolve();
  endfunction

  function void report_latency();
    foreach (latency_max[p])
      if (latency_count[p] > 0)
        $display("LATENCY: port %0d frames %0d max %0d mean %0.1f cycles", p,
                 latency_count[p], latency_max[p],
                 real'(latency_sum[p]) / real'(latency_count[p]));
  endfunction
endclass
