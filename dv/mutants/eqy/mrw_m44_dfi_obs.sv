// DFI unit with its job status seen as the register file takes it, with the job-end pulse.
module mrw_m44_dfi_obs
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH    = 2,
    parameter  int unsigned NUM_FSP   = 4,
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
    output logic                        obs_train_err,  // IRQ_STATUS.TRAIN_ERR set
    output logic                        obs_timeout,  // TRAIN_STATUS timeout written as 1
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

  job_status_e dfi_regs_job_status;

  mrw_dfi_ctrl #(
      .NUM_CH (NUM_CH),
      .NUM_FSP(NUM_FSP)
  ) u_dfi_ctrl (
      .*
  );

  // The two uses of the job status in mrw_apb_regs
  assign obs_train_err = dfi_regs_job_end && (dfi_regs_job_status != JOB_OK);
  assign obs_timeout   = dfi_regs_job_end && (dfi_regs_job_status == JOB_TIMEOUT);

endmodule
