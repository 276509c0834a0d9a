  // ---------------------------------------------------------------------
  // GATE STEPS DURING A JOB
  // ---------------------------------------------------------------------
  localparam int GJ_HIST = 16;

  // Port history per cycle, one bit per channel: a command on offer, a response owed at the
  // start of the cycle, and the handed-over loop running while the job runs
  logic [NUM_CH-1:0] gj_offer_hist [GJ_HIST];
  logic [NUM_CH-1:0] gj_owed_hist  [GJ_HIST];
  logic [NUM_CH-1:0] gj_run_hist   [GJ_HIST];
  int                gj_pred_hist  [GJ_HIST];  // lane the model applies, -1 none, -2 unknown
  int                gj_owed       [NUM_CH];
  longint            gj_job_last;               // the job's last training write, -1 not yet
  logic [NUM_LANES*16-1:0] gj_prev_gate;

  bit                gj_score;                  // compare every cycle of the job
  int                gj_steps;
  int                gj_held;                   // cycles in which the hold kept a step back
  int                gj_errors;

  // Ready of the command port under the test's control
  bit                gj_ready_hold;
  bit                gj_keep;                   // ready only for commands other than OSC_START
  int                gj_ready_saved;

  function automatic bit gj_quiet(int ch, longint at);
    if (at < 1) return 1;
    return !gj_offer_hist[at%GJ_HIST][ch] && !gj_offer_hist[(at+1)%GJ_HIST][ch] &&
        !gj_owed_hist[(at-1)%GJ_HIST][ch] && !gj_owed_hist[at%GJ_HIST][ch];
  endfunction

  function automatic string gj_state(int ch, longint at);
    return $sformatf("offer %0d/%0d in cycles %0d/%0d, owed %0d/%0d in cycles %0d/%0d",
                     gj_offer_hist[at%GJ_HIST][ch], gj_offer_hist[(at+1)%GJ_HIST][ch], at, at + 1,
                     gj_owed_hist[(at-1)%GJ_HIST][ch], gj_owed_hist[at%GJ_HIST][ch], at - 1, at);
  endfunction

  always @(posedge clk) begin
    logic [NUM_CH-1:0] offer;
    logic [NUM_CH-1:0] owed;
    logic [NUM_CH-1:0] run;
    int                ctrl;
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) gj_owed[ch] = 0;
      for (int i = 0; i < GJ_HIST; i++) begin
        gj_offer_hist[i] = '0;
        gj_owed_hist[i]  = '0;
        gj_run_hist[i]   = '0;
        gj_pred_hist[i]  = -2;
      end
      gj_job_last = -1;
    end else begin
      // Lane operations of two cycles back against the model's choice for that cycle
      if (gj_score && cycle >= 2) begin
        int seen;
        int expected;
        seen = -1;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (!tk_handed[ch] || cycle < tk_handed_at[ch] + 8) continue;
          for (int lane = 0; lane < L; lane++)
            if (trim_gate[(ch*L+lane)*16+:16] !== gj_prev_gate[(ch*L+lane)*16+:16])
              seen = ch * L + lane;
        end
        expected = gj_pred_hist[(cycle-2)%GJ_HIST];
        if (expected != -2 && seen != expected) begin
          gj_errors++;
          if (seen >= 0)
            fail($sformatf("gate step of ch %0d lane %0d applied in cycle %0d of the job, the model applies %s there (%s)",
                           seen / L, seen % L, cycle - 2,
                           expected < 0 ? "none" : $sformatf("ch %0d lane %0d", expected / L, expected % L),
                           gj_state(seen / L, cycle - 2)));
          else
            fail($sformatf("gate step of ch %0d lane %0d not applied in cycle %0d of the job, its first allowed cycle (%s)",
                           expected / L, expected % L, cycle - 2, gj_state(expected / L, cycle - 2)));
        end
        if (seen >= 0) gj_steps++;
      end
      gj_prev_gate = trim_gate;

      // Offers and owed responses of this cycle
      offer = '0;
      owed  = '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (cmd_req_valid === 1'b1 && int'(cmd_req_ch) == ch) offer[ch] = 1'b1;
        if (gj_owed[ch] > 0) owed[ch] = 1'b1;
      end
      if (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1 && int'(cmd_req_ch) < NUM_CH &&
          tk_rsp_beats(cmd_req_op) > 0)
        gj_owed[int'(cmd_req_ch)]++;
      if (cmd_rsp_valid === 1'b1 && cmd_rsp_last === 1'b1 && int'(cmd_rsp_ch) < NUM_CH &&
          gj_owed[int'(cmd_rsp_ch)] > 0)
        gj_owed[int'(cmd_rsp_ch)]--;

      // The job ends three cycles after the OSC_BASE write of the last channel's correction
      if (dfi_init_complete === 1'b1) gj_job_last = -1;
      else if (dut.eng_drv_trim_wr.valid === 1'b1 && int'(dut.eng_drv_trim_wr.ch) == NUM_CH - 1 &&
               int'(dut.eng_drv_trim_wr.slot) == SLOT_OSC_BASE && tk_handed_mask() == (1 << NUM_CH) - 1)
        gj_job_last = cycle;

      ctrl = tk_reg(REG_CTRL);
      run  = '0;
      for (int ch = 0; ch < NUM_CH; ch++)
        if (tk_handed[ch] && ctrl[2] && fault !== 1'b1 && dfi_init_complete !== 1'b1 &&
            (gj_job_last < 0 || cycle <= gj_job_last + 3))
          run[ch] = 1'b1;
      gj_offer_hist[cycle%GJ_HIST] = offer;
      gj_owed_hist[cycle%GJ_HIST]  = owed;
      gj_run_hist[cycle%GJ_HIST]   = run;
      gj_pred_hist[cycle%GJ_HIST]  = -2;
    end
  end

  // The model's choice for the cycle before the last edge, once the tracking scoreboard has
  // applied the operations of the cycle before that
  always @(negedge clk) begin
    longint at;
    int     pick;
    int     free;
    at = cycle - 2;
    if (rst_n === 1'b1 && gj_score && at >= 1) begin
      pick = mrw_model_track_job_pick(at, int'(gj_run_hist[at%GJ_HIST]),
                                      int'(gj_offer_hist[at%GJ_HIST]),
                                      int'(gj_offer_hist[(at+1)%GJ_HIST]),
                                      int'(gj_owed_hist[(at-1)%GJ_HIST]),
                                      int'(gj_owed_hist[at%GJ_HIST]));
      free = mrw_model_track_job_pick(at, int'(gj_run_hist[at%GJ_HIST]), 0, 0, 0, 0);
      if (free >= 0 && free != pick) gj_held++;
      gj_pred_hist[at%GJ_HIST] = pick;
    end
  end

  always @(negedge clk) begin
    if (gj_keep) begin
      dram_ready_pct = (cmd_req_valid === 1'b1 && cmd_req_op != CMD_OSC_START) ? 100 : 0;
      dram.stall_ready(0);
    end
  end

  initial begin
    rl_watch       = 0;
    rl_hold_on     = 0;
    rl_stop        = -1;
    gj_keep        = 0;
    gj_score       = 0;
    gj_steps       = 0;
    gj_held        = 0;
    gj_errors      = 0;
    gj_job_last    = -1;
    gj_ready_hold  = 0;
    gj_ready_saved = 0;
    for (int ch = 0; ch < NUM_CH; ch++) gj_owed[ch] = 0;
    for (int i = 0; i < GJ_HIST; i++) begin
      gj_offer_hist[i] = '0;
      gj_owed_hist[i]  = '0;
      gj_run_hist[i]   = '0;
      gj_pred_hist[i]  = -2;
    end
  end

  // ---------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------
  task automatic gj_ready_release();
    gj_keep = 0;
    if (gj_ready_hold) dram_ready_pct = gj_ready_saved;
    gj_ready_hold = 0;
  endtask

  // From the re-centre of the last channel, no OSC_START is taken until the test lets it,
  // so the first one of the pass is held on offer from its first cycle
  task automatic gj_hold_first_start(output longint first_offer);
    if (NUM_CH > 1) gj_wait_handed(NUM_CH - 2);
    gj_ready_saved = dram_ready_pct;
    gj_ready_hold  = 1;
    gj_keep        = 1;
    gj_wait_offer(0, CMD_OSC_START, first_offer);
    gj_keep        = 0;
    dram_ready_pct = 0;
  endtask

  // Wait for an offer of op on ch (MRR: of the OSC_LSB entry), seen at a rising edge
  task automatic gj_wait_offer(int ch, logic [3:0] op, output longint at);
    forever begin
      @(posedge clk);
      if (cmd_req_valid === 1'b1 && int'(cmd_req_ch) == ch && cmd_req_op == op &&
          (op != CMD_MRR || cmd_req_mr_addr == mrt_addr[MRT_OSC_LSB])) begin
        at = cycle;
        return;
      end
    end
  endtask

  // With ready held low, the command on offer stays there for hold cycles and is then taken
  // in a cycle with ready high; ready is low again from the cycle after
  task automatic gj_take_after(int hold, output longint taken);
    repeat (hold) @(posedge clk);
    forever begin
      @(negedge clk);
      dram_ready_pct = 100;
      dram.stall_ready(0);
      @(negedge clk);
      dram_ready_pct = 0;
      @(posedge clk);
      if (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1) begin
        taken = cycle;
        return;
      end
    end
  endtask

  // One gate sample on a lane, taken at the next rising edge
  task automatic gj_pulse(int unit, bit late);
    corner_drive_on = 1;
    @(negedge clk);
    corner_gate_late[unit]  = late;
    corner_gate_early[unit] = !late;
    @(negedge clk);
    corner_gate_late[unit]  = 1'b0;
    corner_gate_early[unit] = 1'b0;
  endtask

  task automatic gj_pulses(int unit, bit late, int count);
    corner_drive_on = 1;
    @(negedge clk);
    corner_gate_late[unit]  = late;
    corner_gate_early[unit] = !late;
    repeat (count) @(negedge clk);
    corner_gate_late[unit]  = 1'b0;
    corner_gate_early[unit] = 1'b0;
  endtask

  task automatic gj_wait_handed(int ch);
    while (!tk_handed[ch]) @(posedge clk);
  endtask

  // Lane 0 of ch is brought to a vote of seven after its hand-over and to eight in the cycle
  // after its OSC_START is first offered. The last lane goes the other way on its OSC_LSB read.
  task automatic gj_votes(int ch);
    longint at;
    gj_wait_handed(ch);
    corner_drive_on = 1;
    @(negedge clk);
    corner_gate_late[ch*L]        = 1'b1;
    corner_gate_early[ch*L+L-1]   = L > 1;
    repeat (7) @(negedge clk);
    corner_gate_late[ch*L]        = 1'b0;
    corner_gate_early[ch*L+L-1]   = 1'b0;

    // The read is offered only after the OSC_START, so one process waits for both. Nested
    // processes are avoided because the Verilator build shares this task's argument between
    // the calls forked in gj_hold once such processes read it.
    gj_wait_offer(ch, CMD_OSC_START, at);
    gj_pulse(ch * L, 1);
    $display("[%0d] ch %0d lane 0: eighth late sample, OSC_START offered from cycle %0d", cycle, ch,
             at);
    if (L > 1) begin
      gj_wait_offer(ch, CMD_MRR, at);
      gj_pulse(ch * L + L - 1, 0);
      $display("[%0d] ch %0d lane %0d: eighth early sample, OSC_LSB read offered from cycle %0d",
               cycle, ch, L - 1, at);
    end
  endtask

  // Each OSC_START of the closing pass held on offer for hold cycles, then ready as before
  task automatic gj_hold_starts(int hold, output longint first_offer, output longint taken[NUM_CH]);
    gj_hold_first_start(first_offer);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      longint at;
      at = first_offer;
      if (ch > 0) gj_wait_offer(ch, CMD_OSC_START, at);
      gj_take_after(hold - int'(cycle - at), taken[ch]);
      $display("[%0d] ch %0d: OSC_START offered in cycle %0d, taken in cycle %0d", cycle, ch, at,
               taken[ch]);
    end
    gj_ready_release();
  endtask

  // Training handshake of set point f with the job scoreboard beside it, which is stopped
  // with the handshake or by gj_stop_scoreboard
  task automatic gj_job_start(int f);
    trim_wr_allowed = 1;
    allowed_ops     = 16'h01FF;
    load_default_words(f);
    q_beat.delete();
    q_rec.delete();
    q_wr.delete();
    fork
      sb_job(f);
    join_none
    @(posedge clk);
  endtask

  task automatic gj_stop_scoreboard();
    sb_abort = 1;
    repeat (2) @(posedge clk);
    sb_abort = 0;
  endtask

  task automatic gj_job_finish();
    repeat (4) @(posedge clk);
    gj_stop_scoreboard();
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
    q_beat.delete();
    q_rec.delete();
    trim_wr_allowed = 0;
    allowed_ops     = '0;
  endtask

  // Gate tracking loop off once the handshake is over, and the model's pending steps with it
  task automatic gj_loop_off();
    apb_write(REG_CTRL, 32'h0);
    repeat (4) @(posedge clk);
    mrw_model_track_stop(0, 1);
  endtask

  // ---------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------
  // Gate steps of handed-over channels become pending while their OSC_START is on offer and
  // while their oscillator reads are out; every cycle of the job is compared with the model
  task automatic gj_hold();
    int     pending;
    longint first_offer;
    longint taken[NUM_CH];
    boot_train(1, DR_STEPS);
    apb_write(REG_CTRL, 32'h4);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    gj_score = 1;
    for (int ch = 0; ch < NUM_CH; ch++)
      fork
        automatic int c = ch;
        gj_votes(c);
      join_none
    fork
      gj_hold_starts(24, first_offer, taken);
    join_none
    train_job(0, 1);
    gj_score = 0;
    disable fork;
    gj_ready_release();
    pending = 0;
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int lane = 0; lane < L; lane++)
        if (mrw_model_track_pending(ch, lane, 1) != 0) pending++;
    gj_loop_off();
    check_job(0);
    $display("%0d gate steps during the job, %0d cycles held back by the channel's commands, %0d left pending at its end, %0d mismatches",
             gj_steps, gj_held, pending, gj_errors);
    if (gj_steps < NUM_CH) fail($sformatf("stimulus: %0d gate steps during the job", gj_steps));
    if (gj_held == 0) fail("stimulus: no gate step held back by a command or response");
    if (tk_job_gate_ops != gj_steps)
      fail($sformatf("the tracking scoreboard saw %0d gate steps, the hold check %0d", tk_job_gate_ops,
                     gj_steps));
    check_trim_bus_words("after the job with gate steps", exp_word[0]);
  endtask

  // The OSC_START part of the closing pass stopped by the step limit, once in the wait after
  // both OSC_STARTs and once with the OSC_START of ch 0 on offer
  task automatic gj_limit_case(int f, bit first, int hold, int limit);
    longint      first_offer;
    longint      handed_at;
    longint      taken[NUM_CH];
    longint      lo;
    longint      hi;
    longint      done_at;
    int          count;
    int          ch;
    int          expected;
    logic [31:0] data;
    for (int c = 0; c < NUM_CH; c++) taken[c] = -1;
    gj_job_start(f);
    fork
      begin
        gj_hold_first_start(first_offer);
        handed_at = tk_handed_at[NUM_CH - 1];

        // The tracking scoreboard does not see the stop, whose default load would look like
        // gate steps. GATE_TRACK_EN is 0, so the job has no gate step to score.
        for (int c = 0; c < NUM_CH; c++) tk_handed[c] = 0;
        apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'(limit));
        $display("[%0d] STEP_LIMIT %0d written, first OSC_START offered in cycle %0d", cycle, limit,
                 first_offer);
        for (int c = 0; c < NUM_CH && hold * (c + 1) < limit; c++) begin
          if (c > 0) begin
            longint at;
            gj_wait_offer(c, CMD_OSC_START, at);
          end
          gj_take_after(c == 0 ? hold - int'(cycle - first_offer) : hold, taken[c]);
          $display("[%0d] ch %0d: OSC_START taken", cycle, c);
        end
        if (taken[0] < 0) begin
          repeat (limit + 60 - int'(cycle - first_offer)) @(posedge clk);
          gj_stop_scoreboard();
          gj_take_after(hold - int'(cycle - first_offer), taken[0]);
          $display("[%0d] ch 0: OSC_START taken after the stop", cycle);
        end else begin
          repeat (4) @(posedge clk);
          gj_stop_scoreboard();
        end
        gj_ready_release();
      end
    join_none
    if (first) dfi_first_init(f, $urandom_range(20, 2));
    else begin
      dfi_freq_start(f, $urandom_range(60, 5));
      dfi_freq_end();
    end
    done_at = cycle;
    wait fork;
    gj_check_recovery(f);
    gj_job_finish();

    // The part starts between the hand-over and the first offer, so the stop lies in lo to hi
    lo    = handed_at + limit;
    hi    = first_offer + limit + 2;
    count = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (taken[c] >= lo - 1 && taken[c] <= hi) fail($sformatf("stimulus: ch %0d OSC_START taken in cycle %0d, next to the stop in %0d to %0d",
                                                       c, taken[c], lo, hi));
      if (taken[c] >= 0 && taken[c] < lo - 1) count++;
    end
    ch = mrw_model_job_limit_osc_start(count);
    $display("set point %0d: stop in cycles %0d to %0d after %0d OSC_STARTs, model reports ch %0d, handshake done in cycle %0d",
             f, lo, hi, count, ch, done_at);
    if (done_at >= lo + limit)
      fail($sformatf("handshake done in cycle %0d, after a give-up would have started (%0d)", done_at,
                     lo + limit));

    // Only the reported channel back at its defaults
    for (int c = 0; c < NUM_CH; c++)
      for (int slot = 0; slot < SLOTS; slot++)
        if (slot_defined(slot)) exp_word[f][c][slot] = 16'(mrw_model_job_word(c, slot));
    check_trim_bus_words($sformatf("set point %0d after the step limit", f), exp_word[f]);
    for (int c = 0; c < NUM_CH; c++)
      for (int slot = 0; slot < SLOTS; slot++)
        if (slot_defined(slot))
          apb_expect(active_addr(c, slot), {16'h0, exp_word[f][c][slot]}, 32'hFFFF_FFFF,
                     $sformatf("set point %0d active ch %0d slot %0d after the step limit", f, c, slot));
    expected = mrw_model_job_train_status();
    apb_expect(REG_TRAIN_STATUS, 32'(expected), 32'h0000_77FF, "TRAIN_STATUS after the step limit");
    apb_expect(REG_SP_VALID, 32'h0, 32'(1) << f, "SP_VALID after the step limit");
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.TRAIN_ERR", longint'(data[2]), 1);
    check_eq("IRQ_STATUS.RSP_ERR", longint'(data[6]), 0);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
  endtask

  // The last commands of a stopped job are the recovery MRWs of every channel
  task automatic gj_check_recovery(int f);
    int first;
    if (q_beat.size() < 4 * NUM_CH) begin
      fail($sformatf("set point %0d: %0d commands after the scored ones, fewer than the recovery MRWs",
                     f, q_beat.size()));
      return;
    end
    first = q_beat.size() - 4 * NUM_CH;
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int k = 0; k < 4; k++) begin
        beat_rec_t  beat;
        int         entry;
        logic [7:0] opcode;
        beat = q_beat[first+4*ch+k];
        case (k)
          0: entry = int'(MRT_CBT_EXIT);
          1: entry = int'(MRT_WL_EXIT);
          2: entry = int'(MRT_CA_VREF);
          default: entry = int'(MRT_WR_VREF);
        endcase
        opcode = mrt_opcode[entry];
        if (k == 2) opcode = {opcode[7], dflt[f][KIND_CA_VREF][6:0]};
        if (k == 3) opcode = {opcode[7], dflt[f][KIND_WR_VREF][6:0]};
        if (beat.op != CMD_MRW || int'(beat.ch) != ch || beat.addr != mrt_addr[entry] ||
            beat.opcode != opcode)
          fail($sformatf("set point %0d recovery MRW %0d of ch %0d: op %0d ch %0d addr 0x%02h opcode 0x%02h, expected addr 0x%02h opcode 0x%02h",
                         f, k, ch, beat.op, beat.ch, beat.addr, beat.opcode, mrt_addr[entry], opcode));
      end
    for (int i = 0; i < first; i++)
      if (q_beat[i].op != CMD_OSC_START)
        fail($sformatf("set point %0d: command op %0d ch %0d between the stop and the recovery MRWs",
                       f, q_beat[i].op, q_beat[i].ch));
  endtask

  task automatic gj_limit();
    boot_train(2, DR_STEPS);
    for (int f = 0; f < 2; f++) apb_write(fsp_addr(f, FSP_TRACK_CFG), {16'd512, 16'd2048});
    gj_limit_case(0, 1, 100, 600);
    gj_limit_case(1, 0, 700, 600);
  endtask

  // Eight late samples on ch 0 lane 0 during the closing pass, with GATE_TRACK_EN 0 and then 1
  task automatic gj_disabled_job(int f, bit first, bit enable);
    int ops;
    int gate;
    int offset;
    apb_write(REG_CTRL, enable ? 32'h4 : 32'h0);
    ops = tk_job_gate_ops;
    fork
      begin
        gj_wait_handed(0);
        repeat (2) @(posedge clk);
        gj_pulses(0, 1, 8);
        if (dfi_init_complete === 1'b1 || tk_handed[NUM_CH-1])
          fail("stimulus: the samples did not fall in the re-centres of the closing pass");
        $display("[%0d] eight late samples on ch 0 lane 0 with GATE_TRACK_EN %0d", cycle, enable);
      end
    join_none
    train_job(f, first);
    wait fork;
    gj_loop_off();
    check_job(f);
    gate   = mrw_model_job_word(0, SLOT_GATE);
    offset = mrw_model_job_word(0, SLOT_GATE_OFS);
    $display("set point %0d: ch 0 lane 0 GATE 0x%04h GATE_OFS 0x%04h in the model, %0d gate steps in the job",
             f, gate, offset, tk_job_gate_ops - ops);
    check_eq($sformatf("set point %0d: model GATE_OFS ch 0 lane 0", f), longint'(offset),
             enable ? 1 : 0);
    check_eq($sformatf("set point %0d: gate steps during the job", f), longint'(tk_job_gate_ops - ops),
             enable ? 1 : 0);
    apb_expect(active_addr(0, SLOT_GATE), 32'(gate), 32'hFFFF_FFFF,
               $sformatf("set point %0d: active GATE ch 0 lane 0", f));
    apb_expect(active_addr(0, SLOT_GATE_OFS), 32'(offset), 32'hFFFF_FFFF,
               $sformatf("set point %0d: active GATE_OFS ch 0 lane 0", f));
    apb_expect(shadow_addr(0, f, SLOT_GATE), 32'(gate), 32'hFFFF_FFFF,
               $sformatf("set point %0d: shadow GATE ch 0 lane 0", f));
    apb_expect(shadow_addr(0, f, SLOT_GATE_OFS), 32'(offset), 32'hFFFF_FFFF,
               $sformatf("set point %0d: shadow GATE_OFS ch 0 lane 0", f));
  endtask

  task automatic gj_disabled();
    boot_train(2, DR_STEPS);
    gj_disabled_job(0, 1, 0);
    gj_disabled_job(1, 0, 1);
  endtask

  // ---------------------------------------------------------------------
  // RESTORE STOPPED BY THE STEP LIMIT
  // ---------------------------------------------------------------------
  typedef enum int {
    RL_MRW,       // restore CA_VREF MRW of a channel held past the limit
    RL_SETTLE,    // limit inside the SETTLE wait after the restore MRWs
    RL_RECENTRE,  // first calibration MRW of a channel's re-centre held
    RL_START,     // OSC_START of a channel held
    RL_WAIT,      // limit inside the OSC_RUNTIME wait
    RL_READ       // OSC_LSB read of a channel held
  } rl_case_e;

  localparam int RL_LIMIT = 40_000;  // above every step of these restores
  localparam int RL_SETTLE_LIMIT = 120;  // inside a SETTLE of 255 after fast MRWs
  localparam int RL_RUNTIME = 65_535;  // OSC_RUNTIME of the wait case

  // The specification gives the mirror delay only as a few cycles, and the reported
  // channel's default load at the stop drops a mirror still pending. A changing write of
  // that channel within this many cycles of the stop may therefore be missing from shadow.
  // 16 covers the mirrors of every word of one lane queued on the channel's bank behind a
  // scrub step.
  localparam int RL_MIRROR_WINDOW = 16;

  bit           rl_watch;
  bit           rl_hold_on;  // ready low for the held command, high for every other
  logic   [3:0] rl_hold_op;
  int           rl_hold_ch;
  logic   [7:0] rl_hold_addr;
  longint       rl_stop;  // cycle of the engines' stop, -1 none
  longint       rl_held_taken;
  longint       rl_wr_vref_taken[$];
  longint       rl_start_taken[$];
  int           rl_window_words;  // shadow words checked against more than one value

  function automatic bit rl_is_held();
    return cmd_req_valid === 1'b1 && cmd_req_op == rl_hold_op && int'(cmd_req_ch) == rl_hold_ch &&
        (rl_hold_op == CMD_OSC_START || cmd_req_mr_addr == rl_hold_addr);
  endfunction

  always @(negedge clk) begin
    if (rl_hold_on) begin
      dram_ready_pct = (cmd_req_valid === 1'b1 && !rl_is_held()) ? 100 : 0;
      dram.stall_ready(0);
    end
  end

  always @(posedge clk) begin
    if (rl_watch && rst_n) begin
      if (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1) begin
        if (rl_stop < 0 && cmd_req_op == CMD_MRW && cmd_req_mr_addr == mrt_addr[MRT_WR_VREF])
          rl_wr_vref_taken.push_back(cycle);
        if (rl_stop < 0 && cmd_req_op == CMD_OSC_START) rl_start_taken.push_back(cycle);
        if (rl_is_held() && rl_held_taken < 0) rl_held_taken = cycle;
      end
      if (rl_stop < 0 && dut.eng_dfi_job_done === 1'b1 && dut.eng_dfi_job_status == JOB_TIMEOUT) begin
        rl_stop = cycle;

        // The scoreboard and the tracking scoreboard end at the stop, ahead of the default
        // load and the recovery MRWs
        sb_abort = 1;
        for (int c = 0; c < NUM_CH; c++) tk_handed[c] = 0;
      end
    end
  end

  function automatic int rl_count_before(longint taken[$], longint stop_cycle);
    int count;
    count = 0;
    foreach (taken[i]) if (taken[i] < stop_cycle) count++;
    return count;
  endfunction

  // Restore of set point f, which is valid and not active, stopped in the given part
  task automatic rl_case(int f, rl_case_e part, int hold_ch);
    int          gate_ops;
    int          model_part;
    int          count;
    int          ch;
    int          expected;
    int          recovery_first;
    bit          held;
    logic [31:0] data;
    logic [31:0] sp_valid;
    string       what;
    what = $sformatf("set point %0d, %s of ch %0d", f, part.name(), hold_ch);
    $display("[%0d] restore of %s", cycle, what);

    // Part settings
    apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'(part == RL_SETTLE ? RL_SETTLE_LIMIT : RL_LIMIT));
    apb_write(fsp_addr(f, FSP_TRAIN_CFG), {8'h0, part == RL_SETTLE ? 8'd255 : 8'(cfg_settle[f]),
                                           5'h0, 3'(cfg_passes[f]), 8'(DR_STEPS)});
    apb_write(fsp_addr(f, FSP_TRACK_CFG), {part == RL_WAIT ? 16'(RL_RUNTIME) : 16'd512, 16'd2048});
    apb_read(REG_SP_VALID, sp_valid);
    if (sp_valid[f] !== 1'b1) fail($sformatf("stimulus: %s, SP_VALID 0x%0h", what, sp_valid));

    held = part inside {RL_MRW, RL_RECENTRE, RL_START, RL_READ};
    rl_hold_ch = hold_ch;
    unique case (part)
      RL_MRW: begin
        rl_hold_op   = CMD_MRW;
        rl_hold_addr = mrt_addr[MRT_CA_VREF];
      end
      RL_RECENTRE: begin
        rl_hold_op   = CMD_MRW;
        rl_hold_addr = mrt_addr[MRT_RDQCAL_LO];
      end
      RL_START: begin
        rl_hold_op   = CMD_OSC_START;
        rl_hold_addr = '0;
      end
      default: begin
        rl_hold_op   = CMD_MRR;
        rl_hold_addr = mrt_addr[MRT_OSC_LSB];
      end
    endcase
    if (!held) rl_hold_ch = -1;
    gj_ready_saved = dram_ready_pct;
    if (part == RL_SETTLE) dram_ready_pct = 100;
    rl_hold_on = held;
    rl_stop = -1;
    rl_held_taken = -1;
    rl_wr_vref_taken.delete();
    rl_start_taken.delete();
    rl_watch = 1;

    // Restore with the scoreboard beside it, which the stop ends
    trim_wr_allowed = 1;
    allowed_ops     = 16'h01FF;
    q_beat.delete();
    q_rec.delete();
    q_wr.delete();
    gate_ops = tk_job_gate_ops;
    fork
      sb_job(f, 1);
    join_none
    fork
      begin
        // The held command is let go once the stop has passed
        if (held) begin
          while (rl_stop < 0) @(posedge clk);
          repeat (20) @(posedge clk);
          rl_hold_on = 0;
          dram_ready_pct = 100;
        end
      end
    join_none
    dfi_freq_start(f, $urandom_range(60, 5));
    dfi_freq_end();
    wait fork;
    repeat (4) @(posedge clk);
    sb_abort = 0;
    rl_watch = 0;
    rl_hold_on = 0;
    dram_ready_pct = gj_ready_saved;
    trim_wr_allowed = 0;
    allowed_ops = '0;

    if (rl_stop < 0) begin
      fail($sformatf("%s: the restore ended without a step-limit stop", what));
      return;
    end
    if (held && (rl_held_taken >= 0 && rl_held_taken <= rl_stop))
      fail($sformatf("stimulus: %s, held command taken in cycle %0d, before the stop in %0d", what,
                     rl_held_taken, rl_stop));
    if (held && rl_held_taken < 0)
      fail($sformatf("%s: the command on offer at the stop was never taken", what));
    if (tk_job_gate_ops != gate_ops)
      fail($sformatf("stimulus: %s, %0d gate steps during the restore", what,
                     tk_job_gate_ops - gate_ops));

    // Reported channel by the rule of the part, from the commands taken before t - 1
    unique case (part)
      RL_MRW, RL_SETTLE: begin
        model_part = MRW_LIMIT_RESTORE;
        count = rl_count_before(rl_wr_vref_taken, rl_stop - 1);
        if (rl_count_before(rl_wr_vref_taken, rl_stop + 2) != count)
          fail($sformatf("stimulus: %s, WR_VREF MRW taken next to the stop in %0d", what, rl_stop));
      end
      RL_RECENTRE: begin
        model_part = MRW_LIMIT_RECENTRE;
        count = hold_ch;
      end
      RL_START, RL_WAIT: begin
        model_part = MRW_LIMIT_OSC_START;
        count = rl_count_before(rl_start_taken, rl_stop - 1);
        if (rl_count_before(rl_start_taken, rl_stop + 2) != count)
          fail($sformatf("stimulus: %s, OSC_START taken next to the stop in %0d", what, rl_stop));
      end
      default: begin
        model_part = MRW_LIMIT_READ;
        count = hold_ch;
      end
    endcase
    if (part == RL_SETTLE && count != NUM_CH)
      fail($sformatf("stimulus: %s, %0d WR_VREF MRWs taken before the stop", what, count));
    if (part == RL_WAIT && count != NUM_CH)
      fail($sformatf("stimulus: %s, %0d OSC_STARTs taken before the stop", what, count));
    ch = mrw_model_job_limit(model_part, count);
    $display("[%0d] %s: stop in cycle %0d, count %0d, model reports ch %0d", cycle, what, rl_stop,
             count, ch);

    // Recovery MRWs of every channel after the command left on offer
    recovery_first = held ? 1 : 0;
    if (q_beat.size() != 4 * NUM_CH + recovery_first) begin
      fail($sformatf("%s: %0d commands after the stop, expected %0d", what, q_beat.size(),
                     4 * NUM_CH + recovery_first));
    end else begin
      if (held && (q_beat[0].op != rl_hold_op || int'(q_beat[0].ch) != hold_ch))
        fail($sformatf("%s: first command after the stop is op %0d ch %0d, not the held one", what,
                       q_beat[0].op, q_beat[0].ch));
      for (int c = 0; c < NUM_CH; c++)
        for (int k = 0; k < 4; k++) begin
          beat_rec_t  beat;
          int         entry;
          logic [7:0] opcode;
          beat = q_beat[recovery_first+4*c+k];
          case (k)
            0: entry = int'(MRT_CBT_EXIT);
            1: entry = int'(MRT_WL_EXIT);
            2: entry = int'(MRT_CA_VREF);
            default: entry = int'(MRT_WR_VREF);
          endcase
          opcode = mrt_opcode[entry];
          if (k == 2) opcode = {opcode[7], dflt[f][KIND_CA_VREF][6:0]};
          if (k == 3) opcode = {opcode[7], dflt[f][KIND_WR_VREF][6:0]};
          if (beat.op != CMD_MRW || int'(beat.ch) != c || beat.addr != mrt_addr[entry] ||
              beat.opcode != opcode)
            fail($sformatf("%s: recovery MRW %0d of ch %0d is op %0d ch %0d addr 0x%02h opcode 0x%02h, expected addr 0x%02h opcode 0x%02h",
                           what, k, c, beat.op, beat.ch, beat.addr, beat.opcode, mrt_addr[entry],
                           opcode));
        end
    end
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
    q_beat.delete();
    q_rec.delete();

    // Words, status and interrupts against the model
    for (int c = 0; c < NUM_CH; c++)
      for (int slot = 0; slot < SLOTS; slot++)
        if (slot_defined(slot)) exp_word[f][c][slot] = 16'(mrw_model_job_word(c, slot));
    check_trim_bus_words($sformatf("%s, after the stop", what), exp_word[f]);
    begin
      longint last_at;
      last_at = -1;
      foreach (sb_changes[i]) if (sb_changes[i].ch == ch) last_at = sb_changes[i].cycle;
      $display("[%0d] %s: %0d word changes before the stop, last of ch %0d in cycle %0d", cycle,
               what, sb_changes.size(), ch, last_at);
    end
    foreach (sb_changes[i])
      if (sb_changes[i].cycle > rl_stop)
        fail($sformatf("%s: training write to ch %0d slot %0d in cycle %0d, after the stop in %0d",
                       what, sb_changes[i].ch, sb_changes[i].slot, sb_changes[i].cycle, rl_stop));
    for (int c = 0; c < NUM_CH; c++)
      for (int slot = 0; slot < SLOTS; slot++)
        if (slot_defined(slot)) begin
          logic [15:0] settled;
          logic [15:0] late[$];
          apb_expect(active_addr(c, slot), {16'h0, exp_word[f][c][slot]}, 32'hFFFF_FFFF,
                     $sformatf("%s: active ch %0d slot %0d", what, c, slot));

          // Shadow word from the model's changing writes before the stop
          settled = exp_shadow[f][c][slot];
          late.delete();
          foreach (sb_changes[i])
            if (sb_changes[i].ch == c && sb_changes[i].slot == slot &&
                sb_changes[i].cycle <= rl_stop) begin
              if (c == ch && sb_changes[i].cycle >= rl_stop - RL_MIRROR_WINDOW)
                late.push_back(sb_changes[i].word);
              else settled = sb_changes[i].word;
            end
          if (late.size() == 0) begin
            apb_expect(shadow_addr(c, f, slot), {16'h0, settled}, 32'hFFFF_FFFF,
                       $sformatf("%s: shadow ch %0d slot %0d", what, c, slot));
          end else begin
            // Mirrors drain in order, so the load may have dropped any tail of them
            bit    found;
            string values;
            rl_window_words++;
            apb_read(shadow_addr(c, f, slot), data);
            found  = data[15:0] == settled;
            values = $sformatf("0x%04h", settled);
            foreach (late[i]) begin
              if (data[15:0] == late[i]) found = 1;
              values = {values, $sformatf(" 0x%04h", late[i])};
            end
            if (!found)
              fail($sformatf("%s: shadow ch %0d slot %0d is 0x%04h, expected one of %s", what, c,
                             slot, data[15:0], values));
          end
        end
    expected = mrw_model_job_train_status();
    apb_expect(REG_TRAIN_STATUS, 32'(expected), 32'h0000_77FF, $sformatf("%s: TRAIN_STATUS", what));
    apb_expect(REG_SP_VALID, sp_valid & ~32'(mrw_model_job_sp_valid_clear()), 32'(1) << f,
               $sformatf("%s: SP_VALID", what));
    apb_read(REG_IRQ_STATUS, data);
    check_eq($sformatf("%s: IRQ_STATUS TRAIN_DONE and TRAIN_ERR", what), longint'(data[2:1]),
             longint'(mrw_model_job_irq() >> 1));
    check_eq($sformatf("%s: IRQ_STATUS.RSP_ERR", what), longint'(data[6]), 0);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    for (int c = 0; c < NUM_CH; c++) begin
      if (dram.ca_vref[c] != int'(dflt[f][KIND_CA_VREF][6:0]) ||
          dram.wr_vref[c] != int'(dflt[f][KIND_WR_VREF][6:0]))
        fail($sformatf("%s: ch %0d DRAM CA Vref %0d and write Vref %0d after the recovery", what,
                       c, dram.ca_vref[c], dram.wr_vref[c]));
    end

    // Settings back, and f retrained in place, which needs its SP_VALID clear
    apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'd200000);
    apb_write(fsp_addr(f, FSP_TRACK_CFG), {16'd512, 16'd2048});
    apb_write(fsp_addr(f, FSP_TRAIN_CFG), {8'h0, 8'(cfg_settle[f]), 5'h0, 3'(cfg_passes[f]),
                                           8'(DR_STEPS)});
    train_job(f, 0);
    check_job(f);
  endtask

  task automatic rl_all();
    int active;
    boot_train(2, DR_STEPS);
    for (int f = 0; f < 2; f++) apb_write(fsp_addr(f, FSP_TRACK_CFG), {16'd512, 16'd2048});
    train_job(0, 1);
    check_job(0);
    train_job(1, 0);
    check_job(1);
    active = 1;
    rl_window_words = 0;
    for (int p = 0; p < 6; p++) begin
      rl_case(1 - active, rl_case_e'(p), $urandom_range(NUM_CH - 1));
      active = 1 - active;
    end
    $display("restore_limit: %0d shadow words written within %0d cycles of the stop", rl_window_words,
             RL_MIRROR_WINDOW);
  endtask

  // ---------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------
  task automatic gate_job_tests(input string name, output bit ran);
    ran = name inside {"gate_job_hold", "train_limit_osc_wait", "gate_job_disabled",
                       "restore_limit"};
    if (!ran) return;
    if (name == "restore_limit") begin
      corner_running = 1;
      rl_all();
      return;
    end

    // The stimulus times itself from the re-centre of a channel other than the last
    if (NUM_CH < 2) begin
      fail($sformatf("%s needs NUM_CH 2 or more", name));
      return;
    end
    corner_running = 1;
    case (name)
      "gate_job_hold":        gj_hold();
      "train_limit_osc_wait": gj_limit();
      "gate_job_disabled":    gj_disabled();
      default:                fail($sformatf("unknown gate job test %s", name));
    endcase
  endtask
