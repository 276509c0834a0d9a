// Probe handshake, pass and result checks for the eye search.
/* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset on purpose
module mrw_eye_search_chk
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_UNITS   = 16,
    parameter int unsigned TAPS_PER_UI = 64
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    seq_eye_clear,
    input logic                    seq_eye_start,
    input logic    [NUM_UNITS-1:0] seq_eye_unit_en,
    input delay_t                  seq_eye_range_start,
    input logic    [          9:0] seq_eye_coarse_step,
    input logic    [          7:0] seq_eye_min_run,
    input logic    [          7:0] seq_eye_points,
    input logic    [          2:0] seq_eye_passes,
    input logic                    seq_eye_rescan,
    input logic                    seq_eye_recenter,
    input logic                    seq_eye_first_run,
    input logic                    eye_seq_probe_valid,
    input logic                    eye_seq_probe_uniform,
    input logic    [NUM_UNITS-1:0] eye_seq_probe_mask,
    input delay_t  [NUM_UNITS-1:0] eye_seq_probe_pos,
    input logic                    seq_eye_probe_ack,
    input logic                    seq_eye_pass_valid,
    input logic    [NUM_UNITS-1:0] seq_eye_pass,
    input logic                    eye_seq_done,
    input logic    [NUM_UNITS-1:0] eye_seq_found,
    input delay_t  [NUM_UNITS-1:0] eye_seq_center,
    input delay_t  [NUM_UNITS-1:0] eye_seq_left,
    input delay_t  [NUM_UNITS-1:0] eye_seq_right,
    input eye_op_e                 ctrl_unit_op,
    input delay_t  [NUM_UNITS-1:0] unit_low,
    input delay_t  [NUM_UNITS-1:0] unit_high
);

  function automatic int linear(input delay_t pos);
    return int'(pos.ui) * int'(TAPS_PER_UI) + int'(pos.tap);
  endfunction

  function automatic logic all_at_first(input delay_t [NUM_UNITS-1:0] pos);
    for (int u = 1; u < NUM_UNITS; u++) begin
      if (pos[u] != pos[0]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic taps_in_range(input logic [NUM_UNITS-1:0] mask,
                                         input delay_t [NUM_UNITS-1:0] pos);
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (mask[u] && int'(pos[u].tap) >= int'(TAPS_PER_UI)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic restart;
  assign restart = seq_eye_clear || seq_eye_start;

  // ---------------------------------------------------------------------
  // SETTINGS AND PASSES
  // ---------------------------------------------------------------------
  // The checker keeps its own copy of the settings and of the step of the
  // pass in progress: S at the start, halved at every rescan pass.
  logic [NUM_UNITS-1:0] unit_en_q;
  logic [          2:0] passes_q;
  logic                 no_points_q;
  logic                 rescan_q;
  logic                 recenter_q;
  logic                 first_run_q;
  int                   range_start_q;
  int                   min_run_q;
  logic [          9:0] pass_step_q;
  logic [NUM_UNITS-1:0] found_before_q;  // found in earlier passes
  logic [NUM_UNITS-1:0] found_search_q;  // found before the drop at the end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_en_q      <= '0;
      passes_q       <= '0;
      no_points_q    <= 1'b0;
      rescan_q       <= 1'b0;
      recenter_q     <= 1'b0;
      first_run_q    <= 1'b0;
      range_start_q  <= 0;
      min_run_q      <= 0;
      pass_step_q    <= '0;
      found_before_q <= '0;
    end else if (restart) begin
      unit_en_q      <= seq_eye_clear ? '0 : seq_eye_unit_en;
      passes_q       <= seq_eye_clear ? '0 : seq_eye_passes;
      no_points_q    <= seq_eye_clear ? 1'b0 : seq_eye_points == '0;
      rescan_q       <= seq_eye_clear ? 1'b0 : seq_eye_rescan;
      recenter_q     <= seq_eye_clear ? 1'b0 : seq_eye_recenter;
      first_run_q    <= seq_eye_clear ? 1'b0 : seq_eye_first_run;
      range_start_q  <= seq_eye_clear ? 0 : linear(seq_eye_range_start);
      min_run_q      <= seq_eye_clear ? 0 : int'(seq_eye_min_run);
      pass_step_q    <= seq_eye_clear ? '0 : seq_eye_coarse_step;
      found_before_q <= '0;
    end else if (ctrl_unit_op == EOP_PASS) begin
      pass_step_q    <= pass_step_q >> 1;
      found_before_q <= eye_seq_found;
    end
  end

  // ---------------------------------------------------------------------
  // PASS PULSES PER PROBE
  // ---------------------------------------------------------------------
  logic       acked_q;
  logic [3:0] pulses_q;
  logic       probe_valid_q;
  logic       probe_rise;

  assign probe_rise = eye_seq_probe_valid && !probe_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_q       <= 1'b0;
      pulses_q      <= '0;
      probe_valid_q <= 1'b0;
    end else begin
      probe_valid_q <= eye_seq_probe_valid;
      if (restart) begin
        acked_q  <= 1'b0;
        pulses_q <= '0;
      end else if (eye_seq_probe_valid && seq_eye_probe_ack) begin
        acked_q  <= 1'b1;
        pulses_q <= '0;
      end else if (probe_rise || eye_seq_done) begin
        acked_q  <= 1'b0;
        pulses_q <= '0;
      end else if (seq_eye_pass_valid && acked_q) begin
        pulses_q <= pulses_q + 4'd1;
      end
    end
  end

  a_pulses_exact :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      acked_q && (probe_rise || eye_seq_done) |-> pulses_q == {1'b0, passes_q});

  a_no_probe_while_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      eye_seq_probe_valid |-> !(acked_q && pulses_q < {1'b0, passes_q}));

  a_pass_expected :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      seq_eye_pass_valid |-> acked_q && pulses_q < {1'b0, passes_q});

  // ---------------------------------------------------------------------
  // PROBE OFFER
  // ---------------------------------------------------------------------
  a_probe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eye_seq_probe_valid && !seq_eye_probe_ack && !restart |=>
      eye_seq_probe_valid && $stable(
      eye_seq_probe_mask
  ) && $stable(
      eye_seq_probe_pos
  ));

  a_probe_dropped_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      eye_seq_probe_valid && seq_eye_probe_ack |=> !eye_seq_probe_valid);

  a_probe_mask_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      eye_seq_probe_valid |-> eye_seq_probe_mask != '0 && (eye_seq_probe_mask & ~unit_en_q) == '0);

  // A coarse probe covers exactly the units not found in earlier passes
  a_uniform_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      eye_seq_probe_valid && eye_seq_probe_uniform |->
      eye_seq_probe_mask == (unit_en_q & ~eye_seq_found) && all_at_first(
      eye_seq_probe_pos
  ));

  // A fine probe covers only units found in this pass
  a_fine_probe_this_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      eye_seq_probe_valid && !eye_seq_probe_uniform |->
      (eye_seq_probe_mask & ~(eye_seq_found & ~found_before_q)) == '0);

  a_probe_tap_range :
  assert property (@(posedge clk) disable iff (!rst_n) eye_seq_probe_valid |-> taps_in_range(
      eye_seq_probe_mask, eye_seq_probe_pos
  ));

  // ---------------------------------------------------------------------
  // RESCAN PASSES
  // ---------------------------------------------------------------------
  a_rescan_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      ctrl_unit_op == EOP_PASS |->
      rescan_q && !recenter_q && pass_step_q >= 10'd2 && (unit_en_q & ~eye_seq_found) != '0);

  // A search with rescans and some coarse point ends only when every unit is
  // found or S is below 2
  a_rescan_complete :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      eye_seq_done && rescan_q && !recenter_q && !no_points_q && pass_step_q >= 10'd2 |->
      found_search_q == unit_en_q);

  // A re-centre search has no coarse probe and finds every enabled unit
  a_recenter_no_coarse :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      eye_seq_probe_valid && recenter_q |-> !eye_seq_probe_uniform);

  a_recenter_found :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      eye_seq_done && recenter_q |-> eye_seq_found == unit_en_q);

  // ---------------------------------------------------------------------
  // DONE AND RESULTS
  // ---------------------------------------------------------------------
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) eye_seq_done |=> !eye_seq_done);

  a_no_probe_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) eye_seq_done |-> !eye_seq_probe_valid);

  a_found_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      eye_seq_done |-> (eye_seq_found & ~unit_en_q) == '0);

  // ---------------------------------------------------------------------
  // LEFT SCANS WITHOUT A FAIL
  // ---------------------------------------------------------------------
  // The checker takes its own majority vote of every left probe that was
  // offered. A position below 0 is not probed and does not count here. In a
  // first-run search a unit whose left probes all passed must leave the found
  // set at the end, and no other unit may.
  logic [NUM_UNITS-1:0]      vote_mask_q;
  logic [NUM_UNITS-1:0][3:0] vote_count_q;
  logic [NUM_UNITS-1:0]      left_clean_q;  // every left probe of the pass passed
  logic [NUM_UNITS-1:0]      this_pass;

  assign this_pass = eye_seq_found & ~found_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_mask_q    <= '0;
      vote_count_q   <= '0;
      left_clean_q   <= '0;
      found_search_q <= '0;
    end else if (restart) begin
      vote_mask_q    <= '0;
      vote_count_q   <= '0;
      left_clean_q   <= '0;
      found_search_q <= '0;
    end else begin
      if (eye_seq_probe_valid && seq_eye_probe_ack) begin
        vote_mask_q  <= eye_seq_probe_mask;
        vote_count_q <= '0;
      end else if (seq_eye_pass_valid && acked_q) begin
        for (int u = 0; u < NUM_UNITS; u++) begin
          if (seq_eye_pass[u] && vote_mask_q[u]) begin
            vote_count_q[u] <= vote_count_q[u] + 4'd1;
          end
        end
      end else if (ctrl_unit_op == EOP_LEFT_EDGE || ctrl_unit_op == EOP_RIGHT_EDGE ||
                   ctrl_unit_op == EOP_COARSE_RUN) begin
        vote_mask_q  <= '0;
        vote_count_q <= '0;
      end

      if (ctrl_unit_op == EOP_LEFT_START) begin
        left_clean_q <= left_clean_q | this_pass;
      end else if (ctrl_unit_op == EOP_LEFT_EDGE) begin
        for (int u = 0; u < NUM_UNITS; u++) begin
          if (this_pass[u] && vote_mask_q[u] && vote_count_q[u] <= {2'b00, passes_q[2:1]}) begin
            left_clean_q[u] <= 1'b0;
          end
        end
      end

      if (ctrl_unit_op == EOP_HALVE) begin
        found_search_q <= eye_seq_found;
      end
    end
  end

  a_clean_left_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      eye_seq_done |->
      eye_seq_found == (found_search_q & ~(first_run_q ? left_clean_q : '0)));

  // ---------------------------------------------------------------------
  // EDGES AND CENTRE AGAINST THE CHOSEN RUN OF THE FINDING PASS
  // ---------------------------------------------------------------------
  // found rises at the end of a coarse scan, while the edge registers still
  // hold c_k1 and c_k2; the pass step is recorded with them.
  delay_t [NUM_UNITS-1:0]      run_lo_q;
  delay_t [NUM_UNITS-1:0]      run_hi_q;
  logic   [NUM_UNITS-1:0][9:0] run_step_q;
  logic   [NUM_UNITS-1:0]      found_seen_q;
  logic                        started_q;

  // A re-centre start keeps found high across the start, with the given centre in the edge
  // registers in the cycle after it, so the run is also taken in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_lo_q     <= '0;
      run_hi_q     <= '0;
      run_step_q   <= '0;
      found_seen_q <= '0;
      started_q    <= 1'b0;
    end else begin
      found_seen_q <= eye_seq_found;
      started_q    <= seq_eye_start && !seq_eye_clear;
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (eye_seq_found[u] && (!found_seen_q[u] || started_q)) begin
          run_lo_q[u]   <= unit_low[u];
          run_hi_q[u]   <= unit_high[u];
          run_step_q[u] <= pass_step_q;
        end
      end
    end
  end

  // The edges are counted on either side of the split point m, so each lies
  // between the outer end of its scan and one tap past the counted range.
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    int step;
    int run_lo;
    int run_hi;
    int split;
    int left_limit;
    int right_limit;
    int left;
    int right;
    int centre;

    assign step        = int'(run_step_q[u]);
    assign run_lo      = linear(run_lo_q[u]);
    assign run_hi      = linear(run_hi_q[u]);
    assign split       = (run_lo + run_hi) / 2;
    assign left_limit  = (run_lo + min_run_q - 1 < split) ? run_lo + min_run_q - 1 : split;
    assign right_limit = (run_hi - min_run_q + 1 > split + 1) ? run_hi - min_run_q + 1 : split + 1;
    assign left        = linear(eye_seq_left[u]);
    assign right       = linear(eye_seq_right[u]);
    assign centre      = linear(eye_seq_center[u]);

    a_left_in_scan :
    assert property (@(posedge clk) disable iff (!rst_n)
        eye_seq_done && eye_seq_found[u] |->
        left >= run_lo - step - min_run_q + 1 && left <= left_limit + 1);

    a_right_in_scan :
    assert property (@(posedge clk) disable iff (!rst_n)
        eye_seq_done && eye_seq_found[u] |->
        right <= run_hi + step + min_run_q - 1 && right >= right_limit - 1);

    a_edge_taps :
    assert property (@(posedge clk) disable iff (!rst_n)
        eye_seq_done && eye_seq_found[u] |->
        int'(eye_seq_left[u].tap) < int'(TAPS_PER_UI) &&
        int'(eye_seq_right[u].tap) < int'(TAPS_PER_UI) && left <= right + 1);

    a_centre_is_midpoint :
    assert property (@(posedge clk) disable iff (!rst_n)
        eye_seq_done && eye_seq_found[u] |->
        centre == (left + right) / 2 && int'(eye_seq_center[u].tap) < int'(TAPS_PER_UI));

    // A first-run search never chooses a run that holds the range start
    a_first_run_after_fail :
    assert property (@(posedge clk) disable iff (!rst_n)
        eye_seq_done && eye_seq_found[u] && first_run_q && !recenter_q |->
        run_lo > range_start_q);

    a_zero_unfound :
    assert property (@(posedge clk) disable iff (!rst_n)
        eye_seq_done && !eye_seq_found[u] |->
        eye_seq_center[u] == '0 && eye_seq_left[u] == '0 && eye_seq_right[u] == '0);
  end

endmodule

bind mrw_eye_search mrw_eye_search_chk #(
    .NUM_UNITS  (NUM_UNITS),
    .TAPS_PER_UI(TAPS_PER_UI)
) u_eye_search_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_eye_clear        (seq_eye_clear),
    .seq_eye_start        (seq_eye_start),
    .seq_eye_unit_en      (seq_eye_unit_en),
    .seq_eye_range_start  (seq_eye_range_start),
    .seq_eye_coarse_step  (seq_eye_coarse_step),
    .seq_eye_min_run      (seq_eye_min_run),
    .seq_eye_points       (seq_eye_points),
    .seq_eye_passes       (seq_eye_passes),
    .seq_eye_rescan       (seq_eye_rescan),
    .seq_eye_recenter     (seq_eye_recenter),
    .seq_eye_first_run    (seq_eye_first_run),
    .eye_seq_probe_valid  (eye_seq_probe_valid),
    .eye_seq_probe_uniform(eye_seq_probe_uniform),
    .eye_seq_probe_mask   (eye_seq_probe_mask),
    .eye_seq_probe_pos    (eye_seq_probe_pos),
    .seq_eye_probe_ack    (seq_eye_probe_ack),
    .seq_eye_pass_valid   (seq_eye_pass_valid),
    .seq_eye_pass         (seq_eye_pass),
    .eye_seq_done         (eye_seq_done),
    .eye_seq_found        (eye_seq_found),
    .eye_seq_center       (eye_seq_center),
    .eye_seq_left         (eye_seq_left),
    .eye_seq_right        (eye_seq_right),
    .ctrl_unit_op         (ctrl_unit_op),
    .unit_low             (unit_low),
    .unit_high            (unit_high)
);
