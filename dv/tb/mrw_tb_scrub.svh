  // ---------------------------------------------------------------------
  // STORE AND SCRUBBERS
  // ---------------------------------------------------------------------
  localparam int SC_SAFE_LIMIT = 64;  // cycles from a failing decode to defaults on the bus

  // ---------------------------------------------------------------------
  // SHADOW BANK PORTS
  // ---------------------------------------------------------------------
  logic [NUM_CH-1:0] sc_ram_en;
  logic [NUM_CH-1:0] sc_ram_we;
  int                sc_ram_addr  [NUM_CH];
  logic [      21:0] sc_ram_wdata [NUM_CH];

  for (genvar gch = 0; gch < NUM_CH; gch++) begin : g_sc_bank
    assign sc_ram_en[gch]    = dut.u_trim_store.g_bank[gch].u_ram.ram_en;
    assign sc_ram_we[gch]    = dut.u_trim_store.g_bank[gch].u_ram.ram_we;
    assign sc_ram_addr[gch]  = int'(dut.u_trim_store.g_bank[gch].u_ram.ram_addr);
    assign sc_ram_wdata[gch] = 22'(dut.u_trim_store.g_bank[gch].u_ram.ram_wdata);
  end

  // Stored codeword of one shadow word
  task automatic sc_shadow_cw(int f, int ch, int slot, output logic [21:0] cw);
    shadow_read(ch, f * SLOTS + slot, cw);
    #1;
  endtask

  function automatic logic [21:0] sc_encode(logic [15:0] data);
    return 22'(mrw_model_secded_encode(int'(data)));
  endfunction

  // ---------------------------------------------------------------------
  // TABLE SCRUBBER
  // ---------------------------------------------------------------------
  localparam int SC_ENTRIES = MRT_ENTRIES + NUM_FSP * NUM_KINDS;  // one walk of both tables
  localparam int SC_LATENCY = 4;  // step to SBE_COUNT and IRQ_STATUS.SBE

  logic [15:0] sc_value     [SC_ENTRIES];
  int          sc_active;
  longint      sc_anchor_at;
  int          sc_anchor;
  int          sc_period;

  function automatic int sc_step_period(int interval);
    return interval < 3 ? 3 : interval;
  endfunction

  function automatic bit sc_is_mrt(int index);
    return index < MRT_ENTRIES;
  endfunction

  function automatic int sc_fsp(int index);
    return (index - MRT_ENTRIES) / NUM_KINDS;
  endfunction

  function automatic int sc_kind(int index);
    return (index - MRT_ENTRIES) % NUM_KINDS;
  endfunction

  function automatic logic [15:0] sc_addr(int index);
    if (sc_is_mrt(index)) return 16'(32'(REG_MRT_BASE) + 4 * index);
    return dflt_addr(sc_fsp(index), sc_kind(index));
  endfunction

  function automatic string sc_name(int index);
    if (sc_is_mrt(index)) return $sformatf("MR entry %0d", index);
    return $sformatf("default f %0d kind %0d", sc_fsp(index), sc_kind(index));
  endfunction

  // The row decoders of the active set point correct its default words in every cycle, so
  // the scrubber's own corrections are seen only outside that row
  function automatic bit sc_seen_by_scrub(int index);
    return sc_is_mrt(index) || sc_fsp(index) != sc_active;
  endfunction

  function automatic logic [21:0] sc_stored(int index);
    if (sc_is_mrt(index)) return dut.u_apb_regs.u_cfg_tables.mrt_cw_q[index];
    return dut.u_apb_regs.u_cfg_tables.dflt_cw_q[sc_fsp(index)][sc_kind(index)];
  endfunction

  task automatic sc_flip_now(int index, logic [21:0] mask);
    if (sc_is_mrt(index))
      dut.u_apb_regs.u_cfg_tables.mrt_cw_q[index] = dut.u_apb_regs.u_cfg_tables.mrt_cw_q[index] ^ mask;
    else
      dut.u_apb_regs.u_cfg_tables.dflt_cw_q[sc_fsp(index)][sc_kind(index)] =
          dut.u_apb_regs.u_cfg_tables.dflt_cw_q[sc_fsp(index)][sc_kind(index)] ^ mask;
  endtask

  task automatic sc_flip(int index);
    sc_flip_now(index, 22'(1) << $urandom_range(21));
    $display("[%0d] single-bit flip in %s", cycle, sc_name(index));
  endtask

  // First cycle with irq high, -1 when none by the limit
  task automatic sc_wait_irq(longint limit, output longint at);
    at = -1;
    while (cycle <= limit) begin
      @(posedge clk);
      if (irq === 1'b1) begin
        at = cycle;
        break;
      end
    end
  endtask

  // Corrected codeword in the table and one count in its field, then both cleared
  task automatic sc_check_corrected(int index, string what);
    logic [31:0] expected;
    if (sc_stored(index) !== 22'(mrw_model_secded_encode(int'(sc_value[index]))))
      fail($sformatf("%s: %s holds 0x%06h after the scrub, clean codeword 0x%06h", what,
                     sc_name(index), sc_stored(index),
                     22'(mrw_model_secded_encode(int'(sc_value[index])))));
    expected = sc_is_mrt(index) ? 32'h0100_0000 : 32'h0001_0000;
    apb_expect(REG_SBE_COUNT, expected, 32'hFFFF_FFFF, $sformatf("%s: SBE_COUNT", what));
    apb_write(REG_SBE_COUNT, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'h20);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail($sformatf("%s: irq high after IRQ_STATUS.SBE was cleared", what));
  endtask

  // Flip one bit of an entry and wait for the step that visits it, d steps after the anchor
  // step, or a whole walk later when that step is too close to tell from the flip
  task automatic sc_visit(int index, string what);
    int     distance;
    longint due;
    longint at;
    distance = (index - sc_anchor + SC_ENTRIES) % SC_ENTRIES;
    if (distance == 0) distance = SC_ENTRIES;
    due = sc_anchor_at + longint'(distance) * sc_period;
    if (due - cycle < 3 * SC_LATENCY) due += longint'(SC_ENTRIES) * sc_period;
    if (index == sc_anchor) sc_check_corrected(sc_anchor, "previous step");
    @(posedge clk);
    #2;
    sc_flip(index);
    if (index != sc_anchor) sc_check_corrected(sc_anchor, "previous step");
    sc_wait_irq(due + SC_LATENCY, at);
    if (at < 0) begin
      fail($sformatf("%s: %s not corrected by cycle %0d, %0d steps of %0d cycles after %s",
                     what, sc_name(index), due + SC_LATENCY, (due - sc_anchor_at) / sc_period,
                     sc_period, sc_name(sc_anchor)));
      return;
    end
    if (at < due - SC_LATENCY)
      fail($sformatf("%s: %s corrected at cycle %0d, %0d cycles early for a walk of %0d cycles a step",
                     what, sc_name(index), at, due - at, sc_period));
    $display("[%0d] %s corrected, predicted %0d", at, sc_name(index), due);
    sc_anchor_at = at;
    sc_anchor    = index;
  endtask

  task automatic sc_random_target(output int index);
    do index = $urandom_range(SC_ENTRIES - 1); while (!sc_seen_by_scrub(index));
  endtask

  task automatic sc_table_scrub();
    int          interval;
    int          index;
    int          next;
    int          steps;
    int          targets[$];
    int          expected_mrt;
    int          expected_dflt;
    longint      flip_at;
    longint      at;
    longint      stop_at;
    longint      start;
    logic [31:0] data;
    reset_dut($urandom_range(6, 3));
    wait_init_done();
    apb_read(REG_STATUS, data);
    sc_active = int'(data[10:8]);

    // Distinct contents in both tables
    for (int i = 0; i < SC_ENTRIES; i++) begin
      sc_value[i] = 16'($urandom);
      apb_write(sc_addr(i), {16'h0, sc_value[i]});
    end
    apb_write(REG_SBE_COUNT, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    apb_write(REG_IRQ_ENABLE, 32'h20);

    // Walk order and spacing, steps far enough apart to tell neighbours apart
    interval  = $urandom_range(100, 40);
    sc_period = sc_step_period(interval);
    apb_write(REG_SCRUB_CFG, 32'(interval));
    repeat (300) @(posedge clk);
    sc_random_target(index);
    flip_at = cycle;
    @(posedge clk);
    #2;
    sc_flip(index);
    sc_wait_irq(flip_at + longint'(SC_ENTRIES) * sc_period + SC_LATENCY + 2, at);
    if (at < 0) begin
      fail($sformatf("%s not corrected within one walk of %0d steps of %0d cycles", sc_name(index),
                     SC_ENTRIES, sc_period));
      return;
    end
    $display("[%0d] %s corrected %0d cycles after its flip, INTERVAL %0d", at, sc_name(index),
             at - flip_at, interval);
    sc_anchor_at = at;
    sc_anchor    = index;

    targets.push_back((index + 1) % SC_ENTRIES);
    targets.push_back((index + 3) % SC_ENTRIES);
    targets.push_back(MRT_ENTRIES - 1);
    targets.push_back(SC_ENTRIES - 1);
    targets.push_back(0);
    targets.push_back(sc_active == 0 ? MRT_ENTRIES + NUM_KINDS : MRT_ENTRIES);
    targets.push_back(SC_ENTRIES - NUM_KINDS);
    for (int i = 0; i < 3; i++) begin
      sc_random_target(next);
      targets.push_back(next);
    end
    foreach (targets[i]) begin
      if (!sc_seen_by_scrub(targets[i])) continue;
      sc_visit(targets[i], $sformatf("target %0d", i));
    end

    // Stopped between two steps: no step while INTERVAL is 0, then the walk resumes where it
    // stopped as soon as INTERVAL is written again
    steps = 1;
    while (sc_anchor_at + longint'(steps) * sc_period + sc_period / 2 < cycle + 40 ||
           !sc_seen_by_scrub((sc_anchor + steps + 1) % SC_ENTRIES))
      steps++;
    next = (sc_anchor + steps + 1) % SC_ENTRIES;
    stop_at = sc_anchor_at + longint'(steps) * sc_period + sc_period / 2;
    sc_check_corrected(sc_anchor, "last target");
    while (cycle < stop_at - 3) @(posedge clk);
    apb_write(REG_SCRUB_CFG, 32'h0);
    @(posedge clk);
    #2;
    sc_flip(next);
    sc_wait_irq(cycle + 2 * SC_ENTRIES * sc_period, at);
    if (at >= 0) fail($sformatf("%s corrected at cycle %0d with INTERVAL 0", sc_name(next), at));
    start = cycle;
    apb_write(REG_SCRUB_CFG, 32'(interval));
    sc_wait_irq(cycle + SC_LATENCY + 4, at);
    if (at < 0)
      fail($sformatf("%s, next in the walk, not corrected as INTERVAL was written again",
                     sc_name(next)));
    else
      $display("[%0d] %s corrected %0d cycles after the write of INTERVAL began", at,
               sc_name(next), at - start);
    sc_anchor_at = at;
    sc_anchor    = next;
    sc_visit((next + 2) % SC_ENTRIES, "after the restart");

    // Fastest walk: every entry outside the active row holds an error, at most one is
    // corrected per step, and all of them within one walk
    sc_check_corrected(sc_anchor, "last target");
    apb_write(REG_SCRUB_CFG, 32'h0);
    repeat (sc_period + 8) @(posedge clk);
    apb_write(REG_SBE_COUNT, 32'h0);
    interval      = $urandom_range(3, 1);
    sc_period     = sc_step_period(interval);
    expected_mrt  = 0;
    expected_dflt = 0;
    @(posedge clk);
    #2;
    for (int i = 0; i < SC_ENTRIES; i++) begin
      if (!sc_seen_by_scrub(i)) continue;
      sc_flip_now(i, 22'(1) << $urandom_range(21));
      if (sc_is_mrt(i)) expected_mrt++;
      else expected_dflt++;
    end
    apb_write(REG_SCRUB_CFG, 32'(interval));
    start = cycle;
    do begin
      int corrected;
      apb_read(REG_SBE_COUNT, data);
      corrected = int'(data[31:24]) + int'(data[23:16]);
      if (data[15:0] != 16'h0) fail($sformatf("SBE_COUNT 0x%08h counts shadow or active words", data));
      if (corrected > int'((cycle - start) / sc_period) + 2)
        fail($sformatf("%0d corrections %0d cycles after INTERVAL %0d was written", corrected,
                       cycle - start, interval));
      if (corrected == expected_mrt + expected_dflt) break;
    end while (cycle - start < SC_ENTRIES * sc_period + 40);
    $display("[%0d] INTERVAL %0d: %0d MR and %0d default corrections in %0d cycles", cycle,
             interval, data[31:24], data[23:16], cycle - start);
    check_eq("SBE_COUNT MR field after one fast walk", longint'(data[31:24]), expected_mrt);
    check_eq("SBE_COUNT default field after one fast walk", longint'(data[23:16]), expected_dflt);
    for (int i = 0; i < SC_ENTRIES; i++) begin
      if (sc_stored(i) !== 22'(mrw_model_secded_encode(int'(sc_value[i]))))
        fail($sformatf("%s holds 0x%06h after the fast walk, clean codeword 0x%06h", sc_name(i),
                       sc_stored(i), 22'(mrw_model_secded_encode(int'(sc_value[i])))));
    end

    // Read back through APB: the values, and nothing left to correct
    apb_write(REG_SCRUB_CFG, 32'h0);
    apb_write(REG_SBE_COUNT, 32'h0);
    for (int i = 0; i < SC_ENTRIES; i++)
      apb_expect(sc_addr(i), {16'h0, sc_value[i]}, 32'hFFFF_FFFF, sc_name(i));
    apb_expect(REG_SBE_COUNT, 32'h0, 32'hFFFF_FFFF, "SBE_COUNT after reading both tables back");
    if (fault !== 1'b0) fail("fault raised by single-bit errors in the tables");
  endtask

  // ---------------------------------------------------------------------
  // POISONED WORDS, SINGLE-BIT COUNTS
  // ---------------------------------------------------------------------

  // Rising edges from raising dfi_ctrlupd_req to the first edge that samples the gate delta
  // of a pending step
  task automatic sc_gate_delta_latency(int ch, int lane, bit late, output int latency,
                                       output bit ok);
    corner_gate_pending(ch, lane, late, ok);
    if (!ok) return;
    @(negedge clk);
    corner_ctrlupd_req[ch] = 1'b1;
    ok = 0;
    latency = 0;
    while (latency < 4000) begin
      @(posedge clk);
      latency++;
      if (dut.eng_drv_delta.valid === 1'b1 && int'(dut.eng_drv_delta.ch) == ch) begin
        ok = 1;
        break;
      end
    end
    if (!ok) fail($sformatf("ch %0d: no gate delta in the update window", ch));
    corner_window_close(ch);
  endtask

  // A double-bit upset of an active gate word a number of cycles (+LEAD, 1 by default) before
  // the cycle in which a granted delta for its lane reaches the driver
  task automatic sc_poison_delta();
    int            ch;
    int            lane;
    int            slot;
    int            latency;
    int            lead;
    bit            late;
    bit            ok;
    bit            at_defaults;
    longint        flip_at;
    logic   [15:0] words[NUM_CH][SLOTS];
    if (!$value$plusargs("LEAD=%d", lead)) lead = 1;
    corner_boot(1);
    corner_train(0, 1, 32'h0);
    apb_write(REG_CTRL, 32'h4);
    corner_drive_on = 1;
    ch   = $urandom_range(NUM_CH - 1);
    lane = $urandom_range(L - 1);
    slot = lane * SLOTS_PER_LANE + SLOT_GATE;
    late = $urandom_range(1);

    // First step measures when the delta follows the request
    sc_gate_delta_latency(ch, lane, late, latency, ok);
    if (!ok) return;
    $display("[%0d] ch %0d lane %0d: gate delta sampled %0d edges after the request", cycle, ch,
             lane, latency);
    if (latency < lead + 1) begin
      fail($sformatf("stimulus: delta %0d edges after the request, too soon for a lead of %0d",
                     latency, lead));
      return;
    end
    repeat (100) @(posedge clk);

    // Second step, with the word made uncorrectable before its delta
    corner_gate_pending(ch, lane, late, ok);
    if (!ok) return;
    corner_default_words(0, -1, words);
    snapshot_trims();
    @(negedge clk);
    corner_ctrlupd_req[ch] = 1'b1;
    repeat (latency - 1 - lead) @(posedge clk);
    #2;
    dut.u_lockstep_chk.fault_injected = 1'b1;
    flip_at = cycle;
    corner_flip_active(ch, slot, corner_two_bit_mask());
    $display("[%0d] ch %0d slot %0d made uncorrectable, %0d cycles before the delta", cycle, ch,
             slot, lead);
    repeat (lead) @(posedge clk);
    @(posedge clk);
    if (!(dut.eng_drv_delta.valid === 1'b1 && int'(dut.eng_drv_delta.ch) == ch &&
          int'(dut.eng_drv_delta.lane) == lane))
      fail("stimulus: the gate delta did not reach the driver in the expected cycle");
    at_defaults = 0;
    while (cycle - flip_at <= SC_SAFE_LIMIT + 1) begin
      if (fault === 1'b1 && corner_bus_matches(words)) begin
        at_defaults = 1;
        break;
      end
      if (!trims_unchanged()) begin
        fail($sformatf("trim bus changed %0d cycles after the upset, before the default load",
                       cycle - flip_at));
        break;
      end
      @(posedge clk);
    end
    if (!at_defaults)
      fail($sformatf("no fault with defaults on the bus within %0d cycles of the upset",
                     SC_SAFE_LIMIT));
    else
      $display("[%0d] defaults %0d cycles after the upset", cycle, cycle - flip_at);
    @(negedge clk);
    corner_ctrlupd_req[ch] = 1'b0;
    @(posedge clk);
    corner_expect_info("poisoned gate word", 3, 0, ch, slot);
    apb_expect(REG_SP_VALID, 32'h0, 32'h1, "SP_VALID of the active set point");
    corner_hold("poisoned gate word, fault latched", words, 100);
    apb_write(REG_CTRL, 32'h0);
    corner_clear_fault();
    corner_train(0, 0, 32'h0);
    dut.u_lockstep_chk.fault_injected = 1'b0;
  endtask

  // Edge that sampled the last beat of the response to each channel's latest OSC_MSB read
  bit     sc_osc_watch;
  int     sc_osc_ahead [NUM_CH];  // responses of the channel still due before that one
  bit     sc_osc_armed [NUM_CH];
  longint sc_osc_done  [NUM_CH];
  int     sc_osc_owed  [NUM_CH];

  always @(posedge clk) begin
    if (sc_osc_watch && rst_n) begin
      if (cmd_rsp_valid === 1'b1 && cmd_rsp_last === 1'b1 && int'(cmd_rsp_ch) < NUM_CH) begin
        int ch;
        ch = int'(cmd_rsp_ch);
        if (sc_osc_owed[ch] > 0) sc_osc_owed[ch]--;
        if (sc_osc_armed[ch]) begin
          if (sc_osc_ahead[ch] == 0) begin
            sc_osc_done[ch]  = cycle;
            sc_osc_armed[ch] = 0;
          end else sc_osc_ahead[ch]--;
        end
      end
      if (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1 && int'(cmd_req_ch) < NUM_CH &&
          rp_has_response(cmd_req_op)) begin
        int ch;
        ch = int'(cmd_req_ch);
        if (cmd_req_op == CMD_MRR && cmd_req_mr_addr == mrt_addr[MRT_OSC_MSB]) begin
          sc_osc_ahead[ch] = sc_osc_owed[ch];
          sc_osc_armed[ch] = 1;
        end
        sc_osc_owed[ch]++;
      end
    end
  end

  initial begin
    sc_osc_watch = 0;
    foreach (sc_osc_owed[ch]) begin
      sc_osc_ahead[ch] = 0;
      sc_osc_armed[ch] = 0;
      sc_osc_done[ch]  = -1;
      sc_osc_owed[ch]  = 0;
    end
  end

  // A double-bit upset of an active write DQ word one cycle before the write step of its lane
  // that follows an oscillator read. The training is not scored, because only the bus before
  // the upset and the defaults after it are compared.
  task automatic sc_poison_wr_delta();
    int            ch;
    int            lane;
    int            slot;
    int            latency;
    bit            ok;
    bit            at_defaults;
    longint        start;
    longint        read_done;
    longint        flip_at;
    logic   [15:0] words[NUM_CH][SLOTS];
    dr_boot_only(1, 8'h84);
    allowed_ops     = '1;
    trim_wr_allowed = 1;
    dfi_first_init(0, $urandom_range(20, 2));
    trim_wr_allowed = 0;
    apb_expect(REG_SP_VALID, 32'h1, 32'h1, "SP_VALID after the first init");
    dr_config(0, 1024, 200);
    dram.start_drift(150, 0);
    ch = 0;
    foreach (sc_osc_owed[c]) sc_osc_owed[c] = 0;
    sc_osc_watch  = 1;
    ctrl_track_en = 1;
    apb_write(REG_CTRL, 32'h2);

    // First measurement of channel 0: edges from its OSC_MSB response to its first write step
    ok    = 0;
    start = cycle;
    sc_osc_done[ch] = -1;
    while (!ok && cycle - start < 60_000) begin
      @(posedge clk);
      if (dut.eng_drv_delta.valid === 1'b1 && dut.eng_drv_delta.gate === 1'b0 &&
          int'(dut.eng_drv_delta.ch) == ch && sc_osc_done[ch] >= 0) begin
        latency = int'(cycle - sc_osc_done[ch]);
        lane    = int'(dut.eng_drv_delta.lane);
        ok      = 1;
      end
    end
    if (!ok) begin
      fail("no write step on channel 0 within 60000 cycles of tracking");
      return;
    end
    $display("[%0d] ch %0d lane %0d: write step %0d edges after the OSC_MSB response", cycle, ch,
             lane, latency);
    if (latency < 2) begin
      fail($sformatf("stimulus: write step %0d edges after the response, too soon", latency));
      return;
    end

    // Next measurement of channel 0, with the word made uncorrectable one cycle before
    slot = lane * SLOTS_PER_LANE + SLOT_WR_DQ0 + $urandom_range(7);
    sc_osc_done[ch] = -1;
    start = cycle;
    while (sc_osc_done[ch] < 0 && cycle - start < 60_000) @(posedge clk);
    if (sc_osc_done[ch] < 0) begin
      fail("no second oscillator read of channel 0");
      return;
    end
    read_done = sc_osc_done[ch];
    corner_default_words(0, -1, words);
    while (cycle < read_done + latency - 2) @(posedge clk);
    snapshot_trims();
    #2;
    dut.u_lockstep_chk.fault_injected = 1'b1;
    flip_at = cycle;
    corner_flip_active(ch, slot, corner_two_bit_mask());
    $display("[%0d] ch %0d slot %0d made uncorrectable one cycle before its write step", cycle, ch,
             slot);
    @(posedge clk);
    @(posedge clk);
    if (!(dut.eng_drv_delta.valid === 1'b1 && dut.eng_drv_delta.gate === 1'b0 &&
          int'(dut.eng_drv_delta.ch) == ch && int'(dut.eng_drv_delta.lane) == lane))
      fail("stimulus: the write step did not reach the driver in the expected cycle");
    at_defaults = 0;
    while (cycle - flip_at <= SC_SAFE_LIMIT + 1) begin
      if (fault === 1'b1 && corner_bus_matches(words)) begin
        at_defaults = 1;
        break;
      end
      if (!trims_unchanged()) begin
        fail($sformatf("trim bus changed %0d cycles after the upset, before the default load",
                       cycle - flip_at));
        break;
      end
      @(posedge clk);
    end
    if (!at_defaults)
      fail($sformatf("no fault with defaults on the bus within %0d cycles of the upset",
                     SC_SAFE_LIMIT));
    else
      $display("[%0d] defaults %0d cycles after the upset", cycle, cycle - flip_at);
    sc_osc_watch = 0;
    corner_expect_info("poisoned write DQ word", 3, 0, ch, slot);
    apb_expect(REG_SP_VALID, 32'h0, 32'h1, "SP_VALID of the active set point");
    apb_write(REG_CTRL, 32'h0);
    ctrl_track_en = 0;
    corner_hold("poisoned write DQ word, fault latched", words, 100);
  endtask

  // One single-bit flip in each of three active words in the same cycle
  task automatic sc_sbe_three();
    int          ch    [3];
    int          slot  [3];
    logic [31:0] data;
    corner_boot(1);
    corner_train(0, 1, 32'h0);
    apb_write(REG_SBE_COUNT, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'hFF);
    apb_expect(REG_SBE_COUNT, 32'h0, 32'hFFFF_FFFF, "SBE_COUNT before the flips");
    for (int i = 0; i < 3; i++) begin
      bit again;
      do begin
        ch[i]   = $urandom_range(NUM_CH - 1);
        slot[i] = corner_random_slot(0);
        again   = 0;
        for (int j = 0; j < i; j++) if (ch[j] == ch[i] && slot[j] == slot[i]) again = 1;
      end while (again);
    end
    snapshot_trims();
    @(posedge clk);
    #2;
    for (int i = 0; i < 3; i++) begin
      dut.u_trim_driver.active_cw_q[ch[i]][corner_word(slot[i])] =
          dut.u_trim_driver.active_cw_q[ch[i]][corner_word(slot[i])] ^ TRIM_CW_W'(1 << $urandom_range(21));
      $display("[%0d] single-bit flip in active ch %0d slot %0d", cycle, ch[i], slot[i]);
    end
    repeat (8) @(posedge clk);
    if (!trims_unchanged()) fail("trim bus moved on single-bit flips");
    for (int i = 0; i < 3; i++) begin
      if (dut.u_trim_driver.active_cw_q[ch[i]][corner_word(slot[i])] !==
          sc_encode(exp_word[0][ch[i]][slot[i]]))
        fail($sformatf("active ch %0d slot %0d not corrected in place", ch[i], slot[i]));
    end
    apb_expect(REG_SBE_COUNT, 32'h0000_0300, 32'hFFFF_FFFF, "SBE_COUNT after three flips");
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.SBE", longint'(data[5]), 1);
    check_eq("IRQ_STATUS.FAULT", longint'(data[0]), 0);
    if (fault !== 1'b0) fail("fault raised by single-bit flips");
  endtask

  // ---------------------------------------------------------------------
  // SCRUBBER
  // ---------------------------------------------------------------------
  function automatic int sc_walk_cycles(int interval);
    return NUM_FSP * SLOTS * (interval < 3 ? 3 : interval);
  endfunction

  // Edge at which the scrub reads one shadow word; -1 when it did not within the limit
  task automatic sc_wait_scrub_read(int ch, int index, longint limit, output longint at);
    longint start;
    start = cycle;
    at    = -1;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (sc_ram_en[ch] === 1'b1 && sc_ram_we[ch] === 1'b0 && sc_ram_addr[ch] == index &&
          drv_apb_psel === 1'b0) begin
        at = cycle;
        break;
      end
    end
  endtask

  // A single-bit error found by the scrub and written back in the next cycle
  task automatic sc_sbe();
    int            f;
    int            ch;
    int            slot;
    int            interval;
    longint        read_at;
    logic   [21:0] cw;
    logic   [15:0] value;
    logic   [31:0] data;
    corner_boot(1);
    corner_train(0, 1, 32'h0);
    interval = $urandom_range(12, 1);
    apb_write(REG_SCRUB_CFG, 32'(interval));
    f    = $urandom_range(NUM_FSP - 1);
    ch   = $urandom_range(NUM_CH - 1);
    slot = $urandom_range(SLOTS - 1);
    value = (f == 0) ? exp_shadow[0][ch][slot] : reset_word(slot);
    repeat (20) @(posedge clk);
    apb_write(REG_SBE_COUNT, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'hFF);
    fx_flip(FX_STORE_SHADOW, f, ch, slot, fx_flip_mask(1));
    sc_wait_scrub_read(ch, f * SLOTS + slot, 2 * sc_walk_cycles(interval) + 200, read_at);
    if (read_at < 0) begin
      fail($sformatf("scrub never read f %0d ch %0d slot %0d (INTERVAL %0d)", f, ch, slot, interval));
      return;
    end
    @(posedge clk);
    if (!(sc_ram_en[ch] === 1'b1 && sc_ram_we[ch] === 1'b1 && sc_ram_addr[ch] == f * SLOTS + slot))
      fail("scrub write-back not in the cycle after its read");
    else if (sc_ram_wdata[ch] !== sc_encode(value))
      fail($sformatf("scrub wrote back 0x%06h, clean codeword 0x%06h", sc_ram_wdata[ch],
                     sc_encode(value)));
    repeat (4) @(posedge clk);
    sc_shadow_cw(f, ch, slot, cw);
    check_eq("shadow codeword after the scrub", longint'(cw), longint'(sc_encode(value)));
    repeat (sc_walk_cycles(interval) + 50) @(posedge clk);
    apb_expect(REG_SBE_COUNT, 32'h0000_0001, 32'hFFFF_FFFF, "SBE_COUNT after one scrubbed error");
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.SBE", longint'(data[5]), 1);
    check_eq("IRQ_STATUS.FAULT", longint'(data[0]), 0);
    if (slot_defined(slot))
      apb_expect(shadow_addr(ch, f, slot), {16'h0, value}, 32'hFFFF_FFFF, "scrubbed shadow word");
  endtask

  // Accesses of one shadow word during the race trials, as cycle and kind (0 read, 1 write)
  bit     sc_race_on;
  int     sc_race_ch;
  int     sc_race_index;
  longint sc_race_cycle[$];
  bit     sc_race_write[$];

  always @(posedge clk) begin
    if (sc_race_on && sc_ram_en[sc_race_ch] === 1'b1 && sc_ram_addr[sc_race_ch] == sc_race_index) begin
      sc_race_cycle.push_back(cycle);
      sc_race_write.push_back(sc_ram_we[sc_race_ch] === 1'b1);
    end
  end

  initial sc_race_on = 0;

  // APB writes to a word with a single-bit error, landing around the scrub of that word
  task automatic sc_race();
    int            f;
    int            ch;
    int            slot;
    int            index;
    int            period;
    int            trials;
    int            early;
    int            after;
    longint        read_at;
    longint        next_read;
    logic   [15:0] value;
    logic   [21:0] cw;
    corner_boot(1);
    corner_train(0, 1, 32'h0);
    apb_write(REG_SCRUB_CFG, 32'd3);
    apb_gap_max = 0;
    period = sc_walk_cycles(3);
    f      = 1 + $urandom_range(NUM_FSP - 2);
    ch     = $urandom_range(NUM_CH - 1);
    slot   = corner_random_slot(0);
    index  = f * SLOTS + slot;
    trials = 0;
    sc_race_ch    = ch;
    sc_race_index = index;
    early = 0;
    after = 0;
    for (int offset = -8; offset <= 6; offset++) begin
      fx_flip(FX_STORE_SHADOW, f, ch, slot, fx_flip_mask(1));
      sc_wait_scrub_read(ch, index, 2 * period + 200, read_at);
      if (read_at < 0) begin
        fail($sformatf("scrub never read f %0d ch %0d slot %0d", f, ch, slot));
        return;
      end
      repeat (3) @(posedge clk);
      fx_flip(FX_STORE_SHADOW, f, ch, slot, fx_flip_mask(1));
      next_read = read_at + period;
      while (cycle < next_read + offset) @(posedge clk);
      value = 16'($urandom);
      sc_race_cycle.delete();
      sc_race_write.delete();
      sc_race_on = 1;
      apb_write(shadow_addr(ch, f, slot), {16'h0, value});
      repeat (6) @(posedge clk);
      sc_race_on = 0;
      begin
        string  trace;
        longint scrub_read;
        longint apb_write_at;
        scrub_read   = -1;
        apb_write_at = -1;
        trace        = "";
        foreach (sc_race_cycle[i]) begin
          trace = {trace, $sformatf(" %0s@%0d", sc_race_write[i] ? "W" : "R", sc_race_cycle[i] - next_read)};
          if (!sc_race_write[i] && scrub_read < 0) scrub_read = sc_race_cycle[i];
        end
        foreach (sc_race_cycle[i])
          if (sc_race_write[i] && sc_race_cycle[i] != scrub_read + 1) apb_write_at = sc_race_cycle[i];
        if (scrub_read >= 0 && apb_write_at >= 0) begin
          if (apb_write_at < scrub_read) early++;
          if (apb_write_at > scrub_read + 1) after++;
        end
        $display("offset %0d: accesses relative to the predicted scrub read:%0s", offset, trace);
      end
      sc_shadow_cw(f, ch, slot, cw);
      if (cw !== sc_encode(value))
        fail($sformatf("offset %0d: shadow codeword 0x%06h after the write of 0x%04h, expected 0x%06h",
                       offset, cw, value, sc_encode(value)));
      apb_expect(shadow_addr(ch, f, slot), {16'h0, value}, 32'hFFFF_FFFF, $sformatf(
                 "offset %0d: shadow word written during the scrub", offset));
      trials++;
    end
    apb_gap_max = 3;
    if (early == 0 || after == 0)
      fail($sformatf("stimulus: %0d writes landed before the scrub read and %0d after its write-back, both must occur",
                     early, after));
    if (fault !== 1'b0) fail("fault during the scrub race");
    $display("%0d writes raced the scrub", trials);
  endtask

  // Mirror writes of a gate delta to a shadow word with a single-bit error, landing around the
  // scrub of that word: the mirrored value is kept every time
  task automatic sc_mirror_race();
    int            ch;
    int            lane;
    int            slot;
    int            index;
    int            period;
    int            early;
    int            after;
    bit            late;
    bit            ok;
    longint        at;
    longint        read_at;
    longint        next_read;
    trim_delta_t   delta;
    logic   [15:0] gate;
    logic   [15:0] offset_word;
    logic   [21:0] cw;
    corner_boot(1);
    corner_train(0, 1, 32'h0);
    apb_write(REG_SCRUB_CFG, 32'd3);
    apb_write(REG_CTRL, 32'h4);
    // The race is with a ctrlupd window, so the gate step must not ask for a phyupd
    // window of its own before the test opens one
    apb_write(16'(32'(REG_FSP2_BASE) + 32'hC), 32'hFFFF_0100);
    corner_drive_on = 1;
    period        = sc_walk_cycles(3);
    ch            = $urandom_range(NUM_CH - 1);
    lane          = $urandom_range(L - 1);
    slot          = lane * SLOTS_PER_LANE + SLOT_GATE;
    index         = slot;
    gate          = exp_word[0][ch][slot];
    offset_word   = exp_word[0][ch][lane*SLOTS_PER_LANE+SLOT_GATE_OFS];
    sc_race_ch    = ch;
    sc_race_index = index;
    early         = 0;
    after         = 0;
    for (int offset = -16; offset <= 8; offset += 2) begin
      late = $urandom_range(1);
      corner_gate_pending(ch, lane, late, ok);
      if (!ok) return;
      fx_flip(FX_STORE_SHADOW, 0, ch, slot, fx_flip_mask(1));
      sc_wait_scrub_read(ch, index, 2 * period + 200, read_at);
      if (read_at < 0) begin
        fail($sformatf("scrub never read ch %0d slot %0d", ch, slot));
        return;
      end
      repeat (3) @(posedge clk);
      fx_flip(FX_STORE_SHADOW, 0, ch, slot, fx_flip_mask(1));
      next_read = read_at + period;
      while (cycle < next_read + offset) @(posedge clk);
      sc_race_cycle.delete();
      sc_race_write.delete();
      sc_race_on = 1;
      corner_window_delta(ch, delta, at, ok);
      corner_window_close(ch);
      if (!ok) return;
      gate        = corner_gate_moved(gate, late ? 4'sd1 : -4'sd1);
      offset_word = offset_word + (late ? 16'd1 : 16'hFFFF);
      while (cycle < next_read + 12) @(posedge clk);
      repeat (8) @(posedge clk);
      sc_race_on = 0;
      begin
        string  trace;
        longint scrub_read;
        longint mirror_at;
        scrub_read = -1;
        mirror_at  = -1;
        trace      = "";
        foreach (sc_race_cycle[i]) begin
          trace = {trace, $sformatf(" %0s@%0d", sc_race_write[i] ? "W" : "R", sc_race_cycle[i] - next_read)};
          if (!sc_race_write[i] && scrub_read < 0) scrub_read = sc_race_cycle[i];
        end
        foreach (sc_race_cycle[i])
          if (sc_race_write[i] && sc_race_cycle[i] != scrub_read + 1) mirror_at = sc_race_cycle[i];
        if (scrub_read >= 0 && mirror_at >= 0) begin
          if (mirror_at < scrub_read) early++;
          if (mirror_at > scrub_read + 1) after++;
        end
        $display("request offset %0d: accesses relative to the predicted scrub read:%0s", offset,
                 trace);
      end
      sc_shadow_cw(0, ch, slot, cw);
      if (cw !== sc_encode(gate))
        fail($sformatf("request offset %0d: shadow gate codeword 0x%06h, mirrored 0x%04h expected 0x%06h",
                       offset, cw, gate, sc_encode(gate)));
      sc_shadow_cw(0, ch, lane * SLOTS_PER_LANE + SLOT_GATE_OFS, cw);
      if (cw !== sc_encode(offset_word))
        fail($sformatf("request offset %0d: shadow gate offset codeword 0x%06h, expected 0x%06h",
                       offset, cw, sc_encode(offset_word)));
      repeat (70) @(posedge clk);
    end
    if (early == 0 || after == 0)
      fail($sformatf("stimulus: %0d mirror writes landed before the scrub read and %0d after its write-back, both must occur",
                     early, after));
    apb_write(REG_CTRL, 32'h0);
    if (fault !== 1'b0) fail("fault during the mirror race");
  endtask

  // A double-bit error in a set point that is not active: safe state with the active
  // set point's defaults, the word repaired
  task automatic sc_double();
    int            f;
    int            ch;
    int            slot;
    int            info_fsp;
    longint        read_at;
    bit            at_defaults;
    logic   [21:0] cw;
    logic   [15:0] words[NUM_CH][SLOTS];
    corner_boot(2);
    corner_train(0, 1, 32'h0);
    corner_train(1, 0, 32'h0);
    apb_write(REG_SCRUB_CFG, 32'($urandom_range(6, 1)));
    f    = 0;
    ch   = $urandom_range(NUM_CH - 1);
    slot = corner_random_slot(0);
    corner_default_words(1, -1, words);
    dut.u_lockstep_chk.fault_injected = 1'b1;
    fault_expected = 1;
    fx_flip(FX_STORE_SHADOW, f, ch, slot, fx_flip_mask(2));
    sc_wait_scrub_read(ch, f * SLOTS + slot, 2 * sc_walk_cycles(6) + 200, read_at);
    if (read_at < 0) begin
      fail("scrub never read the uncorrectable word");
      return;
    end
    at_defaults = 0;
    while (cycle - read_at <= SC_SAFE_LIMIT) begin
      if (fault === 1'b1 && corner_bus_matches(words)) begin
        at_defaults = 1;
        break;
      end
      @(posedge clk);
    end
    if (!at_defaults) begin
      fail($sformatf("no fault with the defaults of active set point 1 within %0d cycles of the scrub read",
                     SC_SAFE_LIMIT));
      corner_check_bus("after the scrub found an uncorrectable word", words);
    end else $display("[%0d] defaults %0d cycles after the scrub read", cycle, cycle - read_at);
    corner_expect_info("uncorrectable shadow word found by the scrub", 2, f, ch, slot);
    apb_expect(REG_SP_VALID, 32'h0, 32'h3, "SP_VALID of the active and the failing set point");
    repeat (10) @(posedge clk);
    sc_shadow_cw(f, ch, slot, cw);
    check_eq("shadow codeword after the repair", longint'(cw), longint'(sc_encode(reset_word(slot))));
    corner_hold("uncorrectable word found by the scrub, fault latched", words, 100);
    corner_clear_fault();
    corner_train(1, 0, 32'h0);
    dut.u_lockstep_chk.fault_injected = 1'b0;
  endtask

  // First access-phase edge of the latest APB transfer
  longint sc_apb_access_at;
  bit     sc_apb_access_prev;

  always @(posedge clk) begin
    bit access;
    access = apb_psel === 1'b1 && apb_penable === 1'b1;
    if (access && !sc_apb_access_prev) sc_apb_access_at = cycle;
    sc_apb_access_prev = access;
  end

  initial begin
    sc_apb_access_at   = -1;
    sc_apb_access_prev = 0;
  end

  // Edge at which a table entry first holds its clean codeword, -1 when not by the limit.
  // The write-back at the end of step cycle g shows here at edge g + 1.
  // The first edge with irq high (only IRQ_ENABLE.SBE set) comes with it.
  task automatic sc_wait_table_clean(int index, logic [15:0] value, longint limit,
                                     output longint at, output longint irq_at);
    at     = -1;
    irq_at = -1;
    while (cycle <= limit && (at < 0 || irq_at < 0)) begin
      @(posedge clk);
      if (at < 0 && sc_stored(index) === 22'(mrw_model_secded_encode(int'(value)))) at = cycle;
      if (irq_at < 0 && irq === 1'b1) irq_at = cycle;
    end
  endtask

  // Table scrub race: one hazard cycle of the three-stage table scrub step.
  //   +HAZARD=write  APB write of the entry, first access phase in g + AT (0 to 3)
  //   +HAZARD=read   APB read that corrects the entry, first access phase in g + AT (1, 2)
  //   +HAZARD=row    single-bit error of an active-row default word, first seen in g
  // The entry holds a single-bit error when the step reads it in cycle g. Expected values
  // follow Scrubbing: the other access's value is kept, and the word is counted once.
  task automatic sc_table_race(string hazard, int at);
    localparam int TRIALS = 4;
    int            period;
    int            active;
    int            target;
    int            anchor;
    int            distance;
    int            lead;
    longint        clean_at;
    longint        irq_at;
    longint        step_at;
    longint        access_at;
    logic   [15:0] value[SC_ENTRIES];
    logic   [15:0] written;
    logic   [31:0] data;
    logic   [31:0] field;
    logic   [31:0] expected;
    reset_dut($urandom_range(6, 3));
    wait_init_done();
    apb_read(REG_STATUS, data);
    active      = int'(data[10:8]);
    sc_active   = active;
    apb_gap_max = 0;
    period      = 3;
    for (int i = 0; i < SC_ENTRIES; i++) begin
      value[i] = 16'($urandom);
      apb_write(sc_addr(i), {16'h0, value[i]});
    end
    apb_write(REG_SBE_COUNT, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    apb_write(REG_IRQ_ENABLE, 32'h20);
    apb_write(REG_SCRUB_CFG, 32'(period));

    // Latency from the call of a transfer to its first access phase
    begin
      longint called;
      called = cycle;
      apb_read(REG_ID, data);
      lead = int'(sc_apb_access_at - called);
      $display("APB first access phase %0d edges after the call", lead);
    end

    for (int trial = 0; trial < TRIALS; trial++) begin
      // Target entry and the entry whose step anchors the walk
      if (hazard == "row") begin
        target = MRT_ENTRIES + active * NUM_KINDS + $urandom_range(NUM_KINDS - 1);
        anchor = $urandom_range(MRT_ENTRIES - 1);
      end else begin
        do target = $urandom_range(SC_ENTRIES - 1); while (!sc_seen_by_scrub(target));
        anchor = target;
      end
      distance = (target - anchor + SC_ENTRIES) % SC_ENTRIES;
      if (distance == 0) distance = SC_ENTRIES;

      // Anchor: a single-bit error, and the edge its write-back shows
      @(posedge clk);
      #2;
      sc_flip_now(anchor, 22'(1) << $urandom_range(21));
      sc_wait_table_clean(anchor, value[anchor], cycle + 2 * SC_ENTRIES * period + 20, clean_at,
                          irq_at);
      if (clean_at < 0) begin
        fail($sformatf("trial %0d: %s never written back by the scrub", trial, sc_name(anchor)));
        return;
      end
      // Write-back at the end of g + 2 and the interrupt from g + 4 place the step alike
      if (irq_at != clean_at + 1)
        fail($sformatf("trial %0d: %s written back at edge %0d, irq at %0d, expected %0d", trial,
                       sc_name(anchor), clean_at, irq_at, clean_at + 1));
      step_at = clean_at - 3 + longint'(distance) * period;
      if (step_at - cycle < 60) step_at += longint'(SC_ENTRIES) * period;
      repeat (8) @(posedge clk);
      apb_write(REG_SBE_COUNT, 32'h0);
      apb_write(REG_IRQ_STATUS, 32'h1FF);

      // The error in the target before its step reads it, or in the read cycle itself for
      // the active row, whose decoder corrects it in that cycle
      if (hazard == "row") begin
        while (cycle < step_at - 1) @(posedge clk);
      end else begin
        while (cycle < step_at - 20) @(posedge clk);
      end
      #2;
      sc_flip_now(target, 22'(1) << $urandom_range(21));
      written = value[target];

      if (hazard == "write" || hazard == "read") begin
        while (cycle < step_at + at - lead) @(posedge clk);
        if (hazard == "write") begin
          written = 16'($urandom);
          apb_write(sc_addr(target), {16'h0, written});
          value[target] = written;
        end else begin
          apb_expect(sc_addr(target), {16'h0, written}, 32'hFFFF_FFFF, $sformatf(
                     "trial %0d: APB read of %s in g + %0d", trial, sc_name(target), at));
        end
        access_at = sc_apb_access_at;
        if (access_at - step_at != at) begin
          fail($sformatf("stimulus: trial %0d first access phase in g + %0d, not g + %0d", trial,
                         access_at - step_at, at));
          return;
        end
      end
      repeat (12) @(posedge clk);

      // One correction counted, by whichever decoder kept it, and none by a dropped step
      expected = 1;
      if (hazard == "write") expected = at >= 3 ? 1 : 0;
      apb_read(REG_SBE_COUNT, data);
      field = sc_is_mrt(target) ? data[31:24] : data[23:16];
      $display("[%0d] trial %0d: %s, %s in g + %0d, SBE_COUNT 0x%08h", cycle, trial,
               sc_name(target), hazard, hazard == "row" ? 0 : at, data);
      check_eq($sformatf("trial %0d: SBE_COUNT field of %s", trial, sc_name(target)),
               longint'(field), longint'(expected));
      if (sc_stored(target) !== 22'(mrw_model_secded_encode(int'(written))))
        fail($sformatf("trial %0d: %s holds 0x%06h, expected the clean codeword of 0x%04h", trial,
                       sc_name(target), sc_stored(target), written));
      apb_expect(sc_addr(target), {16'h0, written}, 32'hFFFF_FFFF, $sformatf(
                 "trial %0d: %s read back", trial, sc_name(target)));
      apb_write(REG_SBE_COUNT, 32'h0);
      apb_write(REG_IRQ_STATUS, 32'h1FF);
    end
    apb_gap_max = 3;
    if (fault !== 1'b0) fail("fault during the table scrub race");
  endtask

  // The tests run in a process of their own, as the fault tests do
  string sc_test;
  event  sc_test_go;
  event  sc_test_done;

  initial begin
    forever begin
      @(sc_test_go);
      case (sc_test)
        "poison_delta":      sc_poison_delta();
        "poison_wr_delta":   sc_poison_wr_delta();
        "sbe_three":         sc_sbe_three();
        "scrub_sbe":         sc_sbe();
        "scrub_race": begin
          string hazard;
          int    at;
          if (!$value$plusargs("AT=%d", at)) at = 1;
          if ($value$plusargs("HAZARD=%s", hazard)) sc_table_race(hazard, at);
          else sc_race();
        end
        "scrub_mirror_race": sc_mirror_race();
        "scrub_double":      sc_double();
        default:             fail($sformatf("unknown store test %s", sc_test));
      endcase
      ->sc_test_done;
    end
  end

  task automatic scrub_tests(input string name, output bit ran);
    ran = name inside {"poison_delta", "poison_wr_delta", "sbe_three", "scrub_sbe", "scrub_race",
                         "scrub_mirror_race", "scrub_double"};
    corner_running = ran;
    if (ran) begin
      sc_test = name;
      ->sc_test_go;
      @(sc_test_done);
    end else if (name == "table_scrub") begin
      ran = 1'b1;
      sc_table_scrub();
    end
  endtask
