// ============================================================================
// vfw_csr.sv : AXI4-Lite slave and control registers
// ============================================================================

module vfw_csr
  import vfw_pkg::*;
#(
    parameter  vfw_cfg_t    CFG       = VfwCfgFull,
    parameter  type         reg_req_t = vfw_reg_req_t,
    parameter  type         reg_rsp_t = vfw_reg_rsp_t,
    localparam int unsigned CountBits = $clog2(CFG.pages) + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    // The port is word addressed and ignores the two low address bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AxilAddrBits-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    // Protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [               2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    input  logic [  AxilDataBits-1:0] s_axil_wdata,
    input  logic [AxilDataBits/8-1:0] s_axil_wstrb,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    output logic [               1:0] s_axil_bresp,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AxilAddrBits-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [               2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    output logic [  AxilDataBits-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,

    output vfw_zone_cfg_t [Zones-1:0]                zone_cfg,
    output vfw_zone_map_t [Ports-1:0]                zone_map,
    output logic                                     fail_open,
    output logic                                     revalidate,
    output vfw_overflow_e                            overflow_policy,
    output logic          [     15:0]                tick_divider,
    output logic          [Ports-1:0][CountBits-1:0] reserve_pages,

    input logic [CountBits-1:0] free_pages,
    input logic                 table_ready,

    output logic        cnt_rd_req,
    output logic        cnt_rd_port,
    output logic [ 4:0] cnt_rd_index,
    input  logic        cnt_rd_valid,
    input  logic [63:0] cnt_rd_data,

    output logic [ 3:0][31:0] hash_key,
    output logic [ 7:0][15:0] timeout,
    output logic [15:0]       evict_idle,
    output logic [15:0]       random_limit,
    output logic [ 5:0]       miss_cap,
    output logic [15:0][15:0] token_rate,
    output logic [15:0][15:0] token_burst,
    output logic              flush,
    input  logic [15:0]       occupancy,
    input  logic              table_empty,

    output logic     loader_reg_valid,
    input  logic     loader_reg_ready,
    output reg_req_t loader_reg_req,
    input  logic     loader_reg_rsp_valid,
    input  reg_rsp_t loader_reg_rsp,

    output logic     rule_cnt_reg_valid,
    input  logic     rule_cnt_reg_ready,
    output reg_req_t rule_cnt_reg_req,
    input  logic     rule_cnt_reg_rsp_valid,
    input  reg_rsp_t rule_cnt_reg_rsp,

    output logic [ 3:0] event_enable,
    input  logic [31:0] event_drops,

    input  logic irq_host_cut,
    input  logic irq_event_drop,
    input  logic irq_counter_half,
    output logic irq
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned StrbBits = AxilDataBits / 8;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  localparam int unsigned PortShift = $clog2(RegCounterPort);
  localparam int unsigned CounterCount = CntHostCut + 1;

  typedef enum logic [2:0] {
    SEL_NONE,
    SEL_COUNTER_LOW,
    SEL_COUNTER_HIGH,
    SEL_LOADER,
    SEL_RULE_CNT
  } vfw_csr_sel_e;

  typedef struct packed {
    vfw_csr_sel_e kind;
    logic         port;
    logic [4:0]   index;
  } vfw_csr_sel_t;

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_DECODE,
    READ_COUNTER,
    READ_WINDOW,
    READ_RESPOND
  } vfw_csr_read_e;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  // Counters and register windows. The register blocks decode their own.
  function automatic vfw_csr_sel_t decode(logic [AxilAddrBits-1:2] addr);
    vfw_csr_sel_t                    sel;
    logic         [AxilAddrBits-1:0] word;
    logic         [AxilAddrBits-1:0] offset;
    logic         [ PortShift-1-3:0] counter;

    word      = {addr, 2'b00};
    offset    = word - RegCounterBase;
    counter   = offset[PortShift-1:3];
    sel       = '0;
    sel.kind  = SEL_NONE;
    sel.port  = offset[PortShift];
    sel.index = 5'(counter);

    if (word >= RegLoaderBase && word <= RegLoaderLast) begin
      sel.kind = SEL_LOADER;
    end else if (word >= RegRuleCntBase && word <= RegRuleCntLast) begin
      sel.kind = SEL_RULE_CNT;
    end else if ((word >= RegCounterBase) && (offset < AxilAddrBits'(Ports * RegCounterPort)) &&
                 (32'(counter) < CounterCount)) begin
      sel.kind = offset[2] ? SEL_COUNTER_HIGH : SEL_COUNTER_LOW;
    end
    return sel;
  endfunction

  // ==========================================================================
  // Write channel
  // ==========================================================================

  logic                            active_q;
  logic                            aw_held_q;
  logic         [AxilAddrBits-1:2] aw_addr_q;
  logic                            w_held_q;
  logic         [AxilDataBits-1:0] w_data_q;
  logic         [    StrbBits-1:0] w_strb_q;
  logic                            bvalid_q;
  logic         [             1:0] bresp_q;
  logic                            write_wait_q;

  logic                            write_fire;
  // Counter fields are decoded for reads only
  /* verilator lint_off UNUSEDSIGNAL */
  vfw_csr_sel_t                    write_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            write_window;
  logic                            write_refused;
  logic                            control_write_hit;
  logic                            lookup_write_hit;
  logic                            lookup_refused;

  // Window accesses
  logic                            window_write_done;
  logic                            window_read_done;
  reg_rsp_t                        window_rsp;
  reg_req_t                        window_write_req;
  reg_req_t                        window_read_req;

  assign s_axil_awready = active_q && !aw_held_q && !bvalid_q && !write_wait_q;
  assign s_axil_wready = active_q && !w_held_q && !bvalid_q && !write_wait_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;

  assign write_fire = aw_held_q && w_held_q && !bvalid_q;
  assign write_sel = decode(aw_addr_q);
  assign write_window = (write_sel.kind == SEL_LOADER) || (write_sel.kind == SEL_RULE_CNT);

  // Counters are read only, and a write of them is answered OKAY
  assign write_refused = ((write_sel.kind == SEL_NONE) && !control_write_hit && !lookup_write_hit)
      || lookup_refused;

  always_comb begin
    window_write_req       = '0;
    window_write_req.write = 1'b1;
    window_write_req.addr  = {aw_addr_q, 2'b00};
    window_write_req.data  = w_data_q;
    window_write_req.strb  = w_strb_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      bvalid_q <= 1'b0;
      bresp_q <= RespOkay;
      write_wait_q <= 1'b0;
    end else begin
      active_q <= 1'b1;

      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr[AxilAddrBits-1:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end

      if (write_fire) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        if (write_window) begin
          write_wait_q <= 1'b1;
        end else begin
          bvalid_q <= 1'b1;
          bresp_q  <= write_refused ? RespSlverr : RespOkay;
        end
      end else if (window_write_done) begin
        write_wait_q <= 1'b0;
        bvalid_q     <= 1'b1;
        bresp_q      <= window_rsp.error ? RespSlverr : RespOkay;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Read channel
  // ==========================================================================

  vfw_csr_read_e                    read_state_q;
  logic          [AxilAddrBits-1:2] ar_addr_q;
  logic          [AxilDataBits-1:0] rdata_q;
  logic          [             1:0] rresp_q;
  logic          [            31:0] snapshot_high_q;

  vfw_csr_sel_t                     read_sel;
  logic                             read_window;
  logic                             read_mapped;
  logic          [AxilDataBits-1:0] read_value;
  logic                             control_read_hit;
  logic          [AxilDataBits-1:0] control_read_value;
  logic                             lookup_read_hit;
  logic          [AxilDataBits-1:0] lookup_read_value;

  assign read_window = (read_sel.kind == SEL_LOADER) || (read_sel.kind == SEL_RULE_CNT);
  assign read_mapped = (read_sel.kind != SEL_NONE) || control_read_hit || lookup_read_hit;

  always_comb begin
    window_read_req      = '0;
    window_read_req.addr = {ar_addr_q, 2'b00};
  end

  assign s_axil_arready = active_q && (read_state_q == READ_IDLE);
  assign s_axil_rvalid = (read_state_q == READ_RESPOND);
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = rresp_q;

  assign read_sel = decode(ar_addr_q);

  always_comb begin
    read_value = '0;
    if (control_read_hit) begin
      read_value = control_read_value;
    end else if (lookup_read_hit) begin
      read_value = lookup_read_value;
    end else if (read_sel.kind == SEL_COUNTER_HIGH) begin
      read_value = snapshot_high_q;
    end
  end

  // Counter fetch
  assign cnt_rd_req   = (read_state_q == READ_DECODE) && (read_sel.kind == SEL_COUNTER_LOW);
  assign cnt_rd_port  = read_sel.port;
  assign cnt_rd_index = read_sel.index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q    <= READ_IDLE;
      ar_addr_q       <= '0;
      rdata_q         <= '0;
      rresp_q         <= RespOkay;
      snapshot_high_q <= '0;
    end else begin
      unique case (read_state_q)
        READ_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            ar_addr_q    <= s_axil_araddr[AxilAddrBits-1:2];
            read_state_q <= READ_DECODE;
          end
        end
        READ_DECODE: begin
          rresp_q <= read_mapped ? RespOkay : RespSlverr;
          if (read_sel.kind == SEL_COUNTER_LOW) begin
            read_state_q <= READ_COUNTER;
          end else if (read_window) begin
            read_state_q <= READ_WINDOW;
          end else begin
            rdata_q      <= read_value;
            read_state_q <= READ_RESPOND;
          end
        end
        READ_COUNTER: begin
          if (cnt_rd_valid) begin
            rdata_q         <= cnt_rd_data[31:0];
            snapshot_high_q <= cnt_rd_data[63:32];
            read_state_q    <= READ_RESPOND;
          end
        end
        READ_WINDOW: begin
          if (window_read_done) begin
            rdata_q      <= window_rsp.data;
            rresp_q      <= window_rsp.error ? RespSlverr : RespOkay;
            read_state_q <= READ_RESPOND;
          end
        end
        READ_RESPOND: begin
          if (s_axil_rready) begin
            read_state_q <= READ_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Mode, zone, buffer and interrupt registers
  // ==========================================================================

  vfw_csr_control #(
      .CFG(CFG)
  ) u_control (
      .clk             (clk),
      .rst_n           (rst_n),
      .write           (write_fire && control_write_hit),
      .write_addr      (aw_addr_q),
      .write_data      (w_data_q),
      .write_strb      (w_strb_q),
      .write_hit       (control_write_hit),
      .read_addr       (ar_addr_q),
      .read_hit        (control_read_hit),
      .read_value      (control_read_value),
      .zone_cfg        (zone_cfg),
      .zone_map        (zone_map),
      .fail_open       (fail_open),
      .revalidate      (revalidate),
      .overflow_policy (overflow_policy),
      .tick_divider    (tick_divider),
      .reserve_pages   (reserve_pages),
      .flush           (flush),
      .free_pages      (free_pages),
      .table_ready     (table_ready),
      .table_empty     (table_empty),
      .irq_host_cut    (irq_host_cut),
      .irq_event_drop  (irq_event_drop),
      .irq_counter_half(irq_counter_half),
      .irq             (irq)
  );

  // ==========================================================================
  // Lookup path and event registers
  // ==========================================================================

  vfw_csr_lookup #(
      .CFG(CFG)
  ) u_lookup (
      .clk          (clk),
      .rst_n        (rst_n),
      .write        (write_fire && lookup_write_hit),
      .write_addr   (aw_addr_q),
      .write_data   (w_data_q),
      .write_strb   (w_strb_q),
      .write_hit    (lookup_write_hit),
      .write_refused(lookup_refused),
      .read_addr    (ar_addr_q),
      .read_hit     (lookup_read_hit),
      .read_value   (lookup_read_value),
      .occupancy    (occupancy),
      .table_empty  (table_empty),
      .event_drops  (event_drops),
      .hash_key     (hash_key),
      .timeout      (timeout),
      .evict_idle   (evict_idle),
      .random_limit (random_limit),
      .miss_cap     (miss_cap),
      .token_rate   (token_rate),
      .token_burst  (token_burst),
      .event_enable (event_enable)
  );

  // ==========================================================================
  // Register windows
  // ==========================================================================

  vfw_csr_window #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_window (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .write_start           (write_fire && write_window),
      .write_target          (write_sel.kind == SEL_RULE_CNT),
      .write_req             (window_write_req),
      .write_done            (window_write_done),
      .read_start            ((read_state_q == READ_DECODE) && read_window),
      .read_target           (read_sel.kind == SEL_RULE_CNT),
      .read_req              (window_read_req),
      .read_done             (window_read_done),
      .done_rsp              (window_rsp),
      .loader_reg_valid      (loader_reg_valid),
      .loader_reg_ready      (loader_reg_ready),
      .loader_reg_req        (loader_reg_req),
      .loader_reg_rsp_valid  (loader_reg_rsp_valid),
      .loader_reg_rsp        (loader_reg_rsp),
      .rule_cnt_reg_valid    (rule_cnt_reg_valid),
      .rule_cnt_reg_ready    (rule_cnt_reg_ready),
      .rule_cnt_reg_req      (rule_cnt_reg_req),
      .rule_cnt_reg_rsp_valid(rule_cnt_reg_rsp_valid),
      .rule_cnt_reg_rsp      (rule_cnt_reg_rsp)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  // A simulation that starts with the reset already low sees no reset edge,
  // so the registers take their reset values only at the first rising edge.
  // The check starts from the second rising edge spent in reset.
  // The start value belongs to this simulation-only counter, not to logic.
  /* verilator lint_off PROCASSINIT */
  int unsigned reset_edges = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk) (!rst_n && reset_edges != 0) |-> !(s_axil_awready ||
                   s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid))
  else $error("AXI4-Lite handshake offered in reset");

  a_bvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed before bready");

  a_rvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("read response dropped or changed before rready");

  a_awvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("master dropped or changed AW before awready");

  a_wvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ))
  else $error("master dropped or changed W before wready");

  a_arvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("master dropped or changed AR before arready");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> !(s_axil_awready || s_axil_wready))
  else $error("second write accepted while a response is pending");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("second read accepted while a response is pending");

  a_counter_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_rd_valid |-> (read_state_q == READ_COUNTER))
  else $error("counter answer without a request");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_awvalid, s_axil_wvalid, s_axil_arvalid, s_axil_bready, s_axil_rready}
  ))
  else $error("AXI4-Lite control signal unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
