// Vref grid of the two-dimensional steps, scored from the eye search's edges.
module mrw_vref_search
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_UNITS    = 16,
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned TAPS_PER_UI  = 64
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             seq_vref_clear,
    input  logic                             seq_vref_start,
    input  vref_grid_t                       seq_vref_grid,
    input  logic                             seq_vref_per_lane,
    input  logic       [LANES_PER_CH-1:0][6:0] seq_vref_dflt,
    output logic                             vref_seq_point_valid,
    output logic       [LANES_PER_CH-1:0][6:0] vref_seq_code,
    output logic       [LANES_PER_CH-1:0]      vref_seq_group_mask,
    output logic                             vref_seq_uniform,
    output logic       [   NUM_UNITS-1:0]      vref_seq_unit_en,
    output logic                             vref_seq_halve,
    input  logic                             seq_vref_point_ack,
    input  logic                             eye_seq_done,
    input  logic       [   NUM_UNITS-1:0]      eye_seq_found,
    input  delay_t     [   NUM_UNITS-1:0]      eye_seq_left,
    input  delay_t     [   NUM_UNITS-1:0]      eye_seq_right,
    output logic                             vref_seq_done,
    output logic       [LANES_PER_CH-1:0]      vref_seq_found,
    output logic       [            15:0]      vref_seq_signature
);

  // The grid logic lands in the next revision of this file. Until then the
  // unit offers no point and never finishes, so a 2D step that uses it stops
  // at its step limit.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{seq_vref_clear, seq_vref_start, seq_vref_grid, seq_vref_per_lane,
                           seq_vref_dflt, seq_vref_point_ack, eye_seq_done, eye_seq_found,
                           eye_seq_left, eye_seq_right};
  /* verilator lint_on UNUSEDSIGNAL */

  assign vref_seq_point_valid = 1'b0;
  assign vref_seq_code        = '0;
  assign vref_seq_group_mask  = '0;
  assign vref_seq_uniform     = 1'b0;
  assign vref_seq_unit_en     = '0;
  assign vref_seq_halve       = 1'b0;
  assign vref_seq_done        = 1'b0;
  assign vref_seq_found       = '0;
  assign vref_seq_signature   = '0;

endmodule
