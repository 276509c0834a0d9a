  // ---------------------------------------------------------------------
  // RESTORE OF A TRACKED SET POINT
  // ---------------------------------------------------------------------
  // Set point 0 is trained with the oscillator step alone, tracked under write DQ drift
  // until its lanes carry a write offset, left for set point 1 and restored. The device
  // has one write DQ centre and one gate window for every lane, and the default words of
  // both set points sit there, so the words of set point 0 start at the true centres.
  localparam int RT_F = 0;
  localparam int RT_G = 1;
  localparam int RT_STEPS = 'h80;
  localparam int RT_PHASES = 3;  // 0 unchecked, 1 set point 0 trained, 2 restored

  // Write DQ error against the device model's centre, sampled while set point 0 is active
  bit     rt_on;
  int     rt_phase;
  bit     rt_first;
  int     rt_worst        [RT_PHASES];
  int     rt_at_complete  [RT_PHASES];
  int     rt_low          [RT_PHASES];  // most negative error at dfi_init_complete
  int     rt_high         [RT_PHASES];  // most positive error at dfi_init_complete
  string  rt_where        [RT_PHASES];
  longint rt_worst_cycle  [RT_PHASES];
  longint rt_complete_at  [RT_PHASES];
  longint rt_over_until   [RT_PHASES];  // last cycle with an error above 3 taps
  logic [NUM_LANES*128-1:0] rt_prev_wr;
  int     rt_prev_drift;

  // Every phyupd request is acknowledged within 8 cycles
  bit     rt_grant_on;
  int     rt_grant_wait   [NUM_CH];

  // Words of the active set point at dfi_init_complete and 3 cycles later
  logic [NUM_LANES*128-1:0] rt_job_wr;
  logic [ NUM_LANES*16-1:0] rt_job_gate;
  longint rt_job_complete;

  always @(negedge clk) begin
    if (rt_grant_on) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (dfi_phyupd_req[ch] !== 1'b1) begin
          upd_grant[ch]     = 1'b0;
          rt_grant_wait[ch] = $urandom_range(7);
        end else if (rt_grant_wait[ch] > 0) begin
          rt_grant_wait[ch]--;
        end else begin
          upd_grant[ch] = 1'b1;
        end
      end
    end
  end

  // Both window ends are the centre -+ its half width, so their mean is exact
  function automatic int rt_centre(int ch, int unit);
    int lo;
    int hi;
    void'(dram.unit_window(5, ch, unit, dram.wr_vref[ch], lo, hi));
    return (lo + hi) / 2;
  endfunction

  function automatic void rt_measure();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int unit = 0; unit < 8 * L; unit++) begin
        int error;
        int size;
        error = linear_of(trim_wr_dq[(ch*8*L+unit)*16+:16]) - rt_centre(ch, unit);
        size  = (error < 0) ? -error : error;
        if (rt_first) begin
          if (size > 3)
            $display("ch %0d DQ %0d at dfi_init_complete: write DQ %0d, true centre %0d", ch,
                     unit, linear_of(trim_wr_dq[(ch*8*L+unit)*16+:16]), rt_centre(ch, unit));
          if (size > rt_at_complete[rt_phase]) rt_at_complete[rt_phase] = size;
          if (error < rt_low[rt_phase]) rt_low[rt_phase] = error;
          if (error > rt_high[rt_phase]) rt_high[rt_phase] = error;
        end
        if (size > 3) rt_over_until[rt_phase] = cycle;
        if (size > rt_worst[rt_phase]) begin
          rt_worst[rt_phase]       = size;
          rt_worst_cycle[rt_phase] = cycle;
          rt_where[rt_phase]       = $sformatf("ch %0d DQ %0d", ch, unit);
        end
      end
    end
    rt_prev_wr    = trim_wr_dq;
    rt_prev_drift = dram.wr_drift();
  endfunction

  always @(posedge clk) begin
    if (rt_on && rst_n && rt_phase != 0 && dfi_init_complete === 1'b1) begin
      if (rt_first) rt_complete_at[rt_phase] = cycle;
      if (rt_first || trim_wr_dq !== rt_prev_wr || dram.wr_drift() != rt_prev_drift) rt_measure();
      rt_first = 0;
    end
  end

  initial begin
    rt_on       = 0;
    rt_phase    = 0;
    rt_first    = 0;
    rt_grant_on = 0;
    for (int p = 0; p < RT_PHASES; p++) begin
      rt_worst[p]       = 0;
      rt_at_complete[p] = 0;
      rt_low[p]         = 1 << 30;
      rt_high[p]        = -(1 << 30);
      rt_where[p]       = "";
      rt_worst_cycle[p] = 0;
      rt_complete_at[p] = 0;
      rt_over_until[p]  = -1;
    end
  end

  // ---------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------
  // One handshake to f with the job scoreboard beside it, the residual monitor in phase
  // from dfi_init_complete on. Tracking runs up to the start, and a tracking command on
  // offer then stays on offer until it is taken. The scoreboard starts once the port has
  // been idle for four cycles, so that command and its record are not taken for the job's.
  task automatic rt_job(int f, bit first, bit restore, int phase);
    int hold;
    int held;
    int idle;
    bit prev_valid;
    trim_wr_allowed = 1;
    hold = $urandom_range(60, 5);
    if (first) begin
      q_beat.delete();
      q_rec.delete();
      q_wr.delete();
      fork
        sb_job(f, restore);
      join_none
      @(posedge clk);
      rt_phase = phase;
      rt_first = 1;
      dfi_first_init(f, hold);
    end else begin
      if (dfi_init_complete !== 1'b1) fail("handshake started without dfi_init_complete");
      freq_hs            = 1;
      drv_dfi_frequency  = 5'(f);
      drv_dfi_init_start = 1'b1;
      @(posedge clk);
      drv_dfi_frequency = 5'($urandom);
      rt_phase          = 0;
      @(posedge clk);
      if (dfi_init_complete !== 1'b0) fail("dfi_init_complete not dropped in the cycle after start");

      // A lane operation of the start cycle reaches the bus two cycles later
      repeat (2) @(posedge clk);
      snapshot_trims();
      prev_valid = cmd_req_valid === 1'b1;
      held       = 0;
      idle       = 0;
      while (held < hold || idle < 4) begin
        @(posedge clk);
        held++;
        if (cmd_req_valid === 1'b1 && !prev_valid)
          fail($sformatf("command op %0d first offered while dfi_init_start was high", cmd_req_op));
        prev_valid = cmd_req_valid === 1'b1;
        idle       = prev_valid ? 0 : idle + 1;
        if (!trims_unchanged()) fail("trim bus changed before dfi_init_start fell");
        if (dut.eng_drv_trim_wr.valid === 1'b1) fail("training write before dfi_init_start fell");
        if (dfi_init_complete !== 1'b0) fail("dfi_init_complete high during the frequency change");
        if (held > 5000) begin
          fail("a command stayed on offer for 5,000 cycles of the handshake");
          break;
        end
      end
      q_beat.delete();
      q_rec.delete();
      q_wr.delete();
      q_cmd.delete();
      q_gate.delete();
      fork
        sb_job(f, restore);
      join_none
      drv_dfi_init_start = 1'b0;
      rt_phase           = phase;
      rt_first           = 1;
      wait_complete();
    end
    rt_job_complete = cycle;
    repeat (3) @(posedge clk);
    rt_job_wr   = trim_wr_dq;
    rt_job_gate = trim_gate;
    freq_hs     = 0;
  endtask

  // The job's events all seen, the words at dfi_init_complete against the model, and the
  // offset and baseline words read before tracking can move them
  task automatic rt_after_job(int f, string what);
    int          waited;
    logic [31:0] data;
    waited = 0;
    while (!sb_done && !sb_failed && waited < 8) begin
      @(posedge clk);
      waited++;
    end
    if (!sb_done && !sb_failed)
      fail($sformatf("%s: the job ended before the expected sequence, after %0d events", what,
                     sb_events));
    sb_abort = 1;
    @(posedge clk);
    sb_abort = 0;
    trim_wr_allowed = 0;
    if (sb_done && q_wr.size() != 0) fail($sformatf("%s: %0d extra training writes", what, q_wr.size()));
    foreach (q_beat[i])
      if (sb_done && q_beat[i].cycle < rt_job_complete)
        fail($sformatf("%s: extra command op %0d ch %0d before dfi_init_complete", what,
                       q_beat[i].op, q_beat[i].ch));

    // After a difference the model stops at that event, so its words are not the job's end
    if (!sb_done)
      $display("%s: the job scoreboard stopped at event %0d, words not compared with the model",
               what, sb_events);
    for (int ch = 0; ch < NUM_CH && sb_done; ch++) begin
      for (int unit = 0; unit < 8 * L; unit++) begin
        int slot;
        slot = (unit / 8) * SLOTS_PER_LANE + SLOT_WR_DQ0 + unit % 8;
        if (rt_job_wr[(ch*8*L+unit)*16+:16] !== 16'(mrw_model_job_word(ch, slot)))
          fail($sformatf("%s: ch %0d DQ %0d write DQ 0x%04h at dfi_init_complete, model 0x%04h",
                         what, ch, unit, rt_job_wr[(ch*8*L+unit)*16+:16],
                         mrw_model_job_word(ch, slot)));
      end
      for (int lane = 0; lane < L; lane++)
        if (rt_job_gate[(ch*L+lane)*16+:16] !== 16'(mrw_model_job_word(ch, lane * SLOTS_PER_LANE + SLOT_GATE)))
          fail($sformatf("%s: ch %0d lane %0d gate 0x%04h at dfi_init_complete, model 0x%04h", what,
                         ch, lane, rt_job_gate[(ch*L+lane)*16+:16],
                         mrw_model_job_word(ch, lane * SLOTS_PER_LANE + SLOT_GATE)));
    end

    // A write step moves WR_OFS with its WR_DQ words, so unmoved words mean unmoved offsets
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int lane = 0; lane < L; lane++) begin
        int slot;
        slot = lane * SLOTS_PER_LANE + SLOT_WR_OFS;
        apb_read(active_addr(ch, slot), data);
        if (sb_done)
          check_eq($sformatf("%s: ch %0d lane %0d WR_OFS", what, ch, lane), longint'(data[15:0]),
                   longint'(mrw_model_job_word(ch, slot)));
        else
          $display("%s: ch %0d lane %0d WR_OFS %0d", what, ch, lane, $signed(data[15:0]));
      end
      apb_read(active_addr(ch, SLOT_OSC_BASE), data);
      if (sb_done)
        check_eq($sformatf("%s: ch %0d OSC_BASE", what, ch), longint'(data[15:0]),
                 longint'(mrw_model_job_word(ch, SLOT_OSC_BASE)));
    end
    if (trim_wr_dq !== rt_job_wr)
      fail($sformatf("%s: stimulus: a write step landed before the offset words were read", what));
    apb_expect(REG_SP_VALID, 32'(1) << f, 32'(1) << f, $sformatf("%s: SP_VALID", what));
    $display("%s: dfi_init_complete in cycle %0d, %0d events matched", what, rt_job_complete,
             sb_events);
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
    q_beat.delete();
    q_rec.delete();
  endtask

  // ---------------------------------------------------------------------
  // SHADOW OF THE TRACKED SET POINT
  // ---------------------------------------------------------------------
  // Set point f's shadow as the restore will load it. Every lane's write DQ words sit at
  // their trained values plus its WR_OFS, its gate at the trained value plus the change of
  // GATE_OFS, and every other word at its trained value.
  task automatic rt_read_shadow(int f, logic [15:0] trained[NUM_CH][SLOTS]);
    logic [31:0] data;
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++)
        if (slot_defined(slot)) begin
          apb_read(shadow_addr(ch, f, slot), data);
          exp_shadow[f][ch][slot] = data[15:0];
        end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int lane = 0; lane < L; lane++) begin
        int base;
        int offset;
        int gate_offset;
        base        = lane * SLOTS_PER_LANE;
        offset      = int'($signed(exp_shadow[f][ch][base+SLOT_WR_OFS]));
        gate_offset = int'($signed(exp_shadow[f][ch][base+SLOT_GATE_OFS])) -
            int'($signed(trained[ch][base+SLOT_GATE_OFS]));
        $display("set point %0d left with ch %0d lane %0d WR_OFS %0d, gate moved %0d by tracking",
                 f, ch, lane, offset, gate_offset);
        if (offset == 0)
          fail($sformatf("stimulus: ch %0d lane %0d left with WR_OFS 0, the case is not reached", ch,
                         lane));
        for (int b = 0; b < 8; b++)
          check_eq($sformatf("set point %0d shadow ch %0d lane %0d bit %0d: WR_DQ less WR_OFS", f,
                             ch, lane, b),
                   longint'(linear_of(exp_shadow[f][ch][base+SLOT_WR_DQ0+b])) - longint'(offset),
                   longint'(linear_of(trained[ch][base+SLOT_WR_DQ0+b])));
        check_eq($sformatf("set point %0d shadow ch %0d lane %0d: GATE less the GATE_OFS change",
                           f, ch, lane),
                 longint'(linear_of(exp_shadow[f][ch][base+SLOT_GATE])) - longint'(gate_offset),
                 longint'(linear_of(trained[ch][base+SLOT_GATE])));
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        int offset;
        if (!slot_defined(slot)) continue;
        offset = slot % SLOTS_PER_LANE;
        if ((offset >= SLOT_WR_DQ0 && offset < SLOT_WR_DQ0 + 8) || offset == SLOT_WR_OFS ||
            offset == SLOT_GATE || offset == SLOT_GATE_OFS)
          continue;
        check_eq($sformatf("set point %0d shadow ch %0d slot %0d after tracking", f, ch, slot),
                 longint'(exp_shadow[f][ch][slot]), longint'(trained[ch][slot]));
      end
    end
  endtask

  // Each lane's write DQ words and WR_OFS of f's shadow moved together by a step of its own,
  // so the lanes of a channel carry offsets of different sizes and still agree with their
  // words, as after a window cut between lanes. The drift model has one drift for all lanes.
  task automatic rt_skew_lanes(int f);
    int step[L];
    bit differ;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      do begin
        differ = 0;
        for (int lane = 0; lane < L; lane++) begin
          int offset;
          offset     = int'($signed(exp_shadow[f][ch][lane*SLOTS_PER_LANE+SLOT_WR_OFS]));
          step[lane] = (offset > 0) ? int'($urandom_range(offset + 4)) - offset : int'($urandom_range(8)) - 4;
          if (step[lane] != step[0]) differ = 1;
        end
      end while (!differ);
      for (int lane = 0; lane < L; lane++) begin
        int base;
        base = lane * SLOTS_PER_LANE;
        if (step[lane] == 0) continue;
        for (int b = 0; b < 8; b++) begin
          int position;
          position = linear_of(exp_shadow[f][ch][base+SLOT_WR_DQ0+b]) + step[lane];
          exp_shadow[f][ch][base+SLOT_WR_DQ0+b] = {8'(position / T), 8'(position % T)};
          apb_write(shadow_addr(ch, f, base + SLOT_WR_DQ0 + b),
                    {16'h0, exp_shadow[f][ch][base+SLOT_WR_DQ0+b]});
        end
        exp_shadow[f][ch][base+SLOT_WR_OFS] =
            16'(int'($signed(exp_shadow[f][ch][base+SLOT_WR_OFS])) + step[lane]);
        apb_write(shadow_addr(ch, f, base + SLOT_WR_OFS), {16'h0, exp_shadow[f][ch][base+SLOT_WR_OFS]});
        $display("set point %0d shadow ch %0d lane %0d moved %0d: WR_OFS %0d", f, ch, lane,
                 step[lane], $signed(exp_shadow[f][ch][base+SLOT_WR_OFS]));
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++)
        if (slot_defined(slot))
          apb_expect(shadow_addr(ch, f, slot), {16'h0, exp_shadow[f][ch][slot]}, 32'hFFFF_FFFF,
                     $sformatf("set point %0d shadow ch %0d slot %0d after the lane steps", f, ch,
                               slot));
  endtask

  // ---------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------
  // Under a write DQ drift of 1 tap per 20,000 cycles with both loops on: set point 0
  // trained and tracked for 110,000 cycles, set point 1 trained and used for 40,000, then
  // set point 0 restored. From dfi_init_complete on, while set point 0 is active, every
  // write DQ bit stays within 3 taps of the device model's centre.
  task automatic rt_restore_tracked();
    int          track_cycles;
    int          away_cycles;
    int          run_cycles;
    int          skew;
    int          centre;
    int          gate_lo;
    int          gate_hi;
    int          gate_mid;
    longint      osc_k;
    logic [15:0] trained    [NUM_CH][SLOTS];
    logic [31:0] data;
    string       phase_name [RT_PHASES];
    string       job_name   [3];
    phase_name   = '{"", "after training", "after the restore"};
    job_name     = '{"training of set point 0", "training of set point 1", "restore of set point 0"};
    track_cycles = 110_000;
    away_cycles  = 40_000;
    run_cycles   = 30_000;
    skew         = 0;
    void'($value$plusargs("TRACK_RUN=%d", track_cycles));
    void'($value$plusargs("AWAY=%d", away_cycles));
    void'($value$plusargs("RUN=%d", run_cycles));
    void'($value$plusargs("LANE_SKEW=%d", skew));
    if (skew != 0 && L < 2) begin
      fail("LANE_SKEW needs LANES_PER_CH 2 or more");
      return;
    end
    boot_train(2, RT_STEPS);

    // One write DQ centre and one gate window for the whole device, at the defaults
    centre   = dram.wr_c[0][0];
    gate_lo  = dram.g_lo[0][0];
    gate_hi  = dram.g_hi[0][0];
    gate_mid = (gate_lo + gate_hi) / 2;
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int lane = 0; lane < L; lane++) begin
        dram.g_lo[ch][lane] = gate_lo;
        dram.g_hi[ch][lane] = gate_hi;
        for (int b = 0; b < 8; b++) dram.wr_c[ch][lane*8+b] = centre;
      end
    geometry_to_model();

    // K puts the count near 13,000 on ch 0
    osc_k = longint'(13_000) * dram.dqs2dq_taps(0);
    if (osc_k > 64'h00FF_FFFF) osc_k = 64'h00FF_FFFF;
    dram.osc_k = osc_k;
    for (int f = 0; f < 2; f++) begin
      dflt[f][KIND_WR_DQ] = {8'(centre / T), 8'(centre % T)};
      dflt[f][KIND_GATE]  = {8'(gate_mid / T), 8'(gate_mid % T)};
      apb_write(dflt_addr(f, int'(KIND_WR_DQ)), {16'h0, dflt[f][KIND_WR_DQ]});
      apb_write(dflt_addr(f, int'(KIND_GATE)), {16'h0, dflt[f][KIND_GATE]});
      apb_write(fsp_addr(f, FSP_OSC_K), 32'(osc_k));
      apb_write(16'(32'(REG_FSP2_BASE) + 32'h10 * f + 32'hC), 32'h0400_7FFF);
    end
    $display("write DQ centre %0d, gate window [%0d, %0d], OSC_K %0d, write DQS-to-DQ delay %0d taps and count %0d on ch 0",
             centre, gate_lo, gate_hi, osc_k, dram.dqs2dq_taps(0), dram.oscillator_count(0));

    // Both loops on from before the first dfi_init_start, the drift from it
    for (int ch = 0; ch < NUM_CH; ch++) rt_grant_wait[ch] = 0;
    upd_grant            = '0;
    upd_grant_on         = 1;
    rt_grant_on          = 1;
    dram.gate_monitor_on = 1;
    tr_gate_monitor      = 1;
    ctrl_track_en        = 1;
    allowed_ops          = 16'h01FF;
    apb_write(REG_CTRL, 32'h6);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    rt_on = 1;
    dram.start_drift(20_000, 0);

    // Set point 0 trained and tracked, set point 1 trained and used, set point 0 restored.
    // The handshakes share one call site each, as the simulator used for line coverage
    // inlines a task at every call.
    for (int step = 0; step < 3; step++) begin
      int f;
      f = (step == 1) ? RT_G : RT_F;
      if (step == 2) $display("restore of set point 0 at drift %0d taps", dram.wr_drift());
      rt_job(f, step == 0, step == 2, (step == 0) ? 1 : (step == 2) ? 2 : 0);
      rt_after_job(f, job_name[step]);
      case (step)
        0: begin
          for (int ch = 0; ch < NUM_CH; ch++)
            for (int slot = 0; slot < SLOTS; slot++)
              trained[ch][slot] = slot_defined(slot) ? 16'(mrw_model_job_word(ch, slot)) : 16'h0;
          while (cycle < rt_job_complete + longint'(track_cycles)) @(posedge clk);
          for (int ch = 0; ch < NUM_CH; ch++)
            for (int lane = 0; lane < L; lane++) begin
              apb_read(active_addr(ch, lane * SLOTS_PER_LANE + SLOT_WR_OFS), data);
              $display("ch %0d lane %0d: WR_OFS %0d after %0d cycles of tracking, drift %0d taps",
                       ch, lane, $signed(data[15:0]), track_cycles, dram.wr_drift());
              if (data[15:0] == 16'h0)
                fail($sformatf("stimulus: ch %0d lane %0d: tracking applied no write offset", ch,
                               lane));
            end
        end
        1: begin
          rt_read_shadow(RT_F, trained);
          if (skew != 0) rt_skew_lanes(RT_F);
          while (cycle < rt_job_complete + longint'(away_cycles)) @(posedge clk);
        end
        default: while (cycle < rt_job_complete + longint'(run_cycles)) @(posedge clk);
      endcase
    end
    rt_on = 0;

    apb_read(REG_IRQ_STATUS, data);
    if (data[8]) fail("oscillator count rejected, with the window at 0x7FFF");
    if (data[7]) fail("a delta saturated a word");
    if (data[4]) fail("phyupd request timed out with a controller that grants within 8 cycles");
    for (int p = 1; p < RT_PHASES; p++) begin
      $display("write DQ error %s: %0d taps at dfi_init_complete (from %0d to %0d), worst %0d taps (%s, %0d cycles after dfi_init_complete)",
               phase_name[p], rt_at_complete[p], rt_low[p], rt_high[p], rt_worst[p], rt_where[p],
               rt_worst_cycle[p] - rt_complete_at[p]);
      if (rt_complete_at[p] == 0) fail($sformatf("no write DQ word sampled %s", phase_name[p]));
      if (rt_worst[p] > 3)
        fail($sformatf("write DQ error %s: %0d taps, above 3 until %0d cycles after dfi_init_complete",
                       phase_name[p], rt_worst[p], rt_over_until[p] - rt_complete_at[p]));
    end

    apb_write(REG_CTRL, 32'h0);
    tr_gate_monitor      = 0;
    dram.gate_monitor_on = 0;
    phy_gate_early       = '0;
    phy_gate_late        = '0;
    repeat (200) @(posedge clk);
    rt_grant_on   = 0;
    upd_grant_on  = 0;
    ctrl_track_en = 0;
    allowed_ops   = '0;
  endtask

  // ---------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------
  event rt_go;
  event rt_test_done;

  initial begin
    forever begin
      @(rt_go);
      rt_restore_tracked();
      ->rt_test_done;
    end
  end

  task automatic restore_tests(input string name, output bit ran);
    ran = name == "restore_tracked";
    if (!ran) return;
    ->rt_go;
    @(rt_test_done);
  endtask
