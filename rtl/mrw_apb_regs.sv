// APB4 register file with the MR table, the default table and the trim-window access paths.
module mrw_apb_regs
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    parameter  int unsigned TAPS_PER_UI  = 64,
    parameter  int unsigned NUM_FSP      = 4,
    localparam int unsigned SBE_W        = 8,
    localparam int unsigned SCRUB_W      = 16
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [          31:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes carry no meaning for this completer.
    input  logic [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [          31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Engines
    output fsp_cfg_t                   regs_eng_cfg,
    input  logic                       eng_regs_mrt_rd_valid,
    input  logic       [MRT_IDX_W-1:0] eng_regs_mrt_rd_idx,
    output mrt_entry_t                 regs_eng_mrt_rd_data,
    input  logic                       eng_regs_osc_reject,

    // Trim driver
    output trim_data_t [NUM_KINDS-1:0] regs_drv_dflt,
    output logic       [NUM_KINDS-1:0] regs_drv_dflt_ue,
    output logic       [     CH_W-1:0] regs_drv_rd_ch,
    output logic       [   SLOT_W-1:0] regs_drv_rd_slot,
    input  trim_data_t                 drv_regs_rd_data,
    input  logic       [    SBE_W-1:0] drv_regs_sbe_count,
    input  logic                       drv_regs_delta_sat,

    // Trim store
    output logic                     regs_store_req,
    output logic                     regs_store_we,
    output logic       [   CH_W-1:0] regs_store_ch,
    output logic       [  FSP_W-1:0] regs_store_fsp,
    output logic       [ SLOT_W-1:0] regs_store_slot,
    output trim_data_t               regs_store_wdata,
    input  logic                     store_regs_ack,
    input  trim_data_t               store_regs_rdata,
    input  logic                     store_regs_ue,
    input  logic       [  SBE_W-1:0] store_regs_sbe_count,
    input  logic                     store_init_done,
    output logic       [SCRUB_W-1:0] regs_store_scrub_interval,

    // DFI control
    input  logic        [    FSP_W-1:0] dfi_regs_active_fsp,
    input  logic                        dfi_regs_hs_busy,
    input  logic        [    FSP_W-1:0] dfi_regs_hs_fsp,
    input  logic                        dfi_regs_hs_fsp_valid,
    input  logic                        dfi_regs_training,
    input  logic                        dfi_regs_complete,
    input  logic                        dfi_regs_job_end,
    input  job_status_e                 dfi_regs_job_status,
    input  logic        [NUM_STEPS-1:0] dfi_regs_step_err,
    input  logic        [     CH_W-1:0] dfi_regs_timeout_ch,
    input  logic                        dfi_regs_freq_err,
    input  logic                        dfi_regs_phyupd_timeout,
    input  logic        [  NUM_FSP-1:0] dfi_regs_valid_set,
    input  logic        [  NUM_FSP-1:0] dfi_regs_valid_clr,
    output logic        [  NUM_FSP-1:0] regs_dfi_sp_valid,

    // Safe state
    input  logic        [NUM_FSP-1:0] safe_regs_valid_clr,
    input  logic                      safe_regs_fault,
    input  logic                      safe_regs_fault_set,
    input  fault_info_t               safe_regs_fault_info,
    output logic                      regs_safe_clear,
    output ue_report_t                regs_safe_mrt_ue,
    output ue_report_t                regs_safe_dflt_ue,

    // Response filter
    input logic            filt_regs_rsp_err,
    input logic            filt_regs_drain_timeout,
    input logic [CH_W-1:0] filt_regs_drain_ch,

    output logic regs_irq
);

  // ---------------------------------------------------------------------
  // CONSTANTS AND TYPES
  // ---------------------------------------------------------------------
  localparam int unsigned REG_WORDS = 13;  // 0x000 to 0x030
  localparam int unsigned WORD_W = 4;
  localparam int unsigned IRQ_W = 9;
  localparam int unsigned SBE_FIELDS = 4;
  localparam int unsigned PHYUPD_W = 16;
  localparam int unsigned INC_W = 4;  // up to NUM_KINDS + 2 table corrections a cycle
  localparam logic [SCRUB_W-1:0] SCRUB_RESET = 16'h0100;

  localparam logic [15:0] FSP_END = REG_FSP_BASE + 16'(NUM_FSP) * FSP_STRIDE;
  localparam logic [15:0] FSP2_END = REG_FSP2_BASE + 16'(NUM_FSP) * FSP2_STRIDE;
  localparam logic [15:0] MRT_END = REG_MRT_BASE + 16'(MRT_ENTRIES * 4);
  localparam logic [15:0] DFLT_END = REG_DFLT_BASE + 16'(NUM_FSP) * 16'h0040;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_FAULT = 0;
  localparam int unsigned IRQ_TRAIN_DONE = 1;
  localparam int unsigned IRQ_TRAIN_ERR = 2;
  localparam int unsigned IRQ_FREQ_ERR = 3;
  localparam int unsigned IRQ_PHYUPD_TIMEOUT = 4;
  localparam int unsigned IRQ_SBE = 5;
  localparam int unsigned IRQ_RSP_ERR = 6;
  localparam int unsigned IRQ_DELTA_SAT = 7;
  localparam int unsigned IRQ_OSC_REJECT = 8;

  // SBE_COUNT fields
  localparam int unsigned SBE_SHADOW = 0;
  localparam int unsigned SBE_ACTIVE = 1;
  localparam int unsigned SBE_DEFAULT = 2;
  localparam int unsigned SBE_MRT = 3;

  localparam int unsigned CTRL_LOCK = 0;
  localparam int unsigned CTRL_TRACK_EN = 1;
  localparam int unsigned CTRL_GATE_TRACK_EN = 2;
  localparam int unsigned COMMAND_FAULT_CLEAR = 0;
  localparam int unsigned PASSES_LSB = 8;  // TRAIN_CFG.PASSES[0], set for odd values

  typedef enum logic [2:0] {
    RGN_NONE,
    RGN_REG,
    RGN_FSP,
    RGN_FSP2,
    RGN_MRT,
    RGN_DFLT,
    RGN_ACTIVE,
    RGN_SHADOW
  } region_e;

  typedef struct packed {
    region_e           region;
    logic              slow;    // shadow address range, answered after the bank
    logic [WORD_W-1:0] word;    // register or set-point word
    logic [FSP_W-1:0]  fsp;
    logic [CH_W-1:0]   ch;
    logic [SLOT_W-1:0] index;   // slot, kind or MR entry
  } apb_decode_t;

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_STORE,
    ACC_DONE
  } access_state_e;

  typedef struct packed {
    logic [FSP_W-1:0]     fsp;
    logic [CH_W-1:0]      timeout_ch;
    logic                 timeout;
    logic [NUM_STEPS-1:0] step_err;
  } train_status_t;

  function automatic logic slot_defined(input logic [SLOT_W-1:0] slot);
    return (slot_kind(slot) != KIND_NONE) && (32'(slot[SLOT_W-1:5]) < LANES_PER_CH);
  endfunction

  function automatic logic [SBE_W-1:0] saturating_add(input logic [SBE_W-1:0] count,
                                                      input logic [SBE_W-1:0] increment);
    logic [SBE_W:0] sum;
    sum = {1'b0, count} + {1'b0, increment};
    return sum[SBE_W] ? '1 : sum[SBE_W-1:0];
  endfunction

  // ---------------------------------------------------------------------
  // ADDRESS DECODE, SETUP PHASE
  // ---------------------------------------------------------------------
  apb_decode_t decode_setup;
  apb_decode_t decode_q;
  logic        setup_phase;
  logic        slot_ok;
  logic        active_ch_ok;
  logic        shadow_ch_ok;
  logic        shadow_fsp_ok;

  assign slot_ok       = slot_defined(apb_paddr[8:2]);
  assign active_ch_ok  = 32'(apb_paddr[10:9]) < NUM_CH;
  assign shadow_ch_ok  = 32'(apb_paddr[13:12]) < NUM_CH;
  assign shadow_fsp_ok = 32'(apb_paddr[11:9]) < NUM_FSP;

  always_comb begin
    decode_setup        = '0;
    decode_setup.region = RGN_NONE;
    decode_setup.slow   = (apb_paddr[15:14] == REG_SHADOW_BASE[15:14]);

    if (apb_paddr[1:0] == 2'b00) begin
      if (apb_paddr < REG_FSP_BASE) begin
        if (32'(apb_paddr[5:2]) < REG_WORDS) begin
          decode_setup.region = RGN_REG;
          decode_setup.word   = apb_paddr[5:2];
        end
      end else if (apb_paddr < FSP_END) begin
        decode_setup.region = RGN_FSP;
        decode_setup.fsp    = FSP_W'(apb_paddr[8:5] - REG_FSP_BASE[8:5]);
        decode_setup.word   = {1'b0, apb_paddr[4:2]};
      end else if (apb_paddr >= REG_FSP2_BASE && apb_paddr < FSP2_END) begin
        decode_setup.region = RGN_FSP2;
        decode_setup.fsp    = FSP_W'(apb_paddr[8:4] - REG_FSP2_BASE[8:4]);
        decode_setup.word   = {2'b00, apb_paddr[3:2]};
      end else if (apb_paddr >= REG_MRT_BASE && apb_paddr < MRT_END) begin
        decode_setup.region = RGN_MRT;
        decode_setup.index  = SLOT_W'(apb_paddr[6:2]);
      end else if (apb_paddr >= REG_DFLT_BASE && apb_paddr < DFLT_END) begin
        if (32'(apb_paddr[5:2]) < NUM_KINDS) begin
          decode_setup.region = RGN_DFLT;
          decode_setup.fsp    = FSP_W'(apb_paddr[9:6] - REG_DFLT_BASE[9:6]);
          decode_setup.index  = SLOT_W'(apb_paddr[5:2]);
        end
      end else if (apb_paddr[15:11] == REG_ACTIVE_BASE[15:11]) begin
        if (active_ch_ok && slot_ok) begin
          decode_setup.region = RGN_ACTIVE;
          decode_setup.ch     = apb_paddr[10:9];
          decode_setup.index  = apb_paddr[8:2];
        end
      end else if (decode_setup.slow) begin
        if (shadow_ch_ok && shadow_fsp_ok && slot_ok) begin
          decode_setup.region = RGN_SHADOW;
          decode_setup.ch     = apb_paddr[13:12];
          decode_setup.fsp    = apb_paddr[11:9];
          decode_setup.index  = apb_paddr[8:2];
        end
      end
    end
  end

  access_state_e access_state_q;
  access_state_e access_state_d;

  assign setup_phase = apb_psel && !apb_penable && (access_state_q == ACC_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q <= '0;
    end else if (setup_phase) begin
      decode_q <= decode_setup;
    end
  end

  // ---------------------------------------------------------------------
  // ACCESS CHECKS, FIRST ACCESS CYCLE
  // ---------------------------------------------------------------------
  logic access_start;
  logic strobe_full;
  logic static_error;
  logic hs_conflict;
  logic write_fire;
  logic read_fire;
  logic ctrl_lock_q;

  assign access_start = apb_psel && apb_penable && (access_state_q == ACC_IDLE);
  assign strobe_full  = (apb_pstrb == 4'hF);
  assign hs_conflict  = dfi_regs_hs_fsp_valid && (dfi_regs_hs_fsp == decode_q.fsp);

  function automatic logic reg_read_only(input logic [WORD_W-1:0] word);
    return (word == REG_ID[5:2]) || (word == REG_PARAM[5:2]) || (word == REG_STATUS[5:2]) ||
        (word == REG_FAULT_INFO[5:2]) || (word == REG_TRAIN_STATUS[5:2]);
  endfunction

  always_comb begin
    unique case (decode_q.region)
      RGN_REG: static_error = apb_pwrite && (!strobe_full || reg_read_only(decode_q.word));
      RGN_FSP:
      static_error = apb_pwrite && (!strobe_full ||
          (decode_q.word[2:0] == FSP_TRAIN_CFG[4:2] && !apb_pwdata[PASSES_LSB]));
      RGN_FSP2: static_error = apb_pwrite && !strobe_full;
      RGN_MRT: static_error = apb_pwrite && !strobe_full;
      RGN_DFLT: static_error = apb_pwrite && (!strobe_full || ctrl_lock_q);
      RGN_ACTIVE: static_error = apb_pwrite;
      RGN_SHADOW: static_error = apb_pwrite && (!strobe_full || hs_conflict);
      default: static_error = 1'b1;
    endcase
  end

  assign write_fire = access_start && apb_pwrite && !static_error;
  assign read_fire  = access_start && !apb_pwrite && !static_error;

  logic reg_write_fire;
  logic write_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_command;
  logic write_sp_valid;
  logic write_sbe_count;
  logic write_phyupd;
  logic write_scrub_cfg;
  logic write_table;

  assign reg_write_fire   = write_fire && (decode_q.region == RGN_REG);
  assign write_ctrl       = reg_write_fire && (decode_q.word == REG_CTRL[5:2]);
  assign write_irq_status = reg_write_fire && (decode_q.word == REG_IRQ_STATUS[5:2]);
  assign write_irq_enable = reg_write_fire && (decode_q.word == REG_IRQ_ENABLE[5:2]);
  assign write_command    = reg_write_fire && (decode_q.word == REG_COMMAND[5:2]);
  assign write_sp_valid   = reg_write_fire && (decode_q.word == REG_SP_VALID[5:2]);
  assign write_sbe_count  = reg_write_fire && (decode_q.word == REG_SBE_COUNT[5:2]);
  assign write_phyupd     = reg_write_fire && (decode_q.word == REG_PHYUPD_TO[5:2]);
  assign write_scrub_cfg  = reg_write_fire && (decode_q.word == REG_SCRUB_CFG[5:2]);
  assign write_table      = write_fire && (decode_q.region inside {RGN_MRT, RGN_DFLT});

  // ---------------------------------------------------------------------
  // MR AND DEFAULT TABLES
  // ---------------------------------------------------------------------
  trim_data_t               table_read_data;
  logic                     table_read_ue;
  logic                     table_read;
  logic                     table_sel_dflt;
  logic       [  INC_W-1:0] dflt_sbe_increment;
  logic       [  INC_W-1:0] mrt_sbe_increment;
  logic       [SCRUB_W-1:0] scrub_interval_q;

  assign table_read     = read_fire && (decode_q.region inside {RGN_MRT, RGN_DFLT});
  assign table_sel_dflt = (decode_q.region == RGN_DFLT);

  mrw_cfg_tables #(
      .NUM_FSP(NUM_FSP),
      .INC_W  (INC_W),
      .SCRUB_W(SCRUB_W)
  ) u_cfg_tables (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_tbl_sel_dflt      (table_sel_dflt),
      .regs_tbl_fsp           (decode_q.fsp),
      .regs_tbl_index         (decode_q.index),
      .regs_tbl_rd            (table_read),
      .regs_tbl_wr            (write_table),
      .regs_tbl_wdata         (apb_pwdata[TRIM_DATA_W-1:0]),
      .tbl_regs_rd_data       (table_read_data),
      .tbl_regs_rd_ue         (table_read_ue),
      .eng_regs_mrt_rd_valid  (eng_regs_mrt_rd_valid),
      .eng_regs_mrt_rd_idx    (eng_regs_mrt_rd_idx),
      .regs_eng_mrt_rd_data   (regs_eng_mrt_rd_data),
      .dfi_regs_active_fsp    (dfi_regs_active_fsp),
      .regs_drv_dflt          (regs_drv_dflt),
      .regs_drv_dflt_ue       (regs_drv_dflt_ue),
      .regs_tbl_scrub_interval(scrub_interval_q),
      .safe_regs_fault        (safe_regs_fault),
      .regs_safe_mrt_ue       (regs_safe_mrt_ue),
      .regs_safe_dflt_ue      (regs_safe_dflt_ue),
      .tbl_regs_dflt_sbe_inc  (dflt_sbe_increment),
      .tbl_regs_mrt_sbe_inc   (mrt_sbe_increment)
  );

  // ---------------------------------------------------------------------
  // CONTROL AND STATUS REGISTERS
  // ---------------------------------------------------------------------
  logic                                      ctrl_track_en_q;
  logic                                      ctrl_gate_track_en_q;
  logic          [     IRQ_W-1:0]            irq_status_q;
  logic          [     IRQ_W-1:0]            irq_enable_q;
  logic          [     IRQ_W-1:0]            irq_set;
  logic          [     IRQ_W-1:0]            irq_clear;
  logic          [   NUM_FSP-1:0]            sp_valid_q;
  logic          [   NUM_FSP-1:0]            sp_valid_hw_clear;
  logic          [   NUM_FSP-1:0]            sp_valid_w1c;
  train_status_t                             train_status_q;
  logic          [SBE_FIELDS-1:0][SBE_W-1:0] sbe_count_q;
  logic          [SBE_FIELDS-1:0][SBE_W-1:0] sbe_increment;
  logic          [  PHYUPD_W-1:0]            phyupd_count_q;
  logic                                      safe_clear_q;

  // CTRL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_lock_q          <= 1'b0;
      ctrl_track_en_q      <= 1'b0;
      ctrl_gate_track_en_q <= 1'b0;
    end else if (write_ctrl) begin
      ctrl_lock_q          <= ctrl_lock_q || apb_pwdata[CTRL_LOCK];
      ctrl_track_en_q      <= apb_pwdata[CTRL_TRACK_EN];
      ctrl_gate_track_en_q <= apb_pwdata[CTRL_GATE_TRACK_EN];
    end
  end

  // IRQ_ENABLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_irq_enable) begin
      irq_enable_q <= apb_pwdata[IRQ_W-1:0];
    end
  end

  // IRQ_STATUS, a set in the cycle of a W1C wins
  always_comb begin
    irq_set                     = '0;
    irq_set[IRQ_FAULT]          = safe_regs_fault_set;
    irq_set[IRQ_TRAIN_DONE]     = dfi_regs_job_end;
    irq_set[IRQ_TRAIN_ERR]      = dfi_regs_job_end && (dfi_regs_job_status != JOB_OK);
    irq_set[IRQ_FREQ_ERR]       = dfi_regs_freq_err;
    irq_set[IRQ_PHYUPD_TIMEOUT] = dfi_regs_phyupd_timeout;
    irq_set[IRQ_SBE]            = (sbe_increment != '0);
    irq_set[IRQ_RSP_ERR]        = filt_regs_rsp_err;
    irq_set[IRQ_DELTA_SAT]      = drv_regs_delta_sat;
    irq_set[IRQ_OSC_REJECT]     = eng_regs_osc_reject;
    irq_clear                   = write_irq_status ? apb_pwdata[IRQ_W-1:0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if ((irq_set | irq_clear) != '0) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign regs_irq          = |(irq_status_q & irq_enable_q);

  // SP_VALID, hardware clear over hardware set over W1C
  assign sp_valid_hw_clear = dfi_regs_valid_clr | safe_regs_valid_clr;
  assign sp_valid_w1c      = write_sp_valid ? apb_pwdata[NUM_FSP-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_valid_q <= '0;
    end else if ((sp_valid_hw_clear | dfi_regs_valid_set | sp_valid_w1c) != '0) begin
      sp_valid_q <= ((sp_valid_q & ~sp_valid_w1c) | dfi_regs_valid_set) & ~sp_valid_hw_clear;
    end
  end

  assign regs_dfi_sp_valid = sp_valid_q;

  // TRAIN_STATUS, a drain time-out sets its fields over a job end in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_status_q <= '0;
    end else begin
      if (dfi_regs_job_end) begin
        train_status_q.step_err <= dfi_regs_step_err;
        train_status_q.fsp      <= dfi_regs_active_fsp;
      end
      if (filt_regs_drain_timeout) begin
        train_status_q.timeout    <= 1'b1;
        train_status_q.timeout_ch <= filt_regs_drain_ch;
      end else if (dfi_regs_job_end) begin
        train_status_q.timeout <= (dfi_regs_job_status == JOB_TIMEOUT);
        train_status_q.timeout_ch <= (dfi_regs_job_status == JOB_TIMEOUT) ? dfi_regs_timeout_ch : '0;
      end
    end
  end

  // SBE_COUNT
  always_comb begin
    sbe_increment              = '0;
    sbe_increment[SBE_SHADOW]  = store_regs_sbe_count;
    sbe_increment[SBE_ACTIVE]  = drv_regs_sbe_count;
    sbe_increment[SBE_DEFAULT] = SBE_W'(dflt_sbe_increment);
    sbe_increment[SBE_MRT]     = SBE_W'(mrt_sbe_increment);
  end

  // A field counting in the cycle of a clearing write keeps its count, the others clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbe_count_q <= '0;
    end else begin
      for (int unsigned field = 0; field < SBE_FIELDS; field++) begin
        if (sbe_increment[field] != '0) begin
          sbe_count_q[field] <= saturating_add(sbe_count_q[field], sbe_increment[field]);
        end else if (write_sbe_count) begin
          sbe_count_q[field] <= '0;
        end
      end
    end
  end

  // PHYUPD_TIMEOUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phyupd_count_q <= '0;
    end else if (dfi_regs_phyupd_timeout) begin
      if (phyupd_count_q != '1) begin
        phyupd_count_q <= phyupd_count_q + 1'b1;
      end
    end else if (write_phyupd) begin
      phyupd_count_q <= '0;
    end
  end

  // SCRUB_CFG
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_interval_q <= SCRUB_RESET;
    end else if (write_scrub_cfg) begin
      scrub_interval_q <= apb_pwdata[SCRUB_W-1:0];
    end
  end

  assign regs_store_scrub_interval = scrub_interval_q;

  // COMMAND
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      safe_clear_q <= 1'b0;
    end else begin
      safe_clear_q <= write_command && apb_pwdata[COMMAND_FAULT_CLEAR];
    end
  end

  assign regs_safe_clear = safe_clear_q;

  // ---------------------------------------------------------------------
  // PER-SET-POINT CONFIGURATION
  // ---------------------------------------------------------------------
  logic [31:0] fsp_read_value;

  mrw_fsp_regs #(
      .NUM_FSP(NUM_FSP)
  ) u_fsp_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_fsp_wr           (write_fire && (decode_q.region inside {RGN_FSP, RGN_FSP2})),
      .regs_fsp_second       (decode_q.region == RGN_FSP2),
      .regs_fsp_sel          (decode_q.fsp),
      .regs_fsp_word         (decode_q.word[2:0]),
      .regs_fsp_wdata        (apb_pwdata),
      .fsp_regs_rd_data      (fsp_read_value),
      .dfi_regs_active_fsp   (dfi_regs_active_fsp),
      .regs_fsp_track_en     (ctrl_track_en_q),
      .regs_fsp_gate_track_en(ctrl_gate_track_en_q),
      .regs_eng_cfg          (regs_eng_cfg)
  );

  // ---------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------
  logic [31:0] reg_read_value;
  logic [31:0] read_value;

  always_comb begin
    reg_read_value = '0;
    unique case (decode_q.word)
      REG_ID[5:2]:         reg_read_value = ID_VALUE;
      REG_PARAM[5:2]: begin
        reg_read_value[7:0]   = 8'(NUM_CH);
        reg_read_value[15:8]  = 8'(LANES_PER_CH);
        reg_read_value[24:16] = 9'(TAPS_PER_UI);
        reg_read_value[31:28] = 4'(NUM_FSP);
      end
      REG_CTRL[5:2]: begin
        reg_read_value[CTRL_LOCK]          = ctrl_lock_q;
        reg_read_value[CTRL_TRACK_EN]      = ctrl_track_en_q;
        reg_read_value[CTRL_GATE_TRACK_EN] = ctrl_gate_track_en_q;
      end
      REG_STATUS[5:2]: begin
        reg_read_value[0]    = store_init_done;
        reg_read_value[1]    = safe_regs_fault;
        reg_read_value[2]    = dfi_regs_hs_busy;
        reg_read_value[3]    = dfi_regs_training;
        reg_read_value[10:8] = dfi_regs_active_fsp;
        reg_read_value[11]   = dfi_regs_complete;
      end
      REG_IRQ_STATUS[5:2]: reg_read_value[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE[5:2]: reg_read_value[IRQ_W-1:0] = irq_enable_q;
      REG_FAULT_INFO[5:2]: begin
        reg_read_value[2:0]   = safe_regs_fault_info.cause;
        reg_read_value[6:4]   = safe_regs_fault_info.fsp;
        reg_read_value[9:8]   = safe_regs_fault_info.ch;
        reg_read_value[22:16] = safe_regs_fault_info.index;
      end
      REG_SP_VALID[5:2]:   reg_read_value[NUM_FSP-1:0] = sp_valid_q;
      REG_TRAIN_STATUS[5:2]: begin
        reg_read_value[7:0]   = train_status_q.step_err;
        reg_read_value[8]     = train_status_q.timeout;
        reg_read_value[10:9]  = train_status_q.timeout_ch;
        reg_read_value[14:12] = train_status_q.fsp;
      end
      REG_SBE_COUNT[5:2]:  reg_read_value = sbe_count_q;
      REG_PHYUPD_TO[5:2]:  reg_read_value[PHYUPD_W-1:0] = phyupd_count_q;
      REG_SCRUB_CFG[5:2]:  reg_read_value[SCRUB_W-1:0] = scrub_interval_q;
      default:             reg_read_value = '0;
    endcase
  end

  // The decoder leaves an uncorrectable word unchanged, so its data bits are the
  // uncorrected ones the read must return.
  always_comb begin
    unique case (decode_q.region)
      RGN_REG: read_value = reg_read_value;
      RGN_FSP, RGN_FSP2: read_value = fsp_read_value;
      RGN_MRT, RGN_DFLT: read_value = {16'h0000, table_read_data};
      default: read_value = '0;
    endcase
  end

  // ---------------------------------------------------------------------
  // ACCESS SEQUENCE AND RESPONSE
  // ---------------------------------------------------------------------
  logic              response_error_q;
  logic       [31:0] response_data_q;
  logic              response_active_q;
  logic              store_we_q;
  trim_data_t        store_wdata_q;
  logic              store_acked_q;
  logic              store_waited_q;
  logic              store_ack_take;
  logic              store_done;
  logic              start_store;
  logic              start_slow;

  assign start_store = access_start && (decode_q.region == RGN_SHADOW) && !static_error;
  assign start_slow = access_start && decode_q.slow;
  assign store_ack_take = (access_state_q == ACC_STORE) && store_regs_ack && !store_acked_q;
  assign store_done     = (access_state_q == ACC_STORE) && store_waited_q &&
      (store_acked_q || store_regs_ack);

  always_comb begin
    access_state_d = access_state_q;
    unique case (access_state_q)
      ACC_IDLE: begin
        if (start_slow) begin
          access_state_d = ACC_STORE;
        end else if (access_start) begin
          access_state_d = ACC_DONE;
        end
      end
      ACC_STORE: begin
        if (store_done) begin
          access_state_d = ACC_DONE;
        end
      end
      default: access_state_d = ACC_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_state_q <= ACC_IDLE;
    end else begin
      access_state_q <= access_state_d;
    end
  end

  // Response capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_error_q  <= 1'b0;
      response_data_q   <= '0;
      response_active_q <= 1'b0;
    end else if (access_start) begin
      response_error_q  <= static_error || (table_read && table_read_ue);
      response_data_q   <= read_fire ? read_value : '0;
      response_active_q <= read_fire && (decode_q.region == RGN_ACTIVE);
    end else if (store_ack_take) begin
      response_error_q <= !store_we_q && store_regs_ue;
      response_data_q  <= store_we_q ? '0 : {16'h0000, store_regs_rdata};
    end
  end

  // Shadow request, held until the store acknowledges it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_we_q    <= 1'b0;
      store_wdata_q <= '0;
    end else if (start_store) begin
      store_we_q    <= apb_pwrite;
      store_wdata_q <= apb_pwdata[TRIM_DATA_W-1:0];
    end
  end

  // Every access to the shadow range spends two or more cycles in ACC_STORE, so it
  // completes three or more cycles after the access phase starts. A refused one sends
  // no request and is marked acknowledged from the start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_acked_q  <= 1'b0;
      store_waited_q <= 1'b0;
    end else if (start_slow) begin
      store_acked_q  <= !start_store;
      store_waited_q <= 1'b0;
    end else if (access_state_q == ACC_STORE) begin
      store_acked_q  <= store_acked_q || store_regs_ack;
      store_waited_q <= 1'b1;
    end
  end

  assign regs_store_req   = (access_state_q == ACC_STORE) && !store_acked_q;
  assign regs_store_we    = store_we_q;
  assign regs_store_ch    = decode_q.ch;
  assign regs_store_fsp   = decode_q.fsp;
  assign regs_store_slot  = decode_q.index;
  assign regs_store_wdata = store_wdata_q;

  // Active window, read data returns in the completing cycle
  assign regs_drv_rd_ch   = decode_q.ch;
  assign regs_drv_rd_slot = decode_q.index;

  // APB response
  assign apb_pready = (access_state_q == ACC_DONE);
  assign apb_pslverr = apb_pready && response_error_q;

  always_comb begin
    apb_prdata = '0;
    if (apb_pready) begin
      apb_prdata = response_active_q ? {16'h0000, drv_regs_rd_data} : response_data_q;
    end
  end

endmodule
