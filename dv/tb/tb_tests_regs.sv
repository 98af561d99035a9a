// ============================================================================
// tb_tests_regs.sv : register field read-back test
// ============================================================================

// ==========================================================================
// Register map
// ==========================================================================
// Every RW register but CTRL, with its listed fields and reset value. The
// table counts are those of the timing table (23 entries), the init table
// (INIT_LEN up to 32) and the table id of a job descriptor (6 bits).
localparam int unsigned REGS_TIMING = 23;
localparam int unsigned REGS_INIT = 32;
localparam int unsigned REGS_TABLES = 64;
localparam int unsigned REGS_TOTAL = 20 + REGS_TIMING + 2 * REGS_INIT + 1 + 4 * REGS_TABLES;

localparam logic [15:0] REGS_CTRL = 16'h0008;
localparam logic [15:0] REGS_STATUS = 16'h000C;
localparam logic [15:0] REGS_INIT_LEN = 16'h0900;

typedef struct {
  logic [15:0] offset;
  string       name;
  logic [31:0] fields;
  logic [31:0] reset_value;
  logic [31:0] reset_known;
} regs_entry_t;

typedef enum {
  REGS_ONES,
  REGS_MIXED,
  REGS_ZEROS
} regs_pass_e;

regs_entry_t regs_map[$];
logic [31:0] regs_reset_read[$];
int unsigned regs_checked;
int unsigned regs_mismatches;

function automatic void regs_add(logic [15:0] offset, string name, logic [31:0] fields,
                                 logic [31:0] reset_value = '0, logic [31:0] reset_known = '1);
  regs_entry_t entry;
  entry.offset      = offset;
  entry.name        = name;
  entry.fields      = fields;
  entry.reset_value = reset_value;
  entry.reset_known = reset_known;
  regs_map.push_back(entry);
endfunction

function automatic void regs_build_map();
  regs_map.delete();

  // Host interface
  regs_add(16'h0014, "INT_ENABLE", 32'h0000_0007);
  regs_add(16'h0020, "RING_BASE_LO", 32'hFFFF_FFC0);
  regs_add(16'h0024, "RING_BASE_HI", 32'hFFFF_FFFF);
  regs_add(16'h0028, "RING_SIZE", 32'h0000_FFFF);
  regs_add(16'h0030, "RING_TAIL", 32'h0000_FFFF);
  regs_add(16'h0040, "CQ_BASE_LO", 32'hFFFF_FFE0);
  regs_add(16'h0044, "CQ_BASE_HI", 32'hFFFF_FFFF);
  regs_add(16'h0048, "CQ_SIZE", 32'h0000_FFFF);
  regs_add(16'h004C, "CQ_HEAD", 32'h0000_FFFF);

  // Address map masks
  regs_add(16'h0100, "MASK_CH0", 32'h0001_FFFF);
  regs_add(16'h0104, "MASK_CH1", 32'h0001_FFFF);
  regs_add(16'h0108, "MASK_BG0", 32'h0001_FFFF);
  regs_add(16'h010C, "MASK_BG1", 32'h0001_FFFF);
  regs_add(16'h0110, "MASK_BA0", 32'h0001_FFFF);
  regs_add(16'h0114, "MASK_BA1", 32'h0001_FFFF);

  // Refresh and scheduler settings
  // The map gives no encoding of the refresh mode, so the mode bits of the
  // reset value are not checked.
  regs_add(16'h0200, "REF_CTRL", 32'h0101_FFF7, 32'h0000_4881, 32'hFFFF_FFF9);
  regs_add(16'h0204, "REF_IDLE", 32'hFFFF_FFFF);
  regs_add(16'h0208, "SCHED_AGE", 32'h0000_FFFF, 32'd256);
  regs_add(16'h020C, "SCHED_WMARK", 32'h0000_7F7F, 32'h0000_1030);
  regs_add(16'h0210, "HIST_CTRL", 32'h0000_000F, 32'd4);

  // Timing table
  for (int i = 0; i < REGS_TIMING; i++) begin
    regs_add(16'h0400 + 16'(4 * i), $sformatf("TIMING[%0d]", i), 32'h0000_FFFF, timing_reset[i]);
  end

  // Init table
  for (int i = 0; i < REGS_INIT; i++) begin
    regs_add(16'h0800 + 16'(8 * i), $sformatf("INIT[%0d] word 0", i), 32'hFFFF_3FFF);
    regs_add(16'h0804 + 16'(8 * i), $sformatf("INIT[%0d] word 1", i), 32'h0001_FFFF);
  end
  regs_add(REGS_INIT_LEN, "INIT_LEN", 32'h0000_003F);

  // Table descriptors
  for (int t = 0; t < REGS_TABLES; t++) begin
    regs_add(16'h1000 + 16'(16 * t), $sformatf("TABLE[%0d].BASE_LO", t), 32'hFFFF_FFE0);
    regs_add(16'h1004 + 16'(16 * t), $sformatf("TABLE[%0d].BASE_HI", t), 32'h0000_0003);
    regs_add(16'h1008 + 16'(16 * t), $sformatf("TABLE[%0d].ROWS", t), 32'hFFFF_FFFF);
    regs_add(16'h100C + 16'(16 * t), $sformatf("TABLE[%0d].GEOM", t), 32'h83FF_03FF);
  end
endfunction

// The mixed pattern differs from register to register, so a write that also
// lands on another register shows up there.
function automatic logic [31:0] regs_pattern(int unsigned index, regs_pass_e pass);
  logic [31:0] value;
  case (pass)
    REGS_ONES:  value = 32'hFFFF_FFFF;
    REGS_MIXED: value = 32'hA5A5_A5A5 ^ {2{16'(index)}};
    default:    value = 32'h0000_0000;
  endcase

  // INIT_LEN holds 0 to 32, so the ones pass writes 31 and the mixed pass
  // writes 32. Between them every bit of the field is set once.
  if (regs_map[index].offset == REGS_INIT_LEN) begin
    if (pass == REGS_ONES) value = 32'hFFFF_FFDF;
    if (pass == REGS_MIXED) value = 32'hA5A5_A5A0;
  end
  return value;
endfunction

// Each mismatch is printed and one failure is raised at the end, because a
// run in Verilator stops at its first $error.
task automatic regs_check(logic [15:0] offset, string name, string stimulus, logic [31:0] expected,
                          logic [31:0] known, output logic [31:0] data);
  reg_read(offset, data);
  regs_checked++;
  if ((data & known) !== (expected & known)) begin
    regs_mismatches++;
    $display("register mismatch: %s at 0x%04h: %s, expected 0x%08h under mask 0x%08h, read 0x%08h",
             name, offset, stimulus, expected, known, data);
  end
endtask

task automatic regs_ctrl(logic [31:0] value, logic [31:0] expected);
  logic [31:0] data;
  reg_write(REGS_CTRL, value);
  regs_check(REGS_CTRL, "CTRL", $sformatf("wrote 0x%08h", value), expected, '1, data);
endtask

// ==========================================================================
// Field read-back of every RW register
// ==========================================================================
task automatic test_reg_fields();
  logic [31:0] data;
  int unsigned polls;
  regs_pass_e passes[3] = '{REGS_ONES, REGS_MIXED, REGS_ZEROS};

  clear_env();
  evn_model_reset();
  evn_model_set_build(NUM_CHANNELS, NUM_BANKS);
  assert_reset(12);
  release_reset();
  wait_cycles(2);
  check_identity();
  regs_build_map();
  regs_checked    = 0;
  regs_mismatches = 0;
  if (regs_map.size() != REGS_TOTAL)
    fail($sformatf("register table holds %0d entries, not %0d", regs_map.size(), REGS_TOTAL));

  // Reset values
  regs_reset_read.delete();
  foreach (regs_map[i]) begin
    regs_check(regs_map[i].offset, regs_map[i].name, "after reset", regs_map[i].reset_value,
               regs_map[i].reset_known, data);
    regs_reset_read.push_back(data);
  end
  regs_check(REGS_CTRL, "CTRL", "after reset", 32'h0, '1, data);

  // Ones, mixed and zeros
  // Refresh does not run before the init sequence starts, so REF_CTRL and
  // the timing and init tables may take any value here. The ones pass puts
  // the refresh mode at 3, which the map leaves undefined, and sets the
  // self-refresh request. Both are restored before the sequence starts.
  foreach (passes[p]) begin
    foreach (regs_map[i]) reg_write(regs_map[i].offset, regs_pattern(i, passes[p]));
    foreach (regs_map[i]) begin
      logic [31:0] written;
      written = regs_pattern(i, passes[p]);
      regs_check(regs_map[i].offset, regs_map[i].name, $sformatf("wrote 0x%08h", written),
                 written & regs_map[i].fields, '1, data);
    end
  end

  // Reset state back
  foreach (regs_map[i]) reg_write(regs_map[i].offset, regs_reset_read[i]);

  // Init table of two MRW entries
  for (int i = 0; i < 2; i++) begin
    reg_write(16'h0800 + 16'(8 * i), (timing_reset[T_MRW] << 16) | 32'(CMD_MRW));
    reg_write(16'h0804 + 16'(8 * i), 32'(i + 1) << 8);
  end
  reg_write(REGS_INIT_LEN, 2);
  setup_ring();

  // CTRL last
  // ABORT clears ENABLE, so it is never written together with ENABLE, and
  // INIT_START is written only once. The ring is empty, so ENABLE starts
  // no work.
  regs_ctrl(32'hFFFF_FFFB, 32'h0000_0001);
  polls = 0;
  do begin
    wait_cycles(16);
    reg_read(REGS_STATUS, data);
    polls++;
    if (polls > 2000) $fatal(1, "STATUS.INIT_DONE not set after the init sequence");
  end while (!data[0]);
  regs_ctrl(32'hA5A5_A5A1, 32'h0000_0001);
  regs_ctrl(32'hFFFF_FFFC, 32'h0000_0000);
  regs_ctrl(32'h0000_0000, 32'h0000_0000);
  reg_expect(16'h002C, 0);
  if (u_host.read_bursts != 0)
    fail($sformatf("%0d host reads with an empty ring", u_host.read_bursts));

  // Read count and result
  $display("%0d registers, %0d reads checked, %0d mismatches", regs_map.size() + 1, regs_checked,
           regs_mismatches);
  if (regs_checked != 4 * REGS_TOTAL + 5)
    fail($sformatf("%0d register reads checked, not %0d", regs_checked, 4 * REGS_TOTAL + 5));
  if (regs_mismatches != 0) fail($sformatf("%0d register reads mismatched", regs_mismatches));
endtask
