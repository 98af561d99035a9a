// ============================================================================
// evn_cmdarb_init.sv : init sequence player for the arbiter
// ============================================================================

module evn_cmdarb_init
  import evn_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  logic        [  INIT_IDX_W:0] i_len,
    input  init_entry_t [INIT_DEPTH-1:0] i_seq,
    input  logic        [   TIMER_W-1:0] i_hold,
    input  logic                         i_ref_issued,
    output logic                         o_issue_valid,
    output phy_cmd_t                     o_issue,
    output logic                         o_running,
    output logic                         o_ref_run,
    output logic                         o_ref_open,
    output logic                         o_done
);

  localparam int DELAY_W = 16;

  typedef enum logic [1:0] {
    INIT_IDLE = 2'd0,
    INIT_RUN  = 2'd1,
    INIT_DONE = 2'd2
  } init_state_e;

  init_state_e                state_r;
  init_state_e                state_nxt;
  logic        [INIT_IDX_W:0] index_r;
  logic        [INIT_IDX_W:0] index_nxt;
  logic        [INIT_IDX_W:0] last_r;
  logic        [INIT_IDX_W:0] last_nxt;
  logic        [ DELAY_W-1:0] wait_r;
  logic        [ DELAY_W-1:0] wait_nxt;
  logic        [ TIMER_W-1:0] hold_r;
  logic        [INIT_IDX_W:0] mrw_last_r;
  logic        [INIT_IDX_W:0] mrw_last_nxt;
  logic                       tail_r;
  logic                       mrw_last_fire;
  init_entry_t                entry;
  logic                       fire;
  logic        [   DELAY_W:0] delay_cycles;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  assign entry = i_seq[index_r[INIT_IDX_W-1:0]];
  assign fire = (state_r == INIT_RUN) && (wait_r == '0) && (hold_r == '0) && (index_r != last_r);

  // Delay in engine cycles, rounded up, at least one
  assign delay_cycles = ({1'b0, entry.delay} + (DELAY_W + 1)'(1)) >> 1;

  // Last MRW of the table, one past it when there is none
  always_comb begin
    mrw_last_nxt = (INIT_IDX_W + 1)'(INIT_DEPTH);
    for (int i = 0; i < INIT_DEPTH; i++) begin
      if ((INIT_IDX_W + 1)'(i) < i_len && i_seq[i].cmd == CMD_MRW) begin
        mrw_last_nxt = (INIT_IDX_W + 1)'(i);
      end
    end
  end

  always_comb begin
    state_nxt = state_r;
    index_nxt = index_r;
    last_nxt  = last_r;
    wait_nxt  = wait_r;

    unique case (state_r)
      INIT_IDLE: begin
        if (i_start) begin
          state_nxt = INIT_RUN;
          index_nxt = '0;
          wait_nxt = '0;
          last_nxt  = (i_len > (INIT_IDX_W + 1)'(INIT_DEPTH)) ?
                      (INIT_IDX_W + 1)'(INIT_DEPTH) : i_len;
        end
      end
      INIT_RUN: begin
        if (wait_r != '0) begin
          wait_nxt = wait_r - DELAY_W'(1);
        end else if (index_r == last_r) begin
          state_nxt = INIT_DONE;
        end else if (fire) begin
          index_nxt = index_r + (INIT_IDX_W + 1)'(1);
          wait_nxt  = (delay_cycles == '0) ? '0 : DELAY_W'(delay_cycles - (DELAY_W + 1)'(1));
        end
      end
      INIT_DONE: begin
      end
      default: begin
        state_nxt = INIT_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= INIT_IDLE;
      index_r <= '0;
      last_r  <= '0;
      wait_r  <= '0;
    end else begin
      state_r <= state_nxt;
      index_r <= index_nxt;
      last_r  <= last_nxt;
      wait_r  <= wait_nxt;
    end
  end

  // ==========================================================================
  // Refresh after the last MRW
  // ==========================================================================
  // The device counts refresh debt from the last MRW, so refresh runs from
  // that command on, in the waits of the rest of the table. An entry that
  // comes due holds refresh off, and it waits out i_hold after the last
  // refresh command, which covers every timer a refresh command starts.
  assign mrw_last_fire = fire && (index_r == mrw_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrw_last_r <= '0;
      tail_r     <= 1'b0;
      hold_r     <= '0;
    end else begin
      if (state_r == INIT_IDLE && i_start) begin
        mrw_last_r <= mrw_last_nxt;
      end
      if (mrw_last_fire) begin
        tail_r <= 1'b1;
      end
      if (i_ref_issued) begin
        hold_r <= i_hold;
      end else if (hold_r != '0) begin
        hold_r <= hold_r - TIMER_W'(1);
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    o_issue       = '0;
    o_issue.cmd   = entry.cmd;
    o_issue.bg    = entry.bg;
    o_issue.ba    = entry.ba;
    o_issue.row   = entry.row;
    o_issue.col   = entry.col;
    o_issue_valid = fire && (entry.cmd != CMD_NOP);
    if (!o_issue_valid) begin
      o_issue = '0;
    end
  end

  assign o_running  = (state_r == INIT_RUN);
  assign o_done     = (state_r == INIT_DONE);
  assign o_ref_run  = (state_r == INIT_DONE) || tail_r || mrw_last_fire;
  assign o_ref_open = (state_r == INIT_RUN) && tail_r && (wait_r != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_index_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    index_r <= last_r && int'(last_r) <= INIT_DEPTH);
  a_done_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> o_done);
  a_issue_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |-> o_running);

  // refresh takes the wait of an entry, never its slot
  a_ref_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ref_issued |-> !fire && o_ref_open);
`endif

endmodule
