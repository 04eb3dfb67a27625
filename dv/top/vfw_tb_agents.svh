// ============================================================================
// vfw_tb_agents.svh : MAC, host, event and AXI4-Lite models
// ============================================================================

// Wire time of a frame of L stream bytes in thousandths of a 575 MHz cycle:
// (L + 4 FCS + 20 preamble and gap) bytes at 100 Gb/s is (L + 24) * 0.046
// cycles.
function automatic longint vfw_wire_millicycles(int length);
  return longint'(length + 24) * 46;
endfunction

typedef class vfw_scoreboard;

// ============================================================================
// RX MAC driver
// ============================================================================

class vfw_rx_driver;
  virtual vfw_tb_axis_if vif;
  virtual vfw_tb_clk_if  cif;
  int                    port;
  vfw_frame              queue[$];
  vfw_scoreboard         sb;

  bit                    line_pacing = 1;
  bit                    user_noise;
  longint                start_at;
  longint                next_start;
  longint                last_start_cycle;
  bit                    busy;
  int                    sent;
  longint                sent_bytes;
  longint                first_cycle;
  longint                last_cycle;

  function new(virtual vfw_tb_axis_if vif, virtual vfw_tb_clk_if cif, int port);
    this.vif  = vif;
    this.cif  = cif;
    this.port = port;
    reset_pacing();
  endfunction

  function void reset_pacing();
    next_start       = 0;
    last_start_cycle = -1000;
  endfunction

  function void push(vfw_frame f);
    f.port = port;
    queue.push_back(f);
  endfunction

  function bit idle();
    return queue.size() == 0 && !busy;
  endfunction

  task idle_bus();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tkeep  <= '0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= '0;
  endtask

  // Drive frames one beat per cycle, starting each no earlier than its
  // line-rate slot. The slot keeps its fraction, so the long-run rate is
  // exact when frames are queued back to back.
  task run();
    vfw_frame     f;
    logic [255:0] data;
    logic [31:0]  keep;
    logic         last;
    idle_bus();
    forever begin
      @(posedge vif.clk);
      if (queue.size() == 0) begin
        idle_bus();
        continue;
      end
      f = queue[0];
      begin
        longint now = cif.cycle + 1;
        if (line_pacing && now * 1000 < next_start) begin
          idle_bus();
          continue;
        end
        if (now < start_at || now < last_start_cycle + f.min_period) begin
          idle_bus();
          continue;
        end
        void'(queue.pop_front());
        busy = 1;
        if (next_start + 1000 <= now * 1000) next_start = now * 1000;
        next_start += vfw_wire_millicycles(f.length());
        last_start_cycle = now;
        f.first_cycle = now;
        if (sent == 0) first_cycle = now;
        if (sb != null) sb.rx_frame(f);
        for (int k = 0; k < f.beats(); k++) begin
          if (k > 0) @(posedge vif.clk);
          f.beat(k, data, keep, last);
          vif.tvalid <= 1'b1;
          vif.tdata  <= data;
          vif.tkeep  <= keep;
          vif.tlast  <= last;
          // The error flag counts on the last beat only, so other beats may
          // carry any value when asked
          vif.tuser  <= {31'h0, last ? f.error : (user_noise & $urandom_range(0, 1))};
        end
        sent++;
        sent_bytes += f.length();
        last_cycle = cif.cycle + 1;
        busy = 0;
      end
    end
  endtask
endclass

// ============================================================================
// Stream sink: TX MAC, host and events
// ============================================================================

typedef enum int {
  SINK_TX,
  SINK_HOST,
  SINK_EVENT
} vfw_sink_kind_e;

class vfw_stream_sink;
  virtual vfw_tb_axis_if vif;
  virtual vfw_tb_clk_if  cif;
  vfw_sink_kind_e        kind;
  int                    port;
  vfw_scoreboard         sb;

  // TX pacing and pauses
  bit                    line_pacing = 1;
  longint                allow_at;
  longint                pause_at[$];
  int                    pause_len[$];
  int                    pause_left;

  // Random backpressure, percent of cycles with tready low
  int                    stall_percent;

  bit                    enabled = 1;
  bit                    in_frame;
  vfw_frame              current;
  logic [31:0]           first_user;
  longint                current_start;
  int                    frames;
  longint                bytes_seen;
  int                    errors;
  longint                user_words[$];
  bit                    underrun_seen;

  function new(virtual vfw_tb_axis_if vif, virtual vfw_tb_clk_if cif, vfw_sink_kind_e kind,
               int port);
    this.vif  = vif;
    this.cif  = cif;
    this.kind = kind;
    this.port = port;
    allow_at  = 0;
  endfunction

  function void add_pause(longint cycle, int length);
    pause_at.push_back(cycle);
    pause_len.push_back(length);
  endfunction

  function bit ready_next(longint next_cycle);
    if (kind == SINK_TX) begin
      if (in_frame) return 1;
      if (pause_at.size() > 0 && next_cycle >= pause_at[0]) begin
        pause_left = pause_len[0];
        void'(pause_at.pop_front());
        void'(pause_len.pop_front());
      end
      if (pause_left > 0) begin
        pause_left--;
        return 0;
      end
      if (line_pacing && next_cycle * 1000 < allow_at) return 0;
      if (stall_percent > 0 && $urandom_range(0, 99) < stall_percent) return 0;
      return 1;
    end
    if (stall_percent > 0 && $urandom_range(0, 99) < stall_percent) return 0;
    return 1;
  endfunction

  task run();
    vif.tready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      sample();
      vif.tready <= ready_next(cif.cycle + 1);
    end
  endtask

  function void sample();
    longint now = cif.cycle;
    if (!enabled) begin
      in_frame = 0;
      return;
    end
    if (kind == SINK_TX && in_frame && !vif.tvalid && vif.tready) begin
      if (!underrun_seen)
        $error("[%0d] TX%0d underrun: tvalid low inside a frame", now, port);
      underrun_seen = 1;
    end
    if (!(vif.tvalid === 1'b1 && vif.tready === 1'b1)) return;
    if (!in_frame) begin
      current       = new();
      current.port  = port;
      current_start = now;
      first_user    = vif.tuser;
      in_frame      = 1;
      user_words.delete();
      if (kind == SINK_TX) begin
        longint slot = now * 1000;
        if (allow_at > slot - 1000 && allow_at <= slot) slot = allow_at;
        allow_at = slot;
      end
    end
    if (kind == SINK_EVENT) begin
      for (int i = 7; i >= 0; i--) current.bytes.push_back(vif.tdata[8*i+:8]);
    end else begin
      for (int i = 0; i < 32; i++) if (vif.tkeep[i]) current.bytes.push_back(vif.tdata[8*i+:8]);
    end
    user_words.push_back(vif.tuser);
    if (vif.tlast) begin
      current.error       = (kind == SINK_EVENT) ? 1'b0 : vif.tuser[0];
      current.first_cycle = current_start;
      in_frame            = 0;
      frames++;
      bytes_seen += current.length();
      if (kind == SINK_TX) allow_at += vfw_wire_millicycles(current.length());
      if (sb != null) begin
        case (kind)
          SINK_TX:    sb.tx_frame(port, current);
          SINK_HOST:  sb.host_frame(current, first_user, user_words);
          SINK_EVENT: sb.event_record(current);
        endcase
      end
    end
  endfunction
endclass

// ============================================================================
// AXI4-Lite master
// ============================================================================

class vfw_axil_master;
  virtual vfw_tb_axil_if vif;
  int                    max_delay = 3;
  semaphore              write_lock;
  semaphore              read_lock;
  int                    timeout = 2000;

  // Reads and writes use separate channels and may overlap
  function new(virtual vfw_tb_axil_if vif);
    this.vif   = vif;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  task idle_bus();
    vif.awvalid <= 0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 0;
    vif.arvalid <= 0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 0;
  endtask

  task delay();
    repeat ($urandom_range(0, max_delay)) @(posedge vif.clk);
  endtask

  task write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb = 4'hf);
    bit aw_done, w_done;
    int aw_wait, w_wait, waited;
    write_lock.get();
    aw_wait = $urandom_range(0, max_delay);
    w_wait  = $urandom_range(0, max_delay);
    aw_done = 0;
    w_done  = 0;
    waited  = 0;
    @(posedge vif.clk);
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_wait == 0) begin
        vif.awvalid <= 1;
        vif.awaddr  <= addr;
      end
      if (!w_done && w_wait == 0) begin
        vif.wvalid <= 1;
        vif.wdata  <= data;
        vif.wstrb  <= strb;
      end
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        aw_done = 1;
        vif.awvalid <= 0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1;
        vif.wvalid <= 0;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      if (++waited > timeout) $fatal(1, "AXI4-Lite write 0x%04h: no address or data ready", addr);
    end
    delay();
    vif.bready <= 1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      if (++waited > timeout) $fatal(1, "AXI4-Lite write 0x%04h: no response", addr);
    end while (!vif.bvalid);
    resp = vif.bresp;
    vif.bready <= 0;
    write_lock.put();
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int waited = 0;
    read_lock.get();
    delay();
    vif.arvalid <= 1;
    vif.araddr  <= addr;
    do begin
      @(posedge vif.clk);
      if (++waited > timeout) $fatal(1, "AXI4-Lite read 0x%04h: no address ready", addr);
    end while (!vif.arready);
    vif.arvalid <= 0;
    delay();
    vif.rready <= 1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      if (++waited > timeout) $fatal(1, "AXI4-Lite read 0x%04h: no data", addr);
    end while (!vif.rvalid);
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 0;
    read_lock.put();
  endtask
endclass
