// ============================================================================
// evn_model_pkg.sv : DPI imports of the C transaction model
// ============================================================================

package evn_model_pkg;

  // ==========================================================================
  // Memories and errors
  // ==========================================================================
  import "DPI-C" function void evn_model_reset();
  import "DPI-C" function void evn_model_engine_reset();
  import "DPI-C" function void evn_model_set_build(
    int unsigned channels,
    int unsigned banks
  );
  import "DPI-C" function void evn_model_host_write8(
    longint unsigned addr,
    byte unsigned value
  );
  import "DPI-C" function byte unsigned evn_model_host_read8(longint unsigned addr);
  import "DPI-C" function void evn_model_host_error(longint unsigned addr);
  import "DPI-C" function void evn_model_host_write_error(longint unsigned addr);
  import "DPI-C" function void evn_model_dev_write(
    longint unsigned byte_addr,
    input bit [255:0] data,
    input bit [31:0] mask
  );
  import "DPI-C" function byte unsigned evn_model_dev_read8(longint unsigned byte_addr);
  import "DPI-C" function void evn_model_set_table(
    int unsigned id,
    longint unsigned base_bytes,
    int unsigned rows,
    int unsigned dim,
    int unsigned stride_units
  );
  import "DPI-C" function void evn_model_set_table_ecc(
    int unsigned id,
    int unsigned ecc
  );
  import "DPI-C" function void evn_model_dev_flip(
    longint unsigned byte_addr,
    int unsigned bit_index
  );

  // ==========================================================================
  // ECC records and counters
  // ==========================================================================
  import "DPI-C" function byte unsigned evn_model_ecc_check_byte(longint unsigned data);
  import "DPI-C" function int unsigned evn_model_record_bursts(
    int unsigned dim,
    int unsigned ecc
  );
  import "DPI-C" function void evn_model_ecc_encode(
    int unsigned dim,
    input bit [2559:0] plain,
    output bit [2559:0] stored
  );
  import "DPI-C" function int unsigned evn_model_row_outcome(
    int unsigned id,
    int unsigned index
  );
  import "DPI-C" function void evn_model_ecc_clear();
  import "DPI-C" function int unsigned evn_model_ecc_corrected();
  import "DPI-C" function int unsigned evn_model_ecc_uncorrected();

  // ==========================================================================
  // Jobs
  // ==========================================================================
  import "DPI-C" function int unsigned evn_model_run_job(
    longint unsigned desc_addr,
    int unsigned ring_index
  );
  import "DPI-C" function int unsigned evn_model_halted();
  import "DPI-C" function shortint unsigned evn_model_vec(
    int unsigned bag,
    int unsigned elem
  );
  import "DPI-C" function int unsigned evn_model_cpl(int unsigned word);
  import "DPI-C" function int unsigned evn_model_out_bytes();

  // ==========================================================================
  // Single bag
  // ==========================================================================
  import "DPI-C" function void evn_model_bag_begin(int unsigned dim);
  import "DPI-C" function void evn_model_bag_row(
    shortint unsigned weight,
    shortint unsigned scale,
    shortint unsigned bias,
    input bit [2047:0] nibbles
  );
  import "DPI-C" function shortint unsigned evn_model_bag_result(int unsigned elem);

endpackage
