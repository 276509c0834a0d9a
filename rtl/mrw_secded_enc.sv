// SECDED encoder for one trim word, extended Hamming (22,16).
module mrw_secded_enc
  import mrw_pkg::*;
(
    input  trim_data_t enc_data_in,
    output trim_cw_t   enc_codeword_out
);

  // The package function is the one definition of the code, so constant tables
  // and this encoder cannot drift apart.
  assign enc_codeword_out = secded_encode(enc_data_in);

endmodule
