// Oscillator and read-gate drift tracking with whole-lane steps inside update windows.
module mrw_drift_track
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH       = 2,
    parameter int unsigned LANES_PER_CH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                               safe_eng_abort,
    input logic                               dfi_eng_hs_busy,
    input logic     [             NUM_CH-1:0] dfi_eng_win_grant,
    /* verilator lint_off UNUSEDSIGNAL */
    // Training fields of the configuration are the sequencer's
    input fsp_cfg_t                           regs_eng_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NUM_CH*LANES_PER_CH-1:0] phy_gate_early,
    input logic     [NUM_CH*LANES_PER_CH-1:0] phy_gate_late,

    // OSCILLATOR JOBS OF THE SEQUENCER
    output logic                          drift_seq_osc_req,
    output logic       [        CH_W-1:0] drift_seq_osc_ch,
    output logic                          drift_seq_osc_read,   // read job, else start job
    input  logic                          seq_drift_osc_done,
    input  logic       [ OSC_COUNT_W-1:0] seq_drift_osc_count,
    input  trim_data_t                    seq_drift_osc_base,
    input  trim_data_t [LANES_PER_CH-1:0] seq_drift_osc_ofs,

    // CLOSING PASS HANDOVER
    input logic            seq_drift_track_on,
    input logic [CH_W-1:0] seq_drift_track_ch,  // the sequencer's channel
    input logic            seq_drift_cmd_busy,  // a command of that channel is out

    output trim_delta_t              eng_drv_delta,
    output logic        [NUM_CH-1:0] eng_dfi_step_pending,
    output logic        [NUM_CH-1:0] eng_dfi_phyupd_req,
    output logic                     drift_eng_osc_reject,
    output logic        [      15:0] drift_eng_signature
);

  localparam int unsigned NUM_LANES = NUM_CH * LANES_PER_CH;
  localparam int unsigned LANE_IDX_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int unsigned CH_IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned CH_SLOTS = 1 << CH_IDX_W;  // every job or conversion index in range

  // ---------------------------------------------------------------------
  // GATE TRACKING
  // ---------------------------------------------------------------------
  localparam int GATE_VOTE_LIMIT = 8;  // net late-minus-early samples for one step
  localparam int unsigned GATE_SETTLE_CYCLES = 64;  // votes held cleared after a step
  localparam int unsigned VOTE_W = $clog2(GATE_VOTE_LIMIT) + 2;
  localparam int unsigned SETTLE_W = $clog2(GATE_SETTLE_CYCLES + 1);

  typedef struct packed {
    logic signed [VOTE_W-1:0] vote;
    logic                     pending;
    logic                     later;    // pending step is +1 tap
    logic [SETTLE_W-1:0]      settle;
  } gate_lane_t;

  gate_lane_t [NUM_LANES-1:0] lane_q;
  gate_lane_t [NUM_LANES-1:0] lane_d;
  logic [NUM_CH-1:0] tracked_q;  // handed over by the closing pass of this job
  logic [NUM_CH-1:0] tracked_d;

  logic [NUM_CH-1:0] gate_run;
  logic [NUM_CH-1:0] gate_go;  // a gate step of the channel may go out
  logic osc_run;
  logic [NUM_LANES-1:0] gate_applied;
  logic [NUM_LANES-1:0] write_applied;

  // During a handshake only the channels that the closing pass has re-centred
  // are tracked, and they stay tracked across its end. Their steps wait while
  // the sequencer has a command of the channel out.
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      tracked_d[ch] = tracked_q[ch];
      if (!dfi_eng_hs_busy) begin
        tracked_d[ch] = 1'b0;
      end else if (seq_drift_track_on && (seq_drift_track_ch == CH_W'(ch))) begin
        tracked_d[ch] = 1'b1;
      end
      gate_run[ch] = regs_eng_cfg.gate_track_en && !safe_eng_abort &&
                     (!dfi_eng_hs_busy || tracked_q[ch]);
      gate_go[ch] = gate_run[ch] && dfi_eng_win_grant[ch] &&
                    !(dfi_eng_hs_busy && seq_drift_cmd_busy && (seq_drift_track_ch == CH_W'(ch)));
    end
  end

  assign osc_run = regs_eng_cfg.track_en && !dfi_eng_hs_busy && !safe_eng_abort;

  // VOTES AND PENDING GATE STEPS
  always_comb begin
    for (int idx = 0; idx < NUM_LANES; idx++) begin
      lane_d[idx] = lane_q[idx];
      if (!gate_run[idx/LANES_PER_CH]) begin
        lane_d[idx] = '0;
      end else if (lane_q[idx].pending) begin
        if (gate_applied[idx]) begin
          lane_d[idx].pending = 1'b0;
          lane_d[idx].later   = 1'b0;
          lane_d[idx].settle  = SETTLE_W'(GATE_SETTLE_CYCLES);
        end
      end else if (lane_q[idx].settle != '0) begin
        lane_d[idx].settle = lane_q[idx].settle - 1'b1;
      end else begin
        lane_d[idx].vote = lane_q[idx].vote + VOTE_W'(phy_gate_late[idx])
                         - VOTE_W'(phy_gate_early[idx]);
        if (lane_d[idx].vote == VOTE_W'(GATE_VOTE_LIMIT)) begin
          lane_d[idx].vote = '0;
          lane_d[idx].pending = 1'b1;
          lane_d[idx].later = 1'b1;
        end else if (lane_d[idx].vote == -VOTE_W'(GATE_VOTE_LIMIT)) begin
          lane_d[idx].vote = '0;
          lane_d[idx].pending = 1'b1;
          lane_d[idx].later = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q    <= '0;
      tracked_q <= '0;
    end else if (safe_eng_abort) begin
      lane_q    <= '0;
      tracked_q <= '0;
    end else begin
      lane_q    <= lane_d;
      tracked_q <= tracked_d;
    end
  end

  // ---------------------------------------------------------------------
  // OSCILLATOR TRACKING
  // ---------------------------------------------------------------------
  localparam int unsigned UPD_CNT_W = 12;
  localparam int unsigned GRANT_WAIT_W = UPD_CNT_W + 1;
  localparam int unsigned GATE_WAIT_W = 16;  // OSC_CFG.GATE_WAIT
  localparam int unsigned RUN_W = 16;
  localparam int unsigned DIFF_W = OSC_EST_W + 1;
  localparam int unsigned DESIRED_W = DIFF_W - OSC_FRAC_W;
  localparam int unsigned STEP_CALC_W = DESIRED_W + 1;
  localparam int unsigned STEP_W = $bits(eng_drv_delta.step);
  localparam logic signed [DIFF_W-1:0] ROUND_HALF = DIFF_W'(1) << (OSC_FRAC_W - 1);
  localparam logic signed [STEP_CALC_W-1:0] STEP_HIGH = STEP_CALC_W'(DRIFT_STEP_MAX);
  localparam logic signed [STEP_CALC_W-1:0] STEP_LOW = -STEP_HIGH;

  typedef enum logic [2:0] {
    MEAS_IDLE    = 3'd0,
    MEAS_REQ     = 3'd1,  // phyupd requested, waiting for the window
    MEAS_START   = 3'd2,  // start job asked, OSC_START not yet taken
    MEAS_RUN     = 3'd3,  // oscillator running
    MEAS_READ    = 3'd4,  // read job asked
    MEAS_CONVERT = 3'd5,
    MEAS_APPLY   = 3'd6   // write steps wait for the window
  } meas_phase_e;

  typedef struct packed {
    meas_phase_e      phase;
    logic [RUN_W-1:0] run_left;
  } meas_t;

  // Window bookkeeping shared by the measurement and the gate request
  typedef struct packed {
    logic                    gate_req;
    logic [GATE_WAIT_W-1:0]  gate_age;    // cycles a gate step has waited
    logic [GRANT_WAIT_W-1:0] grant_wait;  // closed cycles in a row with a request held
  } chan_t;

  typedef enum logic [1:0] {
    CONV_IDLE   = 2'd0,
    CONV_DIVIDE = 2'd1,
    CONV_ROUND  = 2'd2,
    CONV_STEP   = 2'd3
  } conv_state_e;

  typedef struct packed {
    logic [NUM_CH-1:0]             due;
    logic [15:0]                   interval;
    logic                          job_valid;  // job asked of the sequencer
    logic [CH_W-1:0]               job_ch;
    logic                          job_read;   // read job, else start job
    logic [CH_W-1:0]               next_ch;    // first channel of the next job search
    conv_state_e                   conv;
    logic [CH_W-1:0]               conv_ch;
    logic                          reject;
    trim_data_t [LANES_PER_CH-1:0] applied;    // WR_OFS words at the read
    logic signed [DIFF_W-1:0]      diff;
    logic signed [DESIRED_W-1:0]   desired;
  } osc_state_t;

  typedef struct packed {
    logic              pending;
    logic [STEP_W-1:0] step;
  } write_lane_t;

  // Every channel is due while tracking is off, so a run starts by measuring all.
  localparam osc_state_t OSC_IDLE_STATE = '{conv: CONV_IDLE, due: '1, default: '0};

  osc_state_t osc_q;
  osc_state_t osc_d;
  meas_t [NUM_CH-1:0] meas_q;
  meas_t [NUM_CH-1:0] meas_d;
  chan_t [NUM_CH-1:0] chan_q;
  chan_t [NUM_CH-1:0] chan_d;
  write_lane_t [NUM_LANES-1:0] write_q;
  write_lane_t [NUM_LANES-1:0] write_d;

  logic [CH_IDX_W-1:0] job_idx;
  logic [CH_IDX_W-1:0] conv_idx;
  logic start_done;
  logic read_done;
  logic [15:0] interval_len;
  logic interval_end;
  logic [UPD_CNT_W:0] grant_limit;
  logic [CH_SLOTS-1:0] grant_lost;
  logic [NUM_CH-1:0] request_held;
  logic [NUM_CH-1:0] write_pending;
  logic [NUM_CH-1:0] gate_pending;
  logic [GATE_WAIT_W-1:0] gate_wait_len;
  logic [NUM_CH-1:0] job_ready;
  logic [CH_IDX_W-1:0] job_pick;
  logic job_found;
  logic count_reject;
  logic [OSC_COUNT_W-1:0] count_distance;

  logic div_start;
  logic div_clear;
  logic div_now_done;
  logic [OSC_EST_W-1:0] est_now;
  logic [OSC_EST_W-1:0] est_base;
  logic signed [DIFF_W-1:0] est_diff;
  logic [15:0] div_now_signature;
  logic [15:0] div_base_signature;
  /* verilator lint_off UNUSEDSIGNAL */
  // Both dividers start together and finish together
  logic div_base_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_idx = CH_IDX_W'(osc_q.job_ch);
  assign conv_idx = CH_IDX_W'(osc_q.conv_ch);
  assign start_done = seq_drift_osc_done && osc_q.job_valid && !osc_q.job_read;
  assign read_done = seq_drift_osc_done && osc_q.job_valid && osc_q.job_read;
  assign interval_len = (regs_eng_cfg.track_interval == '0) ? 16'd1 : regs_eng_cfg.track_interval;
  assign interval_end = ({1'b0, osc_q.interval} + 17'd1) >= {1'b0, interval_len};
  assign gate_wait_len = (regs_eng_cfg.gate_wait == '0) ? GATE_WAIT_W'(1) : regs_eng_cfg.gate_wait;

  // The DFI unit withdraws its request after max(TPHYUPD_RESP, 1) cycles
  // without ack, so a measurement gives up one cycle later than that.
  assign grant_limit = ((regs_eng_cfg.tphyupd_resp == '0) ? (UPD_CNT_W + 1)'(1) :
                        {1'b0, regs_eng_cfg.tphyupd_resp}) + (UPD_CNT_W + 1)'(1);

  // PER CHANNEL GIVE-UP, PENDING STEPS AND JOB READINESS
  // A read waits for the converter, so its count is never held behind another.
  // A channel field past NUM_CH - 1, which only an upset makes, reads no give-up.
  always_comb begin
    grant_lost = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      request_held[ch] = (meas_q[ch].phase != MEAS_IDLE) || chan_q[ch].gate_req;
      grant_lost[ch] = request_held[ch] && !dfi_eng_win_grant[ch] &&
                       ({1'b0, chan_q[ch].grant_wait} >= {1'b0, grant_limit});
      write_pending[ch] = 1'b0;
      gate_pending[ch] = 1'b0;
      for (int lane = 0; lane < LANES_PER_CH; lane++) begin
        write_pending[ch] |= write_q[ch*LANES_PER_CH+lane].pending;
        gate_pending[ch] |= lane_q[ch*LANES_PER_CH+lane].pending;
      end
      job_ready[ch] = dfi_eng_win_grant[ch] &&
                      ((meas_q[ch].phase == MEAS_START) ||
                       ((meas_q[ch].phase == MEAS_READ) && (osc_q.conv == CONV_IDLE)));
    end
  end

  // NEXT JOB, ROUND ROBIN
  // Unrolled over every start channel so that each ready bit has a constant index.
  always_comb begin
    job_pick  = '0;
    job_found = 1'b0;
    for (int start = 0; start < NUM_CH; start++) begin
      if (osc_q.next_ch == CH_W'(start)) begin
        for (int offset = NUM_CH - 1; offset >= 0; offset--) begin
          if (job_ready[(start+offset)%NUM_CH]) begin
            job_pick  = CH_IDX_W'((start + offset) % NUM_CH);
            job_found = 1'b1;
          end
        end
      end
    end
  end

  // PLAUSIBILITY OF THE COUNT
  always_comb begin
    if (seq_drift_osc_count >= seq_drift_osc_base[OSC_COUNT_W-1:0]) begin
      count_distance = seq_drift_osc_count - seq_drift_osc_base[OSC_COUNT_W-1:0];
    end else begin
      count_distance = seq_drift_osc_base[OSC_COUNT_W-1:0] - seq_drift_osc_count;
    end
    count_reject = !seq_drift_osc_base[TRIM_DATA_W-1] || (seq_drift_osc_count == '0) ||
                   (seq_drift_osc_base[OSC_COUNT_W-1:0] == '0) ||
                   (count_distance > regs_eng_cfg.osc_window);
  end

  // MEASUREMENT OF EACH CHANNEL
  // A done that meets a lost window is still taken.
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      logic own_job;
      own_job = (job_idx == CH_IDX_W'(ch));
      meas_d[ch] = meas_q[ch];

      unique case (meas_q[ch].phase)
        MEAS_IDLE: begin
          if (osc_q.due[ch]) begin
            meas_d[ch].phase = MEAS_REQ;
          end
        end

        MEAS_REQ: begin
          if (dfi_eng_win_grant[ch]) begin
            meas_d[ch].phase = MEAS_START;
          end else if (grant_lost[ch]) begin
            meas_d[ch].phase = MEAS_IDLE;
          end
        end

        MEAS_START: begin
          if (start_done && own_job) begin
            meas_d[ch].phase    = MEAS_RUN;
            meas_d[ch].run_left = regs_eng_cfg.osc_runtime;
          end else if (grant_lost[ch]) begin
            meas_d[ch].phase = MEAS_IDLE;
          end
        end

        MEAS_RUN: begin
          if (grant_lost[ch]) begin
            meas_d[ch].phase = MEAS_IDLE;
          end else if (meas_q[ch].run_left == '0) begin
            meas_d[ch].phase = MEAS_READ;
          end else begin
            meas_d[ch].run_left = meas_q[ch].run_left - 1'b1;
          end
        end

        MEAS_READ: begin
          if (read_done && own_job) begin
            meas_d[ch].phase = count_reject ? MEAS_IDLE : MEAS_CONVERT;
          end else if (grant_lost[ch]) begin
            meas_d[ch].phase = MEAS_IDLE;
          end
        end

        MEAS_CONVERT: begin
          if (grant_lost[ch]) begin
            meas_d[ch].phase = MEAS_IDLE;
          end else if ((osc_q.conv == CONV_STEP) && (conv_idx == CH_IDX_W'(ch))) begin
            meas_d[ch].phase = MEAS_APPLY;
          end
        end

        MEAS_APPLY: begin
          if (!write_pending[ch] || grant_lost[ch]) begin
            meas_d[ch].phase = MEAS_IDLE;
          end
        end

        default: meas_d[ch].phase = MEAS_IDLE;
      endcase

      if (!osc_run) begin
        meas_d[ch] = '0;
      end
    end
  end

  // GIVE-UP COUNT AND GATE REQUEST OF EACH CHANNEL
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      chan_d[ch] = chan_q[ch];

      if (!request_held[ch] || dfi_eng_win_grant[ch]) begin
        chan_d[ch].grant_wait = '0;
      end else if (!grant_lost[ch]) begin
        chan_d[ch].grant_wait = chan_q[ch].grant_wait + 1'b1;
      end

      if (!gate_run[ch] || dfi_eng_hs_busy || !gate_pending[ch] || grant_lost[ch]) begin
        chan_d[ch].gate_req = 1'b0;
        chan_d[ch].gate_age = '0;
      end else if (!chan_q[ch].gate_req) begin
        if (({1'b0, chan_q[ch].gate_age} + 1'b1) >= {1'b0, gate_wait_len}) begin
          chan_d[ch].gate_req = 1'b1;
          chan_d[ch].gate_age = '0;
        end else begin
          chan_d[ch].gate_age = chan_q[ch].gate_age + 1'b1;
        end
      end
    end
  end

  // JOBS, CONVERSION AND INTERVAL
  always_comb begin
    osc_d = osc_q;
    osc_d.reject = read_done && count_reject;
    div_start = 1'b0;

    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (meas_q[ch].phase == MEAS_IDLE) begin
        osc_d.due[ch] = 1'b0;
      end
    end

    // A job ends with its done pulse or when its channel gives up.
    if (osc_q.job_valid) begin
      if (seq_drift_osc_done || grant_lost[job_idx]) begin
        osc_d.job_valid = 1'b0;
      end
    end else if (job_found) begin
      osc_d.job_valid = 1'b1;
      osc_d.job_ch    = CH_W'(job_pick);
      osc_d.job_read  = (meas_q[job_pick].phase == MEAS_READ);
      osc_d.next_ch   = (32'(job_pick) + 1 >= NUM_CH) ? '0 : CH_W'(job_pick + 1'b1);
    end

    // one conversion at a time
    unique case (osc_q.conv)
      CONV_DIVIDE: begin
        if (div_now_done) begin
          osc_d.diff = est_diff;
          osc_d.conv = CONV_ROUND;
        end
      end
      CONV_ROUND: begin
        osc_d.desired = DESIRED_W'((osc_q.diff + ROUND_HALF) >>> OSC_FRAC_W);
        osc_d.conv    = CONV_STEP;
      end
      CONV_STEP: begin
        osc_d.conv = CONV_IDLE;
      end
      default: ;
    endcase
    if ((osc_q.conv != CONV_IDLE) && grant_lost[conv_idx]) begin
      osc_d.conv = CONV_IDLE;
    end
    if (read_done && !count_reject) begin
      div_start     = 1'b1;
      osc_d.applied = seq_drift_osc_ofs;
      osc_d.conv_ch = osc_q.job_ch;
      osc_d.conv    = CONV_DIVIDE;
    end

    // INTERVAL TIMER
    if (interval_end) begin
      osc_d.interval = '0;
      osc_d.due      = '1;
    end else begin
      osc_d.interval = osc_q.interval + 1'b1;
    end

    if (!osc_run) begin
      osc_d = OSC_IDLE_STATE;
    end
  end

  // WRITE STEPS
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int lane = 0; lane < LANES_PER_CH; lane++) begin
        logic signed [STEP_CALC_W-1:0] offset_error;
        write_d[ch*LANES_PER_CH+lane] = write_q[ch*LANES_PER_CH+lane];
        offset_error = STEP_CALC_W'(osc_q.desired) - STEP_CALC_W'($signed(osc_q.applied[lane]));

        if (write_applied[ch*LANES_PER_CH+lane]) begin
          write_d[ch*LANES_PER_CH+lane] = '0;
        end

        if ((meas_q[ch].phase == MEAS_REQ) && dfi_eng_win_grant[ch]) begin
          write_d[ch*LANES_PER_CH+lane] = '0;
        end

        if ((osc_q.conv == CONV_STEP) && (conv_idx == CH_IDX_W'(ch)) && !grant_lost[ch]) begin
          if (offset_error > STEP_HIGH) begin
            write_d[ch*LANES_PER_CH+lane].step = STEP_W'(STEP_HIGH);
          end else if (offset_error < STEP_LOW) begin
            write_d[ch*LANES_PER_CH+lane].step = STEP_W'(STEP_LOW);
          end else begin
            write_d[ch*LANES_PER_CH+lane].step = STEP_W'(offset_error);
          end
          write_d[ch*LANES_PER_CH+lane].pending = (offset_error != '0);
        end

        if (!osc_run) begin
          write_d[ch*LANES_PER_CH+lane] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      osc_q   <= OSC_IDLE_STATE;
      meas_q  <= '0;
      chan_q  <= '0;
      write_q <= '0;
    end else if (safe_eng_abort) begin
      osc_q   <= OSC_IDLE_STATE;
      meas_q  <= '0;
      chan_q  <= '0;
      write_q <= '0;
    end else begin
      osc_q   <= osc_d;
      meas_q  <= meas_d;
      chan_q  <= chan_d;
      write_q <= write_d;
    end
  end

  // ESTIMATES AT THE COUNT AND AT THE BASELINE
  assign div_clear = !osc_run;

  mrw_osc_div u_div_now (
      .clk                (clk),
      .rst_n              (rst_n),
      .drift_div_clear    (div_clear),
      .drift_div_start    (div_start),
      .drift_div_dividend (regs_eng_cfg.osc_k),
      .drift_div_divisor  (seq_drift_osc_count),
      .div_drift_done     (div_now_done),
      .div_drift_quotient (est_now),
      .div_drift_signature(div_now_signature)
  );

  mrw_osc_div u_div_base (
      .clk                (clk),
      .rst_n              (rst_n),
      .drift_div_clear    (div_clear),
      .drift_div_start    (div_start),
      .drift_div_dividend (regs_eng_cfg.osc_k),
      .drift_div_divisor  (seq_drift_osc_base[OSC_COUNT_W-1:0]),
      .div_drift_done     (div_base_done),
      .div_drift_quotient (est_base),
      .div_drift_signature(div_base_signature)
  );

  // The difference is split in halves, the upper one formed for both borrows,
  // because one ripple over the full width misses the clock.
  localparam int unsigned EST_LOW_W = OSC_EST_W / 2;
  localparam int unsigned EST_HIGH_W = DIFF_W - EST_LOW_W;

  logic [EST_LOW_W:0] est_low;
  logic [EST_HIGH_W-1:0] est_high;
  logic [EST_HIGH_W-1:0] est_high_borrow;

  always_comb begin
    est_low = {1'b0, est_now[EST_LOW_W-1:0]} - {1'b0, est_base[EST_LOW_W-1:0]};
    est_high = {1'b0, est_now[OSC_EST_W-1:EST_LOW_W]} - {1'b0, est_base[OSC_EST_W-1:EST_LOW_W]};
    est_high_borrow = {1'b0, est_now[OSC_EST_W-1:EST_LOW_W]} + {1'b1, ~est_base[OSC_EST_W-1:EST_LOW_W]};
    est_diff = {est_low[EST_LOW_W] ? est_high_borrow : est_high, est_low[EST_LOW_W-1:0]};
  end

  // ---------------------------------------------------------------------
  // LANE OPERATIONS
  // ---------------------------------------------------------------------
  // Candidates in priority order: lane by lane over the channels, the gate
  // step of a lane ahead of its write step.
  logic [2*NUM_LANES-1:0] candidate;
  logic [LANE_IDX_W:0] pick;
  logic pick_valid;
  logic [LANE_IDX_W-1:0] pick_lane;
  logic pick_gate;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int lane = 0; lane < LANES_PER_CH; lane++) begin
        candidate[2*(ch*LANES_PER_CH+lane)] = lane_q[ch*LANES_PER_CH+lane].pending && gate_go[ch];
        candidate[2*(ch*LANES_PER_CH+lane)+1] = write_q[ch*LANES_PER_CH+lane].pending &&
                                                dfi_eng_win_grant[ch] && osc_run;
      end
    end
  end

  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int idx = 2 * NUM_LANES - 1; idx >= 0; idx--) begin
      if (candidate[idx]) begin
        pick = (LANE_IDX_W + 1)'(idx);
        pick_valid = 1'b1;
      end
    end
    pick_lane = pick[LANE_IDX_W:1];
    pick_gate = !pick[0];
    gate_applied = '0;
    write_applied = '0;
    gate_applied[pick_lane] = pick_valid && pick_gate;
    write_applied[pick_lane] = pick_valid && !pick_gate;
  end

  // OUTPUTS
  always_comb begin
    eng_drv_delta = '0;
    eng_drv_delta.valid = pick_valid;
    eng_drv_delta.gate = pick_valid && pick_gate;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      eng_dfi_step_pending[ch] = 1'b0;
      for (int lane = 0; lane < LANES_PER_CH; lane++) begin
        eng_dfi_step_pending[ch] |= (lane_q[ch*LANES_PER_CH+lane].pending ||
                                     write_q[ch*LANES_PER_CH+lane].pending) && !safe_eng_abort;
        if (pick_valid && (pick_lane == LANE_IDX_W'(ch * LANES_PER_CH + lane))) begin
          eng_drv_delta.ch   = CH_W'(ch);
          eng_drv_delta.lane = LANE_W'(lane);
          if (pick_gate) begin
            eng_drv_delta.step = lane_q[ch*LANES_PER_CH+lane].later ? 4'sd1 : -4'sd1;
          end else begin
            eng_drv_delta.step = write_q[ch*LANES_PER_CH+lane].step;
          end
        end
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      eng_dfi_phyupd_req[ch] = request_held[ch];
    end
  end

  assign drift_seq_osc_req    = osc_q.job_valid;
  assign drift_seq_osc_ch     = osc_q.job_ch;
  assign drift_seq_osc_read   = osc_q.job_read;
  assign drift_eng_osc_reject = osc_q.reject;

  // STATE SIGNATURE
  localparam int unsigned SIG_W = 16;
  localparam int unsigned STATE_W = $bits(
      lane_q
  ) + $bits(
      tracked_q
  ) + $bits(
      osc_q
  ) + $bits(
      meas_q
  ) + $bits(
      chan_q
  ) + $bits(
      write_q
  );
  localparam int unsigned SIG_CHUNKS = (STATE_W + SIG_W - 1) / SIG_W;

  logic [SIG_CHUNKS*SIG_W-1:0] state_bits;

  assign state_bits = (SIG_CHUNKS * SIG_W)'({lane_q, tracked_q, osc_q, meas_q, chan_q, write_q});

  always_comb begin
    drift_eng_signature = div_now_signature ^ div_base_signature;
    for (int chunk = 0; chunk < SIG_CHUNKS; chunk++) begin
      drift_eng_signature ^= state_bits[chunk*SIG_W+:SIG_W];
    end
  end

endmodule
