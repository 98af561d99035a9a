// ============================================================================
// evn_stats.sv : cycle and channel counters, DRAM error status
// ============================================================================

module evn_stats
  import evn_pkg::*;
  import evn_reg_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int NUM_BANKS    = 16
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_clear,
    input chan_events_t [NUM_CHANNELS-1:0] i_chan_events,

    // Check-stage events of this cycle
    input logic [4:0] i_ecc_corrected,
    input logic [2:0] i_ecc_uncorrected,

    // Counter reads
    input  logic                   i_rd,
    input  logic [AXIL_ADDR_W-1:0] i_rd_addr,
    output logic [AXIL_DATA_W-1:0] o_rd_data,

    // Sticky DRAM errors
    input  logic i_clear_tag,
    input  logic i_clear_lag,
    output logic o_err_tag,
    output logic o_err_lag,
    output logic o_dram_error
);

  localparam int EVENTS = 6;

  // ==========================================================================
  // Cycle counter
  // ==========================================================================
  // The counter runs in 16-bit pieces. Each piece keeps a flag that it is all
  // ones, registered with it, so a piece increments when the flags of every
  // piece below are set and no carry ripples across pieces.
  localparam int PIECE_W = 16;
  localparam int PIECES = 64 / PIECE_W;

  logic [      63:0] cycles_r;
  logic [PIECES-1:0] ones_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_r <= '0;
      ones_r   <= '0;
    end else if (i_clear) begin
      cycles_r <= '0;
      ones_r   <= '0;
    end else begin
      for (int k = 0; k < PIECES; k++) begin
        logic [PIECE_W-1:0] piece;
        logic               carry;
        carry = 1'b1;
        for (int j = 0; j < k; j++) begin
          carry = carry && ones_r[j];
        end
        piece = cycles_r[k*PIECE_W+:PIECE_W] + PIECE_W'(carry);
        cycles_r[k*PIECE_W+:PIECE_W] <= piece;
        ones_r[k] <= (piece == '1);
      end
    end
  end

  // ==========================================================================
  // Channel counters
  // ==========================================================================
  logic [NUM_CHANNELS-1:0][   EVENTS-1:0][COUNTER_W-1:0] count_r;
  logic [NUM_CHANNELS-1:0][NUM_BANKS-1:0][   OWED_W-1:0] max_owed_r;
  logic [NUM_CHANNELS-1:0][   EVENTS-1:0]                event_hit;
  logic [NUM_CHANNELS-1:0][   EVENTS-1:0]                event_hit_r;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      event_hit[c][0] = i_chan_events[c].burst;
      event_hit[c][1] = i_chan_events[c].ref_postponed;
      event_hit[c][2] = i_chan_events[c].ref_forced;
      event_hit[c][3] = i_chan_events[c].ref_ab;
      event_hit[c][4] = i_chan_events[c].ref_pb;
      event_hit[c][5] = i_chan_events[c].tag_error;
    end
  end

  // The events come straight from the channels' command grants, so they are
  // registered before the counters. An event in the cycle of CTRL.CLEAR is
  // dropped here, as it would have been at the counter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_hit_r <= '0;
    end else begin
      event_hit_r <= i_clear ? '0 : event_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      max_owed_r <= '0;
    end else if (i_clear) begin
      count_r    <= '0;
      max_owed_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int e = 0; e < EVENTS; e++) begin
          if (event_hit_r[c][e] && !(&count_r[c][e])) begin
            count_r[c][e] <= count_r[c][e] + COUNTER_W'(1);
          end
        end
        for (int b = 0; b < NUM_BANKS; b++) begin
          if ($signed(i_chan_events[c].owed[b]) > $signed(max_owed_r[c][b])) begin
            max_owed_r[c][b] <= i_chan_events[c].owed[b];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Check-stage counters
  // ==========================================================================
  logic [          4:0] ecc_corrected_r;
  logic [          2:0] ecc_uncorrected_r;
  logic [COUNTER_W-1:0] corrected_r;
  logic [COUNTER_W-1:0] uncorrected_r;
  logic [  COUNTER_W:0] corrected_sum;
  logic [  COUNTER_W:0] uncorrected_sum;

  // Inputs are registered as the channel events are, and dropped in the
  // cycle of CTRL.CLEAR in the same way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corrected_r   <= '0;
      ecc_uncorrected_r <= '0;
    end else begin
      ecc_corrected_r   <= i_clear ? '0 : i_ecc_corrected;
      ecc_uncorrected_r <= i_clear ? '0 : i_ecc_uncorrected;
    end
  end

  assign corrected_sum   = {1'b0, corrected_r} + (COUNTER_W + 1)'(ecc_corrected_r);
  assign uncorrected_sum = {1'b0, uncorrected_r} + (COUNTER_W + 1)'(ecc_uncorrected_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corrected_r   <= '0;
      uncorrected_r <= '0;
    end else if (i_clear) begin
      corrected_r   <= '0;
      uncorrected_r <= '0;
    end else begin
      corrected_r   <= corrected_sum[COUNTER_W] ? '1 : corrected_sum[COUNTER_W-1:0];
      uncorrected_r <= uncorrected_sum[COUNTER_W] ? '1 : uncorrected_sum[COUNTER_W-1:0];
    end
  end

  // ==========================================================================
  // Read latency histograms
  // ==========================================================================
  logic [NUM_CHANNELS-1:0][HIST_BINS-1:0][COUNTER_W-1:0] hist_r;
  logic [NUM_CHANNELS-1:0][HIST_BINS-1:0]                hist_hit;
  logic [NUM_CHANNELS-1:0][HIST_BINS-1:0]                hist_full;
  logic [  LAT_STAGES-1:0]                               clear_window_r;
  logic                                                  hist_drop;

  // Pieces reach the counters LAT_STAGES cycles after their return. Those
  // still in the channels' stages at CTRL.CLEAR returned before it, so they
  // are dropped for that many cycles after the clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_window_r <= '0;
    end else begin
      clear_window_r <= {clear_window_r[LAT_STAGES-2:0], i_clear};
    end
  end

  assign hist_drop = |clear_window_r;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int i = 0; i < HIST_BINS; i++) begin
        hist_hit[c][i]  = i_chan_events[c].lat_valid && !hist_drop
                          && (i_chan_events[c].lat_bin == LAT_BIN_W'(i));
        hist_full[c][i] = &hist_r[c][i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r <= '0;
    end else if (i_clear) begin
      hist_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int i = 0; i < HIST_BINS; i++) begin
          if (hist_hit[c][i] && !hist_full[c][i]) begin
            hist_r[c][i] <= hist_r[c][i] + COUNTER_W'(1);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sticky errors
  // ==========================================================================
  logic tag_event;
  logic lag_event;
  logic err_tag_r;
  logic err_lag_r;
  logic dram_error_r;

  always_comb begin
    tag_event = 1'b0;
    lag_event = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      tag_event = tag_event || i_chan_events[c].tag_error;
      lag_event = lag_event || i_chan_events[c].lag_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_tag_r    <= 1'b0;
      err_lag_r    <= 1'b0;
      dram_error_r <= 1'b0;
    end else begin
      err_tag_r    <= tag_event || (err_tag_r && !i_clear_tag);
      err_lag_r    <= lag_event || (err_lag_r && !i_clear_lag);
      dram_error_r <= tag_event || lag_event;
    end
  end

  assign o_err_tag    = err_tag_r;
  assign o_err_lag    = err_lag_r;
  assign o_dram_error = dram_error_r;

  // ==========================================================================
  // Read port
  // ==========================================================================
  logic [AXIL_DATA_W-1:0] rd_data_r;
  logic [            3:0] rd_chan;
  logic [            7:0] rd_offset;
  logic [AXIL_DATA_W-1:0] rd_value;

  assign rd_chan   = i_rd_addr[11:8] - 4'd1;
  assign rd_offset = i_rd_addr[7:0];

  always_comb begin
    rd_value = '0;
    if (i_rd_addr == REG_CYCLES_LO) begin
      rd_value = cycles_r[31:0];
    end else if (i_rd_addr == REG_CYCLES_HI) begin
      rd_value = cycles_r[63:32];
    end else if (i_rd_addr == REG_ECC_CORRECTED) begin
      rd_value = corrected_r;
    end else if (i_rd_addr == REG_ECC_UNCORRECTED) begin
      rd_value = uncorrected_r;
    end else if ((i_rd_addr[15:12] == 4'h2) && (i_rd_addr[11:8] != 4'h0) &&
                 (int'(rd_chan) < NUM_CHANNELS) && (i_rd_addr[1:0] == 2'b00)) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (rd_chan == 4'(c)) begin
          for (int e = 0; e < EVENTS; e++) begin
            if (rd_offset == 8'(4 * e)) begin
              rd_value = count_r[c][e];
            end
          end
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (rd_offset == 8'(CNT_MAX_LAG + 4 * b)) begin
              rd_value = AXIL_DATA_W'($signed(max_owed_r[c][b]));
            end
          end
          for (int i = 0; i < HIST_BINS; i++) begin
            if (rd_offset == 8'(CNT_HIST + 4 * i)) begin
              rd_value = hist_r[c][i];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_r <= '0;
    end else if (i_rd) begin
      rd_data_r <= rd_value;
    end
  end

  assign o_rd_data = rd_data_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_tag_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_tag && !i_clear_tag |=> o_err_tag);
  a_lag_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_lag && !i_clear_lag |=> o_err_lag);
  a_cycles_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_clear
  ) |-> (cycles_r == $past(
      cycles_r
  ) + 64'd1));
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_count_checks
    for (genvar e = 0; e < EVENTS; e++) begin : g_event
      a_count_saturate :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_clear && (&count_r[c][e]) |=> (&count_r[c][e]));
    end
  end
  a_ecc_corrected_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ecc_corrected <= 5'd16);
  a_ecc_uncorrected_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ecc_uncorrected <= 3'd4);
  a_corrected_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_clear |=> (corrected_r == '1) || (corrected_r == $past(
      corrected_r
  ) + COUNTER_W'($past(
      ecc_corrected_r
  ))));
  a_uncorrected_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_clear |=> (uncorrected_r == '1) || (uncorrected_r == $past(
      uncorrected_r
  ) + COUNTER_W'($past(
      ecc_uncorrected_r
  ))));
  a_corrected_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_clear && (&corrected_r) |=> (&corrected_r));
  a_uncorrected_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_clear && (&uncorrected_r) |=> (&uncorrected_r));
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_hist_checks
    a_one_bin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hist_hit[c]));
    a_bin_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chan_events[c].lat_valid |-> !$isunknown(
        i_chan_events[c].lat_bin
    ));
    for (genvar i = 0; i < HIST_BINS; i++) begin : g_bin
      // a bin steps by one on its event and holds at its maximum
      a_bin_step :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> (hist_r[c][i] == $past(
          hist_r[c][i]
      )) || ($past(
          hist_hit[c][i]
      ) && (hist_r[c][i] == $past(
          hist_r[c][i]
      ) + COUNTER_W'(1))));
      a_bin_saturate :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_clear && (&hist_r[c][i]) |=> (&hist_r[c][i]));
    end
  end
`endif

endmodule
