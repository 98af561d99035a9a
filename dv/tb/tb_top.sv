// ============================================================================
// tb_top.sv : top-level testbench of the engine
// ============================================================================

module tb_top
  import evn_pkg::*;
  import evn_reg_pkg::*;
  import evn_model_pkg::*;
  import evn_bfm_pkg::*;
#(
    parameter int NUM_CHANNELS = 1,
    parameter int NUM_BANKS    = 16,
    parameter int RQ_DEPTH     = 64,
    parameter int WQ_DEPTH     = 64,
    parameter int ROB_KBYTES   = 32,
    parameter int DIM_LIMIT    = 512
);

  // ==========================================================================
  // Host memory layout
  // ==========================================================================
  localparam longint unsigned RING_ADDR = 64'h0000_0001_0000_0000;
  localparam longint unsigned CQ_ADDR = 64'h0000_0001_0010_0000;
  localparam longint unsigned DATA_ADDR = 64'h0000_0002_0000_0000;
  localparam longint unsigned OUT_ADDR = 64'h0000_0003_0000_0000;
  localparam longint unsigned SPARE_ADDR = 64'h0000_0004_0000_0000;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles;
  string           test_name;
  int unsigned     errors = 0;

  always #1 clk = ~clk;

  // ==========================================================================
  // Engine ports
  // ==========================================================================
  logic                                         axil_awvalid;
  logic                                         axil_awready;
  logic     [  AXIL_ADDR_W-1:0]                 axil_awaddr;
  logic                                         axil_wvalid;
  logic                                         axil_wready;
  logic     [  AXIL_DATA_W-1:0]                 axil_wdata;
  logic     [AXIL_DATA_W/8-1:0]                 axil_wstrb;
  logic                                         axil_bvalid;
  logic                                         axil_bready;
  logic     [              1:0]                 axil_bresp;
  logic                                         axil_arvalid;
  logic                                         axil_arready;
  logic     [  AXIL_ADDR_W-1:0]                 axil_araddr;
  logic                                         axil_rvalid;
  logic                                         axil_rready;
  logic     [  AXIL_DATA_W-1:0]                 axil_rdata;
  logic     [              1:0]                 axil_rresp;

  logic                                         m_awvalid;
  logic                                         m_awready;
  logic     [     AXI_ID_W-1:0]                 m_awid;
  logic     [  HOST_ADDR_W-1:0]                 m_awaddr;
  logic     [              7:0]                 m_awlen;
  logic     [              2:0]                 m_awsize;
  logic     [              1:0]                 m_awburst;
  logic                                         m_wvalid;
  logic                                         m_wready;
  logic     [   AXI_DATA_W-1:0]                 m_wdata;
  logic     [   AXI_STRB_W-1:0]                 m_wstrb;
  logic                                         m_wlast;
  logic                                         m_bvalid;
  logic                                         m_bready;
  logic     [     AXI_ID_W-1:0]                 m_bid;
  logic     [              1:0]                 m_bresp;
  logic                                         m_arvalid;
  logic                                         m_arready;
  logic     [     AXI_ID_W-1:0]                 m_arid;
  logic     [  HOST_ADDR_W-1:0]                 m_araddr;
  logic     [              7:0]                 m_arlen;
  logic     [              2:0]                 m_arsize;
  logic     [              1:0]                 m_arburst;
  logic                                         m_rvalid;
  logic                                         m_rready;
  logic     [     AXI_ID_W-1:0]                 m_rid;
  logic     [   AXI_DATA_W-1:0]                 m_rdata;
  logic     [              1:0]                 m_rresp;
  logic                                         m_rlast;

  logic                                         s_awvalid;
  logic                                         s_awready;
  logic     [     AXI_ID_W-1:0]                 s_awid;
  logic     [   DEV_ADDR_W-1:0]                 s_awaddr;
  logic     [              7:0]                 s_awlen;
  logic     [              2:0]                 s_awsize;
  logic     [              1:0]                 s_awburst;
  logic                                         s_wvalid;
  logic                                         s_wready;
  logic     [   AXI_DATA_W-1:0]                 s_wdata;
  logic     [   AXI_STRB_W-1:0]                 s_wstrb;
  logic                                         s_wlast;
  logic                                         s_bvalid;
  logic                                         s_bready;
  logic     [     AXI_ID_W-1:0]                 s_bid;
  logic     [              1:0]                 s_bresp;
  logic                                         s_arvalid;
  logic                                         s_arready;
  logic     [     AXI_ID_W-1:0]                 s_arid;
  logic     [   DEV_ADDR_W-1:0]                 s_araddr;
  logic     [              7:0]                 s_arlen;
  logic     [              2:0]                 s_arsize;
  logic     [              1:0]                 s_arburst;
  logic                                         s_rvalid;
  logic                                         s_rready;
  logic     [     AXI_ID_W-1:0]                 s_rid;
  logic     [   AXI_DATA_W-1:0]                 s_rdata;
  logic     [              1:0]                 s_rresp;
  logic                                         s_rlast;

  logic                                         irq;

  logic     [ NUM_CHANNELS-1:0][           1:0] phy_cmd_valid;
  phy_cmd_t [ NUM_CHANNELS-1:0][           1:0] phy_cmd;
  logic     [ NUM_CHANNELS-1:0]                 phy_wr_valid;
  logic     [ NUM_CHANNELS-1:0][    LINE_W-1:0] phy_wr_data;
  logic     [ NUM_CHANNELS-1:0][LINE_BYTES-1:0] phy_wr_mask;
  logic     [ NUM_CHANNELS-1:0]                 phy_rd_valid;
  logic     [ NUM_CHANNELS-1:0][ROB_LINE_W-1:0] phy_rd_tag;
  logic     [ NUM_CHANNELS-1:0][    LINE_W-1:0] phy_rd_data;

  // ==========================================================================
  // Engine
  // ==========================================================================
  // A synthesized netlist has its parameters fixed by its build, so the gate
  // run passes the build's values to this testbench instead.
`ifdef EVN_GATES
  `define EVN_TB_DUT_PARAMS
`else
  `define EVN_TB_DUT_PARAMS \
    .NUM_CHANNELS(NUM_CHANNELS), \
    .NUM_BANKS(NUM_BANKS), \
    .RQ_DEPTH(RQ_DEPTH), \
    .WQ_DEPTH(WQ_DEPTH), \
    .ROB_KBYTES(ROB_KBYTES), \
    .DIM_LIMIT(DIM_LIMIT)
`endif
  evn_top #(`EVN_TB_DUT_PARAMS) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_axil_awvalid(axil_awvalid),
      .o_s_axil_awready(axil_awready),
      .i_s_axil_awaddr (axil_awaddr),
      .i_s_axil_wvalid (axil_wvalid),
      .o_s_axil_wready (axil_wready),
      .i_s_axil_wdata  (axil_wdata),
      .i_s_axil_wstrb  (axil_wstrb),
      .o_s_axil_bvalid (axil_bvalid),
      .i_s_axil_bready (axil_bready),
      .o_s_axil_bresp  (axil_bresp),
      .i_s_axil_arvalid(axil_arvalid),
      .o_s_axil_arready(axil_arready),
      .i_s_axil_araddr (axil_araddr),
      .o_s_axil_rvalid (axil_rvalid),
      .i_s_axil_rready (axil_rready),
      .o_s_axil_rdata  (axil_rdata),
      .o_s_axil_rresp  (axil_rresp),
      .o_m_axi_awvalid (m_awvalid),
      .i_m_axi_awready (m_awready),
      .o_m_axi_awid    (m_awid),
      .o_m_axi_awaddr  (m_awaddr),
      .o_m_axi_awlen   (m_awlen),
      .o_m_axi_awsize  (m_awsize),
      .o_m_axi_awburst (m_awburst),
      .o_m_axi_wvalid  (m_wvalid),
      .i_m_axi_wready  (m_wready),
      .o_m_axi_wdata   (m_wdata),
      .o_m_axi_wstrb   (m_wstrb),
      .o_m_axi_wlast   (m_wlast),
      .i_m_axi_bvalid  (m_bvalid),
      .o_m_axi_bready  (m_bready),
      .i_m_axi_bid     (m_bid),
      .i_m_axi_bresp   (m_bresp),
      .o_m_axi_arvalid (m_arvalid),
      .i_m_axi_arready (m_arready),
      .o_m_axi_arid    (m_arid),
      .o_m_axi_araddr  (m_araddr),
      .o_m_axi_arlen   (m_arlen),
      .o_m_axi_arsize  (m_arsize),
      .o_m_axi_arburst (m_arburst),
      .i_m_axi_rvalid  (m_rvalid),
      .o_m_axi_rready  (m_rready),
      .i_m_axi_rid     (m_rid),
      .i_m_axi_rdata   (m_rdata),
      .i_m_axi_rresp   (m_rresp),
      .i_m_axi_rlast   (m_rlast),
      .i_s_axi_awvalid (s_awvalid),
      .o_s_axi_awready (s_awready),
      .i_s_axi_awid    (s_awid),
      .i_s_axi_awaddr  (s_awaddr),
      .i_s_axi_awlen   (s_awlen),
      .i_s_axi_awsize  (s_awsize),
      .i_s_axi_awburst (s_awburst),
      .i_s_axi_wvalid  (s_wvalid),
      .o_s_axi_wready  (s_wready),
      .i_s_axi_wdata   (s_wdata),
      .i_s_axi_wstrb   (s_wstrb),
      .i_s_axi_wlast   (s_wlast),
      .o_s_axi_bvalid  (s_bvalid),
      .i_s_axi_bready  (s_bready),
      .o_s_axi_bid     (s_bid),
      .o_s_axi_bresp   (s_bresp),
      .i_s_axi_arvalid (s_arvalid),
      .o_s_axi_arready (s_arready),
      .i_s_axi_arid    (s_arid),
      .i_s_axi_araddr  (s_araddr),
      .i_s_axi_arlen   (s_arlen),
      .i_s_axi_arsize  (s_arsize),
      .i_s_axi_arburst (s_arburst),
      .o_s_axi_rvalid  (s_rvalid),
      .i_s_axi_rready  (s_rready),
      .o_s_axi_rid     (s_rid),
      .o_s_axi_rdata   (s_rdata),
      .o_s_axi_rresp   (s_rresp),
      .o_s_axi_rlast   (s_rlast),
      .o_irq           (irq),
      .o_phy_cmd_valid (phy_cmd_valid),
      .o_phy_cmd       (phy_cmd),
      .o_phy_wr_valid  (phy_wr_valid),
      .o_phy_wr_data   (phy_wr_data),
      .o_phy_wr_mask   (phy_wr_mask),
      .i_phy_rd_valid  (phy_rd_valid),
      .i_phy_rd_tag    (phy_rd_tag),
      .i_phy_rd_data   (phy_rd_data)
  );

  // ==========================================================================
  // Bus models
  // ==========================================================================
  evn_axil_master #(
      .ADDR_W(AXIL_ADDR_W)
  ) u_axil (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(axil_awvalid),
      .i_awready(axil_awready),
      .o_awaddr (axil_awaddr),
      .o_wvalid (axil_wvalid),
      .i_wready (axil_wready),
      .o_wdata  (axil_wdata),
      .o_wstrb  (axil_wstrb),
      .i_bvalid (axil_bvalid),
      .o_bready (axil_bready),
      .i_bresp  (axil_bresp),
      .o_arvalid(axil_arvalid),
      .i_arready(axil_arready),
      .o_araddr (axil_araddr),
      .i_rvalid (axil_rvalid),
      .o_rready (axil_rready),
      .i_rdata  (axil_rdata),
      .i_rresp  (axil_rresp)
  );

  evn_axi_host_mem #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(HOST_ADDR_W)
  ) u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(m_awvalid),
      .o_awready(m_awready),
      .i_awid   (m_awid),
      .i_awaddr (m_awaddr),
      .i_awlen  (m_awlen),
      .i_awsize (m_awsize),
      .i_awburst(m_awburst),
      .i_wvalid (m_wvalid),
      .o_wready (m_wready),
      .i_wdata  (m_wdata),
      .i_wstrb  (m_wstrb),
      .i_wlast  (m_wlast),
      .o_bvalid (m_bvalid),
      .i_bready (m_bready),
      .o_bid    (m_bid),
      .o_bresp  (m_bresp),
      .i_arvalid(m_arvalid),
      .o_arready(m_arready),
      .i_arid   (m_arid),
      .i_araddr (m_araddr),
      .i_arlen  (m_arlen),
      .i_arsize (m_arsize),
      .i_arburst(m_arburst),
      .o_rvalid (m_rvalid),
      .i_rready (m_rready),
      .o_rid    (m_rid),
      .o_rdata  (m_rdata),
      .o_rresp  (m_rresp),
      .o_rlast  (m_rlast)
  );

  evn_axi_window_master #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(DEV_ADDR_W)
  ) u_win (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awvalid(s_awvalid),
      .i_awready(s_awready),
      .o_awid   (s_awid),
      .o_awaddr (s_awaddr),
      .o_awlen  (s_awlen),
      .o_awsize (s_awsize),
      .o_awburst(s_awburst),
      .o_wvalid (s_wvalid),
      .i_wready (s_wready),
      .o_wdata  (s_wdata),
      .o_wstrb  (s_wstrb),
      .o_wlast  (s_wlast),
      .i_bvalid (s_bvalid),
      .o_bready (s_bready),
      .i_bid    (s_bid),
      .i_bresp  (s_bresp),
      .o_arvalid(s_arvalid),
      .i_arready(s_arready),
      .o_arid   (s_arid),
      .o_araddr (s_araddr),
      .o_arlen  (s_arlen),
      .o_arsize (s_arsize),
      .o_arburst(s_arburst),
      .i_rvalid (s_rvalid),
      .o_rready (s_rready),
      .i_rid    (s_rid),
      .i_rdata  (s_rdata),
      .i_rresp  (s_rresp),
      .i_rlast  (s_rlast)
  );

  // Edges seen in reset; outputs are checked from the second one on, because
  // the first edge is the one that resets the engine's flops.
  int unsigned reset_edges = 0;

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  // ==========================================================================
  // Device models, one per channel
  // ==========================================================================
  int unsigned                             timing_index;
  int unsigned                             timing_value;
  event                                    timing_event;
  longint unsigned                         ddr_busy         [NUM_CHANNELS];
  int unsigned                             ddr_errors       [NUM_CHANNELS];
  longint unsigned                         ddr_reads        [NUM_CHANNELS];
  longint unsigned                         ddr_writes       [NUM_CHANNELS];
  longint unsigned                         ddr_refab        [NUM_CHANNELS];
  longint unsigned                         ddr_refpb        [NUM_CHANNELS];
  longint unsigned                         ddr_sre          [NUM_CHANNELS];
  longint unsigned                         ddr_srx          [NUM_CHANNELS];
  longint unsigned                         ddr_tck          [NUM_CHANNELS];
  longint                                  ddr_mrw_tck      [NUM_CHANNELS];
  int                                      ddr_debt_low     [NUM_CHANNELS];
  int                                      ddr_debt_high    [NUM_CHANNELS];
  longint unsigned                         ddr_bank_refresh [NUM_CHANNELS] [MAX_BANKS];

  // Refresh events at the PHY, kept from the last clear_refresh_events()
  int unsigned                             refab_at_floor   [NUM_CHANNELS];
  int                                      sre_debt         [NUM_CHANNELS];
  bit                                      phy_log_on;
  longint unsigned                         phy_wr_log       [           $];
  longint unsigned                         phy_ref_log      [           $];

  // The engine's flops still hold their old state at the first edge of a
  // reset, so the devices ignore that one edge. From the second edge on the
  // PHY must be quiet, which a_phy_reset_quiet checks.
  logic            [NUM_CHANNELS-1:0][1:0] device_cmd_valid;
  logic            [NUM_CHANNELS-1:0]      device_wr_valid;

  assign device_cmd_valid = (rst_n || reset_edges > 0) ? phy_cmd_valid : '0;
  assign device_wr_valid  = (rst_n || reset_edges > 0) ? phy_wr_valid : '0;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    evn_ddr_model #(
        .NUM_BANKS(NUM_BANKS),
        .CHANNEL  (c)
    ) u_ddr (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_cmd_valid(device_cmd_valid[c]),
        .i_cmd      (phy_cmd[c]),
        .i_wr_valid (device_wr_valid[c]),
        .i_wr_data  (phy_wr_data[c]),
        .i_wr_mask  (phy_wr_mask[c]),
        .o_rd_valid (phy_rd_valid[c]),
        .o_rd_tag   (phy_rd_tag[c]),
        .o_rd_data  (phy_rd_data[c])
    );

    always @(timing_event) u_ddr.set_timing(timing_index, timing_value);

    always @(posedge clk) begin
      ddr_busy[c]    = u_ddr.busy_count;
      ddr_errors[c]  = u_ddr.error_count;
      ddr_reads[c]   = u_ddr.command_count[CMD_RD];
      ddr_writes[c]  = u_ddr.command_count[CMD_WR];
      ddr_refab[c]   = u_ddr.command_count[CMD_REFAB];
      ddr_refpb[c]   = u_ddr.command_count[CMD_REFPB];
      ddr_sre[c]     = u_ddr.command_count[CMD_SRE];
      ddr_srx[c]     = u_ddr.command_count[CMD_SRX];
      ddr_tck[c]     = 2 * u_ddr.cycle;
      ddr_mrw_tck[c] = u_ddr.mrw_time;
      foreach (u_ddr.refresh_count[b]) ddr_bank_refresh[c][b] = u_ddr.refresh_count[b];
      ddr_debt_low[c]  = u_ddr.debt[0];
      ddr_debt_high[c] = u_ddr.debt[0];
      foreach (u_ddr.debt[b]) begin
        if (u_ddr.debt[b] < ddr_debt_low[c]) ddr_debt_low[c] = u_ddr.debt[b];
        if (u_ddr.debt[b] > ddr_debt_high[c]) ddr_debt_high[c] = u_ddr.debt[b];
      end
    end

    // Commands are stable at the falling edge, ahead of the device's update,
    // so the debts seen here are those the command meets.
    always @(negedge clk) begin
      if (rst_n) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (device_cmd_valid[c][slot]) begin
            case (phy_cmd[c][slot].cmd)
              CMD_REFAB: begin
                bit at_floor;
                at_floor = 1'b0;
                foreach (u_ddr.debt[b])
                if (u_ddr.debt[b] <= evn_ddr_pkg::DEBT_FLOOR) at_floor = 1'b1;
                if (u_ddr.lag_armed && at_floor) refab_at_floor[c]++;
                if (phy_log_on && c == 0) phy_ref_log.push_back(cycle);
              end
              CMD_REFPB: if (phy_log_on && c == 0) phy_ref_log.push_back(cycle);
              CMD_WR:    if (phy_log_on && c == 0) phy_wr_log.push_back(cycle);
              CMD_SRE: begin
                foreach (u_ddr.debt[b]) if (u_ddr.debt[b] > sre_debt[c]) sre_debt[c] = u_ddr.debt[b];
              end
              default: ;
            endcase
          end
        end
      end
    end
  end

  function automatic void clear_refresh_events();
    foreach (refab_at_floor[c]) begin
      refab_at_floor[c] = 0;
      sre_debt[c]       = evn_ddr_pkg::DEBT_FLOOR;
    end
    phy_wr_log.delete();
    phy_ref_log.delete();
  endfunction

  // ==========================================================================
  // Checks on the engine's own outputs
  // ==========================================================================
  logic int_enable_shadow;

  a_phy_reset_quiet :
  assert property (@(posedge clk)
    reset_edges > 0 && !rst_n |-> phy_cmd_valid == '0 && phy_wr_valid == '0)
  else begin
    errors++;
    $error("PHY command or write data valid during reset");
  end

  a_irq_masked :
  assert property (@(posedge clk) disable iff (!rst_n) !int_enable_shadow |-> !irq)
  else begin
    errors++;
    $error("interrupt raised with INT_ENABLE clear");
  end

  a_irq_reset :
  assert property (@(posedge clk) reset_edges > 0 && !rst_n |-> !irq)
  else begin
    errors++;
    $error("interrupt high during reset");
  end

  `include "tb_env.sv"
  `include "tb_tests.sv"
  `include "tb_tests_power.sv"
  `include "tb_tests_random.sv"
  `include "tb_tests_perf.sv"
  `include "tb_tests_gaps.sv"
  `include "tb_tests_drain.sv"
  `include "tb_tests_exit.sv"
  `include "tb_tests_deadline.sv"
  `include "tb_tests_review.sv"
  `include "tb_tests_entry.sv"
  `include "tb_tests_ecc.sv"
  `include "tb_tests_ecc_policy.sv"
  `include "tb_tests_fence.sv"
  `include "tb_tests_regs.sv"
  `include "tb_cover.sv"

  // ==========================================================================
  // Per-channel probes of the random and performance tests
  // ==========================================================================
  // Generate loops are kept in the module, so every included file parses
  // on its own for the formatter.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_random_ddr
    always @(phy_latency_event) begin
      g_chan[c].u_ddr.extra_latency_min = phy_latency_min;
      g_chan[c].u_ddr.extra_latency_max = phy_latency_max;
    end

    always @(posedge clk) begin
      ddr_returns_owed[c] = g_chan[c].u_ddr.read_queue.size();
      ddr_early_commands[c] = g_chan[c].u_ddr.command_count[CMD_ACT] +
                              g_chan[c].u_ddr.command_count[CMD_RD] +
                              g_chan[c].u_ddr.command_count[CMD_WR] +
                              g_chan[c].u_ddr.command_count[CMD_REFAB] +
                              g_chan[c].u_ddr.command_count[CMD_REFPB];
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_perf
    always @(negedge clk) begin
      phy_settled[c]        = phy_bursts[c];
      phy_settled_writes[c] = phy_writes[c];
      device_busy[c]        = g_chan[c].u_ddr.busy_count;
      if (!rst_n) begin
        phy_bursts[c] = 0;
        phy_writes[c] = 0;
      end else begin
        for (int slot = 0; slot < 2; slot++) begin
          if (phy_cmd_valid[c][slot] && phy_cmd[c][slot].cmd inside {CMD_RD, CMD_WR}) begin
            phy_bursts[c]++;
            if (phy_cmd[c][slot].cmd == CMD_WR) phy_writes[c]++;
          end
        end
      end
    end

    always @(posedge clk) begin
      while (backdoor_q[c].size() > 0) begin
        backdoor_line_t line;
        line = backdoor_q[c].pop_front();
        g_chan[c].u_ddr.poke(line.bg, line.ba, line.row, line.col, line.data);
      end
    end
  end

  // ==========================================================================
  // Stored bit flips
  // ==========================================================================
  // The burst must hold the reference model's bytes once flipped, which
  // also checks the address map used to place the flip.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_flip
    always @(posedge clk) begin
      while (flip_q[c].size() > 0) begin
        flip_line_t              line;
        logic       [LINE_W-1:0] stored;
        logic       [LINE_W-1:0] expected;
        line   = flip_q[c].pop_front();
        stored = g_chan[c].u_ddr.peek(line.bg, line.ba, line.row, line.col);
        for (int i = 0; i < LINE_BYTES; i++) expected[8*i+:8] = evn_model_dev_read8(line.addr + i);
        if ((stored ^ line.bits) !== expected) begin
          fail($sformatf(
               "flip at 0x%0h: channel %0d holds 0x%0h, the model 0x%0h",
               line.addr,
               c,
               stored,
               expected ^ line.bits
               ));
        end
        g_chan[c].u_ddr.flip(line.bg, line.ba, line.row, line.col, line.bits);
      end
    end
  end

  // The gap tests' probes read the channel ports, which a netlist renames
`ifndef EVN_GATES
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_gap_probe
    always @(posedge clk) begin
      for (int b = 0; b < MAX_BANKS; b++) begin
        gap_device_max[c][b] = (b < NUM_BANKS) ? g_chan[c].u_ddr.max_debt[b] : 0;
      end
      if (rst_n && gap_work_mark[c] != 0 && cycle >= gap_work_mark[c] && gap_first_work[c] == 0 &&
          (u_dut.g_channel[c].u_channel.i_rd_valid === 1'b1 ||
           u_dut.g_channel[c].u_channel.i_wr_valid === 1'b1)) begin
        gap_first_work[c] = cycle;
      end
    end

    always @(negedge clk) begin
      if (rst_n && gap_first_work[c] != 0 && gap_first_write[c] == 0) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (device_cmd_valid[c][slot] && phy_cmd[c][slot].cmd == CMD_WR)
            gap_first_write[c] = cycle;
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Cycle count and watchdog
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $display(
          "at the watchdog: %0d of %0d jobs checked, host bursts %0d read and %0d written, %0d window writes open",
          jobs_checked, jobs.size(), u_host.read_bursts, u_host.write_bursts,
          u_win.writes_posted - u_win.writes_done);
      $display(
          "host memory: %0d reads and %0d writes unanswered, %0d write beats waiting for an address",
          u_host.reads_outstanding, u_host.writes_outstanding, u_host.w_data_q.size());
      if (jobs_checked < jobs.size()) report_stuck_job(jobs[jobs_checked]);
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Test selection
  // ==========================================================================
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    int_enable_shadow = 1'b0;
    $display("test %s: %0d channels, %0d banks, queues %0d/%0d, reorder buffer %0d KB", test_name,
             NUM_CHANNELS, NUM_BANKS, RQ_DEPTH, WQ_DEPTH, ROB_KBYTES);
  end

  // A build for some tests only defines TB_SOME_TESTS and TB_TEST_ with the
  // name of each, and TB_TEST_others for a test without a process of its
  // own. The processes of the other tests are left out of that build.
`ifndef TB_SOME_TESTS
  `define TB_TEST_smoke
  `define TB_TEST_empty
  `define TB_TEST_longbag
  `define TB_TEST_backpressure
  `define TB_TEST_errors
  `define TB_TEST_reset
  `define TB_TEST_fence
  `define TB_TEST_nine_row
  `define TB_TEST_bag_error
  `define TB_TEST_host_abort
  `define TB_TEST_utilization
  `define TB_TEST_refresh_tight
  `define TB_TEST_refresh_per_bank
  `define TB_TEST_drain_force
  `define TB_TEST_fallback_floor
  `define TB_TEST_self_refresh
  `define TB_TEST_refresh_ratio
  `define TB_TEST_refresh_rate
  `define TB_TEST_hist
  `define TB_TEST_hist_wrap
  `define TB_TEST_power_down
  `define TB_TEST_sr_owed
  `define TB_TEST_sr_short
  `define TB_TEST_reset_all
  `define TB_TEST_random
  `define TB_TEST_perf
  `define TB_TEST_round_owed
  `define TB_TEST_sr_idle
  `define TB_TEST_pde_refpb
  `define TB_TEST_owed_max
  `define TB_TEST_reset_quiet
  `define TB_TEST_srx_job
  `define TB_TEST_srx_limit
  `define TB_TEST_sr_idle_owed
  `define TB_TEST_drain_aged
  `define TB_TEST_drain_rate
  `define TB_TEST_race_old
  `define TB_TEST_entry_window
  `define TB_TEST_low_limits
  `define TB_TEST_ecc_single_bit
  `define TB_TEST_ecc_double_bit
  `define TB_TEST_ecc_unused_bytes
  `define TB_TEST_ecc_mixed_tables
  `define TB_TEST_ecc_dims
  `define TB_TEST_ecc_long_bag
  `define TB_TEST_ecc_reset
  `define TB_TEST_ecc_policy_inflight
  `define TB_TEST_ecc_first_error
  `define TB_TEST_ecc_race
  `define TB_TEST_ecc_wait_worst
  `define TB_TEST_fence_order
  `define TB_TEST_reg_fields
  `define TB_TEST_others
`endif

  // Each test runs in a process of its own. With every test in one process
  // and its tasks inlined, Verilator built one function of some 50 MB that
  // its optimizer and the C++ compiler could not take in reasonable time.
  function automatic string selected_test();
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    return name;
  endfunction

`ifdef TB_TEST_smoke
  initial
    if (selected_test() == "smoke") begin
      test_smoke();
      finish_test();
    end
`endif

`ifdef TB_TEST_empty
  initial
    if (selected_test() == "empty") begin
      test_empty();
      finish_test();
    end
`endif

`ifdef TB_TEST_longbag
  initial
    if (selected_test() == "longbag") begin
      test_long_bag();
      finish_test();
    end
`endif

`ifdef TB_TEST_backpressure
  initial
    if (selected_test() == "backpressure") begin
      test_backpressure();
      finish_test();
    end
`endif

`ifdef TB_TEST_errors
  initial
    if (selected_test() == "errors") begin
      test_errors();
      finish_test();
    end
`endif

`ifdef TB_TEST_reset
  initial
    if (selected_test() == "reset") begin
      test_reset();
      finish_test();
    end
`endif

`ifdef TB_TEST_fence
  initial
    if (selected_test() == "fence") begin
      test_fence();
      finish_test();
    end
`endif

`ifdef TB_TEST_nine_row
  initial
    if (selected_test() == "nine_row") begin
      test_nine_row();
      finish_test();
    end
`endif

`ifdef TB_TEST_bag_error
  initial
    if (selected_test() == "bag_error") begin
      test_bag_error();
      finish_test();
    end
`endif

`ifdef TB_TEST_host_abort
  initial
    if (selected_test() == "host_abort") begin
      test_host_abort();
      finish_test();
    end
`endif

`ifdef TB_TEST_utilization
  initial
    if (selected_test() == "utilization") begin
      test_utilization();
      finish_test();
    end
`endif

`ifdef TB_TEST_refresh_tight
  initial
    if (selected_test() == "refresh_tight") begin
      test_refresh_tight();
      finish_test();
    end
`endif

`ifdef TB_TEST_refresh_per_bank
  initial
    if (selected_test() == "refresh_per_bank") begin
      test_refresh_per_bank();
      finish_test();
    end
`endif

`ifdef TB_TEST_drain_force
  initial
    if (selected_test() == "drain_force") begin
      test_drain_force();
      finish_test();
    end
`endif

`ifdef TB_TEST_fallback_floor
  initial
    if (selected_test() == "fallback_floor") begin
      test_fallback_floor();
      finish_test();
    end
`endif

`ifdef TB_TEST_self_refresh
  initial
    if (selected_test() == "self_refresh") begin
      test_self_refresh();
      finish_test();
    end
`endif

`ifdef TB_TEST_refresh_ratio
  initial
    if (selected_test() == "refresh_ratio") begin
      test_refresh_ratio();
      finish_test();
    end
`endif

`ifdef TB_TEST_refresh_rate
  initial
    if (selected_test() == "refresh_rate") begin
      test_refresh_rate();
      finish_test();
    end
`endif

`ifdef TB_TEST_hist
  initial
    if (selected_test() == "hist") begin
      test_hist();
      finish_test();
    end
`endif

`ifdef TB_TEST_hist_wrap
  initial
    if (selected_test() == "hist_wrap") begin
      test_hist_wrap();
      finish_test();
    end
`endif

`ifdef TB_TEST_power_down
  initial
    if (selected_test() == "power_down") begin
      test_power_down();
      finish_test();
    end
`endif

`ifdef TB_TEST_sr_owed
  initial
    if (selected_test() == "sr_owed") begin
      test_sr_owed();
      finish_test();
    end
`endif

`ifdef TB_TEST_sr_short
  initial
    if (selected_test() == "sr_short") begin
      test_sr_short();
      finish_test();
    end
`endif

`ifdef TB_TEST_reset_all
  initial
    if (selected_test() == "reset_all") begin
      test_reset_all();
      finish_test();
    end
`endif

`ifdef TB_TEST_random
  initial
    if (selected_test() == "random") begin
      test_random();
      finish_test();
    end
`endif

`ifdef TB_TEST_perf
  initial
    if (selected_test() == "perf") begin
      test_perf();
      finish_test();
    end
`endif

`ifdef TB_TEST_round_owed
  initial
    if (selected_test() == "round_owed") begin
      test_round_owed();
      finish_test();
    end
`endif

`ifdef TB_TEST_sr_idle
  initial
    if (selected_test() == "sr_idle") begin
      test_sr_idle();
      finish_test();
    end
`endif

`ifdef TB_TEST_pde_refpb
  initial
    if (selected_test() == "pde_refpb") begin
      test_pde_refpb();
      finish_test();
    end
`endif

`ifdef TB_TEST_owed_max
  initial
    if (selected_test() == "owed_max") begin
      test_owed_max();
      finish_test();
    end
`endif

`ifdef TB_TEST_reset_quiet
  initial
    if (selected_test() == "reset_quiet") begin
      test_reset_quiet();
      finish_test();
    end
`endif

`ifdef TB_TEST_srx_job
  initial
    if (selected_test() == "srx_job") begin
      test_srx_job();
      finish_test();
    end
`endif

`ifdef TB_TEST_srx_limit
  initial
    if (selected_test() == "srx_limit") begin
      test_srx_limit();
      finish_test();
    end
`endif

`ifdef TB_TEST_sr_idle_owed
  initial
    if (selected_test() == "sr_idle_owed") begin
      test_sr_idle_owed();
      finish_test();
    end
`endif

`ifdef TB_TEST_drain_aged
  initial
    if (selected_test() == "drain_aged") begin
      test_drain_aged();
      finish_test();
    end
`endif

`ifdef TB_TEST_drain_rate
  initial
    if (selected_test() == "drain_rate") begin
      test_drain_rate();
      finish_test();
    end
`endif

`ifdef TB_TEST_race_old
  initial
    if (selected_test() == "race_old") begin
      test_race_old();
      finish_test();
    end
`endif

`ifdef TB_TEST_entry_window
  initial
    if (selected_test() == "entry_window") begin
      test_entry_window();
      finish_test();
    end
`endif

`ifdef TB_TEST_low_limits
  initial
    if (selected_test() == "low_limits") begin
      test_low_limits();
      finish_test();
    end
`endif

`ifdef TB_TEST_ecc_single_bit
  initial
    if (selected_test() == "ecc_single_bit") begin
      test_ecc_single_bit();
      finish_test();
    end
`endif
`ifdef TB_TEST_ecc_double_bit
  initial
    if (selected_test() == "ecc_double_bit") begin
      test_ecc_double_bit();
      finish_test();
    end
`endif
`ifdef TB_TEST_ecc_unused_bytes
  initial
    if (selected_test() == "ecc_unused_bytes") begin
      test_ecc_unused_bytes();
      finish_test();
    end
`endif
`ifdef TB_TEST_ecc_mixed_tables
  initial
    if (selected_test() == "ecc_mixed_tables") begin
      test_ecc_mixed_tables();
      finish_test();
    end
`endif
`ifdef TB_TEST_ecc_dims
  initial
    if (selected_test() == "ecc_dims") begin
      test_ecc_dims();
      finish_test();
    end
`endif
`ifdef TB_TEST_ecc_long_bag
  initial
    if (selected_test() == "ecc_long_bag") begin
      test_ecc_long_bag();
      finish_test();
    end
`endif
`ifdef TB_TEST_ecc_reset
  initial
    if (selected_test() == "ecc_reset") begin
      test_ecc_reset();
      finish_test();
    end
`endif
`ifdef TB_TEST_ecc_policy_inflight
  initial
    if (selected_test() == "ecc_policy_inflight") begin
      test_ecc_policy_inflight();
      finish_test();
    end
`endif
`ifdef TB_TEST_ecc_first_error
  initial
    if (selected_test() == "ecc_first_error") begin
      test_ecc_first_error();
      finish_test();
    end
`endif
`ifdef TB_TEST_ecc_race
  initial
    if (selected_test() == "ecc_race") begin
      test_ecc_race();
      finish_test();
    end
`endif
`ifdef TB_TEST_ecc_wait_worst
  initial
    if (selected_test() == "ecc_wait_worst") begin
      test_ecc_wait_worst();
      finish_test();
    end
`endif
`ifdef TB_TEST_fence_order
  initial
    if (selected_test() == "fence_order") begin
      test_fence_order();
      finish_test();
    end
`endif
`ifdef TB_TEST_reg_fields
  initial
    if (selected_test() == "reg_fields") begin
      test_reg_fields();
      finish_test();
    end
`endif
`ifdef TB_TEST_others
  initial
    if (!(selected_test() inside {
      "smoke",
      "empty",
      "longbag",
      "backpressure",
      "errors",
      "reset",
      "fence",
      "nine_row",
      "bag_error",
      "host_abort",
      "utilization",
      "refresh_tight",
      "refresh_per_bank",
      "drain_force",
      "fallback_floor",
      "self_refresh",
      "refresh_ratio",
      "refresh_rate",
      "hist",
      "hist_wrap",
      "power_down",
      "sr_owed",
      "sr_short",
      "reset_all",
      "random",
      "perf",
      "round_owed",
      "sr_idle",
      "pde_refpb",
      "owed_max",
      "reset_quiet",
      "srx_job",
      "srx_limit",
      "sr_idle_owed",
      "drain_aged",
      "drain_rate",
      "race_old",
      "entry_window",
      "low_limits",
      "ecc_single_bit",
      "ecc_double_bit",
      "ecc_unused_bytes",
      "ecc_mixed_tables",
      "ecc_dims",
      "ecc_long_bag",
      "ecc_reset",
      "ecc_policy_inflight",
      "ecc_first_error",
      "ecc_race",
      "ecc_wait_worst",
      "fence_order",
      "reg_fields"
  })) begin
      run_review_test(selected_test());
      finish_test();
    end
`endif

endmodule
