module mrw_eye_tb;
  import mrw_pkg::*;

  `include "mrw_model_dpi.svh"

  parameter int unsigned TAPS_PER_UI = 64;

  localparam int unsigned NUM_UNITS = 16;
  localparam int POSITIONS = 256 * TAPS_PER_UI;  // linear positions of the delay line
  localparam int PROBE_WAIT_LIMIT = 4000;  // cycles allowed for a probe or done to appear
  localparam int RUN_LIMIT = 5_000_000;  // cycles of the whole run
  localparam int MAX_REPORTS = 20;

  // Kinds of pass window of one unit
  localparam int WIN_NONE = 0;
  localparam int WIN_WIDE = 1;
  localparam int WIN_NARROW = 2;
  localparam int WIN_STRADDLE = 3;
  localparam int WIN_RANDOM = 4;

  // -------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // -------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;

  logic                   seq_eye_clear;
  logic                   seq_eye_start;
  logic   [NUM_UNITS-1:0] seq_eye_unit_en;
  delay_t                 seq_eye_range_start;
  logic   [          8:0] seq_eye_coarse_step;
  logic   [          7:0] seq_eye_min_run;
  logic   [          7:0] seq_eye_points;
  logic   [          2:0] seq_eye_passes;
  logic                   eye_seq_probe_valid;
  logic                   eye_seq_probe_uniform;
  logic   [NUM_UNITS-1:0] eye_seq_probe_mask;
  delay_t [NUM_UNITS-1:0] eye_seq_probe_pos;
  logic                   seq_eye_probe_ack;
  logic                   seq_eye_pass_valid;
  logic   [NUM_UNITS-1:0] seq_eye_pass;
  logic                   eye_seq_done;
  logic   [NUM_UNITS-1:0] eye_seq_found;
  delay_t [NUM_UNITS-1:0] eye_seq_center;
  logic   [         15:0] eye_seq_signature;

  mrw_eye_search #(
      .NUM_UNITS  (NUM_UNITS),
      .TAPS_PER_UI(TAPS_PER_UI)
  ) u_dut (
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
      .eye_seq_signature    (eye_seq_signature)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // -------------------------------------------------------------------
  // RUN STATE
  // -------------------------------------------------------------------
  string test_name;
  int seed;
  int cycle;
  int errors;
  int searches;
  int probes_checked;
  int units_found;
  int noise_width;  // taps either side of an edge that pass at random
  int aborts;
  bit verbose;

  // Search settings, positions are linear
  int cfg_unit_en;
  int cfg_range_start;
  int cfg_step;
  int cfg_points;
  int cfg_min_run;
  int cfg_passes;

  // Pass windows
  int win_kind[NUM_UNITS];
  int win_lo[NUM_UNITS];
  int win_hi[NUM_UNITS];
  int twin_lo[NUM_UNITS];  // second window of the same width, empty when lo > hi
  int twin_hi[NUM_UNITS];

  // Centring against the true window centre, noise-free windows only
  real center_err_sum;
  real center_err_max;
  int center_err_count;

  function automatic int split_word(int linear);
    return ((linear / TAPS_PER_UI) << 8) | (linear % TAPS_PER_UI);
  endfunction

  function automatic int linear_of(delay_t word);
    return int'(word.ui) * TAPS_PER_UI + int'(word.tap);
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int pick(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(0, hi - lo));
  endfunction

  task automatic report_error(string text);
    errors++;
    if (errors <= MAX_REPORTS) $error("[%0d] %s: %s", cycle, test_name, text);
  endtask

  // One cycle. Stimulus changes and outputs are sampled at the falling edge.
  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > RUN_LIMIT) begin
      report_error("cycle watchdog: run limit reached");
      finish_run();
    end
  endtask

  task automatic finish_run();
    $display("searches %0d, probes checked %0d, units found %0d, aborts %0d", searches,
             probes_checked, units_found, aborts);
    if (center_err_count > 0)
      $display(
          "centring error over %0d clean windows: mean %0.2f taps, max %0.1f taps",
          center_err_count,
          center_err_sum / center_err_count,
          center_err_max
      );
    if (errors == 0 && searches > 0) $display("TEST PASSED");
    else begin
      if (searches == 0) $error("no search was run");
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  endtask

  // -------------------------------------------------------------------
  // SEARCH SETTINGS
  // -------------------------------------------------------------------

  // Keep F inside its 8-bit field and the highest probe, c_(N-1) + max(S, F) - 1, inside
  // the delay line
  task automatic fit_points();
    int reach;
    cfg_min_run = min2(cfg_min_run, 255);
    reach = max2(cfg_step, cfg_min_run);
    if (cfg_range_start > POSITIONS - reach) cfg_range_start = POSITIONS - reach;
    cfg_points = min2(cfg_points, (POSITIONS - reach - cfg_range_start) / cfg_step + 1);
    cfg_points = max2(1, min2(cfg_points, 255));
  endtask

  function automatic int odd_passes();
    return 2 * pick(0, 3) + 1;
  endfunction

  function automatic int random_unit_en();
    int value;
    value = int'($urandom_range(1, (1 << NUM_UNITS) - 1));
    return value;
  endfunction

  task automatic place_window(int kind, output int lo, output int hi);
    int scan_lo;
    int scan_hi;
    int width;
    int boundary;
    scan_lo = cfg_range_start;
    scan_hi = cfg_range_start + (cfg_points - 1) * cfg_step;
    case (kind)
      WIN_WIDE: begin
        width = pick(
            2 * cfg_step + cfg_min_run,
            max2(
                2 * cfg_step + cfg_min_run, (scan_hi - scan_lo) * 2 / 3)
        );
        lo = pick(scan_lo - cfg_step, max2(scan_lo - cfg_step, scan_hi - width));
        hi = lo + width;
      end
      WIN_NARROW: begin
        width = pick(0, cfg_step - 1);
        lo = pick(scan_lo, scan_hi);
        hi = lo + width;
      end
      WIN_STRADDLE: begin
        boundary = ((pick(scan_lo, scan_hi) + TAPS_PER_UI - 1) / TAPS_PER_UI) * TAPS_PER_UI;
        lo = boundary - pick(1, 2 * cfg_step + cfg_min_run);
        hi = boundary + pick(0, 2 * cfg_step + cfg_min_run);
      end
      WIN_RANDOM: begin
        lo = pick(scan_lo - 2 * cfg_step, scan_hi + cfg_step);
        hi = lo + pick(0, max2(1, scan_hi - scan_lo));
      end
      default: begin
        lo = 1;
        hi = 0;
      end
    endcase
  endtask

  task automatic place_windows(int none_pct, int narrow_pct, int straddle_pct, int random_pct);
    for (int u = 0; u < NUM_UNITS; u++) begin
      int roll;
      roll = pick(0, 99);
      if (roll < none_pct) win_kind[u] = WIN_NONE;
      else if (roll < none_pct + narrow_pct) win_kind[u] = WIN_NARROW;
      else if (roll < none_pct + narrow_pct + straddle_pct) win_kind[u] = WIN_STRADDLE;
      else if (roll < none_pct + narrow_pct + straddle_pct + random_pct) win_kind[u] = WIN_RANDOM;
      else win_kind[u] = WIN_WIDE;
      place_window(win_kind[u], win_lo[u], win_hi[u]);
      twin_lo[u] = 1;
      twin_hi[u] = 0;
    end
  endtask

  // A second window a little more than S above the first one gives runs of equal length
  task automatic add_twins(int twin_pct);
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (win_kind[u] == WIN_NONE || pick(0, 99) >= twin_pct) continue;
      twin_lo[u] = win_hi[u] + pick(cfg_step + 1, 3 * cfg_step + 1);
      twin_hi[u] = twin_lo[u] + (win_hi[u] - win_lo[u]);
    end
  endtask

  task automatic config_basic();
    int steps[4];
    steps = '{4, 8, 16, max2(1, TAPS_PER_UI / 4)};
    cfg_unit_en = (1 << NUM_UNITS) - 1;
    cfg_step = steps[pick(0, 3)];
    cfg_min_run = pick(1, 2 * cfg_step);
    cfg_passes = odd_passes();
    cfg_range_start = pick(0, 4 * TAPS_PER_UI);
    cfg_points = pick(8, 40);
    fit_points();
    noise_width = 0;
    place_windows(0, 0, 0, 0);
  endtask

  task automatic config_straddle();
    cfg_unit_en = random_unit_en();
    cfg_step = pick(1, TAPS_PER_UI);
    cfg_min_run = pick(1, 2 * cfg_step);
    cfg_passes = odd_passes();
    cfg_range_start = pick(0, 8 * TAPS_PER_UI);
    cfg_points = pick(4, 32);
    fit_points();
    noise_width = 0;
    place_windows(15, 20, 50, 0);
    add_twins(20);
  endtask

  task automatic config_noise();
    cfg_unit_en = random_unit_en();
    cfg_step = pick(2, TAPS_PER_UI / 2);
    cfg_min_run = pick(1, 3 * cfg_step);
    cfg_passes = (pick(0, 3) == 0) ? 1 : 2 * pick(1, 3) + 1;
    cfg_range_start = pick(0, 8 * TAPS_PER_UI);
    cfg_points = pick(4, 32);
    fit_points();
    noise_width = pick(1, 4);
    place_windows(10, 15, 25, 20);
    add_twins(20);
  endtask

  task automatic config_min_run();
    cfg_unit_en = random_unit_en();
    cfg_step = pick(1, 8);
    cfg_min_run = pick(cfg_step + 1, min2(255, 8 * cfg_step));
    cfg_passes = odd_passes();
    cfg_range_start = pick(0, 2 * TAPS_PER_UI);
    cfg_points = pick(16, 80);
    fit_points();
    noise_width = 0;
    place_windows(10, 20, 20, 30);
    add_twins(30);
  endtask

  // Read gate case: one UI steps over the first lanes
  task automatic config_gate();
    int lanes;
    lanes = pick(1, 4);
    cfg_unit_en = (1 << lanes) - 1;
    cfg_step = TAPS_PER_UI;
    cfg_min_run = pick(1, 8);
    cfg_passes = odd_passes();
    cfg_range_start = pick(0, 4) * TAPS_PER_UI + pick(0, TAPS_PER_UI - 1);
    cfg_points = pick(1, 16);
    fit_points();
    noise_width = (pick(0, 1) == 1) ? pick(1, 3) : 0;
    place_windows(10, 10, 40, 10);
    add_twins(20);
  endtask

  // Low and high ends of the delay line, single points and single taps
  task automatic config_edges();
    cfg_unit_en = random_unit_en();
    cfg_passes  = odd_passes();
    noise_width = 0;
    case (pick(
        0, 4
    ))
      0: begin
        cfg_step = pick(1, TAPS_PER_UI);
        cfg_min_run = pick(1, 2 * cfg_step);
        cfg_range_start = 0;
        cfg_points = pick(2, 12);
        fit_points();
        place_windows(10, 10, 0, 0);
        for (int u = 0; u < NUM_UNITS; u++)
        if (win_kind[u] != WIN_NONE && pick(0, 1) == 1) win_lo[u] = pick(-cfg_step, 2);
      end
      1: begin
        cfg_step = pick(1, TAPS_PER_UI);
        cfg_min_run = pick(1, cfg_step);
        cfg_points = pick(2, 12);
        cfg_range_start = POSITIONS - (cfg_points - 1) * cfg_step - cfg_step;
        fit_points();
        place_windows(10, 10, 0, 0);
        for (int u = 0; u < NUM_UNITS; u++)
        if (win_kind[u] != WIN_NONE && pick(0, 1) == 1) win_hi[u] = POSITIONS - pick(1, 3);
      end
      2: begin
        cfg_step = 1;
        cfg_min_run = pick(1, 4);
        cfg_range_start = pick(0, 2 * TAPS_PER_UI);
        cfg_points = pick(8, 60);
        fit_points();
        place_windows(10, 10, 20, 20);
      end
      3: begin
        cfg_step = pick(1, TAPS_PER_UI);
        cfg_min_run = pick(1, 2 * cfg_step);
        cfg_range_start = pick(0, 4 * TAPS_PER_UI);
        cfg_points = 1;
        fit_points();
        place_windows(20, 0, 0, 0);
      end
      default: begin
        cfg_step = TAPS_PER_UI;
        cfg_min_run = pick(1, 255);
        cfg_range_start = pick(0, 2 * TAPS_PER_UI);
        cfg_points = pick(2, 10);
        fit_points();
        place_windows(10, 0, 30, 0);
      end
    endcase
  endtask

  // Two windows per unit, so coarse runs of equal length meet
  task automatic config_twin();
    cfg_unit_en = random_unit_en();
    cfg_step = pick(1, TAPS_PER_UI / 2);
    cfg_min_run = pick(1, 2 * cfg_step);
    cfg_passes = odd_passes();
    cfg_range_start = pick(0, 4 * TAPS_PER_UI);
    cfg_points = pick(12, 48);
    fit_points();
    noise_width = 0;
    place_windows(5, 30, 0, 0);
    for (int u = 0; u < NUM_UNITS; u++)
      if (win_kind[u] == WIN_WIDE) begin
        win_hi[u] = win_lo[u] + pick(cfg_min_run, 4 * cfg_step + cfg_min_run);
      end
    add_twins(90);
  endtask

  // MIN_RUN of 0, read as a run of one tap
  task automatic config_min_run_zero();
    config_basic();
    cfg_min_run = 0;
    cfg_unit_en = random_unit_en();
    place_windows(10, 10, 30, 10);
  endtask

  task automatic config_random();
    case (pick(
        0, 6
    ))
      0: config_basic();
      1: config_straddle();
      2: config_noise();
      3: config_min_run();
      4: config_gate();
      5: config_twin();
      default: config_edges();
    endcase
  endtask

  // -------------------------------------------------------------------
  // PASS MODEL
  // -------------------------------------------------------------------
  function automatic bit near(int position, int boundary);
    return (position >= boundary - noise_width) && (position <= boundary + noise_width);
  endfunction

  // Bits of units outside the probe are random, the search must ignore them
  function automatic logic [NUM_UNITS-1:0] pass_vector(int mask, int pos[32]);
    logic [NUM_UNITS-1:0] pass;
    pass = NUM_UNITS'($urandom);
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (!mask[u]) continue;
      if (win_kind[u] == WIN_NONE) pass[u] = 1'b0;
      else if (noise_width > 0 && (near(
              pos[u], win_lo[u]
          ) || near(
              pos[u], win_hi[u]
          ) || (twin_lo[u] <= twin_hi[u] && (near(
              pos[u], twin_lo[u]
          ) || near(
              pos[u], twin_hi[u]
          )))))
        pass[u] = 1'($urandom);
      else
        pass[u] = (pos[u] >= win_lo[u] && pos[u] <= win_hi[u]) ||
                  (pos[u] >= twin_lo[u] && pos[u] <= twin_hi[u]);
    end
    return pass;
  endfunction

  // -------------------------------------------------------------------
  // CHECKS
  // -------------------------------------------------------------------
  task automatic check_idle_outputs(string where);
    if ($isunknown(eye_seq_probe_valid) || $isunknown(eye_seq_done))
      report_error($sformatf("%s: probe_valid or done unknown", where));
    else if (eye_seq_probe_valid || eye_seq_done)
      report_error(
          $sformatf(
          "%s: probe_valid %0b done %0b while idle", where, eye_seq_probe_valid, eye_seq_done));
  endtask

  // Compare one offered probe with the model; returns 0 on a mismatch
  function automatic bit probe_matches(int exp_mask, int exp_uniform, int exp_pos[32],
                                       output string why);
    why = "";
    if ($isunknown(eye_seq_probe_uniform) || $isunknown(eye_seq_probe_mask)) begin
      why = "uniform or mask unknown";
      return 1'b0;
    end
    if (int'(eye_seq_probe_uniform) != exp_uniform) begin
      why = $sformatf("uniform %0b expected %0d", eye_seq_probe_uniform, exp_uniform);
      return 1'b0;
    end
    if (int'(eye_seq_probe_mask) != exp_mask) begin
      why = $sformatf("mask 0x%04h expected 0x%04h", eye_seq_probe_mask, exp_mask);
      return 1'b0;
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      delay_t seen;
      if (!exp_mask[u]) continue;
      seen = eye_seq_probe_uniform ? eye_seq_probe_pos[0] : eye_seq_probe_pos[u];
      if ($isunknown(seen) || int'(seen) != exp_pos[u]) begin
        why = $sformatf("unit %0d position 0x%04h expected 0x%04h", u, seen, exp_pos[u]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic check_result();
    int exp_center[32];
    int exp_found;
    exp_found = mrw_model_eye_result(exp_center);
    if ($isunknown(eye_seq_found) || int'(eye_seq_found) != exp_found) begin
      report_error($sformatf("found 0x%04h expected 0x%04h", eye_seq_found, exp_found));
      show_search();
      return;
    end
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (!exp_found[u]) continue;
      if ($isunknown(eye_seq_center[u]) || int'(eye_seq_center[u]) != exp_center[u]) begin
        report_error($sformatf(
                     "unit %0d centre 0x%04h expected 0x%04h (window %0d..%0d)",
                     u,
                     eye_seq_center[u],
                     exp_center[u],
                     win_lo[u],
                     win_hi[u]
                     ));
      end
    end
    units_found += $countones(exp_found);

    if (noise_width == 0)
      for (int u = 0; u < NUM_UNITS; u++) begin
        real err;
        if (!exp_found[u] || win_kind[u] == WIN_NARROW || twin_lo[u] <= twin_hi[u]) continue;
        err = linear_of(delay_t'(16'(exp_center[u]))) - mrw_model_true_center(win_lo[u], win_hi[u]);
        if (err < 0.0) err = -err;
        center_err_sum += err;
        center_err_count++;
        if (err > center_err_max) center_err_max = err;
      end
  endtask

  task automatic show_search();
    $display("search %0d: unit_en 0x%04h R0 %0d S %0d N %0d F %0d P %0d noise %0d", searches,
             cfg_unit_en, cfg_range_start, cfg_step, cfg_points, cfg_min_run, cfg_passes,
             noise_width);
    for (int u = 0; u < NUM_UNITS; u++)
      if (cfg_unit_en[u])
        $display(
            "  unit %0d window kind %0d %0d..%0d, %0d..%0d",
            u,
            win_kind[u],
            win_lo[u],
            win_hi[u],
            twin_lo[u],
            twin_hi[u]
        );
  endtask

  // Wait for probe_valid or done, within the probe watchdog
  task automatic wait_offer(output bit timed_out);
    int waited;
    waited = 0;
    timed_out = 1'b0;
    while (eye_seq_probe_valid !== 1'b1 && eye_seq_done !== 1'b1) begin
      if ($isunknown(eye_seq_probe_valid) || $isunknown(eye_seq_done)) begin
        report_error("probe_valid or done unknown during a search");
        timed_out = 1'b1;
        return;
      end
      if (waited == PROBE_WAIT_LIMIT) begin
        report_error($sformatf(
                     "cycle watchdog: no probe or done within %0d cycles", PROBE_WAIT_LIMIT));
        timed_out = 1'b1;
        return;
      end
      tick();
      waited++;
    end
  endtask

  task automatic drive_idle();
    seq_eye_clear      = 1'b0;
    seq_eye_start      = 1'b0;
    seq_eye_probe_ack  = 1'b0;
    seq_eye_pass_valid = 1'b0;
    seq_eye_pass       = '0;
  endtask

  task automatic abort_search(bit by_reset);
    aborts++;
    drive_idle();
    if (by_reset) begin
      #2 rst_n = 1'b0;
      repeat (pick(1, 3)) tick();
      if (eye_seq_probe_valid !== 1'b0 || eye_seq_done !== 1'b0)
        report_error("probe_valid or done not low in reset");
      rst_n = 1'b1;
    end else begin
      seq_eye_clear = 1'b1;
      tick();
      seq_eye_clear = 1'b0;
    end
    for (int i = 0; i < 4; i++) begin
      tick();
      check_idle_outputs(by_reset ? "after reset" : "after clear");
    end
  endtask

  // -------------------------------------------------------------------
  // ONE SEARCH
  // -------------------------------------------------------------------
  // abort_at: probe index at which the search is cleared (or reset), -1 for none.
  // abort_stage 0 aborts before the ack, s > 0 after the ack and s - 1 results.
  task automatic run_search(int abort_at, int abort_stage, bit by_reset);
    int exp_pos[32];
    int exp_mask;
    int exp_uniform;
    int probe;
    bit more;
    bit timed_out;
    string why;

    searches++;
    mrw_model_eye_begin(NUM_UNITS, cfg_unit_en, split_word(cfg_range_start), cfg_step, cfg_points,
                        cfg_min_run, cfg_passes);

    seq_eye_unit_en     = NUM_UNITS'(cfg_unit_en);
    seq_eye_range_start = delay_t'(split_word(cfg_range_start));
    seq_eye_coarse_step = 9'(cfg_step);
    seq_eye_min_run     = 8'(cfg_min_run);
    seq_eye_points      = 8'(cfg_points);
    seq_eye_passes      = 3'(cfg_passes);
    seq_eye_start       = 1'b1;
    tick();
    seq_eye_start = 1'b0;

    probe = 0;
    forever begin
      wait_offer(timed_out);
      if (timed_out) begin
        abort_search(1'b0);
        return;
      end

      more = mrw_model_eye_next(exp_pos, exp_mask, exp_uniform) != 0;

      // Done
      if (eye_seq_done === 1'b1) begin
        if (eye_seq_probe_valid !== 1'b0) report_error("probe_valid high with done");
        if (more) begin
          report_error($sformatf("done after %0d probes, the model expects another probe", probe));
          abort_search(1'b0);
          return;
        end
        check_result();
        // Results hold after done, and done is a pulse
        for (int i = pick(1, 6); i > 0; i--) begin
          int found_before;
          delay_t [NUM_UNITS-1:0] center_before;
          found_before  = int'(eye_seq_found);
          center_before = eye_seq_center;
          tick();
          if (eye_seq_done !== 1'b0) report_error("done longer than one cycle");
          if (eye_seq_probe_valid !== 1'b0) report_error("probe offered after done");
          if (int'(eye_seq_found) != found_before || eye_seq_center !== center_before)
            report_error("found or centre changed after done");
        end
        return;
      end

      // Probe
      if (!more) begin
        report_error($sformatf("probe %0d offered, the model expects done", probe));
        abort_search(1'b0);
        return;
      end
      if (!probe_matches(exp_mask, exp_uniform, exp_pos, why)) begin
        report_error($sformatf("probe %0d (search %0d): %s", probe, searches, why));
        show_search();
        abort_search(1'b0);
        return;
      end
      probes_checked++;
      if (verbose)
        $display(
            "probe %0d: uniform %0b mask 0x%04h pos[0] 0x%04h pos[lowest] 0x%04h",
            probe,
            eye_seq_probe_uniform,
            eye_seq_probe_mask,
            eye_seq_probe_pos[0],
            exp_pos[$clog2(
                exp_mask&-exp_mask
            )]
        );

      if (probe == abort_at && abort_stage == 0) begin
        repeat (pick(0, 3)) tick();
        abort_search(by_reset);
        return;
      end

      // Acknowledge after a random delay, the offer must hold meanwhile
      for (int i = pick(0, 5); i > 0; i--) begin
        tick();
        if (eye_seq_probe_valid !== 1'b1 || !probe_matches(exp_mask, exp_uniform, exp_pos, why))
          report_error($sformatf("probe %0d changed before its ack %s", probe, why));
      end
      seq_eye_probe_ack = 1'b1;
      tick();
      seq_eye_probe_ack = 1'b0;
      if (eye_seq_probe_valid !== 1'b0) report_error("probe_valid still high after the ack");

      // Decode the model's positions for the pass model
      for (int u = 0; u < NUM_UNITS; u++) exp_pos[u] = linear_of(delay_t'(16'(exp_pos[u])));

      for (int c = 0; c < cfg_passes; c++) begin
        logic [NUM_UNITS-1:0] pass;
        repeat (pick(
            0, 4
        )) begin
          tick();
          if (eye_seq_probe_valid !== 1'b0 || eye_seq_done !== 1'b0)
            report_error("probe or done offered before the votes");
        end
        if (probe == abort_at && abort_stage == c + 1) begin
          abort_search(by_reset);
          return;
        end
        pass = pass_vector(exp_mask, exp_pos);
        mrw_model_eye_command(int'(pass));
        seq_eye_pass_valid = 1'b1;
        seq_eye_pass       = pass;
        tick();
        seq_eye_pass_valid = 1'b0;
        seq_eye_pass       = NUM_UNITS'($urandom);
      end
      seq_eye_pass = '0;
      probe++;
    end
  endtask

  // -------------------------------------------------------------------
  // TESTS
  // -------------------------------------------------------------------
  task automatic run_test();
    int count;
    count = (TAPS_PER_UI > 128) ? 8 : 16;
    case (test_name)
      "eye_basic":
      for (int i = 0; i < count; i++) begin
        config_basic();
        run_search(-1, 0, 1'b0);
      end
      "eye_straddle":
      for (int i = 0; i < count; i++) begin
        config_straddle();
        run_search(-1, 0, 1'b0);
      end
      "eye_noise":
      for (int i = 0; i < count; i++) begin
        config_noise();
        run_search(-1, 0, 1'b0);
      end
      "eye_minrun":
      for (int i = 0; i < count; i++) begin
        config_min_run();
        run_search(-1, 0, 1'b0);
      end
      "eye_twin":
      for (int i = 0; i < count; i++) begin
        config_twin();
        run_search(-1, 0, 1'b0);
      end
      "eye_minrun0":
      for (int i = 0; i < count; i++) begin
        config_min_run_zero();
        run_search(-1, 0, 1'b0);
      end
      // No coarse point, or no unit enabled: done without a probe
      "eye_empty":
      for (int i = 0; i < count; i++) begin
        config_basic();
        if (i % 2 == 0) cfg_points = 0;
        else cfg_unit_en = 0;
        run_search(-1, 0, 1'b0);
      end
      "eye_gate":
      for (int i = 0; i < 2 * count; i++) begin
        config_gate();
        run_search(-1, 0, 1'b0);
      end
      "eye_edges":
      for (int i = 0; i < 2 * count; i++) begin
        config_edges();
        run_search(-1, 0, 1'b0);
      end
      // Every other search is cleared or reset at a random probe, the next one must be clean
      "eye_clear", "eye_reset":
      for (int i = 0; i < count; i++) begin
        config_random();
        if (i % 2 == 0) run_search(pick(0, 20), pick(0, cfg_passes), test_name == "eye_reset");
        else run_search(-1, 0, 1'b0);
      end
      "eye_random", "eye_taps100", "eye_taps256": begin
        if (test_name == "eye_taps100" && TAPS_PER_UI != 100)
          report_error($sformatf("eye_taps100 needs TAPS_PER_UI 100, built with %0d", TAPS_PER_UI));
        if (test_name == "eye_taps256" && TAPS_PER_UI != 256)
          report_error($sformatf("eye_taps256 needs TAPS_PER_UI 256, built with %0d", TAPS_PER_UI));
        for (int i = 0; i < 2 * count; i++) begin
          config_random();
          run_search(-1, 0, 1'b0);
        end
      end
      default: report_error($sformatf("unknown test '%s'", test_name));
    endcase
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    searches = 0;
    probes_checked = 0;
    units_found = 0;
    aborts = 0;
    center_err_sum = 0.0;
    center_err_max = 0.0;
    center_err_count = 0;
    noise_width = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "eye_basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    verbose = $test$plusargs("VERBOSE");
    void'($urandom(seed));
    $display("test %s, seed %0d, TAPS_PER_UI %0d", test_name, seed, TAPS_PER_UI);

    mrw_model_build(2, 2, TAPS_PER_UI, 4);

    drive_idle();
    seq_eye_unit_en     = '0;
    seq_eye_range_start = '0;
    seq_eye_coarse_step = 9'd1;
    seq_eye_min_run     = '0;
    seq_eye_points      = '0;
    seq_eye_passes      = 3'd1;
    rst_n               = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    for (int i = 0; i < 3; i++) begin
      tick();
      check_idle_outputs("after reset");
      if ($isunknown(eye_seq_signature)) report_error("signature unknown after reset");
    end

    run_test();
    repeat (4) tick();
    finish_run();
  end

endmodule
