// Shadow trim banks, one RAM per channel, with the init sweep, the scrubber and a per-bank arbiter.
module mrw_trim_store
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    /* verilator lint_off UNUSEDPARAM */  // the store holds codewords and never does delay arithmetic
    parameter  int unsigned TAPS_PER_UI  = 64,
    /* verilator lint_on UNUSEDPARAM */
    parameter  int unsigned NUM_FSP      = 4,
    localparam int unsigned SBE_COUNT_W  = 8,
    localparam int unsigned SCRUB_W      = 16
) (
    input logic clk,
    input logic rst_n,

    output logic store_init_done,

    // BULK LOAD
    input  logic                  drv_store_bulk_req,
    input  logic     [ FSP_W-1:0] drv_store_bulk_fsp,
    output logic                  store_drv_bulk_valid,
    output logic     [SLOT_W-1:0] store_drv_bulk_slot,
    output trim_cw_t [NUM_CH-1:0] store_drv_bulk_cw,
    output logic                  store_drv_bulk_done,

    // MIRROR WRITES
    input  logic     [NUM_CH-1:0]             drv_store_mir_valid,
    input  logic     [ FSP_W-1:0]             drv_store_mir_fsp,
    input  logic     [NUM_CH-1:0][SLOT_W-1:0] drv_store_mir_slot,
    input  trim_cw_t [NUM_CH-1:0]             drv_store_mir_cw,
    output logic     [NUM_CH-1:0]             store_drv_mir_ready,

    // APB SHADOW WINDOW
    input  logic                         regs_store_req,
    input  logic                         regs_store_we,
    input  logic       [       CH_W-1:0] regs_store_ch,
    input  logic       [      FSP_W-1:0] regs_store_fsp,
    input  logic       [     SLOT_W-1:0] regs_store_slot,
    input  trim_data_t                   regs_store_wdata,
    output logic                         store_regs_ack,
    output trim_data_t                   store_regs_rdata,
    output logic                         store_regs_ue,
    output logic       [SBE_COUNT_W-1:0] store_regs_sbe_count,

    // SCRUBBER
    input logic [SCRUB_W-1:0] regs_store_scrub_interval,  // 0 stops it

    // FAULTS AND REPAIR
    output ue_report_t store_safe_ue,
    input  ue_report_t safe_store_repair
);

  localparam int unsigned SLOTS_PER_FSP = SLOTS_PER_LANE * LANES_PER_CH;
  localparam int unsigned BANK_DEPTH = NUM_FSP * SLOTS_PER_FSP;
  localparam int unsigned ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned FULL_ADDR_W = FSP_W + SLOT_W;
  localparam int unsigned WORDS_PER_CH = LANE_WORDS * LANES_PER_CH + CH_WORDS;
  localparam int unsigned MIR_CNT_W = $clog2(WORDS_PER_CH + 1);

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS_PER_FSP - 1);
  localparam logic [FSP_W-1:0] LAST_FSP = FSP_W'(NUM_FSP - 1);
  localparam logic [MIR_CNT_W-1:0] MIR_BUDGET = MIR_CNT_W'(WORDS_PER_CH);

  function automatic logic [ADDR_W-1:0] bank_addr(input logic [FSP_W-1:0] fsp,
                                                  input logic [SLOT_W-1:0] slot);
    return ADDR_W'(FULL_ADDR_W'(fsp) * FULL_ADDR_W'(SLOTS_PER_FSP) + FULL_ADDR_W'(slot));
  endfunction

  // ---------------------------------------------------------------------
  // INIT SWEEP
  // ---------------------------------------------------------------------
  logic              sweep_active_q;
  logic [ FSP_W-1:0] sweep_fsp_q;
  logic [SLOT_W-1:0] sweep_slot_q;
  logic              init_done_q;
  logic              sweep_last;

  assign sweep_last = (sweep_slot_q == LAST_SLOT) && (sweep_fsp_q == LAST_FSP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_slot_q <= '0;
    end else if (sweep_active_q) begin
      sweep_slot_q <= (sweep_slot_q == LAST_SLOT) ? '0 : sweep_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_fsp_q <= '0;
    end else if (sweep_active_q && (sweep_slot_q == LAST_SLOT)) begin
      sweep_fsp_q <= sweep_last ? '0 : sweep_fsp_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      init_done_q    <= 1'b0;
    end else if (sweep_active_q && sweep_last) begin
      sweep_active_q <= 1'b0;
      init_done_q    <= 1'b1;
    end
  end

  assign store_init_done = init_done_q;

  // ---------------------------------------------------------------------
  // RESET VALUES FOR THE SWEEP AND REPAIRS
  // ---------------------------------------------------------------------
  logic       [SLOT_W-1:0] reset_slot;
  trim_kind_e              reset_kind;
  trim_data_t              reset_data;
  trim_cw_t                reset_cw;

  // The sweep ends before any word is read, so it never meets a repair.
  assign reset_slot = sweep_active_q ? sweep_slot_q : safe_store_repair.index;

  always_comb begin
    reset_kind = slot_kind(reset_slot);
    reset_data = '0;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      if (reset_kind == trim_kind_e'(kind)) begin
        reset_data = KIND_RESET_VALUE[kind];
      end
    end
  end

  mrw_secded_enc u_reset_enc (
      .enc_data_in     (reset_data),
      .enc_codeword_out(reset_cw)
  );

  // ---------------------------------------------------------------------
  // BULK STREAM
  // ---------------------------------------------------------------------
  logic              bulk_active_q;
  logic [ FSP_W-1:0] bulk_fsp_q;
  logic [SLOT_W-1:0] bulk_slot_q;
  logic              bulk_step;
  logic              scrub_rd_q;  // write-back cycle of a scrub step
  logic              bulk_start;
  logic              repair_take;

  // The stream reads every bank in step, so it waits as a whole for the sweep
  // and for a repair in any bank.
  assign repair_take = safe_store_repair.valid && !sweep_active_q;
  assign bulk_step   = bulk_active_q && !sweep_active_q && !repair_take && !scrub_rd_q;
  assign bulk_start  = drv_store_bulk_req && !bulk_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_active_q <= 1'b0;
    end else if (bulk_start || (bulk_step && (bulk_slot_q == LAST_SLOT))) begin
      bulk_active_q <= bulk_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_fsp_q <= '0;
    end else if (bulk_start) begin
      bulk_fsp_q <= drv_store_bulk_fsp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_slot_q <= '0;
    end else if (bulk_start || bulk_step) begin
      bulk_slot_q <= bulk_start ? '0 : bulk_slot_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // SCRUBBER
  // ---------------------------------------------------------------------
  // A step reads one address in every bank and writes the corrected codeword
  // back in the next cycle. No other client gets a bank in that cycle, so no
  // write can land between the read and the write-back and be undone by it.
  localparam logic [SCRUB_W-1:0] SCRUB_MIN_GAP = SCRUB_W'(3);

  logic [SCRUB_W-1:0] scrub_wait_q;  // cycles since the last step started
  logic [  FSP_W-1:0] scrub_fsp_q;
  logic [ SLOT_W-1:0] scrub_slot_q;
  logic [ ADDR_W-1:0] scrub_rd_addr_q;
  logic [  FSP_W-1:0] scrub_rd_fsp_q;
  logic [ SLOT_W-1:0] scrub_rd_slot_q;
  logic [SCRUB_W-1:0] scrub_gap;
  logic               scrub_due;
  logic               scrub_issue;
  logic               scrub_last;
  logic               apb_scrub_spent_q;

  assign scrub_gap  = (regs_store_scrub_interval < SCRUB_MIN_GAP) ? SCRUB_MIN_GAP
                                                                  : regs_store_scrub_interval;
  assign scrub_due = (regs_store_scrub_interval != '0) && (scrub_wait_q >= scrub_gap);
  assign scrub_last = (scrub_slot_q == LAST_SLOT) && (scrub_fsp_q == LAST_FSP);

  // Every higher client must leave every bank free, and no repair may be due in
  // the write-back cycle. A repair follows its report by one cycle, so a report
  // in this cycle holds the step back.
  assign scrub_issue = scrub_due && !sweep_active_q && !repair_take && !bulk_active_q
                       && !scrub_rd_q && !(|drv_store_mir_valid) && !store_safe_ue.valid
                       && !apb_scrub_spent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait_q <= '0;
    end else if (scrub_issue) begin
      scrub_wait_q <= SCRUB_W'(1);
    end else if (scrub_wait_q != '1) begin
      scrub_wait_q <= scrub_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_slot_q <= '0;
      scrub_fsp_q  <= '0;
    end else if (scrub_issue) begin
      scrub_slot_q <= (scrub_slot_q == LAST_SLOT) ? '0 : scrub_slot_q + 1'b1;
      if (scrub_slot_q == LAST_SLOT) begin
        scrub_fsp_q <= scrub_last ? '0 : scrub_fsp_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_rd_q <= 1'b0;
    end else begin
      scrub_rd_q <= scrub_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_rd_addr_q <= '0;
      scrub_rd_fsp_q  <= '0;
      scrub_rd_slot_q <= '0;
    end else if (scrub_issue) begin
      scrub_rd_addr_q <= bank_addr(scrub_fsp_q, scrub_slot_q);
      scrub_rd_fsp_q  <= scrub_fsp_q;
      scrub_rd_slot_q <= scrub_slot_q;
    end
  end

  // ---------------------------------------------------------------------
  // APB REQUEST
  // ---------------------------------------------------------------------
  logic                     apb_rd_q;  // access in the RAM read cycle
  logic                     apb_rd_we_q;
  logic     [     CH_W-1:0] apb_rd_ch_q;
  logic     [    FSP_W-1:0] apb_rd_fsp_q;
  logic     [   SLOT_W-1:0] apb_rd_slot_q;
  logic                     apb_wait;
  logic                     apb_bank_valid;
  logic                     apb_issue;
  logic     [MIR_CNT_W-1:0] apb_mir_count_q;
  logic                     apb_mir_spent;
  trim_cw_t                 apb_enc_cw;

  // A held request is taken once, so the cycles up to its ack are masked.
  assign apb_wait       = regs_store_req && !apb_rd_q && !store_regs_ack;
  assign apb_bank_valid = (32'(regs_store_ch) < NUM_CH);

  // Mirror writes that arrive after the APB access cannot hold it off for
  // longer than one bank's worth of words, which bounds the APB wait. The
  // scrubber gets one step ahead of a waiting access.
  assign apb_mir_spent  = (apb_mir_count_q == MIR_BUDGET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_scrub_spent_q <= 1'b0;
    end else if (apb_issue || !apb_wait) begin
      apb_scrub_spent_q <= 1'b0;
    end else if (scrub_issue) begin
      apb_scrub_spent_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // REPAIR BANKS
  // ---------------------------------------------------------------------
  logic       [NUM_CH-1:0] repair_mask;
  logic       [NUM_CH-1:0] ue_banks_q;  // failing banks of the report on store_safe_ue
  logic       [NUM_CH-1:0] sent_banks_q;
  ue_report_t              sent_report_q;
  logic                    repair_matches;

  // A stream read that fails in several banks reports only the lowest channel.
  // When the repair of that report comes back, the word is rewritten in every
  // bank that failed with it, which is the same address and the same reset value.
  assign repair_matches = (safe_store_repair == sent_report_q);

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      repair_mask[ch] = (safe_store_repair.ch == CH_W'(ch)) || (repair_matches && sent_banks_q[ch]);
    end
  end

  // ---------------------------------------------------------------------
  // PER-BANK ARBITER
  // ---------------------------------------------------------------------
  trim_cw_t   [NUM_CH-1:0]             dec_cw;
  trim_data_t [NUM_CH-1:0]             dec_data;
  logic       [NUM_CH-1:0]             dec_single;
  logic       [NUM_CH-1:0]             dec_double;
  logic       [NUM_CH-1:0]             apb_target;
  logic       [NUM_CH-1:0]             bank_sweep;
  logic       [NUM_CH-1:0]             bank_repair;
  logic       [NUM_CH-1:0]             bank_bulk;
  logic       [NUM_CH-1:0]             bank_mirror;
  logic       [NUM_CH-1:0]             bank_scrub;
  logic       [NUM_CH-1:0]             bank_scrub_wb;
  logic       [NUM_CH-1:0]             bank_apb;
  logic       [NUM_CH-1:0]             ram_en;
  logic       [NUM_CH-1:0]             ram_we;
  logic       [NUM_CH-1:0][ADDR_W-1:0] ram_addr;
  trim_cw_t   [NUM_CH-1:0]             ram_wdata;
  trim_cw_t   [NUM_CH-1:0]             ram_rdata;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      logic apb_here;
      apb_target[ch] = (regs_store_ch == CH_W'(ch));
      apb_here = apb_wait && apb_target[ch];
      bank_sweep[ch] = sweep_active_q;
      bank_repair[ch] = repair_take && repair_mask[ch];
      bank_bulk[ch] = bulk_step;
      bank_scrub_wb[ch] = scrub_rd_q && dec_single[ch] && !bank_repair[ch];
      bank_mirror[ch] = drv_store_mir_valid[ch] && !bank_sweep[ch] && !bank_repair[ch]
                        && !bank_bulk[ch] && !scrub_rd_q && !(apb_here && apb_mir_spent);
      bank_scrub[ch] = scrub_issue;
      bank_apb[ch] = apb_here && !bank_sweep[ch] && !bank_repair[ch] && !bank_bulk[ch]
                     && !bank_mirror[ch] && !bank_scrub[ch] && !scrub_rd_q;
    end
  end

  assign store_drv_mir_ready = bank_mirror;

  // An access to a channel beyond the build is acked without touching a bank.
  assign apb_issue = (|bank_apb) || (apb_wait && !apb_bank_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_mir_count_q <= '0;
    end else if (apb_issue || !apb_wait) begin
      apb_mir_count_q <= '0;
    end else if (|(bank_mirror & apb_target) && !apb_mir_spent) begin
      apb_mir_count_q <= apb_mir_count_q + 1'b1;
    end
  end

  // APB ENCODER
  // A repair and an APB write can meet in different banks, so APB has its own.
  mrw_secded_enc u_apb_enc (
      .enc_data_in     (regs_store_wdata),
      .enc_codeword_out(apb_enc_cw)
  );

  // RAM PORT MUX
  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      ram_en[ch] = bank_sweep[ch] || bank_repair[ch] || bank_bulk[ch] || bank_mirror[ch]
                   || bank_scrub[ch] || bank_scrub_wb[ch] || bank_apb[ch];
      ram_we[ch] = bank_sweep[ch] || bank_repair[ch] || bank_mirror[ch] || bank_scrub_wb[ch]
                   || (bank_apb[ch] && regs_store_we);
      ram_addr[ch] = bank_addr(regs_store_fsp, regs_store_slot);
      ram_wdata[ch] = apb_enc_cw;
      if (bank_sweep[ch]) begin
        ram_addr[ch]  = bank_addr(sweep_fsp_q, sweep_slot_q);
        ram_wdata[ch] = reset_cw;
      end else if (bank_repair[ch]) begin
        ram_addr[ch]  = bank_addr(safe_store_repair.fsp, safe_store_repair.index);
        ram_wdata[ch] = reset_cw;
      end else if (bank_bulk[ch]) begin
        ram_addr[ch] = bank_addr(bulk_fsp_q, bulk_slot_q);
      end else if (bank_scrub_wb[ch]) begin
        ram_addr[ch]  = scrub_rd_addr_q;
        ram_wdata[ch] = dec_cw[ch];
      end else if (bank_mirror[ch]) begin
        ram_addr[ch]  = bank_addr(drv_store_mir_fsp, drv_store_mir_slot[ch]);
        ram_wdata[ch] = drv_store_mir_cw[ch];
      end else if (bank_scrub[ch]) begin
        ram_addr[ch] = bank_addr(scrub_fsp_q, scrub_slot_q);
      end
    end
  end

  // ---------------------------------------------------------------------
  // BANKS
  // ---------------------------------------------------------------------

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_bank
    mrw_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(TRIM_CW_W)
    ) u_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .ram_en   (ram_en[ch]),
        .ram_we   (ram_we[ch]),
        .ram_addr (ram_addr[ch]),
        .ram_wdata(ram_wdata[ch]),
        .ram_rdata(ram_rdata[ch])
    );

    mrw_secded_dec u_dec (
        .dec_codeword_in (ram_rdata[ch]),
        .dec_data_out    (dec_data[ch]),
        .dec_codeword_out(dec_cw[ch]),
        .dec_err_single  (dec_single[ch]),
        .dec_err_double  (dec_double[ch])
    );
  end

  // ---------------------------------------------------------------------
  // READ CYCLE
  // ---------------------------------------------------------------------
  logic              bulk_rd_q;
  logic [SLOT_W-1:0] bulk_rd_slot_q;
  logic              bulk_rd_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_rd_q      <= 1'b0;
      bulk_rd_last_q <= 1'b0;
    end else begin
      bulk_rd_q      <= bulk_step;
      bulk_rd_last_q <= bulk_step && (bulk_slot_q == LAST_SLOT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bulk_rd_slot_q <= '0;
    end else if (bulk_step) begin
      bulk_rd_slot_q <= bulk_slot_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rd_q <= 1'b0;
    end else begin
      apb_rd_q <= apb_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rd_we_q   <= 1'b0;
      apb_rd_ch_q   <= '0;
      apb_rd_fsp_q  <= '0;
      apb_rd_slot_q <= '0;
    end else if (apb_issue) begin
      apb_rd_we_q   <= regs_store_we || !apb_bank_valid;
      apb_rd_ch_q   <= regs_store_ch;
      apb_rd_fsp_q  <= regs_store_fsp;
      apb_rd_slot_q <= regs_store_slot;
    end
  end

  // ---------------------------------------------------------------------
  // DECODE AND REPORT
  // ---------------------------------------------------------------------
  logic       [     NUM_CH-1:0] bank_read;
  logic                         apb_read;
  logic                         bulk_defined;
  logic       [SBE_COUNT_W-1:0] sbe_count;
  ue_report_t                   ue_next;
  trim_data_t                   apb_rdata;
  logic                         apb_ue;

  assign apb_read     = apb_rd_q && !apb_rd_we_q;
  assign bulk_defined = (slot_kind(bulk_rd_slot_q) != KIND_NONE);

  always_comb begin
    apb_rdata = '0;
    apb_ue    = 1'b0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      bank_read[ch] = bulk_rd_q || scrub_rd_q || (apb_read && (apb_rd_ch_q == CH_W'(ch)));
      if (apb_read && (apb_rd_ch_q == CH_W'(ch))) begin
        apb_rdata = dec_data[ch];
        apb_ue    = dec_double[ch];
      end
    end
  end

  always_comb begin
    sbe_count = '0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      sbe_count += SBE_COUNT_W'(bank_read[ch] && dec_single[ch]);
    end
  end

  // Lowest channel first when several banks fail in one cycle
  always_comb begin
    ue_next = '0;
    for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
      if (bank_read[ch] && dec_double[ch]) begin
        ue_next.valid = 1'b1;
        ue_next.ch    = CH_W'(ch);
        if (bulk_rd_q) begin
          ue_next.fsp   = bulk_fsp_q;
          ue_next.index = bulk_rd_slot_q;
        end else if (scrub_rd_q) begin
          ue_next.fsp   = scrub_rd_fsp_q;
          ue_next.index = scrub_rd_slot_q;
        end else begin
          ue_next.fsp   = apb_rd_fsp_q;
          ue_next.index = apb_rd_slot_q;
        end
      end
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_drv_bulk_valid <= 1'b0;
      store_drv_bulk_done  <= 1'b0;
      store_regs_ack       <= 1'b0;
      store_regs_sbe_count <= '0;
      store_safe_ue        <= '0;
      ue_banks_q           <= '0;
    end else begin
      store_drv_bulk_valid <= bulk_rd_q && bulk_defined;
      store_drv_bulk_done  <= bulk_rd_last_q;
      store_regs_ack       <= apb_rd_q;
      store_regs_sbe_count <= sbe_count;
      store_safe_ue        <= ue_next;
      ue_banks_q           <= bank_read & dec_double;
    end
  end

  // Report as sent, kept for the cycle its repair arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_report_q <= '0;
      sent_banks_q  <= '0;
    end else begin
      sent_report_q <= store_safe_ue;
      sent_banks_q  <= ue_banks_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_drv_bulk_slot <= '0;
      store_drv_bulk_cw   <= '0;
    end else if (bulk_rd_q) begin
      store_drv_bulk_slot <= bulk_rd_slot_q;
      store_drv_bulk_cw   <= dec_cw;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_regs_rdata <= '0;
      store_regs_ue    <= 1'b0;
    end else if (apb_rd_q) begin
      store_regs_rdata <= apb_read ? apb_rdata : '0;
      store_regs_ue    <= apb_ue;
    end
  end

endmodule
