// Exhaustive check of the SECDED encoder and decoder against a reference model.
module mrw_secded_tb;
  import mrw_pkg::*;

  localparam int unsigned CW_W = TRIM_CW_W;
  localparam int unsigned DATA_W = TRIM_DATA_W;
  localparam int unsigned SWEEP_LANES = 64;  // decoders in the all-codeword sweep
  localparam int unsigned SWEEP_LANE_W = 6;
  localparam int unsigned SWEEP_STEPS = (1 << CW_W) / SWEEP_LANES;
  localparam int unsigned REPORT_LIMIT = 10;

  // REFERENCE MODEL
  // Written from the code definition: check bits at the powers of two, data bits at
  // the other positions in ascending order, bit 0 the parity of bits 21 to 1.
  function automatic bit is_check_position(int unsigned position);
    return (position & (position - 1)) == 0;
  endfunction

  function automatic logic [CW_W-1:0] ref_encode(logic [DATA_W-1:0] data);
    logic        [CW_W-1:0] cw;
    int unsigned            next_data;
    cw        = '0;
    next_data = 0;
    for (int unsigned position = 1; position < CW_W; position++) begin
      if (!is_check_position(position)) begin
        cw[position] = data[next_data];
        next_data++;
      end
    end
    for (int unsigned k = 0; (1 << k) < CW_W; k++) begin
      for (int unsigned position = 1; position < CW_W; position++) begin
        if (position != (1 << k) && ((position >> k) & 1) == 1) begin
          cw[1<<k] ^= cw[position];
        end
      end
    end
    for (int unsigned position = 1; position < CW_W; position++) begin
      cw[0] ^= cw[position];
    end
    return cw;
  endfunction

  function automatic logic [DATA_W-1:0] ref_extract(logic [CW_W-1:0] cw);
    logic        [DATA_W-1:0] data;
    int unsigned              next_data;
    data      = '0;
    next_data = 0;
    for (int unsigned position = 1; position < CW_W; position++) begin
      if (!is_check_position(position)) begin
        data[next_data] = cw[position];
        next_data++;
      end
    end
    return data;
  endfunction

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [CW_W-1:0]   cw;
    logic              corrected;
    logic              uncorrectable;
  } ref_result_t;

  function automatic ref_result_t ref_decode(logic [CW_W-1:0] cw);
    ref_result_t result;
    int unsigned syndrome;
    logic        parity;
    syndrome = 0;
    parity   = cw[0];
    for (int unsigned position = 1; position < CW_W; position++) begin
      if (cw[position]) begin
        syndrome ^= position;
      end
      parity ^= cw[position];
    end
    result.cw            = cw;
    result.corrected     = 1'b0;
    result.uncorrectable = 1'b0;
    if (parity && syndrome < CW_W) begin
      result.corrected    = 1'b1;
      result.cw[syndrome] = !cw[syndrome];
    end else if (parity || syndrome != 0) begin
      result.uncorrectable = 1'b1;
    end
    result.data = ref_extract(result.cw);
    return result;
  endfunction

  // ENCODER AND DECODERS UNDER TEST
  logic [DATA_W-1:0] data;
  logic [  CW_W-1:0] enc_cw;

  mrw_secded_enc u_enc (
      .enc_data_in     (data),
      .enc_codeword_out(enc_cw)
  );

  logic [DATA_W-1:0] clean_data;
  logic [  CW_W-1:0] clean_cw;
  logic              clean_single;
  logic              clean_double;

  mrw_secded_dec u_dec_clean (
      .dec_codeword_in (enc_cw),
      .dec_data_out    (clean_data),
      .dec_codeword_out(clean_cw),
      .dec_err_single  (clean_single),
      .dec_err_double  (clean_double)
  );

  // One decoder per single-bit flip
  logic [DATA_W-1:0] one_data  [CW_W];
  logic [  CW_W-1:0] one_cw    [CW_W];
  logic              one_single[CW_W];
  logic              one_double[CW_W];

  for (genvar i = 0; i < CW_W; i++) begin : g_one
    mrw_secded_dec u_dec (
        .dec_codeword_in (enc_cw ^ (CW_W'(1) << i)),
        .dec_data_out    (one_data[i]),
        .dec_codeword_out(one_cw[i]),
        .dec_err_single  (one_single[i]),
        .dec_err_double  (one_double[i])
    );
  end

  // One decoder per double-bit flip, upper triangle only
  logic [DATA_W-1:0] two_data  [CW_W][CW_W];
  logic [  CW_W-1:0] two_cw    [CW_W][CW_W];
  logic              two_single[CW_W][CW_W];
  logic              two_double[CW_W][CW_W];

  for (genvar i = 0; i < CW_W; i++) begin : g_two_i
    for (genvar j = 0; j < CW_W; j++) begin : g_two_j
      if (j > i) begin : g_pair
        mrw_secded_dec u_dec (
            .dec_codeword_in (enc_cw ^ (CW_W'(1) << i) ^ (CW_W'(1) << j)),
            .dec_data_out    (two_data[i][j]),
            .dec_codeword_out(two_cw[i][j]),
            .dec_err_single  (two_single[i][j]),
            .dec_err_double  (two_double[i][j])
        );
      end else begin : g_none
        assign two_data[i][j]   = '0;
        assign two_cw[i][j]     = '0;
        assign two_single[i][j] = 1'b0;
        assign two_double[i][j] = 1'b0;
      end
    end
  end

  // Decoders for the sweep over every 22-bit input
  logic [CW_W-SWEEP_LANE_W-1:0] sweep_base;
  logic [           DATA_W-1:0] sweep_data  [SWEEP_LANES];
  logic [             CW_W-1:0] sweep_cw    [SWEEP_LANES];
  logic                         sweep_single[SWEEP_LANES];
  logic                         sweep_double[SWEEP_LANES];

  for (genvar lane = 0; lane < SWEEP_LANES; lane++) begin : g_sweep
    mrw_secded_dec u_dec (
        .dec_codeword_in ({sweep_base, SWEEP_LANE_W'(lane)}),
        .dec_data_out    (sweep_data[lane]),
        .dec_codeword_out(sweep_cw[lane]),
        .dec_err_single  (sweep_single[lane]),
        .dec_err_double  (sweep_double[lane])
    );
  end

  // CHECKING
  int unsigned errors = 0;
  int unsigned checks_encode = 0;
  int unsigned checks_single = 0;
  int unsigned checks_double = 0;
  int unsigned checks_sweep = 0;

  task automatic report(string what, logic [CW_W-1:0] cw_in);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $error("%s: data 0x%04h codeword in 0x%06h", what, data, cw_in);
    end
  endtask

  task automatic check_word();
    logic [CW_W-1:0] golden;
    logic [CW_W-1:0] flipped;
    golden = ref_encode(data);

    // encoder and clean decode
    checks_encode++;
    if (enc_cw !== golden) report("encoder mismatch", enc_cw);
    if (clean_data !== data || clean_cw !== golden || clean_single !== 1'b0 ||
        clean_double !== 1'b0) begin
      report("clean word not passed through", golden);
    end

    // every single flip is corrected
    for (int unsigned i = 0; i < CW_W; i++) begin
      flipped = golden ^ (CW_W'(1) << i);
      checks_single++;
      if (one_data[i] !== data || one_cw[i] !== golden || one_single[i] !== 1'b1 ||
          one_double[i] !== 1'b0) begin
        report("single flip not corrected", flipped);
      end
    end

    // every double flip is flagged and left as it is
    for (int unsigned i = 0; i < CW_W; i++) begin
      for (int unsigned j = i + 1; j < CW_W; j++) begin
        flipped = golden ^ (CW_W'(1) << i) ^ (CW_W'(1) << j);
        checks_double++;
        if (two_double[i][j] !== 1'b1 || two_single[i][j] !== 1'b0 ||
            two_cw[i][j] !== flipped || two_data[i][j] !== ref_extract(
                flipped
            )) begin
          report("double flip not flagged", flipped);
        end
      end
    end
  endtask

  task automatic check_sweep();
    ref_result_t expected;
    logic [CW_W-1:0] cw_in;
    for (int unsigned lane = 0; lane < SWEEP_LANES; lane++) begin
      cw_in    = {sweep_base, SWEEP_LANE_W'(lane)};
      expected = ref_decode(cw_in);
      checks_sweep++;
      if (sweep_data[lane] !== expected.data || sweep_cw[lane] !== expected.cw ||
          sweep_single[lane] !== expected.corrected || sweep_double[lane] !== expected.uncorrectable) begin
        report("decoder differs from reference", cw_in);
      end
    end
  endtask

  initial begin
    string test_name;
    int    seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "secded_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 0;
    $display("%s seed %0d: exhaustive, the seed is not used", test_name, seed);

    // the reference itself must give even parity and a zero syndrome
    for (int unsigned value = 0; value < (1 << DATA_W); value += 4093) begin
      ref_result_t self_check;
      self_check = ref_decode(ref_encode(DATA_W'(value)));
      if (self_check.corrected || self_check.uncorrectable || self_check.data !== DATA_W'(value)) begin
        errors++;
        $error("reference model inconsistent at 0x%04h", value);
      end
    end

    sweep_base = '0;
    for (int unsigned value = 0; value < (1 << DATA_W); value++) begin
      data = DATA_W'(value);
      #1;
      check_word();
    end

    for (int unsigned step = 0; step < SWEEP_STEPS; step++) begin
      sweep_base = (CW_W - SWEEP_LANE_W)'(step);
      #1;
      check_sweep();
    end

    $display("checks: %0d encodes, %0d single flips, %0d double flips, %0d decodes of all inputs",
             checks_encode, checks_single, checks_double, checks_sweep);
    if (checks_encode != (1 << DATA_W) || checks_single != CW_W * (1 << DATA_W) ||
        checks_double != (CW_W * (CW_W - 1) / 2) * (1 << DATA_W) || checks_sweep != (1 << CW_W)) begin
      errors++;
      $error("check count differs from the planned sweep");
    end
    $display("errors: %0d", errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
