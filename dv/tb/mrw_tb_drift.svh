  // ---------------------------------------------------------------------
  // DRIFT TRACKING TESTS
  // ---------------------------------------------------------------------
  localparam int DR_STEPS = 8'h84;  // gate and oscillator steps, so the baseline is valid

  // Expected active words of the active set point while tracking runs
  bit          dr_on;
  logic [15:0] dr_word     [NUM_CH] [SLOTS];
  int          dr_k;
  int          dr_window;
  int          dr_gate_wait;   // OSC_CFG.GATE_WAIT written with the window
  int          dr_write_deltas;
  int          dr_gate_deltas;
  int          dr_step_errors;

  // Every rise and fall of dfi_phyupd_req per channel
  longint      dr_rise     [NUM_CH] [$];
  longint      dr_fall     [NUM_CH] [$];
  logic [NUM_CH-1:0] dr_req_prev;

  function automatic logic [15:0] dr_delay_add(logic [15:0] word, int step);
    int position;
    position = int'(word[15:8]) * T + int'(word[7:0]) + step;
    if (position < 0) position = 0;
    if (position > 256 * T - 1) position = 256 * T - 1;
    return {8'(position / T), 8'(position % T)};
  endfunction

  function automatic logic [15:0] dr_offset_add(logic [15:0] word, int step);
    int value;
    value = int'($signed(word)) + step;
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    return 16'(value);
  endfunction

  // Write steps against the model's conversion of the device model's last count, gate steps
  // of one tap; both land on the expected words when the window is open in their cycle
  always @(posedge clk) begin
    logic [NUM_CH-1:0] open;
    open = (dfi_ctrlupd_req & dfi_ctrlupd_ack) | (dfi_phyupd_req & dfi_phyupd_ack);
    if (dr_on && rst_n && dut.eng_drv_delta.valid === 1'b1) begin
      int ch;
      int lane;
      int step;
      int expected;
      int desired;
      int base;
      ch   = int'(dut.eng_drv_delta.ch);
      lane = int'(dut.eng_drv_delta.lane);
      step = int'($signed(dut.eng_drv_delta.step));
      if (dut.eng_drv_delta.gate === 1'b0) begin
        base = SLOT_OSC_BASE;
        if (mrw_model_osc_desired(dr_k, int'(dram.osc_count[ch]), int'(dr_word[ch][base]), dr_window,
                                  desired) != 0) begin
          fail($sformatf("ch %0d lane %0d: write step %0d from a count the model rejects (count %0d, base 0x%04h)",
                         ch, lane, step, dram.osc_count[ch], dr_word[ch][base]));
          dr_step_errors++;
        end else begin
          expected = mrw_model_osc_lane_step(desired, int'(dr_word[ch][lane*SLOTS_PER_LANE+SLOT_WR_OFS]));
          if (step != expected) begin
            fail($sformatf("ch %0d lane %0d: write step %0d, model %0d (count %0d, desired %0d)",
                           ch, lane, step, expected, dram.osc_count[ch], desired));
            dr_step_errors++;
          end
        end
        if (open[ch]) begin
          for (int b = 0; b < 8; b++)
            dr_word[ch][lane*SLOTS_PER_LANE+SLOT_WR_DQ0+b] =
                dr_delay_add(dr_word[ch][lane*SLOTS_PER_LANE+SLOT_WR_DQ0+b], step);
          dr_word[ch][lane*SLOTS_PER_LANE+SLOT_WR_OFS] =
              dr_offset_add(dr_word[ch][lane*SLOTS_PER_LANE+SLOT_WR_OFS], step);
          dr_write_deltas++;
        end
      end else begin
        if (step != 1 && step != -1) fail($sformatf("ch %0d lane %0d: gate step %0d", ch, lane, step));
        if (open[ch]) begin
          dr_word[ch][lane*SLOTS_PER_LANE+SLOT_GATE] =
              dr_delay_add(dr_word[ch][lane*SLOTS_PER_LANE+SLOT_GATE], step);
          dr_word[ch][lane*SLOTS_PER_LANE+SLOT_GATE_OFS] =
              dr_offset_add(dr_word[ch][lane*SLOTS_PER_LANE+SLOT_GATE_OFS], step);
          dr_gate_deltas++;
        end
      end
      if (!open[ch])
        $display("[%0d] ch %0d lane %0d: delta offered with the window closed", cycle, ch, lane);
    end

    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (dfi_phyupd_req[ch] === 1'b1 && !dr_req_prev[ch]) dr_rise[ch].push_back(cycle);
      if (dfi_phyupd_req[ch] !== 1'b1 && dr_req_prev[ch]) dr_fall[ch].push_back(cycle);
      dr_req_prev[ch] = dfi_phyupd_req[ch] === 1'b1;
    end
  end

  initial begin
    dr_on           = 0;
    dr_k            = 32'h10_0000;
    dr_window       = 32'h7FFF;
    dr_gate_wait    = 16'h0400;
    dr_write_deltas = 0;
    dr_gate_deltas  = 0;
    dr_step_errors  = 0;
    dr_req_prev     = '0;
  end

  // ---------------------------------------------------------------------
  // SET-UP AND CHECKS
  // ---------------------------------------------------------------------

  // Tracking registers of set point f
  task automatic dr_config(int f, int interval, int resp);
    apb_write(fsp_addr(f, FSP_TRACK_CFG), {16'd64, 16'(interval)});
    apb_write(fsp_addr(f, FSP_UPD_CFG), {8'h0, 12'h080, 12'(resp)});
    apb_write(fsp_addr(f, FSP_OSC_K), dr_k);
    apb_write(16'(32'(REG_FSP2_BASE) + 32'h10 * f + 32'hC), {16'(dr_gate_wait), 16'(dr_window)});
  endtask

  // Boot with set points 0 to sets-1 set up, and train the first trained of them against the
  // model, the last one staying active
  task automatic dr_boot(int sets, int trained, int steps);
    dr_boot_only(sets, steps);
    for (int f = 0; f < trained; f++) dr_job(f, f == 0);
    for (int f = 0; f < sets; f++) dr_config(f, 2048, 64);
    apb_write(REG_PHYUPD_TO, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
  endtask

  task automatic dr_follow(int f);
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++) dr_word[ch][slot] = exp_word[f][ch][slot];
  endtask

  task automatic dr_check_body(string what);
    check_trim_bus_words(what, dr_word);
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int lane = 0; lane < L; lane++) begin
        int slot;
        slot = lane * SLOTS_PER_LANE + SLOT_WR_OFS;
        apb_expect(active_addr(ch, slot), {16'h0, dr_word[ch][slot]}, 32'hFFFF_FFFF, $sformatf(
                   "%s: WR_OFS ch %0d lane %0d", what, ch, lane));
        slot = lane * SLOTS_PER_LANE + SLOT_GATE_OFS;
        apb_expect(active_addr(ch, slot), {16'h0, dr_word[ch][slot]}, 32'hFFFF_FFFF, $sformatf(
                   "%s: GATE_OFS ch %0d lane %0d", what, ch, lane));
      end
  endtask

  // The simulator used for line coverage inlines every task at every call site, so the
  // training jobs and the word checks run in one server process
  typedef enum int {
    DR_REQ_BOOT,
    DR_REQ_JOB,
    DR_REQ_CHECK
  } dr_req_e;

  dr_req_e dr_req;
  int      dr_arg_int [2];
  string   dr_arg_what;
  event    dr_go;
  event    dr_done;

  initial begin
    forever begin
      @(dr_go);
      case (dr_req)
        DR_REQ_BOOT: boot_train(dr_arg_int[0], dr_arg_int[1]);
        DR_REQ_JOB: begin
          train_job(dr_arg_int[0], dr_arg_int[1] != 0);
          check_job(dr_arg_int[0]);
        end
        DR_REQ_CHECK: dr_check_body(dr_arg_what);
        default: fail("unknown drift-test request");
      endcase
      ->dr_done;
    end
  end

  task automatic dr_call(dr_req_e req);
    dr_req = req;
    ->dr_go;
    @(dr_done);
  endtask

  task automatic dr_boot_only(int sets, int steps);
    dr_arg_int = '{sets, steps};
    dr_call(DR_REQ_BOOT);
  endtask

  // Training job of set point f scored against the model, first init when first is set
  task automatic dr_job(int f, bit first);
    dr_arg_int = '{f, int'(first)};
    dr_call(DR_REQ_JOB);
  endtask

  task automatic dr_check(string what);
    dr_arg_what = what;
    dr_call(DR_REQ_CHECK);
  endtask

  // Tracking on until count write deltas have landed, then off once no window is open
  task automatic dr_track(int count, longint limit, output bit ok);
    longint start;
    int     first;
    start           = cycle;
    first           = dr_write_deltas;
    ctrl_track_en   = 1;
    allowed_ops     = '1;
    apb_write(REG_CTRL, 32'h2);
    while (dr_write_deltas - first < count && cycle - start < limit) @(posedge clk);
    ok = dr_write_deltas - first >= count;
    if (!ok)
      fail($sformatf("%0d write steps landed in %0d cycles of tracking, %0d wanted",
                     dr_write_deltas - first, limit, count));
    apb_write(REG_CTRL, 32'h0);
    while ((dfi_phyupd_req & dfi_phyupd_ack) != '0) @(posedge clk);
    repeat (8) @(posedge clk);
    ctrl_track_en = 0;
  endtask

  // ---------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------

  // Single-bit errors in the write DQ and offset words of every lane, renewed after every
  // edge, so each write step lands on a word with a pending correction
  task automatic dr_sbe_window();
    bit          ok;
    logic [31:0] data;
    dr_boot(1, 1, DR_STEPS);
    dr_follow(0);
    dr_on = 1;
    tk_begin(0, 1);
    corner_sbe_clear();
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int lane = 0; lane < L; lane++) begin
        for (int b = 0; b < 8; b++) corner_sbe_watch(ch, lane * SLOTS_PER_LANE + SLOT_WR_DQ0 + b);
        corner_sbe_watch(ch, lane * SLOTS_PER_LANE + SLOT_WR_OFS);
      end
    corner_sbe_on = 1;
    dram.start_drift(300, 0);
    dr_track(6 * L, 400_000, ok);
    corner_sbe_on = 0;
    repeat (4) @(posedge clk);
    $display("[%0d] %0d write steps, %0d flips, %0d values landed on a flipped word", cycle,
             dr_write_deltas, corner_sbe_count, corner_sbe_landed);
    if (corner_sbe_landed == 0) fail("stimulus: no write step landed on a word holding a flip");
    dr_check("after tracking with single-bit errors");
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.SBE", longint'(data[5]), 1);
    check_eq("IRQ_STATUS.FAULT", longint'(data[0]), 0);
    apb_read(REG_SBE_COUNT, data);
    if (data[15:8] == 0) fail($sformatf("SBE_COUNT 0x%08h counts no active correction", data));
    tk_check("model after tracking with single-bit errors");
    tk_check_irq("after tracking with single-bit errors");
    tk_end();
    dr_on = 0;
  endtask

  // The controller withholds dfi_phyupd_ack: every request is withdrawn after TPHYUPD_RESP,
  // counted and flagged, and retried once per interval; granting again resumes tracking
  task automatic dr_withhold();
    int          resp;
    int          interval;
    int          requests;
    int          seen;
    bit          ok;
    longint      start;
    logic [31:0] data;
    dr_boot(1, 1, DR_STEPS);
    dr_follow(0);
    dr_on    = 1;
    tk_begin(0, 1);
    resp     = $urandom_range(200, 20);
    interval = 4096;
    dr_config(0, interval, resp);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      dr_rise[ch].delete();
      dr_fall[ch].delete();
    end
    dram.start_drift(400, 0);
    upd_grant_on  = 1;
    upd_grant     = '0;
    ctrl_track_en = 1;
    allowed_ops   = '1;
    snapshot_trims();
    start = cycle;
    apb_write(REG_CTRL, 32'h2);
    repeat (4 * interval + interval / 2) @(posedge clk);
    if (!trims_unchanged()) fail("trims moved while every phyupd request was withheld");

    // Each request high exactly TPHYUPD_RESP cycles, about one per channel and interval
    requests = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      seen = 0;
      foreach (dr_fall[ch][i]) begin
        int high;
        high = int'(dr_fall[ch][i] - dr_rise[ch][i]);
        if (high != resp)
          fail($sformatf("ch %0d request %0d high %0d cycles, TPHYUPD_RESP %0d", ch, i, high, resp));
        if (i > 0 && dr_rise[ch][i] - dr_rise[ch][i-1] < interval - resp - 64)
          fail($sformatf("ch %0d: requests %0d cycles apart, INTERVAL %0d", ch,
                         dr_rise[ch][i] - dr_rise[ch][i-1], interval));
        seen++;
      end
      $display("ch %0d: %0d withheld requests in %0d cycles", ch, seen, cycle - start);
      if (seen < 4 || seen > 5)
        fail($sformatf("ch %0d: %0d withheld requests in 4.5 intervals, expected 4 or 5", ch, seen));
      requests += seen;
    end
    apb_read(REG_PHYUPD_TO, data);
    check_eq("PHYUPD_TIMEOUTS after withheld requests", longint'(data[15:0]), longint'(requests));
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.PHYUPD_TIMEOUT", longint'(data[4]), 1);
    apb_write(REG_IRQ_STATUS, 32'h10);

    // Granted again
    upd_grant_on = 0;
    dr_track(L, 6 * interval, ok);
    dr_check("after the controller grants again");
    apb_read(REG_PHYUPD_TO, data);
    check_eq("PHYUPD_TIMEOUTS after granted windows", longint'(data[15:0]), longint'(requests));
    tk_check("model after the controller grants again");
    tk_check_irq("after the controller grants again");
    tk_end();
    dr_on = 0;
  endtask

  // A gate step pending when the controller switches set point is not applied to the new one
  task automatic dr_switch_pending();
    bit          ok;
    int          ch;
    int          lane;
    longint      start;
    dr_boot(2, 2, 8'h04);
    tk_begin(1, 1);
    apb_write(REG_CTRL, 32'h4);
    ch   = $urandom_range(NUM_CH - 1);
    lane = $urandom_range(L - 1);
    corner_gate_pending(ch, lane, $urandom_range(1), ok);
    if (!ok) return;

    // Switch to set point 1, restored from shadow
    q_cmd.delete();
    q_wr.delete();
    trim_wr_allowed = 1;
    allowed_ops     = '1;
    corner_hs_start(1, $urandom_range(20, 3), 1);
    corner_hs_end("switch with a gate step pending");
    trim_wr_allowed = 0;
    if (dut.eng_dfi_step_pending !== '0)
      fail($sformatf("step pending 0x%0h after the switch", dut.eng_dfi_step_pending));
    dr_follow(1);
    dr_on = 1;
    tk_begin(1, 1);
    snapshot_trims();

    // An offered window finds nothing to apply
    @(negedge clk);
    corner_ctrlupd_req[ch] = 1'b1;
    start = cycle;
    while (cycle - start < 300) begin
      @(posedge clk);
      if (dfi_ctrlupd_ack[ch] === 1'b1) begin
        fail("dfi_ctrlupd_ack after the switch: the old gate step is still pending");
        break;
      end
    end
    @(negedge clk);
    corner_ctrlupd_req[ch] = 1'b0;
    @(posedge clk);
    if (dr_gate_deltas != 0) fail("gate step applied after the switch");
    if (!trims_unchanged()) fail("trims moved in the window after the switch");
    apb_write(REG_CTRL, 32'h0);
    tk_check("model after the switch");
    tk_end();
    dr_on = 0;
  endtask

  // The controller ends a phyupd window after the first lane operation, then switches to an
  // untrained set point: the rest is dropped, and both set points hold what the spec says
  task automatic dr_cut_window();
    bit          cut;
    int          ch;
    int          moved;
    longint      start;
    dr_boot(2, 1, DR_STEPS);
    dr_follow(0);
    dr_on = 1;
    tk_begin(0, 1);
    dram.start_drift(-300, 0);
    repeat (3000) @(posedge clk);

    // Grant, and drop the acknowledge after the first write step
    upd_grant_on  = 1;
    upd_grant     = '0;
    ctrl_track_en = 1;
    allowed_ops   = '1;
    apb_write(REG_CTRL, 32'h2);
    cut   = 0;
    start = cycle;
    moved = dr_write_deltas;
    while (!cut && cycle - start < 40_000) begin
      @(posedge clk);
      for (int c = 0; c < NUM_CH; c++) if (dfi_phyupd_req[c] === 1'b1) upd_grant[c] = 1'b1;
      if (dut.eng_drv_delta.valid === 1'b1 && dut.eng_drv_delta.gate === 1'b0) begin
        ch        = int'(dut.eng_drv_delta.ch);
        upd_grant = '0;
        cut       = 1;
      end
    end
    if (!cut) begin
      fail("no write step in 40000 cycles of tracking");
      return;
    end
    repeat (4) @(posedge clk);
    apb_write(REG_CTRL, 32'h0);
    $display("[%0d] ch %0d: window ended after %0d lane operation(s)", cycle, ch,
             dr_write_deltas - moved);
    if (dr_write_deltas - moved != 1) fail("more than one lane operation after the window ended");
    repeat (8) @(posedge clk);
    dr_check("after the window cut after one lane");
    tk_check("model after the window cut after one lane");
    tk_end();
    upd_grant_on  = 0;
    ctrl_track_en = 0;
    dr_on         = 0;

    // Switch to untrained set point 1: its words come from the model alone, and set point 0's
    // shadow holds the one lane that moved
    dr_job(1, 0);
    for (int lane = 0; lane < L; lane++) begin
      int slot;
      slot = lane * SLOTS_PER_LANE + SLOT_WR_OFS;
      apb_expect(shadow_addr(ch, 0, slot), {16'h0, dr_word[ch][slot]}, 32'hFFFF_FFFF, $sformatf(
                 "set point 0 shadow WR_OFS ch %0d lane %0d", ch, lane));
      for (int b = 0; b < 8; b++) begin
        slot = lane * SLOTS_PER_LANE + SLOT_WR_DQ0 + b;
        apb_expect(shadow_addr(ch, 0, slot), {16'h0, dr_word[ch][slot]}, 32'hFFFF_FFFF, $sformatf(
                   "set point 0 shadow WR_DQ ch %0d lane %0d bit %0d", ch, lane, b));
      end
    end
  endtask

  // After a fault cleared without retraining, tracking moves nothing (no valid set point)
  task automatic dr_clear_no_retrain();
    longint      at;
    logic [31:0] data;
    // The job is not scored: only its baseline is needed, and the clear must undo it
    dr_boot_only(1, DR_STEPS);
    allowed_ops     = '1;
    trim_wr_allowed = 1;
    dfi_first_init(0, $urandom_range(20, 2));
    trim_wr_allowed = 0;
    apb_expect(REG_SP_VALID, 32'h1, 32'h1, "SP_VALID after the first init");
    dr_config(0, 2048, 64);
    corner_upset($urandom_range(1), at);
    repeat (80) @(posedge clk);
    if (fault !== 1'b1) fail("no fault after the upset");
    corner_clear_fault();
    dut.u_lockstep_chk.fault_injected = 1'b0;
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    load_default_words(0);
    tk_begin(0, 1);
    for (int ch = 0; ch < NUM_CH; ch++) dr_rise[ch].delete();
    q_cmd.delete();
    snapshot_trims();
    dram.start_drift(300, 0);
    ctrl_track_en = 1;
    allowed_ops   = '1;
    apb_write(REG_CTRL, 32'h6);
    repeat (5 * 2048) @(posedge clk);
    if (!trims_unchanged()) fail("trims moved by tracking after a clear without retraining");
    for (int ch = 0; ch < NUM_CH; ch++)
      if (dr_rise[ch].size() != 0)
        fail($sformatf("ch %0d: %0d phyupd requests without a valid set point", ch, dr_rise[ch].size()));
    if (q_cmd.size() != 0) fail($sformatf("%0d commands while no set point is valid", q_cmd.size()));
    apb_read(REG_PHYUPD_TO, data);
    check_eq("PHYUPD_TIMEOUTS", longint'(data[15:0]), 0);
    apb_write(REG_CTRL, 32'h0);
    tk_check("model after a clear without retraining");
    tk_check_irq("after a clear without retraining");
    tk_end();
    ctrl_track_en = 0;
  endtask

  // A controller that grants a phyupd request at once, but only with no handshake running
  bit                dr_idle_grant;
  int                dr_hs_requests;
  logic [NUM_CH-1:0] dr_grant_prev;

  always @(posedge clk) begin
    if (dr_idle_grant) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (dfi_phyupd_req[ch] === 1'b1 && !dr_grant_prev[ch] &&
            (dfi_init_complete !== 1'b1 || dfi_init_start === 1'b1))
          dr_hs_requests++;
      end
      upd_grant = (dfi_init_complete === 1'b1 && dfi_init_start !== 1'b1) ? dfi_phyupd_req : '0;
    end
    dr_grant_prev <= dfi_phyupd_req;
  end

  initial begin
    dr_idle_grant  = 0;
    dr_hs_requests = 0;
  end

  // Tracking enabled before the first init and through a switch, with a controller that
  // grants every request outside handshakes: no time-out. The jobs are not scored here, as tracking commands
  // follow each completion at once.
  task automatic dr_boot_flag();
    logic [31:0] data;
    dr_boot_only(2, DR_STEPS);
    for (int f = 0; f < 2; f++) dr_config(f, 512, 200);
    ctrl_track_en   = 1;
    allowed_ops     = '1;
    trim_wr_allowed = 1;
    dr_idle_grant   = 1;
    upd_grant_on    = 1;
    upd_grant       = '0;
    tk_begin(0, 0);
    apb_write(REG_CTRL, 32'h6);
    dfi_first_init(0, $urandom_range(20, 2));
    repeat (3000) @(posedge clk);
    dfi_freq_start(1, $urandom_range(60, 5));
    dfi_freq_end();
    repeat (3000) @(posedge clk);
    apb_read(REG_PHYUPD_TO, data);
    check_eq("PHYUPD_TIMEOUTS after boot and switch", longint'(data[15:0]), 0);
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.PHYUPD_TIMEOUT after boot and switch", longint'(data[4]), 0);
    for (int ch = 0; ch < NUM_CH; ch++)
      if (dr_rise[ch].size() == 0) fail($sformatf("ch %0d: no phyupd request after the switch", ch));
    if (dr_hs_requests != 0)
      fail($sformatf("%0d phyupd requests rose during a handshake", dr_hs_requests));
    apb_write(REG_CTRL, 32'h0);
    $display("tracking rules: %0d write and %0d gate operations", tk_write_ops, tk_gate_ops);
    tk_end();
    dr_idle_grant   = 0;
    upd_grant_on    = 0;
    ctrl_track_en   = 0;
    trim_wr_allowed = 0;
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
  endtask

  // DRIFT TESTS
  // The tests run in a process of their own, as the fault tests do
  string dr_test;
  event  dr_test_go;
  event  dr_test_done;

  initial begin
    forever begin
      @(dr_test_go);
      case (dr_test)
        "drift_sbe_window":     dr_sbe_window();
        "drift_withhold":       dr_withhold();
        "drift_switch_pending": dr_switch_pending();
        "drift_cut_window":     dr_cut_window();
        "drift_clear":          dr_clear_no_retrain();
        "drift_boot_flag":      dr_boot_flag();
        default:                fail($sformatf("unknown drift test %s", dr_test));
      endcase
      ->dr_test_done;
    end
  end

  task automatic drift_tests(input string name, output bit ran);
    ran = name inside {"drift_sbe_window", "drift_withhold", "drift_switch_pending",
                         "drift_cut_window", "drift_clear", "drift_boot_flag"};
    corner_running = ran;
    if (ran) begin
      dr_test = name;
      ->dr_test_go;
      @(dr_test_done);
    end
  endtask
