  // ---------------------------------------------------------------------
  // TRACKING
  // ---------------------------------------------------------------------
  // Trim-bus moves outside a training job must sit in an open window of their channel
  bit                ts_window_watch;
  logic [NUM_CH-1:0] ts_open_prev;

  always @(posedge clk) begin
    logic [NUM_CH-1:0] open;
    open = (dfi_ctrlupd_req & dfi_ctrlupd_ack) | (dfi_phyupd_req & dfi_phyupd_ack);
    if (ts_window_watch) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (snap_gate[ch*L*16+:L*16] !== trim_gate[ch*L*16+:L*16] && !open[ch] &&
            !ts_open_prev[ch])
          fail($sformatf("ch %0d: gate trim moved outside an update window", ch));
      end
      snap_gate = trim_gate;
    end
    ts_open_prev <= open;
  end

  initial begin
    ts_window_watch = 0;
    ts_open_prev    = '0;
  end

  // ---------------------------------------------------------------------
  // GATE_TRACK_STEP
  // ---------------------------------------------------------------------

  // Gate windows centred on a UI boundary, so steps carry and borrow. Every window is wider than
  // one UI so the coarse scan cannot step over it.
  task automatic ts_boundary_windows();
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

  task automatic ts_gate_step(int ch, int lane, bit late, output int step);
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

  task automatic ts_gate_track_step();
    int  step;
    int  late_step;
    bit  order[4];
    int  carries;
    corner_running = 1;
    boot_and_setup(1);
    if (seed % 2 == 0) begin
      dram_jitter_pct = 0;
      ts_boundary_windows();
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
    ts_window_watch = 1;
    carries = 0;

    // Late, early, early, late on every lane returns it to its centre
    order = '{1, 0, 0, 1};
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int lane = 0; lane < L; lane++) begin
        late_step = 0;
        for (int i = 0; i < 4; i++) begin
          int prior;
          prior = corner_linear(exp_word[0][ch][lane*SLOTS_PER_LANE+SLOT_GATE]);
          ts_gate_step(ch, lane, order[i], step);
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
    ts_window_watch = 0;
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
  // TRACKER AFTER AN ABORT
  // ---------------------------------------------------------------------
  localparam int TS_INTERVAL = 16384;  // one measurement per channel in the checked span
  localparam int TS_RESP = 4000;  // request outlives the end-of-job checks without a grant
  localparam int TS_PORT_SLACK = 400;  // other channels' turns and cmd_req_ready stalls

  bit                ts_watch;
  bit                ts_grant;
  longint            ts_rise      [NUM_CH];  // first rise of the request while watched, -1 before
  longint            ts_fall      [NUM_CH];  // first fall after that rise
  longint            ts_open      [NUM_CH];  // first cycle with the window open
  longint            ts_last_step [NUM_CH];
  longint            ts_last_beat [NUM_CH];
  int                ts_steps     [NUM_CH];
  logic [NUM_CH-1:0] ts_req_prev;

  always @(posedge clk) begin
    logic [NUM_CH-1:0] open;
    open = (dfi_phyupd_req & dfi_phyupd_ack) | (dfi_ctrlupd_req & dfi_ctrlupd_ack);
    if (ts_watch && rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (dfi_phyupd_req[c] === 1'b1 && !ts_req_prev[c] && ts_rise[c] < 0) ts_rise[c] = cycle;
        if (dfi_phyupd_req[c] !== 1'b1 && ts_req_prev[c] && ts_rise[c] >= 0 && ts_fall[c] < 0)
          ts_fall[c] = cycle;
        if (open[c] === 1'b1 && ts_open[c] < 0) ts_open[c] = cycle;
        if (cmd_rsp_valid === 1'b1 && int'(cmd_rsp_ch) == c) ts_last_beat[c] = cycle;
      end
      if (dut.eng_drv_delta.valid === 1'b1 && dut.eng_drv_delta.gate === 1'b0) begin
        int c;
        c = int'(dut.eng_drv_delta.ch);
        if (c < NUM_CH && open[c] === 1'b1) begin
          ts_last_step[c] = cycle;
          ts_steps[c]++;
        end
      end
    end
    for (int c = 0; c < NUM_CH; c++) ts_req_prev[c] = dfi_phyupd_req[c] === 1'b1;
    if (ts_grant) upd_grant = ts_req_prev;
  end

  initial begin
    ts_watch    = 0;
    ts_grant    = 0;
    ts_req_prev = '0;
  end

  function automatic void ts_arm();
    for (int c = 0; c < NUM_CH; c++) begin
      ts_rise[c]      = -1;
      ts_fall[c]      = -1;
      ts_open[c]      = -1;
      ts_last_step[c] = -1;
      ts_last_beat[c] = -1;
      ts_steps[c]     = 0;
    end
  endfunction

  // OSC_START, then the two MRRs back to back, of one channel in the commands taken since
  // the window opened, against the timing of Measurement
  function automatic void ts_check_commands(int c, int runtime);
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
          if (q_cmd[i].offer_cycle <= ts_open[c])
            fail($sformatf("ch %0d: OSC_START offered at %0d, window first open at %0d", c,
                           q_cmd[i].offer_cycle, ts_open[c]));
          if (q_cmd[i].offer_cycle > ts_open[c] + TS_PORT_SLACK)
            fail($sformatf("ch %0d: OSC_START offered %0d cycles after the window opened", c,
                           q_cmd[i].offer_cycle - ts_open[c]));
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
          if (found == 1 && q_cmd[i].offer_cycle - start_at > longint'(runtime) + TS_PORT_SLACK)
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
  task automatic ts_track_abort();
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
    logic       [63:0] reset_sig_a;
    logic       [63:0] reset_sig_b;
    bit                sig_reported;
    cut_read = $test$plusargs("CUT_READ");

    // Engine signatures of the reset state, taken before the boot releases the reset
    if (rst_n !== 1'b0) fail("stimulus: reset released before the tracker abort test");
    reset_sig_a = dut.u_lockstep.u_engine_a.eng_ls_signature;
    reset_sig_b = dut.u_lockstep.u_engine_b.eng_ls_signature;
    cut_op   = cut_read ? CMD_MRR : CMD_OSC_START;
    dr_boot(1, 1, DR_STEPS);
    runtime = $urandom_range(1200, 400);
    apb_write(fsp_addr(0, FSP_TRACK_CFG), {16'(runtime), 16'(TS_INTERVAL)});
    apb_write(fsp_addr(0, FSP_UPD_CFG), {8'h0, 12'h080, 12'(TS_RESP)});
    $display("OSC_RUNTIME %0d, INTERVAL %0d, TPHYUPD_RESP %0d", runtime, TS_INTERVAL, TS_RESP);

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

    // Under the fault: no request, no command beyond the one on offer, nothing counted, and
    // both engines held at their reset values
    sig_reported = 0;
    repeat (2 * runtime) begin
      @(posedge clk);
      if (cycle > fault_at + FX_LIMIT && !sig_reported &&
          (dut.u_lockstep.u_engine_a.eng_ls_signature !== reset_sig_a ||
           dut.u_lockstep.u_engine_b.eng_ls_signature !== reset_sig_b)) begin
        fail($sformatf("engine signatures 0x%016h, 0x%016h with the fault latched, 0x%016h, 0x%016h in reset",
                       dut.u_lockstep.u_engine_a.eng_ls_signature,
                       dut.u_lockstep.u_engine_b.eng_ls_signature, reset_sig_a, reset_sig_b));
        sig_reported = 1;
      end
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
    upd_grant_on = 1;
    upd_grant    = '0;
    ts_arm();
    ts_watch = 1;
    train_job(0, 0);
    allowed_ops = '1;
    dram.start_drift(300, 0);
    check_job(0);
    dr_follow(0);
    dr_on = 1;
    for (int c = 0; c < NUM_CH; c++) begin
      if (ts_rise[c] < 0) fail($sformatf("ch %0d: no phyupd request after the retrain", c));
      else if (ts_rise[c] != complete_rise_cycle + 2)
        fail($sformatf("ch %0d: request rose %0d cycles after dfi_init_complete, expected 2", c,
                       ts_rise[c] - complete_rise_cycle));
      if (ts_fall[c] >= 0) fail($sformatf("ch %0d: request fell at %0d without a grant", c, ts_fall[c]));
    end
    if (q_cmd.size() != 0) fail($sformatf("%0d commands before any window opened", q_cmd.size()));

    // Granted at once from here on
    ts_grant = 1;
    limit    = cycle + runtime + 4000;
    while (cycle < limit) begin
      bit all_fell;
      @(posedge clk);
      all_fell = 1;
      for (int c = 0; c < NUM_CH; c++) if (ts_rise[c] < 0 || ts_fall[c] < 0) all_fell = 0;
      if (all_fell) break;
    end
    repeat (8) @(posedge clk);
    ts_grant = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      $display("ch %0d: request %0d to %0d, window open at %0d, %0d write steps, last at %0d", c,
               ts_rise[c], ts_fall[c], ts_open[c], ts_steps[c], ts_last_step[c]);
      if (ts_fall[c] < 0) begin
        fail($sformatf("ch %0d: measurement after the retrain still running at %0d", c, cycle));
        continue;
      end
      ts_check_commands(c, runtime);
      if (ts_steps[c] > 0 && ts_fall[c] > ts_last_step[c] + 3)
        fail($sformatf("ch %0d: request fell %0d cycles after the last write step", c,
                       ts_fall[c] - ts_last_step[c]));
      if (ts_steps[c] == 0 && ts_fall[c] > ts_last_beat[c] + 48 * NUM_CH + 1)
        fail($sformatf("ch %0d: request fell %0d cycles after the last response beat, no step", c,
                       ts_fall[c] - ts_last_beat[c]));
    end
    dr_check("after the measurements that followed the retrain");
    apb_read(REG_PHYUPD_TO, data);
    check_eq("PHYUPD_TIMEOUTS after the retrain", longint'(data[15:0]), 0);
    apb_write(REG_CTRL, 32'h0);
    repeat (8) @(posedge clk);
    ts_watch      = 0;
    upd_grant_on  = 0;
    ctrl_track_en = 0;
    dr_on         = 0;
  endtask

  // The gate step test runs in a process of its own, as the fault tests do
  event ts_test_go;
  event ts_test_done;

  initial begin
    forever begin
      @(ts_test_go);
      ts_gate_track_step();
      ->ts_test_done;
    end
  end

  task automatic track_step_tests(input string name, output bit ran);
    ran = 1'b1;
    case (name)
      "gate_track_step": begin
        ->ts_test_go;
        @(ts_test_done);
      end
      "track_abort": begin
        corner_running = 1;
        ts_track_abort();
      end
      default: ran = 1'b0;
    endcase
  endtask
