// SECDED encoder for one trim word, extended Hamming (22,16).
module mrw_secded_enc
  import mrw_pkg::*;
(
    input  trim_data_t enc_data_in,
    output trim_cw_t   enc_codeword_out
);

  localparam int unsigned NUM_CHECK = 5;  // Hamming check bits, overall parity excluded

  // Hamming position of each data bit
  // verilog_format: off
  localparam int unsigned DATA_POS[TRIM_DATA_W] = '{
    3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 17, 18, 19, 20, 21
  };
  // verilog_format: on

  // Positions 1 to 21 whose index has bit k set
  localparam trim_cw_t POS_MASK[NUM_CHECK] = '{
      22'h2A_AAAA,  // bit 0
      22'h0C_CCCC,  // bit 1
      22'h30_F0F0,  // bit 2
      22'h00_FF00,  // bit 3
      22'h3F_0000  // bit 4
  };

  trim_cw_t data_placed;
  trim_cw_t hamming_word;

  // DATA PLACEMENT
  always_comb begin
    data_placed = '0;
    for (int unsigned i = 0; i < TRIM_DATA_W; i++) begin
      data_placed[DATA_POS[i]] = enc_data_in[i];
    end
  end

  // CHECK BITS
  always_comb begin
    hamming_word = data_placed;
    for (int unsigned k = 0; k < NUM_CHECK; k++) begin
      hamming_word[1<<k] = ^(data_placed & POS_MASK[k]);
    end
  end

  // OVERALL PARITY
  always_comb begin
    enc_codeword_out    = hamming_word;
    enc_codeword_out[0] = ^hamming_word[TRIM_CW_W-1:1];
  end

endmodule
