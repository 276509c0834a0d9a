// Per-unit defaults, per-group Vref defaults, scratch word and oscillator count of the sequencer.
module mrw_seq_units
  import mrw_pkg::*;
  import mrw_ucode_pkg::*;
#(
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned NUM_UNITS    = 8 * LANES_PER_CH,
    parameter int unsigned UNIT_IDX_W   = (NUM_UNITS > 1) ? $clog2(NUM_UNITS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic safe_eng_abort,

    // TRIM READ DATA
    input logic                        seq_units_cap_valid,
    input uc_dst_e                     seq_units_cap_dst,
    input logic       [UNIT_IDX_W-1:0] seq_units_cap_idx,
    input trim_data_t                  drv_eng_trim_rd_data,

    // SCRATCH AND COUNT
    input logic             seq_units_scratch_load,
    input trim_data_t       seq_units_scratch_data,
    input logic             seq_units_count_lo,
    input logic             seq_units_count_hi,
    input logic       [7:0] seq_units_count_byte,

    output trim_data_t [   NUM_UNITS-1:0] units_seq_dflt,
    output trim_data_t [LANES_PER_CH-1:0] units_seq_vref_dflt,
    output trim_data_t                    units_seq_scratch,
    output logic       [            14:0] units_seq_count,
    output logic       [            15:0] units_seq_signature
);

  trim_data_t [NUM_UNITS-1:0] dflt_q;
  trim_data_t [LANES_PER_CH-1:0] vref_dflt_q;
  trim_data_t scratch_q;
  logic [14:0] count_q;

  logic [NUM_UNITS-1:0] dflt_en;
  logic [LANES_PER_CH-1:0] vref_en;
  logic scratch_en;
  trim_data_t scratch_d;

  // WRITE ENABLES
  always_comb begin
    dflt_en = '0;
    vref_en = '0;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      dflt_en[unit] = seq_units_cap_valid && (seq_units_cap_dst == DST_UNIT) &&
                      (seq_units_cap_idx == UNIT_IDX_W'(unit));
    end
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      vref_en[lane] = seq_units_cap_valid && (seq_units_cap_dst == DST_VREF) &&
                      (seq_units_cap_idx == UNIT_IDX_W'(lane));
    end
    scratch_en = seq_units_scratch_load ||
                 (seq_units_cap_valid && (seq_units_cap_dst == DST_SCRATCH));
    scratch_d = seq_units_scratch_load ? seq_units_scratch_data : drv_eng_trim_rd_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dflt_q <= '0;
      vref_dflt_q <= '0;
      scratch_q <= '0;
      count_q <= '0;
    end else if (safe_eng_abort) begin
      dflt_q <= '0;
      vref_dflt_q <= '0;
      scratch_q <= '0;
      count_q <= '0;
    end else begin
      for (int unit = 0; unit < NUM_UNITS; unit++) begin
        if (dflt_en[unit]) begin
          dflt_q[unit] <= drv_eng_trim_rd_data;
        end
      end
      for (int lane = 0; lane < LANES_PER_CH; lane++) begin
        if (vref_en[lane]) begin
          vref_dflt_q[lane] <= drv_eng_trim_rd_data;
        end
      end
      if (scratch_en) begin
        scratch_q <= scratch_d;
      end
      if (seq_units_count_lo) begin
        count_q[7:0] <= seq_units_count_byte;
      end
      if (seq_units_count_hi) begin
        count_q[14:8] <= seq_units_count_byte[6:0];
      end
    end
  end

  assign units_seq_dflt = dflt_q;
  assign units_seq_vref_dflt = vref_dflt_q;
  assign units_seq_scratch = scratch_q;
  assign units_seq_count = count_q;

  // STATE SIGNATURE
  localparam int unsigned SIG_W = 16;
  localparam int unsigned STATE_W = (NUM_UNITS + LANES_PER_CH + 1) * TRIM_DATA_W + 15;
  localparam int unsigned SIG_CHUNKS = (STATE_W + SIG_W - 1) / SIG_W;

  logic [SIG_CHUNKS*SIG_W-1:0] state_bits;

  assign state_bits = (SIG_CHUNKS * SIG_W)'({dflt_q, vref_dflt_q, scratch_q, count_q});

  always_comb begin
    units_seq_signature = '0;
    for (int chunk = 0; chunk < SIG_CHUNKS; chunk++) begin
      units_seq_signature ^= state_bits[chunk*SIG_W+:SIG_W];
    end
  end

endmodule
