  // ---------------------------------------------------------------------
  // REVIEW TESTS
  // ---------------------------------------------------------------------
  localparam int RV_SAFE_LIMIT = 64;  // cycles from a failing decode to defaults on the bus

  // Port bookkeeping of owed and stale responses, per channel
  bit          rv_watch;
  longint      rv_stop_cycle;  // first edge with a step-limit stop, -1 before it
  longint      rv_give_up_cycle;  // stale responses count as given up from this edge on
  int          rv_stop_cmds;  // q_cmd entries before the stop
  bit          rv_stop_offer;  // a command was on offer at the stop
  int          rv_owed[NUM_CH];
  int          rv_stale[NUM_CH];
  int          rv_engine_beats;  // beats engine A took since the stop
  int          rv_stale_offers;  // commands offered on a channel with stale responses
  int          rv_late_beats;  // beats that arrived after the give-up

  function automatic bit rv_has_response(logic [3:0] op);
    return op inside {CMD_MRR, CMD_CBT_PAT, CMD_WL_PULSE, CMD_FIFO_RD, CMD_RDQ_CAL, CMD_GATE_PROBE};
  endfunction

  always @(posedge clk) begin
    if (rv_watch && rst_n) begin
      if (rv_stop_cycle < 0 && dut.eng_dfi_job_done === 1'b1 &&
          dut.eng_dfi_job_status === JOB_TIMEOUT) begin
        rv_stop_cycle = cycle;
        rv_stop_cmds  = q_cmd.size();
        rv_stop_offer = cmd_req_valid === 1'b1;
        for (int ch = 0; ch < NUM_CH; ch++) rv_stale[ch] = rv_owed[ch];
        $display("[%0d] job stopped by the step limit, stale responses ch 0 %0d%s", cycle,
                 rv_stale[0], NUM_CH > 1 ? $sformatf(", ch 1 %0d", rv_stale[NUM_CH-1]) : "");
      end
      if (rv_stop_cycle >= 0 && rv_give_up_cycle > 0 && cycle >= rv_give_up_cycle) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (rv_stale[ch] > 0) $display("[%0d] ch %0d: %0d stale responses given up", cycle, ch,
                                         rv_stale[ch]);
          rv_owed[ch]  = rv_owed[ch] - rv_stale[ch];
          rv_stale[ch] = 0;
        end
        rv_give_up_cycle = 0;
      end

      if (cmd_req_valid === 1'b1 && int'(cmd_req_ch) < NUM_CH && rv_stale[int'(cmd_req_ch)] > 0 &&
          !(rv_stop_offer && q_cmd.size() == rv_stop_cmds)) begin
        rv_stale_offers++;
        if (rv_stale_offers == 1)
          fail($sformatf("command op %0d offered on ch %0d with %0d stale responses", cmd_req_op,
                         cmd_req_ch, rv_stale[int'(cmd_req_ch)]));
      end
      if (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1 && rv_has_response(cmd_req_op) &&
          int'(cmd_req_ch) < NUM_CH)
        rv_owed[int'(cmd_req_ch)]++;
      if (cmd_rsp_valid === 1'b1 && cmd_rsp_last === 1'b1 && int'(cmd_rsp_ch) < NUM_CH) begin
        if (rv_owed[int'(cmd_rsp_ch)] > 0) rv_owed[int'(cmd_rsp_ch)]--;
        else if (rv_stop_cycle >= 0) rv_late_beats++;
        if (rv_stale[int'(cmd_rsp_ch)] > 0) rv_stale[int'(cmd_rsp_ch)]--;
      end
      if (rv_stop_cycle >= 0 && dut.u_lockstep.u_engine_a.cmd_rsp_valid === 1'b1) rv_engine_beats++;
    end
  end

  initial begin
    rv_watch         = 0;
    rv_stop_cycle    = -1;
    rv_give_up_cycle = 0;
    rv_stop_cmds     = 0;
    rv_stop_offer    = 0;
    rv_engine_beats  = 0;
    rv_stale_offers  = 0;
    rv_late_beats    = 0;
    foreach (rv_owed[ch]) begin
      rv_owed[ch]  = 0;
      rv_stale[ch] = 0;
    end
  end

  // ---------------------------------------------------------------------
  // RESPONSE JUDGEMENT
  // ---------------------------------------------------------------------
  // Every port beat is judged by the reference model and checked against filter A: a beat
  // the model passes reaches engine A one or two edges later, a dropped or drained beat
  // pulses RSP_ERR within three edges, and a stale beat does neither. Stops are taken from the
  // filter's own inputs, so the model sees them in the same cycle as the block.
  localparam int RJ_ENGINE = 0;
  localparam int RJ_STALE = 1;
  localparam int RJ_DROPPED = 2;
  localparam int RJ_DRAINED = 3;

  bit     rj_on;
  bit     rj_abort_prev;
  int     rj_taken;  // commands taken while judging
  longint rj_held_taken;  // edge at which the command a stop left on offer was taken, -1 none
  bit     rj_offer_waiting;  // an offer was on the port untaken at the previous edge
  longint rj_engine_due[$];  // port edges of beats the model passes to the engines
  longint rj_drop_last;  // port edge of the latest dropped beat
  longint rj_drop_open;  // first dropped beat not yet followed by an RSP_ERR pulse, -1 none
  longint rj_giveup_due;  // edge of the expected give-up pulse, -1 none
  int     rj_giveup_ch;
  longint rj_giveup_at;  // edge at which the model gave the stale responses up last
  longint rj_stop_at;  // edge of the last stop
  int     rj_count[4];  // beats passed, stale, dropped, drained
  int     rj_err_pulses;  // RSP_ERR pulses of filter A
  int     rj_errors;
  int     rj_last_judgement;
  longint rj_last_beat;

  function automatic void rj_fail(string msg);
    rj_errors++;
    if (rj_errors <= 10) fail({"response judgement: ", msg});
  endfunction

  always @(posedge clk) begin
    if (rj_on && rst_n) begin
      bit stop;
      bit limit_stop;
      int given_up;

      // Give-up pulse against the model's give-up one edge before
      if (dut.u_lockstep.u_filter_a.filt_regs_drain_timeout === 1'b1) begin
        if (rj_giveup_due != cycle)
          rj_fail($sformatf("give-up pulse at %0d, the model gives up at %0d", cycle,
                            rj_giveup_due < 0 ? -1 : rj_giveup_due - 1));
        else if (int'(dut.u_lockstep.u_filter_a.filt_regs_drain_ch) != rj_giveup_ch)
          rj_fail($sformatf("give-up channel %0d, model %0d",
                            dut.u_lockstep.u_filter_a.filt_regs_drain_ch, rj_giveup_ch));
        rj_giveup_due = -1;
      end else if (rj_giveup_due >= 0 && cycle >= rj_giveup_due) begin
        rj_fail($sformatf("no give-up pulse at %0d", rj_giveup_due));
        rj_giveup_due = -1;
      end
      given_up = mrw_model_rsp_check(cycle);
      if (given_up > 0) begin
        rj_giveup_due = cycle + 1;
        rj_giveup_ch  = given_up - 1;
        rj_giveup_at  = cycle;
        $display("[%0d] model: stale responses given up, lowest channel %0d", cycle, given_up - 1);
      end

      // Stops
      limit_stop = dut.u_lockstep.u_filter_a.eng_filt_job_done === 1'b1 &&
          dut.u_lockstep.u_filter_a.eng_filt_job_status === JOB_TIMEOUT;
      stop = limit_stop || (dut.u_lockstep.u_filter_a.safe_eng_abort === 1'b1 && !rj_abort_prev);
      rj_abort_prev = dut.u_lockstep.u_filter_a.safe_eng_abort === 1'b1;
      if (stop) begin
        mrw_model_rsp_stop(cycle, int'(cmd_req_valid === 1'b1 && cmd_req_ready !== 1'b1));
        rj_stop_at = cycle;
      end

      // Commands, none newly offered on a channel that drains or has a stale response
      if (cmd_req_valid === 1'b1 && !rj_offer_waiting && int'(cmd_req_ch) < NUM_CH &&
          (mrw_model_rsp_draining(int'(cmd_req_ch)) != 0 ||
           mrw_model_rsp_stale(int'(cmd_req_ch)) != 0))
        rj_fail($sformatf("command op %0d offered on ch %0d at %0d while it %s", cmd_req_op,
                          cmd_req_ch, cycle, mrw_model_rsp_draining(int'(cmd_req_ch)) != 0 ?
                          "drains" : "has a stale response"));
      rj_offer_waiting = cmd_req_valid === 1'b1 && cmd_req_ready !== 1'b1;
      if (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1) begin
        bit stale_now;
        stale_now = fault === 1'b1 || dut.u_lockstep.u_filter_a.safe_eng_abort === 1'b1 || stop;
        rj_taken++;
        if (mrw_model_rsp_left_offer() != 0) rj_held_taken = cycle;
        mrw_model_rsp_command(cycle, int'(cmd_req_ch), int'(cmd_req_op), int'(stale_now));
      end

      // Beats
      if (dut.u_lockstep.u_filter_a.filt_eng_rsp_valid === 1'b1) begin
        if (rj_engine_due.size() == 0 || cycle - rj_engine_due[0] > 2)
          rj_fail($sformatf("engine A took a beat at %0d that the model does not pass", cycle));
        else void'(rj_engine_due.pop_front());
      end
      while (rj_engine_due.size() > 0 && cycle - rj_engine_due[0] >= 2) begin
        rj_fail($sformatf("beat of %0d passed by the model never reached engine A",
                          rj_engine_due[0]));
        void'(rj_engine_due.pop_front());
      end
      if (dut.u_lockstep.u_filter_a.filt_regs_rsp_err === 1'b1) rj_err_pulses++;
      if (dut.u_lockstep.u_filter_a.filt_regs_rsp_err === 1'b1) begin
        if (rj_drop_last < 0 || cycle - rj_drop_last > 3)
          rj_fail($sformatf("RSP_ERR pulse at %0d without a beat the model drops", cycle));
        rj_drop_open = -1;
      end else if (rj_drop_open >= 0 && cycle - rj_drop_open > 3) begin
        rj_fail($sformatf("beat of %0d dropped by the model set no RSP_ERR", rj_drop_open));
        rj_drop_open = -1;
      end
      if (cmd_rsp_valid === 1'b1) begin
        int judgement;
        judgement = mrw_model_rsp_beat(cycle, int'(cmd_rsp_ch), int'(cmd_rsp_last === 1'b1));
        rj_count[judgement]++;
        rj_last_judgement = judgement;
        rj_last_beat      = cycle;
        if (judgement == RJ_ENGINE) rj_engine_due.push_back(cycle);
        if (judgement == RJ_DROPPED || judgement == RJ_DRAINED) begin
          rj_drop_last = cycle;
          if (rj_drop_open < 0) rj_drop_open = cycle;
        end
      end
    end
  end

  // Start judging at a point where nothing is owed, with the active set point's STEP_LIMIT
  task automatic rj_start(int step_limit);
    mrw_model_rsp_reset(step_limit);
    rj_abort_prev = dut.u_lockstep.u_filter_a.safe_eng_abort === 1'b1;
    rj_taken      = 0;
    rj_held_taken = -1;
    rj_offer_waiting = cmd_req_valid === 1'b1;
    rj_engine_due.delete();
    rj_drop_last  = -1;
    rj_drop_open  = -1;
    rj_giveup_due = -1;
    rj_giveup_at  = -1;
    rj_stop_at    = -1;
    rj_count      = '{0, 0, 0, 0};
    rj_err_pulses = 0;
    rj_on         = 1;
  endtask

  task automatic rj_stop(string what);
    repeat (4) @(posedge clk);
    rj_on = 0;
    $display("[%0d] %s: %0d beats to the engines, %0d stale, %0d dropped, %0d drained, %0d judgement errors",
             cycle, what, rj_count[RJ_ENGINE], rj_count[RJ_STALE], rj_count[RJ_DROPPED],
             rj_count[RJ_DRAINED], rj_errors);
  endtask

  initial begin
    rj_on         = 0;
    rj_errors     = 0;
    rj_drop_last  = -1;
    rj_drop_open  = -1;
    rj_giveup_due = -1;
    rj_giveup_at  = -1;
    rj_stop_at    = -1;
    rj_count      = '{0, 0, 0, 0};
  end

  // ---------------------------------------------------------------------
  // SHADOW BANK PORTS
  // ---------------------------------------------------------------------
  logic [NUM_CH-1:0] rv_ram_en;
  logic [NUM_CH-1:0] rv_ram_we;
  int                rv_ram_addr  [NUM_CH];
  logic [      21:0] rv_ram_wdata [NUM_CH];
  event              rv_mem_ev;
  int                rv_mem_ch;
  int                rv_mem_index;
  logic [      21:0] rv_mem_word;

  for (genvar gch = 0; gch < NUM_CH; gch++) begin : g_rv_bank
    assign rv_ram_en[gch]    = dut.u_trim_store.g_bank[gch].u_ram.ram_en;
    assign rv_ram_we[gch]    = dut.u_trim_store.g_bank[gch].u_ram.ram_we;
    assign rv_ram_addr[gch]  = int'(dut.u_trim_store.g_bank[gch].u_ram.ram_addr);
    assign rv_ram_wdata[gch] = 22'(dut.u_trim_store.g_bank[gch].u_ram.ram_wdata);
    always @(rv_mem_ev) begin
`ifndef MRW_MACROS
      if (rv_mem_ch == gch) rv_mem_word = 22'(dut.u_trim_store.g_bank[gch].u_ram.g_array.mem[rv_mem_index]);
`else
      fail("shadow RAM backdoor not available in the macro build");
`endif
    end
  end

  // Stored codeword of one shadow word
  task automatic rv_shadow_cw(int f, int ch, int slot, output logic [21:0] cw);
    rv_mem_ch    = ch;
    rv_mem_index = f * SLOTS + slot;
    ->rv_mem_ev;
    #1;
    cw = rv_mem_word;
  endtask

  function automatic logic [21:0] rv_encode(logic [15:0] data);
    return 22'(mrw_model_secded_encode(int'(data)));
  endfunction

  // ---------------------------------------------------------------------
  // OWED RESPONSES
  // ---------------------------------------------------------------------

  // A step limit stops the training of set point 1 while the device model holds the
  // responses. They arrive after the stop, before the give-up (stale) or after it (given up).
  // Every probe of the stopped job passes, and the next job starts below every window, so a
  // stale beat taken by an engine changes its results.
  task automatic rv_owed_test(bit give_up);
    int            f;
    int            limit;
    int            after;
    int            saved_lo  [NUM_LANES];
    int            saved_hi  [NUM_LANES];
    bit            saved_none[NUM_LANES];
    longint        hold;
    logic [ 31:0] data;
    logic [ 15:0] words[NUM_CH][SLOTS];
    corner_boot(2);
    corner_train(0, 1, 32'h0);

    f     = 1;
    limit = 4000;
    after = $urandom_range(4, 1);
    hold  = give_up ? 3 * limit : limit + limit / 2;
    apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'(limit));
    apb_write(REG_IRQ_STATUS, 32'hFF);
    rj_start(limit);
    $display("[%0d] responses held for %0d cycles after %0d probe commands, STEP_LIMIT %0d",
             cycle, hold, after, limit);
    dram.hold_after_commands(after, hold);

    // Training stopped by the step limit
    q_cmd.delete();
    q_wr.delete();
    q_gate.delete();
    trim_wr_allowed = 1;
    allowed_ops     = '1;
    foreach (rv_owed[ch]) rv_owed[ch] = 0;
    for (int unit = 0; unit < NUM_LANES; unit++) begin
      saved_lo[unit]   = win_lo[unit];
      saved_hi[unit]   = win_hi[unit];
      saved_none[unit] = win_none[unit];
      win_lo[unit]     = 0;
      win_hi[unit]     = 256 * T - 1;
      win_none[unit]   = 0;
    end
    rv_watch         = 1;
    rv_give_up_cycle = 0;
    dfi_freq_start(f, $urandom_range(20, 3));
    while (rv_stop_cycle < 0 && dfi_init_complete !== 1'b1) @(posedge clk);
    for (int unit = 0; unit < NUM_LANES; unit++) begin
      win_lo[unit]   = saved_lo[unit];
      win_hi[unit]   = saved_hi[unit];
      win_none[unit] = saved_none[unit];
    end
    if (rv_stop_cycle < 0) begin
      fail("the held responses did not stop the job by its step limit");
      return;
    end
    // The stop is seen here up to a few cycles after the block marks the responses stale
    rv_give_up_cycle = rv_stop_cycle + limit - 4;
    corner_hs_end("training stopped by the step limit");
    trim_wr_allowed = 0;

    // Stop results, read before the next job when the responses are still held
    apb_read(REG_TRAIN_STATUS, data);
    check_eq("TRAIN_STATUS timeout, channel and set point", longint'(data & 32'h7700),
             longint'((32'(f) << 12) | 32'h100));
    apb_read(REG_SP_VALID, data);
    check_eq("SP_VALID of the stopped set point", longint'(data[f]), 0);
    corner_default_words(f, -1, words);
    if (!corner_bus_matches(words)) check_trim_bus_words("after the stopped training", words);
    fx_refresh_defaults();
    fx_cmd_mark   = rv_stop_cmds;
    fx_rise_offer = 0;
    fx_check_recovery(f, "training stopped by the step limit");

    if (give_up) begin
      // The given-up responses arrive while nothing is owed
      while (dram.rsp_queue.size() != 0) @(posedge clk);
      repeat (8) @(posedge clk);
      if (rv_late_beats == 0) fail("no response arrived after the give-up");
      apb_read(REG_IRQ_STATUS, data);
      check_eq("IRQ_STATUS.RSP_ERR after late responses", longint'(data[6]), 1);
      check_eq("IRQ_STATUS.TRAIN_ERR", longint'(data[2]), 1);
      apb_write(REG_IRQ_STATUS, 32'hFF);
    end else begin
      apb_read(REG_IRQ_STATUS, data);
      check_eq("IRQ_STATUS.TRAIN_ERR", longint'(data[2]), 1);
      apb_write(REG_IRQ_STATUS, 32'h3F);
    end
    $display("[%0d] %0d stale responses consumed, %0d late beats, engine A took %0d beats", cycle,
             dram.rsp_queue.size(), rv_late_beats, rv_engine_beats);
    if (rv_engine_beats != 0)
      fail($sformatf("engine A took %0d response beats after the stop", rv_engine_beats));

    // The next job of the set point must match the model exactly
    rv_watch = 0;
    apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'd200000);
    mrw_model_rsp_limit(200000);
    corner_train(f, 0, 32'h0);
    rj_stop(give_up ? "owed_give_up" : "owed_stale");
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.RSP_ERR after the next job", longint'(data[6]), 0);
  endtask

  // Responses held past the give-up of a step-limit stop, the first beat released in cycle
  // g + L + LATE (+LATE, 0 by default), g the give-up and L the STEP_LIMIT: inside the drain
  // it is consumed and keeps the channel draining, after it the channel owes nothing and the
  // beat is dropped. Either way RSP_ERR is set, no command of the channel is offered before
  // the drain ends, and the next training matches the model. With next_job the held
  // responses come inside the drain, and one more late beat arrives with the first command
  // of the next job, which owes nothing: dropped, never taken for a later command.
  task automatic rv_rsp_late(bit next_job);
    int            f;
    int            limit;
    int            late;
    int            after;
    int            ch;
    int            judgement;
    longint        start;
    longint        giveup;
    longint        target;
    longint        drain_end;
    longint        complete_at;
    logic   [31:0] data;
    if (!$value$plusargs("LATE=%d", late)) late = 0;
    corner_boot(2);
    corner_train(0, 1, 32'h0);

    f     = 1;
    limit = 3000 + $urandom_range(1000);
    if (next_job) late = -1 - $urandom_range(limit / 2);
    after = $urandom_range(4, 1);
    apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'(limit));
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    rj_start(limit);
    $display("[%0d] responses held after %0d probe commands, STEP_LIMIT %0d, LATE %0d", cycle,
             after, limit, late);
    dram.hold_after_commands(after, 100 * limit);

    // Training stopped by the step limit, its responses still held
    q_cmd.delete();
    q_wr.delete();
    q_gate.delete();
    trim_wr_allowed = 1;
    allowed_ops     = '1;
    dfi_freq_start(f, $urandom_range(20, 3));
    start = cycle;
    while (rj_giveup_at < 0 && cycle - start < 4 * limit + 1000) @(posedge clk);
    if (rj_giveup_at < 0) begin
      fail("stimulus: no give-up of the held responses");
      return;
    end
    giveup = rj_giveup_at;
    ch     = rj_giveup_ch;
    if (dram.rsp_queue.size() == 0) begin
      fail("stimulus: no response held at the give-up");
      return;
    end

    // First held beat in cycle g + L + LATE, the edge that samples it
    target = giveup + limit + late;
    // The device model drives a beat due at one edge from the next falling edge on
    while (cycle < target - 2) @(posedge clk);
    dram.release_responses(dram.cycle + 1);
    $display("[%0d] give-up at %0d on ch %0d, %0d held responses released for cycle %0d", cycle,
             giveup, ch, dram.rsp_queue.size(), target);
    repeat (2) @(posedge clk);
    #1;
    if (rj_last_beat != target)
      fail($sformatf("stimulus: first late beat at %0d, not at %0d", rj_last_beat, target));
    judgement = rj_last_judgement;
    $display("[%0d] late beat at g + L %0s%0d: judged %0s", target, late < 0 ? "" : "+", late,
             judgement == RJ_DRAINED ? "drained" : judgement == RJ_DROPPED ? "dropped" :
             judgement == RJ_STALE ? "stale" : "to the engines");
    if (judgement != (late <= 0 ? RJ_DRAINED : RJ_DROPPED))
      fail($sformatf("model: beat at g + L %0d judged %0d", late, judgement));

    // Handshake complete only after every channel has left the drain
    while (dram.rsp_queue.size() != 0) @(posedge clk);
    drain_end = mrw_model_rsp_drain_end();
    corner_hs_end("training stopped by the step limit");
    complete_at = complete_rise_cycle;
    trim_wr_allowed = 0;
    $display("[%0d] drain through %0d, dfi_init_complete rose at %0d", cycle, drain_end,
             complete_at);
    if (drain_end >= 0 && complete_at <= drain_end)
      fail($sformatf("handshake complete at %0d while the channels drain through %0d", complete_at,
                     drain_end));
    apb_read(REG_TRAIN_STATUS, data);
    check_eq("TRAIN_STATUS timeout and set point", longint'(data & 32'h7100),
             longint'((32'(f) << 12) | 32'h100));
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.RSP_ERR after the late beats", longint'(data[6]), 1);
    apb_write(REG_IRQ_STATUS, 32'h1FF);

    // The next job of the set point, scored against the model
    apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'd200000);
    mrw_model_rsp_limit(200000);
    if (next_job) begin
      fork
        begin
          while (!(cmd_req_valid === 1'b1 && int'(cmd_req_ch) == ch)) @(posedge clk);
          $display("[%0d] late beat on ch %0d with the first command of the next job", cycle, ch);
          rv_spurious(ch, 0);
          #1;
          if (rj_last_judgement != RJ_DROPPED)
            fail($sformatf("model: late beat with the next job's first command judged %0d",
                           rj_last_judgement));
        end
      join_none
    end
    corner_train(f, 0, next_job ? 32'h40 : 32'h0);
    rj_stop(next_job ? "rsp_late_next_job" : "rsp_late");
    if (!next_job) begin
      apb_read(REG_IRQ_STATUS, data);
      check_eq("IRQ_STATUS.RSP_ERR after the next job", longint'(data[6]), 0);
    end
  endtask

  // Safe-state entry during the gate training of set point 1 with a GATE_PROBE on offer and
  // cmd_req_ready held low. The recovery times out behind the probe, the fault is cleared
  // with the copies in agreement, and the port opens once the next training's engine offers
  // its first command. The held probe is then taken first: its two beats are consumed as
  // stale, and the training matches the model.
  task automatic rv_rsp_held_clear();
    int            f;
    int            limit;
    int            after;
    int            probes;
    int            info_fsp;
    int            stale_before;
    int            taken_before;
    longint        start;
    bit            seen;
    logic   [ 1:0] held_ch;
    logic   [31:0] data;
    corner_boot(2);
    corner_train(0, 1, 32'h0);

    f     = 1;
    limit = 20000;
    after = $urandom_range(12, 1);
    apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'(limit));
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    rj_start(limit);
    $display("[%0d] ready held low at the GATE_PROBE offered after %0d probes, STEP_LIMIT %0d",
             cycle, after, limit);

    // Gate training of set point 1 until a probe is on offer
    q_cmd.delete();
    q_wr.delete();
    q_gate.delete();
    trim_wr_allowed  = 1;
    allowed_ops      = '1;
    held_cmd_taken   = -1;
    dfi_freq_start(f, $urandom_range(20, 3));
    seen   = 0;
    probes = 0;
    start  = cycle;
    while (!seen && cycle - start < 200_000 && dfi_init_complete !== 1'b1) begin
      @(negedge clk);
      probes = 0;
      foreach (q_cmd[i]) if (q_cmd[i].op == CMD_GATE_PROBE) probes++;
      seen = cmd_req_valid === 1'b1 && cmd_req_op === CMD_GATE_PROBE && probes >= after;
    end
    if (!seen) begin
      fail("stimulus: no GATE_PROBE offered in the training of set point 1");
      return;
    end
    force dram.cmd_req_ready = 1'b0;
    held_ch = cmd_req_ch;
    taken_before = q_cmd.size();

    // Engine upset with the probe on offer
    fork
      begin
        while (fault !== 1'b1) begin
          @(negedge clk);
          dram.follow_trims();
        end
      end
    join_none
    @(posedge clk);
    #1;
    fx_arm("engine A upset with a GATE_PROBE on offer", 0, f, f);
    upset(0, 0, 0);
    start = cycle;
    while (fault !== 1'b1 && cycle - start < 1000) @(posedge clk);
    fx_check_safe(1, f, f, -1, 0, 0, 0, 0, info_fsp);
    if (!(cmd_req_valid === 1'b1 && cmd_req_op === CMD_GATE_PROBE && cmd_req_ch === held_ch)) begin
      fail("stimulus: the GATE_PROBE is no longer on offer after the safe-state entry");
      return;
    end
    if (rj_stop_at < 0 || mrw_model_rsp_left_offer() == 0)
      fail("model: the safe-state stop left no command on offer");
    held_cmd_pending = 1;

    // The recovery waits behind the probe for STEP_LIMIT cycles, then gives up
    fx_wait_complete("handshake stopped by the safe state");
    trim_wr_allowed = 0;
    apb_read(REG_TRAIN_STATUS, data);
    check_eq("TRAIN_STATUS.timeout after the recovery time-out", longint'(data[8]), 1);
    if (q_cmd.size() != taken_before)
      fail($sformatf("%0d commands taken with ready low", q_cmd.size() - taken_before));
    if (!(cmd_req_valid === 1'b1 && cmd_req_op === CMD_GATE_PROBE && cmd_req_ch === held_ch))
      fail("the held GATE_PROBE left the port before it was taken");

    // Clear with the copies in agreement; the probe stays owed a stale response
    fx_cmd_mark = q_cmd.size();
    fx_clear();
    dut.u_lockstep_chk.fault_injected = 1'b0;
    if (mrw_model_rsp_left_offer() == 0) fail("model: the held command forgotten at the clear");
    apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'd200000);
    mrw_model_rsp_limit(200000);
    apb_write(REG_IRQ_STATUS, 32'h1FF);

    // Next training: the port opens when engine A offers its first command
    fork
      begin
        while (dut.u_lockstep.u_engine_a.eng_cmd_valid !== 1'b1) @(posedge clk);
        @(negedge clk);
        release dram.cmd_req_ready;
        $display("[%0d] port opened with the held GATE_PROBE of ch %0d on offer", cycle, held_ch);
      end
    join_none
    stale_before = rj_count[RJ_STALE];
    corner_train(f, 0, 32'h0);
    if (held_cmd_pending) fail("the held GATE_PROBE was never taken");
    else if (rj_held_taken != held_cmd_taken)
      fail($sformatf("model: held command taken at %0d, the model's flag ended at %0d",
                     held_cmd_taken, rj_held_taken));
    check_eq("stale beats in the next job", longint'(rj_count[RJ_STALE] - stale_before), 2);
    $display("[%0d] held GATE_PROBE taken at %0d, %0d beats consumed as stale", cycle,
             held_cmd_taken, rj_count[RJ_STALE] - stale_before);
    rj_stop("rsp_held_clear");
  endtask

  // cmd_rsp_valid stuck high on the given-up channel from the give-up of a step-limit stop
  // for longer than the drain bound. Only the first 20 * NUM_CH cycles after the entry
  // extend the drain, so it ends SL cycles after the last of them and the handshake
  // completes with the beats still coming. Every beat the model drains or drops pulses
  // RSP_ERR, and the next training matches the model.
  task automatic rv_rsp_stuck_valid();
    int                f;
    int                limit;
    int                after;
    int                ch;
    int                pulses_before;
    int                errors_before;
    int                judged;
    longint            start;
    longint            giveup;
    longint            first;
    longint            expected_end;
    longint            drain_end;
    longint            idle_at;
    longint            stuck_for;
    logic [BEAT_W-1:0] beat;
    logic [      31:0] data;
    corner_boot(2);
    corner_train(0, 1, 32'h0);

    f     = 1;
    limit = 1000 + $urandom_range(1000);
    after = $urandom_range(4, 1);
    apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'(limit));
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    rj_start(limit);
    $display("[%0d] responses held after %0d probe commands, STEP_LIMIT %0d", cycle, after,
             limit);
    dram.hold_after_commands(after, 1000 * limit);

    // Training stopped by the step limit, its responses held until the give-up
    q_cmd.delete();
    q_wr.delete();
    q_gate.delete();
    trim_wr_allowed = 1;
    allowed_ops     = '1;
    dfi_freq_start(f, $urandom_range(20, 3));
    start = cycle;
    while (rj_giveup_at < 0 && cycle - start < 4 * limit + 1000) @(posedge clk);
    if (rj_giveup_at < 0) begin
      fail("stimulus: no give-up of the held responses");
      return;
    end
    giveup = rj_giveup_at;
    ch     = rj_giveup_ch;

    // Stuck beats from the next cycle on; the held responses leave under them
    stuck_for = longint'(20 * NUM_CH + 1) * limit + 500;
    for (int w = 0; w < BEAT_W / 32; w++) beat[w*32+:32] = $urandom;
    @(negedge clk);
    #2;
    force cmd_rsp_valid = 1'b1;
    force cmd_rsp_ch = 2'(ch);
    force cmd_rsp_last = 1'b1;
    force cmd_rsp_data = beat;
    dram.release_responses(dram.cycle + 1);
    pulses_before = rj_err_pulses;
    errors_before = rj_count[RJ_DROPPED] + rj_count[RJ_DRAINED];
    @(posedge clk);
    first = cycle;
    $display("[%0d] give-up at %0d on ch %0d, cmd_rsp_valid stuck high from %0d for %0d cycles",
             cycle, giveup, ch, first, stuck_for);

    // Drain end: 20 * NUM_CH counted cycles after the entry, then SL quiet-time cycles
    expected_end = (first > giveup ? first : giveup + 1) + 20 * NUM_CH - 1 + limit;
    while (cycle < giveup + 20 * NUM_CH + 4) @(posedge clk);
    drain_end = mrw_model_rsp_drain_end();
    if (drain_end != expected_end)
      fail($sformatf("model: drain through %0d, %0d by the drain bound", drain_end,
                     expected_end));
    if (expected_end > giveup + longint'(20 * NUM_CH + 1) * limit)
      fail($sformatf("drain end %0d past the bound of the give-up at %0d", expected_end, giveup));
    idle_at = -1;
    while (cycle <= drain_end + 8) begin
      @(posedge clk);
      if (idle_at < 0 && dut.u_lockstep.u_filter_a.filt_ls_idle === 1'b1) idle_at = cycle;
    end
    if (idle_at != drain_end + 1)
      fail($sformatf("filter A idle from %0d, the drain ends after cycle %0d", idle_at,
                     drain_end));
    else $display("[%0d] drain ended after cycle %0d as the bound gives", cycle, drain_end);

    // Handshake complete with the beats still stuck
    corner_hs_end("training stopped by the step limit with cmd_rsp_valid stuck");
    trim_wr_allowed = 0;
    if (cycle >= first + stuck_for) fail("stimulus: stuck beats ended before the handshake");
    $display("[%0d] handshake complete, dfi_init_complete rose at %0d", cycle,
             complete_rise_cycle);
    while (cycle < first + stuck_for) @(posedge clk);
    @(negedge clk);
    #2;
    release cmd_rsp_valid;
    release cmd_rsp_ch;
    release cmd_rsp_last;
    release cmd_rsp_data;
    repeat (6) @(posedge clk);
    judged = rj_count[RJ_DROPPED] + rj_count[RJ_DRAINED] - errors_before;
    $display("[%0d] %0d beats drained or dropped, %0d RSP_ERR pulses", cycle, judged,
             rj_err_pulses - pulses_before);
    check_eq("RSP_ERR pulses against drained and dropped beats",
             longint'(rj_err_pulses - pulses_before), longint'(judged));
    if (judged < stuck_for) fail($sformatf("only %0d of the stuck beats set RSP_ERR", judged));
    apb_read(REG_TRAIN_STATUS, data);
    check_eq("TRAIN_STATUS timeout and set point", longint'(data & 32'h7100),
             longint'((32'(f) << 12) | 32'h100));
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.RSP_ERR after the stuck beats", longint'(data[6]), 1);
    apb_write(REG_IRQ_STATUS, 32'h1FF);

    // The next job of the set point, scored against the model
    apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'd200000);
    mrw_model_rsp_limit(200000);
    corner_train(f, 0, 32'h0);
    rj_stop("rsp_stuck_valid");
  endtask

  // Response beats that no command is owed: dropped, RSP_ERR set, the job of the other channel
  // goes on as the model says
  logic        rv_spurious_on;
  logic [ 1:0] rv_spurious_ch;
  logic        rv_spurious_last;
  int          rv_spurious_sent;

  // The beat is forced over the device model's idle port for one cycle
  always @(negedge clk) begin
    logic [BEAT_W-1:0] beat;
    #2;
    if (rv_spurious_on && cmd_rsp_valid !== 1'b1) begin
      for (int w = 0; w < BEAT_W / 32; w++) beat[w*32+:32] = $urandom;
      force cmd_rsp_valid = 1'b1;
      force cmd_rsp_ch = rv_spurious_ch;
      force cmd_rsp_last = rv_spurious_last;
      force cmd_rsp_data = beat;
      rv_spurious_on = 0;
      rv_spurious_sent++;
      @(negedge clk);
      #2;
      release cmd_rsp_valid;
      release cmd_rsp_ch;
      release cmd_rsp_last;
      release cmd_rsp_data;
    end
  end

  initial begin
    rv_spurious_on   = 0;
    rv_spurious_sent = 0;
  end

  task automatic rv_spurious(int ch, bit two_beats);
    int sent;
    sent             = rv_spurious_sent;
    rv_spurious_ch   = 2'(ch);
    rv_spurious_last = !two_beats;
    rv_spurious_on   = 1;
    while (rv_spurious_sent == sent) @(posedge clk);
    if (two_beats) begin
      repeat ($urandom_range(3)) @(posedge clk);
      rv_spurious_last = 1'b1;
      rv_spurious_on   = 1;
      while (rv_spurious_sent == sent + 1) @(posedge clk);
    end
  endtask

  task automatic rv_rsp_unowed();
    logic [31:0] data;
    int          beats;
    corner_boot(2);
    corner_train(0, 1, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'hFF);
    rj_start(200000);

    // Idle block, one- and two-beat responses
    beats = 0;
    snapshot_trims();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      rv_spurious(ch, ch % 2 == 1);
      repeat (6) @(posedge clk);
      apb_read(REG_IRQ_STATUS, data);
      check_eq($sformatf("IRQ_STATUS.RSP_ERR after an unowed beat on ch %0d", ch), longint'(data[6]),
               1);
      check_eq("IRQ_STATUS.FAULT", longint'(data[0]), 0);
      apb_write(REG_IRQ_STATUS, 32'h40);
      apb_expect(REG_IRQ_STATUS, 32'h0, 32'h40, "RSP_ERR after its clear");
    end
    if (!trims_unchanged()) fail("trim bus moved on an unowed response");

    // During the training of channel 0, unowed beats of the last channel
    if (NUM_CH > 1) begin
      fork
        begin
          repeat ($urandom_range(400, 100)) @(posedge clk);
          for (int i = 0; i < 3; i++) begin
            rv_spurious(NUM_CH - 1, i == 1);
            repeat ($urandom_range(200, 20)) @(posedge clk);
          end
        end
      join_none
    end
    corner_train(1, 0, NUM_CH > 1 ? 32'h40 : 32'h0);
    rj_stop("rsp_unowed");
  endtask

  // Engines stopped between the two beats of a FIFO_WR: beat 1 with cmd_req_last comes before
  // any other command. With +OFFER=1 the stop finds beat 0 still on offer, so beat 0 goes first
  // and the block itself then makes beat 1, with zero data.
  task automatic rv_fifo_wr_abort();
    longint            start;
    logic [       1:0] ch;
    bit                seen;
    bit                on_offer;
    bit                offered;
    int                info_fsp;
    logic [BEAT_W-1:0] offered_data;
    if (!$value$plusargs("OFFER=%d", on_offer)) on_offer = 0;
    corner_boot(1);
    corner_train(0, 1, 32'h0);

    // Write DQ step only, on set point 1, from a frequency change
    setup_set_point(1);
    apb_write(fsp_addr(1, FSP_TRAIN_CFG), {8'h0, 8'(cfg_settle[1]), 5'h0, 3'(cfg_passes[1]), 8'h20});
    q_cmd.delete();
    trim_wr_allowed = 1;
    allowed_ops     = '1;
    rj_start(200000);
    fx_hs_begin(1, $urandom_range(20, 3));
    seen  = 0;
    start = cycle;
    while (!seen && cycle - start < 200_000 && dfi_init_complete !== 1'b1) begin
      @(posedge clk);
      seen = cmd_req_valid === 1'b1 && cmd_req_op === CMD_FIFO_WR && cmd_req_last === 1'b0 &&
          (on_offer ? cmd_req_ready !== 1'b1 : cmd_req_ready === 1'b1);
    end
    if (!seen) begin
      fail("no FIFO_WR issued by the write DQ step");
      return;
    end
    ch = cmd_req_ch;

    // Hold the port closed and stop the engines. A beat on offer at the stop keeps its payload.
    #1;
    force dram.cmd_req_ready = 1'b0;
    fx_arm("engine A upset at a FIFO_WR", 0, 1, 1);
    upset(0, 0, 0);
    while (fault !== 1'b1 && cycle - start < 200_000) @(posedge clk);
    offered = cmd_req_valid === 1'b1 && cmd_req_op === CMD_FIFO_WR &&
        cmd_req_last === !on_offer;
    offered_data = cmd_req_data;
    if (on_offer && !offered) fail("stimulus: FIFO_WR beat 0 no longer on offer at the stop");
    fx_check_safe(1, 1, 1, -1, 0, 0, 0, 0, info_fsp);
    @(negedge clk);
    release dram.cmd_req_ready;

    // Beat 0 first when it was still on offer
    for (int beat = on_offer ? 0 : 1; beat < 2; beat++) begin
      logic [BEAT_W-1:0] expected;
      expected = (offered && (beat == 0 || !on_offer)) ? offered_data : '0;
      start = cycle;
      seen  = 0;
      while (!seen && cycle - start < 10_000) begin
        @(posedge clk);
        seen = cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1;
      end
      if (!seen) fail($sformatf("FIFO_WR beat %0d missing after the stop", beat));
      else if (cmd_req_op !== CMD_FIFO_WR || cmd_req_ch !== ch || cmd_req_last !== 1'(beat) ||
               cmd_req_data !== expected)
        fail($sformatf("after the stop: op %0d ch %0d last %0b, data %0s, expected FIFO_WR beat %0d on ch %0d with %0s",
                       cmd_req_op, cmd_req_ch, cmd_req_last,
                       cmd_req_data == expected ? "as expected" : "not as expected", beat, ch,
                       expected == '0 ? "zero data" : "the data on offer at the stop"));
      else
        $display("[%0d] FIFO_WR beat %0d after the stop, %0s", cycle, beat,
                 expected == '0 ? "with zero data" : "kept from its offer");
    end
    fx_wait_complete("handshake stopped at a FIFO_WR");
    trim_wr_allowed = 0;
    rj_stop("fifo_wr_abort");
  endtask

  // ---------------------------------------------------------------------
  // POISONED WORDS, SINGLE-BIT COUNTS
  // ---------------------------------------------------------------------

  // Rising edges from raising dfi_ctrlupd_req to the first edge that samples the gate delta
  // of a pending step
  task automatic rv_gate_delta_latency(int ch, int lane, bit late, output int latency,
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
  task automatic rv_poison_delta();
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
    rv_gate_delta_latency(ch, lane, late, latency, ok);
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
    while (cycle - flip_at <= RV_SAFE_LIMIT + 1) begin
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
                     RV_SAFE_LIMIT));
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
  bit     rv_osc_watch;
  int     rv_osc_ahead [NUM_CH];  // responses of the channel still due before that one
  bit     rv_osc_armed [NUM_CH];
  longint rv_osc_done  [NUM_CH];
  int     rv_osc_owed  [NUM_CH];

  always @(posedge clk) begin
    if (rv_osc_watch && rst_n) begin
      if (cmd_rsp_valid === 1'b1 && cmd_rsp_last === 1'b1 && int'(cmd_rsp_ch) < NUM_CH) begin
        int ch;
        ch = int'(cmd_rsp_ch);
        if (rv_osc_owed[ch] > 0) rv_osc_owed[ch]--;
        if (rv_osc_armed[ch]) begin
          if (rv_osc_ahead[ch] == 0) begin
            rv_osc_done[ch]  = cycle;
            rv_osc_armed[ch] = 0;
          end else rv_osc_ahead[ch]--;
        end
      end
      if (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1 && int'(cmd_req_ch) < NUM_CH &&
          rv_has_response(cmd_req_op)) begin
        int ch;
        ch = int'(cmd_req_ch);
        if (cmd_req_op == CMD_MRR && cmd_req_mr_addr == mrt_addr[MRT_OSC_MSB]) begin
          rv_osc_ahead[ch] = rv_osc_owed[ch];
          rv_osc_armed[ch] = 1;
        end
        rv_osc_owed[ch]++;
      end
    end
  end

  initial begin
    rv_osc_watch = 0;
    foreach (rv_osc_owed[ch]) begin
      rv_osc_ahead[ch] = 0;
      rv_osc_armed[ch] = 0;
      rv_osc_done[ch]  = -1;
      rv_osc_owed[ch]  = 0;
    end
  end

  // A double-bit upset of an active write DQ word one cycle before the write step of its lane
  // that follows an oscillator read. The training is not scored, because only the bus before
  // the upset and the defaults after it are compared.
  task automatic rv_poison_wr_delta();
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
    foreach (rv_osc_owed[c]) rv_osc_owed[c] = 0;
    rv_osc_watch  = 1;
    ctrl_track_en = 1;
    apb_write(REG_CTRL, 32'h2);

    // First measurement of channel 0: edges from its OSC_MSB response to its first write step
    ok    = 0;
    start = cycle;
    rv_osc_done[ch] = -1;
    while (!ok && cycle - start < 60_000) begin
      @(posedge clk);
      if (dut.eng_drv_delta.valid === 1'b1 && dut.eng_drv_delta.gate === 1'b0 &&
          int'(dut.eng_drv_delta.ch) == ch && rv_osc_done[ch] >= 0) begin
        latency = int'(cycle - rv_osc_done[ch]);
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
    rv_osc_done[ch] = -1;
    start = cycle;
    while (rv_osc_done[ch] < 0 && cycle - start < 60_000) @(posedge clk);
    if (rv_osc_done[ch] < 0) begin
      fail("no second oscillator read of channel 0");
      return;
    end
    read_done = rv_osc_done[ch];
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
    while (cycle - flip_at <= RV_SAFE_LIMIT + 1) begin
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
                     RV_SAFE_LIMIT));
    else
      $display("[%0d] defaults %0d cycles after the upset", cycle, cycle - flip_at);
    rv_osc_watch = 0;
    corner_expect_info("poisoned write DQ word", 3, 0, ch, slot);
    apb_expect(REG_SP_VALID, 32'h0, 32'h1, "SP_VALID of the active set point");
    apb_write(REG_CTRL, 32'h0);
    ctrl_track_en = 0;
    corner_hold("poisoned write DQ word, fault latched", words, 100);
  endtask

  // One single-bit flip in each of three active words in the same cycle
  task automatic rv_sbe_three();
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
          rv_encode(exp_word[0][ch[i]][slot[i]]))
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
  function automatic int rv_walk_cycles(int interval);
    return NUM_FSP * SLOTS * (interval < 3 ? 3 : interval);
  endfunction

  // Edge at which the scrub reads one shadow word; -1 when it did not within the limit
  task automatic rv_wait_scrub_read(int ch, int index, longint limit, output longint at);
    longint start;
    start = cycle;
    at    = -1;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (rv_ram_en[ch] === 1'b1 && rv_ram_we[ch] === 1'b0 && rv_ram_addr[ch] == index &&
          drv_apb_psel === 1'b0) begin
        at = cycle;
        break;
      end
    end
  endtask

  // A single-bit error found by the scrub and written back in the next cycle
  task automatic rv_scrub_sbe();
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
    rv_wait_scrub_read(ch, f * SLOTS + slot, 2 * rv_walk_cycles(interval) + 200, read_at);
    if (read_at < 0) begin
      fail($sformatf("scrub never read f %0d ch %0d slot %0d (INTERVAL %0d)", f, ch, slot, interval));
      return;
    end
    @(posedge clk);
    if (!(rv_ram_en[ch] === 1'b1 && rv_ram_we[ch] === 1'b1 && rv_ram_addr[ch] == f * SLOTS + slot))
      fail("scrub write-back not in the cycle after its read");
    else if (rv_ram_wdata[ch] !== rv_encode(value))
      fail($sformatf("scrub wrote back 0x%06h, clean codeword 0x%06h", rv_ram_wdata[ch],
                     rv_encode(value)));
    repeat (4) @(posedge clk);
    rv_shadow_cw(f, ch, slot, cw);
    check_eq("shadow codeword after the scrub", longint'(cw), longint'(rv_encode(value)));
    repeat (rv_walk_cycles(interval) + 50) @(posedge clk);
    apb_expect(REG_SBE_COUNT, 32'h0000_0001, 32'hFFFF_FFFF, "SBE_COUNT after one scrubbed error");
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.SBE", longint'(data[5]), 1);
    check_eq("IRQ_STATUS.FAULT", longint'(data[0]), 0);
    if (slot_defined(slot))
      apb_expect(shadow_addr(ch, f, slot), {16'h0, value}, 32'hFFFF_FFFF, "scrubbed shadow word");
  endtask

  // Accesses of one shadow word during the race trials, as cycle and kind (0 read, 1 write)
  bit     rv_race_on;
  int     rv_race_ch;
  int     rv_race_index;
  longint rv_race_cycle[$];
  bit     rv_race_write[$];

  always @(posedge clk) begin
    if (rv_race_on && rv_ram_en[rv_race_ch] === 1'b1 && rv_ram_addr[rv_race_ch] == rv_race_index) begin
      rv_race_cycle.push_back(cycle);
      rv_race_write.push_back(rv_ram_we[rv_race_ch] === 1'b1);
    end
  end

  initial rv_race_on = 0;

  // APB writes to a word with a single-bit error, landing around the scrub of that word
  task automatic rv_scrub_race();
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
    period = rv_walk_cycles(3);
    f      = 1 + $urandom_range(NUM_FSP - 2);
    ch     = $urandom_range(NUM_CH - 1);
    slot   = corner_random_slot(0);
    index  = f * SLOTS + slot;
    trials = 0;
    rv_race_ch    = ch;
    rv_race_index = index;
    early = 0;
    after = 0;
    for (int offset = -8; offset <= 6; offset++) begin
      fx_flip(FX_STORE_SHADOW, f, ch, slot, fx_flip_mask(1));
      rv_wait_scrub_read(ch, index, 2 * period + 200, read_at);
      if (read_at < 0) begin
        fail($sformatf("scrub never read f %0d ch %0d slot %0d", f, ch, slot));
        return;
      end
      repeat (3) @(posedge clk);
      fx_flip(FX_STORE_SHADOW, f, ch, slot, fx_flip_mask(1));
      next_read = read_at + period;
      while (cycle < next_read + offset) @(posedge clk);
      value = 16'($urandom);
      rv_race_cycle.delete();
      rv_race_write.delete();
      rv_race_on = 1;
      apb_write(shadow_addr(ch, f, slot), {16'h0, value});
      repeat (6) @(posedge clk);
      rv_race_on = 0;
      begin
        string  trace;
        longint scrub_read;
        longint apb_write_at;
        scrub_read   = -1;
        apb_write_at = -1;
        trace        = "";
        foreach (rv_race_cycle[i]) begin
          trace = {trace, $sformatf(" %0s@%0d", rv_race_write[i] ? "W" : "R", rv_race_cycle[i] - next_read)};
          if (!rv_race_write[i] && scrub_read < 0) scrub_read = rv_race_cycle[i];
        end
        foreach (rv_race_cycle[i])
          if (rv_race_write[i] && rv_race_cycle[i] != scrub_read + 1) apb_write_at = rv_race_cycle[i];
        if (scrub_read >= 0 && apb_write_at >= 0) begin
          if (apb_write_at < scrub_read) early++;
          if (apb_write_at > scrub_read + 1) after++;
        end
        $display("offset %0d: accesses relative to the predicted scrub read:%0s", offset, trace);
      end
      rv_shadow_cw(f, ch, slot, cw);
      if (cw !== rv_encode(value))
        fail($sformatf("offset %0d: shadow codeword 0x%06h after the write of 0x%04h, expected 0x%06h",
                       offset, cw, value, rv_encode(value)));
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
  task automatic rv_scrub_mirror_race();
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
    corner_drive_on = 1;
    period        = rv_walk_cycles(3);
    ch            = $urandom_range(NUM_CH - 1);
    lane          = $urandom_range(L - 1);
    slot          = lane * SLOTS_PER_LANE + SLOT_GATE;
    index         = slot;
    gate          = exp_word[0][ch][slot];
    offset_word   = exp_word[0][ch][lane*SLOTS_PER_LANE+SLOT_GATE_OFS];
    rv_race_ch    = ch;
    rv_race_index = index;
    early         = 0;
    after         = 0;
    for (int offset = -16; offset <= 8; offset += 2) begin
      late = $urandom_range(1);
      corner_gate_pending(ch, lane, late, ok);
      if (!ok) return;
      fx_flip(FX_STORE_SHADOW, 0, ch, slot, fx_flip_mask(1));
      rv_wait_scrub_read(ch, index, 2 * period + 200, read_at);
      if (read_at < 0) begin
        fail($sformatf("scrub never read ch %0d slot %0d", ch, slot));
        return;
      end
      repeat (3) @(posedge clk);
      fx_flip(FX_STORE_SHADOW, 0, ch, slot, fx_flip_mask(1));
      next_read = read_at + period;
      while (cycle < next_read + offset) @(posedge clk);
      rv_race_cycle.delete();
      rv_race_write.delete();
      rv_race_on = 1;
      corner_window_delta(ch, delta, at, ok);
      corner_window_close(ch);
      if (!ok) return;
      gate        = corner_gate_moved(gate, late ? 4'sd1 : -4'sd1);
      offset_word = offset_word + (late ? 16'd1 : 16'hFFFF);
      while (cycle < next_read + 12) @(posedge clk);
      repeat (8) @(posedge clk);
      rv_race_on = 0;
      begin
        string  trace;
        longint scrub_read;
        longint mirror_at;
        scrub_read = -1;
        mirror_at  = -1;
        trace      = "";
        foreach (rv_race_cycle[i]) begin
          trace = {trace, $sformatf(" %0s@%0d", rv_race_write[i] ? "W" : "R", rv_race_cycle[i] - next_read)};
          if (!rv_race_write[i] && scrub_read < 0) scrub_read = rv_race_cycle[i];
        end
        foreach (rv_race_cycle[i])
          if (rv_race_write[i] && rv_race_cycle[i] != scrub_read + 1) mirror_at = rv_race_cycle[i];
        if (scrub_read >= 0 && mirror_at >= 0) begin
          if (mirror_at < scrub_read) early++;
          if (mirror_at > scrub_read + 1) after++;
        end
        $display("request offset %0d: accesses relative to the predicted scrub read:%0s", offset,
                 trace);
      end
      rv_shadow_cw(0, ch, slot, cw);
      if (cw !== rv_encode(gate))
        fail($sformatf("request offset %0d: shadow gate codeword 0x%06h, mirrored 0x%04h expected 0x%06h",
                       offset, cw, gate, rv_encode(gate)));
      rv_shadow_cw(0, ch, lane * SLOTS_PER_LANE + SLOT_GATE_OFS, cw);
      if (cw !== rv_encode(offset_word))
        fail($sformatf("request offset %0d: shadow gate offset codeword 0x%06h, expected 0x%06h",
                       offset, cw, rv_encode(offset_word)));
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
  task automatic rv_scrub_double();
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
    rv_wait_scrub_read(ch, f * SLOTS + slot, 2 * rv_walk_cycles(6) + 200, read_at);
    if (read_at < 0) begin
      fail("scrub never read the uncorrectable word");
      return;
    end
    at_defaults = 0;
    while (cycle - read_at <= RV_SAFE_LIMIT) begin
      if (fault === 1'b1 && corner_bus_matches(words)) begin
        at_defaults = 1;
        break;
      end
      @(posedge clk);
    end
    if (!at_defaults) begin
      fail($sformatf("no fault with the defaults of active set point 1 within %0d cycles of the scrub read",
                     RV_SAFE_LIMIT));
      corner_check_bus("after the scrub found an uncorrectable word", words);
    end else $display("[%0d] defaults %0d cycles after the scrub read", cycle, cycle - read_at);
    corner_expect_info("uncorrectable shadow word found by the scrub", 2, f, ch, slot);
    apb_expect(REG_SP_VALID, 32'h0, 32'h3, "SP_VALID of the active and the failing set point");
    repeat (10) @(posedge clk);
    rv_shadow_cw(f, ch, slot, cw);
    check_eq("shadow codeword after the repair", longint'(cw), longint'(rv_encode(reset_word(slot))));
    corner_hold("uncorrectable word found by the scrub, fault latched", words, 100);
    corner_clear_fault();
    corner_train(1, 0, 32'h0);
    dut.u_lockstep_chk.fault_injected = 1'b0;
  endtask

  // First access-phase edge of the latest APB transfer
  longint rv_apb_access_at;
  bit     rv_apb_access_prev;

  always @(posedge clk) begin
    bit access;
    access = apb_psel === 1'b1 && apb_penable === 1'b1;
    if (access && !rv_apb_access_prev) rv_apb_access_at = cycle;
    rv_apb_access_prev = access;
  end

  initial begin
    rv_apb_access_at   = -1;
    rv_apb_access_prev = 0;
  end

  // Edge at which a table entry first holds its clean codeword, -1 when not by the limit.
  // The write-back at the end of step cycle g shows here at edge g + 1.
  // The first edge with irq high (only IRQ_ENABLE.SBE set) comes with it.
  task automatic rv_wait_table_clean(int index, logic [15:0] value, longint limit,
                                     output longint at, output longint irq_at);
    at     = -1;
    irq_at = -1;
    while (cycle <= limit && (at < 0 || irq_at < 0)) begin
      @(posedge clk);
      if (at < 0 && ts_stored(index) === 22'(mrw_model_secded_encode(int'(value)))) at = cycle;
      if (irq_at < 0 && irq === 1'b1) irq_at = cycle;
    end
  endtask

  // Table scrub race: one hazard cycle of the three-stage table scrub step.
  //   +HAZARD=write  APB write of the entry, first access phase in g + AT (0 to 3)
  //   +HAZARD=read   APB read that corrects the entry, first access phase in g + AT (1, 2)
  //   +HAZARD=row    single-bit error of an active-row default word, first seen in g
  // The entry holds a single-bit error when the step reads it in cycle g. Expected values
  // follow Scrubbing: the other access's value is kept, and the word is counted once.
  task automatic rv_table_race(string hazard, int at);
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
    logic   [15:0] value[TS_ENTRIES];
    logic   [15:0] written;
    logic   [31:0] data;
    logic   [31:0] field;
    logic   [31:0] expected;
    reset_dut($urandom_range(6, 3));
    wait_init_done();
    apb_read(REG_STATUS, data);
    active      = int'(data[10:8]);
    ts_active   = active;
    apb_gap_max = 0;
    period      = 3;
    for (int i = 0; i < TS_ENTRIES; i++) begin
      value[i] = 16'($urandom);
      apb_write(ts_addr(i), {16'h0, value[i]});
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
      lead = int'(rv_apb_access_at - called);
      $display("APB first access phase %0d edges after the call", lead);
    end

    for (int trial = 0; trial < TRIALS; trial++) begin
      // Target entry and the entry whose step anchors the walk
      if (hazard == "row") begin
        target = MRT_ENTRIES + active * NUM_KINDS + $urandom_range(NUM_KINDS - 1);
        anchor = $urandom_range(MRT_ENTRIES - 1);
      end else begin
        do target = $urandom_range(TS_ENTRIES - 1); while (!ts_seen_by_scrub(target));
        anchor = target;
      end
      distance = (target - anchor + TS_ENTRIES) % TS_ENTRIES;
      if (distance == 0) distance = TS_ENTRIES;

      // Anchor: a single-bit error, and the edge its write-back shows
      @(posedge clk);
      #2;
      ts_flip_now(anchor, 22'(1) << $urandom_range(21));
      rv_wait_table_clean(anchor, value[anchor], cycle + 2 * TS_ENTRIES * period + 20, clean_at,
                          irq_at);
      if (clean_at < 0) begin
        fail($sformatf("trial %0d: %s never written back by the scrub", trial, ts_name(anchor)));
        return;
      end
      // Write-back at the end of g + 2 and the interrupt from g + 4 place the step alike
      if (irq_at != clean_at + 1)
        fail($sformatf("trial %0d: %s written back at edge %0d, irq at %0d, expected %0d", trial,
                       ts_name(anchor), clean_at, irq_at, clean_at + 1));
      step_at = clean_at - 3 + longint'(distance) * period;
      if (step_at - cycle < 60) step_at += longint'(TS_ENTRIES) * period;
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
      ts_flip_now(target, 22'(1) << $urandom_range(21));
      written = value[target];

      if (hazard == "write" || hazard == "read") begin
        while (cycle < step_at + at - lead) @(posedge clk);
        if (hazard == "write") begin
          written = 16'($urandom);
          apb_write(ts_addr(target), {16'h0, written});
          value[target] = written;
        end else begin
          apb_expect(ts_addr(target), {16'h0, written}, 32'hFFFF_FFFF, $sformatf(
                     "trial %0d: APB read of %s in g + %0d", trial, ts_name(target), at));
        end
        access_at = rv_apb_access_at;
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
      field = ts_is_mrt(target) ? data[31:24] : data[23:16];
      $display("[%0d] trial %0d: %s, %s in g + %0d, SBE_COUNT 0x%08h", cycle, trial,
               ts_name(target), hazard, hazard == "row" ? 0 : at, data);
      check_eq($sformatf("trial %0d: SBE_COUNT field of %s", trial, ts_name(target)),
               longint'(field), longint'(expected));
      if (ts_stored(target) !== 22'(mrw_model_secded_encode(int'(written))))
        fail($sformatf("trial %0d: %s holds 0x%06h, expected the clean codeword of 0x%04h", trial,
                       ts_name(target), ts_stored(target), written));
      apb_expect(ts_addr(target), {16'h0, written}, 32'hFFFF_FFFF, $sformatf(
                 "trial %0d: %s read back", trial, ts_name(target)));
      apb_write(REG_SBE_COUNT, 32'h0);
      apb_write(REG_IRQ_STATUS, 32'h1FF);
    end
    apb_gap_max = 3;
    if (fault !== 1'b0) fail("fault during the table scrub race");
  endtask

  // The tests run in a process of their own, as the fault tests do
  string rv_test;
  event  rv_test_go;
  event  rv_test_done;

  initial begin
    forever begin
      @(rv_test_go);
      case (rv_test)
        "owed_stale":      rv_owed_test(0);
        "owed_give_up":    rv_owed_test(1);
        "rsp_unowed":      rv_rsp_unowed();
        "fifo_wr_abort":   rv_fifo_wr_abort();
        "rsp_late":        rv_rsp_late(0);
        "rsp_late_next_job": rv_rsp_late(1);
        "rsp_held_clear":  rv_rsp_held_clear();
        "rsp_stuck_valid": rv_rsp_stuck_valid();
        "poison_delta":    rv_poison_delta();
        "poison_wr_delta": rv_poison_wr_delta();
        "sbe_three":       rv_sbe_three();
        "scrub_sbe":       rv_scrub_sbe();
        "scrub_race": begin
          string hazard;
          int    at;
          if (!$value$plusargs("AT=%d", at)) at = 1;
          if ($value$plusargs("HAZARD=%s", hazard)) rv_table_race(hazard, at);
          else rv_scrub_race();
        end
        "scrub_mirror_race": rv_scrub_mirror_race();
        "scrub_double":    rv_scrub_double();
        default:           fail($sformatf("unknown review test %s", rv_test));
      endcase
      ->rv_test_done;
    end
  end

  task automatic review_tests(input string name, output bit ran);
    ran = name inside {"owed_stale", "owed_give_up", "rsp_unowed", "fifo_wr_abort", "rsp_late",
                         "rsp_late_next_job", "rsp_held_clear", "rsp_stuck_valid",
                         "poison_delta", "poison_wr_delta", "sbe_three", "scrub_sbe",
                         "scrub_race", "scrub_mirror_race", "scrub_double"};
    corner_running = ran;
    if (ran) begin
      rv_test = name;
      ->rv_test_go;
      @(rv_test_done);
    end
  endtask
