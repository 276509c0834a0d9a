// Active trim bank in SECDED flops, trim bus, load and delta paths, and the mirror walker.
module mrw_trim_driver
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    parameter  int unsigned TAPS_PER_UI  = 64,
    /* verilator lint_off UNUSEDPARAM */  // set-point indexes arrive already in range
    parameter  int unsigned NUM_FSP      = 4,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned VREF_W       = 7,
    localparam int unsigned SBE_COUNT_W  = 8
) (
    input logic clk,
    input logic rst_n,

    // ENGINE
    input  trim_wr_t    eng_drv_trim_wr,
    input  trim_rd_t    eng_drv_trim_rd,
    input  trim_delta_t eng_drv_delta,
    output trim_data_t  drv_eng_trim_rd_data,

    // DFI CONTROL
    input  logic [ FSP_W-1:0] dfi_drv_active_fsp,
    input  logic              dfi_drv_train_open,
    input  logic [NUM_CH-1:0] dfi_drv_win_open,
    input  logic              dfi_drv_load_dflt,
    input  logic              dfi_drv_load_bulk,
    input  logic [NUM_CH-1:0] dfi_drv_load_ch_mask,
    output logic              drv_dfi_load_done,
    input  logic              dfi_drv_mirror_all,
    output logic              drv_dfi_mirror_idle,

    // REGISTERS
    input  trim_data_t [  NUM_KINDS-1:0] regs_drv_dflt,
    input  logic       [  NUM_KINDS-1:0] regs_drv_dflt_ue,
    input  logic       [       CH_W-1:0] regs_drv_rd_ch,
    input  logic       [     SLOT_W-1:0] regs_drv_rd_slot,
    output trim_data_t                   drv_regs_rd_data,
    output logic       [SBE_COUNT_W-1:0] drv_regs_sbe_count,
    output logic                         drv_regs_delta_sat,

    // SAFE STATE
    input  logic       safe_drv_freeze,
    input  logic       safe_drv_load_dflt,
    output ue_report_t drv_safe_active_ue,
    output ue_report_t drv_safe_dflt_ue,

    // SHADOW STORE
    output logic                              drv_store_bulk_req,
    output logic     [ FSP_W-1:0]             drv_store_bulk_fsp,
    input  logic                              store_drv_bulk_valid,
    input  logic     [SLOT_W-1:0]             store_drv_bulk_slot,
    input  trim_cw_t [NUM_CH-1:0]             store_drv_bulk_cw,
    input  logic                              store_drv_bulk_done,
    output logic     [NUM_CH-1:0]             drv_store_mir_valid,
    output logic     [ FSP_W-1:0]             drv_store_mir_fsp,
    output logic     [NUM_CH-1:0][SLOT_W-1:0] drv_store_mir_slot,
    output trim_cw_t [NUM_CH-1:0]             drv_store_mir_cw,
    input  logic     [NUM_CH-1:0]             store_drv_mir_ready,

    // TRIM BUS
    output logic [NUM_CH-1:0][TRIM_DATA_W-1:0] trim_ca_dly,
    output logic [NUM_CH-1:0][LANES_PER_CH-1:0][TRIM_DATA_W-1:0] trim_wl_dqs,
    output logic [NUM_CH-1:0][LANES_PER_CH-1:0][TRIM_DATA_W-1:0] trim_gate,
    output logic [NUM_CH-1:0][LANES_PER_CH-1:0][VREF_W-1:0] trim_rd_vref,
    output logic [NUM_CH-1:0][LANES_PER_CH-1:0][DQ_PER_LANE-1:0][TRIM_DATA_W-1:0] trim_rd_dq,
    output logic [NUM_CH-1:0][LANES_PER_CH-1:0][DQ_PER_LANE-1:0][TRIM_DATA_W-1:0] trim_wr_dq
);

  localparam int unsigned LANE0_WORDS = LANE_WORDS + CH_WORDS;
  localparam int unsigned WORDS = LANE_WORDS * LANES_PER_CH + CH_WORDS;
  localparam int unsigned CH_COUNT_W = $clog2(WORDS + 1);
  // At least one bit above the output, so the clamp compare is never constant
  localparam int unsigned SUM_COUNT_W = ($clog2(
      NUM_CH * WORDS + 1
  ) > SBE_COUNT_W) ? $clog2(
      NUM_CH * WORDS + 1
  ) : SBE_COUNT_W + 1;
  localparam int unsigned SBE_COUNT_MAX = (1 << SBE_COUNT_W) - 1;

  typedef logic [WORDS-1:0][SLOT_W-1:0] word_slot_vec_t;
  typedef trim_cw_t [WORDS-1:0] word_cw_vec_t;

  // ---------------------------------------------------------------------
  // WORD TABLES
  // ---------------------------------------------------------------------
  // Words are numbered in slot order: lane 0 holds its 21 lane words and the
  // four channel words, and every other lane follows with its 21 words.
  function automatic int unsigned word_index(input int unsigned lane, input int unsigned offset);
    if (lane == 0) begin
      return offset;
    end
    return LANE0_WORDS + (lane - 1) * LANE_WORDS + offset;
  endfunction

  function automatic word_slot_vec_t slot_table();
    word_slot_vec_t table_out;
    for (int unsigned lane = 0; lane < LANES_PER_CH; lane++) begin
      for (int unsigned offset = 0; offset < SLOTS_PER_LANE; offset++) begin
        if ((offset < LANE_WORDS) || ((lane == 0) && (offset < LANE0_WORDS))) begin
          table_out[word_index(lane, offset)] = SLOT_W'(lane * SLOTS_PER_LANE + offset);
        end
      end
    end
    return table_out;
  endfunction

  function automatic word_cw_vec_t reset_table(input word_slot_vec_t slots);
    word_cw_vec_t table_out;
    for (int unsigned w = 0; w < WORDS; w++) begin
      table_out[w] = secded_encode(KIND_RESET_VALUE[slot_kind(slots[w])]);
    end
    return table_out;
  endfunction

  localparam word_slot_vec_t WORD_SLOT = slot_table();
  localparam word_cw_vec_t WORD_RESET_CW = reset_table(WORD_SLOT);
  localparam int unsigned CA_DLY_WORD = word_index(0, SLOT_CA_DLY);

  // ---------------------------------------------------------------------
  // ACTIVE WORDS AND DECODERS
  // ---------------------------------------------------------------------
  trim_cw_t active_cw_q[NUM_CH][WORDS];
  logic [NUM_CH-1:0][WORDS-1:0] dirty_q;
  logic [NUM_CH-1:0][WORDS-1:0] poison_q;  // uncorrectable since the last load

  trim_cw_t [NUM_CH-1:0][WORDS-1:0] word_raw;
  trim_data_t [NUM_CH-1:0][WORDS-1:0] word_data;
  trim_cw_t [NUM_CH-1:0][WORDS-1:0] word_cw;
  logic [NUM_CH-1:0][WORDS-1:0] word_single;
  logic [NUM_CH-1:0][WORDS-1:0] word_double;
  logic [NUM_CH-1:0][WORDS-1:0] word_bad;

  // A poisoned word stays bad even if a further upset makes it look correctable,
  // because its correction would then write wrong data.
  assign word_bad = word_double | poison_q;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    for (genvar w = 0; w < WORDS; w++) begin : g_word
      assign word_raw[ch][w] = active_cw_q[ch][w];

      mrw_secded_dec u_dec (
          .dec_codeword_in (word_raw[ch][w]),
          .dec_data_out    (word_data[ch][w]),
          .dec_codeword_out(word_cw[ch][w]),
          .dec_err_single  (word_single[ch][w]),
          .dec_err_double  (word_double[ch][w])
      );
    end
  end

  // ---------------------------------------------------------------------
  // TRAINING WRITE
  // ---------------------------------------------------------------------
  trim_kind_e wr_kind;
  logic       wr_take;
  trim_cw_t   wr_cw;

  always_comb begin
    wr_kind = slot_kind(eng_drv_trim_wr.slot);
    wr_take = eng_drv_trim_wr.valid && dfi_drv_train_open && !safe_drv_freeze
              && (32'(eng_drv_trim_wr.ch) < NUM_CH)
              && (32'(eng_drv_trim_wr.slot[SLOT_W-1:5]) < LANES_PER_CH)
              && (wr_kind != KIND_NONE);
  end

  mrw_secded_enc u_wr_enc (
      .enc_data_in     (eng_drv_trim_wr.data),
      .enc_codeword_out(wr_cw)
  );

  // ---------------------------------------------------------------------
  // DELTA DATAPATH
  // ---------------------------------------------------------------------
  logic     [NUM_CH-1:0][WORDS-1:0] delta_target;  // words the delta writes in an open window
  trim_cw_t [NUM_CH-1:0][WORDS-1:0] delta_cw;
  logic     [NUM_CH-1:0][WORDS-1:0] delta_word_sat;
  logic     [NUM_CH-1:0][WORDS-1:0] delta_at_limit;
  logic     [NUM_CH-1:0][WORDS-1:0] delta_zero_holds;
  logic                             delta_step_zero;
  logic                             delta_sat;

  mrw_trim_delta #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI),
      .WORDS       (WORDS),
      .WORD_SLOT   (WORD_SLOT)
  ) u_delta (
      .drv_delta_req       (eng_drv_delta),
      .drv_delta_freeze    (safe_drv_freeze),
      .drv_delta_win_open  (dfi_drv_win_open),
      .drv_delta_word_data (word_data),
      .drv_delta_word_bad  (word_bad),
      .delta_drv_target    (delta_target),
      .delta_drv_cw        (delta_cw),
      .delta_drv_word_sat  (delta_word_sat),
      .delta_drv_at_limit  (delta_at_limit),
      .delta_drv_zero_holds(delta_zero_holds),
      .delta_drv_step_zero (delta_step_zero),
      .delta_drv_sat       (delta_sat)
  );

  // ---------------------------------------------------------------------
  // DEFAULT LOAD
  // ---------------------------------------------------------------------
  logic       [   NUM_CH-1:0] load_ch;
  trim_data_t [NUM_KINDS-1:0] dflt_data;
  trim_cw_t   [NUM_KINDS-1:0] dflt_cw;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      load_ch[ch] = safe_drv_load_dflt || (dfi_drv_load_dflt && dfi_drv_load_ch_mask[ch]);
    end
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      dflt_data[kind] = regs_drv_dflt_ue[kind] ? KIND_RESET_VALUE[kind] : regs_drv_dflt[kind];
    end
  end

  for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : g_dflt_enc
    mrw_secded_enc u_enc (
        .enc_data_in     (dflt_data[kind]),
        .enc_codeword_out(dflt_cw[kind])
    );
  end

  // ---------------------------------------------------------------------
  // MIRROR WALKER
  // ---------------------------------------------------------------------
  logic [NUM_CH-1:0][WORDS-1:0] mir_pick;
  logic [NUM_CH-1:0][WORDS-1:0] mir_taken;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      mir_pick[ch]            = dirty_q[ch] & (~dirty_q[ch] + 1'b1);
      mir_taken[ch]           = mir_pick[ch] & {WORDS{store_drv_mir_ready[ch]}};
      drv_store_mir_valid[ch] = |dirty_q[ch];
      drv_store_mir_slot[ch]  = '0;
      drv_store_mir_cw[ch]    = '0;
      for (int unsigned w = 0; w < WORDS; w++) begin
        drv_store_mir_slot[ch] |= WORD_SLOT[w] & {SLOT_W{mir_pick[ch][w]}};
        drv_store_mir_cw[ch] |= (poison_q[ch][w] ? word_raw[ch][w] : word_cw[ch][w])
                                & {TRIM_CW_W{mir_pick[ch][w]}};
      end
    end
  end

  assign drv_store_mir_fsp   = dfi_drv_active_fsp;
  assign drv_dfi_mirror_idle = ~|dirty_q;

  // ---------------------------------------------------------------------
  // WORD UPDATE
  // ---------------------------------------------------------------------
  // Priority per word: default load, bulk load, training write, delta, and
  // last the in-place correction of a single-bit error.
  trim_cw_t [NUM_CH-1:0][WORDS-1:0] word_next;
  logic     [NUM_CH-1:0][WORDS-1:0] word_en;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by the bound checker
  logic     [NUM_CH-1:0][WORDS-1:0] word_write;  // any write but a correction
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [NUM_CH-1:0][WORDS-1:0] word_load;
  logic     [NUM_CH-1:0][WORDS-1:0] dirty_next;
  logic     [NUM_CH-1:0][WORDS-1:0] dirty_en;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        trim_kind_e              kind;
        logic       [LANE_W-1:0] lane;
        logic                    train_hit;
        logic                    delta_hit;
        logic                    bulk_hit;
        logic                    changed;
        logic                    shut_en;
        trim_cw_t                shut_cw;
        logic                    shut_changed;

        kind = slot_kind(WORD_SLOT[w]);
        lane = WORD_SLOT[w][SLOT_W-1:5];

        train_hit = wr_take && !word_bad[ch][w] && (eng_drv_trim_wr.ch == CH_W'(ch))
                    && (wr_kind == kind)
                    && ((eng_drv_trim_wr.mode == TWR_CHANNEL)
                        || ((eng_drv_trim_wr.slot[SLOT_W-1:5] == lane)
                            && ((eng_drv_trim_wr.mode == TWR_LANE)
                                || ((eng_drv_trim_wr.mode == TWR_WORD)
                                    && (eng_drv_trim_wr.slot == WORD_SLOT[w])))));

        // The store finishes a bulk stream even after a safe-state load, so
        // late words are dropped while frozen.
        bulk_hit         = store_drv_bulk_valid && !safe_drv_freeze
                           && (store_drv_bulk_slot == WORD_SLOT[w]);

        // Window closed
        shut_cw = word_cw[ch][w];
        shut_en = 1'b1;
        shut_changed = 1'b0;
        if (load_ch[ch]) begin
          shut_cw = dflt_cw[kind];
        end else if (bulk_hit) begin
          shut_cw = store_drv_bulk_cw[ch];
        end else if (train_hit) begin
          shut_cw      = wr_cw;
          shut_changed = (eng_drv_trim_wr.data != word_data[ch][w]);
        end else begin
          shut_en = word_single[ch][w] && !poison_q[ch][w];
        end

        // Late window select
        // The window follows dfi_phyupd_ack in the same cycle, so it only picks
        // between two finished words and nothing above this point waits for it.
        delta_hit = delta_target[ch][w] && !load_ch[ch] && !bulk_hit && !train_hit;
        word_next[ch][w] = shut_cw;
        word_en[ch][w] = shut_en;
        changed = shut_changed;
        if (delta_hit && dfi_drv_win_open[ch]) begin
          word_next[ch][w] = delta_cw[ch][w];
          word_en[ch][w] = 1'b1;
          changed          = !(delta_word_sat[ch][w] && delta_at_limit[ch][w])
                             && !(delta_step_zero && delta_zero_holds[ch][w]);
        end
        word_write[ch][w] = load_ch[ch] || bulk_hit || train_hit
                            || (delta_hit && dfi_drv_win_open[ch]);
        word_load[ch][w] = load_ch[ch] || bulk_hit;

        // A load clears the bit, and a mark in the same cycle wins over a take.
        dirty_en[ch][w] = load_ch[ch] || bulk_hit || changed || dfi_drv_mirror_all
                          || mir_taken[ch][w];
        dirty_next[ch][w] = dfi_drv_mirror_all
                            || (!load_ch[ch] && !bulk_hit && (changed || !mir_taken[ch][w]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          active_cw_q[ch][w] <= WORD_RESET_CW[w];
        end
      end
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (word_en[ch][w]) begin
            active_cw_q[ch][w] <= word_next[ch][w];
          end
        end
      end
    end
  end

  // POISON FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_q <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (word_load[ch][w] || word_double[ch][w]) begin
            poison_q[ch][w] <= !word_load[ch][w];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= '0;
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          if (dirty_en[ch][w]) begin
            dirty_q[ch][w] <= dirty_next[ch][w];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // TRIM BUS
  // ---------------------------------------------------------------------
  // A poisoned word holds its output until a load replaces it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        trim_ca_dly[ch] <= KIND_RESET_VALUE[KIND_CA_DLY];
        for (int unsigned lane = 0; lane < LANES_PER_CH; lane++) begin
          trim_wl_dqs[ch][lane]  <= KIND_RESET_VALUE[KIND_WL_DQS];
          trim_gate[ch][lane]    <= KIND_RESET_VALUE[KIND_GATE];
          trim_rd_vref[ch][lane] <= VREF_W'(KIND_RESET_VALUE[KIND_RD_VREF]);
          for (int unsigned dq = 0; dq < DQ_PER_LANE; dq++) begin
            trim_rd_dq[ch][lane][dq] <= KIND_RESET_VALUE[KIND_RD_DQ];
            trim_wr_dq[ch][lane][dq] <= KIND_RESET_VALUE[KIND_WR_DQ];
          end
        end
      end
    end else begin
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        if (!word_bad[ch][CA_DLY_WORD]) begin
          trim_ca_dly[ch] <= word_data[ch][CA_DLY_WORD];
        end
        for (int unsigned lane = 0; lane < LANES_PER_CH; lane++) begin
          if (!word_bad[ch][word_index(lane, SLOT_WL_DQS)]) begin
            trim_wl_dqs[ch][lane] <= word_data[ch][word_index(lane, SLOT_WL_DQS)];
          end
          if (!word_bad[ch][word_index(lane, SLOT_GATE)]) begin
            trim_gate[ch][lane] <= word_data[ch][word_index(lane, SLOT_GATE)];
          end
          if (!word_bad[ch][word_index(lane, SLOT_RD_VREF)]) begin
            trim_rd_vref[ch][lane] <= word_data[ch][word_index(lane, SLOT_RD_VREF)][VREF_W-1:0];
          end
          for (int unsigned dq = 0; dq < DQ_PER_LANE; dq++) begin
            if (!word_bad[ch][word_index(lane, SLOT_RD_DQ0+dq)]) begin
              trim_rd_dq[ch][lane][dq] <= word_data[ch][word_index(lane, SLOT_RD_DQ0+dq)];
            end
            if (!word_bad[ch][word_index(lane, SLOT_WR_DQ0+dq)]) begin
              trim_wr_dq[ch][lane][dq] <= word_data[ch][word_index(lane, SLOT_WR_DQ0+dq)];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // READ PORTS
  // ---------------------------------------------------------------------
  trim_data_t eng_rd_data;
  trim_data_t regs_rd_data;

  always_comb begin
    eng_rd_data  = '0;
    regs_rd_data = '0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        if ((eng_drv_trim_rd.ch == CH_W'(ch)) && (eng_drv_trim_rd.slot == WORD_SLOT[w])) begin
          eng_rd_data = word_data[ch][w];
        end
        if ((regs_drv_rd_ch == CH_W'(ch)) && (regs_drv_rd_slot == WORD_SLOT[w])) begin
          regs_rd_data = word_data[ch][w];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drv_eng_trim_rd_data <= '0;
    end else if (eng_drv_trim_rd.valid) begin
      drv_eng_trim_rd_data <= eng_rd_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drv_regs_rd_data <= '0;
    end else begin
      drv_regs_rd_data <= regs_rd_data;
    end
  end

  // ---------------------------------------------------------------------
  // BULK REQUEST AND LOAD DONE
  // ---------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drv_store_bulk_req <= 1'b0;
      drv_dfi_load_done  <= 1'b0;
    end else begin
      drv_store_bulk_req <= dfi_drv_load_bulk;
      drv_dfi_load_done  <= dfi_drv_load_dflt || store_drv_bulk_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drv_store_bulk_fsp <= '0;
    end else if (dfi_drv_load_bulk) begin
      drv_store_bulk_fsp <= dfi_drv_active_fsp;
    end
  end

  // ---------------------------------------------------------------------
  // ERROR REPORTS
  // ---------------------------------------------------------------------
  ue_report_t active_ue;
  ue_report_t dflt_ue;

  // Lowest channel and slot first. The pick is a balanced tree of 2:1 muxes
  // in heap order, because a priority chain over every word of both channels
  // does not fit in the cycle behind the decoders.
  localparam int unsigned UE_WORDS = NUM_CH * WORDS;
  localparam int unsigned UE_LEAVES = 1 << $clog2(UE_WORDS);

  typedef struct packed {
    logic              valid;
    logic [CH_W-1:0]   ch;
    logic [SLOT_W-1:0] index;
  } ue_pick_t;

  ue_pick_t [2*UE_LEAVES-1:1] ue_tree;

  always_comb begin
    for (int unsigned leaf = 0; leaf < UE_LEAVES; leaf++) begin
      ue_tree[UE_LEAVES+leaf] = '0;
    end
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        if (word_bad[ch][w]) begin
          ue_tree[UE_LEAVES+ch*WORDS+w].valid = 1'b1;
          ue_tree[UE_LEAVES+ch*WORDS+w].ch    = CH_W'(ch);
          ue_tree[UE_LEAVES+ch*WORDS+w].index = WORD_SLOT[w];
        end
      end
    end
    for (int unsigned node = UE_LEAVES - 1; node >= 1; node--) begin
      ue_tree[node] = ue_tree[2*node].valid ? ue_tree[2*node] : ue_tree[2*node+1];
    end
  end

  always_comb begin
    active_ue       = '0;
    active_ue.fsp   = dfi_drv_active_fsp;
    active_ue.valid = ue_tree[1].valid;
    active_ue.ch    = ue_tree[1].ch;
    active_ue.index = ue_tree[1].index;
  end

  always_comb begin
    dflt_ue     = '0;
    dflt_ue.fsp = dfi_drv_active_fsp;
    for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
      if (load_ch[ch]) begin
        dflt_ue.ch = CH_W'(ch);
      end
    end
    for (int kind = NUM_KINDS - 1; kind >= 0; kind--) begin
      if (regs_drv_dflt_ue[kind] && (|load_ch)) begin
        dflt_ue.valid = 1'b1;
        dflt_ue.index = SLOT_W'(kind);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drv_safe_active_ue <= '0;
      drv_safe_dflt_ue   <= '0;
      drv_regs_delta_sat <= 1'b0;
    end else begin
      drv_safe_active_ue <= active_ue;
      drv_safe_dflt_ue   <= dflt_ue;
      drv_regs_delta_sat <= delta_sat;
    end
  end

  // CORRECTION COUNT
  // Every corrected word counts. The sum over all words is split into a count
  // per channel and a total, one register stage each, to keep the adder tree
  // off the decoders' path. A poisoned word is not corrected.
  logic [     NUM_CH-1:0][CH_COUNT_W-1:0] sbe_ch_count;
  logic [     NUM_CH-1:0][CH_COUNT_W-1:0] sbe_ch_count_q;
  logic [SUM_COUNT_W-1:0]                 sbe_sum;

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      sbe_ch_count[ch] = '0;
      for (int unsigned w = 0; w < WORDS; w++) begin
        sbe_ch_count[ch] += CH_COUNT_W'(word_single[ch][w] && !poison_q[ch][w]);
      end
    end
    sbe_sum = '0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      sbe_sum += SUM_COUNT_W'(sbe_ch_count_q[ch]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbe_ch_count_q     <= '0;
      drv_regs_sbe_count <= '0;
    end else begin
      sbe_ch_count_q <= sbe_ch_count;
      drv_regs_sbe_count <= (sbe_sum > SUM_COUNT_W'(SBE_COUNT_MAX)) ? SBE_COUNT_W'(SBE_COUNT_MAX)
                                                                    : SBE_COUNT_W'(sbe_sum);
    end
  end

endmodule
