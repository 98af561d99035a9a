// ============================================================================
// evn_bfm_pkg.sv : transaction classes shared by the bus models
// ============================================================================

package evn_bfm_pkg;

  localparam int BEAT_BYTES = 32;

  // ==========================================================================
  // Host memory write beat, logged at the write response
  // ==========================================================================
  class host_write_beat;
    longint unsigned         addr;
    logic            [255:0] data;
    logic            [ 31:0] strb;
    logic            [  1:0] resp;
    longint unsigned         cycle;
  endclass

  // ==========================================================================
  // Host memory burst in flight
  // ==========================================================================
  class host_burst;
    logic            [3:0] id;
    longint unsigned       addr;
    int unsigned           len;
    int unsigned           beat;
    longint unsigned       ready_cycle;
    logic            [1:0] resp;
  endclass

  // ==========================================================================
  // Load window write burst
  // ==========================================================================
  class window_burst;
    logic            [  3:0] id;
    longint unsigned         addr;
    logic            [  7:0] len;
    logic            [  2:0] size;
    logic            [  1:0] burst;
    logic            [255:0] data         [$];
    logic            [ 31:0] strb         [$];
    logic            [  1:0] expect_resp;
    logic            [  1:0] resp;
    bit                      done;
    longint unsigned         accept_cycle;
  endclass

endpackage
