// ============================================================================
// evn_ecc_dec.sv : Hsiao (64,56) single-word decoder
// ============================================================================

module evn_ecc_dec
  import evn_pkg::*;
(
    input  logic [ ECC_DATA_W-1:0] i_data,
    input  logic [ECC_CHECK_W-1:0] i_check,
    output logic [ ECC_DATA_W-1:0] o_data,
    output logic                   o_corrected,
    output logic                   o_uncorrectable
);

  logic [ECC_CHECK_W-1:0] syndrome;
  logic [ ECC_DATA_W-1:0] flip;
  logic                   check_only;

  // Syndrome
  assign syndrome = i_check ^ ecc_check(i_data);

  // Data bit whose column matches
  always_comb begin
    for (int bit_index = 0; bit_index < ECC_DATA_W; bit_index++) begin
      flip[bit_index] = syndrome == ECC_COLUMNS[bit_index];
    end
  end

  // Every weight-three syndrome is a data column, so the other nonzero
  // syndromes are either one check bit or uncorrectable.
  assign check_only      = (syndrome & (syndrome - ECC_CHECK_W'(1))) == '0;
  assign o_data          = i_data ^ flip;
  assign o_uncorrectable = (syndrome != '0) && !check_only && !(|flip);
  assign o_corrected     = (syndrome != '0) && !o_uncorrectable;

endmodule
