// ---------------------------------------------------------------------
// SHADOW ACCESS
// ---------------------------------------------------------------------
logic [TRIM_CW_W-1:0] sh_mem      [NUM_CH][NUM_FSP*SLOTS];

task automatic sh_read_banks();
  for (int ch = 0; ch < NUM_CH; ch++)
    for (int i = 0; i < NUM_FSP * SLOTS; i++) shadow_read(ch, i, sh_mem[ch][i]);
endtask

// ---------------------------------------------------------------------
// SHADOW_TO_BUS
// ---------------------------------------------------------------------
task automatic sh_to_bus();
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
  allowed_ops     = DF_TRAIN_OPS;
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
  df_check_restore_mrws(0, "switch back");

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
task automatic sh_sweep();
  int          zero_cw;
  int          defined;
  int          undefined;
  bit          aborted;
  reset_dut($urandom_range(6, 3));
  wait_init_done();
  zero_cw   = mrw_model_secded_encode(0);
  defined   = 0;
  undefined = 0;
  sh_read_banks();
  #1;
  @(posedge clk);
  for (int f = 0; f < NUM_FSP; f++) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        int expected_cw;
        expected_cw = slot_defined(slot) ? mrw_model_secded_encode(int'(reset_word(slot))) :
            zero_cw;
        if (sh_mem[ch][f*SLOTS+slot] !== TRIM_CW_W'(expected_cw))
          fail($sformatf(
               "shadow RAM ch %0d f %0d slot %0d: 0x%06h, expected 0x%06h",
               ch,
               f,
               slot,
               sh_mem[ch][f*SLOTS+slot],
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

// ---------------------------------------------------------------------
// SHADOW_OOR_HANDSHAKE
// ---------------------------------------------------------------------
// A value of the slot's kind that differs from the word it replaces
function automatic logic [15:0] sh_new_word(int slot, logic [15:0] old);
  logic [15:0] value;
  do begin
    if (slot % SLOTS_PER_LANE == SLOT_RD_VREF) value = {9'h0, 7'($urandom)};
    else value = {8'($urandom_range(15)), 8'($urandom_range(T - 1))};
  end while (value == old);
  return value;
endfunction

// One shadow write during a handshake, refused with PSLVERR or stored
task automatic sh_hs_write(int ch, int f, int slot, bit refuse, string what);
  logic [15:0] addr;
  logic [15:0] value;
  logic [31:0] rdata;
  bit          slverr;
  int          waits;
  bit          aborted;
  addr  = shadow_addr(ch, f, slot);
  value = sh_new_word(slot, exp_shadow[f][ch][slot]);
  apb_xfer(1, addr, {16'h0, value}, 4'hF, rdata, slverr, waits, aborted);
  if (aborted) begin
    fail($sformatf("%s: shadow write to 0x%04h aborted", what, addr));
    return;
  end
  if (refuse && !slverr)
    fail($sformatf("%s: shadow write 0x%04h to 0x%04h (ch %0d set point %0d slot %0d) accepted, expected PSLVERR",
                   what, value, addr, ch, f, slot));
  if (!refuse && slverr)
    fail($sformatf("%s: shadow write 0x%04h to 0x%04h (ch %0d set point %0d slot %0d) ended with PSLVERR, expected it accepted and stored",
                   what, value, addr, ch, f, slot));
  if (!refuse) begin
    exp_shadow[f][ch][slot] = value;
    void'(mrw_model_reg_write(int'(addr), int'(value), 32'hF));
  end
  check_waits(addr, waits, slverr);
endtask

// Every defined shadow word of set point f against what was trained and written
task automatic sh_check_set_point(int f, string what);
  for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++)
      if (slot_defined(slot))
        apb_expect(shadow_addr(ch, f, slot), {16'h0, exp_shadow[f][ch][slot]}, 32'hFFFF_FFFF,
                   $sformatf("%s: shadow ch %0d f %0d slot %0d", what, ch, f, slot));
endtask

// Handshake to an index of NUM_FSP or more with dfi_init_start held, and shadow writes to
// set point f while it is in progress: each is accepted, and nothing else changes
task automatic sh_oor_handshake(int index, int f, int active);
  string  what;
  longint start;
  what = $sformatf("handshake to index %0d", index);
  if (dfi_init_complete !== 1'b1) fail($sformatf("%s started without dfi_init_complete", what));
  snapshot_trims();
  freq_hs            = 1;
  drv_dfi_frequency  = 5'(index);
  drv_dfi_init_start = 1'b1;
  @(posedge clk);
  drv_dfi_frequency = 5'($urandom);
  @(posedge clk);
  if (dfi_init_complete !== 1'b0) fail($sformatf("%s: dfi_init_complete not dropped", what));
  repeat ($urandom_range(8, 1)) @(posedge clk);
  $display("[%0d] %s in progress: six shadow writes to set point %0d (active %0d)", cycle, what, f,
           active);
  for (int i = 0; i < 6; i++)
    sh_hs_write($urandom_range(NUM_CH - 1), f, corner_random_slot(1), 0, what);
  if (dfi_init_start !== 1'b1 || dfi_init_complete !== 1'b0)
    fail($sformatf("%s: handshake not in progress after the writes", what));
  if (cmd_req_valid !== 1'b0) fail($sformatf("%s: command offered", what));
  drv_dfi_init_start = 1'b0;
  start = cycle;
  while (dfi_init_complete !== 1'b1 && cycle - start < 2000) @(posedge clk);
  if (dfi_init_complete !== 1'b1) fail($sformatf("%s not complete after 2000 cycles", what));
  @(posedge clk);
  freq_hs = 0;
  if (!trims_unchanged()) fail($sformatf("%s: trim bus changed", what));
  apb_expect(REG_IRQ_STATUS, 32'h8, 32'h8, $sformatf("%s: IRQ_STATUS.FREQ_ERR", what));
  apb_write(REG_IRQ_STATUS, 32'h8);
  apb_expect(REG_STATUS, 32'(active) << 8, 32'h0000_0700, $sformatf("%s: STATUS.ACTIVE_FSP", what));
endtask

// Restore of trained set point f scored against the model from the shadow words expected
// for it. With writes set, shadow writes to f while the handshake is in progress must end
// with PSLVERR and leave the words the restore loads as they were, and a write to set
// point other (-1 for none) is stored.
task automatic sh_restore(int f, bit writes, int other);
  string what;
  what            = $sformatf("restore of set point %0d", f);
  trim_wr_allowed = 1;
  allowed_ops     = 16'h01FF;
  q_beat.delete();
  q_rec.delete();
  q_wr.delete();
  q_cmd.delete();
  fork
    sb_job(f, 1);
  join_none
  if (dfi_init_complete !== 1'b1) fail($sformatf("%s started without dfi_init_complete", what));
  freq_hs            = 1;
  drv_dfi_frequency  = 5'(f);
  drv_dfi_init_start = 1'b1;
  @(posedge clk);
  drv_dfi_frequency = 5'($urandom);
  @(posedge clk);
  repeat ($urandom_range(8, 1)) @(posedge clk);
  if (writes) begin
    for (int i = 0; i < 3; i++)
      sh_hs_write($urandom_range(NUM_CH - 1), f, corner_random_slot(1), 1, what);
    if (other >= 0)
      sh_hs_write($urandom_range(NUM_CH - 1), other, corner_random_slot(1), 0, what);
    if (dfi_init_start !== 1'b1 || dfi_init_complete !== 1'b0)
      fail($sformatf("%s: handshake not in progress after the writes", what));
  end
  drv_dfi_init_start = 1'b0;
  dfi_freq_end();
  repeat (4) @(posedge clk);
  if (!sb_done && !sb_failed)
    fail($sformatf("%s ended before the expected sequence, after %0d events", what, sb_events));
  sb_abort = 1;
  @(posedge clk);
  sb_abort = 0;
  if (sb_done && q_wr.size() != 0) fail($sformatf("%s: %0d extra trim writes", what, q_wr.size()));
  if (sb_done && q_beat.size() != 0) fail($sformatf("%s: %0d extra commands", what, q_beat.size()));
  trim_wr_allowed = 0;
  allowed_ops     = '0;
  for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++)
      if (slot_defined(slot)) exp_word[f][ch][slot] = 16'(mrw_model_job_word(ch, slot));
  check_trim_bus_words($sformatf("after the %s", what), exp_word[f]);
  check_windows(f);
  apb_expect(REG_STATUS, 32'(f) << 8, 32'h0000_0700, $sformatf("%s: STATUS.ACTIVE_FSP", what));
  q_wr.delete();
  q_cmd.delete();
  q_gate.delete();
  q_beat.delete();
  q_rec.delete();
endtask

task automatic sh_oor_test();
  int sets;
  int active;
  int index;
  int f;
  int other;
  int aliases[$];
  int rounds[$];
  corner_running = 1;

  // Gate-only training, so that a restore is a bulk load and its MRWs, with no closing pass
  sets   = NUM_FSP < 3 ? NUM_FSP : 3;
  dr_boot(sets, sets, 8'h04);
  active = sets - 1;

  // Indices of NUM_FSP or more whose low three bits name each set point, the active one
  // twice, and one whose low bits name none, with writes to the active set point
  for (int i = NUM_FSP; i < 32; i++) if ((i & 7) < NUM_FSP) aliases.push_back(i);
  for (int g = 0; g < NUM_FSP; g++) rounds.push_back(g);
  rounds.push_back(active);
  rounds.shuffle();
  foreach (rounds[r]) begin
    int candidates[$];
    candidates = aliases.find(x) with ((x & 7) == rounds[r]);
    index = candidates[$urandom_range(candidates.size() - 1)];
    sh_oor_handshake(index, index & 7, active);
  end
  if (NUM_FSP < 8) begin
    index = 8 * $urandom_range(3) + $urandom_range(7, NUM_FSP);
    sh_oor_handshake(index, active, active);
  end

  // Stored: the shadow words read back, the active bank as trained
  for (int g = 0; g < NUM_FSP; g++)
    sh_check_set_point(g, "after the out-of-range handshakes");
  check_trim_bus_words("after the out-of-range handshakes", exp_word[active]);
  check_windows(active);

  // Control: the set point of an in-range handshake in progress refuses shadow writes
  f     = $urandom_range(sets - 2);
  other = NUM_FSP > sets ? sets : -1;
  sh_restore(f, 1, other);
  sh_check_set_point(f, "after the refused writes");
  if (other >= 0) sh_check_set_point(other, "after the write during another set point's restore");

  // Every trained set point restored from the words written during the handshakes
  for (int g = 0; g < sets; g++) sh_restore(g, 0, -1);
endtask

// The tests run in a process of their own, as the fault tests do
string sh_test;
event  sh_test_go;
event  sh_test_done;

initial begin
  forever begin
    @(sh_test_go);
    case (sh_test)
      "shadow_to_bus": sh_to_bus();
      "shadow_sweep":  sh_sweep();
      "shadow_oor_handshake": sh_oor_test();
      default:         fail($sformatf("unknown shadow test %s", sh_test));
    endcase
    ->sh_test_done;
  end
end

task automatic shadow_tests(input string name, output bit ran);
  ran = name inside {"shadow_to_bus", "shadow_sweep", "shadow_oor_handshake"};
  if (ran) begin
    sh_test = name;
    ->sh_test_go;
    @(sh_test_done);
  end
endtask
