// ============================================================================
// tb_gates_reset.sv : control outputs known after reset from X
// ============================================================================

module tb_gates_reset
  import evn_pkg::*;
#(
    parameter int NUM_CHANNELS = 1
);

  // ==========================================================================
  // Clock, reset and run length
  // ==========================================================================
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned reset_cycles;
  int unsigned idle_cycles;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  // ==========================================================================
  // Engine ports
  // ==========================================================================
  logic                                        axil_awready;
  logic                                        axil_wready;
  logic                                        axil_bvalid;
  logic     [             1:0]                 axil_bresp;
  logic                                        axil_arready;
  logic                                        axil_rvalid;
  logic     [ AXIL_DATA_W-1:0]                 axil_rdata;
  logic     [             1:0]                 axil_rresp;

  logic                                        m_awvalid;
  logic     [    AXI_ID_W-1:0]                 m_awid;
  logic     [ HOST_ADDR_W-1:0]                 m_awaddr;
  logic     [             7:0]                 m_awlen;
  logic     [             2:0]                 m_awsize;
  logic     [             1:0]                 m_awburst;
  logic                                        m_wvalid;
  logic     [  AXI_DATA_W-1:0]                 m_wdata;
  logic     [  AXI_STRB_W-1:0]                 m_wstrb;
  logic                                        m_wlast;
  logic                                        m_bready;
  logic                                        m_arvalid;
  logic     [    AXI_ID_W-1:0]                 m_arid;
  logic     [ HOST_ADDR_W-1:0]                 m_araddr;
  logic     [             7:0]                 m_arlen;
  logic     [             2:0]                 m_arsize;
  logic     [             1:0]                 m_arburst;
  logic                                        m_rready;

  logic                                        s_awready;
  logic                                        s_wready;
  logic                                        s_bvalid;
  logic     [    AXI_ID_W-1:0]                 s_bid;
  logic     [             1:0]                 s_bresp;
  logic                                        s_arready;
  logic                                        s_rvalid;
  logic     [    AXI_ID_W-1:0]                 s_rid;
  logic     [  AXI_DATA_W-1:0]                 s_rdata;
  logic     [             1:0]                 s_rresp;
  logic                                        s_rlast;

  logic                                        irq;

  logic     [NUM_CHANNELS-1:0][           1:0] phy_cmd_valid;
  phy_cmd_t [NUM_CHANNELS-1:0][           1:0] phy_cmd;
  logic     [NUM_CHANNELS-1:0]                 phy_wr_valid;
  logic     [NUM_CHANNELS-1:0][    LINE_W-1:0] phy_wr_data;
  logic     [NUM_CHANNELS-1:0][LINE_BYTES-1:0] phy_wr_mask;

  // ==========================================================================
  // Engine with idle inputs
  // ==========================================================================
  // Every valid input is low, every ready input is high and all payload is
  // zero, so nothing but the reset moves the engine.
  // A synthesized netlist has its parameters fixed by its build.
`ifdef EVN_GATES
  `define EVN_GATES_DUT_PARAMS
`else
  `define EVN_GATES_DUT_PARAMS .NUM_CHANNELS(NUM_CHANNELS)
`endif
  evn_top #(`EVN_GATES_DUT_PARAMS) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_axil_awvalid(1'b0),
      .o_s_axil_awready(axil_awready),
      .i_s_axil_awaddr ('0),
      .i_s_axil_wvalid (1'b0),
      .o_s_axil_wready (axil_wready),
      .i_s_axil_wdata  ('0),
      .i_s_axil_wstrb  ('0),
      .o_s_axil_bvalid (axil_bvalid),
      .i_s_axil_bready (1'b1),
      .o_s_axil_bresp  (axil_bresp),
      .i_s_axil_arvalid(1'b0),
      .o_s_axil_arready(axil_arready),
      .i_s_axil_araddr ('0),
      .o_s_axil_rvalid (axil_rvalid),
      .i_s_axil_rready (1'b1),
      .o_s_axil_rdata  (axil_rdata),
      .o_s_axil_rresp  (axil_rresp),
      .o_m_axi_awvalid (m_awvalid),
      .i_m_axi_awready (1'b1),
      .o_m_axi_awid    (m_awid),
      .o_m_axi_awaddr  (m_awaddr),
      .o_m_axi_awlen   (m_awlen),
      .o_m_axi_awsize  (m_awsize),
      .o_m_axi_awburst (m_awburst),
      .o_m_axi_wvalid  (m_wvalid),
      .i_m_axi_wready  (1'b1),
      .o_m_axi_wdata   (m_wdata),
      .o_m_axi_wstrb   (m_wstrb),
      .o_m_axi_wlast   (m_wlast),
      .i_m_axi_bvalid  (1'b0),
      .o_m_axi_bready  (m_bready),
      .i_m_axi_bid     ('0),
      .i_m_axi_bresp   ('0),
      .o_m_axi_arvalid (m_arvalid),
      .i_m_axi_arready (1'b1),
      .o_m_axi_arid    (m_arid),
      .o_m_axi_araddr  (m_araddr),
      .o_m_axi_arlen   (m_arlen),
      .o_m_axi_arsize  (m_arsize),
      .o_m_axi_arburst (m_arburst),
      .i_m_axi_rvalid  (1'b0),
      .o_m_axi_rready  (m_rready),
      .i_m_axi_rid     ('0),
      .i_m_axi_rdata   ('0),
      .i_m_axi_rresp   ('0),
      .i_m_axi_rlast   (1'b0),
      .i_s_axi_awvalid (1'b0),
      .o_s_axi_awready (s_awready),
      .i_s_axi_awid    ('0),
      .i_s_axi_awaddr  ('0),
      .i_s_axi_awlen   ('0),
      .i_s_axi_awsize  ('0),
      .i_s_axi_awburst ('0),
      .i_s_axi_wvalid  (1'b0),
      .o_s_axi_wready  (s_wready),
      .i_s_axi_wdata   ('0),
      .i_s_axi_wstrb   ('0),
      .i_s_axi_wlast   (1'b0),
      .o_s_axi_bvalid  (s_bvalid),
      .i_s_axi_bready  (1'b1),
      .o_s_axi_bid     (s_bid),
      .o_s_axi_bresp   (s_bresp),
      .i_s_axi_arvalid (1'b0),
      .o_s_axi_arready (s_arready),
      .i_s_axi_arid    ('0),
      .i_s_axi_araddr  ('0),
      .i_s_axi_arlen   ('0),
      .i_s_axi_arsize  ('0),
      .i_s_axi_arburst ('0),
      .o_s_axi_rvalid  (s_rvalid),
      .i_s_axi_rready  (1'b1),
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
      .i_phy_rd_valid  ('0),
      .i_phy_rd_tag    ('0),
      .i_phy_rd_data   ('0)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  localparam int CONTROL_COUNT = 16 + 3 * NUM_CHANNELS;

  logic  [CONTROL_COUNT-1:0] control;
  string                     control_name[CONTROL_COUNT];

  assign control = {
    phy_wr_valid,
    phy_cmd_valid,
    irq,
    s_rvalid,
    s_arready,
    s_bvalid,
    s_wready,
    s_awready,
    m_rready,
    m_arvalid,
    m_bready,
    m_wvalid,
    m_awvalid,
    axil_rvalid,
    axil_arready,
    axil_bvalid,
    axil_wready,
    axil_awready
  };

  initial begin
    control_name[0]  = "o_s_axil_awready";
    control_name[1]  = "o_s_axil_wready";
    control_name[2]  = "o_s_axil_bvalid";
    control_name[3]  = "o_s_axil_arready";
    control_name[4]  = "o_s_axil_rvalid";
    control_name[5]  = "o_m_axi_awvalid";
    control_name[6]  = "o_m_axi_wvalid";
    control_name[7]  = "o_m_axi_bready";
    control_name[8]  = "o_m_axi_arvalid";
    control_name[9]  = "o_m_axi_rready";
    control_name[10] = "o_s_axi_awready";
    control_name[11] = "o_s_axi_wready";
    control_name[12] = "o_s_axi_bvalid";
    control_name[13] = "o_s_axi_arready";
    control_name[14] = "o_s_axi_rvalid";
    control_name[15] = "o_irq";
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      control_name[16+2*c]              = $sformatf("o_phy_cmd_valid[%0d][0]", c);
      control_name[17+2*c]              = $sformatf("o_phy_cmd_valid[%0d][1]", c);
      control_name[16+2*NUM_CHANNELS+c] = $sformatf("o_phy_wr_valid[%0d]", c);
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  // Outputs are sampled at the falling edge, half a cycle after the flops
  // that drive them have moved.
  function automatic void check_known(string phase, int unsigned cycle);
    for (int i = 0; i < CONTROL_COUNT; i++) begin
      if ($isunknown(control[i])) begin
        errors++;
        $error("%s cycle %0d: %s is %b", phase, cycle, control_name[i], control[i]);
      end
    end
  endfunction

  function automatic void check_low(int unsigned cycle);
    for (int i = 0; i < CONTROL_COUNT; i++) begin
      if (control[i] === 1'b1) begin
        errors++;
        $error("reset cycle %0d: %s is high", cycle, control_name[i]);
      end
    end
  endfunction

  initial begin
    logic        [CONTROL_COUNT-1:0] seen_high;
    int unsigned                     checked;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 2;
    if (!$value$plusargs("IDLE_CYCLES=%d", idle_cycles)) idle_cycles = 500;
    $display("reset held for %0d rising edges, then %0d idle cycles, %0d control outputs",
             reset_cycles, idle_cycles, CONTROL_COUNT);

    // Reset from the first edge
    rst_n   = 1'b0;
    checked = 0;
    for (int cycle = 1; cycle <= reset_cycles; cycle++) begin
      @(negedge clk);
      check_known("reset", cycle);
      check_low(cycle);
      checked++;
    end
    rst_n = 1'b1;

    // Idle after reset
    seen_high = '0;
    for (int cycle = 1; cycle <= idle_cycles; cycle++) begin
      @(negedge clk);
      check_known("idle", cycle);
      seen_high |= control;
      checked++;
    end

    for (int i = 0; i < CONTROL_COUNT; i++) begin
      if (seen_high[i] === 1'b1) $display("%s was high after reset", control_name[i]);
    end
    $display("%0d samples of %0d control outputs checked, %0d errors", checked, CONTROL_COUNT,
             errors);
    if (errors == 0 && checked == reset_cycles + idle_cycles && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
