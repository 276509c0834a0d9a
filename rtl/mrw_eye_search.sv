// Eye search with majority votes, coarse run tracking, fine edge scans and centring.
module mrw_eye_search
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_UNITS   = 16,
    parameter int unsigned TAPS_PER_UI = 64
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   seq_eye_clear,
    input  logic                   seq_eye_start,
    input  logic   [NUM_UNITS-1:0] seq_eye_unit_en,
    input  delay_t                 seq_eye_range_start,
    input  logic   [          8:0] seq_eye_coarse_step,
    input  logic   [          7:0] seq_eye_min_run,
    input  logic   [          7:0] seq_eye_points,
    input  logic   [          2:0] seq_eye_passes,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   seq_eye_rescan,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   eye_seq_probe_valid,
    output logic                   eye_seq_probe_uniform,
    output logic   [NUM_UNITS-1:0] eye_seq_probe_mask,
    output delay_t [NUM_UNITS-1:0] eye_seq_probe_pos,
    input  logic                   seq_eye_probe_ack,
    input  logic                   seq_eye_pass_valid,
    input  logic   [NUM_UNITS-1:0] seq_eye_pass,
    output logic                   eye_seq_done,
    output logic   [NUM_UNITS-1:0] eye_seq_found,
    output delay_t [NUM_UNITS-1:0] eye_seq_center,
    output delay_t [NUM_UNITS-1:0] eye_seq_left,
    output delay_t [NUM_UNITS-1:0] eye_seq_right,
    output logic   [         15:0] eye_seq_signature
);

  // ---------------------------------------------------------------------
  // WIDTHS AND TYPES
  // ---------------------------------------------------------------------
  localparam int unsigned FIELD_W = 10;  // two's complement ui and tap of a work position
  localparam int unsigned STEP_W = 9;
  localparam int unsigned RUN_W = 8;
  localparam int unsigned POINT_W = 8;
  localparam int unsigned MIN_LEN_W = 9;  // reaches 256 when no run can qualify
  localparam int unsigned ACC_W = 10;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned SCAN_W = 10;  // S + F
  localparam int unsigned SIG_W = 16;
  localparam int unsigned DELAY_W = $bits(delay_t);

  localparam logic [FIELD_W-1:0] TAPS = FIELD_W'(TAPS_PER_UI);
  localparam logic [FIELD_W-1:0] LAST_TAP = FIELD_W'(TAPS_PER_UI - 1);
  localparam logic [MIN_LEN_W-1:0] MIN_LEN_CAP = MIN_LEN_W'(256);
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  typedef struct packed {
    logic [FIELD_W-1:0] ui;
    logic [FIELD_W-1:0] tap;
  } work_pos_t;

  typedef enum logic [2:0] {
    PH_IDLE   = 3'd0,
    PH_SETUP  = 3'd1,
    PH_COARSE = 3'd2,
    PH_LEFT   = 3'd3,
    PH_RIGHT  = 3'd4,
    PH_CENTRE = 3'd5,
    PH_DONE   = 3'd6
  } phase_e;

  typedef enum logic [3:0] {
    ST_LOAD    = 4'd0,
    ST_BUMP    = 4'd1,
    ST_SUB     = 4'd2,
    ST_BORROW  = 4'd3,
    ST_MASK    = 4'd4,
    ST_OFFER   = 4'd5,
    ST_COLLECT = 4'd6,
    ST_VOTE    = 4'd7,
    ST_TRACK   = 4'd8,
    ST_ADVANCE = 4'd9,
    ST_SUM     = 4'd10,
    ST_CARRY   = 4'd11,
    ST_HALVE   = 4'd12
  } step_e;

  localparam int unsigned FIXED_STATE_W = 3 + 4 + STEP_W + 8 + POINT_W + COUNT_W + ACC_W +
      MIN_LEN_W + 4 * FIELD_W + 2 * SCAN_W + 2 * FIELD_W + POINT_W + COUNT_W;
  localparam int unsigned UNIT_STATE_W = 3 + COUNT_W + 2 * RUN_W + 4 * DELAY_W + 2 + 2 * FIELD_W;
  localparam int unsigned STATE_W = FIXED_STATE_W + NUM_UNITS * UNIT_STATE_W;
  localparam int unsigned FOLD_WORDS = (STATE_W + SIG_W - 1) / SIG_W;

  function automatic work_pos_t widen(input delay_t pos);
    work_pos_t wide;
    wide.ui  = FIELD_W'(pos.ui);
    wide.tap = FIELD_W'(pos.tap);
    return wide;
  endfunction

  function automatic delay_t narrow(input work_pos_t pos);
    delay_t short_pos;
    short_pos.ui  = pos.ui[7:0];
    short_pos.tap = pos.tap[7:0];
    return short_pos;
  endfunction

  function automatic work_pos_t increment(input work_pos_t pos);
    work_pos_t next_pos;
    if (pos.tap == LAST_TAP) begin
      next_pos.ui  = pos.ui + FIELD_W'(1);
      next_pos.tap = '0;
    end else begin
      next_pos.ui  = pos.ui;
      next_pos.tap = pos.tap + FIELD_W'(1);
    end
    return next_pos;
  endfunction

  // Fold a tap sum in [0, 2T) back below T
  function automatic work_pos_t carry_fix(input work_pos_t pos);
    work_pos_t next_pos;
    logic [FIELD_W-1:0] over;
    over = pos.tap - TAPS;
    next_pos = pos;
    if (!over[FIELD_W-1]) begin
      next_pos.ui  = pos.ui + FIELD_W'(1);
      next_pos.tap = over;
    end
    return next_pos;
  endfunction

  // ---------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------
  phase_e phase_q, phase_d;
  step_e step_q, step_d;

  // search settings, taken at start
  logic [NUM_UNITS-1:0] unit_en_q;
  logic [STEP_W-1:0] coarse_step_q;
  logic [7:0] min_run_q;
  logic [POINT_W-1:0] points_q;
  logic [COUNT_W-1:0] passes_q;

  // setup loops
  logic [ACC_W-1:0] setup_acc_q, setup_acc_d;
  logic [MIN_LEN_W-1:0] min_len_q, min_len_d;
  work_pos_t coarse_split_q, coarse_split_d;  // S as {ui, tap}
  work_pos_t min_run_split_q, min_run_split_d;  // F as {ui, tap}
  logic [SCAN_W-1:0] scan_len_q;  // S + F, one more than the fine probes
  logic [SCAN_W-1:0] scan_pos_q, scan_pos_d;

  // coarse position
  work_pos_t coarse_pos_q, coarse_pos_d;
  logic [POINT_W-1:0] point_q, point_d;

  // probe and vote
  logic [NUM_UNITS-1:0] probe_mask_q, probe_mask_d;
  logic [COUNT_W-1:0] seen_q, seen_d;
  logic [NUM_UNITS-1:0] vote_q, vote_d;
  logic [NUM_UNITS-1:0][COUNT_W-1:0] count_q, count_d;

  // per unit
  logic [NUM_UNITS-1:0][RUN_W-1:0] run_len_q, run_len_d;
  delay_t [NUM_UNITS-1:0] run_start_q, run_start_d;
  logic [NUM_UNITS-1:0][RUN_W-1:0] best_len_q, best_len_d;
  delay_t [NUM_UNITS-1:0] best_lo_q, best_lo_d;  // c_k1, then the left edge
  delay_t [NUM_UNITS-1:0] best_hi_q, best_hi_d;  // c_k2, then the right edge
  logic [NUM_UNITS-1:0] found_q, found_d;
  logic [NUM_UNITS-1:0] edge_hit_q, edge_hit_d;
  work_pos_t [NUM_UNITS-1:0] work_q, work_d;
  delay_t [NUM_UNITS-1:0] center_q, center_d;
  logic [NUM_UNITS-1:0] unit_we;
  logic [NUM_UNITS-1:0] work_we;
  logic [NUM_UNITS-1:0] center_we;

  // ---------------------------------------------------------------------
  // DERIVED CONTROLS
  // ---------------------------------------------------------------------
  logic restart;
  logic setup_min_busy;
  logic setup_coarse_busy;
  logic setup_min_run_busy;
  logic setup_done;
  logic fine_phase;
  logic coarse_last;
  logic scan_last;
  logic scan_empty;
  logic any_best;
  logic [COUNT_W-1:0] vote_threshold;
  logic [RUN_W-1:0] window_len;
  logic probe_we;
  logic count_we;
  logic vote_we;

  assign restart = seq_eye_clear || seq_eye_start;

  assign setup_min_busy = (min_len_q == '0 || setup_acc_q < ACC_W'(min_run_q)) &&
      (min_len_q != MIN_LEN_CAP);
  assign setup_coarse_busy = coarse_split_q.tap >= TAPS;
  assign setup_min_run_busy = min_run_split_q.tap >= TAPS;
  assign setup_done = !setup_min_busy && !setup_coarse_busy && !setup_min_run_busy;

  assign fine_phase = (phase_q == PH_LEFT) || (phase_q == PH_RIGHT);
  assign coarse_last = ({1'b0, point_q} + 9'd1) == {1'b0, points_q};
  assign scan_last = (scan_pos_q + SCAN_W'(1)) == scan_len_q;
  assign scan_empty = scan_len_q <= SCAN_W'(1);
  assign any_best = |best_len_q;

  // a unit passes when its count exceeds floor(P / 2)
  assign vote_threshold = {1'b0, passes_q[2:1]} + COUNT_W'(1);
  assign window_len = (min_run_q == '0) ? RUN_W'(1) : min_run_q;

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
          if (points_q == '0 || unit_en_q == '0) begin
            phase_d = PH_CENTRE;
            step_d  = ST_SUM;
          end else begin
            phase_d = PH_COARSE;
            step_d  = ST_MASK;
          end
        end
      end

      PH_COARSE, PH_LEFT, PH_RIGHT: begin
        unique case (step_q)
          ST_LOAD: step_d = ST_BUMP;
          ST_BUMP: step_d = ST_SUB;
          ST_SUB:  step_d = ST_BORROW;

          ST_BORROW: begin
            if (!scan_empty) begin
              step_d = ST_MASK;
            end else if (phase_q == PH_LEFT) begin
              phase_d = PH_RIGHT;
              step_d  = ST_LOAD;
            end else begin
              phase_d = PH_CENTRE;
              step_d  = ST_SUM;
            end
          end

          // A fine probe with no unit at or above position 0 is not offered.
          ST_MASK: begin
            step_d = (probe_mask_d == '0) ? ST_VOTE : ST_OFFER;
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
              end else if (any_best) begin
                phase_d = PH_LEFT;
                step_d  = ST_LOAD;
              end else begin
                phase_d = PH_CENTRE;
                step_d  = ST_SUM;
              end
            end else if (!scan_last) begin
              step_d = ST_MASK;
            end else if (phase_q == PH_LEFT) begin
              phase_d = PH_RIGHT;
              step_d  = ST_LOAD;
            end else begin
              phase_d = PH_CENTRE;
              step_d  = ST_SUM;
            end
          end

          default: step_d = ST_LOAD;
        endcase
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
      coarse_step_q <= '0;
      min_run_q     <= '0;
      points_q      <= '0;
      passes_q      <= '0;
      scan_len_q    <= '0;
    end else if (restart) begin
      unit_en_q     <= seq_eye_clear ? '0 : seq_eye_unit_en;
      coarse_step_q <= seq_eye_clear ? '0 : seq_eye_coarse_step;
      min_run_q     <= seq_eye_clear ? '0 : seq_eye_min_run;
      points_q      <= seq_eye_clear ? '0 : seq_eye_points;
      passes_q      <= seq_eye_clear ? '0 : seq_eye_passes;
      scan_len_q    <= seq_eye_clear ? '0 : SCAN_W'(seq_eye_coarse_step) + SCAN_W'(seq_eye_min_run);
    end
  end

  // ---------------------------------------------------------------------
  // SETUP LOOPS
  // ---------------------------------------------------------------------
  // min_len = max(1, ceil(F / S)) by repeated addition of S, capped at 256.
  // S and F are split into {ui, tap} by repeated subtraction of T.
  always_comb begin
    setup_acc_d  = setup_acc_q;
    min_len_d    = min_len_q;
    coarse_split_d = coarse_split_q;
    min_run_split_d  = min_run_split_q;

    if (restart) begin
      setup_acc_d         = '0;
      min_len_d           = '0;
      coarse_split_d.ui   = '0;
      coarse_split_d.tap  = seq_eye_clear ? '0 : FIELD_W'(seq_eye_coarse_step);
      min_run_split_d.ui  = '0;
      min_run_split_d.tap = seq_eye_clear ? '0 : FIELD_W'(seq_eye_min_run);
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
      setup_acc_q  <= '0;
      min_len_q    <= '0;
      coarse_split_q <= '0;
      min_run_split_q  <= '0;
    end else if (restart || phase_q == PH_SETUP) begin
      setup_acc_q  <= setup_acc_d;
      min_len_q    <= min_len_d;
      coarse_split_q <= coarse_split_d;
      min_run_split_q  <= min_run_split_d;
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
      coarse_pos_d = seq_eye_clear ? '0 : widen(seq_eye_range_start);
      point_d      = '0;
      scan_pos_d   = '0;
    end else if (phase_q == PH_COARSE && step_q == ST_ADVANCE) begin
      coarse_pos_d.ui  = coarse_pos_q.ui + coarse_split_q.ui;
      coarse_pos_d.tap = coarse_pos_q.tap + coarse_split_q.tap;
      point_d          = point_q + POINT_W'(1);
    end else if (phase_q == PH_COARSE && step_q == ST_MASK) begin
      coarse_pos_d = carry_fix(coarse_pos_q);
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

  // ---------------------------------------------------------------------
  // PROBE MASK, PASS COUNTS AND VOTES
  // ---------------------------------------------------------------------
  assign probe_we = restart || step_q == ST_MASK;
  assign count_we = probe_we || step_q == ST_COLLECT;
  assign vote_we  = restart || step_q == ST_VOTE;

  always_comb begin
    probe_mask_d = '0;
    seen_d       = seen_q;
    count_d      = count_q;
    vote_d       = '0;

    if (!restart && phase_q == PH_COARSE) begin
      probe_mask_d = unit_en_q;
    end else if (!restart) begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        probe_mask_d[u] = found_q[u] && !work_q[u].ui[FIELD_W-1];
      end
    end

    if (probe_we) begin
      seen_d  = '0;
      count_d = '0;
    end else if (step_q == ST_COLLECT && seq_eye_pass_valid) begin
      seen_d = seen_q + COUNT_W'(1);
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (seq_eye_pass[u] && probe_mask_q[u]) begin
          count_d[u] = count_q[u] + COUNT_W'(1);
        end
      end
    end

    if (!restart) begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        vote_d[u] = probe_mask_q[u] && (count_q[u] >= vote_threshold);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_mask_q <= '0;
    end else if (probe_we) begin
      probe_mask_q <= probe_mask_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q  <= '0;
      count_q <= '0;
    end else if (count_we) begin
      seen_q  <= seen_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_q <= '0;
    end else if (vote_we) begin
      vote_q <= vote_d;
    end
  end

  // ---------------------------------------------------------------------
  // RUN TRACKING AND EDGES
  // ---------------------------------------------------------------------
  // Coarse: the current run replaces the best one as soon as it qualifies
  // and is strictly longer, so a tie keeps the lower k1.
  // Fine: a run of window_len passes sets the left edge once (lowest start)
  // and the right edge every time (highest end).
  always_comb begin
    run_len_d   = run_len_q;
    run_start_d = run_start_q;
    best_len_d  = best_len_q;
    best_lo_d   = best_lo_q;
    best_hi_d   = best_hi_q;
    found_d     = found_q;
    edge_hit_d  = edge_hit_q;
    unit_we     = '0;

    for (int u = 0; u < NUM_UNITS; u++) begin
      logic   [RUN_W-1:0] run_next;
      delay_t             here;
      delay_t             start_sel;

      here      = (phase_q == PH_COARSE) ? narrow(coarse_pos_q) : narrow(work_q[u]);
      run_next  = (run_len_q[u] == RUN_MAX) ? RUN_MAX : run_len_q[u] + RUN_W'(1);
      start_sel = (run_len_q[u] == '0) ? here : run_start_q[u];

      if (restart) begin
        unit_we[u]     = 1'b1;
        run_len_d[u]   = '0;
        run_start_d[u] = '0;
        best_len_d[u]  = '0;
        best_lo_d[u]   = '0;
        best_hi_d[u]   = '0;
        found_d[u]     = 1'b0;
        edge_hit_d[u]  = 1'b0;
      end else if (phase_q == PH_COARSE && step_q == ST_TRACK) begin
        unit_we[u] = 1'b1;
        if (vote_q[u]) begin
          run_len_d[u]   = run_next;
          run_start_d[u] = start_sel;
          if (MIN_LEN_W'(run_next) >= min_len_q && run_next > best_len_q[u]) begin
            best_len_d[u] = run_next;
            best_lo_d[u]  = start_sel;
            best_hi_d[u]  = here;
          end
        end else begin
          run_len_d[u] = '0;
        end
      end else if (phase_q == PH_COARSE && step_q == ST_ADVANCE && coarse_last) begin
        unit_we[u] = 1'b1;
        found_d[u] = best_len_q[u] != '0;
      end else if (fine_phase && step_q == ST_LOAD) begin
        unit_we[u]    = 1'b1;
        run_len_d[u]  = '0;
        edge_hit_d[u] = 1'b0;
      end else if (fine_phase && step_q == ST_TRACK && found_q[u]) begin
        unit_we[u] = 1'b1;
        if (vote_q[u]) begin
          run_len_d[u]   = run_next;
          run_start_d[u] = start_sel;
          if (run_next >= window_len) begin
            if (phase_q == PH_LEFT) begin
              if (!edge_hit_q[u]) begin
                best_lo_d[u]  = start_sel;
                edge_hit_d[u] = 1'b1;
              end
            end else begin
              best_hi_d[u] = here;
            end
          end
        end else begin
          run_len_d[u] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_len_q   <= '0;
      run_start_q <= '0;
      best_len_q  <= '0;
      best_lo_q   <= '0;
      best_hi_q   <= '0;
      found_q     <= '0;
      edge_hit_q  <= '0;
    end else begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (unit_we[u]) begin
          run_len_q[u]   <= run_len_d[u];
          run_start_q[u] <= run_start_d[u];
          best_len_q[u]  <= best_len_d[u];
          best_lo_q[u]   <= best_lo_d[u];
          best_hi_q[u]   <= best_hi_d[u];
          found_q[u]     <= found_d[u];
          edge_hit_q[u]  <= edge_hit_d[u];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // FINE POSITIONS AND CENTRE
  // ---------------------------------------------------------------------
  // Scan start is (edge + 1) - D with D = S on the left and F on the right,
  // in split form: BUMP adds 1, SUB takes the fields apart, BORROW adds T
  // back to a negative tap. A negative ui marks a position below 0.
  // Centre: SUM adds the fields, CARRY folds the tap, HALVE takes
  // {ui >> 1, (tap + (ui[0] ? T : 0)) >> 1}, which stays below T.
  always_comb begin
    work_d    = work_q;
    center_d  = center_q;
    work_we   = '0;
    center_we = '0;

    for (int u = 0; u < NUM_UNITS; u++) begin
      work_pos_t               distance;
      logic      [FIELD_W-1:0] half_base;

      distance  = (phase_q == PH_LEFT) ? coarse_split_q : min_run_split_q;
      half_base = work_q[u].tap + (work_q[u].ui[0] ? TAPS : '0);

      if (restart) begin
        work_we[u]   = 1'b1;
        center_we[u] = 1'b1;
        work_d[u]    = '0;
        center_d[u]  = '0;
      end else if (fine_phase) begin
        unique case (step_q)
          ST_LOAD: begin
            work_we[u] = 1'b1;
            work_d[u]  = widen((phase_q == PH_LEFT) ? best_lo_q[u] : best_hi_q[u]);
          end
          ST_BUMP, ST_ADVANCE: begin
            work_we[u] = 1'b1;
            work_d[u]  = increment(work_q[u]);
          end
          ST_SUB: begin
            work_we[u]    = 1'b1;
            work_d[u].ui  = work_q[u].ui - distance.ui;
            work_d[u].tap = work_q[u].tap - distance.tap;
          end
          ST_BORROW: begin
            if (work_q[u].tap[FIELD_W-1]) begin
              work_we[u]    = 1'b1;
              work_d[u].ui  = work_q[u].ui - FIELD_W'(1);
              work_d[u].tap = work_q[u].tap + TAPS;
            end
          end
          default: begin
          end
        endcase
      end else if (phase_q == PH_CENTRE) begin
        unique case (step_q)
          ST_SUM: begin
            work_we[u]    = 1'b1;
            work_d[u].ui  = FIELD_W'(best_lo_q[u].ui) + FIELD_W'(best_hi_q[u].ui);
            work_d[u].tap = FIELD_W'(best_lo_q[u].tap) + FIELD_W'(best_hi_q[u].tap);
          end
          ST_CARRY: begin
            work_we[u] = 1'b1;
            work_d[u]  = carry_fix(work_q[u]);
          end
          ST_HALVE: begin
            center_we[u] = 1'b1;
            if (found_q[u]) begin
              center_d[u].ui  = work_q[u].ui[8:1];
              center_d[u].tap = 8'(half_base >> 1);
            end else begin
              center_d[u] = '0;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_q   <= '0;
      center_q <= '0;
    end else begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (work_we[u]) begin
          work_q[u] <= work_d[u];
        end
        if (center_we[u]) begin
          center_q[u] <= center_d[u];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------
  assign eye_seq_probe_valid   = step_q == ST_OFFER;
  assign eye_seq_probe_uniform = phase_q == PH_COARSE;
  assign eye_seq_probe_mask    = probe_mask_q;
  assign eye_seq_done          = phase_q == PH_DONE;
  assign eye_seq_found         = found_q;
  assign eye_seq_center        = center_q;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      eye_seq_left[u]  = found_q[u] ? best_lo_q[u] : '0;
      eye_seq_right[u] = found_q[u] ? best_hi_q[u] : '0;
    end
  end

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (phase_q == PH_COARSE) begin
        eye_seq_probe_pos[u] = narrow(coarse_pos_q);
      end else if (probe_mask_q[u]) begin
        eye_seq_probe_pos[u] = narrow(work_q[u]);
      end else begin
        eye_seq_probe_pos[u] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // SIGNATURE
  // ---------------------------------------------------------------------
  logic [STATE_W-1:0] state_flat;
  logic [FOLD_WORDS*SIG_W-1:0] state_padded;

  assign state_flat = {
    phase_q,
    step_q,
    coarse_step_q,
    min_run_q,
    points_q,
    passes_q,
    setup_acc_q,
    min_len_q,
    coarse_split_q,
    min_run_split_q,
    scan_len_q,
    scan_pos_q,
    coarse_pos_q,
    point_q,
    seen_q,
    unit_en_q,
    probe_mask_q,
    vote_q,
    count_q,
    run_len_q,
    run_start_q,
    best_len_q,
    best_lo_q,
    best_hi_q,
    found_q,
    edge_hit_q,
    work_q,
    center_q
  };
  assign state_padded = (FOLD_WORDS * SIG_W)'(state_flat);

  always_comb begin
    eye_seq_signature = '0;
    for (int w = 0; w < FOLD_WORDS; w++) begin
      eye_seq_signature ^= state_padded[w*SIG_W+:SIG_W];
    end
  end

endmodule
