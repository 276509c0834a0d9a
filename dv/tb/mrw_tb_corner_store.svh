// ---------------------------------------------------------------------
// STORE CORNERS
// ---------------------------------------------------------------------

// Gate delta on one lane through a ctrlupd window, with the expected gate and offset words
task automatic corner_gate_delta(int f, int ch, int lane, bit late, bit flips, output bit ok);
  trim_delta_t        delta;
  longint             at;
  int                 gate_slot;
  int                 ofs_slot;
  int                 landed;
  logic        [15:0] gate_before;
  logic        [15:0] gate_after;
  logic        [15:0] ofs_after;
  logic        [31:0] rdata;
  gate_slot   = lane * SLOTS_PER_LANE + SLOT_GATE;
  ofs_slot    = lane * SLOTS_PER_LANE + SLOT_GATE_OFS;
  gate_before = exp_word[f][ch][gate_slot];
  corner_gate_pending(ch, lane, late, ok);
  if (!ok) return;
  if (flips) begin
    corner_sbe_watch(ch, gate_slot);
    corner_sbe_watch(ch, ofs_slot);
    corner_sbe_on = 1;
  end
  landed = corner_sbe_landed;
  corner_window_delta(ch, delta, at, ok);
  if (!ok) return;
  corner_window_close(ch);
  repeat (20) @(posedge clk);
  corner_sbe_clear();
  $display("[%0d] ch %0d lane %0d: delta lane %0d gate %0d step %0d", at, ch, lane, delta.lane,
           delta.gate, $signed(delta.step));
  if (int'(delta.lane) != lane || delta.gate !== 1'b1) begin
    fail($sformatf(
         "ch %0d lane %0d: delta for lane %0d gate %0d", ch, lane, delta.lane, delta.gate));
    ok = 0;
    return;
  end
  if (flips && corner_sbe_landed - landed < 2)
    fail($sformatf(
         "ch %0d lane %0d: %0d delta writes landed on a flipped word, expected 2",
         ch,
         lane,
         corner_sbe_landed - landed
         ));
  gate_after = corner_gate_moved(gate_before, delta.step);
  ofs_after  = exp_word[f][ch][ofs_slot] + 16'($signed(delta.step));
  check_eq($sformatf("ch %0d lane %0d gate on the trim bus after the delta", ch, lane),
           longint'(gate_word(ch, lane)), longint'(gate_after));
  apb_read(active_addr(ch, ofs_slot), rdata);
  check_eq($sformatf("ch %0d lane %0d GATE_OFS after the delta", ch, lane), longint'(rdata),
           longint'(ofs_after));
  exp_word[f][ch][gate_slot]   = gate_after;
  exp_word[f][ch][ofs_slot]    = ofs_after;
  exp_shadow[f][ch][gate_slot] = gate_after;
  exp_shadow[f][ch][ofs_slot]  = ofs_after;
endtask

// ---------------------------------------------------------------------
// SBE_ON_WRITE
// ---------------------------------------------------------------------
task automatic corner_sbe_on_write();
  logic   [15:0] words  [NUM_CH][SLOTS];
  longint        at;
  bit            ok;
  int            ch;
  int            lane;
  int            landed;
  logic   [31:0] count;
  corner_boot(2);
  corner_distinct_defaults(1);

  // Training writes and the default load of the first init land on flipped gate words
  corner_sbe_clear();
  for (int c = 0; c < NUM_CH; c++)
    for (int l = 0; l < L; l++) corner_sbe_watch(c, l * SLOTS_PER_LANE + SLOT_GATE);
  corner_sbe_on = 1;
  landed = corner_sbe_landed;
  corner_train(0, 1, 32'h20);
  corner_sbe_clear();
  $display("first training: %0d flips, %0d writes landed on a flipped word", corner_sbe_count,
           corner_sbe_landed - landed);
  if (corner_sbe_landed - landed < NUM_CH * L)
    fail($sformatf(
         "only %0d training writes landed on a flipped gate word", corner_sbe_landed - landed));
  repeat (200) @(posedge clk);
  corner_check_bus("200 cycles after the first training", exp_word[0]);

  // Gate delta on a flipped gate word and offset word
  ch   = $urandom_range(NUM_CH - 1);
  lane = $urandom_range(L - 1);
  apb_write(REG_CTRL, 32'h4);
  corner_gate_delta(0, ch, lane, 1'($urandom_range(1)), 1, ok);
  apb_write(REG_CTRL, 32'h0);
  repeat (200) @(posedge clk);
  corner_check_bus("200 cycles after the gate delta", exp_word[0]);
  check_windows(0);
  apb_write(REG_IRQ_STATUS, 32'h3F);

  // Default load and training of set point 1 on flipped words whose defaults differ
  corner_sbe_clear();
  corner_sbe_watch(0, SLOT_CA_DLY);
  corner_sbe_watch(0, $urandom_range(7));
  corner_sbe_watch(NUM_CH - 1, (L - 1) * SLOTS_PER_LANE + SLOT_WL_DQS);
  corner_sbe_watch(NUM_CH - 1, (L - 1) * SLOTS_PER_LANE + SLOT_WR_DQ0 + $urandom_range(7));
  corner_sbe_watch(0, SLOT_RD_VREF);
  corner_sbe_watch(0, SLOT_GATE);
  corner_sbe_on = 1;
  landed = corner_sbe_landed;
  corner_train(1, 0, 32'h20);
  corner_sbe_clear();
  $display("second training: %0d writes or loads landed on a flipped word",
           corner_sbe_landed - landed);
  if (corner_sbe_landed - landed < 6)
    fail($sformatf(
         "only %0d default loads landed on a flipped word, expected 6 or more",
         corner_sbe_landed - landed
         ));
  repeat (200) @(posedge clk);
  corner_check_bus("200 cycles after the second training", exp_word[1]);
  apb_read(REG_SBE_COUNT, count);
  if (count[15:8] == 8'h00) fail("SBE_COUNT counted no active-word correction");
  check_eq("fault output", longint'(fault), 0);

  // Safe-state default load on flipped trained gate words
  corner_sbe_clear();
  for (int c = 0; c < NUM_CH; c++)
    for (int l = 0; l < L; l++) corner_sbe_watch(c, l * SLOTS_PER_LANE + SLOT_GATE);
  corner_sbe_on = 1;
  repeat (3) @(posedge clk);
  landed = corner_sbe_landed;
  @(posedge clk);
  #1;
  corner_upset(1'($urandom_range(1)), at);
  corner_default_words(1, -1, words);
  corner_expect_safe("safe-state load on flipped words", at, words);
  repeat (20) @(posedge clk);
  corner_sbe_clear();
  if (corner_sbe_landed == landed)
    fail("no safe-state default load landed on a flipped gate word");
  corner_hold("safe-state load on flipped words", words, 200);
  corner_expect_info("safe-state load on flipped words", int'(CAUSE_LOCKSTEP), 1, -1, -1);
endtask

task automatic corner_mirror_compare_body(string what, int f);
  logic [31:0] active_data;
  logic [31:0] shadow_data;
  for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slot_defined(slot)) continue;
      apb_read(active_addr(ch, slot), active_data);
      apb_read(shadow_addr(ch, f, slot), shadow_data);
      if (active_data !== shadow_data)
        fail($sformatf(
             "%s: ch %0d slot %0d active 0x%04h, shadow 0x%04h",
             what,
             ch,
             slot,
             active_data,
             shadow_data
             ));
      check_eq($sformatf("%s: ch %0d slot %0d active word", what, ch, slot),
               longint'(active_data), longint'(exp_word[f][ch][slot]));
    end
endtask

// ---------------------------------------------------------------------
// MIRROR_DRAIN
// ---------------------------------------------------------------------
task automatic corner_mirror_drain();
  bit                 ok;
  bit                 landed;
  int                 ch;
  int                 lane;
  int                 gate_slot;
  int                 ofs_slot;
  trim_delta_t        delta;
  longint             at;
  logic        [15:0] gate_after;
  logic        [15:0] ofs_after;
  corner_boot(1);
  corner_train(0, 1, 0);
  for (int round = 0; round < 2; round++) begin
    ch        = $urandom_range(NUM_CH - 1);
    lane      = $urandom_range(L - 1);
    gate_slot = lane * SLOTS_PER_LANE + SLOT_GATE;
    ofs_slot  = lane * SLOTS_PER_LANE + SLOT_GATE_OFS;
    apb_write(REG_CTRL, 32'h4);
    corner_gate_pending(ch, lane, round == 0, ok);
    if (!ok) return;

    // Handshake of the same set point right behind the delta
    q_cmd.delete();
    allowed_ops = 16'(1) << CMD_MRW;
    corner_window_delta(ch, delta, at, ok);
    if (!ok) return;
    gate_after = corner_gate_moved(exp_word[0][ch][gate_slot], delta.step);
    ofs_after  = exp_word[0][ch][ofs_slot] + 16'($signed(delta.step));
    fork
      corner_window_close(ch);
    join_none
    landed = 0;
    fork
      repeat (6) begin
        @(posedge clk);
        if (gate_word(ch, lane) === gate_after) landed = 1;
      end
    join_none
    corner_hs_start(0, $urandom_range(2), 0);
    corner_hs_end("bulk load behind a gate delta");
    apb_write(REG_CTRL, 32'h0);
    $display("[%0d] round %0d: delta ch %0d lane %0d step %0d at %0d, landed %0d", cycle, round,
             ch, lane, $signed(delta.step), at, landed);
    if (!landed)
      fail($sformatf("round %0d: delta issued in the window never reached the trim bus", round));
    exp_word[0][ch][gate_slot] = gate_after;
    exp_word[0][ch][ofs_slot]  = ofs_after;

    // Active and shadow agree with each other and with the delta on both words
    corner_mirror_compare($sformatf("round %0d", round), 0);
    corner_check_bus($sformatf("round %0d: after the bulk load", round), exp_word[0]);
    for (int c = 0; c < NUM_CH; c++)
    for (int slot = 0; slot < SLOTS; slot++) exp_shadow[0][c][slot] = exp_word[0][c][slot];
    q_cmd.delete();
    allowed_ops = '0;
    apb_write(REG_IRQ_STATUS, 32'h3F);
  end
  check_eq("fault output", longint'(fault), 0);
endtask

// ---------------------------------------------------------------------
// BAD_DEFAULT
// ---------------------------------------------------------------------
task automatic corner_bad_default();
  logic [15:0] words   [NUM_CH][SLOTS];
  logic [31:0] rdata;
  bit          slverr;
  int          waits;
  bit          aborted;
  int          kind;
  int          ch;
  int          slot;
  corner_boot(2);

  // Locked defaults of set point 0, one kind away from its reset value
  kind = $urandom_range(1) ? int'(KIND_RD_DQ) : int'(KIND_WL_DQS);
  dflt[0][kind] = KIND_RESET_VALUE[kind] + 16'($urandom_range(T - 17, 1));
  apb_write(dflt_addr(0, kind), {16'h0, dflt[0][kind]});
  apb_write(REG_CTRL, 32'h1);
  corner_train(0, 1, 0);

  // Double flip in that word, then a handshake that loads it
  apb_write(REG_SP_VALID, 32'h1);
  corner_expect_sp_valid("SP_VALID[0] cleared by software", 32'h0, 32'h1);
  @(posedge clk);
  #1;
  corner_flip_default(0, kind, corner_two_bit_mask());
  repeat (10) @(posedge clk);
  if (fault === 1'b1) $display("[%0d] fault entered before the default load", cycle);
  q_wr.delete();
  q_cmd.delete();
  trim_wr_allowed = 1;
  allowed_ops     = CORNER_TRAIN_OPS;
  corner_hs_start(0, $urandom_range(20, 2), 1);
  corner_hs_end("default load of an uncorrectable word");
  corner_default_words(0, kind, words);
  corner_check_bus("default load of an uncorrectable word", words);
  corner_expect_info("default load of an uncorrectable word", int'(CAUSE_DEFAULT), 0, -1, kind);
  corner_expect_sp_valid("default load of an uncorrectable word", 32'h0, 32'h1);
  q_wr.delete();
  q_cmd.delete();
  trim_wr_allowed = 0;
  allowed_ops     = '0;

  // Repaired while locked: reads its reset value, and a retrain has no fault
  corner_clear_fault();
  apb_xfer(0, dflt_addr(0, kind), 0, 4'h0, rdata, slverr, waits, aborted);
  check_eq("PSLVERR reading the repaired default word", longint'(slverr), 0);
  check_eq("repaired default word", longint'(rdata), longint'(KIND_RESET_VALUE[kind]));
  dflt[0][kind] = KIND_RESET_VALUE[kind];
  corner_train(0, 0, 0);
  check_eq("fault after retraining on the repaired default", longint'(fault), 0);

  // Uncorrectable shadow word of set point 0 met by a bulk load
  corner_train(1, 0, 0);
  ch   = $urandom_range(NUM_CH - 1);
  slot = corner_random_slot(0);
  @(posedge clk);
  #1;
  corner_flip_shadow(0, ch, slot, corner_two_bit_mask());
  @(posedge clk);
  q_cmd.delete();
  allowed_ops = 16'(1) << CMD_MRW;
  corner_hs_start(0, $urandom_range(20, 2), 1);
  corner_hs_end("bulk load of an uncorrectable shadow word");
  corner_default_words(0, -1, words);
  corner_check_bus("bulk load of an uncorrectable shadow word", words);
  corner_expect_info("bulk load of an uncorrectable shadow word", int'(CAUSE_SHADOW), 0, ch,
                     slot);
  corner_expect_sp_valid("bulk load of an uncorrectable shadow word", 32'h0, 32'h1);
  q_cmd.delete();
  allowed_ops = '0;

  // Repaired: reads its reset value without PSLVERR, and set point 0 retrains
  corner_clear_fault();
  apb_xfer(0, shadow_addr(ch, 0, slot), 0, 4'h0, rdata, slverr, waits, aborted);
  check_eq("PSLVERR reading the repaired shadow word", longint'(slverr), 0);
  if (slverr) fault_expected = 1;
  check_eq($sformatf("repaired shadow word ch %0d slot %0d", ch, slot), longint'(rdata),
           longint'(reset_word(slot)));
  repeat (4) @(posedge clk);
  check_eq("fault after reading the repaired shadow word", longint'(fault), 0);
  corner_train(0, 0, 0);
  check_eq("fault after retraining set point 0", longint'(fault), 0);
endtask
