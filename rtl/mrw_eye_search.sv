// Eye search with majority votes, coarse runs, counted fine edges, rescan passes and centring.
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
    input  logic   [          9:0] seq_eye_coarse_step,
    input  logic   [          7:0] seq_eye_min_run,
    input  logic   [          7:0] seq_eye_points,
    input  logic   [          2:0] seq_eye_passes,
    input  logic                   seq_eye_rescan,
    input  logic                   seq_eye_recenter,
    input  logic                   seq_eye_first_run,
    input  delay_t [NUM_UNITS-1:0] seq_eye_center,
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
  // CONTROLLER TO UNITS
  // ---------------------------------------------------------------------
  eye_op_e                  ctrl_unit_op;
  logic     [NUM_UNITS-1:0] ctrl_unit_pass_units;
  delay_t                   ctrl_unit_coarse_pos;
  eye_pos_t                 ctrl_unit_distance;
  logic     [          8:0] ctrl_unit_min_len;
  logic                     ctrl_unit_first_run;
  logic                     ctrl_unit_lead_point;
  logic     [          2:0] ctrl_unit_threshold;
  logic     [         15:0] ctrl_signature;

  logic     [NUM_UNITS-1:0] unit_ctrl_found;
  logic                     unit_ctrl_hit;
  logic                     unit_ctrl_mask_empty;
  logic     [NUM_UNITS-1:0] unit_probe_mask;
  delay_t   [NUM_UNITS-1:0] unit_work_pos;
  delay_t   [NUM_UNITS-1:0] unit_center;
  delay_t   [NUM_UNITS-1:0] unit_low;
  delay_t   [NUM_UNITS-1:0] unit_high;
  logic     [         15:0] unit_signature;

  mrw_eye_ctrl #(
      .NUM_UNITS  (NUM_UNITS),
      .TAPS_PER_UI(TAPS_PER_UI)
  ) u_ctrl (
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
      .seq_eye_probe_ack    (seq_eye_probe_ack),
      .seq_eye_pass_valid   (seq_eye_pass_valid),
      .eye_seq_probe_valid  (eye_seq_probe_valid),
      .eye_seq_probe_uniform(eye_seq_probe_uniform),
      .eye_seq_done         (eye_seq_done),
      .unit_ctrl_found      (unit_ctrl_found),
      .unit_ctrl_hit        (unit_ctrl_hit),
      .unit_ctrl_mask_empty (unit_ctrl_mask_empty),
      .ctrl_unit_op         (ctrl_unit_op),
      .ctrl_unit_pass_units (ctrl_unit_pass_units),
      .ctrl_unit_coarse_pos (ctrl_unit_coarse_pos),
      .ctrl_unit_distance   (ctrl_unit_distance),
      .ctrl_unit_min_len    (ctrl_unit_min_len),
      .ctrl_unit_first_run  (ctrl_unit_first_run),
      .ctrl_unit_lead_point (ctrl_unit_lead_point),
      .ctrl_unit_threshold  (ctrl_unit_threshold),
      .ctrl_signature       (ctrl_signature)
  );

  mrw_eye_units #(
      .NUM_UNITS  (NUM_UNITS),
      .TAPS_PER_UI(TAPS_PER_UI)
  ) u_units (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_unit_op        (ctrl_unit_op),
      .ctrl_unit_pass_units(ctrl_unit_pass_units),
      .ctrl_unit_coarse_pos(ctrl_unit_coarse_pos),
      .ctrl_unit_distance  (ctrl_unit_distance),
      .ctrl_unit_min_len   (ctrl_unit_min_len),
      .ctrl_unit_first_run (ctrl_unit_first_run),
      .ctrl_unit_lead_point(ctrl_unit_lead_point),
      .ctrl_unit_threshold (ctrl_unit_threshold),
      .seq_eye_pass        (seq_eye_pass),
      .seq_eye_unit_en     (seq_eye_unit_en),
      .seq_eye_center      (seq_eye_center),
      .unit_ctrl_found     (unit_ctrl_found),
      .unit_ctrl_hit       (unit_ctrl_hit),
      .unit_ctrl_mask_empty(unit_ctrl_mask_empty),
      .unit_probe_mask     (unit_probe_mask),
      .unit_work_pos       (unit_work_pos),
      .unit_center         (unit_center),
      .unit_low            (unit_low),
      .unit_high           (unit_high),
      .unit_signature      (unit_signature)
  );

  // ---------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------
  assign eye_seq_probe_mask = unit_probe_mask;
  assign eye_seq_found      = unit_ctrl_found;
  assign eye_seq_center     = unit_center;
  assign eye_seq_signature  = ctrl_signature ^ unit_signature;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      if (eye_seq_probe_uniform) begin
        eye_seq_probe_pos[u] = ctrl_unit_coarse_pos;
      end else if (unit_probe_mask[u]) begin
        eye_seq_probe_pos[u] = unit_work_pos[u];
      end else begin
        eye_seq_probe_pos[u] = '0;
      end
      eye_seq_left[u]  = unit_ctrl_found[u] ? unit_low[u] : '0;
      eye_seq_right[u] = unit_ctrl_found[u] ? unit_high[u] : '0;
    end
  end

endmodule
