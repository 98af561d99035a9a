// ============================================================================
// tb_env.sv : testbench environment, bring-up and scoreboard
// ============================================================================

// ==========================================================================
// Tables and jobs
// ==========================================================================
class table_info;
  int unsigned     id;
  longint unsigned base;
  int unsigned     rows;
  int unsigned     dim;
  int unsigned     stride;
  int unsigned     bursts;
  bit              ecc;
endclass

class job_spec;
  int unsigned      table_id;
  bit               weighted;
  bit               abort_policy;
  bit               fence;
  int unsigned      bag_len                       [$];
  int unsigned      fixed_index                   [$];
  int unsigned      row_pool                      [$];
  int unsigned      index_override[int unsigned];
  int unsigned      offset_override[int unsigned];
  shortint unsigned weight_override[int unsigned];
  int unsigned      index_error_pos               [$];
  int unsigned      offset_error_bag              [$];
  int unsigned      weight_error_pos              [$];
  int unsigned      write_error_bag               [$];
  int unsigned      offs_shift;
  int unsigned      first_position;
  int unsigned      idx_shift;
  int unsigned      wgt_shift;
  int unsigned      out_shift;
  int               decrease_at_bag                    = -1;
endclass

class job_info;
  int unsigned      seq;
  int unsigned      ring_index;
  int unsigned      tag;
  longint unsigned  desc_addr;
  longint unsigned  out_addr;
  int unsigned      dim;
  int unsigned      num_bags;
  int unsigned      rows;
  bit               abort_allowed;
  bit               race;
  shortint unsigned old_vec       [$];
  bit               done;
  int unsigned      status;
  int unsigned      bags_written;
endclass

table_info tables[int unsigned];
job_info jobs[$];
int unsigned jobs_checked;
int unsigned ring_size;
int unsigned cq_size;
int unsigned ring_tail;
int unsigned cq_head;
longint unsigned data_ptr;
longint unsigned out_ptr;
int unsigned poll_gap = 48;
bit monitor_run;
bit reset_expected;
longint unsigned last_record_cycle;
longint unsigned last_clear_cycle;
int unsigned host_aborts_seen;
int unsigned ddr_returns_owed[NUM_CHANNELS];
int unsigned ddr_early_commands[NUM_CHANNELS];
longint unsigned release_cycle;
longint unsigned release_host_reads;
longint unsigned release_host_writes;
longint unsigned window_beats_done;
logic [31:0] mask_shadow[6];

// ==========================================================================
// Timing table reset values, in tCK
// ==========================================================================
int unsigned timing_reset[TIMING_COUNT] = '{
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
int unsigned timing_now[TIMING_COUNT];

// Values a test programs in place of the reset values at every bring-up
int unsigned timing_set[int unsigned];

// ==========================================================================
// Failures
// ==========================================================================
function automatic void fail(string message);
  errors++;
  $error("%s", message);
endfunction

function automatic int unsigned total_errors();
  int unsigned sum;
  sum = errors + u_host.errors + u_axil.errors + u_win.errors;
  foreach (ddr_errors[c]) sum += ddr_errors[c];
  return sum;
endfunction

task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

// ==========================================================================
// Register access
// ==========================================================================
task automatic reg_write(logic [15:0] addr, logic [31:0] data);
  bit ok;
  u_axil.write(addr, data, ok);
  if (!ok && !reset_expected) fail($sformatf("register write 0x%04h cut off by reset", addr));
  if (addr == REG_INT_ENABLE) int_enable_shadow = (data[2:0] != 3'b000);
  if (ok && addr >= REG_MASK_CH0 && addr <= REG_MASK_BA1 && addr[1:0] == 2'b00)
    mask_shadow[(addr-REG_MASK_CH0)/4] = data & 32'h1_ffff;
  if (ok && addr == REG_CTRL && data[CTRL_CLEAR]) evn_model_ecc_clear();
endtask

task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
  bit ok;
  u_axil.read(addr, data, ok);
  if (!ok && !reset_expected) fail($sformatf("register read 0x%04h cut off by reset", addr));
endtask

task automatic reg_expect(logic [15:0] addr, logic [31:0] value, logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (value & mask)) begin
    fail($sformatf(
         "register 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, value, mask
         ));
  end
endtask

// ==========================================================================
// Host memory, mirrored into the model
// ==========================================================================
function automatic void host_write8(longint unsigned addr, byte unsigned value);
  u_host.write8(addr, value);
  evn_model_host_write8(addr, value);
endfunction

function automatic void host_write16(longint unsigned addr, logic [15:0] value);
  host_write8(addr, value[7:0]);
  host_write8(addr + 1, value[15:8]);
endfunction

function automatic void host_write32(longint unsigned addr, logic [31:0] value);
  for (int i = 0; i < 4; i++) host_write8(addr + i, value[8*i+:8]);
endfunction

function automatic void host_write64(longint unsigned addr, logic [63:0] value);
  for (int i = 0; i < 8; i++) host_write8(addr + i, value[8*i+:8]);
endfunction

function automatic logic [31:0] host_read32(longint unsigned addr);
  logic [31:0] value;
  for (int i = 0; i < 4; i++) value[8*i+:8] = u_host.read8(addr + i);
  return value;
endfunction

function automatic void host_read_error(longint unsigned addr);
  u_host.set_read_error(addr);
  evn_model_host_error(addr);
endfunction

function automatic void host_write_error(longint unsigned addr);
  u_host.set_write_error(addr);
  evn_model_host_write_error(addr);
endfunction

function automatic longint unsigned alloc_data(int unsigned bytes);
  longint unsigned addr;
  addr     = data_ptr;
  data_ptr = (data_ptr + bytes + 32 + 31) & ~64'h1f;
  return addr;
endfunction

function automatic longint unsigned alloc_out(int unsigned bytes);
  longint unsigned addr;
  addr    = out_ptr;
  out_ptr = (out_ptr + bytes + 64 + 31) & ~64'h1f;
  return addr;
endfunction

// ==========================================================================
// Random FP16 values
// ==========================================================================
function automatic logic [15:0] rand_fp16(int unsigned exp_low, int unsigned exp_high);
  logic [15:0] value;
  value[15]    = $urandom_range(1);
  value[14:10] = $urandom_range(exp_high, exp_low);
  value[9:0]   = $urandom;
  return value;
endfunction

function automatic logic [15:0] rand_weight();
  case ($urandom_range(
      9
  ))
    0:       return 16'h3c00;
    1:       return 16'h0000;
    default: return {1'b0, 5'($urandom_range(14, 5)), 10'($urandom)};
  endcase
endfunction

// ==========================================================================
// Window writes
// ==========================================================================
function automatic window_burst window_post(
    longint unsigned addr, logic [255:0] data[$], logic [31:0] strb[$], logic [1:0] burst = 2'b01,
    logic [2:0] size = 3'd5, logic [1:0] expect_resp = RESP_OKAY);
  window_burst b;
  b             = new();
  b.id          = $urandom_range(15);
  b.addr        = addr;
  b.len         = data.size() - 1;
  b.size        = size;
  b.burst       = burst;
  b.data        = data;
  b.strb        = strb;
  b.expect_resp = expect_resp;
  u_win.post(b);
  return b;
endfunction

// Mirror every completed window burst into the model in response order,
// which is the order of acceptance.
function automatic void mirror_window();
  while (u_win.completed.size() > 0) begin
    window_burst b;
    b = u_win.completed.pop_front();
    if (b.resp == RESP_OKAY && b.expect_resp == RESP_OKAY) begin
      for (int i = 0; i <= b.len; i++) begin
        evn_model_dev_write((b.addr & ~64'h1f) + 32 * i, b.data[i], b.strb[i]);
      end
      window_beats_done += b.len + 1;
    end
  end
endfunction

always @(posedge clk) mirror_window();

// Coalesce beats into INCR bursts that stop at 4 KB boundaries.
function automatic void window_beats(longint unsigned addr[$], logic [255:0] data[$],
                                     logic [31:0] strb[$], int unsigned max_len);
  int unsigned i;
  i = 0;
  while (i < addr.size()) begin
    logic [255:0] burst_data[$];
    logic [31:0] burst_strb[$];
    longint unsigned start;
    int unsigned len_cap;
    start   = addr[i];
    len_cap = (max_len > 1) ? $urandom_range(max_len, 1) : 1;
    burst_data.push_back(data[i]);
    burst_strb.push_back(strb[i]);
    i++;
    while (i < addr.size() && burst_data.size() < len_cap && addr[i] == addr[i-1] + 32 &&
             (addr[i] & 64'hfff) != 0) begin
      burst_data.push_back(data[i]);
      burst_strb.push_back(strb[i]);
      i++;
    end
    void'(window_post(start, burst_data, burst_strb));
  end
endfunction

// ==========================================================================
// Row records
// ==========================================================================
function automatic int unsigned record_burst_count(int unsigned dim, bit ecc = 1'b0);
  return ecc ? (4 + dim / 2 + 27) / 28 : (4 + dim / 2 + 31) / 32;
endfunction

function automatic void random_record(int unsigned dim, ref byte unsigned bytes[],
                                      input int unsigned exp_low = 11,
                                      input int unsigned exp_high = 17, input bit ecc = 1'b0);
  logic [15:0] scale;
  logic [15:0] bias;
  int unsigned size;
  bit [2559:0] plain;
  bit [2559:0] stored;
  size = record_burst_count(dim, ecc) * 32;
  bytes = new[size];
  scale = rand_fp16(exp_low, exp_high);
  bias = rand_fp16(exp_low, exp_high);
  bytes[0] = scale[7:0];
  bytes[1] = scale[15:8];
  bytes[2] = bias[7:0];
  bytes[3] = bias[15:8];
  for (int i = 4; i < size; i++) bytes[i] = $urandom;

  // The unused bytes of the last word and the padding words keep their junk
  if (ecc) begin
    for (int i = 0; i < size; i++) plain[8*i+:8] = bytes[i];
    evn_model_ecc_encode(dim, plain, stored);
    for (int i = 0; i < size; i++) bytes[i] = stored[8*i+:8];
  end
endfunction

// Loads records through the window, every row when rows is empty. Passes
// above one write junk first and then the record under complementary
// strobes, so the later write must win.
task automatic load_table(table_info t, int unsigned rows[$], int unsigned max_len = 16,
                          int unsigned passes = 1, bit wait_done = 1'b1);
  longint unsigned         addr [ $];
  logic            [255:0] data [ $];
  logic            [ 31:0] strb [ $];
  int unsigned             list [ $];
  byte unsigned            bytes[];
  if (rows.size() == 0) begin
    for (int unsigned r = 0; r < t.rows; r++) list.push_back(r);
  end else begin
    list = rows;
  end
  foreach (list[n]) begin
    random_record(t.dim, bytes, 11, 17, t.ecc);
    for (int k = 0; k < t.bursts; k++) begin
      logic [255:0] beat;
      for (int i = 0; i < 32; i++) beat[8*i+:8] = bytes[32*k+i];
      addr.push_back(t.base + 32 * (longint'(list[n]) * t.stride + k));
      data.push_back(beat);
    end
  end
  if (passes <= 1) begin
    foreach (addr[i]) strb.push_back('1);
    window_beats(addr, data, strb, max_len);
  end else begin
    logic [255:0] junk[$];
    logic [31:0] mask[$];
    logic [31:0] inverse[$];
    foreach (addr[i]) begin
      junk.push_back({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
                     });
      strb.push_back('1);
      mask.push_back($urandom);
      inverse.push_back(~mask[i]);
    end
    window_beats(addr, junk, strb, max_len);
    window_beats(addr, data, mask, max_len);
    window_beats(addr, data, inverse, max_len);
  end
  if (wait_done) u_win.wait_idle();
endtask

task automatic program_table(table_info t);
  logic [15:0] reg_base;
  reg_base = REG_TABLE_BASE + 16 * t.id;
  reg_write(reg_base + TABLE_BASE_LO, t.base[31:0] & ~32'h1f);
  reg_write(reg_base + TABLE_BASE_HI, 32'(t.base[33:32]));
  reg_write(reg_base + TABLE_ROWS, t.rows);
  reg_write(reg_base + TABLE_GEOM,
            (32'(t.ecc) << GEOM_ECC_BIT) | (t.stride << GEOM_STRIDE_LSB) | t.dim);
  evn_model_set_table(t.id, t.base, t.rows, t.dim, t.stride);
  evn_model_set_table_ecc(t.id, t.ecc);
endtask

function automatic table_info new_table(int unsigned id, longint unsigned base, int unsigned rows,
                                        int unsigned dim, int unsigned stride = 0, bit ecc = 1'b0);
  table_info t;
  t          = new();
  t.id       = id;
  t.base     = base;
  t.rows     = rows;
  t.dim      = dim;
  t.ecc      = ecc;
  t.bursts   = record_burst_count(dim, ecc);
  t.stride   = (stride == 0) ? t.bursts : stride;
  tables[id] = t;
  return t;
endfunction

task automatic add_table(int unsigned id, longint unsigned base, int unsigned rows,
                         int unsigned dim, int unsigned stride = 0, int unsigned max_len = 16,
                         int unsigned passes = 1, bit ecc = 1'b0);
  table_info   t;
  int unsigned every_row[$];
  t = new_table(id, base, rows, dim, stride, ecc);
  load_table(t, every_row, max_len, passes);
  program_table(t);
  $display("cycle %0d: table %0d loaded, %0d rows, D %0d, stride %0d%s", cycle, id, rows, dim,
           t.stride, ecc ? ", ECC" : "");
endtask

// ==========================================================================
// Stored bit flips
// ==========================================================================
// Flips go into the device models directly, never through the window, and
// into the reference model, which then computes results from the flipped
// bytes. The channel, bank group and bank bits follow the address map with
// the masks last written.
typedef struct {
  longint unsigned   addr;
  logic [BG_W-1:0]   bg;
  logic [BA_W-1:0]   ba;
  logic [ROW_W-1:0]  row;
  logic [COL_W-1:0]  col;
  logic [LINE_W-1:0] bits;
} flip_line_t;

flip_line_t flip_q[NUM_CHANNELS][$];

function automatic int unsigned log2_of(int unsigned value);
  int unsigned bits;
  bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
endfunction

function automatic void flip_place(longint unsigned addr, output int unsigned channel,
                                   output flip_line_t line);
  longint unsigned       burst;
  int unsigned           ch_bits;
  int unsigned           ba_bits;
  logic            [1:0] ch_field;
  logic            [1:0] bg_field;
  logic            [1:0] ba_field;
  ch_bits   = log2_of(NUM_CHANNELS);
  ba_bits   = log2_of(NUM_BANKS / NUM_BANK_GROUPS);
  burst     = addr >> 5;
  line.addr = addr & ~64'h1f;
  line.col  = burst[COL_W-1:0];
  burst     = burst >> COL_W;
  ch_field  = 2'(burst & ((1 << ch_bits) - 1));
  burst     = burst >> ch_bits;
  bg_field  = 2'(burst & 3);
  burst     = burst >> 2;
  ba_field  = 2'(burst & ((1 << ba_bits) - 1));
  burst     = burst >> ba_bits;
  line.row  = burst[ROW_W-1:0];
  for (int i = 0; i < 2; i++) begin
    ch_field[i] ^= ^(32'(line.row) & mask_shadow[i]);
    bg_field[i] ^= ^(32'(line.row) & mask_shadow[2+i]);
    ba_field[i] ^= ^(32'(line.row) & mask_shadow[4+i]);
  end
  channel = int'(ch_field) & ((1 << ch_bits) - 1);
  line.bg = bg_field;
  line.ba = BA_W'(int'(ba_field) & ((1 << ba_bits) - 1));
endfunction

// Waits until every window beat answered so far has been written to DRAM,
// so that a flip is not overwritten by a write still queued.
task automatic wait_window_landed(int unsigned timeout = 20_000);
  longint unsigned start;
  longint unsigned written;
  u_win.wait_idle();
  mirror_window();
  start = cycle;
  do begin
    @(posedge clk);
    written = 0;
    foreach (ddr_writes[c]) written += ddr_writes[c];
  end while (written < window_beats_done && cycle - start < timeout);
  if (written < window_beats_done)
    fail($sformatf(
         "%0d window beats answered, %0d written to DRAM after %0d cycles",
         window_beats_done,
         written,
         timeout
         ));
  wait_cycles(4);
endtask

// Inverts the set bits of the burst at a device byte address
task automatic flip_stored_bits(longint unsigned addr, logic [LINE_W-1:0] bits);
  flip_line_t  line;
  int unsigned channel;
  flip_place(addr, channel, line);
  line.bits = bits;
  flip_q[channel].push_back(line);
  for (int i = 0; i < LINE_W; i++) begin
    if (bits[i]) evn_model_dev_flip(line.addr + i / 8, i % 8);
  end
  while (flip_q[channel].size() > 0) @(posedge clk);
endtask

// Bit 0 to 63 of word w of a stored record, with 56 to 63 the check byte
task automatic flip_word_bit(table_info t, int unsigned row, int unsigned word,
                             int unsigned bit_index);
  longint unsigned addr;
  logic [LINE_W-1:0] bits;
  addr = t.base + 32 * longint'(row) * t.stride + 8 * word + bit_index / 8;
  bits = '0;
  bits[8*(addr%32)+bit_index%8] = 1'b1;
  flip_stored_bits(addr, bits);
endtask

// Outcome of a row in the reference model: uncorrectable, or the count of
// corrected words
function automatic bit row_uncorrectable(table_info t, int unsigned row);
  return evn_model_row_outcome(t.id, row) >> 31;
endfunction

function automatic int unsigned row_corrected_words(table_info t, int unsigned row);
  return evn_model_row_outcome(t.id, row) & 32'h7fff_ffff;
endfunction

// Both counters against the model, once every job has been checked
task automatic check_ecc_counters();
  logic [31:0] corrected;
  logic [31:0] uncorrectable;
  reg_read(REG_ECC_CORRECTED, corrected);
  reg_read(REG_ECC_UNCORRECTED, uncorrectable);
  if (corrected !== evn_model_ecc_corrected())
    fail($sformatf("ECC_CORRECTED reads %0d, model %0d", corrected, evn_model_ecc_corrected()));
  if (uncorrectable !== evn_model_ecc_uncorrected())
    fail($sformatf(
         "ECC_UNCORRECTED reads %0d, model %0d", uncorrectable, evn_model_ecc_uncorrected()));
  $display("ECC counters: %0d words corrected, %0d rows uncorrectable", corrected, uncorrectable);
endtask

// ==========================================================================
// Reset and bring-up
// ==========================================================================
// Reset moves on the falling edge, so a request can be presented in the
// first cycle after reset without racing the models' reset branches.
task automatic assert_reset(int unsigned cycles);
  @(negedge clk);
  rst_n             = 1'b0;
  int_enable_shadow = 1'b0;
  window_beats_done = 0;
  foreach (mask_shadow[i]) mask_shadow[i] = '0;
  repeat (cycles) @(negedge clk);
endtask

// The bus models read reset through their ports, which one simulator
// updates only after this process yields, so a request made in the same
// step would still see reset. Wait here, in that time step, until every
// model sees the release.
task automatic release_reset();
  rst_n         = 1'b1;
  release_cycle = cycle;
  wait (u_axil.i_rst_n && u_win.i_rst_n && u_host.i_rst_n);
endtask

// ==========================================================================
// Traffic at reset
// ==========================================================================
localparam int unsigned BUSY_TIMEOUT = 40_000;

// Waits for one cycle where every channel owes read returns, host reads and
// writes are open and window writes are unanswered.
task automatic wait_all_busy();
  longint unsigned start;
  bit              busy;
  start = cycle;
  do begin
    @(posedge clk);
    busy = !u_win.idle() && u_host.reads_outstanding > 0 && u_host.writes_outstanding > 0;
    foreach (ddr_returns_owed[c]) if (ddr_returns_owed[c] == 0) busy = 1'b0;
  end while (!busy && cycle - start < BUSY_TIMEOUT);
  if (!busy) fail("no cycle had every channel, the host port and the window busy at once");
endtask

// Releases reset with a register read and write, a window write and, if
// asked, a window read presented in the first cycle after it. Each address
// and the register write data must be taken at that edge. The window write
// precedes the init sequence, so it is answered with SLVERR.
task automatic first_cycle_access(logic [3:0] write_id, longint unsigned write_addr,
                                  logic [255:0] write_data, bit window_read = 1'b0,
                                  logic [3:0] read_id = '0, longint unsigned read_addr = 0,
                                  logic [7:0] read_len = '0);
  logic        [ 31:0] id_value;
  bit                  read_ok;
  bit                  write_ok;
  bit                  window_read_ok;
  window_burst         first_write;
  logic        [255:0] data           [$];
  logic        [ 31:0] strb           [$];
  data                    = '{write_data};
  strb                    = '{'1};
  first_write             = new();
  first_write.id          = write_id;
  first_write.addr        = write_addr;
  first_write.len         = 0;
  first_write.size        = 3'd5;
  first_write.burst       = 2'b01;
  first_write.data        = data;
  first_write.strb        = strb;
  first_write.expect_resp = RESP_SLVERR;
  window_read_ok          = 1'b1;
  release_reset();
  release_host_reads  = u_host.read_bursts;
  release_host_writes = u_host.write_bursts;
  u_win.post_now(first_write);
  fork
    u_axil.read(REG_ID, id_value, read_ok);
    u_axil.write(REG_RING_TAIL, 32'd1, write_ok);
    if (window_read) u_win.read_burst(read_id, read_addr, read_len, window_read_ok);
    begin
      @(posedge clk);
      if (!(axil_arvalid && axil_arready))
        fail("register read not accepted in the first cycle after reset");
      if (!(axil_awvalid && axil_awready))
        fail("register write address not accepted in the first cycle after reset");
      if (!(axil_wvalid && axil_wready))
        fail("register write data not accepted in the first cycle after reset");
      if (!(s_awvalid && s_awready))
        fail("window write address not accepted in the first cycle after reset");
      if (window_read && !(s_arvalid && s_arready))
        fail("window read address not accepted in the first cycle after reset");
      if (!(m_awready && m_wready && m_arready))
        $display("note: host memory not ready in the first cycle after reset");
      if (!(s_wvalid && s_wready))
        $display("note: window write data waited for its address after reset");
    end
  join
  u_win.wait_done(first_write);
  reset_expected = 1'b0;
  if (!read_ok || id_value !== ID_VALUE)
    fail($sformatf("ID read after reset gave 0x%08h", id_value));
  if (!write_ok) fail("RING_TAIL write after reset not completed");
  if (!window_read_ok) fail("window read after reset not completed");
  reg_expect(REG_RING_TAIL, 1, 32'hffff);
endtask

// Values off reset, as check_moved_values reads them back
task automatic set_moved_values();
  for (int i = 0; i < 6; i++) reg_write(REG_MASK_CH0 + 4 * i, 32'h1_0000 | ($urandom & 32'hffff));
  reg_write(REG_REF_IDLE, 32'hfff0_fff0);
  reg_write(REG_SCHED_AGE, 32'd900);
  reg_write(REG_SCHED_WMARK, (32'd8 << 8) | 32'(WQ_DEPTH - 4));
  reg_write(REG_HIST_CTRL, 32'd2);
  set_timing(T_FAW, 30);
  set_timing(T_RRD, 6);
endtask

// Registers off their reset values, slow activates and slow host
// responses, so that work piles up in every channel
task automatic start_reset_traffic(int unsigned table_id);
  start_phase(ref_ctrl_value(1'b1, REF_PER_BANK, 6, 4, 3));
  set_moved_values();
  set_phy_latency(20, 60);
  u_host.read_latency_min  = 10;
  u_host.read_latency_max  = 50;
  u_host.write_latency_min = 30;
  u_host.write_latency_max = 90;
  u_host.b_valid_pct       = 30;
  u_host.out_of_order      = 1'b1;
  add_table(table_id, 34'h1_2340_0000, 1024, 256);
  check_moved_values(table_id);
  enable_engine();
endtask

// With CTRL.ENABLE clear after reset, the host port and the channels stay
// quiet. The host burst counts run on across resets, so the caller gives
// those taken at the release.
task automatic check_quiet_after_reset(longint unsigned host_reads, longint unsigned host_writes);
  wait_cycles(200);
  if (u_host.read_bursts != host_reads || u_host.write_bursts != host_writes) begin
    fail($sformatf(
         "host port issued %0d reads and %0d writes after reset with CTRL.ENABLE clear",
         u_host.read_bursts - host_reads,
         u_host.write_bursts - host_writes
         ));
  end
  foreach (ddr_early_commands[c]) begin
    if (ddr_early_commands[c] != 0) begin
      fail($sformatf(
           "channel %0d: %0d ACT, RD, WR or refresh commands after reset before the init sequence",
           c,
           ddr_early_commands[c]
           ));
    end
  end
endtask

// ==========================================================================
// Power-state entry
// ==========================================================================
// Waits in steps of 16 cycles until the device owes at least the level on
// every channel, or the timeout passes.
task automatic wait_device_debt(int level, int unsigned timeout, output bit reached);
  longint unsigned start;
  start = cycle;
  do begin
    wait_cycles(16);
    reached = 1'b1;
    foreach (ddr_debt_high[c]) if (ddr_debt_high[c] < level) reached = 1'b0;
  end while (!reached && cycle - start < timeout);
endtask

// An entry may come up to IDLE_ENTRY_EDGE cycles ahead of the idle time
// counted from the channel's last work.
localparam int unsigned IDLE_ENTRY_EDGE = 2;

function automatic void check_idle_time(string name, int unsigned channel, string command,
                                        longint unsigned at, longint unsigned last_work,
                                        int unsigned idle);
  if (at + IDLE_ENTRY_EDGE < last_work + idle) begin
    fail($sformatf(
         "%s: channel %0d %s %0d cycles after its last work, idle time %0d",
         name,
         channel,
         command,
         at - last_work,
         idle
         ));
  end
endfunction

function automatic void check_entry_debt(string name, int unsigned channel, string command,
                                         int owing, int ceiling);
  if (owing > ceiling) begin
    fail($sformatf(
         "%s: channel %0d %s with the device owing %0d, at most %0d allowed",
         name,
         channel,
         command,
         owing,
         ceiling
         ));
  end
endfunction

// ==========================================================================
// Jobs kept ahead of the engine
// ==========================================================================
// Every row a job names goes into the device models through the backdoor
// the first time. The row filter keeps rows off those that updates write,
// in the banks below full_banks, or in bank group 0.
typedef enum int {
  ROWS_NOT_UPDATED,
  ROWS_LOW_BANKS,
  ROWS_GROUP_ZERO
} row_filter_e;

bit          jobs_posting;
bit          perf_row_seen          [int unsigned];
bit          perf_update_row        [int unsigned];
int unsigned full_banks = NUM_BANKS;

function automatic job_spec backdoor_job(table_info t, row_filter_e filter, int unsigned bags,
                                         int unsigned bag_rows);
  job_spec s;
  s          = new();
  s.table_id = t.id;
  if (filter == ROWS_LOW_BANKS) s.weighted = 1'b1;
  if (filter == ROWS_GROUP_ZERO) s.weighted = $urandom_range(1);
  for (int b = 0; b < bags; b++) s.bag_len.push_back(bag_rows);
  for (int p = 0; p < bags * bag_rows; p++) begin
    int unsigned row;
    bit          keep;
    do begin
      row = $urandom_range(t.rows - 1);
      case (filter)
        ROWS_LOW_BANKS:  keep = flat_bank_of(t.base + 32 * longint'(row) * t.stride) < full_banks;
        ROWS_GROUP_ZERO: keep = gap_bank_group(t.base / 32 + longint'(row) * t.stride) == 0;
        default:         keep = !perf_update_row.exists(row);
      endcase
    end while (!keep);
    s.fixed_index.push_back(row);
    if (!perf_row_seen.exists(row)) begin
      perf_row_seen[row] = 1'b1;
      backdoor_record(t, row);
    end
  end
  return s;
endfunction

// Keeps a few jobs ahead of the engine while jobs_posting is set, so the
// tail after a measured window stays short.
task automatic post_jobs_ahead(table_info t, row_filter_e filter, int unsigned bags,
                               int unsigned bag_rows, int unsigned ahead);
  while (jobs_posting) begin
    if (jobs.size() - jobs_checked < ahead) begin
      job_spec s;
      s = backdoor_job(t, filter, bags, bag_rows);
      wait_cycles(2);
      run_jobs('{s});
    end else begin
      wait_cycles(32);
    end
  end
endtask

// Programs the table and enables the engine unless told they are done,
// then posts jobs ahead in a thread of its own. Rows of a table programmed
// here go through the backdoor again when a job first names them.
task automatic start_jobs_ahead(table_info t, row_filter_e filter, int unsigned bags,
                                int unsigned bag_rows, int unsigned ahead, bit set_table = 1'b1,
                                bit enable = 1'b1);
  if (set_table) begin
    perf_row_seen.delete();
    program_table(t);
  end
  if (enable) enable_engine();
  jobs_posting = 1'b1;
  fork
    post_jobs_ahead(t, filter, bags, bag_rows, ahead);
  join_none
endtask

function automatic void clear_env(bit keep_buffers = 1'b0);
  jobs.delete();
  jobs_checked      = 0;
  ring_tail         = 0;
  cq_head           = 0;
  host_aborts_seen  = 0;
  last_record_cycle = 0;
  last_clear_cycle  = 0;
  if (!keep_buffers) begin
    data_ptr = DATA_ADDR;
    out_ptr  = OUT_ADDR;
  end
  u_host.write_log.delete();
  u_host.read_error.delete();
  u_host.write_error.delete();
  for (int i = 0; i < TIMING_COUNT; i++) timing_now[i] = timing_reset[i];
  foreach (timing_set[i]) timing_now[i] = timing_set[i];
endfunction

task automatic set_timing(int unsigned index, int unsigned value);
  reg_write(REG_TIMING_BASE + 4 * index, value);
  timing_now[index] = value;
  timing_index = index;
  timing_value = value;
  ->timing_event;
  #0;
endtask

task automatic check_identity();
  reg_expect(REG_ID, ID_VALUE);
  reg_expect(REG_VERSION, VERSION_VALUE);
  reg_expect(REG_BUILD, {8'(ROB_KBYTES), 8'(RQ_DEPTH), 8'(NUM_BANKS), 8'(NUM_CHANNELS)});
endtask

// Delay of the last init entry in tCK, in place of a short random one
int unsigned init_last_delay = 0;
longint unsigned init_done_cycle;

task automatic run_init(int unsigned entries = 4);
  logic [31:0] status;
  int unsigned polls;
  for (int i = 0; i < entries; i++) begin
    logic [16:0] row;
    int unsigned delay;
    row   = {1'b0, 8'(i + 1), 8'($urandom)};
    delay = timing_now[T_MRW] + $urandom_range(8);
    if (i == entries - 1 && init_last_delay != 0) delay = init_last_delay;
    reg_write(REG_INIT_BASE + 8 * i, (delay << 16) | 32'(CMD_MRW));
    reg_write(REG_INIT_BASE + 8 * i + 4, 32'(row));
  end
  reg_write(REG_INIT_LEN, entries);
  reg_write(REG_CTRL, 32'(1) << CTRL_INIT_START);
  polls = 0;
  do begin
    wait_cycles(16);
    reg_read(REG_STATUS, status);
    polls++;
    if (polls > 2000 + init_last_delay / 32)
      $fatal(1, "STATUS.INIT_DONE not set after the init sequence");
  end while (!status[STATUS_INIT_DONE]);
  init_done_cycle = cycle;
  $display("cycle %0d: init sequence done", cycle);
endtask

// A window write ahead of the init sequence is refused with SLVERR.
task automatic pre_init_write();
  logic [255:0] data[$];
  logic [31:0] strb[$];
  window_burst b;
  data = '{{8{$urandom}}, {8{$urandom}}};
  strb = '{'1, '1};
  b = window_post(34'h0000_2000, data, strb, 2'b01, 3'd5, RESP_SLVERR);
  u_win.wait_done(b);
endtask

task automatic bring_up(bit program_timing = 1'b0, bit random_masks = 1'b0);
  check_identity();
  if (program_timing) begin
    for (int i = 0; i < TIMING_COUNT; i++) set_timing(i, timing_now[i]);
  end
  if (random_masks) begin
    for (int i = 0; i < 6; i++) reg_write(REG_MASK_CH0 + 4 * i, $urandom & 32'h1ffff);
  end
  pre_init_write();
  run_init();
endtask

task automatic setup_ring(int unsigned ring_entries = 16, int unsigned cq_entries = 16);
  ring_size = ring_entries;
  cq_size   = cq_entries;
  reg_write(REG_RING_BASE_LO, RING_ADDR[31:0]);
  reg_write(REG_RING_BASE_HI, RING_ADDR[63:32]);
  reg_write(REG_RING_SIZE, ring_size);
  reg_write(REG_CQ_BASE_LO, CQ_ADDR[31:0]);
  reg_write(REG_CQ_BASE_HI, CQ_ADDR[63:32]);
  reg_write(REG_CQ_SIZE, cq_size);
  reg_write(REG_CQ_HEAD, 0);
  reg_write(REG_INT_ENABLE, 32'h7);
  reg_expect(REG_RING_HEAD, 0);
  reg_expect(REG_CQ_TAIL, 0);
endtask

task automatic enable_engine();
  reg_write(REG_CTRL, 32'(1) << CTRL_ENABLE);
endtask

// Reset, model reset and bring-up shared by most tests.
task automatic start_env(bit program_timing = 1'b0, bit random_masks = 1'b0);
  clear_env();
  evn_model_reset();
  evn_model_set_build(NUM_CHANNELS, NUM_BANKS);
  rst_n = 1'b0;
  assert_reset(12);
  release_reset();
  wait_cycles(2);
  bring_up(program_timing, random_masks);
  setup_ring();
endtask

// ==========================================================================
// Full read queues beside a write table
// ==========================================================================
// Records of D = 32 take one burst and one reorder-buffer line each, so
// the line credits of a partition cover four read queues and the queues
// fill. Gathers go to the first bank group of every channel and stay
// posted ahead until jobs_posting is cleared. The write table holds one
// burst a row at a stride of one, so row r is burst r from its base, and
// one page of a channel holds 64 rows.
localparam int unsigned FULL_BAGS = 32;
localparam int unsigned FULL_BAG_ROWS = 64;
localparam int unsigned FULL_AHEAD = 3;
localparam int unsigned FULL_ROWS = 1 << 22;
localparam longint unsigned WRITE_BASE = 34'h1_0000_0000;
localparam int unsigned WRITE_ROWS = 65536;

// Returns once every read queue is half full, with the drain log cleared
// and running.
task automatic start_full_queues(string name, output table_info target);
  table_info gather;
  target = new_table(1, WRITE_BASE, WRITE_ROWS, 32, 1);
  program_table(target);
  gather     = new_table(0, 0, FULL_ROWS, 32, 1);
  full_banks = NUM_BANKS / NUM_BANK_GROUPS;
  start_jobs_ahead(gather, ROWS_LOW_BANKS, FULL_BAGS, FULL_BAG_ROWS, FULL_AHEAD);
  wait_queues_full(name, RQ_DEPTH / 2);
  drain_watch(1'b1);
endtask

// ==========================================================================
// Job construction
// ==========================================================================
function automatic job_spec new_spec(int unsigned table_id, int unsigned bags, int unsigned min_len,
                                     int unsigned max_len, bit weighted = 1'b0);
  job_spec s;
  s          = new();
  s.table_id = table_id;
  s.weighted = weighted;
  for (int b = 0; b < bags; b++) s.bag_len.push_back($urandom_range(max_len, min_len));
  return s;
endfunction

function automatic job_info build_job(job_spec s);
  job_info         j;
  table_info       t;
  int unsigned     bags;
  int unsigned     total;
  int unsigned     rows;
  int unsigned     dim;
  longint unsigned offs;
  longint unsigned idx;
  longint unsigned wgt;
  longint unsigned out;
  longint unsigned desc;
  int unsigned     sum;

  j    = new();
  bags = s.bag_len.size();
  rows = tables.exists(s.table_id) ? tables[s.table_id].rows : 0;
  dim  = tables.exists(s.table_id) ? tables[s.table_id].dim : 32;
  total = 0;
  foreach (s.bag_len[b]) total += s.bag_len[b];

  // Offsets
  offs = alloc_data(4 * (bags + 1) + 4) + 4 * $urandom_range(3) + s.offs_shift;
  sum  = s.first_position;
  for (int b = 0; b <= bags; b++) begin
    int unsigned value;
    value = s.offset_override.exists(b) ? s.offset_override[b] : sum;
    if (s.decrease_at_bag >= 0 && b == s.decrease_at_bag + 1 && sum > 0)
      value = sum - s.bag_len[b-1] - 1;
    host_write32(offs + 4 * b, value);
    if (b < bags) sum += s.bag_len[b];
  end

  // Indices and weights
  // Position p of the job sits at array entry first_position + p, because the
  // engine reads the arrays at OFFS[b] and OFFS[0] need not be zero.
  idx = alloc_data(4 * (s.first_position + total) + 4) + 4 * $urandom_range(7) + s.idx_shift;
  wgt = alloc_data(2 * (s.first_position + total) + 2) + 2 * $urandom_range(15) + s.wgt_shift;
  for (int p = 0; p < total; p++) begin
    int unsigned value;
    int unsigned entry;
    entry = s.first_position + p;
    if (s.index_override.exists(p)) value = s.index_override[p];
    else if (p < s.fixed_index.size()) value = s.fixed_index[p];
    else if (s.row_pool.size() > 0) value = s.row_pool[$urandom_range(s.row_pool.size()-1)];
    else value = (rows > 0) ? $urandom_range(rows - 1) : 0;
    host_write32(idx + 4 * entry, value);
    if (s.weighted) begin
      shortint unsigned weight;
      weight = s.weight_override.exists(p) ? s.weight_override[p] : rand_weight();
      host_write16(wgt + 2 * entry, weight);
    end
  end

  // Output buffer
  out = alloc_out(2 * dim * bags) + s.out_shift;

  // Error injection
  foreach (s.index_error_pos[i]) begin
    host_read_error(idx + 4 * (s.first_position + s.index_error_pos[i]));
  end
  foreach (s.offset_error_bag[i]) host_read_error(offs + 4 * s.offset_error_bag[i]);
  foreach (s.weight_error_pos[i]) begin
    host_read_error(wgt + 2 * (s.first_position + s.weight_error_pos[i]));
  end
  foreach (s.write_error_bag[i]) host_write_error(out + 2 * dim * s.write_error_bag[i]);

  // Descriptor
  j.seq        = jobs.size();
  j.ring_index = ring_tail;
  j.tag        = $urandom;
  desc         = RING_ADDR + 64 * ring_tail;
  host_write32(desc + 0, {21'd0, s.fence, s.abort_policy, s.weighted, 2'd0, 6'(s.table_id)});
  host_write32(desc + 4, bags);
  host_write64(desc + 8, offs);
  host_write64(desc + 16, idx);
  host_write64(desc + 24, wgt);
  host_write64(desc + 32, out);
  host_write32(desc + 40, j.tag);
  for (int i = 44; i < 64; i++) host_write8(desc + i, $urandom);

  j.desc_addr = desc;
  j.out_addr  = out;
  j.dim       = dim;
  j.num_bags  = bags;
  j.rows      = total;
  ring_tail   = (ring_tail + 1) % ring_size;
  $display("cycle %0d: job %0d in ring entry %0d, table %0d, %0d bags, %0d indices%s%s", cycle,
           j.seq, j.ring_index, s.table_id, bags, total, s.weighted ? ", weighted" : "",
           s.fence ? ", fenced" : "");
  jobs.push_back(j);
  return j;
endfunction

task automatic run_jobs(job_spec specs[$]);
  foreach (specs[i]) begin
    while (jobs.size() - jobs_checked >= ring_size - 1) wait_cycles(64);
    void'(build_job(specs[i]));
    reg_write(REG_RING_TAIL, ring_tail);
  end
endtask

logic [15:0] stuck_regs[7] = '{
    REG_STATUS,
    REG_RING_HEAD,
    REG_RING_TAIL,
    REG_CQ_HEAD,
    REG_CQ_TAIL,
    REG_INT_STATUS,
    REG_ERROR
};

task automatic wait_jobs(int unsigned timeout = 400_000);
  longint unsigned start;
  start = cycle;
  while (jobs_checked < jobs.size()) begin
    @(posedge clk);
    if (cycle - start > timeout) begin
      logic [31:0] value;
      monitor_run = 1'b0;
      report_stuck_job(jobs[jobs_checked]);
      foreach (stuck_regs[i]) begin
        reg_read(stuck_regs[i], value);
        $display("register 0x%04h reads 0x%08h", stuck_regs[i], value);
      end
      $fatal(1, "%0d of %0d jobs completed after %0d cycles", jobs_checked, jobs.size(), timeout);
    end
  end
endtask

// ==========================================================================
// Scoreboard
// ==========================================================================
function automatic logic [15:0] host_read16(longint unsigned addr);
  return {u_host.read8(addr + 1), u_host.read8(addr)};
endfunction

function automatic bit in_write_error(longint unsigned addr);
  return u_host.write_error.exists(addr & ~64'h1f);
endfunction

// Checks every logged beat of the job's output region against the model,
// then that each bag below the written count is present in full.
function automatic void check_vectors(job_info j, int unsigned model_bags, int unsigned must_have,
                                      bit allow_extra);
  host_write_beat  keep       [$];
  longint unsigned region_end;
  longint unsigned vec_bytes;
  int unsigned     bad_beats;
  vec_bytes  = 2 * j.dim;
  region_end = j.out_addr + vec_bytes * j.num_bags;
  bad_beats  = 0;

  foreach (u_host.write_log[i]) begin
    host_write_beat e;
    e = u_host.write_log[i];
    if (e.addr + 32 <= j.out_addr || e.addr >= region_end) begin
      keep.push_back(e);
      continue;
    end
    for (int k = 0; k < 32; k++) begin
      longint unsigned        byte_addr;
      int unsigned            bag;
      int unsigned            elem;
      logic            [15:0] expect_value;
      logic            [15:0] old_value;
      byte_addr = e.addr + k;
      if (!e.strb[k] || byte_addr < j.out_addr || byte_addr >= region_end) continue;
      bag  = (byte_addr - j.out_addr) / vec_bytes;
      elem = ((byte_addr - j.out_addr) % vec_bytes) / 2;
      if (bag >= must_have && !(allow_extra && bag < model_bags)) begin
        if (bad_beats++ < 4) begin
          fail($sformatf(
               "job %0d (ring %0d): vector write to bag %0d at 0x%0h, %0d bags written",
               j.seq,
               j.ring_index,
               bag,
               e.addr,
               must_have
               ));
        end
        break;
      end
      if (in_write_error(e.addr)) continue;
      expect_value = evn_model_vec(bag, elem);
      if (e.data[8*k+:8] !== (byte_addr[0] ? expect_value[15:8] : expect_value[7:0])) begin
        if (j.race) begin
          old_value = j.old_vec[bag*j.dim+elem];
          if (e.data[8*k+:8] === (byte_addr[0] ? old_value[15:8] : old_value[7:0])) continue;
        end
        if (bad_beats++ < 4) begin
          fail($sformatf(
               "job %0d (ring %0d): bag %0d element %0d byte %0d written 0x%02h, model 0x%04h",
               j.seq,
               j.ring_index,
               bag,
               elem,
               byte_addr[0],
               e.data[8*k+:8],
               expect_value
               ));
        end
      end
    end
  end
  u_host.write_log = keep;

  for (int unsigned b = 0; b < must_have; b++) begin
    bit matches_new;
    bit matches_old;
    bit missing;
    matches_new = 1'b1;
    matches_old = j.race;
    missing     = 1'b0;
    for (int unsigned elem = 0; elem < j.dim; elem++) begin
      longint unsigned        addr;
      logic            [15:0] value;
      addr = j.out_addr + vec_bytes * b + 2 * elem;
      if (in_write_error(addr)) continue;
      if (!u_host.written(addr) || !u_host.written(addr + 1)) begin
        missing = 1'b1;
        continue;
      end
      value = host_read16(addr);
      if (value !== evn_model_vec(b, elem)) matches_new = 1'b0;
      if (j.race && value !== j.old_vec[b*j.dim+elem]) matches_old = 1'b0;
    end
    if (missing) begin
      fail($sformatf(
           "job %0d (ring %0d): bag %0d of %0d written bags is not fully written",
           j.seq,
           j.ring_index,
           b,
           must_have
           ));
    end else if (!(matches_new || matches_old)) begin
      fail($sformatf(
           "job %0d (ring %0d): bag %0d differs from the model%s",
           j.seq,
           j.ring_index,
           b,
           j.race ? " before and after the racing update" : ""
           ));
    end
  end
endfunction

function automatic void check_record(job_info j, logic [31:0] record[8]);
  int unsigned model_bags;
  logic [31:0] expect_word[8];
  mirror_window();
  model_bags = evn_model_run_job(j.desc_addr, j.ring_index);
  for (int w = 0; w < 8; w++) expect_word[w] = evn_model_cpl(w);
  j.status       = record[0][3:0];
  j.bags_written = record[2];

  if (record[0][3:0] == ST_HOST_ABORT && j.abort_allowed) begin
    host_aborts_seen++;
    if (record[1] !== expect_word[1])
      fail(
          $sformatf(
          "job %0d: HOST_ABORT record tag 0x%08h, expected 0x%08h", j.seq, record[1], expect_word[1]
          ));
    if (record[2] > model_bags)
      fail($sformatf(
           "job %0d: HOST_ABORT record counts %0d bags, the model writes %0d",
           j.seq,
           record[2],
           model_bags
           ));
    if (record[5] !== 32'hffff_ffff)
      fail($sformatf("job %0d: HOST_ABORT record ABORT_POS 0x%08h", j.seq, record[5]));
    if (record[6] !== expect_word[6])
      fail($sformatf(
           "job %0d: HOST_ABORT record ring index %0d, expected %0d",
           j.seq,
           record[6],
           expect_word[6]
           ));
    if (record[7] !== 32'h0) fail($sformatf("job %0d: record word 7 is 0x%08h", j.seq, record[7]));
    check_vectors(j, model_bags, record[2], 1'b1);
    return;
  end

  for (int w = 0; w < 8; w++) begin
    if (record[w] !== expect_word[w]) begin
      fail($sformatf(
           "job %0d (ring %0d): completion word %0d is 0x%08h, model 0x%08h",
           j.seq,
           j.ring_index,
           w,
           record[w],
           expect_word[w]
           ));
    end
  end
  check_vectors(j, model_bags, model_bags, 1'b0);
endfunction

// ==========================================================================
// Completion monitor
// ==========================================================================
task automatic take_record(int unsigned entry);
  longint unsigned        addr;
  logic            [31:0] record[8];
  bit                     seen;
  int unsigned            waits;
  host_write_beat         keep  [$];
  job_info                j;

  addr  = CQ_ADDR + 32 * entry;
  seen  = 1'b0;
  waits = 0;
  while (!seen) begin
    foreach (u_host.write_log[i]) begin
      if (u_host.write_log[i].addr == addr) seen = 1'b1;
    end
    if (!seen) begin
      @(posedge clk);
      if (++waits > 5000) begin
        fail($sformatf("CQ_TAIL passed entry %0d but its record was never written", entry));
        break;
      end
    end
  end
  foreach (u_host.write_log[i]) begin
    host_write_beat e;
    e = u_host.write_log[i];
    if (e.addr == addr) begin
      if (e.cycle > last_record_cycle) last_record_cycle = e.cycle;
      if (e.strb !== '1)
        fail($sformatf("completion record %0d written with strobes 0x%08h", entry, e.strb));
    end else begin
      keep.push_back(e);
    end
  end
  u_host.write_log = keep;
  for (int w = 0; w < 8; w++) record[w] = host_read32(addr + 4 * w);

  if (jobs_checked >= jobs.size()) begin
    fail($sformatf(
         "completion record %0d with no job outstanding (ring index %0d)", entry, record[6]));
    return;
  end
  j = jobs[jobs_checked];

  // Racing updates must all be in the model before it runs the job.
  if (j.race) u_win.wait_idle();
  if (record[6] !== j.ring_index) begin
    fail($sformatf(
         "completion record %0d names ring entry %0d, expected %0d (ring order)",
         entry,
         record[6],
         j.ring_index
         ));
  end
  check_record(j, record);
  $display("cycle %0d: job %0d completed, status %0d, %0d bags written", cycle, j.seq,
           record[0][3:0], record[2]);
  j.done = 1'b1;
  jobs_checked++;
endtask

task automatic completion_monitor();
  logic [31:0] tail;
  logic [31:0] int_status;
  int unsigned taken;
  bit ok;
  forever begin
    wait_cycles(poll_gap);
    if (!monitor_run) continue;

    // A read that reset cuts off returns no data, so it is not checked
    u_axil.read(REG_CQ_TAIL, tail, ok);
    if (!ok) begin
      if (!reset_expected) fail("register read of CQ_TAIL cut off by reset");
      continue;
    end
    if (!monitor_run) continue;
    if (tail[15:0] >= cq_size)
      fail($sformatf("CQ_TAIL %0d outside a queue of %0d", tail[15:0], cq_size));
    taken = 0;
    while (cq_head != tail[15:0] && monitor_run) begin
      take_record(cq_head);
      cq_head = (cq_head + 1) % cq_size;
      reg_write(REG_CQ_HEAD, cq_head);
      taken++;
    end
    // A record committed after the last clear must leave JOB_DONE set.
    if (taken > 0 && monitor_run && last_record_cycle > last_clear_cycle) begin
      int unsigned polls;
      polls = 0;
      do begin
        reg_read(REG_INT_STATUS, int_status);
        polls++;
      end while (!int_status[INT_JOB_DONE] && polls < 50);
      if (!int_status[INT_JOB_DONE]) fail("INT_STATUS.JOB_DONE not set after a completion record");
      else if (int_enable_shadow && !irq)
        fail("INT_STATUS.JOB_DONE set and enabled, interrupt low");
      reg_write(REG_INT_STATUS, 32'(1) << INT_JOB_DONE);
      last_clear_cycle = u_host.cycle;
    end
  end
endtask

task automatic start_monitor();
  monitor_run = 1'b1;
  fork
    completion_monitor();
  join_none
endtask

function automatic void report_stuck_job(job_info j);
  int unsigned beats;
  longint unsigned region_end;
  region_end = j.out_addr + 2 * j.dim * j.num_bags;
  beats = 0;
  foreach (u_host.write_log[i]) begin
    if (u_host.write_log[i].addr >= j.out_addr && u_host.write_log[i].addr < region_end) beats++;
  end
  $display("oldest open job %0d (ring entry %0d): %0d of %0d vector beats written", j.seq,
           j.ring_index, beats, j.num_bags * j.dim / 16);
endfunction

// ==========================================================================
// End of test
// ==========================================================================
task automatic finish_test();
  logic [31:0] status;
  u_win.wait_idle();
  mirror_window();
  wait_jobs();
  monitor_run = 1'b0;
  wait_cycles(200);
  reg_read(REG_STATUS, status);
  if (status[STATUS_BUSY]) fail("STATUS.BUSY still set after the last completion");
  if (status[STATUS_HALTED]) fail("STATUS.HALTED set at the end");
  reg_expect(REG_ERROR, 0);
  reg_expect(REG_INT_STATUS, 0, 32'h6);
  if (status[STATUS_ABORTING]) fail("STATUS.ABORTING still set at the end");
  reg_write(REG_INT_STATUS, 32'h7);
  wait_cycles(4);
  reg_expect(REG_INT_STATUS, 0, 32'h1);
  if (irq) fail("interrupt high with INT_STATUS clear");
  foreach (u_host.write_log[i]) begin
    if (i < 4)
      fail($sformatf(
           "host write to 0x%0h outside every output buffer and record", u_host.write_log[i].addr));
  end
  $display("%0d jobs checked, %0d host read bursts, %0d host write bursts, %0d window writes",
           jobs_checked, u_host.read_bursts, u_host.write_bursts, u_win.writes_done);
  // The error exit is taken only on errors, because a process may run on
  // past $finish to the end of its time step (as in Verilator).
  if (total_errors() == 0) begin
    $display("TEST PASSED");
    $finish;
  end else begin
    $fatal(1, "%0d errors", total_errors());
  end
endtask
