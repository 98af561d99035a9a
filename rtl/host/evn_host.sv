// ============================================================================
// evn_host.sv : host-side units and their shared AXI master
// ============================================================================

module evn_host
  import evn_pkg::*;
  import evn_host_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int NUM_BANKS    = 16,
    parameter int DIM_LIMIT    = 512,
    parameter int RQ_DEPTH     = 64,
    parameter int ROB_KBYTES   = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite register slave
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

    // AXI4 host master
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

    output logic o_irq,

    // Configuration
    output chan_cfg_t                    o_chan_cfg,
    output amap_cfg_t                    o_amap_cfg,
    output logic                         o_init_start,
    input  logic      [NUM_CHANNELS-1:0] i_init_done,

    // Jobs and tokens
    output logic         o_job_valid,
    output job_t         o_job,
    output logic   [1:0] o_tok_valid,
    output token_t [1:0] o_tok,
    input  logic         i_tok_ready,

    // Pooled vectors
    input  logic      i_vec_valid,
    input  vec_beat_t i_vec,
    output logic      o_vec_ready,

    // Check stage
    input logic                     i_ecc_stop_valid,
    input logic     [   SLOT_W-1:0] i_ecc_stop_slot,
    input ecc_sum_t [JOB_SLOTS-1:0] i_ecc_sum,
    input logic     [          4:0] i_ecc_corrected,
    input logic     [          2:0] i_ecc_uncorrected,

    // Counters
    input chan_events_t [NUM_CHANNELS-1:0] i_chan_events
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  logic                       desc_ar_valid;
  logic     [HOST_ADDR_W-1:0] desc_ar_addr;
  logic                       desc_ar_grant;
  logic                       desc_r_valid;
  logic     [ AXI_DATA_W-1:0] desc_r_data;
  logic                       desc_r_err;
  logic                       desc_r_last;
  logic                       abort;
  logic                       fetch_busy;
  logic                       sum_valid;
  summary_t                   sum;
  logic                       sum_ready;
  logic     [HOST_ADDR_W-1:0] cq_base;
  logic     [     RING_W-1:0] cq_size;
  logic     [     RING_W-1:0] cq_head;
  logic     [     RING_W-1:0] cq_tail;
  logic                       slot_free;
  logic                       job_done;
  logic                       cq_error;
  logic                       aborting;
  logic                       clear;
  logic                       cnt_rd;
  logic     [AXIL_ADDR_W-1:0] cnt_addr;
  logic     [AXIL_DATA_W-1:0] cnt_data;
  logic                       clear_tag;
  logic                       clear_lag;
  logic                       err_tag;
  logic                       err_lag;
  logic                       dram_error;

  // ==========================================================================
  // Registers, ring and dispatch
  // ==========================================================================
  evn_frontend #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS   (NUM_BANKS),
      .RQ_DEPTH    (RQ_DEPTH),
      .ROB_KBYTES  (ROB_KBYTES),
      .DIM_LIMIT   (DIM_LIMIT)
  ) u_frontend (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (o_s_axil_wready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wstrb  (i_s_axil_wstrb),
      .o_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .i_s_axil_araddr (i_s_axil_araddr),
      .o_s_axil_rvalid (o_s_axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .o_s_axil_rdata  (o_s_axil_rdata),
      .o_s_axil_rresp  (o_s_axil_rresp),
      .o_irq           (o_irq),
      .o_chan_cfg      (o_chan_cfg),
      .o_amap_cfg      (o_amap_cfg),
      .o_init_start    (o_init_start),
      .i_init_done     (i_init_done),
      .o_desc_ar_valid (desc_ar_valid),
      .o_desc_ar_addr  (desc_ar_addr),
      .i_desc_ar_grant (desc_ar_grant),
      .i_desc_r_valid  (desc_r_valid),
      .i_desc_r_data   (desc_r_data),
      .i_desc_r_err    (desc_r_err),
      .i_desc_r_last   (desc_r_last),
      .o_job_valid     (o_job_valid),
      .o_job           (o_job),
      .o_abort         (abort),
      .i_fetch_busy    (fetch_busy),
      .o_cq_base       (cq_base),
      .o_cq_size       (cq_size),
      .o_cq_head       (cq_head),
      .i_cq_tail       (cq_tail),
      .i_slot_free     (slot_free),
      .i_job_done      (job_done),
      .i_cq_error      (cq_error),
      .i_aborting      (aborting),
      .o_clear         (clear),
      .o_cnt_rd        (cnt_rd),
      .o_cnt_addr      (cnt_addr),
      .i_cnt_data      (cnt_data),
      .o_clear_tag     (clear_tag),
      .o_clear_lag     (clear_lag),
      .i_err_tag       (err_tag),
      .i_err_lag       (err_lag),
      .i_dram_error    (dram_error)
  );

  // ==========================================================================
  // Index fetcher and read master
  // ==========================================================================
  evn_fetch u_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_m_axi_arvalid(o_m_axi_arvalid),
      .i_m_axi_arready(i_m_axi_arready),
      .o_m_axi_arid   (o_m_axi_arid),
      .o_m_axi_araddr (o_m_axi_araddr),
      .o_m_axi_arlen  (o_m_axi_arlen),
      .o_m_axi_arsize (o_m_axi_arsize),
      .o_m_axi_arburst(o_m_axi_arburst),
      .i_m_axi_rvalid (i_m_axi_rvalid),
      .o_m_axi_rready (o_m_axi_rready),
      .i_m_axi_rid    (i_m_axi_rid),
      .i_m_axi_rdata  (i_m_axi_rdata),
      .i_m_axi_rresp  (i_m_axi_rresp),
      .i_m_axi_rlast  (i_m_axi_rlast),
      .i_desc_ar_valid(desc_ar_valid),
      .i_desc_ar_addr (desc_ar_addr),
      .o_desc_ar_grant(desc_ar_grant),
      .o_desc_r_valid (desc_r_valid),
      .o_desc_r_data  (desc_r_data),
      .o_desc_r_err   (desc_r_err),
      .o_desc_r_last  (desc_r_last),
      .i_job_valid    (o_job_valid),
      .i_job          (o_job),
      .i_abort        (abort),
      .i_stop_valid   (i_ecc_stop_valid),
      .i_stop_slot    (i_ecc_stop_slot),
      .o_tok_valid    (o_tok_valid),
      .o_tok          (o_tok),
      .i_tok_ready    (i_tok_ready),
      .o_sum_valid    (sum_valid),
      .o_sum          (sum),
      .i_sum_ready    (sum_ready),
      .o_busy         (fetch_busy)
  );

  // ==========================================================================
  // Output writer
  // ==========================================================================
  evn_outwr u_outwr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_m_axi_awvalid(o_m_axi_awvalid),
      .i_m_axi_awready(i_m_axi_awready),
      .o_m_axi_awid   (o_m_axi_awid),
      .o_m_axi_awaddr (o_m_axi_awaddr),
      .o_m_axi_awlen  (o_m_axi_awlen),
      .o_m_axi_awsize (o_m_axi_awsize),
      .o_m_axi_awburst(o_m_axi_awburst),
      .o_m_axi_wvalid (o_m_axi_wvalid),
      .i_m_axi_wready (i_m_axi_wready),
      .o_m_axi_wdata  (o_m_axi_wdata),
      .o_m_axi_wstrb  (o_m_axi_wstrb),
      .o_m_axi_wlast  (o_m_axi_wlast),
      .i_m_axi_bvalid (i_m_axi_bvalid),
      .o_m_axi_bready (o_m_axi_bready),
      .i_m_axi_bid    (i_m_axi_bid),
      .i_m_axi_bresp  (i_m_axi_bresp),
      .i_job_valid    (o_job_valid),
      .i_job          (o_job),
      .i_abort        (abort),
      .i_vec_valid    (i_vec_valid),
      .i_vec          (i_vec),
      .o_vec_ready    (o_vec_ready),
      .i_sum_valid    (sum_valid),
      .i_sum          (sum),
      .o_sum_ready    (sum_ready),
      .i_ecc_sum      (i_ecc_sum),
      .i_cq_base      (cq_base),
      .i_cq_size      (cq_size),
      .i_cq_head      (cq_head),
      .o_cq_tail      (cq_tail),
      .o_slot_free    (slot_free),
      .o_job_done     (job_done),
      .o_cq_error     (cq_error),
      .o_aborting     (aborting)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================
  evn_stats #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS   (NUM_BANKS)
  ) u_stats (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (clear),
      .i_chan_events    (i_chan_events),
      .i_ecc_corrected  (i_ecc_corrected),
      .i_ecc_uncorrected(i_ecc_uncorrected),
      .i_rd             (cnt_rd),
      .i_rd_addr        (cnt_addr),
      .o_rd_data        (cnt_data),
      .i_clear_tag      (clear_tag),
      .i_clear_lag      (clear_lag),
      .o_err_tag        (err_tag),
      .o_err_lag        (err_lag),
      .o_dram_error     (dram_error)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_job_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |=> !o_job_valid);
  a_irq_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_irq);
`endif

endmodule
