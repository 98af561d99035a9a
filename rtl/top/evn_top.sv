// ============================================================================
// evn_top.sv : embedding gather and pooling engine top level
// ============================================================================

module evn_top
  import evn_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int NUM_BANKS    = 16,
    parameter int RQ_DEPTH     = 64,
    parameter int WQ_DEPTH     = 64,
    parameter int ROB_KBYTES   = 32,
    parameter int DIM_LIMIT    = 512
) (
    input logic i_clk,
    input logic i_rst_n,

    // ==========================================================================
    // AXI4-Lite register slave
    // ==========================================================================
    input  logic                     i_s_axil_awvalid,
    output logic                     o_s_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic                     i_s_axil_wvalid,
    output logic                     o_s_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
    output logic                     o_s_axil_bvalid,
    input  logic                     i_s_axil_bready,
    output logic [              1:0] o_s_axil_bresp,
    input  logic                     i_s_axil_arvalid,
    output logic                     o_s_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_s_axil_araddr,
    output logic                     o_s_axil_rvalid,
    input  logic                     i_s_axil_rready,
    output logic [  AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [              1:0] o_s_axil_rresp,

    // ==========================================================================
    // AXI4 host master
    // ==========================================================================
    output logic                   o_m_axi_awvalid,
    input  logic                   i_m_axi_awready,
    output logic [   AXI_ID_W-1:0] o_m_axi_awid,
    output logic [HOST_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [            7:0] o_m_axi_awlen,
    output logic [            2:0] o_m_axi_awsize,
    output logic [            1:0] o_m_axi_awburst,
    output logic                   o_m_axi_wvalid,
    input  logic                   i_m_axi_wready,
    output logic [ AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                   o_m_axi_wlast,
    input  logic                   i_m_axi_bvalid,
    output logic                   o_m_axi_bready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [            1:0] i_m_axi_bresp,
    output logic                   o_m_axi_arvalid,
    input  logic                   i_m_axi_arready,
    output logic [   AXI_ID_W-1:0] o_m_axi_arid,
    output logic [HOST_ADDR_W-1:0] o_m_axi_araddr,
    output logic [            7:0] o_m_axi_arlen,
    output logic [            2:0] o_m_axi_arsize,
    output logic [            1:0] o_m_axi_arburst,
    input  logic                   i_m_axi_rvalid,
    output logic                   o_m_axi_rready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [            1:0] i_m_axi_rresp,
    input  logic                   i_m_axi_rlast,

    // ==========================================================================
    // AXI4 table load window
    // ==========================================================================
    input  logic                  i_s_axi_awvalid,
    output logic                  o_s_axi_awready,
    input  logic [  AXI_ID_W-1:0] i_s_axi_awid,
    input  logic [DEV_ADDR_W-1:0] i_s_axi_awaddr,
    input  logic [           7:0] i_s_axi_awlen,
    input  logic [           2:0] i_s_axi_awsize,
    input  logic [           1:0] i_s_axi_awburst,
    input  logic                  i_s_axi_wvalid,
    output logic                  o_s_axi_wready,
    input  logic [AXI_DATA_W-1:0] i_s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] i_s_axi_wstrb,
    input  logic                  i_s_axi_wlast,
    output logic                  o_s_axi_bvalid,
    input  logic                  i_s_axi_bready,
    output logic [  AXI_ID_W-1:0] o_s_axi_bid,
    output logic [           1:0] o_s_axi_bresp,
    input  logic                  i_s_axi_arvalid,
    output logic                  o_s_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_s_axi_arid,
    input  logic [DEV_ADDR_W-1:0] i_s_axi_araddr,
    input  logic [           7:0] i_s_axi_arlen,
    input  logic [           2:0] i_s_axi_arsize,
    input  logic [           1:0] i_s_axi_arburst,
    output logic                  o_s_axi_rvalid,
    input  logic                  i_s_axi_rready,
    output logic [  AXI_ID_W-1:0] o_s_axi_rid,
    output logic [AXI_DATA_W-1:0] o_s_axi_rdata,
    output logic [           1:0] o_s_axi_rresp,
    output logic                  o_s_axi_rlast,

    // ==========================================================================
    // Interrupt
    // ==========================================================================
    output logic o_irq,

    // ==========================================================================
    // Decoded PHY, one set per channel
    // ==========================================================================
    output logic     [NUM_CHANNELS-1:0][           1:0] o_phy_cmd_valid,
    output phy_cmd_t [NUM_CHANNELS-1:0][           1:0] o_phy_cmd,
    output logic     [NUM_CHANNELS-1:0]                 o_phy_wr_valid,
    output logic     [NUM_CHANNELS-1:0][    LINE_W-1:0] o_phy_wr_data,
    output logic     [NUM_CHANNELS-1:0][LINE_BYTES-1:0] o_phy_wr_mask,
    input  logic     [NUM_CHANNELS-1:0]                 i_phy_rd_valid,
    input  logic     [NUM_CHANNELS-1:0][ROB_LINE_W-1:0] i_phy_rd_tag,
    input  logic     [NUM_CHANNELS-1:0][    LINE_W-1:0] i_phy_rd_data
);

  localparam int ROB_LINES = ROB_KBYTES * 1024 / LINE_BYTES;

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  chan_cfg_t                                      chan_cfg;
  amap_cfg_t                                      amap_cfg;
  logic                                           init_start;
  logic         [NUM_CHANNELS-1:0]                init_done;

  logic                                           job_valid;
  job_t                                           job;

  logic         [             1:0]                tok_valid;
  token_t       [             1:0]                tok;
  logic                                           tok_ready;

  logic         [             1:0]                ord_valid;
  order_t       [             1:0]                ord;
  logic         [             2:0]                ord_free;
  logic         [NUM_CHANNELS-1:0][          2:0] line_free;

  logic         [NUM_CHANNELS-1:0]                rd_valid;
  rd_piece_t    [NUM_CHANNELS-1:0]                rd_piece;
  logic         [NUM_CHANNELS-1:0]                rd_credit;
  logic         [NUM_CHANNELS-1:0]                fence_wait;

  logic         [NUM_CHANNELS-1:0]                wr_valid;
  wr_burst_t    [NUM_CHANNELS-1:0]                wr_burst;
  logic         [NUM_CHANNELS-1:0]                wr_credit;
  logic         [NUM_CHANNELS-1:0][COUNTER_W-1:0] wr_enq_count;
  logic         [NUM_CHANNELS-1:0][COUNTER_W-1:0] wr_retired;

  logic         [NUM_CHANNELS-1:0]                rob_wr_valid;
  rob_wr_t      [NUM_CHANNELS-1:0]                rob_wr;

  logic         [   ROB_PORTS-1:0]                rob_rel_valid;
  rob_rel_t     [   ROB_PORTS-1:0]                rob_rel;
  logic                                           rob_rel_ready;

  logic         [   ROB_PORTS-1:0]                rel_valid;
  rel_t         [   ROB_PORTS-1:0]                rel;
  logic                                           rel_ready;

  logic                                           ecc_stop_valid;
  logic         [      SLOT_W-1:0]                ecc_stop_slot;
  ecc_sum_t     [   JOB_SLOTS-1:0]                ecc_sum;
  logic         [             4:0]                ecc_corrected;
  logic         [             2:0]                ecc_uncorrected;

  logic                                           vec_valid;
  vec_beat_t                                      vec;
  logic                                           vec_ready;

  chan_events_t [NUM_CHANNELS-1:0]                chan_events;

  // ==========================================================================
  // Host side: registers, fetch, output writer, counters
  // ==========================================================================
  evn_host #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS   (NUM_BANKS),
      .RQ_DEPTH    (RQ_DEPTH),
      .ROB_KBYTES  (ROB_KBYTES),
      .DIM_LIMIT   (DIM_LIMIT)
  ) u_host (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s_axil_awvalid (i_s_axil_awvalid),
      .o_s_axil_awready (o_s_axil_awready),
      .i_s_axil_awaddr  (i_s_axil_awaddr),
      .i_s_axil_wvalid  (i_s_axil_wvalid),
      .o_s_axil_wready  (o_s_axil_wready),
      .i_s_axil_wdata   (i_s_axil_wdata),
      .i_s_axil_wstrb   (i_s_axil_wstrb),
      .o_s_axil_bvalid  (o_s_axil_bvalid),
      .i_s_axil_bready  (i_s_axil_bready),
      .o_s_axil_bresp   (o_s_axil_bresp),
      .i_s_axil_arvalid (i_s_axil_arvalid),
      .o_s_axil_arready (o_s_axil_arready),
      .i_s_axil_araddr  (i_s_axil_araddr),
      .o_s_axil_rvalid  (o_s_axil_rvalid),
      .i_s_axil_rready  (i_s_axil_rready),
      .o_s_axil_rdata   (o_s_axil_rdata),
      .o_s_axil_rresp   (o_s_axil_rresp),
      .o_m_axi_awvalid  (o_m_axi_awvalid),
      .i_m_axi_awready  (i_m_axi_awready),
      .o_m_axi_awid     (o_m_axi_awid),
      .o_m_axi_awaddr   (o_m_axi_awaddr),
      .o_m_axi_awlen    (o_m_axi_awlen),
      .o_m_axi_awsize   (o_m_axi_awsize),
      .o_m_axi_awburst  (o_m_axi_awburst),
      .o_m_axi_wvalid   (o_m_axi_wvalid),
      .i_m_axi_wready   (i_m_axi_wready),
      .o_m_axi_wdata    (o_m_axi_wdata),
      .o_m_axi_wstrb    (o_m_axi_wstrb),
      .o_m_axi_wlast    (o_m_axi_wlast),
      .i_m_axi_bvalid   (i_m_axi_bvalid),
      .o_m_axi_bready   (o_m_axi_bready),
      .i_m_axi_bid      (i_m_axi_bid),
      .i_m_axi_bresp    (i_m_axi_bresp),
      .o_m_axi_arvalid  (o_m_axi_arvalid),
      .i_m_axi_arready  (i_m_axi_arready),
      .o_m_axi_arid     (o_m_axi_arid),
      .o_m_axi_araddr   (o_m_axi_araddr),
      .o_m_axi_arlen    (o_m_axi_arlen),
      .o_m_axi_arsize   (o_m_axi_arsize),
      .o_m_axi_arburst  (o_m_axi_arburst),
      .i_m_axi_rvalid   (i_m_axi_rvalid),
      .o_m_axi_rready   (o_m_axi_rready),
      .i_m_axi_rid      (i_m_axi_rid),
      .i_m_axi_rdata    (i_m_axi_rdata),
      .i_m_axi_rresp    (i_m_axi_rresp),
      .i_m_axi_rlast    (i_m_axi_rlast),
      .o_irq            (o_irq),
      .o_chan_cfg       (chan_cfg),
      .o_amap_cfg       (amap_cfg),
      .o_init_start     (init_start),
      .i_init_done      (init_done),
      .o_job_valid      (job_valid),
      .o_job            (job),
      .o_tok_valid      (tok_valid),
      .o_tok            (tok),
      .i_tok_ready      (tok_ready),
      .i_vec_valid      (vec_valid),
      .i_vec            (vec),
      .o_vec_ready      (vec_ready),
      .i_ecc_stop_valid (ecc_stop_valid),
      .i_ecc_stop_slot  (ecc_stop_slot),
      .i_ecc_sum        (ecc_sum),
      .i_ecc_corrected  (ecc_corrected),
      .i_ecc_uncorrected(ecc_uncorrected),
      .i_chan_events    (chan_events)
  );

  // ==========================================================================
  // Address map and splitter
  // ==========================================================================
  evn_amap #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS   (NUM_BANKS),
      .RQ_DEPTH    (RQ_DEPTH),
      .ROB_LINES   (ROB_LINES)
  ) u_amap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (amap_cfg),
      .i_job_valid   (job_valid),
      .i_job         (job),
      .i_tok_valid   (tok_valid),
      .i_tok         (tok),
      .o_tok_ready   (tok_ready),
      .o_ord_valid   (ord_valid),
      .o_ord         (ord),
      .i_ord_free    (ord_free),
      .i_line_free   (line_free),
      .o_rd_valid    (rd_valid),
      .o_rd          (rd_piece),
      .i_rd_credit   (rd_credit),
      .o_fence_wait  (fence_wait),
      .i_wr_enq_count(wr_enq_count),
      .i_wr_retired  (wr_retired)
  );

  // ==========================================================================
  // Table load window
  // ==========================================================================
  evn_load #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS   (NUM_BANKS),
      .WQ_DEPTH    (WQ_DEPTH)
  ) u_load (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (amap_cfg),
      .i_init_done    (&init_done),
      .i_s_axi_awvalid(i_s_axi_awvalid),
      .o_s_axi_awready(o_s_axi_awready),
      .i_s_axi_awid   (i_s_axi_awid),
      .i_s_axi_awaddr (i_s_axi_awaddr),
      .i_s_axi_awlen  (i_s_axi_awlen),
      .i_s_axi_awsize (i_s_axi_awsize),
      .i_s_axi_awburst(i_s_axi_awburst),
      .i_s_axi_wvalid (i_s_axi_wvalid),
      .o_s_axi_wready (o_s_axi_wready),
      .i_s_axi_wdata  (i_s_axi_wdata),
      .i_s_axi_wstrb  (i_s_axi_wstrb),
      .i_s_axi_wlast  (i_s_axi_wlast),
      .o_s_axi_bvalid (o_s_axi_bvalid),
      .i_s_axi_bready (i_s_axi_bready),
      .o_s_axi_bid    (o_s_axi_bid),
      .o_s_axi_bresp  (o_s_axi_bresp),
      .i_s_axi_arvalid(i_s_axi_arvalid),
      .o_s_axi_arready(o_s_axi_arready),
      .i_s_axi_arid   (i_s_axi_arid),
      .i_s_axi_araddr (i_s_axi_araddr),
      .i_s_axi_arlen  (i_s_axi_arlen),
      .i_s_axi_arsize (i_s_axi_arsize),
      .i_s_axi_arburst(i_s_axi_arburst),
      .o_s_axi_rvalid (o_s_axi_rvalid),
      .i_s_axi_rready (i_s_axi_rready),
      .o_s_axi_rid    (o_s_axi_rid),
      .o_s_axi_rdata  (o_s_axi_rdata),
      .o_s_axi_rresp  (o_s_axi_rresp),
      .o_s_axi_rlast  (o_s_axi_rlast),
      .o_wr_valid     (wr_valid),
      .o_wr           (wr_burst),
      .i_wr_credit    (wr_credit),
      .o_wr_enq_count (wr_enq_count)
  );

  // ==========================================================================
  // Memory channels
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_channel
    evn_channel #(
        .NUM_BANKS (NUM_BANKS),
        .RQ_DEPTH  (RQ_DEPTH),
        .WQ_DEPTH  (WQ_DEPTH),
        .PART_LINES(ROB_LINES / NUM_CHANNELS)
    ) u_channel (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cfg          (chan_cfg),
        .i_init_start   (init_start),
        .o_init_done    (init_done[ch]),
        .i_rd_valid     (rd_valid[ch]),
        .i_rd           (rd_piece[ch]),
        .o_rd_credit    (rd_credit[ch]),
        .i_wr_valid     (wr_valid[ch]),
        .i_wr           (wr_burst[ch]),
        .o_wr_credit    (wr_credit[ch]),
        .o_wr_retired   (wr_retired[ch]),
        .i_fence_wait   (fence_wait[ch]),
        .o_phy_cmd_valid(o_phy_cmd_valid[ch]),
        .o_phy_cmd      (o_phy_cmd[ch]),
        .o_phy_wr_valid (o_phy_wr_valid[ch]),
        .o_phy_wr_data  (o_phy_wr_data[ch]),
        .o_phy_wr_mask  (o_phy_wr_mask[ch]),
        .i_phy_rd_valid (i_phy_rd_valid[ch]),
        .i_phy_rd_tag   (i_phy_rd_tag[ch]),
        .i_phy_rd_data  (i_phy_rd_data[ch]),
        .o_rob_wr_valid (rob_wr_valid[ch]),
        .o_rob_wr       (rob_wr[ch]),
        .o_events       (chan_events[ch])
    );
  end

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================
  evn_rob #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ROB_LINES   (ROB_LINES)
  ) u_rob (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ord_valid(ord_valid),
      .i_ord      (ord),
      .o_ord_free (ord_free),
      .o_line_free(line_free),
      .i_wr_valid (rob_wr_valid),
      .i_wr       (rob_wr),
      .o_rel_valid(rob_rel_valid),
      .o_rel      (rob_rel),
      .i_rel_ready(rob_rel_ready)
  );

  // ==========================================================================
  // Check stage
  // ==========================================================================
  evn_ecc u_ecc (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (job_valid),
      .i_job        (job),
      .i_rel_valid  (rob_rel_valid),
      .i_rel        (rob_rel),
      .o_rel_ready  (rob_rel_ready),
      .o_rel_valid  (rel_valid),
      .o_rel        (rel),
      .i_rel_ready  (rel_ready),
      .o_stop_valid (ecc_stop_valid),
      .o_stop_slot  (ecc_stop_slot),
      .o_sum        (ecc_sum),
      .o_corrected  (ecc_corrected),
      .o_uncorrected(ecc_uncorrected)
  );

  // ==========================================================================
  // Dequantize and pool
  // ==========================================================================
  evn_pool #(
      .DIM_LIMIT(DIM_LIMIT)
  ) u_pool (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_valid(job_valid),
      .i_job      (job),
      .i_rel_valid(rel_valid),
      .i_rel      (rel),
      .o_rel_ready(rel_ready),
      .o_vec_valid(vec_valid),
      .o_vec      (vec),
      .i_vec_ready(vec_ready)
  );

endmodule
