// ============================================================================
// evn_frontend.sv : register file, ring control and interrupt
// ============================================================================

module evn_frontend
  import evn_pkg::*;
  import evn_reg_pkg::*;
  import evn_host_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int NUM_BANKS    = 16,
    parameter int RQ_DEPTH     = 64,
    parameter int ROB_KBYTES   = 32,
    parameter int DIM_LIMIT    = 512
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
    // Every register write sets all four bytes, so WSTRB is not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_DATA_W/8-1:0] i_s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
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

    output logic o_irq,

    // Configuration
    output chan_cfg_t                    o_chan_cfg,
    output amap_cfg_t                    o_amap_cfg,
    output logic                         o_init_start,
    input  logic      [NUM_CHANNELS-1:0] i_init_done,

    // Descriptor reads
    output logic                   o_desc_ar_valid,
    output logic [HOST_ADDR_W-1:0] o_desc_ar_addr,
    input  logic                   i_desc_ar_grant,
    input  logic                   i_desc_r_valid,
    input  logic [ AXI_DATA_W-1:0] i_desc_r_data,
    input  logic                   i_desc_r_err,
    input  logic                   i_desc_r_last,

    // Jobs
    output logic o_job_valid,
    output job_t o_job,
    output logic o_abort,
    input  logic i_fetch_busy,

    // Output writer
    output logic [HOST_ADDR_W-1:0] o_cq_base,
    output logic [     RING_W-1:0] o_cq_size,
    output logic [     RING_W-1:0] o_cq_head,
    input  logic [     RING_W-1:0] i_cq_tail,
    input  logic                   i_slot_free,
    input  logic                   i_job_done,
    input  logic                   i_cq_error,
    input  logic                   i_aborting,

    // Counters
    output logic                   o_clear,
    output logic                   o_cnt_rd,
    output logic [AXIL_ADDR_W-1:0] o_cnt_addr,
    input  logic [AXIL_DATA_W-1:0] i_cnt_data,
    output logic                   o_clear_tag,
    output logic                   o_clear_lag,
    input  logic                   i_err_tag,
    input  logic                   i_err_lag,
    input  logic                   i_dram_error
);

  localparam int TIMING_RESET[TIMING_COUNT] = '{
      15,
      15,
      34,
      48,
      6,
      28,
      4,
      20,
      2,
      4,
      10,
      16,
      8,
      280,
      140,
      72,
      17,
      6,
      288,
      6,
      12,
      8,
      3120
  };

  localparam logic [31:0] BUILD_VALUE = {
    8'(ROB_KBYTES), 8'(RQ_DEPTH), 8'(NUM_BANKS), 8'(NUM_CHANNELS)
  };

  localparam ref_cfg_t REF_CFG_RESET = '{
      enable: 1'b1,
      mode: REF_ALL_BANK,
      postpone_limit: LIMIT_W'(8),
      pullin_limit: LIMIT_W'(8),
      fallback_threshold: REF_FALLBACK_W'(4),
      pd_idle: '0,
      sr_idle: '0,
      sr_request: 1'b0
  };

  localparam sched_cfg_t SCHED_CFG_RESET = '{
      age_cap: SCHED_AGE_W'(256),
      wq_high: WMARK_W'(48),
      wq_low: WMARK_W'(16)
  };

  // ==========================================================================
  // Register state
  // ==========================================================================
  logic                                       enable_r;
  logic        [             2:0]             int_status_r;
  logic        [             2:0]             int_enable_r;
  logic                                       err_desc_r;
  logic                                       err_cq_r;
  logic        [            31:6]             ring_base_lo_r;
  logic        [            31:0]             ring_base_hi_r;
  logic        [      RING_W-1:0]             ring_size_r;
  logic        [      RING_W-1:0]             ring_tail_r;
  logic        [            31:5]             cq_base_lo_r;
  logic        [            31:0]             cq_base_hi_r;
  logic        [      RING_W-1:0]             cq_size_r;
  logic        [      RING_W-1:0]             cq_head_r;
  logic        [             5:0][ ROW_W-1:0] mask_r;
  ref_cfg_t                                   ref_cfg_r;
  sched_cfg_t                                 sched_cfg_r;
  logic        [HIST_WIDTH_W-1:0]             hist_width_r;
  logic        [TIMING_COUNT-1:0][REFI_W-1:0] timing_r;
  init_entry_t [  INIT_DEPTH-1:0]             init_seq_r;
  logic        [    INIT_IDX_W:0]             init_len_r;
  logic                                       init_start_r;
  logic                                       abort_r;
  logic                                       clear_r;
  logic                                       irq_r;
  logic        [      RING_W-1:0]             ring_head;
  logic                                       ring_busy;
  logic                                       halted;

  assign halted = err_desc_r || err_cq_r;

  // ==========================================================================
  // Refresh limits in force
  // ==========================================================================
  ref_limits_t ref_limits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_limits_r <= ref_limits(
          REF_CFG_RESET.mode,
          REF_CFG_RESET.postpone_limit,
          REF_CFG_RESET.pullin_limit,
          REF_CFG_RESET.fallback_threshold
      );
    end else begin
      ref_limits_r <= ref_limits(
          ref_cfg_r.mode,
          ref_cfg_r.postpone_limit,
          ref_cfg_r.pullin_limit,
          ref_cfg_r.fallback_threshold
      );
    end
  end

  // ==========================================================================
  // AXI4-Lite write channel
  // ==========================================================================
  logic                   awready;
  logic                   wready;
  logic                   aw_full_r;
  logic                   w_full_r;
  // Address bits 1:0 are ignored because only aligned words are defined
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIL_ADDR_W-1:0] aw_addr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic                   bvalid_r;
  logic                   wr_en;
  logic                   aw_take;
  logic                   w_take;
  logic                   wr_table;
  logic                   tbl_rd;
  logic                   rd_tbl_req;

  // Ready is the empty state of a holding register, held low by the reset
  assign awready  = !aw_full_r && i_rst_n;
  assign wready   = !w_full_r && i_rst_n;
  assign aw_take  = i_s_axil_awvalid && awready;
  assign w_take   = i_s_axil_wvalid && wready;
  assign wr_table = (aw_addr_r[15:10] == 6'b000100);
  assign wr_en    = aw_full_r && w_full_r && !bvalid_r && !(wr_table && (tbl_rd || rd_tbl_req));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      bvalid_r  <= 1'b0;
    end else begin
      aw_full_r <= (aw_full_r && !wr_en) || aw_take;
      w_full_r  <= (w_full_r && !wr_en) || w_take;
      bvalid_r  <= (bvalid_r && !i_s_axil_bready) || wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_s_axil_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_s_axil_wdata;
    end
  end

  assign o_s_axil_awready = awready;
  assign o_s_axil_wready  = wready;
  assign o_s_axil_bvalid  = bvalid_r;
  assign o_s_axil_bresp   = AXI_RESP_OKAY;

  // ==========================================================================
  // Register writes
  // ==========================================================================
  logic [AXIL_ADDR_W-1:0] wa;
  logic [AXIL_DATA_W-1:0] wd;
  logic                   ctrl_wr;

  assign wa      = {aw_addr_r[15:2], 2'b00};
  assign wd      = w_data_r;
  assign ctrl_wr = wr_en && (wa == REG_CTRL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      int_enable_r   <= '0;
      ring_base_lo_r <= '0;
      ring_base_hi_r <= '0;
      ring_size_r    <= '0;
      ring_tail_r    <= '0;
      cq_base_lo_r   <= '0;
      cq_base_hi_r   <= '0;
      cq_size_r      <= '0;
      cq_head_r      <= '0;
      mask_r         <= '0;
      ref_cfg_r      <= REF_CFG_RESET;
      sched_cfg_r    <= SCHED_CFG_RESET;
      hist_width_r   <= HIST_WIDTH_W'(HIST_WIDTH_RESET);
      init_len_r     <= '0;
      init_start_r   <= 1'b0;
      abort_r        <= 1'b0;
      clear_r        <= 1'b0;
      for (int i = 0; i < TIMING_COUNT; i++) begin
        timing_r[i] <= REFI_W'(TIMING_RESET[i]);
      end
      init_seq_r <= '0;
    end else begin
      init_start_r <= ctrl_wr && wd[CTRL_INIT_START];
      abort_r      <= ctrl_wr && wd[CTRL_ABORT];
      clear_r      <= ctrl_wr && wd[CTRL_CLEAR];
      if (ctrl_wr) begin
        enable_r <= wd[CTRL_ENABLE] && !wd[CTRL_ABORT];
      end
      if (wr_en) begin
        case (wa)
          REG_INT_ENABLE:   int_enable_r <= wd[2:0];
          REG_RING_BASE_LO: ring_base_lo_r <= wd[31:6];
          REG_RING_BASE_HI: ring_base_hi_r <= wd;
          REG_RING_SIZE:    ring_size_r <= wd[RING_W-1:0];
          REG_RING_TAIL:    ring_tail_r <= wd[RING_W-1:0];
          REG_CQ_BASE_LO:   cq_base_lo_r <= wd[31:5];
          REG_CQ_BASE_HI:   cq_base_hi_r <= wd;
          REG_CQ_SIZE:      cq_size_r <= wd[RING_W-1:0];
          REG_CQ_HEAD:      cq_head_r <= wd[RING_W-1:0];
          REG_MASK_CH0:     mask_r[0] <= wd[ROW_W-1:0];
          REG_MASK_CH1:     mask_r[1] <= wd[ROW_W-1:0];
          REG_MASK_BG0:     mask_r[2] <= wd[ROW_W-1:0];
          REG_MASK_BG1:     mask_r[3] <= wd[ROW_W-1:0];
          REG_MASK_BA0:     mask_r[4] <= wd[ROW_W-1:0];
          REG_MASK_BA1:     mask_r[5] <= wd[ROW_W-1:0];
          REG_REF_CTRL: begin
            ref_cfg_r.enable             <= wd[REF_ENABLE_BIT];
            ref_cfg_r.mode               <= ref_mode_e'(wd[REF_MODE_LSB+:REF_MODE_W]);
            ref_cfg_r.postpone_limit     <= wd[REF_POSTPONE_LSB+:LIMIT_W];
            ref_cfg_r.pullin_limit       <= wd[REF_PULLIN_LSB+:LIMIT_W];
            ref_cfg_r.fallback_threshold <= wd[REF_FALLBACK_LSB+:REF_FALLBACK_W];
            ref_cfg_r.sr_request         <= wd[REF_SR_REQ_BIT];
          end
          REG_REF_IDLE: begin
            ref_cfg_r.pd_idle <= wd[REF_IDLE_PD_LSB+:REF_IDLE_W];
            ref_cfg_r.sr_idle <= wd[REF_IDLE_SR_LSB+:REF_IDLE_W];
          end
          REG_SCHED_AGE:    sched_cfg_r.age_cap <= wd[SCHED_AGE_W-1:0];
          REG_SCHED_WMARK: begin
            sched_cfg_r.wq_high <= wd[WMARK_HIGH_LSB+:WMARK_W];
            sched_cfg_r.wq_low  <= wd[WMARK_LOW_LSB+:WMARK_W];
          end
          REG_HIST_CTRL:    hist_width_r <= wd[HIST_WIDTH_W-1:0];
          REG_INIT_LEN:     init_len_r <= wd[INIT_IDX_W:0];
          default: begin
          end
        endcase
        for (int i = 0; i < TIMING_COUNT; i++) begin
          if (wa == (REG_TIMING_BASE + ADDR_W'(4 * i))) begin
            timing_r[i] <= wd[REFI_W-1:0];
          end
        end
        for (int i = 0; i < INIT_DEPTH; i++) begin
          if (wa == (REG_INIT_BASE + ADDR_W'(INIT_STRIDE_BYTES * i))) begin
            init_seq_r[i].cmd   <= cmd_e'(wd[INIT_CMD_LSB+:$bits(cmd_e)]);
            init_seq_r[i].bg    <= wd[INIT_BG_LSB+:BG_W];
            init_seq_r[i].ba    <= wd[INIT_BA_LSB+:BA_W];
            init_seq_r[i].col   <= wd[INIT_COL_LSB+:COL_W];
            init_seq_r[i].delay <= wd[INIT_DELAY_LSB+:INIT_DELAY_W];
          end
          if (wa == (REG_INIT_BASE + ADDR_W'(INIT_STRIDE_BYTES * i + 4))) begin
            init_seq_r[i].row <= wd[ROW_W-1:0];
          end
        end
      end
      // Abort stops fetching at once
      if (abort_r) begin
        enable_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Interrupt and error status
  // ==========================================================================
  logic ring_error;
  logic desc_error;

  assign ring_error = desc_error || i_cq_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
      err_desc_r   <= 1'b0;
      err_cq_r     <= 1'b0;
      irq_r        <= 1'b0;
    end else begin
      for (int b = 0; b < 3; b++) begin
        if (wr_en && (wa == REG_INT_STATUS) && wd[b]) begin
          int_status_r[b] <= 1'b0;
        end
      end
      if (wr_en && (wa == REG_ERROR) && wd[ERR_DESC_READ]) begin
        err_desc_r <= 1'b0;
      end
      if (wr_en && (wa == REG_ERROR) && wd[ERR_CQ_WRITE]) begin
        err_cq_r <= 1'b0;
      end
      if (i_job_done) begin
        int_status_r[INT_JOB_DONE] <= 1'b1;
      end
      if (ring_error) begin
        int_status_r[INT_RING_ERROR] <= 1'b1;
      end
      if (i_dram_error) begin
        int_status_r[INT_DRAM_ERROR] <= 1'b1;
      end
      if (desc_error) begin
        err_desc_r <= 1'b1;
      end
      if (i_cq_error) begin
        err_cq_r <= 1'b1;
      end
      irq_r <= |(int_status_r & int_enable_r);
    end
  end

  assign o_irq       = irq_r;
  assign o_clear_tag = wr_en && (wa == REG_ERROR) && wd[ERR_TAG];
  assign o_clear_lag = wr_en && (wa == REG_ERROR) && wd[ERR_LAG];

  // ==========================================================================
  // Table descriptors
  // ==========================================================================
  // Each word sits in its own RAM with a written bit per entry, so a table
  // that was never written reads as zero and fails the descriptor check.
  localparam int TW_BASE_LO = 27;
  localparam int TW_BASE_HI = 2;
  localparam int TW_ROWS = 32;
  localparam int TW_GEOM = 2 * DIM_W + 1;

  logic   [TABLE_COUNT-1:0][3:0] written_r;
  logic   [ TABLE_ID_W-1:0]      tbl_rd_id;
  logic   [ TABLE_ID_W-1:0]      tbl_wr_id;
  logic                          tbl_ren;
  logic   [            3:0]      tbl_wen;
  logic   [            3:0]      tbl_written_r;
  logic   [ TW_BASE_LO-1:0]      tbl_base_lo;
  logic   [ TW_BASE_HI-1:0]      tbl_base_hi;
  logic   [    TW_ROWS-1:0]      tbl_rows;
  logic   [    TW_GEOM-1:0]      tbl_geom;
  logic   [ TABLE_ID_W-1:0]      ring_tbl_id;
  table_t                        tbl_out;
  logic   [ TABLE_ID_W-1:0]      rd_tbl_id;

  assign tbl_wr_id = aw_addr_r[9:4];
  assign tbl_rd_id = tbl_rd ? ring_tbl_id : rd_tbl_id;
  assign tbl_ren   = tbl_rd || rd_tbl_req;

  always_comb begin
    for (int w = 0; w < 4; w++) begin
      tbl_wen[w] = wr_en && wr_table && (aw_addr_r[3:2] == 2'(w));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r     <= '0;
      tbl_written_r <= '0;
    end else begin
      if (tbl_ren) begin
        tbl_written_r <= written_r[tbl_rd_id];
      end
      for (int w = 0; w < 4; w++) begin
        if (tbl_wen[w]) begin
          written_r[tbl_wr_id][w] <= 1'b1;
        end
      end
    end
  end

  evn_ram_1r1w #(
      .WIDTH(TW_BASE_LO),
      .DEPTH(TABLE_COUNT)
  ) u_tbl_base_lo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (tbl_wen[0]),
      .i_waddr(tbl_wr_id),
      .i_wdata(wd[31:5]),
      .i_ren  (tbl_ren),
      .i_raddr(tbl_rd_id),
      .o_rdata(tbl_base_lo)
  );

  evn_ram_1r1w #(
      .WIDTH(TW_BASE_HI),
      .DEPTH(TABLE_COUNT)
  ) u_tbl_base_hi (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (tbl_wen[1]),
      .i_waddr(tbl_wr_id),
      .i_wdata(wd[1:0]),
      .i_ren  (tbl_ren),
      .i_raddr(tbl_rd_id),
      .o_rdata(tbl_base_hi)
  );

  evn_ram_1r1w #(
      .WIDTH(TW_ROWS),
      .DEPTH(TABLE_COUNT)
  ) u_tbl_rows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (tbl_wen[2]),
      .i_waddr(tbl_wr_id),
      .i_wdata(wd),
      .i_ren  (tbl_ren),
      .i_raddr(tbl_rd_id),
      .o_rdata(tbl_rows)
  );

  evn_ram_1r1w #(
      .WIDTH(TW_GEOM),
      .DEPTH(TABLE_COUNT)
  ) u_tbl_geom (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (tbl_wen[3]),
      .i_waddr(tbl_wr_id),
      .i_wdata({wd[GEOM_ECC_BIT], wd[GEOM_STRIDE_LSB+:DIM_W], wd[DIM_W-1:0]}),
      .i_ren  (tbl_ren),
      .i_raddr(tbl_rd_id),
      .o_rdata(tbl_geom)
  );

  logic [TW_BASE_LO-1:0] tbl_base_lo_m;
  logic [TW_BASE_HI-1:0] tbl_base_hi_m;
  logic [TW_ROWS-1:0]    tbl_rows_m;
  logic [TW_GEOM-1:0]    tbl_geom_m;

  assign tbl_base_lo_m  = tbl_written_r[0] ? tbl_base_lo : '0;
  assign tbl_base_hi_m  = tbl_written_r[1] ? tbl_base_hi : '0;
  assign tbl_rows_m     = tbl_written_r[2] ? tbl_rows : '0;
  assign tbl_geom_m     = tbl_written_r[3] ? tbl_geom : '0;
  assign tbl_out.base   = {tbl_base_hi_m, tbl_base_lo_m};
  assign tbl_out.rows   = tbl_rows_m;
  assign tbl_out.dim    = tbl_geom_m[DIM_W-1:0];
  assign tbl_out.stride = tbl_geom_m[2*DIM_W-1:DIM_W];
  assign tbl_out.ecc    = tbl_geom_m[2*DIM_W];

  logic [AXIL_DATA_W-1:0] tbl_geom_word;

  assign tbl_geom_word = {tbl_out.ecc, 5'd0, tbl_out.stride, 6'd0, tbl_out.dim};

  // ==========================================================================
  // AXI4-Lite read channel
  // ==========================================================================
  typedef enum logic [1:0] {
    R_IDLE = 2'd0,
    R_LOOK = 2'd1,
    R_DATA = 2'd2,
    R_RESP = 2'd3
  } rd_state_e;

  rd_state_e                   rd_state_r;
  logic                        ar_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [AXIL_ADDR_W-1:0] ra_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [AXIL_DATA_W-1:0] local_r;
  logic      [AXIL_DATA_W-1:0] local_value;
  logic      [            1:0] rd_src_r;
  logic      [AXIL_DATA_W-1:0] rdata_r;
  logic                        rvalid_r;
  logic                        rd_is_table;
  logic                        rd_is_count;
  logic      [AXIL_DATA_W-1:0] ref_ctrl_word;
  logic      [AXIL_DATA_W-1:0] ref_idle_word;
  logic      [AXIL_DATA_W-1:0] wmark_word;
  logic      [AXIL_DATA_W-1:0] init_word0    [INIT_DEPTH];

  assign ar_take     = i_s_axil_arvalid && o_s_axil_arready;
  assign rd_is_table = (ra_r[15:10] == 6'b000100);
  assign rd_is_count = (ra_r[15:12] == 4'h2);
  assign rd_tbl_id   = ra_r[9:4];
  assign rd_tbl_req  = (rd_state_r == R_LOOK) && rd_is_table && !tbl_rd;
  assign o_cnt_rd    = (rd_state_r == R_LOOK) && rd_is_count;
  assign o_cnt_addr  = {ra_r[15:2], 2'b00};

  // Read words of listed fields
  always_comb begin
    ref_ctrl_word = (32'(ref_cfg_r.enable) << REF_ENABLE_BIT)
                    | (32'(ref_cfg_r.mode) << REF_MODE_LSB)
                    | (32'(ref_cfg_r.postpone_limit) << REF_POSTPONE_LSB)
                    | (32'(ref_cfg_r.pullin_limit) << REF_PULLIN_LSB)
                    | (32'(ref_cfg_r.fallback_threshold) << REF_FALLBACK_LSB)
                    | (32'(ref_cfg_r.sr_request) << REF_SR_REQ_BIT);
    ref_idle_word = (32'(ref_cfg_r.pd_idle) << REF_IDLE_PD_LSB)
                    | (32'(ref_cfg_r.sr_idle) << REF_IDLE_SR_LSB);
    wmark_word = (32'(sched_cfg_r.wq_high) << WMARK_HIGH_LSB)
                 | (32'(sched_cfg_r.wq_low) << WMARK_LOW_LSB);
    for (int i = 0; i < INIT_DEPTH; i++) begin
      init_word0[i] = (32'(init_seq_r[i].cmd) << INIT_CMD_LSB)
                      | (32'(init_seq_r[i].bg) << INIT_BG_LSB)
                      | (32'(init_seq_r[i].ba) << INIT_BA_LSB)
                      | (32'(init_seq_r[i].col) << INIT_COL_LSB)
                      | (32'(init_seq_r[i].delay) << INIT_DELAY_LSB);
    end
  end

  always_comb begin
    local_value = '0;
    case ({
      ra_r[15:2], 2'b00
    })
      REG_ID: local_value = ID_VALUE;
      REG_VERSION: local_value = VERSION_VALUE;
      REG_CTRL: local_value = {31'd0, enable_r};
      REG_STATUS:
      local_value = {28'd0, i_aborting, halted, ring_busy || i_fetch_busy, &i_init_done};
      REG_INT_STATUS: local_value = {29'd0, int_status_r};
      REG_INT_ENABLE: local_value = {29'd0, int_enable_r};
      REG_ERROR: local_value = {28'd0, i_err_lag, i_err_tag, err_cq_r, err_desc_r};
      REG_BUILD: local_value = BUILD_VALUE;
      REG_RING_BASE_LO: local_value = {ring_base_lo_r, 6'd0};
      REG_RING_BASE_HI: local_value = ring_base_hi_r;
      REG_RING_SIZE: local_value = 32'(ring_size_r);
      REG_RING_HEAD: local_value = 32'(ring_head);
      REG_RING_TAIL: local_value = 32'(ring_tail_r);
      REG_CQ_BASE_LO: local_value = {cq_base_lo_r, 5'd0};
      REG_CQ_BASE_HI: local_value = cq_base_hi_r;
      REG_CQ_SIZE: local_value = 32'(cq_size_r);
      REG_CQ_HEAD: local_value = 32'(cq_head_r);
      REG_CQ_TAIL: local_value = 32'(i_cq_tail);
      REG_MASK_CH0: local_value = 32'(mask_r[0]);
      REG_MASK_CH1: local_value = 32'(mask_r[1]);
      REG_MASK_BG0: local_value = 32'(mask_r[2]);
      REG_MASK_BG1: local_value = 32'(mask_r[3]);
      REG_MASK_BA0: local_value = 32'(mask_r[4]);
      REG_MASK_BA1: local_value = 32'(mask_r[5]);
      REG_REF_CTRL: local_value = ref_ctrl_word;
      REG_REF_LIMITS:
      local_value = (32'(ref_limits_r.postpone) << REF_POSTPONE_LSB)
                    | (32'(ref_limits_r.pullin) << REF_PULLIN_LSB)
                    | (32'(ref_limits_r.fallback) << REF_FALLBACK_LSB);
      REG_REF_IDLE: local_value = ref_idle_word;
      REG_SCHED_AGE: local_value = 32'(sched_cfg_r.age_cap);
      REG_SCHED_WMARK: local_value = wmark_word;
      REG_HIST_CTRL: local_value = 32'(hist_width_r);
      REG_INIT_LEN: local_value = 32'(init_len_r);
      default: begin
      end
    endcase
    if (ra_r[15:8] == 8'h04) begin
      for (int i = 0; i < TIMING_COUNT; i++) begin
        if (ra_r[7:2] == 6'(i)) begin
          local_value = 32'(timing_r[i]);
        end
      end
    end
    if (ra_r[15:8] == 8'h08) begin
      for (int i = 0; i < INIT_DEPTH; i++) begin
        if (ra_r[7:3] == 5'(i)) begin
          local_value = ra_r[2] ? 32'(init_seq_r[i].row) : init_word0[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_state_r <= R_IDLE;
      rvalid_r   <= 1'b0;
      rd_src_r   <= '0;
    end else begin
      case (rd_state_r)
        R_IDLE: begin
          if (ar_take) begin
            rd_state_r <= R_LOOK;
          end
        end
        R_LOOK: begin
          if (!(rd_is_table && tbl_rd)) begin
            rd_src_r   <= rd_is_table ? 2'd1 : (rd_is_count ? 2'd2 : 2'd0);
            rd_state_r <= R_DATA;
          end
        end
        R_DATA: begin
          rvalid_r   <= 1'b1;
          rd_state_r <= R_RESP;
        end
        default: begin
          if (i_s_axil_rready) begin
            rvalid_r   <= 1'b0;
            rd_state_r <= R_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      ra_r <= i_s_axil_araddr;
    end
    if (rd_state_r == R_LOOK) begin
      local_r <= local_value;
    end
    if (rd_state_r == R_DATA) begin
      case (rd_src_r)
        2'd1: begin
          case (ra_r[3:2])
            2'd0:    rdata_r <= {tbl_base_lo_m, 5'd0};
            2'd1:    rdata_r <= 32'(tbl_base_hi_m);
            2'd2:    rdata_r <= tbl_rows_m;
            default: rdata_r <= tbl_geom_word;
          endcase
        end
        2'd2:    rdata_r <= i_cnt_data;
        default: rdata_r <= local_r;
      endcase
    end
  end

  assign o_s_axil_arready = (rd_state_r == R_IDLE) && i_rst_n;
  assign o_s_axil_rvalid  = rvalid_r;
  assign o_s_axil_rdata   = rdata_r;
  assign o_s_axil_rresp   = AXI_RESP_OKAY;

  // ==========================================================================
  // Ring and dispatch
  // ==========================================================================
  evn_ring #(
      .DIM_LIMIT(DIM_LIMIT)
  ) u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (enable_r),
      .i_halted       (halted),
      .i_ring_base    ({ring_base_hi_r, ring_base_lo_r, 6'd0}),
      .i_ring_size    (ring_size_r),
      .i_ring_tail    (ring_tail_r),
      .o_ring_head    (ring_head),
      .i_abort        (abort_r),
      .i_aborting     (i_aborting),
      .o_desc_ar_valid(o_desc_ar_valid),
      .o_desc_ar_addr (o_desc_ar_addr),
      .i_desc_ar_grant(i_desc_ar_grant),
      .i_desc_r_valid (i_desc_r_valid),
      .i_desc_r_data  (i_desc_r_data),
      .i_desc_r_err   (i_desc_r_err),
      .i_desc_r_last  (i_desc_r_last),
      .o_tbl_rd       (tbl_rd),
      .o_tbl_id       (ring_tbl_id),
      .i_tbl          (tbl_out),
      .i_slot_free    (i_slot_free),
      .o_job_valid    (o_job_valid),
      .o_job          (o_job),
      .o_desc_error   (desc_error),
      .o_busy         (ring_busy)
  );

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================
  always_comb begin
    o_chan_cfg            = '0;
    o_chan_cfg.timing     = timing_r;
    o_chan_cfg.refresh    = ref_cfg_r;
    o_chan_cfg.sched      = sched_cfg_r;
    o_chan_cfg.init_len   = init_len_r;
    o_chan_cfg.init_seq   = init_seq_r;
    o_chan_cfg.hist_width = LAT_SHIFT_W'(hist_width_r);
  end

  always_comb begin
    o_amap_cfg            = '0;
    o_amap_cfg.ch_mask[0] = mask_r[0];
    o_amap_cfg.ch_mask[1] = mask_r[1];
    o_amap_cfg.bg_mask[0] = mask_r[2];
    o_amap_cfg.bg_mask[1] = mask_r[3];
    o_amap_cfg.ba_mask[0] = mask_r[4];
    o_amap_cfg.ba_mask[1] = mask_r[5];
  end

  assign o_init_start = init_start_r;
  assign o_abort      = abort_r;
  assign o_clear      = clear_r;
  assign o_cq_base    = {cq_base_hi_r, cq_base_lo_r, 5'd0};
  assign o_cq_size    = cq_size_r;
  assign o_cq_head    = cq_head_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid);
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ));
  a_one_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take |-> !aw_full_r);
  a_table_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tbl_rd && rd_tbl_req));
  a_table_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|tbl_wen) |-> !tbl_rd);
`endif

endmodule
