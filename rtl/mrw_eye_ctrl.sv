// Pass and phase controller of the eye search: settings, setup, coarse grid and probe timing.
module mrw_eye_ctrl
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_UNITS   = 16,
    parameter int unsigned TAPS_PER_UI = 64
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     seq_eye_clear,
    input  logic                     seq_eye_start,
    input  logic     [NUM_UNITS-1:0] seq_eye_unit_en,
    input  delay_t                   seq_eye_range_start,
    input  logic     [          9:0] seq_eye_coarse_step,
    input  logic     [          7:0] seq_eye_min_run,
    input  logic     [          7:0] seq_eye_points,
    input  logic     [          2:0] seq_eye_passes,
    input  logic                     seq_eye_rescan,
    input  logic                     seq_eye_recenter,
    input  logic                     seq_eye_first_run,
    input  logic                     seq_eye_probe_ack,
    input  logic                     seq_eye_pass_valid,
    output logic                     eye_seq_probe_valid,
    output logic                     eye_seq_probe_uniform,
    output logic                     eye_seq_done,
    input  logic     [NUM_UNITS-1:0] unit_ctrl_found,
    input  logic                     unit_ctrl_hit,
    input  logic                     unit_ctrl_mask_empty,
    output eye_op_e                  ctrl_unit_op,
    output logic     [NUM_UNITS-1:0] ctrl_unit_pass_units,
    output delay_t                   ctrl_unit_coarse_pos,
    output eye_pos_t                 ctrl_unit_distance,
    output logic     [          8:0] ctrl_unit_min_len,
    output logic                     ctrl_unit_first_run,
    output logic                     ctrl_unit_lead_point,
    output logic     [          2:0] ctrl_unit_threshold,
    output logic     [         15:0] ctrl_signature
);

  // ---------------------------------------------------------------------
  // WIDTHS AND TYPES
  // ---------------------------------------------------------------------
  localparam int unsigned FIELD_W = EYE_FIELD_W;
  localparam int unsigned STEP_W = 10;  // reaches 2T = 512, the re-centre's S
  localparam int unsigned RUN_W = 8;
  localparam int unsigned POINT_W = 8;
  localparam int unsigned MIN_LEN_W = 9;  // reaches 256 when no run can qualify
  localparam int unsigned ACC_W = 10;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned SCAN_W = 10;  // S + 2F, up to 1022 with S at most 2T = 512
  localparam int unsigned SIG_W = 16;
  localparam int unsigned DELAY_W = $bits(delay_t);

  localparam logic [FIELD_W-1:0] TAPS = FIELD_W'(TAPS_PER_UI);
  localparam logic [MIN_LEN_W-1:0] MIN_LEN_CAP = MIN_LEN_W'(256);
  localparam logic [POINT_W-1:0] POINT_MAX = '1;

  typedef enum logic [2:0] {
    PH_IDLE   = 3'd0,
    PH_SETUP  = 3'd1,
    PH_COARSE = 3'd2,
    PH_LEFT   = 3'd3,
    PH_RIGHT  = 3'd4,
    PH_RESCAN = 3'd5,
    PH_CENTRE = 3'd6,
    PH_DONE   = 3'd7
  } phase_e;

  typedef enum logic [3:0] {
    ST_LOAD          = 4'd0,
    ST_SUB           = 4'd1,
    ST_BORROW        = 4'd2,
    ST_BUMP          = 4'd3,
    ST_MASK          = 4'd4,
    ST_OFFER         = 4'd5,
    ST_COLLECT       = 4'd6,
    ST_VOTE          = 4'd7,
    ST_TRACK         = 4'd8,
    ST_ADVANCE       = 4'd9,
    ST_SUM           = 4'd10,
    ST_CARRY         = 4'd11,
    ST_HALVE         = 4'd12,
    ST_SUB_COARSE    = 4'd13,
    ST_BORROW_COARSE = 4'd14
  } step_e;

  localparam int unsigned STATE_W = 3 + 4 + 2 * NUM_UNITS + STEP_W + RUN_W + POINT_W + COUNT_W +
      3 + DELAY_W + ACC_W + MIN_LEN_W + 4 * FIELD_W + 2 * SCAN_W + 2 * FIELD_W + POINT_W + COUNT_W;
  localparam int unsigned FOLD_WORDS = (STATE_W + SIG_W - 1) / SIG_W;

  // ---------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------
  phase_e phase_q, phase_d;
  step_e step_q, step_d;

  // search settings, taken at start; step and points halve and grow per pass
  logic [NUM_UNITS-1:0] unit_en_q;
  logic [NUM_UNITS-1:0] pass_units_q;
  logic [STEP_W-1:0] coarse_step_q;
  logic [RUN_W-1:0] min_run_q;
  logic [POINT_W-1:0] points_q;
  logic [COUNT_W-1:0] passes_q;
  logic rescan_q;
  logic recenter_q;  // no coarse phase, c_k1 = c_k2 = the given centre
  logic first_run_q;  // first qualifying run after a failing coarse point
  delay_t range_start_q;

  // setup loops
  logic [ACC_W-1:0] setup_acc_q, setup_acc_d;
  logic [MIN_LEN_W-1:0] min_len_q, min_len_d;
  eye_pos_t coarse_split_q, coarse_split_d;  // S as {ui, tap}
  eye_pos_t min_run_split_q, min_run_split_d;  // F as {ui, tap}
  logic [SCAN_W-1:0] scan_len_q;  // S + 2F, one more than the fine probes
  logic [SCAN_W-1:0] scan_pos_q, scan_pos_d;

  // coarse position and probe counters
  eye_pos_t coarse_pos_q, coarse_pos_d;
  logic [POINT_W-1:0] point_q, point_d;
  logic [COUNT_W-1:0] seen_q, seen_d;

  // ---------------------------------------------------------------------
  // DERIVED CONTROLS
  // ---------------------------------------------------------------------
  logic restart;
  logic settings_we;
  logic seen_we;
  logic setup_min_busy;
  logic setup_coarse_busy;
  logic setup_min_run_busy;
  logic setup_done;
  logic fine_phase;
  logic coarse_last;
  logic scan_last;
  logic scan_empty;
  logic rescan_due;
  logic [NUM_UNITS-1:0] missing;
  logic [STEP_W-1:0] half_step;
  logic [SCAN_W-1:0] min_run_twice;
  logic [POINT_W-1:0] grown_points;
  phase_e pass_end_phase;
  step_e pass_end_step;

  assign restart = seq_eye_clear || seq_eye_start;
  assign settings_we = restart || phase_q == PH_RESCAN;

  assign setup_min_busy = (min_len_q == '0 || setup_acc_q < ACC_W'(min_run_q)) &&
      (min_len_q != MIN_LEN_CAP);
  assign setup_coarse_busy = coarse_split_q.tap >= TAPS;
  assign setup_min_run_busy = min_run_split_q.tap >= TAPS;
  assign setup_done = !setup_min_busy && !setup_coarse_busy && !setup_min_run_busy;

  assign fine_phase = (phase_q == PH_LEFT) || (phase_q == PH_RIGHT);
  assign coarse_last = ({1'b0, point_q} + 9'd1) == {1'b0, points_q};
  assign scan_last = (scan_pos_q + SCAN_W'(1)) == scan_len_q;
  assign scan_empty = scan_len_q <= SCAN_W'(1);

  // Rescan pass: S' = floor(S / 2), N' = min(2N - 1, 255), over the units still missing.
  // found is final for the pass wherever this is used: after the right scan, or after a
  // coarse scan that found nothing.
  assign missing = unit_en_q & ~unit_ctrl_found;
  assign rescan_due = rescan_q && !recenter_q && coarse_step_q >= STEP_W'(2) && missing != '0;
  assign half_step = coarse_step_q >> 1;
  assign min_run_twice = SCAN_W'({seq_eye_min_run, 1'b0});
  assign grown_points = points_q[POINT_W-1] ? POINT_MAX :
      (points_q == '0) ? '0 : {points_q[POINT_W-2:0], 1'b0} - POINT_W'(1);
  assign pass_end_phase = rescan_due ? PH_RESCAN : PH_CENTRE;
  assign pass_end_step = rescan_due ? ST_LOAD : ST_SUM;

  // ---------------------------------------------------------------------
  // PHASE AND STEP CONTROL
  // ---------------------------------------------------------------------
  always_comb begin
    phase_d = phase_q;
    step_d  = step_q;

    unique case (phase_q)
      PH_IDLE: begin
        step_d = ST_LOAD;
      end

      PH_SETUP: begin
        if (setup_done) begin
          if (pass_units_q == '0 || (points_q == '0 && !recenter_q)) begin
            phase_d = PH_CENTRE;
            step_d  = ST_SUM;
          end else if (recenter_q) begin
            phase_d = PH_LEFT;
            step_d  = ST_SUM;
          end else begin
            phase_d = PH_COARSE;
            step_d  = ST_MASK;
          end
        end
      end

      PH_COARSE, PH_LEFT, PH_RIGHT: begin
        unique case (step_q)
          ST_SUM:           step_d = ST_CARRY;
          ST_CARRY:         step_d = ST_HALVE;
          ST_HALVE:         step_d = ST_LOAD;
          ST_LOAD:          step_d = ST_SUB;
          ST_SUB:           step_d = ST_BORROW;
          ST_BORROW:        step_d = (phase_q == PH_LEFT) ? ST_SUB_COARSE : ST_BUMP;
          ST_SUB_COARSE:    step_d = ST_BORROW_COARSE;
          ST_BORROW_COARSE: step_d = ST_BUMP;

          ST_BUMP: begin
            if (!scan_empty) begin
              step_d = ST_MASK;
            end else if (phase_q == PH_LEFT) begin
              phase_d = PH_RIGHT;
              step_d  = ST_LOAD;
            end else begin
              phase_d = pass_end_phase;
              step_d  = pass_end_step;
            end
          end

          // A fine probe with no unit at or above position 0 is not offered.
          ST_MASK: begin
            step_d = (fine_phase && unit_ctrl_mask_empty) ? ST_VOTE : ST_OFFER;
          end

          ST_OFFER: begin
            if (seq_eye_probe_ack) begin
              step_d = (passes_q == '0) ? ST_VOTE : ST_COLLECT;
            end
          end

          ST_COLLECT: begin
            if (seq_eye_pass_valid && (seen_q + COUNT_W'(1)) == passes_q) begin
              step_d = ST_VOTE;
            end
          end

          ST_VOTE:  step_d = ST_TRACK;
          ST_TRACK: step_d = ST_ADVANCE;

          ST_ADVANCE: begin
            if (phase_q == PH_COARSE) begin
              if (!coarse_last) begin
                step_d = ST_MASK;
              end else if (unit_ctrl_hit) begin
                phase_d = PH_LEFT;
                step_d  = ST_SUM;
              end else begin
                phase_d = pass_end_phase;
                step_d  = pass_end_step;
              end
            end else if (!scan_last) begin
              step_d = ST_MASK;
            end else if (phase_q == PH_LEFT) begin
              phase_d = PH_RIGHT;
              step_d  = ST_LOAD;
            end else begin
              phase_d = pass_end_phase;
              step_d  = pass_end_step;
            end
          end

          default: step_d = ST_LOAD;
        endcase
      end

      PH_RESCAN: begin
        phase_d = PH_SETUP;
        step_d  = ST_LOAD;
      end

      PH_CENTRE: begin
        unique case (step_q)
          ST_SUM:   step_d = ST_CARRY;
          ST_CARRY: step_d = ST_HALVE;
          default: begin
            phase_d = PH_DONE;
            step_d  = ST_LOAD;
          end
        endcase
      end

      PH_DONE: begin
        phase_d = PH_IDLE;
        step_d  = ST_LOAD;
      end

      default: begin
        phase_d = PH_IDLE;
        step_d  = ST_LOAD;
      end
    endcase

    if (seq_eye_clear) begin
      phase_d = PH_IDLE;
      step_d  = ST_LOAD;
    end else if (seq_eye_start) begin
      phase_d = PH_SETUP;
      step_d  = ST_LOAD;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      step_q  <= ST_LOAD;
    end else begin
      phase_q <= phase_d;
      step_q  <= step_d;
    end
  end

  // ---------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_en_q     <= '0;
      min_run_q     <= '0;
      passes_q      <= '0;
      rescan_q      <= 1'b0;
      recenter_q    <= 1'b0;
      first_run_q   <= 1'b0;
      range_start_q <= '0;
    end else if (restart) begin
      unit_en_q     <= seq_eye_clear ? '0 : seq_eye_unit_en;
      min_run_q     <= seq_eye_clear ? '0 : seq_eye_min_run;
      passes_q      <= seq_eye_clear ? '0 : seq_eye_passes;
      rescan_q      <= seq_eye_clear ? 1'b0 : seq_eye_rescan;
      recenter_q    <= seq_eye_clear ? 1'b0 : seq_eye_recenter;
      first_run_q   <= seq_eye_clear ? 1'b0 : seq_eye_first_run;
      range_start_q <= seq_eye_clear ? '0 : seq_eye_range_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_units_q  <= '0;
      coarse_step_q <= '0;
      points_q      <= '0;
      scan_len_q    <= '0;
    end else if (restart) begin
      pass_units_q  <= seq_eye_clear ? '0 : seq_eye_unit_en;
      coarse_step_q <= seq_eye_clear ? '0 : seq_eye_coarse_step;
      points_q      <= seq_eye_clear ? '0 : seq_eye_points;
      scan_len_q    <= seq_eye_clear ? '0 : SCAN_W'(seq_eye_coarse_step) + min_run_twice;
    end else if (phase_q == PH_RESCAN) begin
      pass_units_q  <= missing;
      coarse_step_q <= half_step;
      points_q      <= grown_points;
      scan_len_q    <= SCAN_W'(half_step) + SCAN_W'({min_run_q, 1'b0});
    end
  end

  // ---------------------------------------------------------------------
  // SETUP LOOPS
  // ---------------------------------------------------------------------
  // min_len = max(1, ceil(F / S)) by repeated addition of S, capped at 256.
  // S and F are split into {ui, tap} by repeated subtraction of T.
  always_comb begin
    setup_acc_d     = setup_acc_q;
    min_len_d       = min_len_q;
    coarse_split_d  = coarse_split_q;
    min_run_split_d = min_run_split_q;

    if (restart) begin
      setup_acc_d         = '0;
      min_len_d           = '0;
      coarse_split_d.ui   = '0;
      coarse_split_d.tap  = seq_eye_clear ? '0 : FIELD_W'(seq_eye_coarse_step);
      min_run_split_d.ui  = '0;
      min_run_split_d.tap = seq_eye_clear ? '0 : FIELD_W'(seq_eye_min_run);
    end else if (phase_q == PH_RESCAN) begin
      setup_acc_d         = '0;
      min_len_d           = '0;
      coarse_split_d.ui   = '0;
      coarse_split_d.tap  = FIELD_W'(half_step);
      min_run_split_d.ui  = '0;
      min_run_split_d.tap = FIELD_W'(min_run_q);
    end else if (phase_q == PH_SETUP) begin
      if (setup_min_busy) begin
        setup_acc_d = setup_acc_q + ACC_W'(coarse_step_q);
        min_len_d   = min_len_q + MIN_LEN_W'(1);
      end
      if (setup_coarse_busy) begin
        coarse_split_d.ui  = coarse_split_q.ui + FIELD_W'(1);
        coarse_split_d.tap = coarse_split_q.tap - TAPS;
      end
      if (setup_min_run_busy) begin
        min_run_split_d.ui  = min_run_split_q.ui + FIELD_W'(1);
        min_run_split_d.tap = min_run_split_q.tap - TAPS;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_acc_q     <= '0;
      min_len_q       <= '0;
      coarse_split_q  <= '0;
      min_run_split_q <= '0;
    end else if (settings_we || phase_q == PH_SETUP) begin
      setup_acc_q     <= setup_acc_d;
      min_len_q       <= min_len_d;
      coarse_split_q  <= coarse_split_d;
      min_run_split_q <= min_run_split_d;
    end
  end

  // ---------------------------------------------------------------------
  // COARSE POSITION AND SCAN COUNTERS
  // ---------------------------------------------------------------------
  // The coarse add is split over two cycles: the raw field sums in ADVANCE,
  // the carry fix in MASK.
  always_comb begin
    coarse_pos_d = coarse_pos_q;
    point_d      = point_q;
    scan_pos_d   = scan_pos_q;

    if (restart) begin
      coarse_pos_d.ui  = seq_eye_clear ? '0 : FIELD_W'(seq_eye_range_start.ui);
      coarse_pos_d.tap = seq_eye_clear ? '0 : FIELD_W'(seq_eye_range_start.tap);
      point_d          = '0;
      scan_pos_d       = '0;
    end else if (phase_q == PH_RESCAN) begin
      coarse_pos_d = eye_widen(range_start_q);
      point_d      = '0;
      scan_pos_d   = '0;
    end else if (phase_q == PH_COARSE && step_q == ST_ADVANCE) begin
      coarse_pos_d.ui  = coarse_pos_q.ui + coarse_split_q.ui;
      coarse_pos_d.tap = coarse_pos_q.tap + coarse_split_q.tap;
      point_d          = point_q + POINT_W'(1);
    end else if (phase_q == PH_COARSE && step_q == ST_MASK) begin
      coarse_pos_d = eye_carry_fix(coarse_pos_q, TAPS);
    end else if (fine_phase && step_q == ST_LOAD) begin
      scan_pos_d = SCAN_W'(1);
    end else if (fine_phase && step_q == ST_ADVANCE) begin
      scan_pos_d = scan_pos_q + SCAN_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_pos_q <= '0;
      point_q      <= '0;
      scan_pos_q   <= '0;
    end else begin
      coarse_pos_q <= coarse_pos_d;
      point_q      <= point_d;
      scan_pos_q   <= scan_pos_d;
    end
  end

  // Pass pulses of the probe on offer
  assign seen_we = restart || step_q == ST_MASK || step_q == ST_COLLECT;

  always_comb begin
    seen_d = seen_q;
    if (restart || step_q == ST_MASK) begin
      seen_d = '0;
    end else if (step_q == ST_COLLECT && seq_eye_pass_valid) begin
      seen_d = seen_q + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (seen_we) begin
      seen_q <= seen_d;
    end
  end

  // ---------------------------------------------------------------------
  // UNIT OPERATIONS
  // ---------------------------------------------------------------------
  always_comb begin
    ctrl_unit_op = EOP_NONE;
    if (seq_eye_start && seq_eye_recenter && !seq_eye_clear) begin
      ctrl_unit_op = EOP_RECENTER;
    end else if (restart) begin
      ctrl_unit_op = EOP_RESTART;
    end else if (phase_q == PH_RESCAN) begin
      ctrl_unit_op = EOP_PASS;
    end else if (phase_q == PH_CENTRE) begin
      unique case (step_q)
        ST_SUM:   ctrl_unit_op = EOP_SUM;
        ST_CARRY: ctrl_unit_op = EOP_CARRY;
        ST_HALVE: ctrl_unit_op = EOP_HALVE;
        default:  ctrl_unit_op = EOP_NONE;
      endcase
    end else if (phase_q == PH_COARSE || fine_phase) begin
      unique case (step_q)
        ST_SUM: ctrl_unit_op = EOP_SUM;
        ST_CARRY: ctrl_unit_op = EOP_CARRY;
        ST_HALVE: ctrl_unit_op = EOP_SPLIT;
        ST_LOAD: ctrl_unit_op = (phase_q == PH_LEFT) ? EOP_LEFT_LOAD : EOP_RIGHT_LOAD;
        ST_SUB, ST_SUB_COARSE: ctrl_unit_op = EOP_SUB;
        ST_BORROW, ST_BORROW_COARSE: ctrl_unit_op = EOP_BORROW;
        ST_BUMP: ctrl_unit_op = (phase_q == PH_LEFT) ? EOP_LEFT_START : EOP_RIGHT_START;
        ST_MASK: ctrl_unit_op = fine_phase ? EOP_FINE_MASK : EOP_COARSE_MASK;
        ST_COLLECT: ctrl_unit_op = seq_eye_pass_valid ? EOP_COUNT : EOP_NONE;
        ST_VOTE: ctrl_unit_op = EOP_VOTE;
        ST_TRACK: begin
          if (phase_q == PH_COARSE) begin
            ctrl_unit_op = EOP_COARSE_RUN;
          end else if (phase_q == PH_LEFT) begin
            ctrl_unit_op = EOP_LEFT_EDGE;
          end else begin
            ctrl_unit_op = EOP_RIGHT_EDGE;
          end
        end
        ST_ADVANCE: begin
          if (phase_q != PH_COARSE) begin
            ctrl_unit_op = EOP_STEP;
          end else if (coarse_last) begin
            ctrl_unit_op = EOP_COARSE_END;
          end else begin
            ctrl_unit_op = EOP_NONE;
          end
        end
        default: ctrl_unit_op = EOP_NONE;
      endcase
    end
  end

  // ---------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------
  assign eye_seq_probe_valid      = step_q == ST_OFFER;
  assign eye_seq_probe_uniform    = phase_q == PH_COARSE;
  assign eye_seq_done             = phase_q == PH_DONE;

  assign ctrl_unit_pass_units     = pass_units_q;
  assign ctrl_unit_coarse_pos.ui  = coarse_pos_q.ui[DELAY_W/2-1:0];
  assign ctrl_unit_coarse_pos.tap = coarse_pos_q.tap[DELAY_W/2-1:0];
  assign ctrl_unit_distance       = (step_q == ST_SUB_COARSE) ? coarse_split_q : min_run_split_q;
  assign ctrl_unit_min_len        = min_len_q;
  assign ctrl_unit_first_run      = first_run_q;
  assign ctrl_unit_lead_point     = first_run_q && point_q == '0;

  // a unit passes when its count exceeds floor(P / 2)
  assign ctrl_unit_threshold      = {1'b0, passes_q[2:1]} + COUNT_W'(1);

  // ---------------------------------------------------------------------
  // SIGNATURE
  // ---------------------------------------------------------------------
  logic [STATE_W-1:0] state_flat;
  logic [FOLD_WORDS*SIG_W-1:0] state_padded;

  assign state_flat = {
    phase_q,
    step_q,
    unit_en_q,
    pass_units_q,
    coarse_step_q,
    min_run_q,
    points_q,
    passes_q,
    rescan_q,
    recenter_q,
    first_run_q,
    range_start_q,
    setup_acc_q,
    min_len_q,
    coarse_split_q,
    min_run_split_q,
    scan_len_q,
    scan_pos_q,
    coarse_pos_q,
    point_q,
    seen_q
  };
  assign state_padded = (FOLD_WORDS * SIG_W)'(state_flat);

  always_comb begin
    ctrl_signature = '0;
    for (int w = 0; w < FOLD_WORDS; w++) begin
      ctrl_signature ^= state_padded[w*SIG_W+:SIG_W];
    end
  end

endmodule
