// SECDED decoder for one trim word, corrects one error and flags two.
module mrw_secded_dec
  import mrw_pkg::*;
(
    input  trim_cw_t   dec_codeword_in,
    output trim_data_t dec_data_out,
    output trim_cw_t   dec_codeword_out,
    output logic       dec_err_single,
    output logic       dec_err_double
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

  logic     [NUM_CHECK-1:0] syndrome;
  logic                     parity;
  logic                     syndrome_in_range;
  trim_cw_t                 flip_mask;

  // SYNDROME AND PARITY
  always_comb begin
    for (int unsigned k = 0; k < NUM_CHECK; k++) begin
      syndrome[k] = ^(dec_codeword_in & POS_MASK[k]);
    end
    parity = ^dec_codeword_in;
  end

  // CLASSIFICATION
  // A syndrome of 0 with odd parity points at the overall parity bit itself.
  always_comb begin
    syndrome_in_range = (syndrome <= NUM_CHECK'(TRIM_CW_W - 1));
    dec_err_single    = parity && syndrome_in_range;
    dec_err_double    = (parity && !syndrome_in_range) || (!parity && (syndrome != '0));
  end

  // CORRECTION
  always_comb begin
    for (int unsigned p = 0; p < TRIM_CW_W; p++) begin
      flip_mask[p] = dec_err_single && (syndrome == NUM_CHECK'(p));
    end
    dec_codeword_out = dec_codeword_in ^ flip_mask;
  end

  // DATA EXTRACTION
  always_comb begin
    for (int unsigned i = 0; i < TRIM_DATA_W; i++) begin
      dec_data_out[i] = dec_codeword_out[DATA_POS[i]];
    end
  end

endmodule
