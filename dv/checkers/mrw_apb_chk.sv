// APB4 protocol and shadow-request properties of the register file.
module mrw_apb_chk
  import mrw_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        apb_psel,
    input logic                        apb_penable,
    input logic                        apb_pwrite,
    input logic       [APB_ADDR_W-1:0] apb_paddr,
    input logic       [          31:0] apb_pwdata,
    input logic                        apb_pready,
    input logic                        apb_pslverr,
    input logic                        regs_store_req,
    input logic                        regs_store_we,
    input logic       [      CH_W-1:0] regs_store_ch,
    input logic       [     FSP_W-1:0] regs_store_fsp,
    input logic       [    SLOT_W-1:0] regs_store_slot,
    input trim_data_t                  regs_store_wdata,
    input logic                        store_regs_ack
);

  // ---------------------------------------------------------------------
  // PREVIOUS CYCLE
  // ---------------------------------------------------------------------
  logic                  pending_q;  // psel without pready
  logic                  psel_q;
  logic                  penable_q;
  logic                  pready_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic                  pwrite_q;
  logic [          31:0] pwdata_q;
  logic                  store_wait_q;  // request without ack
  logic [          31:0] store_request_q;

  logic [          31:0] store_request;
  logic                  request_held;
  logic                  access_first;
  logic                  shadow_address;

  assign store_request = 32'({
    regs_store_we, regs_store_ch, regs_store_fsp, regs_store_slot, regs_store_wdata
  });

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= 1'b0;
      psel_q          <= 1'b0;
      penable_q       <= 1'b0;
      pready_q        <= 1'b0;
      paddr_q         <= '0;
      pwrite_q        <= 1'b0;
      pwdata_q        <= '0;
      store_wait_q    <= 1'b0;
      store_request_q <= '0;
    end else begin
      pending_q       <= apb_psel && !apb_pready;
      psel_q          <= apb_psel;
      penable_q       <= apb_penable;
      pready_q        <= apb_pready;
      paddr_q         <= apb_paddr;
      pwrite_q        <= apb_pwrite;
      pwdata_q        <= apb_pwdata;
      store_wait_q    <= regs_store_req && !store_regs_ack;
      store_request_q <= store_request;
    end
  end

  assign request_held = apb_psel && (apb_paddr == paddr_q) && (apb_pwrite == pwrite_q) &&
      (apb_pwdata == pwdata_q);
  assign access_first = apb_psel && apb_penable && !penable_q;
  assign shadow_address = (apb_paddr[15:14] == REG_SHADOW_BASE[15:14]);

  // The properties stop while the asynchronous reset is low, which makes lint see a
  // synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */

  // ---------------------------------------------------------------------
  // REQUESTER
  // ---------------------------------------------------------------------
  // Address, direction and write data hold from the setup phase to the completion.
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> request_held);

  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_penable |-> apb_psel && psel_q && (!penable_q || !pready_q));

  // ---------------------------------------------------------------------
  // COMPLETER
  // ---------------------------------------------------------------------
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  // Not disabled by reset, because it is the property about reset.
  // From the edge after reset is seen, as in the DFI checker
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !apb_pready);

  // Registers, tables and the active window take exactly one wait state.
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_first && !shadow_address |-> !apb_pready ##1 apb_pready);

  // A shadow access completes three or more cycles after its access phase starts.
  a_shadow_min_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_first && shadow_address |-> !apb_pready ##1 !apb_pready ##1 !apb_pready);

  // ---------------------------------------------------------------------
  // SHADOW REQUEST
  // ---------------------------------------------------------------------
  a_store_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_wait_q |-> regs_store_req && (store_request == store_request_q));

  a_store_req_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_store_req && store_regs_ack |=> !regs_store_req);

  c_shadow_access :
  cover property (@(posedge clk) disable iff (!rst_n) regs_store_req && store_regs_ack);

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) apb_pready && apb_pslverr);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind mrw_apb_regs mrw_apb_chk u_apb_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .apb_psel        (apb_psel),
    .apb_penable     (apb_penable),
    .apb_pwrite      (apb_pwrite),
    .apb_paddr       (apb_paddr),
    .apb_pwdata      (apb_pwdata),
    .apb_pready      (apb_pready),
    .apb_pslverr     (apb_pslverr),
    .regs_store_req  (regs_store_req),
    .regs_store_we   (regs_store_we),
    .regs_store_ch   (regs_store_ch),
    .regs_store_fsp  (regs_store_fsp),
    .regs_store_slot (regs_store_slot),
    .regs_store_wdata(regs_store_wdata),
    .store_regs_ack  (store_regs_ack)
);
