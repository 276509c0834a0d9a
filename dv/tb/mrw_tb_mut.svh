  // ---------------------------------------------------------------------
  // TABLE SCRUBBER
  // ---------------------------------------------------------------------
  localparam int TS_ENTRIES = MRT_ENTRIES + NUM_FSP * NUM_KINDS;  // one walk of both tables
  localparam int TS_LATENCY = 4;  // step to SBE_COUNT and IRQ_STATUS.SBE

  logic [15:0] ts_value     [TS_ENTRIES];
  int          ts_active;
  longint      ts_anchor_at;
  int          ts_anchor;
  int          ts_period;

  function automatic int ts_step_period(int interval);
    return interval < 3 ? 3 : interval;
  endfunction

  function automatic bit ts_is_mrt(int index);
    return index < MRT_ENTRIES;
  endfunction

  function automatic int ts_fsp(int index);
    return (index - MRT_ENTRIES) / NUM_KINDS;
  endfunction

  function automatic int ts_kind(int index);
    return (index - MRT_ENTRIES) % NUM_KINDS;
  endfunction

  function automatic logic [15:0] ts_addr(int index);
    if (ts_is_mrt(index)) return 16'(32'(REG_MRT_BASE) + 4 * index);
    return dflt_addr(ts_fsp(index), ts_kind(index));
  endfunction

  function automatic string ts_name(int index);
    if (ts_is_mrt(index)) return $sformatf("MR entry %0d", index);
    return $sformatf("default f %0d kind %0d", ts_fsp(index), ts_kind(index));
  endfunction

  // The row decoders of the active set point correct its default words in every cycle, so
  // the scrubber's own corrections are seen only outside that row
  function automatic bit ts_seen_by_scrub(int index);
    return ts_is_mrt(index) || ts_fsp(index) != ts_active;
  endfunction

  function automatic logic [21:0] ts_stored(int index);
    if (ts_is_mrt(index)) return dut.u_apb_regs.u_cfg_tables.mrt_cw_q[index];
    return dut.u_apb_regs.u_cfg_tables.dflt_cw_q[ts_fsp(index)][ts_kind(index)];
  endfunction

  task automatic ts_flip_now(int index, logic [21:0] mask);
    if (ts_is_mrt(index))
      dut.u_apb_regs.u_cfg_tables.mrt_cw_q[index] = dut.u_apb_regs.u_cfg_tables.mrt_cw_q[index] ^ mask;
    else
      dut.u_apb_regs.u_cfg_tables.dflt_cw_q[ts_fsp(index)][ts_kind(index)] =
          dut.u_apb_regs.u_cfg_tables.dflt_cw_q[ts_fsp(index)][ts_kind(index)] ^ mask;
  endtask

  task automatic ts_flip(int index);
    ts_flip_now(index, 22'(1) << $urandom_range(21));
    $display("[%0d] single-bit flip in %s", cycle, ts_name(index));
  endtask

  // First cycle with irq high, -1 when none by the limit
  task automatic ts_wait_irq(longint limit, output longint at);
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
  task automatic ts_check_corrected(int index, string what);
    logic [31:0] expected;
    if (ts_stored(index) !== 22'(mrw_model_secded_encode(int'(ts_value[index]))))
      fail($sformatf("%s: %s holds 0x%06h after the scrub, clean codeword 0x%06h", what,
                     ts_name(index), ts_stored(index),
                     22'(mrw_model_secded_encode(int'(ts_value[index])))));
    expected = ts_is_mrt(index) ? 32'h0100_0000 : 32'h0001_0000;
    apb_expect(REG_SBE_COUNT, expected, 32'hFFFF_FFFF, $sformatf("%s: SBE_COUNT", what));
    apb_write(REG_SBE_COUNT, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'h20);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail($sformatf("%s: irq high after IRQ_STATUS.SBE was cleared", what));
  endtask

  // Flip one bit of an entry and wait for the step that visits it, d steps after the anchor
  // step, or a whole walk later when that step is too close to tell from the flip
  task automatic ts_visit(int index, string what);
    int     distance;
    longint due;
    longint at;
    distance = (index - ts_anchor + TS_ENTRIES) % TS_ENTRIES;
    if (distance == 0) distance = TS_ENTRIES;
    due = ts_anchor_at + longint'(distance) * ts_period;
    if (due - cycle < 3 * TS_LATENCY) due += longint'(TS_ENTRIES) * ts_period;
    if (index == ts_anchor) ts_check_corrected(ts_anchor, "previous step");
    @(posedge clk);
    #2;
    ts_flip(index);
    if (index != ts_anchor) ts_check_corrected(ts_anchor, "previous step");
    ts_wait_irq(due + TS_LATENCY, at);
    if (at < 0) begin
      fail($sformatf("%s: %s not corrected by cycle %0d, %0d steps of %0d cycles after %s",
                     what, ts_name(index), due + TS_LATENCY, (due - ts_anchor_at) / ts_period,
                     ts_period, ts_name(ts_anchor)));
      return;
    end
    if (at < due - TS_LATENCY)
      fail($sformatf("%s: %s corrected at cycle %0d, %0d cycles early for a walk of %0d cycles a step",
                     what, ts_name(index), at, due - at, ts_period));
    $display("[%0d] %s corrected, predicted %0d", at, ts_name(index), due);
    ts_anchor_at = at;
    ts_anchor    = index;
  endtask

  task automatic ts_random_target(output int index);
    do index = $urandom_range(TS_ENTRIES - 1); while (!ts_seen_by_scrub(index));
  endtask

  task automatic test_table_scrub();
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
    ts_active = int'(data[10:8]);

    // Distinct contents in both tables
    for (int i = 0; i < TS_ENTRIES; i++) begin
      ts_value[i] = 16'($urandom);
      apb_write(ts_addr(i), {16'h0, ts_value[i]});
    end
    apb_write(REG_SBE_COUNT, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    apb_write(REG_IRQ_ENABLE, 32'h20);

    // Walk order and spacing, steps far enough apart to tell neighbours apart
    interval  = $urandom_range(100, 40);
    ts_period = ts_step_period(interval);
    apb_write(REG_SCRUB_CFG, 32'(interval));
    repeat (300) @(posedge clk);
    ts_random_target(index);
    flip_at = cycle;
    @(posedge clk);
    #2;
    ts_flip(index);
    ts_wait_irq(flip_at + longint'(TS_ENTRIES) * ts_period + TS_LATENCY + 2, at);
    if (at < 0) begin
      fail($sformatf("%s not corrected within one walk of %0d steps of %0d cycles", ts_name(index),
                     TS_ENTRIES, ts_period));
      return;
    end
    $display("[%0d] %s corrected %0d cycles after its flip, INTERVAL %0d", at, ts_name(index),
             at - flip_at, interval);
    ts_anchor_at = at;
    ts_anchor    = index;

    targets.push_back((index + 1) % TS_ENTRIES);
    targets.push_back((index + 3) % TS_ENTRIES);
    targets.push_back(MRT_ENTRIES - 1);
    targets.push_back(TS_ENTRIES - 1);
    targets.push_back(0);
    targets.push_back(ts_active == 0 ? MRT_ENTRIES + NUM_KINDS : MRT_ENTRIES);
    targets.push_back(TS_ENTRIES - NUM_KINDS);
    for (int i = 0; i < 3; i++) begin
      ts_random_target(next);
      targets.push_back(next);
    end
    foreach (targets[i]) begin
      if (!ts_seen_by_scrub(targets[i])) continue;
      ts_visit(targets[i], $sformatf("target %0d", i));
    end

    // Stopped between two steps: no step while INTERVAL is 0, then the walk resumes where it
    // stopped as soon as INTERVAL is written again
    steps = 1;
    while (ts_anchor_at + longint'(steps) * ts_period + ts_period / 2 < cycle + 40 ||
           !ts_seen_by_scrub((ts_anchor + steps + 1) % TS_ENTRIES))
      steps++;
    next = (ts_anchor + steps + 1) % TS_ENTRIES;
    stop_at = ts_anchor_at + longint'(steps) * ts_period + ts_period / 2;
    ts_check_corrected(ts_anchor, "last target");
    while (cycle < stop_at - 3) @(posedge clk);
    apb_write(REG_SCRUB_CFG, 32'h0);
    @(posedge clk);
    #2;
    ts_flip(next);
    ts_wait_irq(cycle + 2 * TS_ENTRIES * ts_period, at);
    if (at >= 0) fail($sformatf("%s corrected at cycle %0d with INTERVAL 0", ts_name(next), at));
    start = cycle;
    apb_write(REG_SCRUB_CFG, 32'(interval));
    ts_wait_irq(cycle + TS_LATENCY + 4, at);
    if (at < 0)
      fail($sformatf("%s, next in the walk, not corrected as INTERVAL was written again",
                     ts_name(next)));
    else
      $display("[%0d] %s corrected %0d cycles after the write of INTERVAL began", at,
               ts_name(next), at - start);
    ts_anchor_at = at;
    ts_anchor    = next;
    ts_visit((next + 2) % TS_ENTRIES, "after the restart");

    // Fastest walk: every entry outside the active row holds an error, at most one is
    // corrected per step, and all of them within one walk
    ts_check_corrected(ts_anchor, "last target");
    apb_write(REG_SCRUB_CFG, 32'h0);
    repeat (ts_period + 8) @(posedge clk);
    apb_write(REG_SBE_COUNT, 32'h0);
    interval      = $urandom_range(3, 1);
    ts_period     = ts_step_period(interval);
    expected_mrt  = 0;
    expected_dflt = 0;
    @(posedge clk);
    #2;
    for (int i = 0; i < TS_ENTRIES; i++) begin
      if (!ts_seen_by_scrub(i)) continue;
      ts_flip_now(i, 22'(1) << $urandom_range(21));
      if (ts_is_mrt(i)) expected_mrt++;
      else expected_dflt++;
    end
    apb_write(REG_SCRUB_CFG, 32'(interval));
    start = cycle;
    do begin
      int corrected;
      apb_read(REG_SBE_COUNT, data);
      corrected = int'(data[31:24]) + int'(data[23:16]);
      if (data[15:0] != 16'h0) fail($sformatf("SBE_COUNT 0x%08h counts shadow or active words", data));
      if (corrected > int'((cycle - start) / ts_period) + 2)
        fail($sformatf("%0d corrections %0d cycles after INTERVAL %0d was written", corrected,
                       cycle - start, interval));
      if (corrected == expected_mrt + expected_dflt) break;
    end while (cycle - start < TS_ENTRIES * ts_period + 40);
    $display("[%0d] INTERVAL %0d: %0d MR and %0d default corrections in %0d cycles", cycle,
             interval, data[31:24], data[23:16], cycle - start);
    check_eq("SBE_COUNT MR field after one fast walk", longint'(data[31:24]), expected_mrt);
    check_eq("SBE_COUNT default field after one fast walk", longint'(data[23:16]), expected_dflt);
    for (int i = 0; i < TS_ENTRIES; i++) begin
      if (ts_stored(i) !== 22'(mrw_model_secded_encode(int'(ts_value[i]))))
        fail($sformatf("%s holds 0x%06h after the fast walk, clean codeword 0x%06h", ts_name(i),
                       ts_stored(i), 22'(mrw_model_secded_encode(int'(ts_value[i])))));
    end

    // Read back through APB: the values, and nothing left to correct
    apb_write(REG_SCRUB_CFG, 32'h0);
    apb_write(REG_SBE_COUNT, 32'h0);
    for (int i = 0; i < TS_ENTRIES; i++)
      apb_expect(ts_addr(i), {16'h0, ts_value[i]}, 32'hFFFF_FFFF, ts_name(i));
    apb_expect(REG_SBE_COUNT, 32'h0, 32'hFFFF_FFFF, "SBE_COUNT after reading both tables back");
    if (fault !== 1'b0) fail("fault raised by single-bit errors in the tables");
  endtask

  // ---------------------------------------------------------------------
  // TRACKER AFTER AN ABORT
  // ---------------------------------------------------------------------
  localparam int TA_INTERVAL = 16384;  // one measurement per channel in the checked span
  localparam int TA_RESP = 4000;  // request outlives the end-of-job checks without a grant
  localparam int TA_PORT_SLACK = 400;  // other channels' turns and cmd_req_ready stalls

  bit                ta_watch;
  bit                ta_grant;
  longint            ta_rise      [NUM_CH];  // first rise of the request while watched, -1 before
  longint            ta_fall      [NUM_CH];  // first fall after that rise
  longint            ta_open      [NUM_CH];  // first cycle with the window open
  longint            ta_last_step [NUM_CH];
  longint            ta_last_beat [NUM_CH];
  int                ta_steps     [NUM_CH];
  logic [NUM_CH-1:0] ta_req_prev;

  always @(posedge clk) begin
    logic [NUM_CH-1:0] open;
    open = (dfi_phyupd_req & dfi_phyupd_ack) | (dfi_ctrlupd_req & dfi_ctrlupd_ack);
    if (ta_watch && rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (dfi_phyupd_req[c] === 1'b1 && !ta_req_prev[c] && ta_rise[c] < 0) ta_rise[c] = cycle;
        if (dfi_phyupd_req[c] !== 1'b1 && ta_req_prev[c] && ta_rise[c] >= 0 && ta_fall[c] < 0)
          ta_fall[c] = cycle;
        if (open[c] === 1'b1 && ta_open[c] < 0) ta_open[c] = cycle;
        if (cmd_rsp_valid === 1'b1 && int'(cmd_rsp_ch) == c) ta_last_beat[c] = cycle;
      end
      if (dut.eng_drv_delta.valid === 1'b1 && dut.eng_drv_delta.gate === 1'b0) begin
        int c;
        c = int'(dut.eng_drv_delta.ch);
        if (c < NUM_CH && open[c] === 1'b1) begin
          ta_last_step[c] = cycle;
          ta_steps[c]++;
        end
      end
    end
    for (int c = 0; c < NUM_CH; c++) ta_req_prev[c] = dfi_phyupd_req[c] === 1'b1;
    if (ta_grant) extra_ack = ta_req_prev;
  end

  initial begin
    ta_watch    = 0;
    ta_grant    = 0;
    ta_req_prev = '0;
  end

  function automatic void ta_arm();
    for (int c = 0; c < NUM_CH; c++) begin
      ta_rise[c]      = -1;
      ta_fall[c]      = -1;
      ta_open[c]      = -1;
      ta_last_step[c] = -1;
      ta_last_beat[c] = -1;
      ta_steps[c]     = 0;
    end
  endfunction

  // OSC_START, then the two MRRs back to back, of one channel in the commands taken since
  // the window opened, against the timing of Measurement
  function automatic void ta_check_commands(int c, int runtime);
    int     found;
    longint start_at;
    found = 0;
    foreach (q_cmd[i]) begin
      if (int'(q_cmd[i].ch) != c) continue;
      case (found)
        0: begin
          if (q_cmd[i].op != CMD_OSC_START) begin
            fail($sformatf("ch %0d: first command after the retrain op %0d, expected OSC_START", c,
                           q_cmd[i].op));
            return;
          end
          if (q_cmd[i].offer_cycle <= ta_open[c])
            fail($sformatf("ch %0d: OSC_START offered at %0d, window first open at %0d", c,
                           q_cmd[i].offer_cycle, ta_open[c]));
          if (q_cmd[i].offer_cycle > ta_open[c] + TA_PORT_SLACK)
            fail($sformatf("ch %0d: OSC_START offered %0d cycles after the window opened", c,
                           q_cmd[i].offer_cycle - ta_open[c]));
          start_at = q_cmd[i].cycle;
        end
        1, 2: begin
          int entry;
          entry = (found == 1) ? int'(MRT_OSC_LSB) : int'(MRT_OSC_MSB);
          if (q_cmd[i].op != CMD_MRR || q_cmd[i].addr != mrt_addr[entry]) begin
            fail($sformatf("ch %0d: command %0d of the measurement op %0d addr 0x%02h, expected MRR addr 0x%02h",
                           c, found, q_cmd[i].op, q_cmd[i].addr, mrt_addr[entry]));
            return;
          end
          if (found == 1 && q_cmd[i].offer_cycle - start_at < longint'(runtime))
            fail($sformatf("ch %0d: OSC_LSB MRR offered %0d cycles after OSC_START was taken, OSC_RUNTIME %0d",
                           c, q_cmd[i].offer_cycle - start_at, runtime));
          if (found == 1 && q_cmd[i].offer_cycle - start_at > longint'(runtime) + TA_PORT_SLACK)
            fail($sformatf("ch %0d: OSC_LSB MRR offered %0d cycles after OSC_START was taken, OSC_RUNTIME %0d",
                           c, q_cmd[i].offer_cycle - start_at, runtime));
          if (found == 2 && i > 0 && int'(q_cmd[i-1].ch) != c)
            fail($sformatf("ch %0d: a command of ch %0d between the two MRRs", c, q_cmd[i-1].ch));
        end
        default: begin
          fail($sformatf("ch %0d: command op %0d after the measurement's MRRs", c, q_cmd[i].op));
          return;
        end
      endcase
      found++;
    end
    if (found < 3)
      fail($sformatf("ch %0d: %0d of the three commands of a measurement after the retrain", c, found));
  endfunction

  // Safe state between a channel's OSC_START and its MRRs (+CUT_READ: just after its first
  // MRR), fault clear, and a retrain of the set point with tracking left on: every channel's
  // next measurement follows Measurement
  task automatic test_track_abort();
    bit                cut_read;
    logic       [ 3:0] cut_op;
    int                runtime;
    int                ch;
    int                slot;
    int                taken;
    bit                seen;
    longint            start_at;
    longint            fault_at;
    longint            limit;
    logic       [31:0] data;
    logic       [15:0] words[NUM_CH][SLOTS];
    cut_read = $test$plusargs("CUT_READ");
    cut_op   = cut_read ? CMD_MRR : CMD_OSC_START;
    dr_boot(1, 1, DR_STEPS);
    runtime = $urandom_range(1200, 400);
    apb_write(fsp_addr(0, FSP_TRACK_CFG), {16'(runtime), 16'(TA_INTERVAL)});
    apb_write(fsp_addr(0, FSP_UPD_CFG), {8'h0, 12'h080, 12'(TA_RESP)});
    $display("OSC_RUNTIME %0d, INTERVAL %0d, TPHYUPD_RESP %0d", runtime, TA_INTERVAL, TA_RESP);

    // First measurement, cut after its OSC_START
    q_cmd.delete();
    ctrl_track_en = 1;
    allowed_ops   = '1;
    apb_write(REG_CTRL, 32'h2);
    seen  = 0;
    limit = cycle + 20_000;
    while (!seen && cycle < limit) begin
      @(posedge clk);
      foreach (q_cmd[i])
        if (q_cmd[i].op == cut_op) begin
          seen     = 1;
          ch       = int'(q_cmd[i].ch);
          start_at = q_cmd[i].cycle;
          break;
        end
    end
    if (!seen) begin
      fail($sformatf("no command op %0d in 20000 cycles of tracking", cut_op));
      return;
    end
    if (!cut_read) begin
      repeat ($urandom_range(runtime / 2, 8)) @(posedge clk);
      foreach (q_cmd[i])
        if (q_cmd[i].op == CMD_MRR && int'(q_cmd[i].ch) == ch)
          fail($sformatf("stimulus: ch %0d MRR taken before the safe state", ch));
    end
    slot = corner_random_slot(0);
    corner_default_words(0, -1, words);
    @(posedge clk);
    #1;
    corner_flip_active(ch, slot, corner_two_bit_mask());
    fault_at = cycle;
    taken    = q_cmd.size();
    $display("[%0d] ch %0d: %s taken at %0d, double-bit flip in active slot %0d", cycle, ch,
             cut_read ? "OSC_LSB MRR" : "OSC_START", start_at, slot);
    corner_expect_safe("safe state in a measurement", fault_at, words);
    corner_expect_info("safe state in a measurement", int'(CAUSE_ACTIVE), 0, ch, slot);

    // Under the fault: no request, no command beyond the one on offer, nothing counted
    repeat (2 * runtime) begin
      @(posedge clk);
      if (cycle > fault_at + FX_LIMIT && dfi_phyupd_req !== '0) begin
        fail($sformatf("dfi_phyupd_req 0x%0h with the fault latched", dfi_phyupd_req));
        break;
      end
    end
    for (int i = taken; i < q_cmd.size(); i++)
      if (q_cmd[i].offer_cycle > fault_at + FX_LIMIT || i > taken)
        fail($sformatf("command op %0d ch %0d taken at %0d with the fault latched since %0d",
                       q_cmd[i].op, q_cmd[i].ch, q_cmd[i].cycle, fault_at));
    apb_read(REG_PHYUPD_TO, data);
    check_eq("PHYUPD_TIMEOUTS after the safe state", longint'(data[15:0]), 0);
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.PHYUPD_TIMEOUT after the safe state", longint'(data[4]), 0);

    // Cleared with tracking on, but no valid set point
    corner_clear_fault();
    apb_expect(REG_SP_VALID, 32'h0, 32'h1, "SP_VALID after the clear");
    q_cmd.delete();
    snapshot_trims();
    repeat (2 * runtime) begin
      @(posedge clk);
      if (dfi_phyupd_req !== '0) begin
        fail($sformatf("dfi_phyupd_req 0x%0h without a valid set point", dfi_phyupd_req));
        break;
      end
    end
    if (q_cmd.size() != 0) fail($sformatf("%0d commands without a valid set point", q_cmd.size()));
    if (!trims_unchanged()) fail("trims moved without a valid set point");
    apb_expect(REG_IRQ_STATUS, 32'h0, 32'h1FF, "IRQ_STATUS without a valid set point");

    // Retrain scored against the model while the controller holds every grant back
    extra_ack_on = 1;
    extra_ack    = '0;
    ta_arm();
    ta_watch = 1;
    train_job(0, 0);
    allowed_ops = '1;
    dram.start_drift(300, 0);
    check_job(0);
    dr_follow(0);
    dr_on = 1;
    for (int c = 0; c < NUM_CH; c++) begin
      if (ta_rise[c] < 0) fail($sformatf("ch %0d: no phyupd request after the retrain", c));
      else if (ta_rise[c] != complete_rise_cycle + 2)
        fail($sformatf("ch %0d: request rose %0d cycles after dfi_init_complete, expected 2", c,
                       ta_rise[c] - complete_rise_cycle));
      if (ta_fall[c] >= 0) fail($sformatf("ch %0d: request fell at %0d without a grant", c, ta_fall[c]));
    end
    if (q_cmd.size() != 0) fail($sformatf("%0d commands before any window opened", q_cmd.size()));

    // Granted at once from here on
    ta_grant = 1;
    limit    = cycle + runtime + 4000;
    while (cycle < limit) begin
      bit all_fell;
      @(posedge clk);
      all_fell = 1;
      for (int c = 0; c < NUM_CH; c++) if (ta_rise[c] < 0 || ta_fall[c] < 0) all_fell = 0;
      if (all_fell) break;
    end
    repeat (8) @(posedge clk);
    ta_grant = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      $display("ch %0d: request %0d to %0d, window open at %0d, %0d write steps, last at %0d", c,
               ta_rise[c], ta_fall[c], ta_open[c], ta_steps[c], ta_last_step[c]);
      if (ta_fall[c] < 0) begin
        fail($sformatf("ch %0d: measurement after the retrain still running at %0d", c, cycle));
        continue;
      end
      ta_check_commands(c, runtime);
      if (ta_steps[c] > 0 && ta_fall[c] > ta_last_step[c] + 3)
        fail($sformatf("ch %0d: request fell %0d cycles after the last write step", c,
                       ta_fall[c] - ta_last_step[c]));
      if (ta_steps[c] == 0 && ta_fall[c] > ta_last_beat[c] + 48 * NUM_CH + 1)
        fail($sformatf("ch %0d: request fell %0d cycles after the last response beat, no step", c,
                       ta_fall[c] - ta_last_beat[c]));
    end
    dr_check("after the measurements that followed the retrain");
    apb_read(REG_PHYUPD_TO, data);
    check_eq("PHYUPD_TIMEOUTS after the retrain", longint'(data[15:0]), 0);
    apb_write(REG_CTRL, 32'h0);
    repeat (8) @(posedge clk);
    ta_watch      = 0;
    extra_ack_on  = 0;
    ctrl_track_en = 0;
    dr_on         = 0;
  endtask

  // TESTS OF SURVIVING MUTANTS
  task automatic mut_tests(input string name, output bit ran);
    ran = 1'b1;
    case (name)
      "table_scrub": test_table_scrub();
      "track_abort": begin
        corner_running = 1;
        test_track_abort();
      end
      default: ran = 1'b0;
    endcase
  endtask
