// Cover points of the test plan, one module per unit they are bound to.
/* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset on purpose
/* verilator lint_off DECLFILENAME */  // one file holds the cover modules of every unit
/* verilator lint_off UNUSEDSIGNAL */  // the covers read only some fields of the buses they take

// =====================================================================
// TOP LEVEL: STEP OUTCOMES, WINDOWS, FAULTS
// =====================================================================
module mrw_cover_top_chk
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH = 2
) (
    input logic clk,
    input logic rst_n_sync,

    // JOBS
    input logic                          dfi_eng_job_start,
    input job_e                          dfi_eng_job,
    input logic                          eng_dfi_job_done,
    input job_status_e                   eng_dfi_job_status,
    input logic        [  NUM_STEPS-1:0] eng_dfi_step_err,
    input logic        [       CH_W-1:0] eng_dfi_timeout_ch,
    input logic        [  NUM_STEPS-1:0] cfg_step_en,
    input logic                          eng_cmd_valid,
    input cmd_req_t                      eng_cmd_req,
    input trim_wr_t                      eng_drv_trim_wr,
    input logic                          eng_regs_mrt_rd_valid,
    input logic        [  MRT_IDX_W-1:0] eng_regs_mrt_rd_idx,

    // WINDOWS
    input logic       [NUM_CH-1:0] dfi_phyupd_req,
    input logic       [NUM_CH-1:0] dfi_phyupd_ack,
    input logic                    dfi_regs_phyupd_timeout,
    input logic       [NUM_CH-1:0] dfi_drv_win_open,
    input logic       [       7:0] drv_regs_sbe_count,  // active words corrected

    // HANDSHAKE AND FAULTS
    input logic        dfi_init_start,
    input logic        dfi_init_complete,
    input logic        ls_safe_mismatch,
    input logic        safe_regs_fault_set,
    input fault_info_t safe_regs_fault_info
);

  // ---------------------------------------------------------------------
  // STEP IN PROGRESS PER CHANNEL
  // ---------------------------------------------------------------------
  // The steps of a channel run in step order, so the highest step named by a
  // command, a Vref or mode-entry MRW or a training write of the channel is
  // the one in progress. Only the write 2D step sends a write Vref MRW inside
  // a training job. A stop that comes before the first such event of a step
  // is counted against the step before it.
  typedef struct packed {
    logic  valid;
    step_e step;
  } step_mark_t;

  function automatic step_mark_t step_of_cmd(input cmd_op_e op);
    case (op)
      CMD_CBT_PAT:    return '{valid: 1'b1, step: STEP_CA};
      CMD_WL_PULSE:   return '{valid: 1'b1, step: STEP_WL};
      CMD_GATE_PROBE: return '{valid: 1'b1, step: STEP_GATE};
      CMD_RDQ_CAL:    return '{valid: 1'b1, step: STEP_RD_DQ};
      CMD_FIFO_WR:    return '{valid: 1'b1, step: STEP_WR_DQ};
      CMD_FIFO_RD:    return '{valid: 1'b1, step: STEP_WR_DQ};
      CMD_OSC_START:  return '{valid: 1'b1, step: STEP_OSC};
      default:        return '{valid: 1'b0, step: STEP_CA};
    endcase
  endfunction

  function automatic step_mark_t step_of_kind(input trim_kind_e kind);
    case (kind)
      KIND_CA_DLY:   return '{valid: 1'b1, step: STEP_CA};
      KIND_WL_DQS:   return '{valid: 1'b1, step: STEP_WL};
      KIND_GATE:     return '{valid: 1'b1, step: STEP_GATE};
      KIND_RD_DQ:    return '{valid: 1'b1, step: STEP_RD_DQ};
      KIND_RD_VREF:  return '{valid: 1'b1, step: STEP_RD_2D};
      KIND_WR_DQ:    return '{valid: 1'b1, step: STEP_WR_DQ};
      KIND_WR_VREF:  return '{valid: 1'b1, step: STEP_WR_2D};
      KIND_OSC_BASE: return '{valid: 1'b1, step: STEP_OSC};
      default:       return '{valid: 1'b0, step: STEP_CA};
    endcase
  endfunction

  function automatic step_mark_t step_of_entry(input logic [MRT_IDX_W-1:0] entry);
    case (entry)
      MRT_CBT_ENTER: return '{valid: 1'b1, step: STEP_CA};
      MRT_CA_VREF:   return '{valid: 1'b1, step: STEP_CA};
      MRT_WL_ENTER:  return '{valid: 1'b1, step: STEP_WL};
      MRT_WR_VREF:   return '{valid: 1'b1, step: STEP_WR_2D};
      default:       return '{valid: 1'b0, step: STEP_CA};
    endcase
  endfunction

  function automatic step_mark_t later(input step_mark_t held, input step_mark_t seen);
    if (seen.valid && (!held.valid || seen.step > held.step)) begin
      return seen;
    end
    return held;
  endfunction

  logic                       train_job_q;
  logic                       mrt_read_q;  // an MR-table read not yet followed by a command
  logic       [MRT_IDX_W-1:0] mrt_entry_q;
  step_mark_t [   NUM_CH-1:0] step_q;
  step_mark_t [   NUM_CH-1:0] step_d;

  always_comb begin
    step_d = step_q;
    if (eng_cmd_valid && 32'(eng_cmd_req.ch) < NUM_CH) begin
      step_d[eng_cmd_req.ch] = later(step_d[eng_cmd_req.ch], step_of_cmd(eng_cmd_req.op));
    end
    if (eng_drv_trim_wr.valid && 32'(eng_drv_trim_wr.ch) < NUM_CH) begin
      step_d[eng_drv_trim_wr.ch] = later(step_d[eng_drv_trim_wr.ch],
                                         step_of_kind(slot_kind(eng_drv_trim_wr.slot)));
    end
    if (mrt_read_q && eng_cmd_valid && 32'(eng_cmd_req.ch) < NUM_CH) begin
      step_d[eng_cmd_req.ch] = later(step_d[eng_cmd_req.ch], step_of_entry(mrt_entry_q));
    end
  end

  // The MRW that follows an MR-table read names the channel, so the read is
  // credited to the channel of the next command offered.
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      train_job_q <= 1'b0;
      mrt_read_q  <= 1'b0;
      mrt_entry_q <= '0;
      step_q      <= '0;
    end else if (dfi_eng_job_start) begin
      train_job_q <= dfi_eng_job == JOB_TRAIN;
      mrt_read_q  <= 1'b0;
      step_q      <= '0;
    end else begin
      if (eng_regs_mrt_rd_valid) begin
        mrt_read_q  <= 1'b1;
        mrt_entry_q <= eng_regs_mrt_rd_idx;
      end else if (eng_cmd_valid) begin
        mrt_read_q <= 1'b0;
      end
      step_q <= step_d;
    end
  end

  // ---------------------------------------------------------------------
  // OUTCOME OF EVERY STEP AT THE END OF A TRAINING JOB
  // ---------------------------------------------------------------------
  logic                 train_end;
  logic [NUM_STEPS-1:0] step_centred;
  logic [NUM_STEPS-1:0] step_no_eye;
  logic [NUM_STEPS-1:0] step_limit;
  logic [NUM_STEPS-1:0] step_disabled;
  step_mark_t           stopped_in;

  assign train_end  = eng_dfi_job_done && train_job_q;
  assign stopped_in = step_d[eng_dfi_timeout_ch];

  always_comb begin
    for (int s = 0; s < NUM_STEPS; s++) begin
      step_centred[s]  = train_end && (eng_dfi_job_status != JOB_TIMEOUT) && cfg_step_en[s] &&
          !eng_dfi_step_err[s];
      step_no_eye[s]   = train_end && cfg_step_en[s] && eng_dfi_step_err[s];
      step_limit[s]    = train_end && (eng_dfi_job_status == JOB_TIMEOUT) && stopped_in.valid &&
          (32'(stopped_in.step) == s);
      step_disabled[s] = train_end && !cfg_step_en[s];
    end
  end

  c_ca_centred : cover property (@(posedge clk) disable iff (!rst_n_sync) step_centred[STEP_CA]);
  c_wl_centred : cover property (@(posedge clk) disable iff (!rst_n_sync) step_centred[STEP_WL]);
  c_gate_centred :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_centred[STEP_GATE]);
  c_rd_dq_centred :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_centred[STEP_RD_DQ]);
  c_rd_2d_centred :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_centred[STEP_RD_2D]);
  c_wr_dq_centred :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_centred[STEP_WR_DQ]);
  c_wr_2d_centred :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_centred[STEP_WR_2D]);
  c_osc_centred :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_centred[STEP_OSC]);

  // The OSC step searches nothing and its re-centre finds every lane at its given
  // centre, so it has no no-eye outcome.
  c_ca_no_eye : cover property (@(posedge clk) disable iff (!rst_n_sync) step_no_eye[STEP_CA]);
  c_wl_no_eye : cover property (@(posedge clk) disable iff (!rst_n_sync) step_no_eye[STEP_WL]);
  c_gate_no_eye :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_no_eye[STEP_GATE]);
  c_rd_dq_no_eye :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_no_eye[STEP_RD_DQ]);
  c_rd_2d_no_eye :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_no_eye[STEP_RD_2D]);
  c_wr_dq_no_eye :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_no_eye[STEP_WR_DQ]);
  c_wr_2d_no_eye :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_no_eye[STEP_WR_2D]);

  c_ca_step_limit :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_limit[STEP_CA]);
  c_wl_step_limit :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_limit[STEP_WL]);
  c_gate_step_limit :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_limit[STEP_GATE]);
  c_rd_dq_step_limit :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_limit[STEP_RD_DQ]);
  c_rd_2d_step_limit :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_limit[STEP_RD_2D]);
  c_wr_dq_step_limit :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_limit[STEP_WR_DQ]);
  c_wr_2d_step_limit :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_limit[STEP_WR_2D]);
  c_osc_step_limit :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_limit[STEP_OSC]);

  c_ca_disabled : cover property (@(posedge clk) disable iff (!rst_n_sync) step_disabled[STEP_CA]);
  c_wl_disabled : cover property (@(posedge clk) disable iff (!rst_n_sync) step_disabled[STEP_WL]);
  c_gate_disabled :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_disabled[STEP_GATE]);
  c_rd_dq_disabled :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_disabled[STEP_RD_DQ]);
  c_rd_2d_disabled :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_disabled[STEP_RD_2D]);
  c_wr_dq_disabled :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_disabled[STEP_WR_DQ]);
  c_wr_2d_disabled :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_disabled[STEP_WR_2D]);
  c_osc_disabled :
  cover property (@(posedge clk) disable iff (!rst_n_sync) step_disabled[STEP_OSC]);

  // ---------------------------------------------------------------------
  // PHYUPD WINDOWS
  // ---------------------------------------------------------------------
  logic [NUM_CH-1:0] phyupd_open_q;
  logic [NUM_CH-1:0] win_open_q;
  logic [NUM_CH-1:0] win_open_q2;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      phyupd_open_q <= '0;
      win_open_q    <= '0;
      win_open_q2   <= '0;
    end else begin
      phyupd_open_q <= dfi_phyupd_req & dfi_phyupd_ack;
      win_open_q    <= dfi_drv_win_open;
      win_open_q2   <= win_open_q;
    end
  end

  c_phyupd_granted :
  cover property (@(posedge clk) disable iff (!rst_n_sync) |(dfi_phyupd_req & dfi_phyupd_ack));

  c_phyupd_timeout :
  cover property (@(posedge clk) disable iff (!rst_n_sync) dfi_regs_phyupd_timeout);

  // The controller drops its acknowledge while the request is still up.
  c_phyupd_cut :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
      |(phyupd_open_q & dfi_phyupd_req & ~dfi_phyupd_ack));

  // The driver reports the corrections of a cycle two cycles later.
  c_sbe_in_window :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
      (drv_regs_sbe_count != '0) && (|win_open_q2));

  // ---------------------------------------------------------------------
  // FREQUENCY CHANGE AND SAFE-STATE CAUSES
  // ---------------------------------------------------------------------
  logic start_q;
  logic freq_change_q;  // from a rise of dfi_init_start under complete to the next complete

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      start_q       <= 1'b0;
      freq_change_q <= 1'b0;
    end else begin
      start_q <= dfi_init_start;
      if (dfi_init_start && !start_q && dfi_init_complete) begin
        freq_change_q <= 1'b1;
      end else if (dfi_init_complete && !dfi_init_start) begin
        freq_change_q <= 1'b0;
      end
    end
  end

  c_mismatch_in_freq_change :
  cover property (@(posedge clk) disable iff (!rst_n_sync) ls_safe_mismatch && freq_change_q);

  c_cause_lockstep :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
      safe_regs_fault_set && safe_regs_fault_info.cause == CAUSE_LOCKSTEP);

  c_cause_shadow :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
      safe_regs_fault_set && safe_regs_fault_info.cause == CAUSE_SHADOW);

  c_cause_active :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
      safe_regs_fault_set && safe_regs_fault_info.cause == CAUSE_ACTIVE);

  c_cause_default :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
      safe_regs_fault_set && safe_regs_fault_info.cause == CAUSE_DEFAULT);

  c_cause_mrt :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
      safe_regs_fault_set && safe_regs_fault_info.cause == CAUSE_MRT);

endmodule

// =====================================================================
// EYE SEARCH, FROM ITS PORTS
// =====================================================================
module mrw_cover_eye_chk
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_UNITS   = 16,
    parameter int unsigned TAPS_PER_UI = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   seq_eye_clear,
    input logic                   seq_eye_start,
    input delay_t                 seq_eye_range_start,
    input logic   [          9:0] seq_eye_coarse_step,
    input logic   [          2:0] seq_eye_passes,
    input logic                   eye_seq_probe_valid,
    input logic                   eye_seq_probe_uniform,
    input logic   [NUM_UNITS-1:0] eye_seq_probe_mask,
    input delay_t [NUM_UNITS-1:0] eye_seq_probe_pos,
    input logic                   seq_eye_probe_ack,
    input logic                   seq_eye_pass_valid,
    input logic   [NUM_UNITS-1:0] seq_eye_pass,
    input logic                   eye_seq_done,
    input logic   [NUM_UNITS-1:0] eye_seq_found,
    input delay_t [NUM_UNITS-1:0] eye_seq_left,
    input delay_t [NUM_UNITS-1:0] eye_seq_right
);

  function automatic int linear(input delay_t pos);
    return int'(pos.ui) * int'(TAPS_PER_UI) + int'(pos.tap);
  endfunction

  logic restart;
  logic probe_take;

  assign restart    = seq_eye_clear || seq_eye_start;
  assign probe_take = eye_seq_probe_valid && seq_eye_probe_ack;

  // SETTINGS OF THE SEARCH
  int           start_q;
  int           step_q;
  logic [2:0]   passes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q  <= 0;
      step_q   <= 0;
      passes_q <= '0;
    end else if (restart) begin
      start_q  <= linear(seq_eye_range_start);
      step_q   <= int'(seq_eye_coarse_step);
      passes_q <= seq_eye_passes;
    end
  end

  // RESCAN AT HALF THE STEP
  // A coarse probe back at the range start after other probes begins a
  // rescan pass, and its next coarse probe shows the halved step.
  logic probed_q;
  logic rescan_q;
  logic at_start;
  logic at_half;

  assign at_start = eye_seq_probe_uniform && linear(eye_seq_probe_pos[0]) == start_q;
  assign at_half  = eye_seq_probe_uniform && linear(eye_seq_probe_pos[0]) == start_q + step_q / 2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probed_q <= 1'b0;
      rescan_q <= 1'b0;
    end else if (restart || eye_seq_done) begin
      probed_q <= 1'b0;
      rescan_q <= 1'b0;
    end else if (probe_take) begin
      probed_q <= 1'b1;
      rescan_q <= probed_q && at_start;
    end
  end

  c_eye_rescan_half :
  cover property (@(posedge clk) disable iff (!rst_n || restart)
      probe_take && rescan_q && at_half && step_q >= 2);

  // VOTES OF ONE PROBE
  logic [NUM_UNITS-1:0] mask_q;
  logic [NUM_UNITS-1:0] any_pass_q;
  logic [NUM_UNITS-1:0] all_pass_q;
  logic [          3:0] pulses_q;
  logic [NUM_UNITS-1:0] vote_split;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q     <= '0;
      any_pass_q <= '0;
      all_pass_q <= '1;
      pulses_q   <= '0;
    end else if (restart || probe_take) begin
      mask_q     <= restart ? '0 : eye_seq_probe_mask;
      any_pass_q <= '0;
      all_pass_q <= '1;
      pulses_q   <= '0;
    end else if (seq_eye_pass_valid) begin
      any_pass_q <= any_pass_q | seq_eye_pass;
      all_pass_q <= all_pass_q & seq_eye_pass;
      pulses_q   <= pulses_q + 4'd1;
    end
  end

  assign vote_split = mask_q & (any_pass_q | seq_eye_pass) & ~(all_pass_q & seq_eye_pass);

  // The last pass of a probe with passes that disagree on a unit
  c_eye_vote_split :
  cover property (@(posedge clk) disable iff (!rst_n || restart)
      seq_eye_pass_valid && passes_q > 3'd1 && pulses_q + 4'd1 == {1'b0, passes_q} &&
      vote_split != '0);

  // RESULTS
  logic [NUM_UNITS-1:0] straddle;
  logic [NUM_UNITS-1:0] narrow;

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      straddle[u] = eye_seq_found[u] && eye_seq_left[u].ui != eye_seq_right[u].ui;
      narrow[u]   = eye_seq_found[u] &&
          linear(eye_seq_right[u]) - linear(eye_seq_left[u]) + 1 < step_q;
    end
  end

  c_eye_straddle :
  cover property (@(posedge clk) disable iff (!rst_n || restart) eye_seq_done && straddle != '0);

  c_eye_narrow :
  cover property (@(posedge clk) disable iff (!rst_n || restart) eye_seq_done && narrow != '0);

endmodule

// =====================================================================
// VREF GRID SEARCH, FROM ITS PORTS
// =====================================================================
module mrw_cover_vref_chk
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_UNITS    = 16,
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned TAPS_PER_UI  = 64
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           seq_vref_clear,
    input logic                           seq_vref_start,
    input logic                           seq_vref_per_lane,
    input logic                           vref_seq_point_valid,
    input logic       [LANES_PER_CH-1:0]  vref_seq_group_mask,
    input logic       [   NUM_UNITS-1:0]  vref_seq_unit_en,
    input logic                           seq_vref_point_ack,
    input logic                           eye_seq_done,
    input logic       [   NUM_UNITS-1:0]  eye_seq_found,
    input delay_t     [   NUM_UNITS-1:0]  eye_seq_left,
    input delay_t     [   NUM_UNITS-1:0]  eye_seq_right
);

  localparam int unsigned L = LANES_PER_CH;

  function automatic int linear(input delay_t pos);
    return int'(pos.ui) * int'(TAPS_PER_UI) + int'(pos.tap);
  endfunction

  logic restart;
  assign restart = seq_vref_clear || seq_vref_start;

  logic                 per_lane_q;
  logic                 point_open_q;
  logic [L-1:0]         groups_q;
  logic [NUM_UNITS-1:0] units_q;
  int                   best_q[L];
  int                   score[L];
  logic [L-1:0]         tie;

  int width[NUM_UNITS];

  always_comb begin
    for (int u = 0; u < NUM_UNITS; u++) begin
      width[u] = eye_seq_found[u] ? linear(eye_seq_right[u]) - linear(eye_seq_left[u]) + 1 : 0;
    end
  end

  // A group scores the smallest width of its units.
  always_comb begin
    for (int g = 0; g < L; g++) begin
      score[g] = -1;
      for (int u = 0; u < NUM_UNITS; u++) begin
        if (units_q[u] && (per_lane_q ? (u / 8 == g) : (g == 0)) &&
            (score[g] < 0 || width[u] < score[g])) begin
          score[g] = width[u];
        end
      end
      tie[g] = eye_seq_done && point_open_q && groups_q[g] && score[g] > 0 &&
          score[g] == best_q[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      per_lane_q   <= 1'b0;
      point_open_q <= 1'b0;
      groups_q     <= '0;
      units_q      <= '0;
      for (int g = 0; g < L; g++) begin
        best_q[g] <= 0;
      end
    end else if (restart) begin
      per_lane_q   <= seq_vref_clear ? 1'b0 : seq_vref_per_lane;
      point_open_q <= 1'b0;
      for (int g = 0; g < L; g++) begin
        best_q[g] <= 0;
      end
    end else if (vref_seq_point_valid && seq_vref_point_ack) begin
      point_open_q <= 1'b1;
      groups_q     <= vref_seq_group_mask;
      units_q      <= vref_seq_unit_en;
    end else if (eye_seq_done && point_open_q) begin
      point_open_q <= 1'b0;
      for (int g = 0; g < L; g++) begin
        if (groups_q[g] && score[g] > best_q[g]) begin
          best_q[g] <= score[g];
        end
      end
    end
  end

  // A later grid point scores exactly the best so far, and the first stays chosen.
  c_vref_tie : cover property (@(posedge clk) disable iff (!rst_n || restart) tie != '0);

endmodule

// =====================================================================
// DRIFT TRACKER
// =====================================================================
module mrw_cover_drift_chk
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH       = 2,
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned DESIRED_W    = 16,
    parameter int unsigned CHAN_W       = 30   // chan_t, gate_req its top bit
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic        [NUM_CH-1:0]                   dfi_eng_win_grant,
    input logic        [NUM_CH-1:0]                   eng_dfi_phyupd_req,
    input trim_delta_t                                eng_drv_delta,
    input logic                                       conv_step,
    input logic        [  CH_W-1:0]                   conv_ch,
    input logic signed [DESIRED_W-1:0]                desired,
    input trim_data_t  [LANES_PER_CH-1:0]             applied,
    input logic        [NUM_CH-1:0][    CHAN_W-1:0]   chan
);

  localparam int unsigned NUM_LANES = NUM_CH * LANES_PER_CH;

  // CLAMPED WRITE STEP
  // The error of each lane at the conversion, kept until the lane's step lands
  logic [NUM_LANES-1:0] clamped_q;
  int                   delta_index;
  int                   delta_step;

  assign delta_index = int'(eng_drv_delta.ch) * int'(LANES_PER_CH) + int'(eng_drv_delta.lane);
  assign delta_step  = int'($signed(eng_drv_delta.step));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamped_q <= '0;
    end else begin
      if (eng_drv_delta.valid && !eng_drv_delta.gate && delta_index < int'(NUM_LANES)) begin
        clamped_q[delta_index] <= 1'b0;
      end
      if (conv_step && 32'(conv_ch) < NUM_CH) begin
        for (int lane = 0; lane < LANES_PER_CH; lane++) begin
          int error;
          error = int'(desired) - int'($signed(applied[lane]));
          clamped_q[int'(conv_ch)*int'(LANES_PER_CH)+lane] <=
              (error > int'(DRIFT_STEP_MAX)) || (error < -int'(DRIFT_STEP_MAX));
        end
      end
    end
  end

  c_drift_step_clamped :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_drv_delta.valid && !eng_drv_delta.gate && delta_index < int'(NUM_LANES) &&
      clamped_q[delta_index] &&
      (delta_step == int'(DRIFT_STEP_MAX) || delta_step == -int'(DRIFT_STEP_MAX)));

  // GATE STEP IN A WINDOW IT ASKED FOR
  logic [NUM_CH-1:0] gate_req;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      gate_req[ch] = chan[ch][CHAN_W-1];
    end
  end

  c_gate_step_phyupd :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_drv_delta.valid && eng_drv_delta.gate && 32'(eng_drv_delta.ch) < NUM_CH &&
      gate_req[int'(eng_drv_delta.ch)] && eng_dfi_phyupd_req[int'(eng_drv_delta.ch)] &&
      dfi_eng_win_grant[int'(eng_drv_delta.ch)]);

endmodule

// =====================================================================
// RESPONSE FILTER
// =====================================================================
module mrw_cover_filter_chk
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              cmd_rsp_valid,
    input logic [  CH_W-1:0] cmd_rsp_ch,
    input logic              filt_regs_drain_timeout,
    input logic              ls_filt_drain_all,
    input logic [NUM_CH-1:0] drain_now
);

  // A drain that a give-up started, as opposed to one of a fault clear
  logic give_up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      give_up_q <= 1'b0;
    end else if (filt_regs_drain_timeout) begin
      give_up_q <= 1'b1;
    end else if (drain_now == '0 || ls_filt_drain_all) begin
      give_up_q <= 1'b0;
    end
  end

  c_late_beat_in_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_rsp_valid && 32'(cmd_rsp_ch) < NUM_CH && drain_now[int'(cmd_rsp_ch)] &&
      (give_up_q || filt_regs_drain_timeout) && !ls_filt_drain_all);

endmodule

// =====================================================================
// TABLE SCRUBBER
// =====================================================================
module mrw_cover_tables_chk (
    input logic clk,
    input logic rst_n,
    input logic regs_tbl_wr,
    input logic scrub_valid,     // write-back stage holds a scrubbed word
    input logic scrub_single,    // with a single-bit error
    input logic scrub_dropped    // another source loaded the word since the read
);

  logic [3:0] apb_write_q;  // table writes of the last four cycles

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_write_q <= '0;
    end else begin
      apb_write_q <= {apb_write_q[2:0], regs_tbl_wr};
    end
  end

  c_table_scrub_apb_race :
  cover property (@(posedge clk) disable iff (!rst_n)
      scrub_valid && scrub_single && scrub_dropped && (regs_tbl_wr || |apb_write_q));

endmodule

// =====================================================================
// SHADOW SCRUBBER
// =====================================================================
module mrw_cover_store_chk
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              regs_store_req,
    input logic              regs_store_we,
    input logic [  CH_W-1:0] regs_store_ch,
    input logic [ FSP_W-1:0] regs_store_fsp,
    input logic [SLOT_W-1:0] regs_store_slot,
    input logic              store_regs_ack,
    input logic [NUM_CH-1:0] bank_scrub_wb,   // corrected word written back
    input logic [ FSP_W-1:0] scrub_fsp,
    input logic [SLOT_W-1:0] scrub_slot
);

  localparam int unsigned BEFORE = 8;  // cycles from an APB write to the write-back
  localparam int unsigned AFTER = 6;  // cycles from the write-back to an APB write

  typedef struct packed {
    logic              valid;
    logic [CH_W-1:0]   ch;
    logic [FSP_W-1:0]  fsp;
    logic [SLOT_W-1:0] slot;
    logic [3:0]        age;
  } word_event_t;

  logic        apb_write;
  logic        write_back;
  int          wb_ch;
  word_event_t apb_q;
  word_event_t wb_q;

  assign apb_write = regs_store_req && regs_store_we && store_regs_ack;

  always_comb begin
    wb_ch = 0;
    for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
      if (bank_scrub_wb[ch]) begin
        wb_ch = ch;
      end
    end
  end

  assign write_back = bank_scrub_wb != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_q <= '0;
      wb_q  <= '0;
    end else begin
      if (apb_write) begin
        apb_q <= '{valid: 1'b1, ch: regs_store_ch, fsp: regs_store_fsp, slot: regs_store_slot,
                   age: 4'd0};
      end else if (apb_q.valid && apb_q.age != 4'hf) begin
        apb_q.age <= apb_q.age + 4'd1;
      end
      if (write_back) begin
        wb_q <= '{valid: 1'b1, ch: CH_W'(wb_ch), fsp: scrub_fsp, slot: scrub_slot, age: 4'd0};
      end else if (wb_q.valid && wb_q.age != 4'hf) begin
        wb_q.age <= wb_q.age + 4'd1;
      end
    end
  end

  // An APB write to the same word shortly before or after a scrub correction
  c_shadow_scrub_apb_race :
  cover property (@(posedge clk) disable iff (!rst_n)
      (write_back && apb_q.valid && int'(apb_q.age) < int'(BEFORE) &&
       int'(apb_q.ch) == wb_ch && apb_q.fsp == scrub_fsp && apb_q.slot == scrub_slot) ||
      (apb_write && wb_q.valid && int'(wb_q.age) < int'(AFTER) && wb_q.ch == regs_store_ch &&
       wb_q.fsp == regs_store_fsp && wb_q.slot == regs_store_slot));

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on SYNCASYNCNET */

// =====================================================================
// BINDS
// =====================================================================
bind mrw_top mrw_cover_top_chk #(
    .NUM_CH(NUM_CH)
) u_cover_top_chk (
    .clk                    (clk),
    .rst_n_sync             (rst_n_sync),
    .dfi_eng_job_start      (dfi_eng_job_start),
    .dfi_eng_job            (dfi_eng_job),
    .eng_dfi_job_done       (eng_dfi_job_done),
    .eng_dfi_job_status     (eng_dfi_job_status),
    .eng_dfi_step_err       (eng_dfi_step_err),
    .eng_dfi_timeout_ch     (eng_dfi_timeout_ch),
    .cfg_step_en            (regs_eng_cfg.step_en),
    .eng_cmd_valid          (eng_cmd_valid),
    .eng_cmd_req            (eng_cmd_req),
    .eng_drv_trim_wr        (eng_drv_trim_wr),
    .eng_regs_mrt_rd_valid  (eng_regs_mrt_rd_valid),
    .eng_regs_mrt_rd_idx    (eng_regs_mrt_rd_idx),
    .dfi_phyupd_req         (dfi_phyupd_req),
    .dfi_phyupd_ack         (dfi_phyupd_ack),
    .dfi_regs_phyupd_timeout(dfi_regs_phyupd_timeout),
    .dfi_drv_win_open       (dfi_drv_win_open),
    .drv_regs_sbe_count     (drv_regs_sbe_count),
    .dfi_init_start         (dfi_init_start),
    .dfi_init_complete      (dfi_init_complete),
    .ls_safe_mismatch       (ls_safe_mismatch),
    .safe_regs_fault_set    (safe_regs_fault_set),
    .safe_regs_fault_info   (safe_regs_fault_info)
);

bind mrw_eye_search mrw_cover_eye_chk #(
    .NUM_UNITS  (NUM_UNITS),
    .TAPS_PER_UI(TAPS_PER_UI)
) u_cover_eye_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_eye_clear        (seq_eye_clear),
    .seq_eye_start        (seq_eye_start),
    .seq_eye_range_start  (seq_eye_range_start),
    .seq_eye_coarse_step  (seq_eye_coarse_step),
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
    .eye_seq_left         (eye_seq_left),
    .eye_seq_right        (eye_seq_right)
);

bind mrw_vref_search mrw_cover_vref_chk #(
    .NUM_UNITS   (NUM_UNITS),
    .LANES_PER_CH(LANES_PER_CH),
    .TAPS_PER_UI (TAPS_PER_UI)
) u_cover_vref_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .seq_vref_clear      (seq_vref_clear),
    .seq_vref_start      (seq_vref_start),
    .seq_vref_per_lane   (seq_vref_per_lane),
    .vref_seq_point_valid(vref_seq_point_valid),
    .vref_seq_group_mask (vref_seq_group_mask),
    .vref_seq_unit_en    (vref_seq_unit_en),
    .seq_vref_point_ack  (seq_vref_point_ack),
    .eye_seq_done        (eye_seq_done),
    .eye_seq_found       (eye_seq_found),
    .eye_seq_left        (eye_seq_left),
    .eye_seq_right       (eye_seq_right)
);

bind mrw_drift_track mrw_cover_drift_chk #(
    .NUM_CH      (NUM_CH),
    .LANES_PER_CH(LANES_PER_CH),
    .DESIRED_W   (DESIRED_W),
    .CHAN_W      ($bits(chan_t))
) u_cover_drift_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dfi_eng_win_grant (dfi_eng_win_grant),
    .eng_dfi_phyupd_req(eng_dfi_phyupd_req),
    .eng_drv_delta     (eng_drv_delta),
    .conv_step         (osc_q.conv == CONV_STEP),
    .conv_ch           (osc_q.conv_ch),
    .desired           (osc_q.desired),
    .applied           (osc_q.applied),
    .chan              (chan_q)
);

bind mrw_rsp_filter mrw_cover_filter_chk #(
    .NUM_CH(NUM_CH)
) u_cover_filter_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cmd_rsp_valid          (cmd_rsp_valid),
    .cmd_rsp_ch             (cmd_rsp_ch),
    .filt_regs_drain_timeout(filt_regs_drain_timeout),
    .ls_filt_drain_all      (ls_filt_drain_all),
    .drain_now              (drain_now)
);

bind mrw_cfg_tables mrw_cover_tables_chk u_cover_tables_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_tbl_wr  (regs_tbl_wr),
    .scrub_valid  (scrub_s2_valid_q),
    .scrub_single (scrub_s2_single_q),
    .scrub_dropped(scrub_s2_drop_q || touched[2])
);

bind mrw_trim_store mrw_cover_store_chk #(
    .NUM_CH(NUM_CH)
) u_cover_store_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_store_req (regs_store_req),
    .regs_store_we  (regs_store_we),
    .regs_store_ch  (regs_store_ch),
    .regs_store_fsp (regs_store_fsp),
    .regs_store_slot(regs_store_slot),
    .store_regs_ack (store_regs_ack),
    .bank_scrub_wb  (bank_scrub_wb),
    .scrub_fsp      (scrub_rd_fsp_q),
    .scrub_slot     (scrub_rd_slot_q)
);
