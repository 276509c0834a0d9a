// Per-unit defaults, scratch word and count of the sequencer, and the word of each write-back.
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

    // WRITE-BACK WALK
    input  logic       [   NUM_UNITS-1:0]      seq_units_walk_left,
    input  uc_walk_e                           seq_units_walk_kind,
    input  uc_units_e                          seq_units_walk_set,
    input  logic       [             4:0]      seq_units_walk_offset,
    input  logic                               seq_units_walk_edge,    // left edge, not centre
    input  logic       [   NUM_UNITS-1:0]      eye_seq_found,
    input  delay_t     [   NUM_UNITS-1:0]      eye_seq_center,
    input  delay_t     [   NUM_UNITS-1:0]      eye_seq_left,
    input  logic       [LANES_PER_CH-1:0]      vref_seq_found,
    input  logic       [LANES_PER_CH-1:0][6:0] vref_seq_code,
    output logic       [   NUM_UNITS-1:0]      units_seq_walk_next,
    output logic       [      SLOT_W-1:0]      units_seq_walk_slot,
    output trim_data_t                         units_seq_walk_data,
    output logic                               units_seq_walk_miss,    // unit or group not found

    output logic [15:0] units_seq_signature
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

  // LOWEST UNIT LEFT IN A WALK AND ITS WORD
  logic [UNIT_IDX_W-1:0] walk_unit;
  logic walk_vref;

  assign walk_vref = (seq_units_walk_kind inside {WALK_VREF_POINT, WALK_VREF});

  always_comb begin
    walk_unit = '0;
    for (int unit = NUM_UNITS - 1; unit >= 0; unit--) begin
      if (seq_units_walk_left[unit]) begin
        walk_unit = UNIT_IDX_W'(unit);
      end
    end
    units_seq_walk_next = seq_units_walk_left & ~(NUM_UNITS'(1) << walk_unit);

    units_seq_walk_data = dflt_q[walk_unit];
    units_seq_walk_miss = 1'b0;
    for (int lane = 0; lane < LANES_PER_CH; lane++) begin
      if (walk_vref && (walk_unit == UNIT_IDX_W'(lane))) begin
        if ((seq_units_walk_kind == WALK_VREF_POINT) || vref_seq_found[lane]) begin
          units_seq_walk_data = TRIM_DATA_W'(vref_seq_code[lane]);
        end else begin
          units_seq_walk_data = TRIM_DATA_W'(vref_dflt_q[lane][6:0]);
          units_seq_walk_miss = 1'b1;
        end
      end
    end
    if (seq_units_walk_kind == WALK_EYE) begin
      if (eye_seq_found[walk_unit]) begin
        units_seq_walk_data = seq_units_walk_edge ? eye_seq_left[walk_unit] :
                                                    eye_seq_center[walk_unit];
      end else begin
        units_seq_walk_miss = 1'b1;
      end
    end
  end

  // Lane Vref words for the Vref walks, the instruction's units otherwise
  assign units_seq_walk_slot = unit_slot(
      walk_vref ? UNITS_LANES : seq_units_walk_set, 5'(walk_unit), seq_units_walk_offset
  );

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
