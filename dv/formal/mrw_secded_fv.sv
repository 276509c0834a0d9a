// SECDED decoder against an encoder written from the code definition.
module mrw_secded_fv
  import mrw_pkg::*;
(
    input trim_data_t       data,
    input logic       [4:0] flip_first,  // bit index, 22 or more means none
    input logic       [4:0] flip_second
);

  // DATA POSITIONS
  localparam int unsigned DATA_POS[TRIM_DATA_W] = '{
      3,
      5,
      6,
      7,
      9,
      10,
      11,
      12,
      13,
      14,
      15,
      17,
      18,
      19,
      20,
      21
  };

  // REFERENCE ENCODER
  trim_cw_t codeword;

  always_comb begin
    codeword = '0;
    for (int unsigned i = 0; i < TRIM_DATA_W; i++) begin
      codeword[DATA_POS[i]] = data[i];
    end
    for (int unsigned k = 0; k < 5; k++) begin
      for (int unsigned p = 1; p < TRIM_CW_W; p++) begin
        if (p[k] && p != (1 << k)) codeword[1<<k] ^= codeword[p];
      end
    end
    codeword[0] = ^codeword[TRIM_CW_W-1:1];
  end

  // INJECTED FLIPS
  logic     first_valid;
  logic     second_valid;
  trim_cw_t flip_mask;
  trim_cw_t corrupted;

  assign first_valid  = flip_first < 5'(TRIM_CW_W);
  assign second_valid = flip_second < 5'(TRIM_CW_W) && flip_second != flip_first;

  always_comb begin
    flip_mask = '0;
    if (first_valid) flip_mask[flip_first] = 1'b1;
    if (second_valid) flip_mask[flip_second] = 1'b1;
  end

  assign corrupted = codeword ^ flip_mask;

  // UNITS UNDER PROOF
  trim_cw_t   enc_codeword_out;
  trim_data_t dec_data_out;
  trim_cw_t   dec_codeword_out;
  logic       dec_err_single;
  logic       dec_err_double;

  mrw_secded_enc u_enc (
      .enc_data_in     (data),
      .enc_codeword_out(enc_codeword_out)
  );

  mrw_secded_dec u_dec (
      .dec_codeword_in (corrupted),
      .dec_data_out    (dec_data_out),
      .dec_codeword_out(dec_codeword_out),
      .dec_err_single  (dec_err_single),
      .dec_err_double  (dec_err_double)
  );

  // OUTCOMES
  always_comb begin
    assert (enc_codeword_out == codeword);
    if (!first_valid && !second_valid) begin
      assert (!dec_err_single && !dec_err_double);
    end
    if (first_valid != second_valid) begin
      assert (dec_err_single && !dec_err_double);
    end
    if (!(first_valid && second_valid)) begin
      assert (dec_data_out == data && dec_codeword_out == codeword);
    end
    if (first_valid && second_valid) begin
      assert (dec_err_double);
    end
  end

endmodule
