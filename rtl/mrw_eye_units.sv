// Per-unit datapath of the eye search: pass counts, votes, runs, edge counts and centres.
module mrw_eye_units
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_UNITS   = 16,
    parameter int unsigned TAPS_PER_UI = 64
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  eye_op_e                  ctrl_unit_op,
    input  logic     [NUM_UNITS-1:0] ctrl_unit_pass_units,
    input  delay_t                   ctrl_unit_coarse_pos,
    input  eye_pos_t                 ctrl_unit_distance,
    input  logic     [          8:0] ctrl_unit_min_len,
    input  logic                     ctrl_unit_first_run,
    input  logic                     ctrl_unit_lead_point,
    input  logic     [          2:0] ctrl_unit_threshold,
    input  logic     [NUM_UNITS-1:0] seq_eye_pass,
    input  logic     [NUM_UNITS-1:0] seq_eye_unit_en,
    input  delay_t   [NUM_UNITS-1:0] seq_eye_center,
    output logic     [NUM_UNITS-1:0] unit_ctrl_found,
    output logic                     unit_ctrl_hit,
    output logic                     unit_ctrl_mask_empty,
    output logic     [NUM_UNITS-1:0] unit_probe_mask,
    output delay_t   [NUM_UNITS-1:0] unit_work_pos,
    output delay_t   [NUM_UNITS-1:0] unit_center,
    output delay_t   [NUM_UNITS-1:0] unit_low,
    output delay_t   [NUM_UNITS-1:0] unit_high,
    output logic     [         15:0] unit_signature
);

  // ---------------------------------------------------------------------
  // WIDTHS AND TYPES
  // ---------------------------------------------------------------------
  localparam int unsigned FIELD_W = EYE_FIELD_W;
  localparam int unsigned RUN_W = 8;
  localparam int unsigned MIN_LEN_W = 9;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned SIG_W = 16;
  localparam int unsigned DELAY_W = $bits(delay_t);
  localparam int unsigned BYTE_W = DELAY_W / 2;

  localparam logic [FIELD_W-1:0] TAPS = FIELD_W'(TAPS_PER_UI);
  localparam logic [FIELD_W-1:0] LAST_TAP = FIELD_W'(TAPS_PER_UI - 1);
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  localparam int unsigned UNIT_STATE_W = 5 + COUNT_W + 2 * RUN_W + 4 * DELAY_W + 2 * FIELD_W;
  localparam int unsigned STATE_W = NUM_UNITS * UNIT_STATE_W;
  localparam int unsigned FOLD_WORDS = (STATE_W + SIG_W - 1) / SIG_W;

  function automatic delay_t narrow(input eye_pos_t pos);
    delay_t short_pos;
    short_pos.ui  = pos.ui[BYTE_W-1:0];
    short_pos.tap = pos.tap[BYTE_W-1:0];
    return short_pos;
  endfunction

  function automatic delay_t increment_edge(input delay_t pos);
    delay_t next_pos;
    if (pos.tap == LAST_TAP[BYTE_W-1:0]) begin
      next_pos.ui  = pos.ui + BYTE_W'(1);
      next_pos.tap = '0;
    end else begin
      next_pos.ui  = pos.ui;
      next_pos.tap = pos.tap + BYTE_W'(1);
    end
    return next_pos;
  endfunction

  // A negative ui lies below every split point
  function automatic logic at_or_below(input eye_pos_t pos, input delay_t limit);
    eye_pos_t wide_limit;
    wide_limit = eye_widen(limit);
    if (pos.ui[FIELD_W-1]) begin
      return 1'b1;
    end
    return (pos.ui < wide_limit.ui) || (pos.ui == wide_limit.ui && pos.tap <= wide_limit.tap);
  endfunction

  function automatic eye_pos_t increment(input eye_pos_t pos);
    eye_pos_t next_pos;
    if (pos.tap == LAST_TAP) begin
      next_pos.ui  = pos.ui + FIELD_W'(1);
      next_pos.tap = '0;
    end else begin
      next_pos.ui  = pos.ui;
      next_pos.tap = pos.tap + FIELD_W'(1);
    end
    return next_pos;
  endfunction

  // ---------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------
  logic [NUM_UNITS-1:0] probe_mask_q, probe_mask_d;
  logic [NUM_UNITS-1:0] vote_q, vote_d;
  logic [NUM_UNITS-1:0][COUNT_W-1:0] count_q, count_d;
  logic [NUM_UNITS-1:0][RUN_W-1:0] run_len_q, run_len_d;
  delay_t [NUM_UNITS-1:0] run_start_q, run_start_d;
  logic [NUM_UNITS-1:0][RUN_W-1:0] best_len_q, best_len_d;  // non-zero: found in this pass
  delay_t [NUM_UNITS-1:0] best_lo_q, best_lo_d;  // c_k1, then the left edge
  delay_t [NUM_UNITS-1:0] best_hi_q, best_hi_d;  // c_k2, then the right edge
  logic [NUM_UNITS-1:0] found_q, found_d;  // found in any pass
  logic [NUM_UNITS-1:0] run_lock_q, run_lock_d;  // first-run search: no run can be chosen
  logic [NUM_UNITS-1:0] left_flat_q, left_flat_d;  // first-run search: no left probe failed
  eye_pos_t [NUM_UNITS-1:0] work_q, work_d;
  delay_t [NUM_UNITS-1:0] center_q, center_d;  // m during the fine scans, then the centre

  logic probe_we;
  logic count_we;
  logic vote_we;
  logic [NUM_UNITS-1:0] unit_we;
  logic [NUM_UNITS-1:0] work_we;
  logic [NUM_UNITS-1:0] center_we;
  logic [NUM_UNITS-1:0] hit;
  logic [NUM_UNITS-1:0] fine_mask;
  logic restart;

  assign restart = ctrl_unit_op == EOP_RESTART || ctrl_unit_op == EOP_RECENTER;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      hit[u]       = best_len_q[u] != '0;
      fine_mask[u] = hit[u] && !work_q[u].ui[FIELD_W-1];
    end
  end

  // ---------------------------------------------------------------------
  // PROBE MASK, PASS COUNTS AND VOTES
  // ---------------------------------------------------------------------
  assign probe_we = restart || ctrl_unit_op == EOP_PASS || ctrl_unit_op == EOP_COARSE_MASK ||
      ctrl_unit_op == EOP_FINE_MASK;
  assign count_we = probe_we || ctrl_unit_op == EOP_COUNT;
  assign vote_we = restart || ctrl_unit_op == EOP_PASS || ctrl_unit_op == EOP_VOTE;

  always_comb begin
    probe_mask_d = '0;
    count_d      = count_q;
    vote_d       = '0;

    if (ctrl_unit_op == EOP_COARSE_MASK) begin
      probe_mask_d = ctrl_unit_pass_units;
    end else if (ctrl_unit_op == EOP_FINE_MASK) begin
      probe_mask_d = fine_mask;
    end

    if (probe_we) begin
      count_d = '0;
    end else if (ctrl_unit_op == EOP_COUNT) begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (seq_eye_pass[u] && probe_mask_q[u]) begin
          count_d[u] = count_q[u] + COUNT_W'(1);
        end
      end
    end

    if (ctrl_unit_op == EOP_VOTE) begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        vote_d[u] = probe_mask_q[u] && (count_q[u] >= ctrl_unit_threshold);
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
      count_q <= '0;
    end else if (count_we) begin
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
  // COARSE RUNS AND EDGE COUNTS
  // ---------------------------------------------------------------------
  // Coarse: the current run replaces the best one as soon as it qualifies
  // and is strictly longer, so a tie keeps the lower k1. In a first-run
  // search the lock keeps out the run that holds point 0, and every later
  // run once the chosen one has ended.
  // Fine: only positions at or below m count on the left and only those
  // above m on the right. The left edge starts at the first scan position
  // and moves up one tap for every counted fail, which gives a_L + 1 - n_L.
  // The right edge starts one below the first position and moves up for
  // every probe that is not counted or passes, which gives a_R + n_R - 1.
  // A rescan pass clears the runs of every unit but keeps the edges and the
  // found flags, so a unit found in an earlier pass is never touched again:
  // its votes are 0 and its best length stays 0.
  // A first-run unit that passes every probe of its left scan has shown no
  // transition, even when part of the scan lies below 0. It stays found until HALVE, so
  // it takes no rescan pass, and is then dropped with its centre and edges.
  always_comb begin
    run_len_d   = run_len_q;
    run_start_d = run_start_q;
    best_len_d  = best_len_q;
    best_lo_d   = best_lo_q;
    best_hi_d   = best_hi_q;
    found_d     = found_q;
    run_lock_d  = run_lock_q;
    left_flat_d = left_flat_q;
    unit_we     = '0;

    for (int u = 0; u < NUM_UNITS; u++) begin
      logic   [RUN_W-1:0] run_next;
      logic               low_side;
      delay_t             start_sel;

      run_next  = (run_len_q[u] == RUN_MAX) ? RUN_MAX : run_len_q[u] + RUN_W'(1);
      start_sel = (run_len_q[u] == '0) ? ctrl_unit_coarse_pos : run_start_q[u];
      low_side  = at_or_below(work_q[u], center_q[u]);

      unique case (ctrl_unit_op)
        EOP_RESTART: begin
          unit_we[u]     = 1'b1;
          run_len_d[u]   = '0;
          run_start_d[u] = '0;
          best_len_d[u]  = '0;
          best_lo_d[u]   = '0;
          best_hi_d[u]   = '0;
          found_d[u]     = 1'b0;
          run_lock_d[u]  = 1'b0;
          left_flat_d[u] = 1'b0;
        end

        // The given centre stands for both c_k1 and c_k2 of a run of one point
        EOP_RECENTER: begin
          unit_we[u]     = 1'b1;
          run_len_d[u]   = '0;
          run_start_d[u] = '0;
          best_len_d[u]  = RUN_W'(seq_eye_unit_en[u]);
          best_lo_d[u]   = seq_eye_unit_en[u] ? seq_eye_center[u] : '0;
          best_hi_d[u]   = seq_eye_unit_en[u] ? seq_eye_center[u] : '0;
          found_d[u]     = seq_eye_unit_en[u];
          run_lock_d[u]  = 1'b0;
          left_flat_d[u] = 1'b0;
        end

        EOP_PASS: begin
          unit_we[u]     = 1'b1;
          run_len_d[u]   = '0;
          run_start_d[u] = '0;
          best_len_d[u]  = '0;
          run_lock_d[u]  = 1'b0;
        end

        EOP_COARSE_RUN: begin
          unit_we[u] = 1'b1;
          if (vote_q[u]) begin
            run_len_d[u]   = run_next;
            run_start_d[u] = start_sel;
            if (ctrl_unit_lead_point) begin
              run_lock_d[u] = 1'b1;
            end else if (!run_lock_q[u] && MIN_LEN_W'(run_next) >= ctrl_unit_min_len &&
                         run_next > best_len_q[u]) begin
              best_len_d[u] = run_next;
              best_lo_d[u]  = start_sel;
              best_hi_d[u]  = ctrl_unit_coarse_pos;
            end
          end else begin
            run_len_d[u]  = '0;
            run_lock_d[u] = ctrl_unit_first_run && best_len_q[u] != '0;
          end
        end

        EOP_COARSE_END: begin
          unit_we[u] = 1'b1;
          found_d[u] = found_q[u] || hit[u];
        end

        // The start can lie below 0. Its ui wraps, which is harmless because
        // the left edge always ends at 0 or above.
        EOP_LEFT_START: begin
          if (hit[u]) begin
            unit_we[u]     = 1'b1;
            best_lo_d[u]   = narrow(increment(work_q[u]));
            left_flat_d[u] = ctrl_unit_first_run;
          end
        end

        EOP_RIGHT_START: begin
          if (hit[u]) begin
            unit_we[u]   = 1'b1;
            best_hi_d[u] = narrow(work_q[u]);
          end
        end

        // A position below 0 is outside the probe mask. It counts as a fail
        // for the edge but was never probed, so it keeps the flat flag.
        EOP_LEFT_EDGE: begin
          if (hit[u] && !vote_q[u]) begin
            unit_we[u] = 1'b1;
            if (probe_mask_q[u]) begin
              left_flat_d[u] = 1'b0;
            end
            if (low_side) begin
              best_lo_d[u] = increment_edge(best_lo_q[u]);
            end
          end
        end

        EOP_RIGHT_EDGE: begin
          if (hit[u] && (low_side || vote_q[u])) begin
            unit_we[u]   = 1'b1;
            best_hi_d[u] = increment_edge(best_hi_q[u]);
          end
        end

        EOP_HALVE: begin
          unit_we[u] = 1'b1;
          found_d[u] = found_q[u] && !left_flat_q[u];
        end

        default: begin
        end
      endcase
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
      run_lock_q  <= '0;
      left_flat_q <= '0;
    end else begin
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (unit_we[u]) begin
          run_len_q[u]   <= run_len_d[u];
          run_start_q[u] <= run_start_d[u];
          best_len_q[u]  <= best_len_d[u];
          best_lo_q[u]   <= best_lo_d[u];
          best_hi_q[u]   <= best_hi_d[u];
          found_q[u]     <= found_d[u];
          run_lock_q[u]  <= run_lock_d[u];
          left_flat_q[u] <= left_flat_d[u];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // FINE POSITIONS, SPLIT POINT AND CENTRE
  // ---------------------------------------------------------------------
  // Scan start is (edge - D) + 1 with D = S + F on the left and F on the
  // right, in split form: SUB takes the fields apart, BORROW adds T back to
  // a negative tap, START adds 1. The left scan runs SUB and BORROW twice,
  // for F and then S. A negative ui marks a position below 0.
  // Split point and centre: SUM adds the fields, CARRY folds the tap, and
  // {ui >> 1, (tap + (ui[0] ? T : 0)) >> 1} stays below T. The centre
  // register holds the split point of the units found in the pass until
  // CENTRE overwrites it after the last pass.
  always_comb begin
    work_d    = work_q;
    center_d  = center_q;
    work_we   = '0;
    center_we = '0;

    for (int u = 0; u < NUM_UNITS; u++) begin
      logic   [FIELD_W-1:0] half_base;
      delay_t               half;
      half_base = work_q[u].tap + (work_q[u].ui[0] ? TAPS : '0);
      half.ui   = work_q[u].ui[BYTE_W:1];
      half.tap  = BYTE_W'(half_base >> 1);

      unique case (ctrl_unit_op)
        EOP_RESTART, EOP_RECENTER: begin
          work_we[u]   = 1'b1;
          center_we[u] = 1'b1;
          work_d[u]    = '0;
          center_d[u]  = '0;
        end

        EOP_LEFT_LOAD: begin
          work_we[u] = 1'b1;
          work_d[u]  = eye_widen(best_lo_q[u]);
        end

        EOP_RIGHT_LOAD: begin
          work_we[u] = 1'b1;
          work_d[u]  = eye_widen(best_hi_q[u]);
        end

        EOP_STEP, EOP_LEFT_START, EOP_RIGHT_START: begin
          work_we[u] = 1'b1;
          work_d[u]  = increment(work_q[u]);
        end

        EOP_SUB: begin
          work_we[u]    = 1'b1;
          work_d[u].ui  = work_q[u].ui - ctrl_unit_distance.ui;
          work_d[u].tap = work_q[u].tap - ctrl_unit_distance.tap;
        end

        EOP_BORROW: begin
          if (work_q[u].tap[FIELD_W-1]) begin
            work_we[u]    = 1'b1;
            work_d[u].ui  = work_q[u].ui - FIELD_W'(1);
            work_d[u].tap = work_q[u].tap + TAPS;
          end
        end

        EOP_SUM: begin
          work_we[u]    = 1'b1;
          work_d[u].ui  = FIELD_W'(best_lo_q[u].ui) + FIELD_W'(best_hi_q[u].ui);
          work_d[u].tap = FIELD_W'(best_lo_q[u].tap) + FIELD_W'(best_hi_q[u].tap);
        end

        EOP_CARRY: begin
          work_we[u] = 1'b1;
          work_d[u]  = eye_carry_fix(work_q[u], TAPS);
        end

        EOP_SPLIT: begin
          if (hit[u]) begin
            center_we[u] = 1'b1;
            center_d[u]  = half;
          end
        end

        EOP_HALVE: begin
          center_we[u] = 1'b1;
          center_d[u]  = (found_q[u] && !left_flat_q[u]) ? half : '0;
        end

        default: begin
        end
      endcase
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
  assign unit_ctrl_found      = found_q;
  assign unit_ctrl_hit        = |hit;
  assign unit_ctrl_mask_empty = fine_mask == '0;
  assign unit_probe_mask      = probe_mask_q;
  assign unit_center          = center_q;
  assign unit_low             = best_lo_q;
  assign unit_high            = best_hi_q;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      unit_work_pos[u] = narrow(work_q[u]);
    end
  end

  // ---------------------------------------------------------------------
  // SIGNATURE
  // ---------------------------------------------------------------------
  logic [STATE_W-1:0] state_flat;
  logic [FOLD_WORDS*SIG_W-1:0] state_padded;

  assign state_flat = {
    probe_mask_q,
    vote_q,
    count_q,
    run_len_q,
    run_start_q,
    best_len_q,
    best_lo_q,
    best_hi_q,
    found_q,
    run_lock_q,
    left_flat_q,
    work_q,
    center_q
  };
  assign state_padded = (FOLD_WORDS * SIG_W)'(state_flat);

  always_comb begin
    unit_signature = '0;
    for (int w = 0; w < FOLD_WORDS; w++) begin
      unit_signature ^= state_padded[w*SIG_W+:SIG_W];
    end
  end

endmodule
