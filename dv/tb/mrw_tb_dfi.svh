// ---------------------------------------------------------------------
// DFI HANDSHAKES AND UPDATE WINDOWS
// ---------------------------------------------------------------------
localparam logic [15:0] DF_TRAIN_OPS = (16'(1) << CMD_MRW) | (16'(1) << CMD_GATE_PROBE);

// Completion must never rise while the controller still holds dfi_init_start
bit df_start_watch;

always @(posedge clk) begin
  if (df_start_watch && rst_n && dfi_init_complete === 1'b1 && !prev_complete &&
      dfi_init_start === 1'b1)
    fail("dfi_init_complete rose with dfi_init_start high");
end

// PHY update acknowledge taken over from the random grant, one time unit after the edge
bit                upd_grant_on;
logic [NUM_CH-1:0] upd_grant;

always @(negedge clk) begin
  if (upd_grant_on) begin
    #1;
    dfi_phyupd_ack = upd_grant;
  end
end

// Edges at which each phyupd request was last seen rising and falling, -1 before the first
longint            df_req_rise [NUM_CH];
longint            df_req_fall [NUM_CH];
logic [NUM_CH-1:0] df_req_prev;

always @(posedge clk) begin
  for (int ch = 0; ch < NUM_CH; ch++) begin
    if (dfi_phyupd_req[ch] === 1'b1 && !df_req_prev[ch]) df_req_rise[ch] = cycle;
    if (dfi_phyupd_req[ch] !== 1'b1 && df_req_prev[ch]) df_req_fall[ch] = cycle;
    df_req_prev[ch] = dfi_phyupd_req[ch] === 1'b1;
  end
end

initial begin
  df_start_watch = 0;
  upd_grant_on   = 0;
  upd_grant      = '0;
  df_req_prev    = '0;
  foreach (df_req_rise[ch]) begin
    df_req_rise[ch] = -1;
    df_req_fall[ch] = -1;
  end
end

// Training of an untrained set point with dfi_init_start held long. A frequency change holds it
// for hold cycles before the job may start. The first init holds it past the end of the job,
// where completion must stay up because no new handshake starts without a fall. With raise
// set, a frequency change raises the start again during the job and keeps it up past the end of
// the training sequence, so completion has to wait for the second fall.
task automatic df_train_hold(int f, bit first, int hold, bit raise);
  longint start;
  int     extra;
  trim_wr_allowed = 1;
  allowed_ops     = DF_TRAIN_OPS;
  load_default_words(f);
  sb_done = 0;
  fork
    sb_train(f);
  join_none
  if (first) begin
    drv_dfi_frequency  = 5'(f);
    drv_dfi_init_start = 1'b1;
    start              = cycle;
    while (dfi_init_complete !== 1'b1 && cycle - start < 200000) @(posedge clk);
    if (dfi_init_complete !== 1'b1) fail("first init never completed");
    @(posedge clk);
    snapshot_trims();
    repeat (hold) begin
      @(posedge clk);
      if (dfi_init_complete !== 1'b1) fail("dfi_init_complete dropped with dfi_init_start held");
      if (cmd_req_valid !== 1'b0) fail("command offered with dfi_init_start held after the job");
      if (!trims_unchanged()) fail("trim bus changed with dfi_init_start held after the job");
      if (dut.eng_drv_trim_wr.valid === 1'b1) fail("training write after the job");
    end
    drv_dfi_init_start = 1'b0;
    repeat (2) @(posedge clk);
  end else begin
    dfi_freq_start(f, hold);
    if (raise) begin
      repeat ($urandom_range(400, 20)) @(posedge clk);
      if (dfi_init_complete !== 1'b0) fail("training job ended before the second rise of the start");
      drv_dfi_init_start = 1'b1;
      start              = cycle;
      while (!sb_done && cycle - start < 200000) begin
        @(posedge clk);
        if (dfi_init_complete !== 1'b0) fail("dfi_init_complete high with dfi_init_start raised again");
      end
      extra = $urandom_range(3000, 300);
      $display("[%0d] training sequence over, dfi_init_start held %0d more cycles", cycle, extra);
      repeat (extra) begin
        @(posedge clk);
        if (dfi_init_complete !== 1'b0) fail("dfi_init_complete high with dfi_init_start raised again");
      end
      drv_dfi_init_start = 1'b0;
    end
    dfi_freq_end();
  end
  repeat (4) @(posedge clk);
  if (!sb_done) fail($sformatf("set point %0d: training ended before the expected sequence", f));
  sb_abort = 1;
  @(posedge clk);
  sb_abort = 0;
  if (q_wr.size() != 0) fail($sformatf("%0d extra training writes", q_wr.size()));
  if (q_cmd.size() != 0) fail($sformatf("%0d extra commands", q_cmd.size()));
  q_wr.delete();
  q_cmd.delete();
  q_gate.delete();
  trim_wr_allowed = 0;
  allowed_ops     = '0;
  for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) exp_shadow[f][ch][slot] = exp_word[f][ch][slot];
  check_trained(f);
endtask

// Restore MRWs at the head of the command queue
function automatic void df_check_restore_mrws(int f, string what);
  for (int ch = 0; ch < NUM_CH; ch++) begin
    for (int k = 0; k < 2; k++) begin
      int         entry;
      int         slot;
      int         index;
      logic [7:0] opcode;
      entry  = (k == 0) ? int'(MRT_CA_VREF) : int'(MRT_WR_VREF);
      slot   = (k == 0) ? SLOT_CA_VREF : SLOT_WR_VREF;
      opcode = {mrt_opcode[entry][7], exp_shadow[f][ch][slot][6:0]};
      index  = 2 * ch + k;
      if (index >= q_cmd.size()) begin
        fail($sformatf("%s: restore MRW %0d of ch %0d missing", what, k, ch));
        return;
      end
      if (q_cmd[index].op != CMD_MRW || q_cmd[index].ch != 2'(ch) ||
          q_cmd[index].addr != mrt_addr[entry] || q_cmd[index].opcode != opcode)
        fail($sformatf(
             "%s: restore MRW %0d of ch %0d: op %0d ch %0d addr 0x%02h opcode 0x%02h, expected addr 0x%02h opcode 0x%02h",
             what,
             k,
             ch,
             q_cmd[index].op,
             q_cmd[index].ch,
             q_cmd[index].addr,
             q_cmd[index].opcode,
             mrt_addr[entry],
             opcode
             ));
    end
  end
endfunction

// ---------------------------------------------------------------------
// DFI_START_HOLD
// ---------------------------------------------------------------------
task automatic df_start_hold();
  int          hold;
  int          f_bad;
  longint      fall;
  logic [31:0] irq_status;
  boot_and_setup(3);

  // First init, start held past the end of the job
  hold = $urandom_range(4000, 300);
  $display("[%0d] first init of set point 0, dfi_init_start held %0d cycles after it", cycle, hold);
  df_train_hold(0, 1, hold, 0);
  df_start_watch = 1;

  // Untrained target
  hold = $urandom_range(4000, 300);
  $display("[%0d] untrained set point 1, dfi_init_start held %0d cycles", cycle, hold);
  df_train_hold(1, 0, hold, 0);

  // Untrained target, start raised again during the job
  hold = $urandom_range(4000, 300);
  $display("[%0d] untrained set point 2, dfi_init_start held %0d cycles and raised again", cycle,
           hold);
  df_train_hold(2, 0, hold, 1);

  // Trained target: bulk load, restore MRWs and the closing pass, all after the fall
  hold = $urandom_range(4000, 300);
  $display("[%0d] trained set point 0, dfi_init_start held %0d cycles", cycle, hold);
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
  allowed_ops     = DF_TRAIN_OPS;
  trim_wr_allowed = 1;
  dfi_freq_start(0, hold);
  fall = cycle;
  dfi_freq_end();
  trim_wr_allowed = 0;
  allowed_ops     = '0;
  if (complete_rise_cycle <= fall)
    fail($sformatf("restore complete at %0d, start fell at %0d", complete_rise_cycle, fall));
  foreach (q_cmd[i])
  if (q_cmd[i].offer_cycle <= fall)
    fail($sformatf("restore command %0d offered at %0d, start fell at %0d", i,
                   q_cmd[i].offer_cycle, fall));
  foreach (q_wr[i])
  if (q_wr[i].cycle <= fall)
    fail($sformatf("restore trim write at %0d, start fell at %0d", q_wr[i].cycle, fall));
  df_check_restore_mrws(0, "restore after a long start");
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
  apb_expect(REG_STATUS, 32'h0000_0801, 32'h0000_0F0F, "STATUS after restore");
  apb_write(REG_IRQ_STATUS, 32'h3F);

  // Out-of-range target
  f_bad = $urandom_range(31, NUM_FSP);
  hold  = $urandom_range(4000, 300);
  $display("[%0d] index %0d, dfi_init_start held %0d cycles", cycle, f_bad, hold);
  dfi_freq_start(f_bad, hold);
  fall = cycle;
  dfi_freq_end();
  if (complete_rise_cycle <= fall)
    fail($sformatf("out-of-range complete at %0d, start fell at %0d", complete_rise_cycle, fall));
  if (q_cmd.size() != 0) fail("commands during an out-of-range handshake");
  if (!trims_unchanged()) fail("trim bus changed during an out-of-range handshake");
  apb_read(REG_IRQ_STATUS, irq_status);
  check_eq("IRQ_STATUS.FREQ_ERR after an out-of-range index", longint'(irq_status[3]), 1);
  apb_write(REG_IRQ_STATUS, 32'h3F);
  df_start_watch = 0;
endtask

// ---------------------------------------------------------------------
// PHYUPD_WINDOW
// ---------------------------------------------------------------------

task automatic df_phyupd_window();
  int          resp;
  int          interval;
  int          high;
  int          delay    [NUM_CH];
  longint      rise     [NUM_CH];
  longint      fall     [NUM_CH];
  bit          done     [NUM_CH];
  longint      start;
  bit          all_done;
  boot_and_setup(1);
  train_and_check(0, 1);
  resp     = $urandom_range(200, 40);
  interval = 16'h2000;
  apb_write(fsp_addr(0, FSP_UPD_CFG), {8'h0, 12'h040, 12'(resp)});
  apb_write(fsp_addr(0, FSP_TRACK_CFG), {16'h0040, 16'(interval)});
  apb_write(REG_PHYUPD_TO, 32'h0);
  apb_write(REG_IRQ_STATUS, 32'h3F);
  allowed_ops     = '1;
  trim_wr_allowed = 0;
  upd_grant_on    = 1;
  upd_grant       = '0;
  ctrl_track_en   = 1;
  q_cmd.delete();
  start = cycle;
  apb_write(REG_CTRL, 32'h2);

  // Every channel is due at the start of the run and acknowledged within TPHYUPD_RESP:
  // one window each, no time-out
  for (int c = 0; c < NUM_CH; c++) begin
    delay[c] = $urandom_range(resp - 4, 0);
    rise[c]  = -1;
    done[c]  = 0;
  end
  all_done = 0;
  while (!all_done && cycle - start < 60000) begin
    @(posedge clk);
    all_done = 1;
    for (int c = 0; c < NUM_CH; c++) begin
      if (rise[c] < 0 && dfi_phyupd_req[c] === 1'b1) begin
        rise[c] = cycle;
        $display("[%0d] ch %0d phyupd request, acknowledged after %0d cycles", cycle, c, delay[c]);
      end
      if (rise[c] >= 0 && !done[c]) begin
        if (upd_grant[c] !== 1'b1 && dfi_phyupd_req[c] !== 1'b1) begin
          fail($sformatf("ch %0d: dfi_phyupd_req dropped before TPHYUPD_RESP", c));
          done[c] = 1;
        end else if (upd_grant[c] !== 1'b1 && cycle - rise[c] >= delay[c]) begin
          upd_grant[c] = 1'b1;
        end else if (upd_grant[c] === 1'b1 && dfi_phyupd_req[c] !== 1'b1) begin
          upd_grant[c] = 1'b0;
          done[c]      = 1;
        end
      end
      if (!done[c]) all_done = 0;
    end
  end
  upd_grant = '0;
  for (int c = 0; c < NUM_CH; c++)
    if (!done[c]) fail($sformatf("ch %0d: no granted phyupd window that closed within 60000 cycles", c));
  repeat (4) @(posedge clk);
  apb_expect(REG_PHYUPD_TO, 32'h0, 32'h0000_FFFF, "PHYUPD_TIMEOUTS after granted windows");
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'h10, "IRQ_STATUS.PHYUPD_TIMEOUT after granted windows");

  // Withheld at the next due time: every request high exactly TPHYUPD_RESP, one count each
  for (int c = 0; c < NUM_CH; c++) begin
    rise[c] = -1;
    fall[c] = -1;
  end
  all_done = 0;
  start    = cycle;
  while (!all_done && cycle - start < 2 * interval) begin
    @(posedge clk);
    all_done = 1;
    for (int c = 0; c < NUM_CH; c++) begin
      if (rise[c] < 0 && dfi_phyupd_req[c] === 1'b1) rise[c] = cycle;
      if (rise[c] >= 0 && fall[c] < 0 && dfi_phyupd_req[c] !== 1'b1) fall[c] = cycle;
      if (fall[c] < 0) all_done = 0;
    end
  end
  for (int c = 0; c < NUM_CH; c++) begin
    if (fall[c] < 0) begin
      fail($sformatf("ch %0d: no withheld phyupd request rose and fell", c));
      continue;
    end
    high = int'(fall[c] - rise[c]);
    $display("[%0d] ch %0d withheld request high for %0d cycles from %0d", cycle, c, high, rise[c]);
    if (high != resp)
      fail($sformatf("ch %0d: withheld phyupd request high %0d cycles, TPHYUPD_RESP %0d", c, high,
                     resp));
  end
  repeat (NUM_CH + 4) @(posedge clk);
  apb_expect(REG_PHYUPD_TO, 32'(NUM_CH), 32'h0000_FFFF, "PHYUPD_TIMEOUTS after withheld acks");
  apb_expect(REG_IRQ_STATUS, 32'h10, 32'h10, "IRQ_STATUS.PHYUPD_TIMEOUT after withheld acks");

  apb_write(REG_CTRL, 32'h0);
  repeat (4) @(posedge clk);
  ctrl_track_en = 0;
  upd_grant_on  = 0;
  allowed_ops   = '0;
endtask

// ---------------------------------------------------------------------
// RECOVERY_TIMEOUT
// ---------------------------------------------------------------------
task automatic df_recovery_timeout();
  int              limit;
  int              index;
  int              bit_index;
  int              held_ch;
  longint          fault_at;
  longint          offer_start;
  longint          start;
  bit              offered;
  logic     [ 3:0] held_op;
  logic     [ 1:0] held_chan;
  logic     [ 7:0] held_addr;
  logic     [ 7:0] held_opcode;
  logic            held_last;
  logic [BEAT_W-1:0] held_data;
  logic     [31:0] status;
  corner_running = 1;
  boot_and_setup(2);
  train_and_check(0, 1);
  limit = $urandom_range(400, 150);
  apb_write(fsp_addr(1, FSP_STEP_LIMIT), 32'(limit));
  $display("set point 1 STEP_LIMIT %0d", limit);

  // Upset early in the gate step of set point 1, then cmd_req_ready held low
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
  trim_wr_allowed = 1;
  allowed_ops     = DF_TRAIN_OPS;
  dram_ready_pct  = 100;
  dfi_freq_start(1, $urandom_range(30, 3));
  start = cycle;
  while (q_cmd.size() < 1 && cycle - start < 2000) @(posedge clk);
  if (q_cmd.size() < 1) fail("no command of the training of set point 1");
  dram_ready_pct = 0;
  repeat ($urandom_range(3)) @(posedge clk);
  #2;
  fault_expected                    = 1;
  dut.u_lockstep_chk.fault_injected = 1'b1;
  index                             = $urandom_range(UPSET_VARS - 1);
  bit_index                         = $urandom_range(upset_width(index) - 1);
  $display("[%0d] upset engine A %s bit %0d", cycle, upset_name(index), bit_index);
  upset(0, index, bit_index);
  start = cycle;
  while (fault !== 1'b1 && cycle - start < 200) @(posedge clk);
  if (fault !== 1'b1) begin
    fail("no safe state within 200 cycles of the upset");
    return;
  end
  fault_at = cycle;

  // The offer stays put through the timeout and after it
  offered     = 0;
  offer_start = -1;
  start       = cycle;
  while (cycle - start < limit + 2000) begin
    @(posedge clk);
    if (cmd_req_valid === 1'b1 && !offered) begin
      offered     = 1;
      offer_start = offer_pending ? offer_cycle : cycle;
      held_op     = cmd_req_op;
      held_chan   = cmd_req_ch;
      held_addr   = cmd_req_mr_addr;
      held_opcode = cmd_req_mr_opcode;
      held_last   = cmd_req_last;
      held_data   = cmd_req_data;
    end else if (offered) begin
      if (cmd_req_valid !== 1'b1) fail("cmd_req_valid dropped while ready was low");
      else if (cmd_req_op !== held_op || cmd_req_ch !== held_chan ||
               cmd_req_mr_addr !== held_addr || cmd_req_mr_opcode !== held_opcode ||
               cmd_req_last !== held_last || cmd_req_data !== held_data)
        fail("command payload changed while ready was low");
    end
    if (dfi_init_complete === 1'b1) break;
  end
  if (dfi_init_complete !== 1'b1) begin
    fail($sformatf("handshake not complete %0d cycles after the fault, STEP_LIMIT %0d",
                   cycle - fault_at, limit));
    return;
  end
  freq_hs = 0;
  if (!offered) begin
    fail("no command on offer during the recovery");
    return;
  end
  $display("[%0d] complete; op %0d ch %0d on offer since %0d", cycle, held_op, held_chan,
           offer_start);
  if (cycle - offer_start < limit)
    fail($sformatf("handshake completed %0d cycles into the offer, STEP_LIMIT %0d",
                   cycle - offer_start, limit));
  held_ch = int'(held_chan);

  // Still on offer after the handshake, then taken, then nothing more
  repeat ($urandom_range(200, 20)) begin
    @(posedge clk);
    if (cmd_req_valid !== 1'b1 || cmd_req_op !== held_op || cmd_req_ch !== held_chan ||
        cmd_req_mr_addr !== held_addr || cmd_req_mr_opcode !== held_opcode ||
        cmd_req_data !== held_data)
      fail("command on offer not held after the timeout");
  end
  q_cmd.delete();
  dram_ready_pct = 100;
  start          = cycle;
  while (q_cmd.size() == 0 && cycle - start < 200) @(posedge clk);
  if (q_cmd.size() == 0) fail("held command not taken once ready returned");
  repeat (300) @(posedge clk);
  if (q_cmd.size() != 1)
    fail($sformatf("%0d commands after ready returned, expected the held one only", q_cmd.size()));

  apb_read(REG_TRAIN_STATUS, status);
  $display("TRAIN_STATUS 0x%08h", status);
  check_eq("TRAIN_STATUS.timeout", longint'(status[8]), 1);
  check_eq("TRAIN_STATUS step errors", longint'(status[7:0]), 0);
  check_eq("TRAIN_STATUS timeout channel", longint'(status[10:9]), longint'(held_ch));
  check_eq("TRAIN_STATUS set point", longint'(status[14:12]), 1);
  apb_read(REG_STATUS, status);
  check_eq("STATUS.FAULT", longint'(status[1]), 1);
  check_eq("STATUS.ACTIVE_FSP", longint'(status[10:8]), 1);
  trim_wr_allowed = 0;
  allowed_ops     = '0;
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
endtask

// The tests run in a process of their own, as the fault tests do
string df_test;
event  df_test_go;
event  df_test_done;

initial begin
  forever begin
    @(df_test_go);
    case (df_test)
      "dfi_start_hold":   df_start_hold();
      "phyupd_window":    df_phyupd_window();
      "recovery_timeout": df_recovery_timeout();
      default:            fail($sformatf("unknown DFI test %s", df_test));
    endcase
    ->df_test_done;
  end
end

task automatic dfi_tests(input string name, output bit ran);
  ran = name inside {"dfi_start_hold", "phyupd_window", "recovery_timeout"};
  if (ran) begin
    df_test = name;
    ->df_test_go;
    @(df_test_done);
  end
endtask
