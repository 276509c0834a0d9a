// Bound assertions of the shadow store: bank arbitration, APB handshake, bulk order, init done.
// disable iff reads the reset that the design flops use asynchronously.
/* verilator lint_off SYNCASYNCNET */
module mrw_trim_store_chk
  import mrw_pkg::*;
#(
    parameter int unsigned NUM_CH       = 2,
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned NUM_FSP      = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic       [NUM_CH-1:0] bank_sweep,
    input logic       [NUM_CH-1:0] bank_bulk,
    input logic       [NUM_CH-1:0] bank_mirror,
    input logic       [NUM_CH-1:0] bank_apb,
    input logic                    regs_store_req,
    input logic                    regs_store_we,
    input logic       [  CH_W-1:0] regs_store_ch,
    input logic       [ FSP_W-1:0] regs_store_fsp,
    input logic       [SLOT_W-1:0] regs_store_slot,
    input trim_data_t              regs_store_wdata,
    input logic                    store_regs_ack,
    input logic                    store_drv_bulk_valid,
    input logic       [SLOT_W-1:0] store_drv_bulk_slot,
    input logic                    store_drv_bulk_done,
    input logic                    store_init_done
);

  localparam int unsigned SLOTS_PER_FSP = SLOTS_PER_LANE * LANES_PER_CH;
  localparam int unsigned WORDS_PER_CH = LANE_WORDS * LANES_PER_CH + CH_WORDS;

  // Rest of a sweep, one bulk stream with its pipeline, the mirror budget and
  // the APB pipeline
  localparam int unsigned ACK_BOUND = NUM_FSP * SLOTS_PER_FSP + SLOTS_PER_FSP + 2
                                      + WORDS_PER_CH + 3;

  // ONE CLIENT PER BANK
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_bank
    a_one_client :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {bank_sweep[ch], bank_bulk[ch], bank_mirror[ch], bank_apb[ch]}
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
    .bank_bulk           (bank_bulk),
    .bank_mirror         (bank_mirror),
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
    .store_init_done     (store_init_done)
);
