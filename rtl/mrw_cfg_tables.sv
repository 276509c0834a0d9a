// SECDED-protected MR table and default table with their read ports and scrubbing.
module mrw_cfg_tables
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_FSP = 4,
    parameter int unsigned INC_W   = 4,
    parameter int unsigned SCRUB_W = 16
) (
    input logic clk,
    input logic rst_n,

    // APB access from the register file
    input  logic                    regs_tbl_sel_dflt,  // 0 MR table, 1 default table
    input  logic       [ FSP_W-1:0] regs_tbl_fsp,
    input  logic       [SLOT_W-1:0] regs_tbl_index,     // MR entry or kind
    input  logic                    regs_tbl_rd,        // read, first access cycle
    input  logic                    regs_tbl_wr,        // write, first access cycle
    input  trim_data_t              regs_tbl_wdata,
    output trim_data_t              tbl_regs_rd_data,
    output logic                    tbl_regs_rd_ue,

    // Engine MR table read
    input  logic                       eng_regs_mrt_rd_valid,
    input  logic       [MRT_IDX_W-1:0] eng_regs_mrt_rd_idx,
    output mrt_entry_t                 regs_eng_mrt_rd_data,

    // Active default row
    input  logic       [    FSP_W-1:0] dfi_regs_active_fsp,
    output trim_data_t [NUM_KINDS-1:0] regs_drv_dflt,
    output logic       [NUM_KINDS-1:0] regs_drv_dflt_ue,

    // Scrubber
    input logic [SCRUB_W-1:0] regs_tbl_scrub_interval,  // 0 stops it

    // Safe state
    input  logic       safe_regs_fault,
    output ue_report_t regs_safe_mrt_ue,
    output ue_report_t regs_safe_dflt_ue,

    // Corrected single-bit errors this cycle
    output logic [INC_W-1:0] tbl_regs_dflt_sbe_inc,
    output logic [INC_W-1:0] tbl_regs_mrt_sbe_inc
);

  // ---------------------------------------------------------------------
  // RESET CODEWORDS
  // ---------------------------------------------------------------------
  // Worked out at elaboration because the asynchronous reset branch needs constants.
  function automatic logic [NUM_KINDS-1:0][TRIM_CW_W-1:0] kind_reset_codewords();
    logic [NUM_KINDS-1:0][TRIM_CW_W-1:0] table_cw;
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      table_cw[k] = secded_encode(KIND_RESET_VALUE[k]);
    end
    return table_cw;
  endfunction

  localparam logic [NUM_KINDS-1:0][TRIM_CW_W-1:0] KIND_RESET_CW = kind_reset_codewords();
  localparam trim_cw_t MRT_RESET_CW = '0;  // the code of zero is zero

  // ---------------------------------------------------------------------
  // STORED CODEWORDS
  // ---------------------------------------------------------------------
  localparam int unsigned KIND_W = 4;

  typedef struct packed {
    logic                 in_dflt;
    logic [MRT_IDX_W-1:0] entry;
    logic [FSP_W-1:0]     fsp;
    logic [KIND_W-1:0]    kind;
  } table_pos_t;

  trim_cw_t mrt_cw_q [MRT_ENTRIES];
  trim_cw_t dflt_cw_q[    NUM_FSP] [NUM_KINDS];

  // Same word of one table
  function automatic logic same_word(input table_pos_t a, input table_pos_t b);
    if (a.in_dflt != b.in_dflt) begin
      return 1'b0;
    end
    if (a.in_dflt) begin
      return (a.fsp == b.fsp) && (a.kind == b.kind);
    end
    return a.entry == b.entry;
  endfunction

  // Default word written by the active row
  function automatic logic row_writes_word(
      input logic in_dflt, input logic [FSP_W-1:0] fsp, input logic [KIND_W-1:0] kind,
      input logic [FSP_W-1:0] active_fsp, input logic [NUM_KINDS-1:0] row_write);
    logic hit;
    hit = 1'b0;
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      if (in_dflt && fsp == active_fsp && 32'(kind) == k && row_write[k]) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // ---------------------------------------------------------------------
  // APB PORT
  // ---------------------------------------------------------------------
  trim_cw_t   apb_write_cw;
  trim_cw_t   apb_read_cw;
  trim_cw_t   apb_fixed_cw;
  logic       apb_single;
  logic       apb_double;
  logic       apb_mrt_write;
  logic       apb_dflt_write;
  logic       apb_mrt_double;
  logic       apb_dflt_double;
  table_pos_t apb_pos;
  logic       apb_wb_valid_q;  // read found a word to write back
  logic       apb_wb_drop_q;
  logic       apb_wb_repair_q;  // uncorrectable default word
  table_pos_t apb_wb_pos_q;
  trim_cw_t   apb_wb_cw_q;
  logic       apb_wb_store;

  mrw_secded_enc u_write_enc (
      .enc_data_in     (regs_tbl_wdata),
      .enc_codeword_out(apb_write_cw)
  );

  always_comb begin
    apb_read_cw = mrt_cw_q[regs_tbl_index[MRT_IDX_W-1:0]];
    if (regs_tbl_sel_dflt) begin
      apb_read_cw = '0;
      for (int unsigned f = 0; f < NUM_FSP; f++) begin
        for (int unsigned k = 0; k < NUM_KINDS; k++) begin
          if (32'(regs_tbl_fsp) == f && 32'(regs_tbl_index) == k) begin
            apb_read_cw = dflt_cw_q[f][k];
          end
        end
      end
    end
  end

  mrw_secded_dec u_apb_dec (
      .dec_codeword_in (apb_read_cw),
      .dec_data_out    (tbl_regs_rd_data),
      .dec_codeword_out(apb_fixed_cw),
      .dec_err_single  (apb_single),
      .dec_err_double  (apb_double)
  );

  assign tbl_regs_rd_ue  = apb_double;
  assign apb_mrt_write   = regs_tbl_wr && !regs_tbl_sel_dflt;
  assign apb_dflt_write  = regs_tbl_wr && regs_tbl_sel_dflt;
  assign apb_mrt_double  = regs_tbl_rd && !regs_tbl_sel_dflt && apb_double;
  assign apb_dflt_double = regs_tbl_rd && regs_tbl_sel_dflt && apb_double;

  assign apb_pos.in_dflt = regs_tbl_sel_dflt;
  assign apb_pos.entry   = regs_tbl_index[MRT_IDX_W-1:0];
  assign apb_pos.fsp     = regs_tbl_fsp;
  assign apb_pos.kind    = regs_tbl_index[KIND_W-1:0];

  // ---------------------------------------------------------------------
  // ENGINE MR PORT
  // ---------------------------------------------------------------------
  trim_cw_t   eng_read_cw;
  trim_data_t eng_data;
  trim_cw_t   eng_fixed_cw;
  logic       eng_single_raw;
  logic       eng_double_raw;
  logic       eng_single;
  logic       eng_double;
  mrt_entry_t eng_data_q;
  table_pos_t eng_pos;

  assign eng_read_cw = mrt_cw_q[eng_regs_mrt_rd_idx];
  assign eng_pos     = '{in_dflt: 1'b0, entry: eng_regs_mrt_rd_idx, fsp: '0, kind: '0};

  mrw_secded_dec u_eng_dec (
      .dec_codeword_in (eng_read_cw),
      .dec_data_out    (eng_data),
      .dec_codeword_out(eng_fixed_cw),
      .dec_err_single  (eng_single_raw),
      .dec_err_double  (eng_double_raw)
  );

  assign eng_single = eng_regs_mrt_rd_valid && eng_single_raw;
  assign eng_double = eng_regs_mrt_rd_valid && eng_double_raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_data_q <= '0;
    end else if (eng_regs_mrt_rd_valid) begin
      eng_data_q <= eng_data;
    end
  end

  assign regs_eng_mrt_rd_data = eng_data_q;

  // ---------------------------------------------------------------------
  // ACTIVE DEFAULT ROW
  // ---------------------------------------------------------------------
  trim_cw_t   [NUM_KINDS-1:0] row_cw;
  trim_data_t [NUM_KINDS-1:0] row_data;
  trim_cw_t   [NUM_KINDS-1:0] row_fixed_cw;
  logic       [NUM_KINDS-1:0] row_single;
  logic       [NUM_KINDS-1:0] row_double;
  logic       [NUM_KINDS-1:0] row_write;  // correction or repair this cycle
  trim_data_t [NUM_KINDS-1:0] row_data_q;
  logic       [NUM_KINDS-1:0] row_double_q;

  always_comb begin
    row_cw = '0;
    for (int unsigned f = 0; f < NUM_FSP; f++) begin
      if (32'(dfi_regs_active_fsp) == f) begin
        for (int unsigned k = 0; k < NUM_KINDS; k++) begin
          row_cw[k] = dflt_cw_q[f][k];
        end
      end
    end
  end

  for (genvar k = 0; k < NUM_KINDS; k++) begin : g_row_dec
    mrw_secded_dec u_row_dec (
        .dec_codeword_in (row_cw[k]),
        .dec_data_out    (row_data[k]),
        .dec_codeword_out(row_fixed_cw[k]),
        .dec_err_single  (row_single[k]),
        .dec_err_double  (row_double[k])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < NUM_KINDS; k++) begin
        row_data_q[k] <= KIND_RESET_VALUE[k];
      end
      row_double_q <= '0;
    end else begin
      row_data_q   <= row_data;
      row_double_q <= row_double;
    end
  end

  assign row_write        = row_single | ({NUM_KINDS{safe_regs_fault}} & row_double);
  assign regs_drv_dflt    = row_data_q;
  assign regs_drv_dflt_ue = row_double_q;

  // ---------------------------------------------------------------------
  // SCRUBBER
  // ---------------------------------------------------------------------
  // One entry per step, MR entries first and then the default table row by row.
  // A step waits for a cycle without an APB table access or an engine MR read.
  localparam logic [SCRUB_W-1:0] SCRUB_MIN_GAP = SCRUB_W'(3);
  localparam logic [MRT_IDX_W-1:0] LAST_ENTRY = MRT_IDX_W'(MRT_ENTRIES - 1);
  localparam logic [FSP_W-1:0] LAST_FSP = FSP_W'(NUM_FSP - 1);
  localparam logic [KIND_W-1:0] LAST_KIND = KIND_W'(NUM_KINDS - 1);

  logic       [SCRUB_W-1:0] scrub_wait_q;  // cycles since the last step started
  table_pos_t               scrub_pos_q;  // walk position, next entry to read
  logic       [SCRUB_W-1:0] scrub_gap;
  logic                     scrub_step;
  logic                     scrub_wrap;

  assign scrub_gap  = (regs_tbl_scrub_interval < SCRUB_MIN_GAP) ? SCRUB_MIN_GAP
                                                                : regs_tbl_scrub_interval;
  assign scrub_step = (regs_tbl_scrub_interval != '0) && (scrub_wait_q >= scrub_gap)
                      && !regs_tbl_rd && !regs_tbl_wr && !eng_regs_mrt_rd_valid;
  assign scrub_wrap = scrub_pos_q.in_dflt && (scrub_pos_q.fsp == LAST_FSP)
                      && (scrub_pos_q.kind == LAST_KIND);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_wait_q <= '0;
    end else if (scrub_step) begin
      scrub_wait_q <= SCRUB_W'(1);
    end else if (scrub_wait_q != '1) begin
      scrub_wait_q <= scrub_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_pos_q <= '0;
    end else if (scrub_step) begin
      if (!scrub_pos_q.in_dflt) begin
        scrub_pos_q.entry   <= scrub_pos_q.entry + 1'b1;
        scrub_pos_q.in_dflt <= (scrub_pos_q.entry == LAST_ENTRY);
      end else if (scrub_pos_q.kind != LAST_KIND) begin
        scrub_pos_q.kind <= scrub_pos_q.kind + 1'b1;
      end else begin
        scrub_pos_q.kind    <= '0;
        scrub_pos_q.fsp     <= scrub_wrap ? '0 : scrub_pos_q.fsp + 1'b1;
        scrub_pos_q.in_dflt <= !scrub_wrap;
      end
    end
  end

  // Other writes of a scrubbed word
  // A stage is dropped when any other source loads its word, so the read-correct-write
  // never lands over a newer value. The terms are those of the update priority below,
  // built from each source's own condition so the flags do not wait for the table muxes.
  localparam int unsigned SCRUB_STAGES = 3;

  table_pos_t [SCRUB_STAGES-1:0] touch_pos;
  logic       [SCRUB_STAGES-1:0] touched;

  always_comb begin
    for (int unsigned i = 0; i < SCRUB_STAGES; i++) begin
      touched[i] = (regs_tbl_wr && same_word(apb_pos, touch_pos[i])) ||
          (apb_wb_store && same_word(apb_wb_pos_q, touch_pos[i])) ||
          (eng_single && same_word(eng_pos, touch_pos[i])) ||
          row_writes_word(touch_pos[i].in_dflt, touch_pos[i].fsp, touch_pos[i].kind,
                          dfi_regs_active_fsp, row_write);
    end
  end

  // Stage 1: select and register
  logic       scrub_s1_valid_q;
  logic       scrub_s1_drop_q;
  table_pos_t scrub_s1_pos_q;
  trim_cw_t   scrub_s1_cw_q;
  trim_cw_t   scrub_read_cw;

  always_comb begin
    scrub_read_cw = mrt_cw_q[scrub_pos_q.entry];
    if (scrub_pos_q.in_dflt) begin
      scrub_read_cw = '0;
      for (int unsigned f = 0; f < NUM_FSP; f++) begin
        for (int unsigned k = 0; k < NUM_KINDS; k++) begin
          if (32'(scrub_pos_q.fsp) == f && 32'(scrub_pos_q.kind) == k) begin
            scrub_read_cw = dflt_cw_q[f][k];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_s1_valid_q <= 1'b0;
      scrub_s1_drop_q  <= 1'b0;
      scrub_s1_pos_q   <= '0;
      scrub_s1_cw_q    <= '0;
    end else begin
      scrub_s1_valid_q <= scrub_step;
      if (scrub_step) begin
        scrub_s1_drop_q <= touched[0];
        scrub_s1_pos_q  <= scrub_pos_q;
        scrub_s1_cw_q   <= scrub_read_cw;
      end
    end
  end

  // Stage 2: decode
  logic       scrub_s2_valid_q;
  logic       scrub_s2_drop_q;
  logic       scrub_s2_single_q;
  logic       scrub_s2_double_q;
  table_pos_t scrub_s2_pos_q;
  trim_cw_t   scrub_s2_fixed_cw_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the scrub needs the codeword, not the data
  trim_data_t scrub_read_data;
  /* verilator lint_on UNUSEDSIGNAL */
  trim_cw_t   scrub_fixed_cw;
  logic       scrub_single_raw;
  logic       scrub_double_raw;

  mrw_secded_dec u_scrub_dec (
      .dec_codeword_in (scrub_s1_cw_q),
      .dec_data_out    (scrub_read_data),
      .dec_codeword_out(scrub_fixed_cw),
      .dec_err_single  (scrub_single_raw),
      .dec_err_double  (scrub_double_raw)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_s2_valid_q    <= 1'b0;
      scrub_s2_drop_q     <= 1'b0;
      scrub_s2_single_q   <= 1'b0;
      scrub_s2_double_q   <= 1'b0;
      scrub_s2_pos_q      <= '0;
      scrub_s2_fixed_cw_q <= '0;
    end else begin
      scrub_s2_valid_q <= scrub_s1_valid_q;
      if (scrub_s1_valid_q) begin
        scrub_s2_drop_q     <= scrub_s1_drop_q || touched[1];
        scrub_s2_single_q   <= scrub_single_raw;
        scrub_s2_double_q   <= scrub_double_raw;
        scrub_s2_pos_q      <= scrub_s1_pos_q;
        scrub_s2_fixed_cw_q <= scrub_fixed_cw;
      end
    end
  end

  // Stage 3: write back and report
  // The write-back is the lowest update of its word, so a source that touches the word
  // in this cycle wins it by priority. The drop flag of this cycle only stops the count.
  logic scrub_write;
  logic scrub_store;
  logic scrub_landed;
  logic scrub_mrt_single;
  logic scrub_mrt_double;
  logic scrub_dflt_single;
  logic scrub_dflt_double;

  assign touch_pos[0] = scrub_pos_q;
  assign touch_pos[1] = scrub_s1_pos_q;
  assign touch_pos[2] = scrub_s2_pos_q;

  assign scrub_write = scrub_s2_valid_q && !scrub_s2_drop_q;
  assign scrub_store       = scrub_write && (scrub_s2_single_q
                                         || (scrub_s2_pos_q.in_dflt && scrub_s2_double_q));
  assign scrub_landed = scrub_write && !touched[2];
  assign scrub_mrt_single = scrub_landed && !scrub_s2_pos_q.in_dflt && scrub_s2_single_q;
  assign scrub_dflt_single = scrub_landed && scrub_s2_pos_q.in_dflt && scrub_s2_single_q;

  // An uncorrectable word is reported even when its write-back is dropped.
  assign scrub_mrt_double = scrub_s2_valid_q && !scrub_s2_pos_q.in_dflt && scrub_s2_double_q;
  assign scrub_dflt_double = scrub_s2_valid_q && scrub_s2_pos_q.in_dflt && scrub_s2_double_q;

  // ---------------------------------------------------------------------
  // APB READ WRITE-BACK
  // ---------------------------------------------------------------------
  // The correction or repair found by an APB read is written in the next cycle, because
  // selecting, decoding and steering it back within A1 did not fit the clock. It is
  // dropped when another source writes the word in A1, and in the next cycle it ranks
  // below every source but the scrubber and counts only when it lands.
  logic apb_read_touched;
  logic apb_wb_beaten;
  logic apb_wb_landed;
  logic apb_wb_mrt_single;
  logic apb_wb_dflt_single;

  assign apb_read_touched = (apb_wb_store && same_word(
      apb_wb_pos_q, apb_pos
  )) || (eng_single && same_word(
      eng_pos, apb_pos
  )) || row_writes_word(
      apb_pos.in_dflt, apb_pos.fsp, apb_pos.kind, dfi_regs_active_fsp, row_write
  ) || (scrub_store && same_word(
      scrub_s2_pos_q, apb_pos
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_wb_valid_q  <= 1'b0;
      apb_wb_drop_q   <= 1'b0;
      apb_wb_repair_q <= 1'b0;
      apb_wb_pos_q    <= '0;
      apb_wb_cw_q     <= '0;
    end else begin
      apb_wb_valid_q <= regs_tbl_rd && (apb_single || (regs_tbl_sel_dflt && apb_double));
      if (regs_tbl_rd) begin
        apb_wb_drop_q   <= apb_read_touched;
        apb_wb_repair_q <= apb_double;
        apb_wb_pos_q    <= apb_pos;
        apb_wb_cw_q     <= apb_fixed_cw;
      end
    end
  end

  assign apb_wb_store = apb_wb_valid_q && !apb_wb_drop_q;
  assign apb_wb_beaten = (regs_tbl_wr && same_word(
      apb_pos, apb_wb_pos_q
  )) || (eng_single && same_word(
      eng_pos, apb_wb_pos_q
  )) || row_writes_word(
      apb_wb_pos_q.in_dflt, apb_wb_pos_q.fsp, apb_wb_pos_q.kind, dfi_regs_active_fsp, row_write
  );
  assign apb_wb_landed = apb_wb_store && !apb_wb_beaten;
  assign apb_wb_mrt_single = apb_wb_landed && !apb_wb_pos_q.in_dflt;
  assign apb_wb_dflt_single = apb_wb_landed && apb_wb_pos_q.in_dflt && !apb_wb_repair_q;

  // ---------------------------------------------------------------------
  // MR TABLE UPDATE
  // ---------------------------------------------------------------------
  // An APB write wins over every correction of the same entry, then the engine read, the
  // APB read write-back and the scrub write-back. Two corrections of one entry in a cycle
  // carry the same corrected word.
  logic     [MRT_ENTRIES-1:0] mrt_load;
  trim_cw_t [MRT_ENTRIES-1:0] mrt_next;

  always_comb begin
    for (int unsigned e = 0; e < MRT_ENTRIES; e++) begin
      mrt_load[e] = 1'b0;
      mrt_next[e] = apb_write_cw;
      if (apb_mrt_write && 32'(regs_tbl_index) == e) begin
        mrt_load[e] = 1'b1;
      end else if (eng_single && 32'(eng_regs_mrt_rd_idx) == e) begin
        mrt_load[e] = 1'b1;
        mrt_next[e] = eng_fixed_cw;
      end else if (apb_wb_store && !apb_wb_pos_q.in_dflt && 32'(apb_wb_pos_q.entry) == e) begin
        mrt_load[e] = 1'b1;
        mrt_next[e] = apb_wb_cw_q;
      end else if (scrub_write && !scrub_s2_pos_q.in_dflt && scrub_s2_single_q
                   && 32'(scrub_s2_pos_q.entry) == e) begin
        mrt_load[e] = 1'b1;
        mrt_next[e] = scrub_s2_fixed_cw_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < MRT_ENTRIES; e++) begin
        mrt_cw_q[e] <= MRT_RESET_CW;
      end
    end else begin
      for (int unsigned e = 0; e < MRT_ENTRIES; e++) begin
        if (mrt_load[e]) begin
          mrt_cw_q[e] <= mrt_next[e];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // DEFAULT TABLE UPDATE
  // ---------------------------------------------------------------------
  // An uncorrectable word is rewritten with its kind's reset value in the cycle after an
  // APB read finds it, and for the active row while the fault is latched. The active row is
  // not repaired earlier because a default load must still see the error to enter
  // the safe state. The repair ignores CTRL.LOCK.
  logic     [NUM_FSP-1:0][NUM_KINDS-1:0] dflt_load;
  trim_cw_t [NUM_FSP-1:0][NUM_KINDS-1:0] dflt_next;
  logic                                  scrub_dflt_write;
  logic     [  FSP_W-1:0]                scrub_fsp;
  logic     [ KIND_W-1:0]                scrub_kind;

  assign scrub_dflt_write = scrub_write && scrub_s2_pos_q.in_dflt;
  assign scrub_fsp        = scrub_s2_pos_q.fsp;
  assign scrub_kind       = scrub_s2_pos_q.kind;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FSP; f++) begin
      for (int unsigned k = 0; k < NUM_KINDS; k++) begin
        logic apb_hit;
        logic row_hit;
        logic read_hit;
        logic scrub_hit;
        apb_hit = (32'(regs_tbl_fsp) == f) && (32'(regs_tbl_index) == k);
        read_hit = apb_wb_store && apb_wb_pos_q.in_dflt && (32'(apb_wb_pos_q.fsp) == f)
                   && (32'(apb_wb_pos_q.kind) == k);
        scrub_hit = scrub_dflt_write && (32'(scrub_fsp) == f) && (32'(scrub_kind) == k);
        row_hit = (32'(dfi_regs_active_fsp) == f);
        dflt_load[f][k] = 1'b0;
        dflt_next[f][k] = apb_write_cw;
        if (apb_dflt_write && apb_hit) begin
          dflt_load[f][k] = 1'b1;
        end else if (row_hit && safe_regs_fault && row_double[k]) begin
          dflt_load[f][k] = 1'b1;
          dflt_next[f][k] = KIND_RESET_CW[k];
        end else if (row_hit && row_single[k]) begin
          dflt_load[f][k] = 1'b1;
          dflt_next[f][k] = row_fixed_cw[k];
        end else if (read_hit && apb_wb_repair_q) begin
          dflt_load[f][k] = 1'b1;
          dflt_next[f][k] = KIND_RESET_CW[k];
        end else if (read_hit) begin
          dflt_load[f][k] = 1'b1;
          dflt_next[f][k] = apb_wb_cw_q;
        end else if (scrub_hit && scrub_s2_double_q) begin
          dflt_load[f][k] = 1'b1;
          dflt_next[f][k] = KIND_RESET_CW[k];
        end else if (scrub_hit && scrub_s2_single_q) begin
          dflt_load[f][k] = 1'b1;
          dflt_next[f][k] = scrub_s2_fixed_cw_q;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NUM_FSP; f++) begin
        for (int unsigned k = 0; k < NUM_KINDS; k++) begin
          dflt_cw_q[f][k] <= KIND_RESET_CW[k];
        end
      end
    end else begin
      for (int unsigned f = 0; f < NUM_FSP; f++) begin
        for (int unsigned k = 0; k < NUM_KINDS; k++) begin
          if (dflt_load[f][k]) begin
            dflt_cw_q[f][k] <= dflt_next[f][k];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // ERROR REPORTS
  // ---------------------------------------------------------------------
  always_comb begin
    regs_safe_mrt_ue = '0;
    if (eng_double) begin
      regs_safe_mrt_ue.valid = 1'b1;
      regs_safe_mrt_ue.index = SLOT_W'(eng_regs_mrt_rd_idx);
    end else if (apb_mrt_double) begin
      regs_safe_mrt_ue.valid = 1'b1;
      regs_safe_mrt_ue.index = regs_tbl_index;
    end else if (scrub_mrt_double) begin
      regs_safe_mrt_ue.valid = 1'b1;
      regs_safe_mrt_ue.index = SLOT_W'(scrub_s2_pos_q.entry);
    end
  end

  always_comb begin
    regs_safe_dflt_ue = '0;
    if (apb_dflt_double) begin
      regs_safe_dflt_ue.valid = 1'b1;
      regs_safe_dflt_ue.fsp   = regs_tbl_fsp;
      regs_safe_dflt_ue.index = regs_tbl_index;
    end else if (scrub_dflt_double) begin
      regs_safe_dflt_ue.valid = 1'b1;
      regs_safe_dflt_ue.fsp   = scrub_s2_pos_q.fsp;
      regs_safe_dflt_ue.index = SLOT_W'(scrub_s2_pos_q.kind);
    end
  end

  // A word counts once. The APB and scrub write-backs count only when they land.
  logic [INC_W-1:0] dflt_sbe_inc;
  logic [INC_W-1:0] mrt_sbe_inc;
  logic [INC_W-1:0] dflt_sbe_inc_q;
  logic [INC_W-1:0] mrt_sbe_inc_q;

  always_comb begin
    dflt_sbe_inc = INC_W'(apb_wb_dflt_single) + INC_W'(scrub_dflt_single);
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      dflt_sbe_inc = dflt_sbe_inc + INC_W'(row_single[k]);
    end
    mrt_sbe_inc = INC_W'(eng_single) + INC_W'(apb_wb_mrt_single) + INC_W'(scrub_mrt_single);
  end

  // The counts leave registered, because the decoders, the count and the saturating
  // counter behind them form the longest path of the block. A correction therefore
  // reaches SBE_COUNT one cycle after its write-back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dflt_sbe_inc_q <= '0;
      mrt_sbe_inc_q  <= '0;
    end else begin
      dflt_sbe_inc_q <= dflt_sbe_inc;
      mrt_sbe_inc_q  <= mrt_sbe_inc;
    end
  end

  assign tbl_regs_dflt_sbe_inc = dflt_sbe_inc_q;
  assign tbl_regs_mrt_sbe_inc  = mrt_sbe_inc_q;

endmodule
