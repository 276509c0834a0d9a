// Vref grid of the two-dimensional steps, scored from the eye search's edges.
module mrw_vref_search
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_UNITS    = 16,
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned TAPS_PER_UI  = 64
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               seq_vref_clear,
    input  logic                               seq_vref_start,
    input  vref_grid_t                         seq_vref_grid,
    input  logic                               seq_vref_per_lane,
    input  logic       [LANES_PER_CH-1:0][6:0] seq_vref_dflt,
    output logic                               vref_seq_point_valid,
    output logic       [LANES_PER_CH-1:0][6:0] vref_seq_code,
    output logic       [LANES_PER_CH-1:0]      vref_seq_group_mask,
    output logic                               vref_seq_uniform,
    output logic       [   NUM_UNITS-1:0]      vref_seq_unit_en,
    output logic                               vref_seq_halve,
    input  logic                               seq_vref_point_ack,
    input  logic                               eye_seq_done,
    input  logic       [   NUM_UNITS-1:0]      eye_seq_found,
    input  delay_t     [   NUM_UNITS-1:0]      eye_seq_left,
    input  delay_t     [   NUM_UNITS-1:0]      eye_seq_right,
    output logic                               vref_seq_done,
    output logic       [LANES_PER_CH-1:0]      vref_seq_found,
    output logic       [            15:0]      vref_seq_signature
);

  // ---------------------------------------------------------------------
  // WIDTHS AND TYPES
  // ---------------------------------------------------------------------
  localparam int unsigned L = LANES_PER_CH;
  localparam int unsigned CODE_W = 7;
  localparam int unsigned GRID_W = 11;  // START + 14 * STEP, unclamped
  localparam int unsigned POINT_W = 4;
  localparam int unsigned QUARTER_W = 5;  // floor(STEP / 4)
  localparam int unsigned OFFSET_W = 8;  // i * q, -93 to 93
  localparam int unsigned SUM_W = 9;  // b + i * q, -93 to 220
  localparam int unsigned WALK_W = $clog2(NUM_UNITS);
  localparam int unsigned GROUP_W = (L > 1) ? $clog2(L) : 1;
  localparam int unsigned DIFF_W = 10;  // signed ui and tap differences
  localparam int unsigned SIG_W = 16;

  localparam logic [CODE_W-1:0] CODE_MAX = '1;
  localparam logic [POINT_W-1:0] FINE_POINTS = POINT_W'(6);
  localparam logic [POINT_W-1:0] FINE_ZERO = POINT_W'(3);  // i = 1, the offset skips 0
  localparam logic [DIFF_W-1:0] TAPS = DIFF_W'(TAPS_PER_UI);
  localparam logic [WALK_W-1:0] WALK_LAST = WALK_W'(NUM_UNITS - 1);

  // Eye width right - left + 1 in split form, up to 256 UI
  typedef struct packed {
    logic [8:0] ui;
    logic [7:0] tap;
  } width_t;

  localparam width_t WIDTH_MAX = '1;

  typedef struct packed {
    logic [DIFF_W-1:0] ui;
    logic [DIFF_W-1:0] tap;
  } diff_t;

  typedef enum logic [2:0] {
    PH_IDLE   = 3'd0,
    PH_COARSE = 3'd1,
    PH_REPEAT = 3'd2,
    PH_FINE   = 3'd3,
    PH_DONE   = 3'd4
  } phase_e;

  typedef enum logic [2:0] {
    ST_PREP   = 3'd0,
    ST_OFFER  = 3'd1,
    ST_WAIT   = 3'd2,
    ST_SCORE  = 3'd3,
    ST_DRAIN  = 3'd4,
    ST_UPDATE = 3'd5,
    ST_NEXT   = 3'd6
  } step_e;

  localparam int unsigned GRID_BITS = $bits(vref_grid_t);
  localparam int unsigned DIFF_BITS = $bits(diff_t);
  localparam int unsigned WIDTH_BITS = $bits(width_t);
  localparam int unsigned FIXED_STATE_W = 3 + 3 + 1 + GRID_BITS + QUARTER_W + POINT_W + GRID_W +
      OFFSET_W + 1 + L + WALK_W + 1 + GROUP_W + 1 + DIFF_BITS + 1 + GROUP_W + WIDTH_BITS;
  localparam int unsigned GROUP_STATE_W = 3 * CODE_W + 2 * WIDTH_BITS;
  localparam int unsigned STATE_W = FIXED_STATE_W + L * GROUP_STATE_W;
  localparam int unsigned FOLD_WORDS = (STATE_W + SIG_W - 1) / SIG_W;

  function automatic logic [CODE_W-1:0] clamp_grid(input logic [GRID_W-1:0] code);
    return (code > GRID_W'(CODE_MAX)) ? CODE_MAX : code[CODE_W-1:0];
  endfunction

  function automatic logic [CODE_W-1:0] clamp_fine(input logic [SUM_W-1:0] code);
    if (code[SUM_W-1]) begin
      return '0;
    end
    return (code > SUM_W'(CODE_MAX)) ? CODE_MAX : code[CODE_W-1:0];
  endfunction

  // ---------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------
  phase_e phase_q, phase_d;
  step_e step_q, step_d;

  // grid settings, taken at start
  logic per_lane_q;
  vref_grid_t grid_q;
  logic [QUARTER_W-1:0] quarter_q;  // q = max(1, floor(STEP / 4))

  // point sequence
  logic [POINT_W-1:0] point_q, point_d;
  logic [GRID_W-1:0] grid_code_q, grid_code_d;
  logic [OFFSET_W-1:0] offset_q, offset_d;
  logic halve_q, halve_d;
  logic [L-1:0] group_mask_q, group_mask_d;
  logic [L-1:0][CODE_W-1:0] code_q, code_d;

  // per group
  logic [L-1:0][CODE_W-1:0] base_q, base_d;  // b of the fine grid
  width_t [L-1:0] best_score_q, best_score_d;
  logic [L-1:0][CODE_W-1:0] best_code_q, best_code_d;
  width_t [L-1:0] score_q, score_d;

  // scoring walk, two stages behind the unit index
  logic [WALK_W-1:0] walk_q, walk_d;
  logic [WALK_W-1:0] walk_unit;  // walk_q held in range
  logic raw_valid_q;
  logic [GROUP_W-1:0] raw_group_q;
  logic raw_found_q;
  diff_t raw_q;
  logic width_valid_q;
  logic [GROUP_W-1:0] width_group_q;
  width_t width_q;

  // ---------------------------------------------------------------------
  // DERIVED CONTROLS
  // ---------------------------------------------------------------------
  logic restart;
  logic grid_phase;
  logic [L-1:0] groups_all;
  logic [L-1:0] groups_zero;
  logic [L-1:0] groups_open;
  logic grid_last;
  logic walk_last;
  logic [OFFSET_W-1:0] quarter_wide;
  logic [GROUP_W-1:0] walk_group;
  logic [L-1:0] prep_mask;  // groups of the point being prepared
  logic [L-1:0][CODE_W-1:0] prep_own;  // each group's own code at that point
  logic [CODE_W-1:0] prep_lowest;  // code of the lowest group taking part

  assign restart = seq_vref_clear || seq_vref_start;
  assign grid_phase = phase_q == PH_COARSE || phase_q == PH_REPEAT || phase_q == PH_FINE;

  always_comb begin
    groups_all  = '0;
    groups_zero = '0;
    groups_open = '0;
    for (int g = 0; g < L; g++) begin
      groups_all[g]  = per_lane_q || g == 0;
      groups_zero[g] = groups_all[g] && best_score_q[g] == '0;
      groups_open[g] = groups_all[g] && best_score_q[g] != '0;
    end
  end

  assign grid_last = (phase_q == PH_FINE) ? point_q >= FINE_POINTS : point_q >= grid_q.points;
  assign walk_last = walk_q == WALK_LAST;
  assign quarter_wide = OFFSET_W'(quarter_q);

  // A count past the last unit, which only an upset makes, reads the last unit.
  if ((1 << WALK_W) > NUM_UNITS) begin : g_walk_clamp
    assign walk_unit = (walk_q > WALK_LAST) ? WALK_LAST : walk_q;
  end else begin : g_walk_full
    assign walk_unit = walk_q;
  end

  // lane of the walked unit, unit u being DQ u % 8 of lane u / 8
  if (L > 1) begin : g_walk_lane
    assign walk_group = per_lane_q ? GROUP_W'(walk_q[WALK_W-1:3]) : '0;
  end else begin : g_walk_one
    assign walk_group = '0;
  end

  // ---------------------------------------------------------------------
  // PHASE AND STEP CONTROL
  // ---------------------------------------------------------------------
  always_comb begin
    phase_d = phase_q;
    step_d  = step_q;

    unique case (phase_q)
      PH_IDLE: begin
        step_d = ST_PREP;
      end

      PH_COARSE, PH_REPEAT, PH_FINE: begin
        unique case (step_q)
          ST_PREP: begin
            if (!grid_last) begin
              step_d = ST_OFFER;
            end else if (phase_q == PH_COARSE && groups_zero != '0) begin
              phase_d = PH_REPEAT;
              step_d  = ST_PREP;
            end else if (phase_q != PH_FINE && groups_open != '0) begin
              phase_d = PH_FINE;
              step_d  = ST_PREP;
            end else begin
              phase_d = PH_DONE;
              step_d  = ST_PREP;
            end
          end

          ST_OFFER: begin
            if (seq_vref_point_ack) begin
              step_d = ST_WAIT;
            end
          end

          ST_WAIT: begin
            if (eye_seq_done) begin
              step_d = ST_SCORE;
            end
          end

          ST_SCORE: begin
            if (walk_last) begin
              step_d = ST_DRAIN;
            end
          end

          ST_DRAIN: begin
            if (!raw_valid_q && !width_valid_q) begin
              step_d = ST_UPDATE;
            end
          end

          ST_UPDATE: step_d = ST_NEXT;
          ST_NEXT:   step_d = ST_PREP;
          default:   step_d = ST_PREP;
        endcase
      end

      PH_DONE: begin
        phase_d = PH_IDLE;
        step_d  = ST_PREP;
      end

      default: begin
        phase_d = PH_IDLE;
        step_d  = ST_PREP;
      end
    endcase

    if (seq_vref_clear) begin
      phase_d = PH_IDLE;
      step_d  = ST_PREP;
    end else if (seq_vref_start) begin
      phase_d = PH_COARSE;
      step_d  = ST_PREP;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      step_q  <= ST_PREP;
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
      per_lane_q <= 1'b0;
      grid_q     <= '0;
      quarter_q  <= '0;
    end else if (restart) begin
      per_lane_q <= seq_vref_clear ? 1'b0 : seq_vref_per_lane;
      grid_q     <= seq_vref_clear ? '0 : seq_vref_grid;
      if (seq_vref_clear) begin
        quarter_q <= '0;
      end else if (seq_vref_grid.step[6:2] == '0) begin
        quarter_q <= QUARTER_W'(1);
      end else begin
        quarter_q <= seq_vref_grid.step[6:2];
      end
    end
  end

  // ---------------------------------------------------------------------
  // POINT SEQUENCE
  // ---------------------------------------------------------------------
  always_comb begin
    prep_mask = (phase_q == PH_COARSE) ? groups_all : group_mask_q;

    for (int g = 0; g < L; g++) begin
      if (phase_q == PH_FINE) begin
        prep_own[g] = clamp_fine(SUM_W'(base_q[g]) + {offset_q[OFFSET_W-1], offset_q});
      end else begin
        prep_own[g] = clamp_grid(grid_code_q);
      end
    end

    prep_lowest = prep_own[0];
    for (int g = L - 1; g >= 0; g--) begin
      if (prep_mask[g]) begin
        prep_lowest = prep_own[g];
      end
    end
  end

  // Coarse and repeat: one code for every group, START + j * STEP clamped.
  // Fine: b + i * q per open group, i = -3, -2, -1, 1, 2, 3. The groups of the
  // repeat and of the fine grid are fixed when the phase begins. Groups
  // outside the point copy the code of the lowest group taking part, so
  // code[0] is the common code whenever the point is uniform.
  always_comb begin
    point_d      = point_q;
    grid_code_d  = grid_code_q;
    offset_d     = offset_q;
    halve_d      = halve_q;
    group_mask_d = group_mask_q;
    code_d       = code_q;
    base_d       = base_q;

    if (restart) begin
      point_d      = '0;
      grid_code_d  = seq_vref_clear ? '0 : GRID_W'(seq_vref_grid.start);
      offset_d     = '0;
      halve_d      = 1'b0;
      group_mask_d = '0;
      code_d       = '0;
      base_d       = '0;
    end else if (grid_phase && step_q == ST_PREP && grid_last) begin
      point_d     = '0;
      grid_code_d = GRID_W'(grid_q.start);
      if (phase_q == PH_COARSE && groups_zero != '0) begin
        halve_d      = 1'b1;
        group_mask_d = groups_zero;
      end else begin
        base_d       = best_code_q;
        offset_d     = '0 - quarter_wide - (quarter_wide << 1);
        group_mask_d = groups_open;
      end
      if (phase_d == PH_DONE) begin
        group_mask_d = '0;
        for (int g = 0; g < L; g++) begin
          code_d[g] = groups_all[g] ? best_code_q[g] : best_code_q[0];
        end
      end
    end else if (grid_phase && step_q == ST_PREP) begin
      group_mask_d = prep_mask;
      for (int g = 0; g < L; g++) begin
        code_d[g] = prep_mask[g] ? prep_own[g] : prep_lowest;
      end
    end else if (step_q == ST_NEXT) begin
      point_d     = point_q + POINT_W'(1);
      grid_code_d = grid_code_q + GRID_W'(grid_q.step);
      if (point_q + POINT_W'(1) == FINE_ZERO) begin
        offset_d = offset_q + (quarter_wide << 1);
      end else begin
        offset_d = offset_q + quarter_wide;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      point_q      <= '0;
      grid_code_q  <= '0;
      offset_q     <= '0;
      halve_q      <= 1'b0;
      group_mask_q <= '0;
      code_q       <= '0;
      base_q       <= '0;
    end else if (restart || (grid_phase && (step_q == ST_PREP || step_q == ST_NEXT))) begin
      point_q      <= point_d;
      grid_code_q  <= grid_code_d;
      offset_q     <= offset_d;
      halve_q      <= halve_d;
      group_mask_q <= group_mask_d;
      code_q       <= code_d;
      base_q       <= base_d;
    end
  end

  // ---------------------------------------------------------------------
  // SCORING WALK
  // ---------------------------------------------------------------------
  // One unit a cycle. Stage one takes the raw field differences of
  // right + 1 - left, stage two fixes the tap into 0 to T - 1 and keeps
  // the smallest width of each group.
  always_comb begin
    walk_d = walk_q;
    if (restart || step_q != ST_SCORE) begin
      walk_d = '0;
    end else if (!walk_last) begin
      walk_d = walk_q + WALK_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
    end else if (restart || step_q == ST_SCORE || step_q == ST_DRAIN) begin
      walk_q <= walk_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_valid_q <= 1'b0;
      raw_group_q <= '0;
      raw_found_q <= 1'b0;
      raw_q       <= '0;
    end else if (restart) begin
      raw_valid_q <= 1'b0;
      raw_group_q <= '0;
      raw_found_q <= 1'b0;
      raw_q       <= '0;
    end else if (step_q == ST_SCORE || raw_valid_q) begin
      raw_valid_q <= step_q == ST_SCORE;
      raw_group_q <= walk_group;
      raw_found_q <= eye_seq_found[walk_unit];
      raw_q.ui <= DIFF_W'(eye_seq_right[walk_unit].ui) - DIFF_W'(eye_seq_left[walk_unit].ui);
      raw_q.tap <= DIFF_W'(eye_seq_right[walk_unit].tap) + DIFF_W'(1) -
          DIFF_W'(eye_seq_left[walk_unit].tap);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_valid_q <= 1'b0;
      width_group_q <= '0;
      width_q       <= '0;
    end else if (restart) begin
      width_valid_q <= 1'b0;
      width_group_q <= '0;
      width_q       <= '0;
    end else if (raw_valid_q || width_valid_q) begin
      width_valid_q <= raw_valid_q;
      width_group_q <= raw_group_q;
      if (!raw_found_q) begin
        width_q <= '0;
      end else if (raw_q.tap[DIFF_W-1]) begin
        width_q.ui  <= 9'(raw_q.ui - DIFF_W'(1));
        width_q.tap <= 8'(raw_q.tap + TAPS);
      end else if (raw_q.tap == TAPS) begin
        width_q.ui  <= 9'(raw_q.ui + DIFF_W'(1));
        width_q.tap <= '0;
      end else begin
        width_q.ui  <= 9'(raw_q.ui);
        width_q.tap <= 8'(raw_q.tap);
      end
    end
  end

  // ---------------------------------------------------------------------
  // SCORES AND BEST POINTS
  // ---------------------------------------------------------------------
  // A later point replaces the best one only with a strictly higher score,
  // so the first point with the highest score is kept.
  always_comb begin
    score_d      = score_q;
    best_score_d = best_score_q;
    best_code_d  = best_code_q;

    if (restart) begin
      score_d      = '0;
      best_score_d = '0;
      for (int g = 0; g < L; g++) begin
        if (seq_vref_clear) begin
          best_code_d[g] = '0;
        end else if (seq_vref_per_lane) begin
          best_code_d[g] = seq_vref_dflt[g];
        end else begin
          best_code_d[g] = seq_vref_dflt[0];
        end
      end
    end else if (step_q == ST_WAIT) begin
      score_d = {L{WIDTH_MAX}};
    end else if (width_valid_q) begin
      for (int g = 0; g < L; g++) begin
        if (width_group_q == GROUP_W'(g) && width_q < score_q[g]) begin
          score_d[g] = width_q;
        end
      end
    end else if (step_q == ST_UPDATE) begin
      for (int g = 0; g < L; g++) begin
        if (group_mask_q[g] && score_q[g] > best_score_q[g]) begin
          best_score_d[g] = score_q[g];
          best_code_d[g]  = code_q[g];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_q      <= '0;
      best_score_q <= '0;
      best_code_q  <= '0;
    end else if (restart || step_q == ST_WAIT || width_valid_q || step_q == ST_UPDATE) begin
      score_q      <= score_d;
      best_score_q <= best_score_d;
      best_code_q  <= best_code_d;
    end
  end

  // ---------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------
  assign vref_seq_point_valid = step_q == ST_OFFER;
  assign vref_seq_code        = code_q;
  assign vref_seq_group_mask  = group_mask_q;
  assign vref_seq_halve       = halve_q;
  assign vref_seq_done        = phase_q == PH_DONE;
  assign vref_seq_found       = groups_open;

  always_comb begin
    vref_seq_uniform = 1'b1;
    for (int g = 1; g < L; g++) begin
      if (code_q[g] != code_q[0]) begin
        vref_seq_uniform = 1'b0;
      end
    end
  end

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      vref_seq_unit_en[u] = per_lane_q ? group_mask_q[u>>3] : group_mask_q[0];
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
    per_lane_q,
    grid_q,
    quarter_q,
    point_q,
    grid_code_q,
    offset_q,
    halve_q,
    group_mask_q,
    walk_q,
    raw_valid_q,
    raw_group_q,
    raw_found_q,
    raw_q,
    width_valid_q,
    width_group_q,
    width_q,
    code_q,
    base_q,
    best_code_q,
    best_score_q,
    score_q
  };
  assign state_padded = (FOLD_WORDS * SIG_W)'(state_flat);

  always_comb begin
    vref_seq_signature = '0;
    for (int w = 0; w < FOLD_WORDS; w++) begin
      vref_seq_signature ^= state_padded[w*SIG_W+:SIG_W];
    end
  end

endmodule
