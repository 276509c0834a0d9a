// DFI init and frequency-change handshake, job selection and update windows.
module mrw_dfi_ctrl
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH = 2,
    parameter int unsigned NUM_FSP = 4,
    localparam int unsigned UPD_CNT_W = 12
) (
    input logic clk,
    input logic rst_n,

    // DFI
    input  logic                       dfi_init_start,
    input  logic [DFI_FREQ_W-1:0]      dfi_frequency,
    output logic                       dfi_init_complete,
    output logic [    NUM_CH-1:0]      dfi_phyupd_req,
    output logic [    NUM_CH-1:0][1:0] dfi_phyupd_type,
    input  logic [    NUM_CH-1:0]      dfi_phyupd_ack,
    input  logic [    NUM_CH-1:0]      dfi_ctrlupd_req,
    output logic [    NUM_CH-1:0]      dfi_ctrlupd_ack,

    // ENGINE
    output logic                        dfi_eng_job_start,
    output job_e                        dfi_eng_job,
    output logic                        dfi_eng_hs_busy,
    output logic        [   NUM_CH-1:0] dfi_eng_win_grant,
    input  logic        [   NUM_CH-1:0] eng_dfi_phyupd_req,
    input  logic        [   NUM_CH-1:0] eng_dfi_step_pending,
    input  logic                        eng_dfi_job_done,
    input  job_status_e                 eng_dfi_job_status,
    input  logic        [     CH_W-1:0] eng_dfi_timeout_ch,
    input  logic        [NUM_STEPS-1:0] eng_dfi_step_err,
    input  logic        [UPD_CNT_W-1:0] regs_dfi_tphyupd_resp,
    input  logic        [UPD_CNT_W-1:0] regs_dfi_tctrlupd_max,

    // TRIM DRIVER
    output logic [ FSP_W-1:0] dfi_drv_active_fsp,
    output logic              dfi_drv_train_open,
    output logic [NUM_CH-1:0] dfi_drv_win_open,
    output logic              dfi_drv_load_dflt,
    output logic              dfi_drv_load_bulk,
    output logic [NUM_CH-1:0] dfi_drv_load_ch_mask,
    input  logic              drv_dfi_load_done,
    output logic              dfi_drv_mirror_all,
    input  logic              drv_dfi_mirror_idle,

    // RECOVERY
    output logic            dfi_rec_start,
    input  logic            rec_dfi_done,
    input  logic            rec_dfi_timeout,
    input  logic [CH_W-1:0] rec_dfi_timeout_ch,

    // TRIM STORE
    input logic store_init_done,

    // REGISTERS
    input  logic        [  NUM_FSP-1:0] regs_dfi_sp_valid,
    output logic        [    FSP_W-1:0] dfi_regs_active_fsp,
    output logic                        dfi_regs_hs_busy,
    output logic        [    FSP_W-1:0] dfi_regs_hs_fsp,
    output logic                        dfi_regs_hs_fsp_valid,
    output logic                        dfi_regs_training,
    output logic                        dfi_regs_complete,
    output logic                        dfi_regs_job_end,
    output job_status_e                 dfi_regs_job_status,
    output logic        [NUM_STEPS-1:0] dfi_regs_step_err,
    output logic        [     CH_W-1:0] dfi_regs_timeout_ch,
    output logic                        dfi_regs_freq_err,
    output logic                        dfi_regs_phyupd_timeout,
    output logic        [  NUM_FSP-1:0] dfi_regs_valid_set,
    output logic        [  NUM_FSP-1:0] dfi_regs_valid_clr,

    // SAFE STATE
    input  logic             safe_fault,
    output logic [FSP_W-1:0] dfi_safe_active_fsp
);

  localparam int unsigned WAIT_W = 2;
  localparam logic [WAIT_W-1:0] SETTLE_WAIT = 2'd1;  // decide in the second cycle
  localparam logic [WAIT_W-1:0] MIRROR_WAIT = 2'd2;  // idle may lag the pulse by two cycles

  typedef enum logic [3:0] {
    HS_BOOT         = 4'd0,   // no handshake yet, complete low
    HS_SWEEP        = 4'd1,   // first init waits for the init sweep
    HS_IDLE         = 4'd2,   // complete high
    HS_WAIT_FALL    = 4'd3,   // frequency change, complete low, start still high
    HS_SELECT       = 4'd4,
    HS_DRAIN        = 4'd5,
    HS_SETTLE       = 4'd6,
    HS_LOAD_DFLT    = 4'd7,
    HS_LOAD_BULK    = 4'd8,
    HS_JOB          = 4'd9,
    HS_MIRROR       = 4'd10,
    HS_LOAD_TIMEOUT = 4'd11,
    HS_FINISH       = 4'd12,
    HS_RECOVER      = 4'd13
  } hs_state_e;

  // HANDSHAKE REGISTERS
  hs_state_e                    hs_state_q;
  hs_state_e                    hs_state_d;
  logic        [DFI_FREQ_W-1:0] hs_target_q;
  logic        [DFI_FREQ_W-1:0] hs_target_d;
  logic        [     FSP_W-1:0] active_fsp_q;
  logic        [     FSP_W-1:0] active_fsp_d;
  logic                         complete_q;
  logic                         complete_d;
  logic                         first_done_q;  // first init has completed
  logic                         first_done_d;
  logic                         start_low_seen_q;
  logic                         start_low_seen_d;
  logic        [    WAIT_W-1:0] wait_q;
  logic        [    WAIT_W-1:0] wait_d;
  job_e                         job_q;
  job_e                         job_d;
  logic                         fault_path_q;  // job chosen with the fault latched
  logic                         fault_path_d;
  logic                         train_open_q;
  logic                         train_open_d;
  logic                         recover_q;  // job ended by the safe state or a step limit
  logic                         recover_d;
  logic                         recovered_q;  // recovery MRWs sent in this handshake
  logic                         recovered_d;
  logic                         job_reported_q;  // dfi_regs_job_end pulsed in this handshake
  logic                         job_reported_d;
  logic                         bulk_open_q;  // bulk stream not yet ended
  logic                         bulk_open_d;
  logic                         bulk_cut_q;  // that stream was cut by an abort
  logic                         bulk_cut_d;
  logic                         bulk_late_q;  // a cut stream ran without the freeze
  logic                         bulk_late_d;

  // HANDSHAKE PULSES
  logic                         job_start_q;
  logic                         job_start_d;
  logic                         rec_start_q;
  logic                         rec_start_d;
  logic                         load_dflt_q;
  logic                         load_dflt_d;
  logic                         load_bulk_q;
  logic                         load_bulk_d;
  logic        [    NUM_CH-1:0] load_ch_mask_q;
  logic        [    NUM_CH-1:0] load_ch_mask_d;
  logic                         mirror_all_q;
  logic                         mirror_all_d;
  logic                         job_end_q;
  logic                         job_end_d;
  job_status_e                  job_status_q;
  job_status_e                  job_status_d;
  logic        [ NUM_STEPS-1:0] step_err_q;
  logic        [ NUM_STEPS-1:0] step_err_d;
  logic        [      CH_W-1:0] timeout_ch_q;
  logic        [      CH_W-1:0] timeout_ch_d;
  logic                         freq_err_q;
  logic                         freq_err_d;
  logic        [   NUM_FSP-1:0] valid_set_q;
  logic        [   NUM_FSP-1:0] valid_set_d;
  logic        [   NUM_FSP-1:0] valid_clr_q;
  logic        [   NUM_FSP-1:0] valid_clr_d;

  // SET-POINT LOOKUPS
  logic        [   MAX_FSP-1:0] sp_valid_wide;
  logic        [   NUM_FSP-1:0] target_onehot;
  logic        [    NUM_CH-1:0] timeout_ch_onehot;
  logic        [    NUM_CH-1:0] all_channels;
  logic                         target_in_range;
  logic                         target_valid;
  logic                         active_valid;
  logic                         hs_busy;
  logic                         job_abort;
  logic                         recover_wanted;

  assign sp_valid_wide     = MAX_FSP'(regs_dfi_sp_valid);
  assign target_onehot     = NUM_FSP'(1) << hs_target_q[FSP_W-1:0];
  assign timeout_ch_onehot = NUM_CH'(1) << eng_dfi_timeout_ch;
  assign all_channels      = '1;
  assign target_in_range   = hs_target_q < DFI_FREQ_W'(NUM_FSP);
  assign target_valid      = sp_valid_wide[hs_target_q[FSP_W-1:0]];
  assign active_valid      = sp_valid_wide[active_fsp_q];
  assign hs_busy           = (hs_state_q != HS_BOOT) && (hs_state_q != HS_IDLE);

  // A fault latched at any point of an in-range handshake asks for recovery.
  assign recover_wanted    = (recover_q || (safe_fault && target_in_range)) && !recovered_q;

  // A fault that was latched when the job was chosen is not an abort.
  always_comb begin
    job_abort = 1'b0;
    if (safe_fault && !fault_path_q) begin
      unique case (hs_state_q)
        HS_LOAD_DFLT, HS_LOAD_BULK, HS_JOB, HS_MIRROR, HS_LOAD_TIMEOUT: job_abort = 1'b1;
        default: job_abort = 1'b0;
      endcase
    end
  end

  // HANDSHAKE NEXT STATE
  always_comb begin
    hs_state_d       = hs_state_q;
    hs_target_d      = hs_target_q;
    active_fsp_d     = active_fsp_q;
    complete_d       = complete_q;
    first_done_d     = first_done_q;
    start_low_seen_d = start_low_seen_q || !dfi_init_start;
    wait_d           = (wait_q != '0) ? wait_q - WAIT_W'(1) : wait_q;
    job_d            = job_q;
    fault_path_d     = fault_path_q;
    train_open_d     = 1'b0;
    recover_d        = recover_q;
    recovered_d      = recovered_q;
    job_reported_d   = job_reported_q;
    bulk_open_d      = bulk_open_q && !drv_dfi_load_done;
    bulk_cut_d       = bulk_cut_q;
    bulk_late_d      = bulk_late_q || (bulk_cut_q && bulk_open_q && !safe_fault);

    job_start_d      = 1'b0;
    rec_start_d      = 1'b0;
    load_dflt_d      = 1'b0;
    load_bulk_d      = 1'b0;
    load_ch_mask_d   = load_ch_mask_q;
    mirror_all_d     = 1'b0;
    job_end_d        = 1'b0;
    job_status_d     = job_status_q;
    step_err_d       = step_err_q;
    timeout_ch_d     = timeout_ch_q;
    freq_err_d       = 1'b0;
    valid_set_d      = '0;
    valid_clr_d      = '0;

    unique case (hs_state_q)
      HS_BOOT: begin
        if (dfi_init_start) begin
          hs_target_d      = dfi_frequency;
          start_low_seen_d = 1'b0;
          hs_state_d       = HS_SWEEP;
        end
      end

      HS_SWEEP: begin
        if (store_init_done) begin
          hs_state_d = HS_SELECT;
        end
      end

      HS_IDLE: begin
        if (dfi_init_start && start_low_seen_q) begin
          hs_target_d      = dfi_frequency;
          start_low_seen_d = 1'b0;
          complete_d       = 1'b0;
          hs_state_d       = HS_WAIT_FALL;
        end
      end

      HS_WAIT_FALL: begin
        if (!dfi_init_start) begin
          hs_state_d = HS_SELECT;
        end
      end

      HS_SELECT: begin
        recover_d      = 1'b0;
        recovered_d    = 1'b0;
        job_reported_d = 1'b0;
        if (!target_in_range) begin
          freq_err_d = 1'b1;
          hs_state_d = HS_FINISH;
        end else begin
          hs_state_d = HS_DRAIN;
        end
      end

      // A bulk stream cut short by an earlier abort must end first.
      HS_DRAIN: begin
        if (drv_dfi_mirror_idle && !bulk_open_q) begin
          active_fsp_d = hs_target_q[FSP_W-1:0];
          wait_d       = SETTLE_WAIT;
          hs_state_d   = HS_SETTLE;
        end
      end

      // Registers follow the new set point two cycles after the change.
      HS_SETTLE: begin
        if (wait_q == '0) begin
          load_ch_mask_d = all_channels;
          if (safe_fault) begin
            fault_path_d = 1'b1;
            recover_d    = 1'b1;
            job_d        = JOB_NONE;
            load_dflt_d  = 1'b1;
            hs_state_d   = HS_LOAD_DFLT;
          end else if (target_valid) begin
            fault_path_d = 1'b0;
            job_d        = JOB_RESTORE;
            load_bulk_d  = 1'b1;
            bulk_open_d  = 1'b1;
            bulk_cut_d   = 1'b0;
            bulk_late_d  = 1'b0;
            hs_state_d   = HS_LOAD_BULK;
          end else begin
            fault_path_d = 1'b0;
            job_d        = JOB_TRAIN;
            load_dflt_d  = 1'b1;
            hs_state_d   = HS_LOAD_DFLT;
          end
        end
      end

      HS_LOAD_DFLT: begin
        if (job_abort) begin
          recover_d  = 1'b1;
          hs_state_d = HS_FINISH;
        end else if (drv_dfi_load_done) begin
          if (job_q == JOB_TRAIN) begin
            job_start_d  = 1'b1;
            train_open_d = 1'b1;
            hs_state_d   = HS_JOB;
          end else begin
            hs_state_d = HS_FINISH;
          end
        end
      end

      // The driver drops bulk words while frozen, so the safe-state load alone
      // leaves the defaults. The stream itself runs on and is waited for in FINISH.
      HS_LOAD_BULK: begin
        if (job_abort) begin
          recover_d  = 1'b1;
          bulk_cut_d = 1'b1;
          hs_state_d = HS_FINISH;
        end else if (drv_dfi_load_done) begin
          job_start_d = 1'b1;
          hs_state_d  = HS_JOB;
        end
      end

      HS_JOB: begin
        train_open_d = (job_q == JOB_TRAIN) || (job_q == JOB_RESTORE);
        if (job_abort) begin
          train_open_d = 1'b0;
          recover_d    = 1'b1;
          hs_state_d   = HS_FINISH;
        end else if (eng_dfi_job_done) begin
          train_open_d = 1'b0;
          // A restore stopped by a step limit ends as a stopped training does.
          if ((job_q == JOB_TRAIN) || (eng_dfi_job_status == JOB_TIMEOUT)) begin
            job_end_d      = 1'b1;
            job_reported_d = 1'b1;
            job_status_d   = eng_dfi_job_status;
            step_err_d     = eng_dfi_step_err;
            timeout_ch_d   = eng_dfi_timeout_ch;
          end
          if (eng_dfi_job_status == JOB_TIMEOUT) begin
            recover_d      = 1'b1;
            load_ch_mask_d = timeout_ch_onehot;
            load_dflt_d    = 1'b1;
            hs_state_d     = HS_LOAD_TIMEOUT;
          end else if (job_q == JOB_TRAIN) begin
            mirror_all_d = 1'b1;
            wait_d       = MIRROR_WAIT;
            hs_state_d   = HS_MIRROR;
          end else begin
            hs_state_d = HS_FINISH;
          end
        end
      end

      HS_MIRROR: begin
        if (job_abort) begin
          recover_d  = 1'b1;
          hs_state_d = HS_FINISH;
        end else if (wait_q == '0 && drv_dfi_mirror_idle) begin
          valid_set_d = target_onehot;
          hs_state_d  = HS_FINISH;
        end
      end

      HS_LOAD_TIMEOUT: begin
        if (job_abort) begin
          recover_d  = 1'b1;
          hs_state_d = HS_FINISH;
        end else if (drv_dfi_load_done) begin
          valid_clr_d = target_onehot;
          hs_state_d  = HS_FINISH;
        end
      end

      // A fault cleared before the end of a cut bulk stream lets its late words
      // land, so the defaults are loaded once more in that case only.
      HS_FINISH: begin
        if (bulk_open_q) begin
          hs_state_d = HS_FINISH;
        end else if (bulk_late_q) begin
          bulk_cut_d     = 1'b0;
          bulk_late_d    = 1'b0;
          fault_path_d   = 1'b1;
          job_d          = JOB_NONE;
          load_ch_mask_d = all_channels;
          load_dflt_d    = 1'b1;
          hs_state_d     = HS_LOAD_DFLT;
        end else if (recover_wanted) begin
          rec_start_d = 1'b1;
          hs_state_d  = HS_RECOVER;
        end else if (!first_done_q || !dfi_init_start) begin
          complete_d   = 1'b1;
          first_done_d = 1'b1;
          fault_path_d = 1'b0;
          bulk_cut_d   = 1'b0;
          bulk_late_d  = 1'b0;
          job_d        = JOB_NONE;
          hs_state_d   = HS_IDLE;
        end
      end

      // A timeout here is reported as a job timeout unless the job already was.
      HS_RECOVER: begin
        if (rec_dfi_done) begin
          recovered_d = 1'b1;
          if (rec_dfi_timeout && !job_reported_q) begin
            job_end_d      = 1'b1;
            job_reported_d = 1'b1;
            job_status_d   = JOB_TIMEOUT;
            step_err_d     = '0;
            timeout_ch_d   = rec_dfi_timeout_ch;
          end
          hs_state_d = HS_FINISH;
        end
      end

      default: hs_state_d = HS_BOOT;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_state_q       <= HS_BOOT;
      hs_target_q      <= '0;
      active_fsp_q     <= '0;
      complete_q       <= 1'b0;
      first_done_q     <= 1'b0;
      start_low_seen_q <= 1'b0;
      wait_q           <= '0;
      job_q            <= JOB_NONE;
      fault_path_q     <= 1'b0;
      train_open_q     <= 1'b0;
      recover_q        <= 1'b0;
      recovered_q      <= 1'b0;
      job_reported_q   <= 1'b0;
      bulk_open_q      <= 1'b0;
      bulk_cut_q       <= 1'b0;
      bulk_late_q      <= 1'b0;
      job_start_q      <= 1'b0;
      rec_start_q      <= 1'b0;
      load_dflt_q      <= 1'b0;
      load_bulk_q      <= 1'b0;
      load_ch_mask_q   <= '0;
      mirror_all_q     <= 1'b0;
      job_end_q        <= 1'b0;
      job_status_q     <= JOB_OK;
      step_err_q       <= '0;
      timeout_ch_q     <= '0;
      freq_err_q       <= 1'b0;
      valid_set_q      <= '0;
      valid_clr_q      <= '0;
    end else begin
      hs_state_q       <= hs_state_d;
      hs_target_q      <= hs_target_d;
      active_fsp_q     <= active_fsp_d;
      complete_q       <= complete_d;
      first_done_q     <= first_done_d;
      start_low_seen_q <= start_low_seen_d;
      wait_q           <= wait_d;
      job_q            <= job_d;
      fault_path_q     <= fault_path_d;
      train_open_q     <= train_open_d;
      recover_q        <= recover_d;
      recovered_q      <= recovered_d;
      job_reported_q   <= job_reported_d;
      bulk_open_q      <= bulk_open_d;
      bulk_cut_q       <= bulk_cut_d;
      bulk_late_q      <= bulk_late_d;
      job_start_q      <= job_start_d;
      rec_start_q      <= rec_start_d;
      load_dflt_q      <= load_dflt_d;
      load_bulk_q      <= load_bulk_d;
      load_ch_mask_q   <= load_ch_mask_d;
      mirror_all_q     <= mirror_all_d;
      job_end_q        <= job_end_d;
      job_status_q     <= job_status_d;
      step_err_q       <= step_err_d;
      timeout_ch_q     <= timeout_ch_d;
      freq_err_q       <= freq_err_d;
      valid_set_q      <= valid_set_d;
      valid_clr_q      <= valid_clr_d;
    end
  end

  // UPDATE WINDOWS
  logic                             window_allowed;
  logic [NUM_CH-1:0]                phyupd_req_q;
  logic [NUM_CH-1:0]                phyupd_req_d;
  logic [NUM_CH-1:0]                phyupd_blocked_q;  // timed out, waits for the request to drop
  logic [NUM_CH-1:0]                phyupd_blocked_d;
  logic [NUM_CH-1:0][UPD_CNT_W-1:0] phyupd_count_q;
  logic [NUM_CH-1:0][UPD_CNT_W-1:0] phyupd_count_d;
  logic [NUM_CH-1:0]                phyupd_expired;
  logic [NUM_CH-1:0]                phyupd_unreported_q;  // timed out, not yet pulsed
  logic [NUM_CH-1:0]                phyupd_unreported_d;
  logic                             phyupd_timeout_q;
  logic                             phyupd_timeout_d;
  logic [NUM_CH-1:0]                ctrlupd_ack_q;
  logic [NUM_CH-1:0]                ctrlupd_ack_d;
  logic [NUM_CH-1:0]                ctrlupd_used_q;  // window taken, waits for the request to drop
  logic [NUM_CH-1:0]                ctrlupd_used_d;
  logic [NUM_CH-1:0][UPD_CNT_W-1:0] ctrlupd_count_q;
  logic [NUM_CH-1:0][UPD_CNT_W-1:0] ctrlupd_count_d;
  logic [NUM_CH-1:0]                ctrlupd_expired;

  // A start seen in this cycle closes the window from the next one.
  assign window_allowed = (hs_state_q == HS_IDLE) && !dfi_init_start && !safe_fault && active_valid;

  always_comb begin
    phyupd_req_d        = phyupd_req_q;
    phyupd_blocked_d    = phyupd_blocked_q;
    phyupd_count_d      = phyupd_count_q;
    phyupd_unreported_d = phyupd_unreported_q;
    ctrlupd_ack_d       = ctrlupd_ack_q;
    ctrlupd_used_d      = ctrlupd_used_q;
    ctrlupd_count_d     = ctrlupd_count_q;

    for (int ch = 0; ch < NUM_CH; ch++) begin
      phyupd_expired[ch]  = ({1'b0, phyupd_count_q[ch]} + 13'd1) >= {1'b0, regs_dfi_tphyupd_resp};
      ctrlupd_expired[ch] = ({1'b0, ctrlupd_count_q[ch]} + 13'd1) >= {1'b0, regs_dfi_tctrlupd_max};

      // phyupd, raised by the tracker
      if (!phyupd_req_q[ch]) begin
        phyupd_count_d[ch] = '0;
        if (!eng_dfi_phyupd_req[ch]) begin
          phyupd_blocked_d[ch] = 1'b0;
        end
        if (eng_dfi_phyupd_req[ch] && window_allowed && !phyupd_blocked_q[ch]) begin
          phyupd_req_d[ch] = 1'b1;
        end
      end else if (!window_allowed || !eng_dfi_phyupd_req[ch]) begin
        phyupd_req_d[ch] = 1'b0;
      end else if (dfi_phyupd_ack[ch]) begin
        phyupd_count_d[ch] = '0;
      end else if (phyupd_expired[ch]) begin
        phyupd_req_d[ch]        = 1'b0;
        phyupd_blocked_d[ch]    = 1'b1;
        phyupd_unreported_d[ch] = 1'b1;
      end else begin
        phyupd_count_d[ch] = phyupd_count_q[ch] + UPD_CNT_W'(1);
      end

      // ctrlupd, offered by the controller
      if (!ctrlupd_ack_q[ch]) begin
        ctrlupd_count_d[ch] = '0;
        if (!dfi_ctrlupd_req[ch]) begin
          ctrlupd_used_d[ch] = 1'b0;
        end
        if (dfi_ctrlupd_req[ch] && eng_dfi_step_pending[ch] && window_allowed &&
            !ctrlupd_used_q[ch]) begin
          ctrlupd_ack_d[ch] = 1'b1;
        end
      end else if (!dfi_ctrlupd_req[ch] || !eng_dfi_step_pending[ch] || !window_allowed ||
                   ctrlupd_expired[ch]) begin
        ctrlupd_ack_d[ch]  = 1'b0;
        ctrlupd_used_d[ch] = 1'b1;
      end else begin
        ctrlupd_count_d[ch] = ctrlupd_count_q[ch] + UPD_CNT_W'(1);
      end
    end

    // One time-out is reported a cycle, lowest channel first, so each one counts.
    phyupd_timeout_d = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (phyupd_unreported_d[ch] && !phyupd_timeout_d) begin
        phyupd_unreported_d[ch] = 1'b0;
        phyupd_timeout_d        = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phyupd_req_q        <= '0;
      phyupd_blocked_q    <= '0;
      phyupd_count_q      <= '0;
      phyupd_unreported_q <= '0;
      phyupd_timeout_q    <= 1'b0;
      ctrlupd_ack_q       <= '0;
      ctrlupd_used_q      <= '0;
      ctrlupd_count_q     <= '0;
    end else begin
      phyupd_req_q        <= phyupd_req_d;
      phyupd_blocked_q    <= phyupd_blocked_d;
      phyupd_count_q      <= phyupd_count_d;
      phyupd_unreported_q <= phyupd_unreported_d;
      phyupd_timeout_q    <= phyupd_timeout_d;
      ctrlupd_ack_q       <= ctrlupd_ack_d;
      ctrlupd_used_q      <= ctrlupd_used_d;
      ctrlupd_count_q     <= ctrlupd_count_d;
    end
  end

  // OUTPUTS
  logic [NUM_CH-1:0] window_open;
  logic [NUM_CH-1:0] delta_open;

  // Training owns the trims during a job, so the gate steps that the closing
  // pass hands to the tracker land without a window.
  assign window_open = (phyupd_req_q & dfi_phyupd_ack) | (dfi_ctrlupd_req & ctrlupd_ack_q);
  assign delta_open = window_open | {NUM_CH{train_open_q}};

  assign dfi_init_complete = complete_q;
  assign dfi_phyupd_req = phyupd_req_q;
  assign dfi_phyupd_type = '0;
  // The acknowledge stays high in the cycle its request is first seen low, and
  // the window closes at once because it needs both.
  assign dfi_ctrlupd_ack = ctrlupd_ack_q;

  assign dfi_eng_job_start = job_start_q;
  assign dfi_rec_start = rec_start_q;
  assign dfi_eng_job = job_q;
  assign dfi_eng_hs_busy = hs_busy;
  assign dfi_eng_win_grant = delta_open;

  assign dfi_drv_active_fsp = active_fsp_q;
  assign dfi_drv_train_open = train_open_q;
  assign dfi_drv_win_open = delta_open;
  assign dfi_drv_load_dflt = load_dflt_q;
  assign dfi_drv_load_bulk = load_bulk_q;
  assign dfi_drv_load_ch_mask = load_ch_mask_q;
  assign dfi_drv_mirror_all = mirror_all_q;

  assign dfi_regs_active_fsp = active_fsp_q;
  assign dfi_regs_hs_busy = hs_busy;
  assign dfi_regs_hs_fsp = hs_target_q[FSP_W-1:0];
  // An out-of-range index trains and loads nothing, so it names no set point.
  assign dfi_regs_hs_fsp_valid = hs_busy && target_in_range;
  assign dfi_regs_training = train_open_q && (job_q == JOB_TRAIN);
  assign dfi_regs_complete = complete_q;
  assign dfi_regs_job_end = job_end_q;
  assign dfi_regs_job_status = job_status_q;
  assign dfi_regs_step_err = step_err_q;
  assign dfi_regs_timeout_ch = timeout_ch_q;
  assign dfi_regs_freq_err = freq_err_q;
  assign dfi_regs_phyupd_timeout = phyupd_timeout_q;
  assign dfi_regs_valid_set = valid_set_q;
  assign dfi_regs_valid_clr = valid_clr_q;

  assign dfi_safe_active_fsp = active_fsp_q;

endmodule
