// Bound assertions of the shadow store: arbitration, APB handshake, bulk order, init done, repair, scrub.
// disable iff reads the reset that the design flops use asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mrw_trim_store_chk
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    parameter  int unsigned NUM_FSP      = 4,
    localparam int unsigned ADDR_W       = $clog2(NUM_FSP * SLOTS_PER_LANE * LANES_PER_CH)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CH-1:0] bank_sweep,
    input logic [NUM_CH-1:0] bank_repair,
    input logic [NUM_CH-1:0] bank_bulk,
    input logic [NUM_CH-1:0] bank_mirror,
    input logic [NUM_CH-1:0] bank_scrub,
    input logic [NUM_CH-1:0] bank_scrub_wb,
    input logic [NUM_CH-1:0] bank_apb,
    input logic regs_store_req,
    input logic regs_store_we,
    input logic [CH_W-1:0] regs_store_ch,
    input logic [FSP_W-1:0] regs_store_fsp,
    input logic [SLOT_W-1:0] regs_store_slot,
    input trim_data_t regs_store_wdata,
    input logic store_regs_ack,
    input logic store_drv_bulk_valid,
    input logic [SLOT_W-1:0] store_drv_bulk_slot,
    input logic store_drv_bulk_done,
    input logic store_init_done,
    input logic sweep_active_q,
    input ue_report_t safe_store_repair,
    input logic [NUM_CH-1:0] ram_en,
    input logic [NUM_CH-1:0] ram_we,
    input logic [NUM_CH-1:0][ADDR_W-1:0] ram_addr,
    input trim_cw_t [NUM_CH-1:0] ram_wdata,
    input trim_cw_t [NUM_CH-1:0] ram_rdata
);

  localparam int unsigned SLOTS_PER_FSP = SLOTS_PER_LANE * LANES_PER_CH;
  localparam int unsigned WORDS_PER_CH = LANE_WORDS * LANES_PER_CH + CH_WORDS;

  // Rest of a sweep, one bulk stream with a repair stall per slot and its
  // pipeline, the repairs of the stream's last two reads, the mirror budget and
  // the APB pipeline
  // the mirror budget, one scrub step with the stream stall it can cause, and
  // the APB pipeline
  localparam int unsigned ACK_BOUND = NUM_FSP * SLOTS_PER_FSP + 2 * SLOTS_PER_FSP + 2 + 2
                                      + WORDS_PER_CH + 3 + 3;

  // Cycles from the decode of a failing read to its repair write: report, then
  // the safe state's register, then the write in the cycle the repair arrives
  localparam int unsigned REPAIR_BOUND = 2;

  // ONE CLIENT PER BANK
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_bank
    a_one_client :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {
          bank_sweep[ch],
          bank_repair[ch],
          bank_bulk[ch],
          bank_mirror[ch],
          bank_scrub[ch],
          bank_scrub_wb[ch],
          bank_apb[ch]
        }
    ))
    else $error("bank %0d serves more than one client", ch);
  end

  // APB REQUEST HELD UNTIL ACK
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_store_req && !store_regs_ack |=> regs_store_req
      && $stable(
      {regs_store_we, regs_store_ch, regs_store_fsp, regs_store_slot, regs_store_wdata}
  ))
  else $error("APB shadow request dropped or changed before its ack");

  a_ack_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) store_regs_ack |-> regs_store_req)
  else $error("shadow ack without a request");

  // APB ACK WITHIN BOUND
  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      regs_store_req
  ) |-> ##[1:ACK_BOUND] store_regs_ack)
  else $error("APB shadow access not acked within %0d cycles", ACK_BOUND);

  // BULK SLOTS STRICTLY INCREASING
  logic              stream_seen_q;
  logic [SLOT_W-1:0] stream_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_seen_q <= 1'b0;
      stream_last_q <= '0;
    end else if (store_drv_bulk_done) begin
      stream_seen_q <= 1'b0;
    end else if (store_drv_bulk_valid) begin
      stream_seen_q <= 1'b1;
      stream_last_q <= store_drv_bulk_slot;
    end
  end

  a_bulk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_drv_bulk_valid && stream_seen_q |-> store_drv_bulk_slot > stream_last_q)
  else $error("bulk slot %0d does not follow %0d", store_drv_bulk_slot, stream_last_q);

  a_bulk_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_drv_bulk_valid |-> 32'(store_drv_bulk_slot) < SLOTS_PER_FSP
      && slot_kind(
      store_drv_bulk_slot
  ) != KIND_NONE)
  else $error("bulk slot %0d is not a defined slot", store_drv_bulk_slot);

  // REPAIR TAKEN AT ONCE
  // Nothing queues a repair, so it must win its bank in the cycle it arrives.
  a_repair_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) safe_store_repair.valid |-> !sweep_active_q)
  else $error("repair request during the init sweep");

  a_repair_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      safe_store_repair.valid && 32'(safe_store_repair.ch) < NUM_CH
      |-> bank_repair[safe_store_repair.ch])
  else $error("repair of ch %0d not taken in the cycle it arrived", $sampled(safe_store_repair.ch));

  // FAILING READ REPAIRED
  // The read data is decoded here from the code definition, independently of the
  // store's decoder, and every uncorrectable word read from a bank must be
  // rewritten with the code of its kind's reset value within REPAIR_BOUND cycles.
  function automatic logic [4:0] syndrome(input trim_cw_t cw);
    logic [4:0] s;
    s = '0;
    for (int pos = 1; pos < TRIM_CW_W; pos++) begin
      if (cw[pos]) s = s ^ 5'(pos);
    end
    return s;
  endfunction

  function automatic logic uncorrectable(input trim_cw_t cw);
    logic [4:0] s;
    logic       p;
    s = syndrome(cw);
    p = ^cw;
    return (!p && s != '0) || (p && 32'(s) >= TRIM_CW_W);
  endfunction

  function automatic trim_cw_t encode(input trim_data_t data);
    trim_cw_t cw;
    logic [4:0] s;
    int d;
    cw = '0;
    d  = 0;
    for (int pos = 3; pos < TRIM_CW_W; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        cw[pos] = data[d];
        d++;
      end
    end
    s = syndrome(cw);
    for (int k = 0; k < 5; k++) cw[1<<k] = s[k];
    cw[0] = ^cw[TRIM_CW_W-1:1];
    return cw;
  endfunction

  function automatic trim_cw_t reset_code(input logic [ADDR_W-1:0] addr);
    trim_kind_e kind;
    kind = slot_kind(SLOT_W'(int'(addr) % SLOTS_PER_FSP));
    return (kind == KIND_NONE) ? '0 : encode(KIND_RESET_VALUE[kind]);
  endfunction

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_repair
    logic                                read_q;
    logic [      ADDR_W-1:0]             read_addr_q;
    logic                                failed;
    logic [REPAIR_BOUND-1:0]             owed_q;
    logic [REPAIR_BOUND-1:0][ADDR_W-1:0] owed_addr_q;
    logic [REPAIR_BOUND-1:0]             paid;

    assign failed = read_q && uncorrectable(ram_rdata[ch]);

    always_comb begin
      for (int k = 0; k < REPAIR_BOUND; k++) begin
        paid[k] = ram_en[ch] && ram_we[ch] && ram_addr[ch] == owed_addr_q[k]
                  && ram_wdata[ch] == reset_code(owed_addr_q[k]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q      <= 1'b0;
        read_addr_q <= '0;
        owed_q      <= '0;
        owed_addr_q <= '0;
      end else begin
        read_q         <= ram_en[ch] && !ram_we[ch];
        read_addr_q    <= ram_addr[ch];
        owed_q[0]      <= failed;
        owed_addr_q[0] <= read_addr_q;
        for (int k = 1; k < REPAIR_BOUND; k++) begin
          owed_q[k]      <= owed_q[k-1] && !paid[k-1];
          owed_addr_q[k] <= owed_addr_q[k-1];
        end
      end
    end

    a_repair_lands :
    assert property (@(posedge clk) disable iff (!rst_n)
        owed_q[REPAIR_BOUND-1] |-> paid[REPAIR_BOUND-1])
    else
      $error(
          "ch %0d address %0d read uncorrectable, not repaired within %0d cycles",
          ch,
          $sampled(
              owed_addr_q[REPAIR_BOUND-1]
          ),
          REPAIR_BOUND
      );
  end

  // SCRUB READ AND WRITE-BACK ARE ONE PAIR
  // In the cycle after a scrub read the bank does nothing but the write-back of
  // that address, and writes back exactly the corrected codeword of a word with
  // a single-bit error, worked out here from the code definition.
  function automatic logic correctable(input trim_cw_t cw);
    return (^cw) && 32'(syndrome(cw)) < TRIM_CW_W;
  endfunction

  function automatic trim_cw_t corrected(input trim_cw_t cw);
    trim_cw_t fixed;
    fixed = cw;
    fixed[syndrome(cw)] = !cw[syndrome(cw)];
    return fixed;
  endfunction

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_scrub
    logic              scrub_q;
    logic [ADDR_W-1:0] scrub_addr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_q      <= 1'b0;
        scrub_addr_q <= '0;
      end else begin
        scrub_q      <= bank_scrub[ch];
        scrub_addr_q <= ram_addr[ch];
      end
    end

    a_scrub_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_scrub[ch] |-> ram_en[ch] && !ram_we[ch])
    else $error("ch %0d scrub step without a RAM read", ch);

    a_scrub_atomic :
    assert property (@(posedge clk) disable iff (!rst_n)
        scrub_q |-> !ram_en[ch] || (ram_we[ch] && ram_addr[ch] == scrub_addr_q))
    else $error("ch %0d served another access between a scrub read and its write-back", ch);

    a_scrub_no_repair :
    assert property (@(posedge clk) disable iff (!rst_n) scrub_q |-> !safe_store_repair.valid)
    else $error("ch %0d repair arrived in a scrub write-back cycle", ch);

    a_scrub_writeback :
    assert property (@(posedge clk) disable iff (!rst_n) scrub_q && correctable(
        ram_rdata[ch]
    ) |-> ram_en[ch] && ram_we[ch] && ram_addr[ch] == scrub_addr_q && ram_wdata[ch] == corrected(
        ram_rdata[ch]
    ))
    else $error("ch %0d scrub did not write back the corrected word", ch);

    a_scrub_clean_kept :
    assert property (@(posedge clk) disable iff (!rst_n) scrub_q && !correctable(
        ram_rdata[ch]
    ) |-> !ram_en[ch])
    else $error("ch %0d scrub wrote a word without a single-bit error", ch);

    c_scrub_writeback :
    cover property (@(posedge clk) disable iff (!rst_n) scrub_q && correctable(ram_rdata[ch]));
  end

  // INIT DONE NEVER FALLS
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) store_init_done |=> store_init_done)
  else $error("store_init_done fell");

endmodule

bind mrw_trim_store mrw_trim_store_chk #(
    .NUM_CH      (NUM_CH),
    .LANES_PER_CH(LANES_PER_CH),
    .NUM_FSP     (NUM_FSP)
) u_trim_store_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .bank_sweep          (bank_sweep),
    .bank_repair         (bank_repair),
    .bank_bulk           (bank_bulk),
    .bank_mirror         (bank_mirror),
    .bank_scrub          (bank_scrub),
    .bank_scrub_wb       (bank_scrub_wb),
    .bank_apb            (bank_apb),
    .regs_store_req      (regs_store_req),
    .regs_store_we       (regs_store_we),
    .regs_store_ch       (regs_store_ch),
    .regs_store_fsp      (regs_store_fsp),
    .regs_store_slot     (regs_store_slot),
    .regs_store_wdata    (regs_store_wdata),
    .store_regs_ack      (store_regs_ack),
    .store_drv_bulk_valid(store_drv_bulk_valid),
    .store_drv_bulk_slot (store_drv_bulk_slot),
    .store_drv_bulk_done (store_drv_bulk_done),
    .store_init_done     (store_init_done),
    .sweep_active_q      (sweep_active_q),
    .safe_store_repair   (safe_store_repair),
    .ram_en              (ram_en),
    .ram_we              (ram_we),
    .ram_addr            (ram_addr),
    .ram_wdata           (ram_wdata),
    .ram_rdata           (ram_rdata)
);
