  // ---------------------------------------------------------------------
  // RESPONSE PATH
  // ---------------------------------------------------------------------
  // Port bookkeeping of owed and stale responses, per channel
  bit          rp_watch;
  longint      rp_stop_cycle;  // first edge with a step-limit stop, -1 before it
  longint      rp_give_up_cycle;  // stale responses count as given up from this edge on
  int          rp_stop_cmds;  // q_cmd entries before the stop
  bit          rp_stop_offer;  // a command was on offer at the stop
  int          rp_owed[NUM_CH];
  int          rp_stale[NUM_CH];
  int          rp_engine_beats;  // beats engine A took since the stop
  int          rp_stale_offers;  // commands offered on a channel with stale responses
  int          rp_late_beats;  // beats that arrived after the give-up

  function automatic bit rp_has_response(logic [3:0] op);
    return op inside {CMD_MRR, CMD_CBT_PAT, CMD_WL_PULSE, CMD_FIFO_RD, CMD_RDQ_CAL, CMD_GATE_PROBE};
  endfunction

  always @(posedge clk) begin
    if (rp_watch && rst_n) begin
      if (rp_stop_cycle < 0 && dut.eng_dfi_job_done === 1'b1 &&
          dut.eng_dfi_job_status === JOB_TIMEOUT) begin
        rp_stop_cycle = cycle;
        rp_stop_cmds  = q_cmd.size();
        rp_stop_offer = cmd_req_valid === 1'b1;
        for (int ch = 0; ch < NUM_CH; ch++) rp_stale[ch] = rp_owed[ch];
        $display("[%0d] job stopped by the step limit, stale responses ch 0 %0d%s", cycle,
                 rp_stale[0], NUM_CH > 1 ? $sformatf(", ch 1 %0d", rp_stale[NUM_CH-1]) : "");
      end
      if (rp_stop_cycle >= 0 && rp_give_up_cycle > 0 && cycle >= rp_give_up_cycle) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (rp_stale[ch] > 0) $display("[%0d] ch %0d: %0d stale responses given up", cycle, ch,
                                         rp_stale[ch]);
          rp_owed[ch]  = rp_owed[ch] - rp_stale[ch];
          rp_stale[ch] = 0;
        end
        rp_give_up_cycle = 0;
      end

      if (cmd_req_valid === 1'b1 && int'(cmd_req_ch) < NUM_CH && rp_stale[int'(cmd_req_ch)] > 0 &&
          !(rp_stop_offer && q_cmd.size() == rp_stop_cmds)) begin
        rp_stale_offers++;
        if (rp_stale_offers == 1)
          fail($sformatf("command op %0d offered on ch %0d with %0d stale responses", cmd_req_op,
                         cmd_req_ch, rp_stale[int'(cmd_req_ch)]));
      end
      if (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1 && rp_has_response(cmd_req_op) &&
          int'(cmd_req_ch) < NUM_CH)
        rp_owed[int'(cmd_req_ch)]++;
      if (cmd_rsp_valid === 1'b1 && cmd_rsp_last === 1'b1 && int'(cmd_rsp_ch) < NUM_CH) begin
        if (rp_owed[int'(cmd_rsp_ch)] > 0) rp_owed[int'(cmd_rsp_ch)]--;
        else if (rp_stop_cycle >= 0) rp_late_beats++;
        if (rp_stale[int'(cmd_rsp_ch)] > 0) rp_stale[int'(cmd_rsp_ch)]--;
      end
      if (rp_stop_cycle >= 0 && dut.u_lockstep.u_engine_a.cmd_rsp_valid === 1'b1) rp_engine_beats++;
    end
  end

  initial begin
    rp_watch         = 0;
    rp_stop_cycle    = -1;
    rp_give_up_cycle = 0;
    rp_stop_cmds     = 0;
    rp_stop_offer    = 0;
    rp_engine_beats  = 0;
    rp_stale_offers  = 0;
    rp_late_beats    = 0;
    foreach (rp_owed[ch]) begin
      rp_owed[ch]  = 0;
      rp_stale[ch] = 0;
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
  // OWED RESPONSES
  // ---------------------------------------------------------------------

  // A step limit stops the training of set point 1 while the device model holds the
  // responses. They arrive after the stop, before the give-up (stale) or after it (given up).
  // Every probe of the stopped job passes, and the next job starts below every window, so a
  // stale beat taken by an engine changes its results.
  task automatic rp_owed_test(bit give_up);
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
    foreach (rp_owed[ch]) rp_owed[ch] = 0;
    for (int unit = 0; unit < NUM_LANES; unit++) begin
      saved_lo[unit]   = win_lo[unit];
      saved_hi[unit]   = win_hi[unit];
      saved_none[unit] = win_none[unit];
      win_lo[unit]     = 0;
      win_hi[unit]     = 256 * T - 1;
      win_none[unit]   = 0;
    end
    rp_watch         = 1;
    rp_give_up_cycle = 0;
    dfi_freq_start(f, $urandom_range(20, 3));
    while (rp_stop_cycle < 0 && dfi_init_complete !== 1'b1) @(posedge clk);
    for (int unit = 0; unit < NUM_LANES; unit++) begin
      win_lo[unit]   = saved_lo[unit];
      win_hi[unit]   = saved_hi[unit];
      win_none[unit] = saved_none[unit];
    end
    if (rp_stop_cycle < 0) begin
      fail("the held responses did not stop the job by its step limit");
      return;
    end
    // The stop is seen here up to a few cycles after the block marks the responses stale
    rp_give_up_cycle = rp_stop_cycle + limit - 4;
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
    fx_cmd_mark   = rp_stop_cmds;
    fx_rise_offer = 0;
    fx_check_recovery(f, "training stopped by the step limit");

    if (give_up) begin
      // The given-up responses arrive while nothing is owed
      while (dram.rsp_queue.size() != 0) @(posedge clk);
      repeat (8) @(posedge clk);
      if (rp_late_beats == 0) fail("no response arrived after the give-up");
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
             dram.rsp_queue.size(), rp_late_beats, rp_engine_beats);
    if (rp_engine_beats != 0)
      fail($sformatf("engine A took %0d response beats after the stop", rp_engine_beats));

    // The next job of the set point must match the model exactly
    rp_watch = 0;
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
  task automatic rp_late(bit next_job);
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
          rp_spurious(ch, 0);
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
  task automatic rp_held_clear();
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
  task automatic rp_stuck_valid();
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
  logic        rp_spurious_on;
  logic [ 1:0] rp_spurious_ch;
  logic        rp_spurious_last;
  int          rp_spurious_sent;

  // The beat is forced over the device model's idle port for one cycle
  always @(negedge clk) begin
    logic [BEAT_W-1:0] beat;
    #2;
    if (rp_spurious_on && cmd_rsp_valid !== 1'b1) begin
      for (int w = 0; w < BEAT_W / 32; w++) beat[w*32+:32] = $urandom;
      force cmd_rsp_valid = 1'b1;
      force cmd_rsp_ch = rp_spurious_ch;
      force cmd_rsp_last = rp_spurious_last;
      force cmd_rsp_data = beat;
      rp_spurious_on = 0;
      rp_spurious_sent++;
      @(negedge clk);
      #2;
      release cmd_rsp_valid;
      release cmd_rsp_ch;
      release cmd_rsp_last;
      release cmd_rsp_data;
    end
  end

  initial begin
    rp_spurious_on   = 0;
    rp_spurious_sent = 0;
  end

  task automatic rp_spurious(int ch, bit two_beats);
    int sent;
    sent             = rp_spurious_sent;
    rp_spurious_ch   = 2'(ch);
    rp_spurious_last = !two_beats;
    rp_spurious_on   = 1;
    while (rp_spurious_sent == sent) @(posedge clk);
    if (two_beats) begin
      repeat ($urandom_range(3)) @(posedge clk);
      rp_spurious_last = 1'b1;
      rp_spurious_on   = 1;
      while (rp_spurious_sent == sent + 1) @(posedge clk);
    end
  endtask

  task automatic rp_unowed();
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
      rp_spurious(ch, ch % 2 == 1);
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
            rp_spurious(NUM_CH - 1, i == 1);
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
  task automatic rp_fifo_wr_abort();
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

  // The tests run in a process of their own, as the fault tests do
  string rp_test;
  event  rp_test_go;
  event  rp_test_done;

  initial begin
    forever begin
      @(rp_test_go);
      case (rp_test)
        "owed_stale", "owed_give_up": rp_owed_test(rp_test == "owed_give_up");
        "rsp_unowed":        rp_unowed();
        "fifo_wr_abort":     rp_fifo_wr_abort();
        "rsp_late", "rsp_late_next_job": rp_late(rp_test == "rsp_late_next_job");
        "rsp_held_clear":    rp_held_clear();
        "rsp_stuck_valid":   rp_stuck_valid();
        default:             fail($sformatf("unknown response path test %s", rp_test));
      endcase
      ->rp_test_done;
    end
  end

  task automatic rsp_tests(input string name, output bit ran);
    ran = name inside {"owed_stale", "owed_give_up", "rsp_unowed", "fifo_wr_abort", "rsp_late",
                         "rsp_late_next_job", "rsp_held_clear", "rsp_stuck_valid"};
    corner_running = ran;
    if (ran) begin
      rp_test = name;
      ->rp_test_go;
      @(rp_test_done);
    end
  endtask
