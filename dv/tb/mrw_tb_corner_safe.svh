// ---------------------------------------------------------------------
// LOCKSTEP MISMATCHES AND THE SAFE STATE
// ---------------------------------------------------------------------
localparam logic [15:0] CORNER_TRAIN_OPS = (16'(1) << CMD_MRW) | (16'(1) << CMD_GATE_PROBE);

function automatic int corner_probes_seen();
  int count;
  count = 0;
  foreach (q_cmd[i]) if (q_cmd[i].op == CMD_GATE_PROBE) count++;
  return count;
endfunction

// Wait until a number of gate probes of the running training have been taken
task automatic corner_wait_probes(int count, output bit ok);
  longint start;
  start = cycle;
  while (corner_probes_seen() < count && cycle - start < CORNER_HS_BOUND) @(posedge clk);
  ok = corner_probes_seen() >= count;
  if (!ok)
    fail($sformatf("training showed %0d gate probes, waited for %0d", corner_probes_seen(), count
         ));
endtask

task automatic corner_expect_status(string what, int f, bit fault_bit);
  logic [31:0] status;
  apb_read(REG_STATUS, status);
  check_eq($sformatf("%s: STATUS.ACTIVE_FSP", what), longint'(status[10:8]), longint'(f));
  check_eq($sformatf("%s: STATUS.FAULT", what), longint'(status[1]), longint'(fault_bit));
  check_eq($sformatf("%s: STATUS.DFI_COMPLETE", what), longint'(status[11]), 1);
endtask

// Sets every default of set point f that reaches the trim bus or an MRW apart from set point 0
task automatic corner_distinct_defaults(int f);
  int kinds[$];
  kinds = '{
      int'(KIND_CA_DLY),
      int'(KIND_CA_VREF),
      int'(KIND_WR_VREF),
      int'(KIND_WL_DQS),
      int'(KIND_GATE),
      int'(KIND_RD_VREF),
      int'(KIND_RD_DQ),
      int'(KIND_WR_DQ)
  };
  foreach (kinds[i]) begin
    int kind;
    logic [15:0] value;
    kind = kinds[i];
    do begin
      case (kind)
        int'(KIND_CA_VREF), int'(KIND_WR_VREF), int'(KIND_RD_VREF):
        value = 16'($urandom_range(127));
        int'(KIND_GATE): value = {8'($urandom_range(6)), 8'($urandom_range(T - 1))};
        default: value = {8'($urandom_range(2)), 8'($urandom_range(T - 1))};
      endcase
    end while (value == dflt[0][kind]);
    dflt[f][kind] = value;
    apb_write(dflt_addr(f, kind), {16'h0, value});
  end
endtask

// ---------------------------------------------------------------------
// LS_MID_FREQ
// ---------------------------------------------------------------------
task automatic corner_ls_mid_freq();
  logic   [15:0] words[NUM_CH][SLOTS];
  longint        at;
  bit            ok;
  corner_boot(2);
  corner_train(0, 1, 0);

  // Upset while set point 1 trains after the fall of dfi_init_start
  q_wr.delete();
  q_cmd.delete();
  q_gate.delete();
  trim_wr_allowed = 1;
  allowed_ops     = CORNER_TRAIN_OPS;
  corner_hs_start(1, $urandom_range(30, 2), 1);
  corner_wait_probes($urandom_range(40, 1), ok);
  if (!ok) return;
  @(posedge clk);
  #1;
  corner_upset(1'($urandom_range(1)), at);
  corner_default_words(1, -1, words);
  corner_expect_safe("mismatch mid frequency change", at, words);
  corner_hs_end("mismatch mid frequency change");
  corner_check_bus("mismatch mid frequency change, handshake complete", words);
  corner_no_write_after("mismatch mid frequency change", corner_fault_cycle);
  corner_expect_info("mismatch mid frequency change", int'(CAUSE_LOCKSTEP), 1, -1, -1);
  corner_expect_status("mismatch mid frequency change", 1, 1);
  corner_expect_sp_valid("mismatch mid frequency change", 32'h1, 32'h3);
  corner_hold("mismatch mid frequency change", words, 300);
  trim_wr_allowed = 0;

  // Clear and retrain the target
  corner_clear_fault();
  corner_train(1, 0, 0);
endtask

// ---------------------------------------------------------------------
// LS_IN_WINDOW
// ---------------------------------------------------------------------
task automatic corner_ls_in_window();
  logic   [15:0] words [NUM_CH][SLOTS];
  longint        at;
  longint        start;
  bit            ok;
  int            ch;
  int            lane;
  corner_boot(1);
  corner_default_words(0, -1, words);

  // Upset during the first training
  trim_wr_allowed    = 1;
  allowed_ops        = CORNER_TRAIN_OPS;
  drv_dfi_frequency  = 5'd0;
  drv_dfi_init_start = 1'b1;
  repeat (SWEEP_CYCLES + $urandom_range(20, 2)) @(posedge clk);
  drv_dfi_init_start = 1'b0;
  corner_wait_probes($urandom_range(60, 1), ok);
  if (!ok) return;
  @(posedge clk);
  #1;
  corner_upset(1'($urandom_range(1)), at);
  corner_expect_safe("mismatch in training", at, words);
  corner_hs_end("mismatch in training");
  corner_check_bus("mismatch in training, handshake complete", words);
  corner_no_write_after("mismatch in training", corner_fault_cycle);
  corner_expect_info("mismatch in training", int'(CAUSE_LOCKSTEP), 0, -1, -1);
  corner_expect_sp_valid("mismatch in training", 32'h0, 32'hF);
  trim_wr_allowed = 0;
  allowed_ops     = '0;
  corner_clear_fault();
  corner_train(0, 0, 0);

  // Upset with a ctrlupd window open and a gate step pending
  ch   = $urandom_range(NUM_CH - 1);
  lane = $urandom_range(L - 1);
  apb_write(REG_CTRL, 32'h4);
  corner_gate_pending(ch, lane, 1'($urandom_range(1)), ok);
  if (!ok) return;
  @(negedge clk);
  corner_ctrlupd_req[ch] = 1'b1;
  start = cycle;
  while (dfi_ctrlupd_ack[ch] !== 1'b1 && cycle - start < 2000) @(posedge clk);
  if (dfi_ctrlupd_ack[ch] !== 1'b1) begin
    fail($sformatf("ch %0d: no ctrlupd_ack with a gate step pending", ch));
    return;
  end
  #1;
  corner_upset(1'($urandom_range(1)), at);
  corner_expect_safe("mismatch in an update window", at, words);

  // The request stays up, and no window opens under the fault
  repeat (2) @(posedge clk);
  repeat (300) begin
    @(posedge clk);
    if (dfi_ctrlupd_ack[ch] !== 1'b0) begin
      fail($sformatf("ch %0d: ctrlupd_ack high under the fault", ch));
      break;
    end
    if (dfi_phyupd_req !== '0) begin
      fail("phyupd_req high under the fault");
      break;
    end
    if (!corner_bus_matches(words)) begin
      corner_check_bus("mismatch in an update window: trim bus moved", words);
      break;
    end
  end
  @(negedge clk);
  corner_ctrlupd_req[ch] = 1'b0;
  @(posedge clk);
  corner_expect_info("mismatch in an update window", int'(CAUSE_LOCKSTEP), 0, -1, -1);
  corner_expect_sp_valid("mismatch in an update window", 32'h0, 32'h1);
  apb_write(REG_CTRL, 32'h0);
endtask

// ---------------------------------------------------------------------
// CLEAR_AND_FAULT
// ---------------------------------------------------------------------
task automatic corner_clear_and_fault();
  logic   [15:0] words      [NUM_CH][SLOTS];
  logic   [31:0] rdata;
  bit            slverr;
  int            waits;
  bit            aborted;
  longint        at;
  int            latency;
  int            clear_edge;
  int            call_edge;
  int            flip_edge;
  int            ch;
  int            slot;
  bit            met;
  bit            dropped;
  corner_boot(1);
  corner_train(0, 1, 0);
  corner_default_words(0, -1, words);

  // Edges from a double flip in an active word to its report
  ch   = $urandom_range(NUM_CH - 1);
  slot = corner_random_slot(1);
  @(posedge clk);
  #1;
  corner_flip_active(ch, slot, corner_two_bit_mask());
  at      = cycle;
  latency = -1;
  for (int edge_count = 1; edge_count <= CORNER_SAFE_BOUND; edge_count++) begin
    @(posedge clk);
    if (dut.drv_safe_active_ue.valid === 1'b1) begin
      latency = edge_count;
      break;
    end
  end
  if (latency < 0) begin
    fail("double flip in an active word never reported");
    return;
  end
  corner_expect_safe("uncorrectable active word", at, words);
  corner_expect_info("uncorrectable active word", int'(CAUSE_ACTIVE), 0, ch, slot);

  // Edges from the start of a FAULT_CLEAR write to the clear pulse
  clear_edge = -1;
  @(posedge clk);
  fork
    apb_xfer(1, REG_COMMAND, 32'h1, 4'hF, rdata, slverr, waits, aborted);
    for (int edge_count = 1; edge_count < 20; edge_count++) begin
      @(posedge clk);
      if (dut.regs_safe_clear === 1'b1) begin
        clear_edge = edge_count;
        break;
      end
    end
  join
  if (clear_edge < 0) begin
    fail("FAULT_CLEAR write gave no clear pulse");
    return;
  end
  repeat (3) @(posedge clk);
  check_eq("fault after a plain FAULT_CLEAR", longint'(fault), 0);
  $display("report %0d edges after the flip, clear %0d edges after the write starts", latency,
           clear_edge);

  // Latched lockstep fault, then a new cause reported in the edge of the clear pulse
  @(posedge clk);
  #1;
  corner_upset(0, at);
  corner_expect_safe("mismatch before the clear", at, words);
  corner_expect_info("mismatch before the clear", int'(CAUSE_LOCKSTEP), 0, -1, -1);
  apb_write(REG_IRQ_STATUS, 32'h3F);
  repeat (4) @(posedge clk);
  ch        = $urandom_range(NUM_CH - 1);
  slot      = corner_random_slot(1);
  call_edge = (latency > clear_edge) ? latency - clear_edge : 0;
  flip_edge = call_edge + clear_edge - latency;
  met       = 0;
  dropped   = 0;
  @(posedge clk);
  fork
    begin
      repeat (call_edge) @(posedge clk);
      apb_xfer(1, REG_COMMAND, 32'h1, 4'hF, rdata, slverr, waits, aborted);
    end
    begin
      repeat (flip_edge) @(posedge clk);
      #1;
      corner_flip_active(ch, slot, corner_two_bit_mask());
    end
    for (int edge_count = 1; edge_count <= call_edge + clear_edge + 100; edge_count++) begin
      @(posedge clk);
      if (dut.regs_safe_clear === 1'b1 && dut.drv_safe_active_ue.valid === 1'b1) met = 1;
      if (fault !== 1'b1) dropped = 1;
    end
  join
  if (!met) fail("stimulus missed: clear pulse and the new report were not in one edge");
  if (dropped) fail("fault output dropped although a new cause came with FAULT_CLEAR");
  corner_check_bus("new fault with the clear", words);
  corner_expect_info("new fault with the clear", int'(CAUSE_ACTIVE), 0, ch, slot);
  corner_expect_sp_valid("new fault with the clear", 32'h0, 32'h1);

  // A plain clear then recovers, and the set point retrains
  corner_clear_fault();
  corner_train(0, 0, 0);
endtask

// ---------------------------------------------------------------------
// FAULT_THEN_SWITCH
// ---------------------------------------------------------------------
task automatic corner_fault_then_switch();
  logic   [15:0] words0[NUM_CH][SLOTS];
  logic   [15:0] words1[NUM_CH][SLOTS];
  longint        at;
  corner_boot(2);
  corner_distinct_defaults(1);
  corner_train(0, 1, 0);
  corner_default_words(0, -1, words0);
  corner_default_words(1, -1, words1);

  // Mismatch at set point 0
  @(posedge clk);
  #1;
  corner_upset(1'($urandom_range(1)), at);
  corner_expect_safe("mismatch at set point 0", at, words0);
  corner_expect_info("mismatch at set point 0", int'(CAUSE_LOCKSTEP), 0, -1, -1);
  corner_expect_sp_valid("mismatch at set point 0", 32'h0, 32'h3);

  // Frequency change under the fault loads the target's defaults and trains nothing
  q_cmd.delete();
  allowed_ops = 16'(1) << CMD_MRW;
  corner_hs_start(1, $urandom_range(30, 2), 1);
  corner_hs_end("handshake to set point 1 under the fault");
  corner_check_bus("handshake to set point 1 under the fault", words1);
  corner_expect_status("handshake to set point 1 under the fault", 1, 1);
  corner_expect_sp_valid("handshake to set point 1 under the fault", 32'h0, 32'h3);
  corner_hold("handshake to set point 1 under the fault", words1, 200);
  allowed_ops = '0;
  q_cmd.delete();

  // After the clear, set point 0 trains again
  corner_clear_fault();
  corner_train(0, 0, 0);
  corner_expect_sp_valid("set point 0 retrained", 32'h1, 32'h3);
endtask

// ---------------------------------------------------------------------
// SWITCH_THEN_MISMATCH
// ---------------------------------------------------------------------
longint corner_switch_cycle;  // last change of the active set point
logic [FSP_W-1:0] corner_last_fsp;

always @(posedge clk) begin
  if (dut.dfi_safe_active_fsp !== corner_last_fsp) corner_switch_cycle <= cycle;
  corner_last_fsp <= dut.dfi_safe_active_fsp;
end

// Upset near the handshake from set point src to dst: 0 and 1 are one and two cycles before
// the block sees dfi_init_start rise, 2 and 3 one cycle before and after it sees the fall
task automatic corner_switch_round(int variant, int src, int dst, ref int hits);
  logic   [15:0] words       [NUM_CH][SLOTS];
  logic   [31:0] valid;
  longint        at;
  longint        fault_at;
  longint        switch_at;
  longint        round_start;
  int            info_fsp;
  string         what;
  round_start = cycle;
  what = $sformatf("upset variant %0d, set point %0d to %0d", variant, src, dst);
  q_wr.delete();
  q_cmd.delete();
  allowed_ops     = CORNER_TRAIN_OPS;
  trim_wr_allowed = 0;
  @(posedge clk);
  if (variant == 1) begin
    #1;
    corner_upset(0, at);
    @(posedge clk);
  end
  if (variant == 0) begin
    #1;
    corner_upset(0, at);
  end
  freq_hs            = 1;
  drv_dfi_frequency  = 5'(dst);
  drv_dfi_init_start = 1'b1;
  @(posedge clk);
  drv_dfi_frequency = 5'($urandom);
  @(posedge clk);
  if (variant == 2) begin
    #1;
    corner_upset(0, at);
  end
  drv_dfi_init_start = 1'b0;
  if (variant == 3) begin
    @(posedge clk);
    #1;
    corner_upset(0, at);
  end
  while (fault !== 1'b1 && cycle - at <= CORNER_SAFE_BOUND) @(posedge clk);
  if (fault !== 1'b1) begin
    fail($sformatf("%s: no fault within %0d cycles", what, CORNER_SAFE_BOUND));
    return;
  end
  corner_hs_end(what);
  fault_at  = corner_fault_cycle;
  switch_at = corner_switch_cycle;
  $display("[%0d] %s: upset %0d, active set point changed %0d, fault %0d", cycle, what, at,
           switch_at, fault_at);
  corner_default_words(dst, -1, words);
  corner_check_bus($sformatf("%s: handshake complete", what), words);
  corner_expect_status(what, dst, 1);
  if (switch_at < round_start) fail($sformatf("%s: active set point never changed", what));
  if (switch_at < fault_at - 1) info_fsp = dst;
  else if (switch_at > fault_at + 1) info_fsp = src;
  else info_fsp = -1;
  corner_expect_info(what, int'(CAUSE_LOCKSTEP), info_fsp, -1, -1);

  // Valid bits against the set points active in the eight cycles before the entry; the
  // source is left unchecked where it was last active at the edge of that span
  apb_read(REG_SP_VALID, valid);
  if (switch_at < fault_at) begin
    hits++;
    if (valid[dst] !== 1'b0)
      fail($sformatf(
           "%s: switch before the entry, SP_VALID 0x%0h keeps set point %0d", what, valid, dst));
    if (fault_at - switch_at <= 6 && valid[src] !== 1'b0)
      fail($sformatf(
           "%s: switch %0d cycles before the entry, SP_VALID 0x%0h keeps set point %0d",
           what,
           fault_at - switch_at,
           valid,
           src
           ));
  end else begin
    if (valid[src] !== 1'b0)
      fail($sformatf("%s: SP_VALID 0x%0h keeps the active set point %0d", what, valid, src));
    $display("%s: switch after the entry, SP_VALID 0x%0h", what, valid);
  end
  corner_no_write_after(what, fault_at);
  q_cmd.delete();
  q_wr.delete();
  allowed_ops = '0;
  corner_clear_fault();
endtask

// Both set points valid after the round, the one active returned
task automatic corner_revalidate(int active, int other, output int now_active);
  logic [31:0] valid;
  apb_read(REG_SP_VALID, valid);
  now_active = active;
  if (!valid[active]) corner_train(active, 0, 0);
  if (!valid[other]) begin
    corner_train(other, 0, 0);
    now_active = other;
  end
endtask

task automatic corner_switch_then_mismatch();
  int hits;
  int active;
  hits = 0;
  corner_boot(2);
  corner_distinct_defaults(1);
  corner_train(0, 1, 0);
  corner_train(1, 0, 0);
  active = 1;
  for (int variant = 0; variant < 4; variant++) begin
    int other;
    other = 1 - active;
    corner_switch_round(variant, active, other, hits);
    corner_revalidate(other, active, active);
  end
  if (hits == 0) fail("no round saw the active set point change before the safe-state entry");
endtask

// ---------------------------------------------------------------------
// ABORT_RECOVERY
// ---------------------------------------------------------------------

// Commands after the fault rose: at most one that was on offer before, then the recovery MRWs
task automatic corner_check_recovery(string what, int f, longint fault_at, longint done_at);
  cmd_rec_t rec  [$];
  int       next;
  foreach (q_cmd[i]) if (q_cmd[i].cycle >= fault_at) rec.push_back(q_cmd[i]);
  next = 0;
  if (rec.size() > 0 && rec[0].offer_cycle < fault_at) begin
    $display("%s: command on offer at the fault, op %0d, taken at %0d", what, rec[0].op,
             rec[0].cycle);
    next = 1;
  end
  for (int ch = 0; ch < NUM_CH; ch++) begin
    for (int k = 0; k < 4; k++) begin
      int         entry;
      logic [7:0] opcode;
      case (k)
        0: entry = int'(MRT_CBT_EXIT);
        1: entry = int'(MRT_WL_EXIT);
        2: entry = int'(MRT_CA_VREF);
        default: entry = int'(MRT_WR_VREF);
      endcase
      opcode = mrt_opcode[entry];
      if (k == 2) opcode = {mrt_opcode[entry][7], dflt[f][KIND_CA_VREF][6:0]};
      if (k == 3) opcode = {mrt_opcode[entry][7], dflt[f][KIND_WR_VREF][6:0]};
      if (next >= rec.size()) begin
        fail($sformatf("%s: recovery MRW %0d of ch %0d missing", what, k, ch));
        return;
      end
      if (rec[next].op != CMD_MRW || rec[next].ch != 2'(ch) || rec[next].addr != mrt_addr[entry] ||
        rec[next].opcode != opcode)
        fail($sformatf(
             "%s: recovery command %0d: op %0d ch %0d addr 0x%02h opcode 0x%02h, expected MRW ch %0d addr 0x%02h opcode 0x%02h",
             what,
             next,
             rec[next].op,
             rec[next].ch,
             rec[next].addr,
             rec[next].opcode,
             ch,
             mrt_addr[entry],
             opcode
             ));
      if (rec[next].cycle >= done_at)
        fail($sformatf(
             "%s: recovery command %0d taken at %0d, complete rose at %0d",
             what,
             next,
             rec[next].cycle,
             done_at
             ));
      next++;
    end
  end
  if (next < rec.size())
    fail($sformatf("%s: %0d commands after the recovery MRWs", what, rec.size() - next));
endtask

task automatic corner_abort_recovery();
  logic   [15:0] words    [NUM_CH][SLOTS];
  longint        at;
  longint        fault_at;
  bit            ok;
  corner_boot(3);
  corner_train(0, 1, 0);

  // Upset in the gate step of set point 1
  q_wr.delete();
  q_cmd.delete();
  q_gate.delete();
  trim_wr_allowed = 1;
  allowed_ops     = CORNER_TRAIN_OPS;
  corner_hs_start(1, $urandom_range(30, 2), 1);
  corner_wait_probes($urandom_range(30, 1), ok);
  if (!ok) return;
  @(posedge clk);
  #1;
  corner_upset(1'($urandom_range(1)), at);
  corner_default_words(1, -1, words);
  corner_expect_safe("upset in the gate step", at, words);
  fault_at = corner_fault_cycle;
  corner_hs_end("upset in the gate step");
  corner_check_recovery("upset in the gate step", 1, fault_at, corner_complete_cycle);
  trim_wr_allowed = 0;

  // Every handshake under the fault sends them too
  q_cmd.delete();
  corner_hs_start(2, $urandom_range(30, 2), 1);
  corner_hs_end("handshake under the fault");
  corner_default_words(2, -1, words);
  corner_check_bus("handshake under the fault", words);
  corner_check_recovery("handshake under the fault", 2, 0, corner_complete_cycle);
  q_cmd.delete();
  allowed_ops = '0;
endtask
