// DFI handshake, update-window and trim-change rules, bound into mrw_top.
module mrw_dfi_chk
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    parameter  int unsigned NUM_FSP      = 4,
    localparam int unsigned TRIM_LAG     = 4,  // cycles from an allowed cause to the trim bus
    localparam int unsigned UPD_CNT_W    = 12
) (
    input logic clk,
    input logic rst_n_sync,

    // DFI PORTS
    input logic                   dfi_init_start,
    input logic                   dfi_init_complete,
    input logic [NUM_CH-1:0]      dfi_phyupd_req,
    input logic [NUM_CH-1:0][1:0] dfi_phyupd_type,
    input logic [NUM_CH-1:0]      dfi_phyupd_ack,
    input logic [NUM_CH-1:0]      dfi_ctrlupd_req,
    input logic [NUM_CH-1:0]      dfi_ctrlupd_ack,

    // INTERNAL
    input logic        [   NUM_CH-1:0] eng_dfi_phyupd_req,
    input logic        [   NUM_CH-1:0] eng_dfi_step_pending,
    input logic                        dfi_eng_hs_busy,
    input logic                        dfi_drv_train_open,
    input logic        [   NUM_CH-1:0] dfi_drv_win_open,
    input logic                        dfi_drv_load_bulk,
    input logic                        drv_dfi_mirror_idle,
    input logic                        dfi_rec_start,
    input logic                        rec_dfi_done,
    input logic                        eng_regs_mrt_rd_valid,
    input logic                        rec_regs_mrt_rd_valid,
    input logic                        dfi_regs_phyupd_timeout,
    input logic        [UPD_CNT_W-1:0] regs_dfi_tphyupd_resp,
    input logic        [UPD_CNT_W-1:0] regs_dfi_tctrlupd_max,
    input logic        [  NUM_FSP-1:0] regs_dfi_sp_valid,
    input logic        [    FSP_W-1:0] dfi_regs_active_fsp,
    input logic                        safe_fault,
    input logic                        safe_drv_load_dflt,
    input logic                        track_en,
    input logic                        gate_track_en,
    input trim_delta_t                 eng_drv_delta,

    // COMMAND PORT
    input logic            cmd_req_valid,
    input logic            cmd_req_ready,
    input logic [CH_W-1:0] cmd_req_ch,
    input logic [     3:0] cmd_req_op,
    input logic            cmd_rsp_valid,
    input logic [CH_W-1:0] cmd_rsp_ch,
    input logic            cmd_rsp_last,

    // TRIM BUS
    input logic [NUM_CH-1:0][            15:0]             trim_ca_dly,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][15:0]       trim_wl_dqs,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][15:0]       trim_gate,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][ 6:0]       trim_rd_vref,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][ 7:0][15:0] trim_rd_dq,
    input logic [NUM_CH-1:0][LANES_PER_CH-1:0][ 7:0][15:0] trim_wr_dq
);

  // HANDSHAKE
  logic first_complete_q;  // the first init has completed

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      first_complete_q <= 1'b0;
    end else if (dfi_init_complete) begin
      first_complete_q <= 1'b1;
    end
  end

  // complete is a flop, so its rise follows a cycle in which start was low
  a_complete_not_under_start :
  assert property (@(posedge clk) disable iff (!rst_n_sync) $rose(
      dfi_init_complete
  ) && first_complete_q |-> $past(
      !dfi_init_start
  ))
  else $error("dfi_init_complete rose while dfi_init_start was high");

  a_complete_drops :
  assert property (@(posedge clk) disable iff (!rst_n_sync) $rose(
      dfi_init_start
  ) && dfi_init_complete |=> !dfi_init_complete)
  else $error("dfi_init_complete did not drop the cycle after dfi_init_start rose");

  // Checked from the edge after reset is seen, because a simulation that starts
  // with reset already low gives the flops no reset edge before the first clock.
  a_complete_low_in_reset :
  assert property (@(posedge clk) !rst_n_sync |=> !dfi_init_complete && dfi_phyupd_req == '0 &&
                   dfi_ctrlupd_ack == '0)
  else $error("DFI outputs active in reset");

  a_phyupd_type_zero :
  assert property (@(posedge clk) disable iff (!rst_n_sync) dfi_phyupd_type == '0)
  else $error("dfi_phyupd_type is not zero");

  // MIRROR DRAIN
  logic [FSP_W-1:0] active_fsp_q;
  logic             mirror_idle_q;
  logic             drain_known_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      active_fsp_q  <= '0;
      mirror_idle_q <= 1'b0;
      drain_known_q <= 1'b0;
    end else begin
      active_fsp_q  <= dfi_regs_active_fsp;
      mirror_idle_q <= drv_dfi_mirror_idle;
      drain_known_q <= 1'b1;
    end
  end

  a_bulk_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      dfi_drv_load_bulk |-> drv_dfi_mirror_idle)
  else $error("bulk load requested with mirror writes pending");

  // The set point register changes at the edge that ends the drained cycle.
  a_fsp_change_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      drain_known_q && (dfi_regs_active_fsp != active_fsp_q) |-> mirror_idle_q)
  else $error("active set point changed from %0d with mirror writes pending", active_fsp_q);

  // RECOVERY
  logic recovery_open_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      recovery_open_q <= 1'b0;
    end else if (dfi_rec_start) begin
      recovery_open_q <= 1'b1;
    end else if (rec_dfi_done) begin
      recovery_open_q <= 1'b0;
    end
  end

  a_recovery_start_once :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      dfi_rec_start |-> !recovery_open_q && dfi_eng_hs_busy)
  else $error("recovery started twice or outside a handshake");

  a_recovery_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n_sync) rec_dfi_done |-> recovery_open_q)
  else $error("recovery done without a start");

  a_recovery_before_complete :
  assert property (@(posedge clk) disable iff (!rst_n_sync) recovery_open_q |-> !dfi_init_complete)
  else $error("dfi_init_complete high while recovery MRWs are pending");

  // The MR table has one read port, shared by engine A and the recovery unit.
  a_mrt_read_shared :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      !(eng_regs_mrt_rd_valid && rec_regs_mrt_rd_valid))
  else $error("engine and recovery unit read the MR table in the same cycle");

  // UPDATE WINDOWS
  logic [MAX_FSP-1:0] sp_valid_wide;
  logic               active_valid;

  assign sp_valid_wide = MAX_FSP'(regs_dfi_sp_valid);
  assign active_valid  = sp_valid_wide[dfi_regs_active_fsp];

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_channel
    logic [UPD_CNT_W:0] phyupd_wait_q;
    logic [UPD_CNT_W:0] ctrlupd_ack_q;

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        phyupd_wait_q <= '0;
        ctrlupd_ack_q <= '0;
      end else begin
        phyupd_wait_q <= (dfi_phyupd_req[ch] && !dfi_phyupd_ack[ch]) ? phyupd_wait_q + 1'b1 : '0;
        ctrlupd_ack_q <= dfi_ctrlupd_ack[ch] ? ctrlupd_ack_q + 1'b1 : '0;
      end
    end

    a_phyupd_raise :
    assert property (@(posedge clk) disable iff (!rst_n_sync) $rose(
        dfi_phyupd_req[ch]
    ) |-> $past(
        eng_dfi_phyupd_req[ch] && !dfi_init_start && !dfi_eng_hs_busy && !safe_fault && active_valid
    ))
    else
      $error(
          "phyupd_req of channel %0d raised without a tracker request or inside a handshake", ch
      );

    a_phyupd_held :
    assert property (@(posedge clk) disable iff (!rst_n_sync) $fell(
        dfi_phyupd_req[ch]
    ) |-> $past(
        dfi_phyupd_ack[ch]
    ) || dfi_regs_phyupd_timeout || $past(
        dfi_init_start
    ) || $past(
        safe_fault
    ) || $past(
        !eng_dfi_phyupd_req[ch]
    ) || $past(
        dfi_eng_hs_busy
    ) || $past(
        !active_valid
    ))
    else $error("phyupd_req of channel %0d dropped before ack or timeout", ch);

    a_phyupd_resp_bound :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        phyupd_wait_q <= {1'b0, (regs_dfi_tphyupd_resp == '0) ? UPD_CNT_W'(1) : regs_dfi_tphyupd_resp})
    else $error("phyupd_req of channel %0d waited longer than TPHYUPD_RESP", ch);

    a_ctrlupd_ack_raise :
    assert property (@(posedge clk) disable iff (!rst_n_sync) $rose(
        dfi_ctrlupd_ack[ch]
    ) |-> $past(
        dfi_ctrlupd_req[ch] && eng_dfi_step_pending[ch] && !dfi_init_start &&
                                     !dfi_eng_hs_busy && !safe_fault && active_valid
    ))
    else $error("ctrlupd_ack of channel %0d raised without a request and a pending step", ch);

    // The acknowledge is a flop, so it may outlast its request by one cycle.
    a_ctrlupd_ack_after_req :
    assert property (@(posedge clk) disable iff (!rst_n_sync) dfi_ctrlupd_ack[ch] |-> $past(
        dfi_ctrlupd_req[ch]
    ))
    else $error("ctrlupd_ack of channel %0d high without ctrlupd_req in the cycle before", ch);

    // The high span of ctrlupd_req has had its acknowledge
    logic ctrlupd_served_q;

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        ctrlupd_served_q <= 1'b0;
      end else begin
        ctrlupd_served_q <= dfi_ctrlupd_req[ch] && (ctrlupd_served_q || dfi_ctrlupd_ack[ch]);
      end
    end

    a_ctrlupd_ack_once :
    assert property (@(posedge clk) disable iff (!rst_n_sync) $rose(
        dfi_ctrlupd_ack[ch]
    ) |-> !ctrlupd_served_q)
    else $error("ctrlupd_ack of channel %0d raised twice for one request", ch);

    a_ctrlupd_max :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        ctrlupd_ack_q <= {1'b0, (regs_dfi_tctrlupd_max == '0) ? UPD_CNT_W'(1) : regs_dfi_tctrlupd_max})
    else $error("ctrlupd_ack of channel %0d held longer than TCTRLUPD_MAX", ch);

    // During a handshake only the training-write window lets lane operations through
    a_window_closed_in_handshake :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        dfi_eng_hs_busy |-> dfi_drv_win_open[ch] == dfi_drv_train_open)
    else $error("window of channel %0d open during a handshake", ch);
  end

  // DRIFT TRACKING
  // The tracker registers its request from an enable and the DFI unit registers it again.
  logic [1:0] track_en_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      track_en_q <= '0;
    end else begin
      track_en_q <= {track_en_q[0], track_en || gate_track_en};
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_track
    a_phyupd_needs_track_en :
    assert property (@(posedge clk) disable iff (!rst_n_sync) dfi_phyupd_req[ch] |-> track_en_q[1])
    else $error("phyupd_req of channel %0d high without TRACK_EN or GATE_TRACK_EN", ch);
  end

  // Lane operations
  logic signed [3:0] delta_step;

  assign delta_step = signed'(eng_drv_delta.step);

  a_delta_in_window :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      eng_drv_delta.valid |-> eng_drv_delta.ch < NUM_CH && dfi_drv_win_open[eng_drv_delta.ch])
  else $error("lane operation on channel %0d outside its window", eng_drv_delta.ch);

  // Only gate steps of re-centred channels land during a handshake
  a_delta_in_handshake_gate :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      eng_drv_delta.valid && dfi_eng_hs_busy |-> eng_drv_delta.gate && dfi_drv_train_open)
  else $error("write step on channel %0d during a handshake", eng_drv_delta.ch);

  // A gate step of a job lands only while its channel has no command on offer
  // in that cycle or the next and owes no response in that cycle or the one
  // before. The count covers the running job only, so a late beat of an
  // earlier job can only weaken the check.
  logic [NUM_CH-1:0][3:0] job_owed_q;
  logic [NUM_CH-1:0]      job_owed_before_q;
  logic                   job_step_q;
  logic [  CH_W-1:0]      job_step_ch_q;
  logic                   job_step;

  assign job_step = eng_drv_delta.valid && eng_drv_delta.gate && dfi_eng_hs_busy;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      job_owed_q        <= '0;
      job_owed_before_q <= '0;
      job_step_q        <= 1'b0;
      job_step_ch_q     <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        logic [3:0] owed;
        owed = job_owed_q[ch];
        if (cmd_rsp_valid && cmd_rsp_last && cmd_rsp_ch == CH_W'(ch) && owed != '0) begin
          owed = owed - 1'b1;
        end
        if (cmd_req_valid && cmd_req_ready && cmd_req_ch == CH_W'(ch) &&
            cmd_req_op inside {4'(CMD_MRR), 4'(CMD_FIFO_RD), 4'(CMD_RDQ_CAL), 4'(CMD_CBT_PAT),
                               4'(CMD_WL_PULSE), 4'(CMD_GATE_PROBE)}) begin
          owed = owed + 1'b1;
        end
        job_owed_q[ch]        <= dfi_drv_train_open ? owed : '0;
        job_owed_before_q[ch] <= (job_owed_q[ch] != '0);
      end
      job_step_q    <= job_step;
      job_step_ch_q <= eng_drv_delta.ch;
    end
  end

  a_job_gate_step_quiet :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      job_step |-> job_owed_q[eng_drv_delta.ch] == '0 && !job_owed_before_q[eng_drv_delta.ch] &&
      !(cmd_req_valid && cmd_req_ch == eng_drv_delta.ch))
  else
    $error(
        "gate step of channel %0d during the job while a command or response of it is out",
        eng_drv_delta.ch
    );

  a_job_gate_step_no_offer_next :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      job_step_q |-> !(cmd_req_valid && cmd_req_ch == job_step_ch_q))
  else
    $error(
        "command of channel %0d offered the cycle after its gate step during the job", job_step_ch_q
    );

  a_delta_step_range :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      eng_drv_delta.valid |-> delta_step != 0 && delta_step >= -4 && delta_step <= 4 &&
      (!eng_drv_delta.gate || delta_step == 1 || delta_step == -1))
  else $error("lane operation with step %0d (gate %0b)", delta_step, eng_drv_delta.gate);

  // Outside a handshake the only commands are oscillator reads, each first
  // offered while its channel's window is open.
  logic cmd_held_q;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      cmd_held_q <= 1'b0;
    end else begin
      cmd_held_q <= cmd_req_valid && !cmd_req_ready;
    end
  end

  a_tracking_command_in_window :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid && !cmd_held_q && !dfi_eng_hs_busy && dfi_init_complete |->
      dfi_drv_win_open[cmd_req_ch])
  else
    $error("command of channel %0d first offered outside a handshake and its window",
           $sampled(cmd_req_ch));

  // Every time-out is reported once
  logic [NUM_CH-1:0] timeout_seen;
  logic [$clog2(NUM_CH+1):0] timeout_owed_q;
  logic [$clog2(NUM_CH+1):0] timeout_owed_d;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_timeout
    logic kept_q;  // request high, still wanted and allowed, not acknowledged

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        kept_q <= 1'b0;
      end else begin
        kept_q <= dfi_phyupd_req[ch] && !dfi_phyupd_ack[ch] && eng_dfi_phyupd_req[ch] &&
            !dfi_init_start && !dfi_eng_hs_busy && !safe_fault && active_valid;
      end
    end

    assign timeout_seen[ch] = kept_q && !dfi_phyupd_req[ch];
  end

  always_comb begin
    timeout_owed_d = timeout_owed_q;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      timeout_owed_d = timeout_owed_d + ($bits(timeout_owed_d))'(timeout_seen[ch]);
    end
    timeout_owed_d = timeout_owed_d - ($bits(timeout_owed_d))'(dfi_regs_phyupd_timeout);
  end

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      timeout_owed_q <= '0;
    end else begin
      timeout_owed_q <= timeout_owed_d;
    end
  end

  a_timeout_reported_once :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      !dfi_regs_phyupd_timeout || (timeout_owed_q != '0) || (timeout_seen != '0))
  else $error("phyupd time-out reported without a withdrawn request");

  a_timeout_reported_soon :
  assert property (@(posedge clk) disable iff (!rst_n_sync) timeout_owed_q <= ($bits(
      timeout_owed_q
  ))'(NUM_CH))
  else $error("%0d phyupd time-outs not reported", timeout_owed_q);

  // TRIM CHANGES
  logic [NUM_CH-1:0][TRIM_LAG-1:0] allowed_history_q;
  logic [NUM_CH-1:0]               allowed_now;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_trim
    logic [$bits(
trim_ca_dly[ch]
    ) + $bits(
trim_wl_dqs[ch]
    ) + $bits(
trim_gate[ch]
    ) +
           $bits(
trim_rd_vref[ch]
    ) + $bits(
trim_rd_dq[ch]
    ) + $bits(
trim_wr_dq[ch]
    ) - 1:0] trims;

    assign trims = {
      trim_ca_dly[ch],
      trim_wl_dqs[ch],
      trim_gate[ch],
      trim_rd_vref[ch],
      trim_rd_dq[ch],
      trim_wr_dq[ch]
    };

    // window taken from the DFI ports, not from the unit's own grant
    assign allowed_now[ch] = (dfi_phyupd_req[ch] && dfi_phyupd_ack[ch]) ||
        (dfi_ctrlupd_req[ch] && dfi_ctrlupd_ack[ch]) || dfi_eng_hs_busy || dfi_drv_train_open ||
        safe_drv_load_dflt;

    // The previous value is kept in a flop of its own, because $stable on a
    // slice inside this generate loop compared the wrong channel in Verilator.
    logic [$bits(trims)-1:0] trims_q;
    logic                    trims_known_q;

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        allowed_history_q[ch] <= '0;
        trims_q               <= '0;
        trims_known_q         <= 1'b0;
      end else begin
        allowed_history_q[ch] <= {allowed_history_q[ch][TRIM_LAG-2:0], allowed_now[ch]};
        trims_q               <= trims;
        trims_known_q         <= 1'b1;
      end
    end

    a_trim_change_allowed :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        trims_known_q && (trims != trims_q) |-> allowed_now[ch] || (allowed_history_q[ch] != '0))
    else $error("trims of channel %0d changed outside a window, handshake or safe-state load", ch);
  end

endmodule

bind mrw_top mrw_dfi_chk #(
    .NUM_CH      (NUM_CH),
    .LANES_PER_CH(LANES_PER_CH),
    .NUM_FSP     (NUM_FSP)
) u_dfi_chk (
    .clk                    (clk),
    .rst_n_sync             (rst_n_sync),
    .dfi_init_start         (dfi_init_start),
    .dfi_init_complete      (dfi_init_complete),
    .dfi_phyupd_req         (dfi_phyupd_req),
    .dfi_phyupd_type        (dfi_phyupd_type),
    .dfi_phyupd_ack         (dfi_phyupd_ack),
    .dfi_ctrlupd_req        (dfi_ctrlupd_req),
    .dfi_ctrlupd_ack        (dfi_ctrlupd_ack),
    .eng_dfi_phyupd_req     (eng_dfi_phyupd_req),
    .eng_dfi_step_pending   (eng_dfi_step_pending),
    .dfi_eng_hs_busy        (dfi_eng_hs_busy),
    .dfi_drv_train_open     (dfi_drv_train_open),
    .dfi_drv_win_open       (dfi_drv_win_open),
    .dfi_drv_load_bulk      (dfi_drv_load_bulk),
    .drv_dfi_mirror_idle    (drv_dfi_mirror_idle),
    .dfi_rec_start          (dfi_rec_start),
    .rec_dfi_done           (rec_dfi_done),
    .eng_regs_mrt_rd_valid  (eng_regs_mrt_rd_valid),
    .rec_regs_mrt_rd_valid  (rec_regs_mrt_rd_valid),
    .dfi_regs_phyupd_timeout(dfi_regs_phyupd_timeout),
    .regs_dfi_tphyupd_resp  (regs_dfi_tphyupd_resp),
    .regs_dfi_tctrlupd_max  (regs_dfi_tctrlupd_max),
    .regs_dfi_sp_valid      (regs_dfi_sp_valid),
    .dfi_regs_active_fsp    (dfi_regs_active_fsp),
    .safe_fault             (safe_fault),
    .safe_drv_load_dflt     (safe_drv_load_dflt),
    .track_en               (regs_eng_cfg.track_en),
    .gate_track_en          (regs_eng_cfg.gate_track_en),
    .eng_drv_delta          (eng_drv_delta),
    .cmd_req_valid          (cmd_req_valid),
    .cmd_req_ready          (cmd_req_ready),
    .cmd_req_ch             (cmd_req_ch),
    .cmd_req_op             (cmd_req_op),
    .cmd_rsp_valid          (cmd_rsp_valid),
    .cmd_rsp_ch             (cmd_rsp_ch),
    .cmd_rsp_last           (cmd_rsp_last),
    .trim_ca_dly            (trim_ca_dly),
    .trim_wl_dqs            (trim_wl_dqs),
    .trim_gate              (trim_gate),
    .trim_rd_vref           (trim_rd_vref),
    .trim_rd_dq             (trim_rd_dq),
    .trim_wr_dq             (trim_wr_dq)
);
