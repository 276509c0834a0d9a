// ---------------------------------------------------------------------
// EXTRA TEST TASKS
// ---------------------------------------------------------------------
localparam logic [15:0] EXTRA_TRAIN_OPS = (16'(1) << CMD_MRW) | (16'(1) << CMD_GATE_PROBE);

// Completion must never rise while the controller still holds dfi_init_start
bit extra_start_watch;

always @(posedge clk) begin
  if (extra_start_watch && rst_n && dfi_init_complete === 1'b1 && !prev_complete &&
      dfi_init_start === 1'b1)
    fail("dfi_init_complete rose with dfi_init_start high");
end

// PHY update acknowledge taken over from the random grant, one time unit after the edge
bit                extra_ack_on;
logic [NUM_CH-1:0] extra_ack;

always @(negedge clk) begin
  if (extra_ack_on) begin
    #1;
    dfi_phyupd_ack = extra_ack;
  end
end

// Edges at which each phyupd request was last seen rising and falling, -1 before the first
longint            extra_req_rise [NUM_CH];
longint            extra_req_fall [NUM_CH];
logic [NUM_CH-1:0] extra_req_prev;

always @(posedge clk) begin
  for (int ch = 0; ch < NUM_CH; ch++) begin
    if (dfi_phyupd_req[ch] === 1'b1 && !extra_req_prev[ch]) extra_req_rise[ch] = cycle;
    if (dfi_phyupd_req[ch] !== 1'b1 && extra_req_prev[ch]) extra_req_fall[ch] = cycle;
    extra_req_prev[ch] = dfi_phyupd_req[ch] === 1'b1;
  end
end

// Trim-bus moves outside a training job must sit in an open window of their channel
bit                extra_window_watch;
logic [NUM_CH-1:0] extra_open_prev;

always @(posedge clk) begin
  logic [NUM_CH-1:0] open;
  open = (dfi_ctrlupd_req & dfi_ctrlupd_ack) | (dfi_phyupd_req & dfi_phyupd_ack);
  if (extra_window_watch) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (snap_gate[ch*L*16+:L*16] !== trim_gate[ch*L*16+:L*16] && !open[ch] &&
          !extra_open_prev[ch])
        fail($sformatf("ch %0d: gate trim moved outside an update window", ch));
    end
    snap_gate = trim_gate;
  end
  extra_open_prev <= open;
end

// Shadow RAM arrays, one generate scope per channel
logic [TRIM_CW_W-1:0] extra_mem      [NUM_CH][NUM_FSP*SLOTS];
event                 extra_mem_ev;

for (genvar gch = 0; gch < NUM_CH; gch++) begin : g_extra_mem
  always @(extra_mem_ev) begin
`ifndef MRW_MACROS
    for (int i = 0; i < NUM_FSP * SLOTS; i++)
      extra_mem[gch][i] = dut.u_trim_store.g_bank[gch].u_ram.g_array.mem[i];
`else
    fail("shadow RAM backdoor not available in the macro build");
`endif
  end
end

initial begin
  extra_start_watch  = 0;
  extra_ack_on       = 0;
  extra_ack          = '0;
  extra_window_watch = 0;
  extra_open_prev    = '0;
  extra_req_prev     = '0;
  foreach (extra_req_rise[ch]) begin
    extra_req_rise[ch] = -1;
    extra_req_fall[ch] = -1;
  end
end

// Training of an untrained set point with dfi_init_start held long. A frequency change holds it
// for hold cycles before the job may start. The first init holds it past the end of the job,
// where completion must stay up because no new handshake starts without a fall. With raise
// set, a frequency change raises the start again during the job and keeps it up past the end of
// the training sequence, so completion has to wait for the second fall.
task automatic extra_train_hold(int f, bit first, int hold, bit raise);
  longint start;
  int     extra;
  trim_wr_allowed = 1;
  allowed_ops     = EXTRA_TRAIN_OPS;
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
function automatic void extra_check_restore_mrws(int f, string what);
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
task automatic extra_dfi_start_hold();
  int          hold;
  int          f_bad;
  longint      fall;
  logic [31:0] irq_status;
  boot_and_setup(3);

  // First init, start held past the end of the job
  hold = $urandom_range(4000, 300);
  $display("[%0d] first init of set point 0, dfi_init_start held %0d cycles after it", cycle, hold);
  extra_train_hold(0, 1, hold, 0);
  extra_start_watch = 1;

  // Untrained target
  hold = $urandom_range(4000, 300);
  $display("[%0d] untrained set point 1, dfi_init_start held %0d cycles", cycle, hold);
  extra_train_hold(1, 0, hold, 0);

  // Untrained target, start raised again during the job
  hold = $urandom_range(4000, 300);
  $display("[%0d] untrained set point 2, dfi_init_start held %0d cycles and raised again", cycle,
           hold);
  extra_train_hold(2, 0, hold, 1);

  // Trained target: bulk load, restore MRWs and the closing pass, all after the fall
  hold = $urandom_range(4000, 300);
  $display("[%0d] trained set point 0, dfi_init_start held %0d cycles", cycle, hold);
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
  allowed_ops     = EXTRA_TRAIN_OPS;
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
  extra_check_restore_mrws(0, "restore after a long start");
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
  extra_start_watch = 0;
endtask

// ---------------------------------------------------------------------
// PHYUPD_WINDOW
// ---------------------------------------------------------------------

task automatic extra_phyupd_window();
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
  extra_ack_on    = 1;
  extra_ack       = '0;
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
        if (extra_ack[c] !== 1'b1 && dfi_phyupd_req[c] !== 1'b1) begin
          fail($sformatf("ch %0d: dfi_phyupd_req dropped before TPHYUPD_RESP", c));
          done[c] = 1;
        end else if (extra_ack[c] !== 1'b1 && cycle - rise[c] >= delay[c]) begin
          extra_ack[c] = 1'b1;
        end else if (extra_ack[c] === 1'b1 && dfi_phyupd_req[c] !== 1'b1) begin
          extra_ack[c] = 1'b0;
          done[c]      = 1;
        end
      end
      if (!done[c]) all_done = 0;
    end
  end
  extra_ack = '0;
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
  extra_ack_on  = 0;
  allowed_ops   = '0;
endtask

// ---------------------------------------------------------------------
// RECOVERY_TIMEOUT
// ---------------------------------------------------------------------
task automatic extra_recovery_timeout();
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
  allowed_ops     = EXTRA_TRAIN_OPS;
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

// ---------------------------------------------------------------------
// GATE_TRACK_STEP
// ---------------------------------------------------------------------

// Gate windows centred on a UI boundary, so steps carry and borrow. Every window is wider than
// one UI so the coarse scan cannot step over it.
task automatic extra_boundary_windows();
  for (int unit = 0; unit < NUM_LANES; unit++) begin
    int centre;
    int half;
    centre         = $urandom_range(5, 3) * T;
    half           = T / 2 + $urandom_range(T / 4);
    win_lo[unit]   = centre - half;
    win_hi[unit]   = centre + half;
    win_none[unit] = 0;
    $display("window ch %0d lane %0d: [%0d, %0d], centre %0d", unit / L, unit % L, win_lo[unit],
             win_hi[unit], centre);
  end
endtask

task automatic extra_gate_step(int ch, int lane, bit late, output int step);
  trim_delta_t        delta;
  longint             at;
  bit                 ok;
  int                 gate_slot;
  int                 ofs_slot;
  int                 prior;
  int                 after;
  logic        [15:0] word;
  logic        [31:0] rdata;
  step      = 0;
  gate_slot = lane * SLOTS_PER_LANE + SLOT_GATE;
  ofs_slot  = lane * SLOTS_PER_LANE + SLOT_GATE_OFS;
  prior    = corner_linear(exp_word[0][ch][gate_slot]);
  corner_gate_pending(ch, lane, late, ok);
  if (!ok) return;
  corner_window_delta(ch, delta, at, ok);
  if (!ok) return;
  corner_window_close(ch);
  repeat (10) @(posedge clk);

  word  = gate_word(ch, lane);
  after = corner_linear(word);
  step  = after - prior;
  $display("[%0d] ch %0d lane %0d %s: gate 0x%04h -> 0x%04h", cycle, ch, lane,
           late ? "late" : "early", exp_word[0][ch][gate_slot], word);
  if (int'(word[7:0]) >= T) fail($sformatf("ch %0d lane %0d: gate 0x%04h tap not below T", ch, lane,
                                           word));
  if (step != 1 && step != -1)
    fail($sformatf("ch %0d lane %0d: gate moved %0d taps, expected 1", ch, lane, step));
  else if (word !== corner_split(prior + step))
    fail($sformatf("ch %0d lane %0d: gate 0x%04h, expected 0x%04h", ch, lane, word,
                   corner_split(prior + step)));
  apb_read(active_addr(ch, ofs_slot), rdata);
  check_eq($sformatf("ch %0d lane %0d GATE_OFS", ch, lane), longint'(rdata),
           longint'(16'(exp_word[0][ch][ofs_slot] + 16'(step))));
  exp_word[0][ch][gate_slot] = corner_split(prior + step);
  exp_word[0][ch][ofs_slot]  = 16'(exp_word[0][ch][ofs_slot] + 16'(step));

  // No other word moved
  check_trim_bus_words($sformatf("after the ch %0d lane %0d gate step", ch, lane), exp_word[0]);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slot_defined(slot)) continue;
      apb_expect(active_addr(c, slot), {16'h0, exp_word[0][c][slot]}, 32'hFFFF_FFFF, $sformatf(
                 "active ch %0d slot %0d after the ch %0d lane %0d gate step", c, slot, ch, lane));
    end
  end
endtask

task automatic extra_gate_track_step();
  int  step;
  int  late_step;
  bit  order[4];
  int  carries;
  corner_running = 1;
  boot_and_setup(1);
  if (seed % 2 == 0) begin
    dram_jitter_pct = 0;
    extra_boundary_windows();
    setup_set_point(0);

    // A second set-up may keep a gate default the first one wrote
    apb_write(dflt_addr(0, int'(KIND_GATE)), {16'h0, dflt[0][KIND_GATE]});
  end
  train_and_check(0, 1);
  for (int ch = 0; ch < NUM_CH; ch++)
  for (int lane = 0; lane < L; lane++)
  $display("ch %0d lane %0d trained gate 0x%04h", ch, lane,
           exp_word[0][ch][lane*SLOTS_PER_LANE+SLOT_GATE]);
  apb_write(REG_CTRL, 32'h4);
  snapshot_trims();
  extra_window_watch = 1;
  carries = 0;

  // Late, early, early, late on every lane returns it to its centre
  order = '{1, 0, 0, 1};
  for (int ch = 0; ch < NUM_CH; ch++) begin
    for (int lane = 0; lane < L; lane++) begin
      late_step = 0;
      for (int i = 0; i < 4; i++) begin
        int prior;
        prior = corner_linear(exp_word[0][ch][lane*SLOTS_PER_LANE+SLOT_GATE]);
        extra_gate_step(ch, lane, order[i], step);
        if (step == 0) return;
        if ((prior + step) / T != prior / T) carries++;
        if (order[i]) begin
          if (late_step == 0) late_step = step;
          else if (step != late_step) fail("late pulses gave steps of both signs");
        end else if (late_step != 0 && step != -late_step) begin
          fail("early pulses stepped the same way as late pulses");
        end
      end
    end
  end
  extra_window_watch = 0;
  $display("%0d gate steps crossed a UI boundary", carries);
  if (seed % 2 == 0 && carries == 0) fail("boundary build: no step crossed a UI boundary");

  // Shadow follows the active words
  repeat (200) @(posedge clk);
  for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) exp_shadow[0][ch][slot] = exp_word[0][ch][slot];
  check_windows(0);
  apb_write(REG_CTRL, 32'h0);
endtask

// ---------------------------------------------------------------------
// SHADOW_TO_BUS
// ---------------------------------------------------------------------
task automatic extra_shadow_to_bus();
  logic [15:0] used[$];
  logic [ 6:0] vref_used[$];
  longint      start;
  corner_running = 1;
  boot_and_setup(2);
  train_and_check(0, 1);
  train_and_check(1, 0);

  // Gate words near their trained centres, the rest anywhere, all distinct
  for (int ch = 0; ch < NUM_CH; ch++) begin
    for (int lane = 0; lane < L; lane++) begin
      int slot;
      slot = lane * SLOTS_PER_LANE + SLOT_GATE;
      exp_shadow[0][ch][slot] = corner_split(corner_linear(exp_shadow[0][ch][slot]) + ch * L + lane
                                             + 1);
      used.push_back(exp_shadow[0][ch][slot]);
    end
  end
  for (int ch = 0; ch < NUM_CH; ch++) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      int          offset;
      logic [15:0] value;
      offset = slot % SLOTS_PER_LANE;
      if (offset == SLOT_RD_VREF) begin
        logic [6:0] code;
        do code = 7'($urandom); while (code inside {vref_used});
        vref_used.push_back(code);
        exp_shadow[0][ch][slot] = {9'h0, code};
      end else if (offset < 16 || offset == SLOT_WL_DQS) begin
        do value = {8'($urandom_range(15)), 8'($urandom_range(T - 1))}; while (value inside {used});
        used.push_back(value);
        exp_shadow[0][ch][slot] = value;
      end else if (offset != SLOT_GATE) begin
        continue;
      end
      apb_write(shadow_addr(ch, 0, slot), {16'h0, exp_shadow[0][ch][slot]});
    end
  end
  check_windows(1);
  for (int ch = 0; ch < NUM_CH; ch++)
  for (int slot = 0; slot < SLOTS; slot++) begin
    if (!slot_defined(slot)) continue;
    apb_expect(shadow_addr(ch, 0, slot), {16'h0, exp_shadow[0][ch][slot]}, 32'hFFFF_FFFF,
               $sformatf("shadow ch %0d f 0 slot %0d before the switch", ch, slot));
  end

  // Back to set point 0: the bus holds the shadow words by the first restore MRW
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
  allowed_ops     = EXTRA_TRAIN_OPS;
  trim_wr_allowed = 1;
  dfi_freq_start(0, $urandom_range(40, 3));
  start = cycle;
  while (cmd_req_valid !== 1'b1 && dfi_init_complete !== 1'b1 && cycle - start < 5000)
    @(posedge clk);
  if (cmd_req_valid !== 1'b1) fail("no restore MRW after the switch back");
  check_trim_bus_words("bulk load at the first restore MRW", exp_shadow[0]);
  dfi_freq_end();
  trim_wr_allowed = 0;
  allowed_ops     = '0;
  extra_check_restore_mrws(0, "switch back");

  // The closing pass may move the gates only
  for (int ch = 0; ch < NUM_CH; ch++)
  for (int lane = 0; lane < L; lane++) begin
    int slot;
    slot = lane * SLOTS_PER_LANE + SLOT_GATE;
    exp_shadow[0][ch][slot] = gate_word(ch, lane);
  end
  check_trim_bus_words("after the switch back", exp_shadow[0]);
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
endtask

// ---------------------------------------------------------------------
// SHADOW_SWEEP
// ---------------------------------------------------------------------
task automatic extra_shadow_sweep();
  int          zero_cw;
  int          defined;
  int          undefined;
  bit          aborted;
  reset_dut($urandom_range(6, 3));
  wait_init_done();
  zero_cw   = mrw_model_secded_encode(0);
  defined   = 0;
  undefined = 0;
  ->extra_mem_ev;
  #1;
  @(posedge clk);
  for (int f = 0; f < NUM_FSP; f++) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        int expected_cw;
        expected_cw = slot_defined(slot) ? mrw_model_secded_encode(int'(reset_word(slot))) :
            zero_cw;
        if (extra_mem[ch][f*SLOTS+slot] !== TRIM_CW_W'(expected_cw))
          fail($sformatf(
               "shadow RAM ch %0d f %0d slot %0d: 0x%06h, expected 0x%06h",
               ch,
               f,
               slot,
               extra_mem[ch][f*SLOTS+slot],
               expected_cw
               ));
        if (slot_defined(slot)) begin
          apb_expect(shadow_addr(ch, f, slot), {16'h0, reset_word(slot)}, 32'hFFFF_FFFF,
                     $sformatf("shadow ch %0d f %0d slot %0d after the sweep", ch, f, slot));
          defined++;
        end else begin
          apb_model(0, shadow_addr(ch, f, slot), 0, 0, aborted);
          undefined++;
        end
      end
    end
  end
  $display("%0d defined shadow words read, %0d undefined slots checked in the RAM", defined,
           undefined);
  check_eq("defined shadow words", longint'(defined), longint'(NUM_FSP * NUM_CH * (21 * L + 4)));
  apb_expect(REG_SBE_COUNT, 32'h0, 32'hFFFF_FFFF, "SBE_COUNT after the sweep");
endtask

// EXTRA TESTS
// The tests run in a process of their own, as the fault tests do
string extra_test;
event  extra_test_go;
event  extra_test_done;

initial begin
  forever begin
    @(extra_test_go);
    case (extra_test)
      "dfi_start_hold":   extra_dfi_start_hold();
      "phyupd_window":    extra_phyupd_window();
      "recovery_timeout": extra_recovery_timeout();
      "gate_track_step":  extra_gate_track_step();
      "shadow_to_bus":    extra_shadow_to_bus();
      "shadow_sweep":     extra_shadow_sweep();
      default:            fail($sformatf("unknown extra test %s", extra_test));
    endcase
    ->extra_test_done;
  end
end

task automatic extra_tests(input string name, output bit ran);
  ran = name inside {"dfi_start_hold", "phyupd_window", "recovery_timeout", "gate_track_step",
                       "shadow_to_bus", "shadow_sweep"};
  if (ran) begin
    extra_test = name;
    ->extra_test_go;
    @(extra_test_done);
  end
endtask
