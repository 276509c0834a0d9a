module mrw_eye_tb;
  import mrw_pkg::*;

  `include "mrw_model_dpi.svh"

  parameter int unsigned TAPS_PER_UI = 64;

  localparam int unsigned NUM_UNITS = 16;
  localparam int unsigned LANES = NUM_UNITS / 8;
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
  logic                   seq_eye_rescan;
  logic                   seq_eye_recenter;
  logic                   seq_eye_first_run;
  delay_t [NUM_UNITS-1:0] seq_eye_center;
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
  delay_t [NUM_UNITS-1:0] eye_seq_left;
  delay_t [NUM_UNITS-1:0] eye_seq_right;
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
      .seq_eye_rescan       (seq_eye_rescan),
      .seq_eye_recenter     (seq_eye_recenter),
      .seq_eye_first_run    (seq_eye_first_run),
      .seq_eye_center       (seq_eye_center),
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
      .eye_seq_signature    (eye_seq_signature)
  );

  logic                            seq_vref_clear;
  logic                            seq_vref_start;
  vref_grid_t                      seq_vref_grid;
  logic                            seq_vref_per_lane;
  logic       [    LANES-1:0][6:0] seq_vref_dflt;
  logic                            vref_seq_point_valid;
  logic       [    LANES-1:0][6:0] vref_seq_code;
  logic       [    LANES-1:0]      vref_seq_group_mask;
  logic                            vref_seq_uniform;
  logic       [NUM_UNITS-1:0]      vref_seq_unit_en;
  logic                            vref_seq_halve;
  logic                            seq_vref_point_ack;
  logic                            vref_seq_done;
  logic       [    LANES-1:0]      vref_seq_found;
  logic       [         15:0]      vref_seq_signature;

  mrw_vref_search #(
      .NUM_UNITS   (NUM_UNITS),
      .LANES_PER_CH(LANES),
      .TAPS_PER_UI (TAPS_PER_UI)
  ) u_vref (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_vref_clear      (seq_vref_clear),
      .seq_vref_start      (seq_vref_start),
      .seq_vref_grid       (seq_vref_grid),
      .seq_vref_per_lane   (seq_vref_per_lane),
      .seq_vref_dflt       (seq_vref_dflt),
      .vref_seq_point_valid(vref_seq_point_valid),
      .vref_seq_code       (vref_seq_code),
      .vref_seq_group_mask (vref_seq_group_mask),
      .vref_seq_uniform    (vref_seq_uniform),
      .vref_seq_unit_en    (vref_seq_unit_en),
      .vref_seq_halve      (vref_seq_halve),
      .seq_vref_point_ack  (seq_vref_point_ack),
      .eye_seq_done        (eye_seq_done),
      .eye_seq_found       (eye_seq_found),
      .eye_seq_left        (eye_seq_left),
      .eye_seq_right       (eye_seq_right),
      .vref_seq_done       (vref_seq_done),
      .vref_seq_found      (vref_seq_found),
      .vref_seq_signature  (vref_seq_signature)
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
  int rescan_searches;  // searches started with rescans
  int rescan_probes;  // probes of rescan passes
  int grids;
  int grid_points;
  int halve_points;  // grid points searched at S' and N'
  int split_points;  // grid points with more than one code
  int end_points;  // grid points at code 0 or 127
  int default_groups;  // groups left at their default code
  int no_transition_units;  // WL units whose left scan passed throughout
  int min_no_transition_units;
  int min_rescan_probes;  // stimulus the test must reach, checked at the end
  int min_grid_points;
  int min_halve_points;
  int min_split_points;
  int min_end_points;
  bit search_ok;  // the last search ended with done, as the model expected
  bit vref_ack_with_start;  // acknowledge the Vref point with the next search start
  bit verbose;
  logic [15:0] reset_signature;  // eye signature just after the first reset

  // Vref grid and the channel behind it. A unit's eye is unit_width[u] taps wide at
  // its lane's optimum code and loses lane_slope taps per code away from it.
  int grid_per_lane;
  int grid_start;
  int grid_step;
  int grid_count;
  int grid_dflt[4];
  int lane_code[4];  // Vref code each lane sees now
  int lane_opt[4];
  int lane_slope[4];
  int unit_mid[NUM_UNITS];
  int unit_width[NUM_UNITS];

  // Search settings, positions are linear
  int cfg_unit_en;
  int cfg_range_start;
  int cfg_step;
  int cfg_points;
  int cfg_min_run;
  int cfg_passes;
  int cfg_rescan;
  int cfg_recenter;
  int cfg_first_run;  // WL choice of the coarse run
  int cfg_center[32];  // c_k1 = c_k2 of a re-centre search, split words

  // Pass windows
  int win_kind[NUM_UNITS];
  int win_lo[NUM_UNITS];
  int win_hi[NUM_UNITS];
  int twin_lo[NUM_UNITS];  // second window of the same width, empty when lo > hi
  int twin_hi[NUM_UNITS];
  int cfg_once_pos[NUM_UNITS];  // the first probe at this position fails every vote
  int cfg_once_armed[NUM_UNITS];
  int once_pos[NUM_UNITS];  // the same, taken over by the running search
  int once_votes[NUM_UNITS];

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
    $display("rescan searches %0d, rescan probes %0d, grids %0d, grid points %0d", rescan_searches,
             rescan_probes, grids, grid_points);
    $display("WL units without a transition %0d", no_transition_units);
    $display(
        "grid points at S/2 %0d, with several codes %0d, at code 0 or 127 %0d, groups at default %0d",
        halve_points, split_points, end_points, default_groups);
    if (center_err_count > 0)
      $display(
          "centring error over %0d clean windows: mean %0.2f taps, max %0.1f taps",
          center_err_count,
          center_err_sum / center_err_count,
          center_err_max
      );
    if (rescan_probes < min_rescan_probes)
      report_error(
          $sformatf(
          "stimulus reached %0d rescan probes, the test needs %0d", rescan_probes, min_rescan_probes
          ));
    if (halve_points < min_halve_points || split_points < min_split_points ||
        end_points < min_end_points)
      report_error($sformatf(
                   "stimulus reached %0d, %0d, %0d halved, split and end points, the test needs %0d, %0d, %0d",
                   halve_points,
                   split_points,
                   end_points,
                   min_halve_points,
                   min_split_points,
                   min_end_points
                   ));
    if (no_transition_units < min_no_transition_units)
      report_error($sformatf(
                   "stimulus reached %0d WL units without a transition, the test needs %0d",
                   no_transition_units,
                   min_no_transition_units
                   ));
    if (grid_points < min_grid_points)
      report_error(
          $sformatf(
          "stimulus reached %0d grid points, the test needs %0d", grid_points, min_grid_points));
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

  // Keep F inside its 8-bit field and the highest probe, c_(N-1) + S + F - 1, inside the
  // delay line
  task automatic fit_points();
    int reach;
    cfg_min_run = min2(cfg_min_run, 255);
    reach = cfg_step + cfg_min_run;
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

  // Narrow eyes at every alignment against the coarse grid: S = 8, F = 2 and a 6-tap eye
  // at c_k + a, a = 0 to 7. Only a = 1 and 2 hold no coarse point and need the rescan.
  task automatic config_rescan_narrow(int shift);
    int first_k;
    cfg_unit_en = (1 << NUM_UNITS) - 1;
    cfg_step = 8;
    cfg_min_run = 2;
    cfg_passes = odd_passes();
    cfg_range_start = pick(0, 4 * TAPS_PER_UI);
    cfg_points = pick(8, 24);
    fit_points();
    noise_width = 0;
    first_k = pick(1, cfg_points - 3);
    for (int u = 0; u < NUM_UNITS; u++) begin
      win_kind[u] = WIN_NARROW;
      win_lo[u]   = cfg_range_start + (first_k + u / 8) * cfg_step + (u + shift) % 8;
      win_hi[u]   = win_lo[u] + 5;
      twin_lo[u]  = 1;
      twin_hi[u]  = 0;
    end
    cfg_rescan = 1;
  endtask

  // Narrow eyes and bits without any eye, each with any coarse step
  task automatic config_rescan_mixed();
    cfg_unit_en = random_unit_en();
    cfg_step = pick(2, TAPS_PER_UI);
    cfg_min_run = pick(1, cfg_step);
    cfg_passes = odd_passes();
    cfg_range_start = pick(0, 4 * TAPS_PER_UI);
    cfg_points = pick(4, 24);
    fit_points();
    noise_width = 0;
    place_windows(30, 50, 0, 0);
    add_twins(10);
    cfg_rescan = 1;
  endtask

  // Eyes narrower than S across a UI boundary
  task automatic config_rescan_straddle();
    cfg_unit_en = random_unit_en();
    cfg_step = pick(2, TAPS_PER_UI);
    cfg_min_run = pick(1, cfg_step / 2 + 1);
    cfg_passes = odd_passes();
    cfg_range_start = pick(0, 4 * TAPS_PER_UI);
    cfg_points = pick(4, 24);
    fit_points();
    noise_width = 0;
    place_windows(10, 0, 0, 0);
    for (int u = 0; u < NUM_UNITS; u++) begin
      int boundary;
      int scan_hi;
      if (win_kind[u] == WIN_NONE) continue;
      scan_hi = cfg_range_start + (cfg_points - 1) * cfg_step;
      boundary = ((pick(cfg_range_start + cfg_step, max2(cfg_range_start + cfg_step, scan_hi)) +
                   TAPS_PER_UI - 1) / TAPS_PER_UI) * TAPS_PER_UI;
      win_kind[u] = WIN_STRADDLE;
      win_lo[u] = boundary - pick(1, max2(1, cfg_step - 1));
      win_hi[u] = win_lo[u] + pick(max2(0, cfg_min_run - 1), cfg_step - 1);
    end
    cfg_rescan = 1;
  endtask

  // Noisy passes around narrow and random eyes
  task automatic config_rescan_noise();
    cfg_unit_en = random_unit_en();
    cfg_step = pick(4, TAPS_PER_UI / 2);
    cfg_min_run = pick(1, cfg_step);
    cfg_passes = (pick(0, 2) == 0) ? 1 : 2 * pick(1, 3) + 1;
    cfg_range_start = pick(0, 4 * TAPS_PER_UI);
    cfg_points = pick(4, 20);
    fit_points();
    noise_width = pick(1, 3);
    place_windows(15, 45, 15, 15);
    add_twins(15);
    cfg_rescan = 1;
  endtask

  // Closing-pass re-centre: no coarse scan, fine scans around a given centre per unit. The
  // eye has moved by up to about S since the centre was found, now and then far enough that
  // an edge falls outside its scan, and some centres sit close to 0.
  task automatic config_recenter();
    cfg_unit_en = random_unit_en();
    cfg_step = (pick(0, 2) == 0) ? pick(1, TAPS_PER_UI) : TAPS_PER_UI;
    cfg_min_run = pick(1, 8);
    cfg_passes = odd_passes();
    cfg_range_start = 0;
    cfg_points = 1;
    cfg_rescan = pick(0, 1);
    cfg_recenter = 1;
    noise_width = (pick(0, 2) == 0) ? pick(1, 2) : 0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      int centre;
      int half;
      centre = (pick(0, 4) == 0) ? pick(0, cfg_step) : pick(cfg_step, 6 * TAPS_PER_UI);
      half = pick(cfg_min_run, 2 * cfg_step + cfg_min_run);
      cfg_center[u] = split_word(centre);
      twin_lo[u] = 1;
      twin_hi[u] = 0;
      if (pick(0, 9) == 0) begin
        win_kind[u] = WIN_NONE;
        win_lo[u]   = 1;
        win_hi[u]   = 0;
      end else begin
        win_kind[u] = WIN_WIDE;
        win_lo[u]   = centre - half + pick(-cfg_step, cfg_step);
        win_hi[u]   = win_lo[u] + 2 * half;
      end
    end
  endtask

  // Counted-edge corners, one per case: 0 an eye narrower than S and F, 1 an eye across a
  // UI boundary, 2 a scan clipped at 0, 3 chance votes at both ends of the fine scans,
  // 4 one unit of the first lane without an eye
  task automatic config_counted(int which);
    int boundary;
    cfg_unit_en = (1 << NUM_UNITS) - 1;
    cfg_step = pick(4, min2(32, TAPS_PER_UI));
    cfg_min_run = pick(2, cfg_step);
    cfg_passes = odd_passes();
    cfg_range_start = pick(0, 4 * TAPS_PER_UI);
    cfg_points = pick(8, 24);
    cfg_rescan = 1;
    cfg_recenter = 0;
    noise_width = 0;
    if (which == 2) cfg_range_start = 0;
    fit_points();
    place_windows(0, 0, 0, 0);
    for (int u = 0; u < NUM_UNITS; u++) begin
      case (which)
        0: begin
          win_kind[u] = WIN_NARROW;
          win_lo[u]   = pick(cfg_range_start, cfg_range_start + (cfg_points - 2) * cfg_step);
          win_hi[u]   = win_lo[u] + pick(0, min2(cfg_step, cfg_min_run) - 1);
        end
        1: begin
          boundary = ((pick(cfg_range_start + cfg_step, cfg_range_start + (cfg_points - 2) *
                            cfg_step) + TAPS_PER_UI - 1) / TAPS_PER_UI) * TAPS_PER_UI;
          win_kind[u] = WIN_STRADDLE;
          win_lo[u] = boundary - pick(1, 2 * cfg_step);
          win_hi[u] = boundary + pick(0, 2 * cfg_step);
        end
        2: begin
          win_kind[u] = WIN_WIDE;
          win_lo[u]   = pick(-cfg_step, 2);
          win_hi[u]   = win_lo[u] + pick(cfg_min_run, 3 * cfg_step);
        end
        default: begin
        end
      endcase
    end
    if (which == 3) begin
      cfg_passes  = 2 * pick(1, 3) + 1;
      noise_width = pick(1, max2(1, cfg_min_run / 2));
    end
    if (which == 4) begin
      int none;
      none = pick(0, 7);
      win_kind[none] = WIN_NONE;
      win_lo[none] = 1;
      win_hi[none] = 0;
    end
  endtask

  // Write leveling: feedback high for one UI of every two, each unit with its own first
  // 0-to-1 edge at T / 2 to 3T / 2, so a unit with its edge above T is high at R0 already.
  // The scan ends before the third high period. Now and then a unit of the second lane
  // keeps only the period around R0.
  task automatic config_wl();
    cfg_unit_en = random_unit_en();
    cfg_step = pick(2, TAPS_PER_UI / 2);
    cfg_min_run = pick(1, cfg_step);
    cfg_passes = odd_passes();
    cfg_range_start = 0;
    cfg_points = pick(TAPS_PER_UI / cfg_step, (5 * TAPS_PER_UI / 2 - 1) / cfg_step);
    cfg_rescan = 1;
    cfg_recenter = 0;
    cfg_first_run = 1;
    fit_points();
    noise_width = (pick(0, 3) == 0) ? pick(1, 2) : 0;
    for (int u = 0; u < NUM_UNITS; u++) begin
      int rise;
      rise = pick(TAPS_PER_UI / 2, 3 * TAPS_PER_UI / 2);
      win_kind[u] = WIN_WIDE;
      win_lo[u] = rise - 2 * TAPS_PER_UI;
      win_hi[u] = rise - TAPS_PER_UI - 1;
      twin_lo[u] = rise;
      twin_hi[u] = rise + TAPS_PER_UI - 1;
      if (u >= 8 && pick(0, 3) == 0) begin
        twin_lo[u] = 1;
        twin_hi[u] = 0;
      end
    end
  endtask

  // Fine scans past the failing coarse point c_k1 - S, one case per value of which:
  // 0 c_k1 - S inside the left band and failing its coarse probe, 1 a rescan with S' below
  // 2F and noisy bands, 2 WL units high at R0 whose coarse probe at R0 fails, 3 left scans
  // clipped at 0, some with the coarse probe at 0 failing
  task automatic config_band(int which);
    int first_k;
    cfg_unit_en = (1 << NUM_UNITS) - 1;
    cfg_passes = odd_passes();
    cfg_rescan = 1;
    cfg_recenter = 0;
    cfg_first_run = 0;
    noise_width = pick(1, 2);
    case (which)
      0: begin
        cfg_step = pick(2 * noise_width + 1, min2(32, TAPS_PER_UI));
        cfg_min_run = pick(2 * noise_width, max2(2 * noise_width, cfg_step));
        cfg_range_start = pick(0, 4 * TAPS_PER_UI);
        cfg_points = pick(10, 24);
        fit_points();
        for (int u = 0; u < NUM_UNITS; u++) begin
          int coarse;
          first_k = pick(1, cfg_points - 5);
          coarse = cfg_range_start + first_k * cfg_step;
          win_kind[u] = WIN_WIDE;
          win_lo[u] = coarse + pick(-noise_width, noise_width);
          win_hi[u] = win_lo[u] + pick(2 * cfg_step + cfg_min_run, 3 * cfg_step + cfg_min_run);
          twin_lo[u] = 1;
          twin_hi[u] = 0;
          cfg_once_pos[u] = coarse;
          cfg_once_armed[u] = (pick(0, 3) != 0);
        end
      end
      1: begin
        cfg_step = 2 * pick(2 * noise_width + 2, min2(16, TAPS_PER_UI / 2));
        cfg_min_run = pick(cfg_step / 4 + 1, cfg_step / 2);
        cfg_range_start = pick(0, 4 * TAPS_PER_UI);
        cfg_points = pick(8, 20);
        fit_points();
        for (int u = 0; u < NUM_UNITS; u++) begin
          int middle;
          first_k = pick(0, cfg_points - 2);
          middle = cfg_range_start + first_k * cfg_step + cfg_step / 2;
          win_kind[u] = WIN_NARROW;
          win_lo[u] = middle - pick(noise_width + 1, cfg_step / 2 - noise_width - 1);
          win_hi[u] = middle + pick(noise_width + 1, cfg_step / 2 - noise_width - 1);
          twin_lo[u] = 1;
          twin_hi[u] = 0;
        end
      end
      2: begin
        config_wl();
        noise_width = pick(1, 2);
        for (int u = 0; u < NUM_UNITS; u++) begin
          cfg_once_pos[u] = 0;
          cfg_once_armed[u] = (win_hi[u] > cfg_step + cfg_min_run + noise_width) && pick(0, 3) != 0;
        end
      end
      default: begin
        cfg_step = pick(2, min2(32, TAPS_PER_UI));
        cfg_min_run = pick(1, cfg_step);
        cfg_range_start = 0;
        cfg_points = pick(8, 24);
        noise_width = pick(0, 2);
        fit_points();
        for (int u = 0; u < NUM_UNITS; u++) begin
          win_kind[u] = WIN_WIDE;
          win_lo[u] = pick(-cfg_step, cfg_step / 2);
          win_hi[u] = pick(cfg_step + cfg_min_run, 4 * cfg_step);
          twin_lo[u] = 1;
          twin_hi[u] = 0;
          cfg_once_pos[u] = 0;
          cfg_once_armed[u] = (win_lo[u] <= 0 && pick(0, 1) == 1);
        end
      end
    endcase
  endtask

  task automatic config_rescan_random();
    case (pick(
        0, 4
    ))
      0: config_rescan_narrow(pick(0, 7));
      1: config_rescan_mixed();
      2: config_rescan_straddle();
      3: config_rescan_noise();
      default: begin
        config_random();
        cfg_rescan = 1;
      end
    endcase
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
      if (once_votes[u] > 0 && pos[u] == once_pos[u]) begin
        pass[u] = 1'b0;
        once_votes[u]--;
      end
    end
    return pass;
  endfunction

  // -------------------------------------------------------------------
  // CHECKS
  // -------------------------------------------------------------------
  // A clear returns every register to its reset value, and the signature folds them all
  task automatic check_reset_signature(string where);
    if (eye_seq_signature !== reset_signature)
      report_error($sformatf(
                   "%s: signature 0x%04h, expected 0x%04h as after the first reset",
                   where,
                   eye_seq_signature,
                   reset_signature
                   ));
  endtask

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
    int exp_left  [32];
    int exp_right [32];
    int exp_found;
    exp_found = mrw_model_eye_result(exp_center);
    if (mrw_model_eye_edges(exp_left, exp_right) != exp_found)
      report_error("model: found masks of the result and the edges differ");
    for (int u = 0; u < NUM_UNITS; u++) begin
      int want_left;
      int want_right;
      want_left  = exp_found[u] ? exp_left[u] : 0;
      want_right = exp_found[u] ? exp_right[u] : 0;
      if ($isunknown(
              eye_seq_left[u]
          ) || $isunknown(
              eye_seq_right[u]
          ) || int'(eye_seq_left[u]) != want_left || int'(eye_seq_right[u]) != want_right)
        report_error($sformatf(
                     "unit %0d edges 0x%04h..0x%04h expected 0x%04h..0x%04h (window %0d..%0d)",
                     u,
                     eye_seq_left[u],
                     eye_seq_right[u],
                     want_left,
                     want_right,
                     win_lo[u],
                     win_hi[u]
                     ));
    end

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
    no_transition_units += $countones(mrw_model_eye_no_transition());

    // A re-centre scan may not reach both edges of a wide eye, so it stays out of the figure
    if (noise_width == 0 && cfg_recenter == 0)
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
    $display("search %0d: unit_en 0x%04h R0 %0d S %0d N %0d F %0d P %0d noise %0d rescan %0d",
             searches, cfg_unit_en, cfg_range_start, cfg_step, cfg_points, cfg_min_run, cfg_passes,
             noise_width, cfg_rescan);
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
    seq_eye_clear       = 1'b0;
    seq_eye_start       = 1'b0;
    seq_eye_probe_ack   = 1'b0;
    seq_eye_pass_valid  = 1'b0;
    seq_eye_pass        = '0;
    seq_vref_clear      = 1'b0;
    seq_vref_start      = 1'b0;
    seq_vref_point_ack  = 1'b0;
    vref_ack_with_start = 1'b0;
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
    check_reset_signature(by_reset ? "after reset" : "after clear");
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
    search_ok = 1'b0;
    if (cfg_rescan != 0) rescan_searches++;
    for (int u = 0; u < NUM_UNITS; u++) begin
      once_pos[u] = cfg_once_pos[u];
      once_votes[u] = cfg_once_armed[u] ? cfg_passes : 0;
      cfg_once_armed[u] = 0;
    end
    if (cfg_recenter != 0)
      mrw_model_eye_begin_recentre(NUM_UNITS, cfg_unit_en, cfg_center, cfg_step, cfg_min_run,
                                   cfg_passes);
    else
      mrw_model_eye_begin_wl(NUM_UNITS, cfg_unit_en, split_word(cfg_range_start), cfg_step,
                             cfg_points, cfg_min_run, cfg_passes, cfg_rescan, cfg_first_run);

    seq_eye_unit_en     = NUM_UNITS'(cfg_unit_en);
    seq_eye_range_start = delay_t'(split_word(cfg_range_start));
    seq_eye_coarse_step = 9'(cfg_step);
    seq_eye_min_run     = 8'(cfg_min_run);
    seq_eye_points      = 8'(cfg_points);
    seq_eye_passes      = 3'(cfg_passes);
    seq_eye_rescan      = cfg_rescan != 0;
    seq_eye_recenter    = cfg_recenter != 0;
    seq_eye_first_run   = cfg_first_run != 0;
    for (int u = 0; u < NUM_UNITS; u++) seq_eye_center[u] = delay_t'(16'(cfg_center[u]));
    seq_eye_start      = 1'b1;
    seq_vref_point_ack = vref_ack_with_start;
    tick();
    seq_eye_start       = 1'b0;
    seq_vref_point_ack  = 1'b0;
    vref_ack_with_start = 1'b0;
    seq_eye_rescan      = 1'($urandom);
    seq_eye_recenter    = 1'($urandom);
    seq_eye_first_run   = 1'($urandom);
    seq_eye_center      = {NUM_UNITS{delay_t'($urandom)}};

    probe               = 0;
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
        search_ok = 1'b1;
        // Results hold after done, and done is a pulse
        for (int i = pick(1, 6); i > 0; i--) begin
          int found_before;
          delay_t [NUM_UNITS-1:0] center_before;
          delay_t [NUM_UNITS-1:0] left_before;
          delay_t [NUM_UNITS-1:0] right_before;
          found_before  = int'(eye_seq_found);
          center_before = eye_seq_center;
          left_before   = eye_seq_left;
          right_before  = eye_seq_right;
          tick();
          if (eye_seq_done !== 1'b0) report_error("done longer than one cycle");
          if (eye_seq_probe_valid !== 1'b0) report_error("probe offered after done");
          if (int'(eye_seq_found) != found_before || eye_seq_center !== center_before ||
              eye_seq_left !== left_before || eye_seq_right !== right_before)
            report_error("found, centre or edges changed after done");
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
      if (mrw_model_eye_pass_index() > 0) rescan_probes++;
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
  // VREF GRID
  // -------------------------------------------------------------------
  localparam int GRID_BASIC = 0;
  localparam int GRID_REPEAT = 1;
  localparam int GRID_FINE = 2;
  localparam int GRID_TIES = 3;
  localparam int GRID_CLAMP = 4;

  // Lane whose Vref a lane sees: its own in RD_2D, lane 0's in WR_2D
  function automatic int group_lane(int lane);
    if (grid_per_lane != 0) return lane;
    return 0;
  endfunction

  function automatic int abs_diff(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  // Pass windows of every unit at the codes its lane sees now
  task automatic place_vref_windows();
    for (int u = 0; u < NUM_UNITS; u++) begin
      int lane;
      int width;
      lane = u / 8;
      width = unit_width[u] -
          lane_slope[lane] * abs_diff(lane_code[group_lane(lane)], lane_opt[lane]);
      twin_lo[u] = 1;
      twin_hi[u] = 0;
      if (width <= 0) begin
        win_kind[u] = WIN_NONE;
        win_lo[u]   = 1;
        win_hi[u]   = 0;
      end else begin
        win_kind[u] = WIN_WIDE;
        win_lo[u]   = unit_mid[u] - width / 2;
        win_hi[u]   = win_lo[u] + width - 1;
      end
    end
  endtask

  // The 1D settings of the grid points and a channel for one grid of the given kind
  task automatic config_grid(int kind);
    int steps [3];
    int reach;
    steps = '{4, 8, min2(16, TAPS_PER_UI)};
    cfg_unit_en = (1 << NUM_UNITS) - 1;
    cfg_step = steps[pick(0, 2)];
    cfg_min_run = pick(1, 3);
    cfg_passes = odd_passes();
    cfg_range_start = pick(0, 2 * TAPS_PER_UI);
    cfg_points = pick(16, 30);
    cfg_rescan = 0;
    cfg_recenter = 0;
    if (kind == GRID_REPEAT) begin
      cfg_step = 16;
      cfg_min_run = pick(1, 2);
      cfg_points = pick(8, 16);
    end
    fit_points();
    noise_width = 0;
    grid_per_lane = pick(0, 1);
    grid_start = pick(0, 60);
    grid_step = pick(1, 20);
    grid_count = pick(1, 10);
    for (int g = 0; g < 4; g++) begin
      grid_dflt[g]  = pick(0, 127);
      lane_code[g]  = grid_dflt[g];
      lane_opt[g]   = pick(0, 127);
      lane_slope[g] = pick(0, 4);
    end

    // eyes inside the scanned range, wide enough to survive a few codes off the optimum
    reach = cfg_range_start + (cfg_points - 1) * cfg_step;
    for (int u = 0; u < NUM_UNITS; u++) begin
      unit_width[u] = pick(2 * cfg_step, 6 * cfg_step);
      unit_mid[u] = pick(
          cfg_range_start + unit_width[u] / 2 + cfg_step,
          max2(
              cfg_range_start + unit_width[u] / 2 + cfg_step, reach - unit_width[u] / 2 - cfg_step)
      );
    end

    case (kind)
      // Lane 0 (or the channel) has eyes between two coarse points at S, found only at S / 2;
      // lane 1 sometimes has no eye at any code.
      GRID_REPEAT: begin
        int first_k;
        first_k = pick(1, cfg_points - 3);
        for (int u = 0; u < NUM_UNITS; u++) begin
          if (u / 8 == 0 || grid_per_lane == 0) begin
            unit_width[u] = pick(6, 11);
            unit_mid[u]   = cfg_range_start + first_k * cfg_step + 3 + unit_width[u] / 2;
          end else if (pick(0, 1) == 1) begin
            unit_width[u] = 0;
          end
        end
        for (int g = 0; g < 4; g++) lane_slope[g] = pick(0, 1);
      end
      // Coarse Vref steps of 8 or more with the optimum between two coarse codes
      GRID_FINE: begin
        grid_step  = pick(8, 20);
        grid_count = pick(3, 6);
        for (int g = 0; g < 4; g++) begin
          lane_opt[g]   = grid_start + pick(0, grid_count - 2) * grid_step + pick(1, grid_step - 1);
          lane_slope[g] = pick(1, 3);
        end
      end
      // Flat lanes and optima halfway between coarse codes give equal scores
      GRID_TIES: begin
        grid_step = 2 * pick(2, 8);
        for (int g = 0; g < 4; g++) begin
          if (pick(0, 1) == 1) lane_slope[g] = 0;
          else lane_opt[g] = grid_start + pick(0, grid_count - 1) * grid_step + grid_step / 2;
        end
      end
      // Codes past 127 on the coarse grid, and fine points below 0 or above 127
      GRID_CLAMP: begin
        if (pick(0, 1) == 1) begin
          grid_start = pick(96, 127);
          grid_step  = pick(8, 40);
          grid_count = pick(3, 8);
          for (int g = 0; g < 4; g++) lane_opt[g] = pick(120, 127);
        end else begin
          grid_start = pick(0, 3);
          grid_step  = pick(8, 24);
          grid_count = pick(2, 5);
          for (int g = 0; g < 4; g++) lane_opt[g] = pick(0, 2);
        end
        for (int g = 0; g < 4; g++) lane_slope[g] = pick(1, 2);
      end
      default: begin
      end
    endcase
  endtask

  task automatic check_vref_idle(string where);
    if (vref_seq_point_valid !== 1'b0 || vref_seq_done !== 1'b0)
      report_error(
          $sformatf(
          "%s: Vref point_valid %b done %b while idle", where, vref_seq_point_valid, vref_seq_done
          ));
    if ($isunknown(vref_seq_signature))
      report_error($sformatf("%s: Vref signature unknown", where));
  endtask

  task automatic show_grid();
    $display("grid %0d: per_lane %0d start %0d step %0d points %0d dflt %0d %0d", grids,
             grid_per_lane, grid_start, grid_step, grid_count, grid_dflt[0], grid_dflt[1]);
    for (int g = 0; g < LANES; g++)
      $display("  lane %0d optimum %0d slope %0d", g, lane_opt[g], lane_slope[g]);
  endtask

  // Compare the point on offer with the model; returns 0 on a mismatch
  function automatic bit point_matches(int exp_code[4], int exp_mask, int exp_uniform,
                                       int exp_unit_en, int exp_halve, output string why);
    why = "";
    if ($isunknown(
            {vref_seq_group_mask, vref_seq_uniform, vref_seq_unit_en, vref_seq_halve, vref_seq_code}
        )) begin
      why = "unknown outputs";
      return 1'b0;
    end
    if (int'(vref_seq_group_mask) != exp_mask) begin
      why = $sformatf("group mask 0x%0h expected 0x%0h", vref_seq_group_mask, exp_mask);
      return 1'b0;
    end
    if (int'(vref_seq_uniform) != exp_uniform) begin
      why = $sformatf("uniform %0b expected %0d", vref_seq_uniform, exp_uniform);
      return 1'b0;
    end
    if (int'(vref_seq_unit_en) != exp_unit_en) begin
      why = $sformatf("unit_en 0x%04h expected 0x%04h", vref_seq_unit_en, exp_unit_en);
      return 1'b0;
    end
    if (int'(vref_seq_halve) != exp_halve) begin
      why = $sformatf("halve %0b expected %0d", vref_seq_halve, exp_halve);
      return 1'b0;
    end
    for (int g = 0; g < LANES; g++) begin
      if (exp_mask[g] && int'(vref_seq_code[g]) != exp_code[g]) begin
        why = $sformatf("group %0d code %0d expected %0d", g, vref_seq_code[g], exp_code[g]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic abort_grid();
    aborts++;
    drive_idle();
    seq_eye_clear  = 1'b1;
    seq_vref_clear = 1'b1;
    tick();
    seq_eye_clear  = 1'b0;
    seq_vref_clear = 1'b0;
    for (int i = 0; i < 4; i++) begin
      tick();
      check_idle_outputs("after clear");
      check_vref_idle("after clear");
    end
    check_reset_signature("after clear");
  endtask

  // One 2D grid driven through both units, then the final search with rescans at the chosen
  // codes. abort_point: grid point at which both units are cleared, -1 for none.
  task automatic run_grid(int abort_point);
    int exp_code[4];
    int exp_mask;
    int exp_uniform;
    int exp_unit_en;
    int exp_halve;
    int exp_found;
    int step;
    int points;
    int point;
    int waited;
    bit more;
    string why;

    grids++;
    step   = cfg_step;
    points = cfg_points;
    mrw_model_vref_begin(LANES, grid_per_lane, grid_start, grid_step, grid_count, grid_dflt);
    seq_vref_grid.start  = 7'(grid_start);
    seq_vref_grid.step   = 7'(grid_step);
    seq_vref_grid.points = 4'(grid_count);
    seq_vref_per_lane    = grid_per_lane != 0;
    for (int g = 0; g < LANES; g++)
      seq_vref_dflt[g] = (grid_per_lane != 0 || g == 0) ? 7'(grid_dflt[g]) : 7'($urandom);
    seq_vref_start = 1'b1;
    tick();
    seq_vref_start = 1'b0;
    seq_vref_grid = vref_grid_t'($urandom);
    seq_vref_dflt = '0;

    point = 0;
    forever begin
      waited = 0;
      while (vref_seq_point_valid !== 1'b1 && vref_seq_done !== 1'b1) begin
        if ($isunknown({vref_seq_point_valid, vref_seq_done}) || waited == PROBE_WAIT_LIMIT) begin
          report_error("cycle watchdog: no Vref point or done");
          abort_grid();
          return;
        end
        tick();
        waited++;
      end

      more = mrw_model_vref_next(exp_code, exp_mask, exp_uniform, exp_unit_en, exp_halve) != 0;

      if (vref_seq_done === 1'b1) begin
        int chosen[4];
        if (vref_seq_point_valid !== 1'b0) report_error("Vref point_valid high with done");
        if (more) begin
          report_error($sformatf("Vref done after %0d points, the model expects more", point));
          show_grid();
          abort_grid();
          return;
        end
        exp_found = mrw_model_vref_result(exp_code);
        for (int g = 0; g < LANES; g++)
        if ((grid_per_lane != 0 || g == 0) && !exp_found[g]) default_groups++;
        if ($isunknown(vref_seq_found) || int'(vref_seq_found) != exp_found)
          report_error($sformatf("Vref found 0x%0h expected 0x%0h", vref_seq_found, exp_found));
        for (int g = 0; g < LANES; g++) begin
          if (grid_per_lane == 0 && g > 0) continue;
          if (int'(vref_seq_code[g]) != exp_code[g]) begin
            report_error($sformatf(
                         "group %0d chosen code %0d expected %0d", g, vref_seq_code[g], exp_code[g]
                         ));
            show_grid();
          end
          chosen[g] = exp_code[g];
        end
        for (int i = pick(1, 4); i > 0; i--) begin
          logic [LANES-1:0][6:0] code_before;
          code_before = vref_seq_code;
          tick();
          if (vref_seq_done !== 1'b0) report_error("Vref done longer than one cycle");
          if (vref_seq_point_valid !== 1'b0) report_error("Vref point offered after done");
          if (vref_seq_code !== code_before) report_error("chosen codes changed after done");
        end

        // Final search of the step at the chosen codes, with rescans and the step's S and N
        for (int g = 0; g < LANES; g++) lane_code[g] = chosen[group_lane(g)];
        place_vref_windows();
        cfg_unit_en = (1 << NUM_UNITS) - 1;
        cfg_step = step;
        cfg_points = points;
        cfg_rescan = 1;
        run_search(-1, 0, 1'b0);
        cfg_rescan = 0;
        return;
      end

      if (!more) begin
        report_error($sformatf("Vref point %0d offered, the model expects done", point));
        show_grid();
        abort_grid();
        return;
      end
      if (!point_matches(exp_code, exp_mask, exp_uniform, exp_unit_en, exp_halve, why)) begin
        report_error($sformatf("grid %0d point %0d: %s", grids, point, why));
        show_grid();
        abort_grid();
        return;
      end
      grid_points++;
      if (exp_halve != 0) halve_points++;
      if (exp_uniform == 0) split_points++;
      for (int g = 0; g < LANES; g++)
      if (exp_mask[g] && (exp_code[g] == 0 || exp_code[g] == 127)) begin
        end_points++;
        break;
      end

      if (point == abort_point) begin
        repeat (pick(0, 3)) tick();
        abort_grid();
        return;
      end

      // Set the Vrefs; a uniform point is one channel-wide write
      for (int g = 0; g < LANES; g++) begin
        if (exp_uniform != 0) lane_code[g] = int'(vref_seq_code[0]);
        else if (exp_mask[g]) lane_code[g] = int'(vref_seq_code[g]);
      end
      for (int i = pick(0, 4); i > 0; i--) begin
        tick();
        if (vref_seq_point_valid !== 1'b1 || !point_matches(
                exp_code, exp_mask, exp_uniform, exp_unit_en, exp_halve, why
            ))
          report_error($sformatf("Vref point %0d changed before its ack %s", point, why));
      end

      // The point's search, acknowledged in the cycle it starts
      place_vref_windows();
      cfg_unit_en = int'(vref_seq_unit_en);
      cfg_step = exp_halve ? max2(1, step / 2) : step;
      cfg_points = exp_halve ? min2(2 * points - 1, 255) : points;
      cfg_rescan = 0;
      vref_ack_with_start = 1'b1;
      run_search(-1, 0, 1'b0);
      if (vref_seq_point_valid !== 1'b0) report_error("Vref point_valid still high after the ack");
      if (!search_ok) begin
        show_grid();
        abort_grid();
        return;
      end
      begin
        int left  [32];
        int right [32];
        int found;
        found = mrw_model_eye_edges(left, right);
        mrw_model_vref_point(found, left, right);
      end
      point++;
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
      // Write leveling's first run after a failing coarse point
      "eye_wl":
      for (int i = 0; i < 2 * count; i++) begin
        config_wl();
        if (i % 6 == 5) run_search(pick(0, 20), pick(0, cfg_passes), 1'b0);
        else run_search(-1, 0, 1'b0);
      end
      // Fine scans past the failing coarse point, every case in turn
      "eye_band": begin
        min_rescan_probes = 1;
        min_no_transition_units = 1;
        for (int i = 0; i < 2 * count; i++) begin
          config_band(i % 4);
          run_search(-1, 0, 1'b0);
          cfg_first_run = 0;
        end
      end
      // Counted-edge corners, every case in turn
      "eye_counted":
      for (int i = 0; i < 2 * count; i++) begin
        config_counted(i % 5);
        run_search(-1, 0, 1'b0);
      end
      // Closing-pass re-centre searches
      "eye_recenter":
      for (int i = 0; i < 2 * count; i++) begin
        config_recenter();
        if (i % 5 == 4) run_search(pick(0, 10), pick(0, cfg_passes), 1'b0);
        else run_search(-1, 0, 1'b0);
      end
      // Rescans: narrow eyes at every alignment, no eye, straddles, noise
      "eye_rescan_narrow": begin
        min_rescan_probes = 1;
        for (int i = 0; i < count; i++) begin
          config_rescan_narrow(i % 8);
          run_search(-1, 0, 1'b0);
        end
      end
      "eye_rescan_mixed": begin
        min_rescan_probes = 1;
        for (int i = 0; i < count; i++) begin
          config_rescan_mixed();
          run_search(-1, 0, 1'b0);
        end
      end
      "eye_rescan_straddle": begin
        min_rescan_probes = 1;
        for (int i = 0; i < count; i++) begin
          config_rescan_straddle();
          run_search(-1, 0, 1'b0);
        end
      end
      "eye_rescan_noise": begin
        min_rescan_probes = 1;
        for (int i = 0; i < count; i++) begin
          config_rescan_noise();
          run_search(-1, 0, 1'b0);
        end
      end
      "eye_rescan_random": begin
        min_rescan_probes = 1;
        for (int i = 0; i < 2 * count; i++) begin
          config_rescan_random();
          if (i % 4 == 3) run_search(pick(0, 40), pick(0, cfg_passes), pick(0, 1) == 1);
          else run_search(-1, 0, 1'b0);
        end
      end
      // Vref grid driven together with the eye search
      "vref_grid", "vref_repeat", "vref_fine", "vref_ties", "vref_clamp": begin
        int kind;
        case (test_name)
          "vref_repeat": kind = GRID_REPEAT;
          "vref_fine": kind = GRID_FINE;
          "vref_ties": kind = GRID_TIES;
          "vref_clamp": kind = GRID_CLAMP;
          default: kind = GRID_BASIC;
        endcase
        min_grid_points = 1;
        if (kind == GRID_REPEAT) min_halve_points = 1;
        if (kind == GRID_FINE) min_split_points = 1;
        if (kind == GRID_CLAMP) min_end_points = 1;
        for (int i = 0; i < count / 2; i++) begin
          config_grid(kind);
          if (i % 2 == 0) grid_per_lane = 1;
          else grid_per_lane = 0;
          run_grid(-1);
        end
      end
      "vref_one_group": begin
        min_grid_points = 1;
        for (int i = 0; i < count / 2; i++) begin
          config_grid(pick(0, 4));
          grid_per_lane = 0;
          run_grid(-1);
        end
      end
      "vref_clear": begin
        min_grid_points = 1;
        for (int i = 0; i < count / 2; i++) begin
          config_grid(pick(0, 4));
          run_grid((i % 2 == 0) ? pick(0, 8) : -1);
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
    rescan_searches = 0;
    rescan_probes = 0;
    grids = 0;
    grid_points = 0;
    min_rescan_probes = 0;
    min_grid_points = 0;
    min_halve_points = 0;
    min_split_points = 0;
    min_end_points = 0;
    halve_points = 0;
    split_points = 0;
    end_points = 0;
    default_groups = 0;
    no_transition_units = 0;
    min_no_transition_units = 0;
    cfg_rescan = 0;
    cfg_recenter = 0;
    cfg_first_run = 0;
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
    seq_eye_rescan      = 1'b0;
    seq_eye_recenter    = 1'b0;
    seq_eye_first_run   = 1'b0;
    seq_eye_center      = '0;
    seq_vref_grid       = '0;
    seq_vref_per_lane   = 1'b0;
    seq_vref_dflt       = '0;
    rst_n               = 1'b0;
    repeat (3) tick();
    rst_n = 1'b1;
    for (int i = 0; i < 3; i++) begin
      tick();
      check_idle_outputs("after reset");
      check_vref_idle("after reset");
      if ($isunknown(eye_seq_signature)) report_error("signature unknown after reset");
    end
    reset_signature = eye_seq_signature;

    run_test();
    repeat (4) tick();
    finish_run();
  end

endmodule
