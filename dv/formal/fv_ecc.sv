// ============================================================================
// fv_ecc.sv : formal harness for the one-word ECC decoder
// ============================================================================

module fv_ecc
  import evn_pkg::*;
(
    input logic [ECC_DATA_W-1:0] i_data,
    input logic [           5:0] i_first,
    input logic [           5:0] i_second
);

  // ==========================================================================
  // Stored words
  // ==========================================================================
  localparam int WORD_W = ECC_DATA_W + ECC_CHECK_W;

  logic [WORD_W-1:0] clean_word;
  logic [WORD_W-1:0] single_word;
  logic [WORD_W-1:0] double_word;

  assign clean_word  = {ecc_check(i_data), i_data};
  assign single_word = clean_word ^ (WORD_W'(1) << i_first);
  assign double_word = single_word ^ (WORD_W'(1) << i_second);

  // ==========================================================================
  // Decoders under proof
  // ==========================================================================
  logic [ECC_DATA_W-1:0] clean_data;
  logic                  clean_corrected;
  logic                  clean_uncorrectable;
  logic [ECC_DATA_W-1:0] single_data;
  logic                  single_corrected;
  logic                  single_uncorrectable;
  // The data out of a double error is not specified
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ECC_DATA_W-1:0] double_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  double_corrected;
  logic                  double_uncorrectable;

  evn_ecc_dec u_clean (
      .i_data         (clean_word[ECC_DATA_W-1:0]),
      .i_check        (clean_word[WORD_W-1:ECC_DATA_W]),
      .o_data         (clean_data),
      .o_corrected    (clean_corrected),
      .o_uncorrectable(clean_uncorrectable)
  );

  evn_ecc_dec u_single (
      .i_data         (single_word[ECC_DATA_W-1:0]),
      .i_check        (single_word[WORD_W-1:ECC_DATA_W]),
      .o_data         (single_data),
      .o_corrected    (single_corrected),
      .o_uncorrectable(single_uncorrectable)
  );

  evn_ecc_dec u_double (
      .i_data         (double_word[ECC_DATA_W-1:0]),
      .i_check        (double_word[WORD_W-1:ECC_DATA_W]),
      .o_data         (double_data),
      .o_corrected    (double_corrected),
      .o_uncorrectable(double_uncorrectable)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    assert (clean_data == i_data && !clean_corrected && !clean_uncorrectable);
    assert (single_data == i_data && single_corrected && !single_uncorrectable);
    if (i_first != i_second) begin
      assert (double_uncorrectable && !double_corrected);
    end
  end

endmodule
