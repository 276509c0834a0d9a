// Point handshake, code and choice checks for the Vref grid search.
/* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset on purpose
module mrw_vref_search_chk
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_UNITS    = 16,
    parameter int unsigned LANES_PER_CH = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         seq_vref_clear,
    input logic                         seq_vref_start,
    input logic                         seq_vref_per_lane,
    input logic [LANES_PER_CH-1:0][6:0] seq_vref_dflt,
    input logic                         vref_seq_point_valid,
    input logic [LANES_PER_CH-1:0][6:0] vref_seq_code,
    input logic [LANES_PER_CH-1:0]      vref_seq_group_mask,
    input logic                         vref_seq_uniform,
    input logic [   NUM_UNITS-1:0]      vref_seq_unit_en,
    input logic                         vref_seq_halve,
    input logic                         seq_vref_point_ack,
    input logic                         eye_seq_done,
    input logic                         vref_seq_done,
    input logic [LANES_PER_CH-1:0]      vref_seq_found
);

  localparam int unsigned L = LANES_PER_CH;
  localparam int unsigned CODES = 128;

  logic restart;
  assign restart = seq_vref_clear || seq_vref_start;

  // ---------------------------------------------------------------------
  // GRID STATE SEEN AT THE PORTS
  // ---------------------------------------------------------------------
  logic                    per_lane_q;
  logic [L-1:0][      6:0] dflt_q;
  logic [L-1:0][CODES-1:0] measured_q;  // codes set for each group by an acked point
  logic                    point_open_q;  // acked, search not yet done
  logic [L-1:0]            groups_all;

  always_comb begin
    for (int g = 0; g < L; g++) begin
      groups_all[g] = per_lane_q || g == 0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      per_lane_q   <= 1'b0;
      dflt_q       <= '0;
      measured_q   <= '0;
      point_open_q <= 1'b0;
    end else if (restart) begin
      per_lane_q <= seq_vref_clear ? 1'b0 : seq_vref_per_lane;
      for (int g = 0; g < L; g++) begin
        if (seq_vref_clear) begin
          dflt_q[g] <= '0;
        end else if (seq_vref_per_lane) begin
          dflt_q[g] <= seq_vref_dflt[g];
        end else begin
          dflt_q[g] <= seq_vref_dflt[0];
        end
      end
      measured_q   <= '0;
      point_open_q <= 1'b0;
    end else begin
      if (vref_seq_point_valid && seq_vref_point_ack) begin
        point_open_q <= 1'b1;
        for (int g = 0; g < L; g++) begin
          if (vref_seq_group_mask[g]) begin
            measured_q[g][vref_seq_code[g]] <= 1'b1;
          end
        end
      end else if (eye_seq_done) begin
        point_open_q <= 1'b0;
      end
    end
  end

  function automatic logic [NUM_UNITS-1:0] units_of(input logic [L-1:0] mask, input logic per_lane);
    logic [NUM_UNITS-1:0] enabled;
    for (int u = 0; u < NUM_UNITS; u++) begin
      enabled[u] = per_lane ? mask[u/8] : mask[0];
    end
    return enabled;
  endfunction

  function automatic logic masked_codes_equal(input logic [L-1:0] mask,
                                              input logic [L-1:0][6:0] code);
    for (int g = 0; g < L; g++) begin
      if (mask[g] && code[g] != code[0]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------
  // POINT HANDSHAKE
  // ---------------------------------------------------------------------
  a_point_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vref_seq_point_valid && !seq_vref_point_ack && !restart |=>
      vref_seq_point_valid && $stable(
      vref_seq_code
  ) && $stable(
      vref_seq_group_mask
  ) && $stable(
      vref_seq_unit_en
  ) && $stable(
      vref_seq_halve
  ) && $stable(
      vref_seq_uniform
  ));

  a_point_dropped_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      vref_seq_point_valid && seq_vref_point_ack |=> !vref_seq_point_valid);

  a_ack_only_on_offer :
  assert property (@(posedge clk) disable iff (!rst_n) seq_vref_point_ack |-> vref_seq_point_valid);

  a_point_known :
  assert property (@(posedge clk) disable iff (!rst_n) vref_seq_point_valid |-> !$isunknown(
      {vref_seq_code, vref_seq_group_mask, vref_seq_unit_en, vref_seq_halve}
  ));

  a_point_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      vref_seq_point_valid |->
      vref_seq_group_mask != '0 && (vref_seq_group_mask & ~groups_all) == '0 &&
      vref_seq_unit_en == units_of(
      vref_seq_group_mask, per_lane_q
  ));

  a_point_uniform :
  assert property (@(posedge clk) disable iff (!rst_n)
      vref_seq_point_valid |->
      vref_seq_uniform == masked_codes_equal(
      vref_seq_group_mask, vref_seq_code
  ));

  // ---------------------------------------------------------------------
  // DONE AND CHOICE
  // ---------------------------------------------------------------------
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) vref_seq_done |=> !vref_seq_done);

  a_no_point_at_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      vref_seq_done |-> !vref_seq_point_valid && !point_open_q);

  a_found_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      vref_seq_done |-> (vref_seq_found & ~groups_all) == '0);

  for (genvar g = 0; g < L; g++) begin : g_group
    a_chosen_measured :
    assert property (@(posedge clk) disable iff (!rst_n)
        vref_seq_done && vref_seq_found[g] |-> measured_q[g][vref_seq_code[g]]);

    a_chosen_default :
    assert property (@(posedge clk) disable iff (!rst_n)
        vref_seq_done && groups_all[g] && !vref_seq_found[g] |-> vref_seq_code[g] == dflt_q[g]);
  end

endmodule

bind mrw_vref_search mrw_vref_search_chk #(
    .NUM_UNITS   (NUM_UNITS),
    .LANES_PER_CH(LANES_PER_CH)
) u_vref_search_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_vref_clear      (seq_vref_clear),
    .seq_vref_start      (seq_vref_start),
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
    .vref_seq_done       (vref_seq_done),
    .vref_seq_found      (vref_seq_found)
);
