  // ---------------------------------------------------------------------
  // DEVICE-MODEL PLUMBING
  // ---------------------------------------------------------------------
  typedef struct {
    longint      cycle;
    logic [1:0]  ch;
    logic [3:0]  op;
    logic [31:0] pass;
    logic [7:0]  answer;
  } rec_t;

  typedef struct {
    longint            cycle;
    longint            offer_cycle;
    logic [1:0]        ch;
    logic [3:0]        op;
    logic [7:0]        addr;
    logic [7:0]        opcode;
    logic              last;
    logic [BEAT_W-1:0] data;
  } beat_rec_t;

  rec_t      q_rec             [$];
  beat_rec_t q_beat            [$];
  longint    beat_offer_cycle;
  bit        beat_offer_pending;

  assign dram_mrt_addr = mrt_addr;

  // The device model's gate monitor drives the PHY gate samples while a test asks for it
  bit tr_gate_monitor;

  always @(negedge clk) begin
    if (tr_gate_monitor) begin
      phy_gate_early <= dram.monitor_early;
      phy_gate_late  <= dram.monitor_late;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_offer_pending <= 1'b0;
    end else begin
      if (dram_rec_valid === 1'b1)
        q_rec.push_back('{cycle: cycle, ch: dram_rec_ch, op: dram_rec_op, pass: dram_rec_pass,
                          answer: dram_rec_byte});
      if (cmd_req_valid === 1'b1 && !beat_offer_pending) begin
        beat_offer_cycle   <= cycle;
        beat_offer_pending <= 1'b1;
      end
      if (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1) begin
        beat_offer_pending <= 1'b0;
        q_beat.push_back('{cycle: cycle, offer_cycle: beat_offer_pending ? beat_offer_cycle : cycle,
                           ch: cmd_req_ch, op: cmd_req_op, addr: cmd_req_mr_addr,
                           opcode: cmd_req_mr_opcode, last: cmd_req_last, data: cmd_req_data});
      end
    end
  end

  // ---------------------------------------------------------------------
  // CHANNEL GEOMETRY TO THE MODEL
  // ---------------------------------------------------------------------
  localparam int GEO_CA_C = 0;
  localparam int GEO_CA_H0 = 1;
  localparam int GEO_CA_VOPT = 2;
  localparam int GEO_CA_SLOPE = 3;
  localparam int GEO_WL_E = 4;
  localparam int GEO_G_LO = 5;
  localparam int GEO_G_HI = 6;
  localparam int GEO_RD_C = 7;
  localparam int GEO_RD_H0 = 8;
  localparam int GEO_RD_VOPT = 9;
  localparam int GEO_RD_SLOPE = 10;
  localparam int GEO_WR_C = 11;
  localparam int GEO_WR_H0 = 12;
  localparam int GEO_WR_VOPT = 13;
  localparam int GEO_WR_SLOPE = 14;
  localparam int GEO_JITTER = 15;
  localparam int GEO_TDQS2DQ = 16;

  // The gate windows of the device model come from the testbench ports, so they are
  // copied from the drawn geometry before the set points are configured
  function automatic void geometry_to_model();
    mrw_model_chan_reset();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      mrw_model_chan_set(ch, GEO_CA_C, 0, dram.ca_c[ch]);
      mrw_model_chan_set(ch, GEO_CA_H0, 0, dram.ca_h0[ch]);
      mrw_model_chan_set(ch, GEO_CA_VOPT, 0, dram.ca_vopt[ch]);
      mrw_model_chan_set(ch, GEO_CA_SLOPE, 0, dram.ca_slope[ch]);
      for (int lane = 0; lane < L; lane++) begin
        win_lo[ch*L+lane]   = dram.g_lo[ch][lane];
        win_hi[ch*L+lane]   = dram.g_hi[ch][lane];
        win_none[ch*L+lane] = 0;
        mrw_model_chan_set(ch, GEO_WL_E, lane, dram.wl_e[ch][lane]);
        mrw_model_chan_set(ch, GEO_G_LO, lane, dram.g_lo[ch][lane]);
        mrw_model_chan_set(ch, GEO_G_HI, lane, dram.g_hi[ch][lane]);
        mrw_model_chan_set(ch, GEO_RD_VOPT, lane, dram.rd_vopt[ch][lane]);
        mrw_model_chan_set(ch, GEO_RD_SLOPE, lane, dram.rd_slope[ch][lane]);
      end
      for (int unit = 0; unit < 8 * L; unit++) begin
        mrw_model_chan_set(ch, GEO_RD_C, unit, dram.rd_c[ch][unit]);
        mrw_model_chan_set(ch, GEO_RD_H0, unit, dram.rd_h0[ch][unit]);
        mrw_model_chan_set(ch, GEO_WR_C, unit, dram.wr_c[ch][unit]);
        mrw_model_chan_set(ch, GEO_WR_H0, unit, dram.wr_h0[ch][unit]);
      end
      mrw_model_chan_set(ch, GEO_WR_VOPT, 0, dram.wr_vopt[ch]);
      mrw_model_chan_set(ch, GEO_WR_SLOPE, 0, dram.wr_slope[ch]);
      mrw_model_chan_set(ch, GEO_JITTER, 0, dram.jitter[ch]);
      mrw_model_chan_set(ch, GEO_TDQS2DQ, 0, dram.tdqs2dq[ch]);
      $display("channel %0d seed %0d: CA %0d+-%0d vopt %0d, jitter %0d, tDQS2DQ %0d", ch,
               dram.channel_seed[ch], dram.ca_c[ch], dram.ca_h0[ch], dram.ca_vopt[ch],
               dram.jitter[ch], dram.tdqs2dq[ch]);
    end
  endfunction

  // ---------------------------------------------------------------------
  // JOB SCOREBOARD
  // ---------------------------------------------------------------------
  localparam int EV_END = 0;
  localparam int EV_TRIM = 1;
  localparam int EV_CMD = 2;
  localparam int EV_RESULT = 3;
  localparam int EV_STEP = 4;
  localparam int EV_HANDOVER = 5;

  int  sb_step_err;
  int  sb_events;
  bit  sb_failed;
  int  tr_step_en      [NUM_FSP];
  int  tr_pattern      [NUM_FSP];
  int  tr_coarse_step  [NUM_FSP];
  longint tr_job_cycles;

  task automatic pop_beat(output beat_rec_t rec, output bit ok);
    ok = 0;
    while (q_beat.size() == 0) begin
      if (sb_abort) return;
      @(posedge clk);
    end
    rec = q_beat.pop_front();
    ok  = 1;
  endtask

  task automatic pop_rec(output rec_t rec, output bit ok);
    ok = 0;
    while (q_rec.size() == 0) begin
      if (sb_abort) return;
      @(posedge clk);
    end
    rec = q_rec.pop_front();
    ok  = 1;
  endtask

  function automatic string event_text(int kind, int ev[8]);
    case (kind)
      EV_TRIM:
      return $sformatf("trim write mode %0d ch %0d slot %0d data 0x%04h (step %0d)", ev[2], ev[0],
                       ev[3], ev[4], ev[1]);
      EV_CMD:
      return $sformatf("command op %0d ch %0d addr 0x%02h opcode 0x%02h last %0d (step %0d pass %0d)",
                       ev[2], ev[0], ev[3], ev[4], ev[5], ev[1], ev[7]);
      default:
      return $sformatf("event %0d ch %0d step %0d kind %0d", kind, ev[0], ev[1], ev[2]);
    endcase
  endfunction

  // Every training trim write and command of one job in order against the model, with
  // the device model's recorded results handed to the model as it asks for them
  task automatic sb_job(int f, bit restore = 0);
    int        words      [512];
    int        ev         [8];
    int        data       [8];
    int        kind;
    longint    last_at;
    bit        ok;
    wr_rec_t   wr;
    beat_rec_t beat;
    rec_t      rec;
    sb_done     = 0;
    sb_failed   = 0;
    sb_events   = 0;
    sb_step_err = 0;
    last_at     = 0;
    if (restore) begin
      for (int i = 0; i < 512; i++) words[i] = 0;
      for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++) words[128*ch+slot] = int'(exp_shadow[f][ch][slot]);
      mrw_model_restore_begin_regs(f, words);
      sb_changes.delete();
    end else begin
      mrw_model_job_begin_regs(f);
    end
    tk_job_begin();
    forever begin
      kind = mrw_model_job_next(ev, data);
      if (kind == EV_END) begin
        sb_step_err = ev[4] & 8'hFF;
        tk_job_end(last_at);
        break;
      end
      case (kind)
        EV_TRIM: begin
          pop_wr(wr, ok);
          if (!ok) return;
          if (int'(wr.wr.ch) != ev[0] || int'(wr.wr.mode) != ev[2] || int'(wr.wr.slot) != ev[3] ||
              int'(wr.wr.data) != ev[4]) begin
            fail($sformatf(
                 "f %0d event %0d: trim write mode %0d ch %0d slot %0d data 0x%04h, model expects %s",
                 f, sb_events, wr.wr.mode, wr.wr.ch, wr.wr.slot, wr.wr.data, event_text(kind, ev)));
            sb_failed = 1;
            return;
          end
          if (ev[6] > 0 && wr.cycle - last_at < longint'(ev[6]))
            fail($sformatf("f %0d event %0d: trim write %0d cycles after the previous event, at least %0d",
                           f, sb_events, wr.cycle - last_at, ev[6]));
          last_at = wr.cycle;

          // Words of the channel this write changed, kept for the shadow check of a stopped restore
          if (restore)
            for (int slot = 0; slot < SLOTS; slot++) begin
              int now;
              now = mrw_model_job_word(ev[0], slot);
              if (slot_defined(slot) && now != words[128*ev[0]+slot]) begin
                sb_changes.push_back('{cycle: wr.cycle, ch: ev[0], slot: slot, word: 16'(now)});
                words[128*ev[0]+slot] = now;
              end
            end
        end

        EV_CMD: begin
          logic [BEAT_W-1:0] expected_data;
          pop_beat(beat, ok);
          if (!ok) return;
          for (int w = 0; w < BEAT_W / 32; w++) expected_data[w*32+:32] = 32'(data[w]);
          if (int'(beat.ch) != ev[0] || int'(beat.op) != ev[2] || int'(beat.addr) != ev[3] ||
              int'(beat.opcode) != ev[4] || int'(beat.last) != ev[5] ||
              beat.data !== expected_data) begin
            fail($sformatf(
                 "f %0d event %0d: command op %0d ch %0d addr 0x%02h opcode 0x%02h last %0d%s, model expects %s",
                 f, sb_events, beat.op, beat.ch, beat.addr, beat.opcode, beat.last,
                 (beat.data !== expected_data) ? " (data differs)" : "", event_text(kind, ev)));
            sb_failed = 1;
            return;
          end
          if (ev[6] > 0 && beat.offer_cycle - last_at < longint'(ev[6]))
            fail($sformatf("f %0d event %0d: command offered %0d cycles after the previous event, at least %0d",
                           f, sb_events, beat.offer_cycle - last_at, ev[6]));
          last_at = beat.cycle;
        end

        EV_RESULT: begin
          pop_rec(rec, ok);
          if (!ok) return;
          if (int'(rec.ch) != ev[0]) begin
            fail($sformatf("f %0d event %0d: recorded result of ch %0d op %0d, model asks for ch %0d",
                           f, sb_events, rec.ch, rec.op, ev[0]));
            sb_failed = 1;
            return;
          end
          if (ev[2] == 1) mrw_model_job_result(int'(rec.answer));
          else mrw_model_job_result(int'(rec.pass));
        end

        EV_STEP: begin
          if (ev[4] != 0) $display("f %0d ch %0d step %0d: error", f, ev[0], ev[1]);
        end

        // Gate tracking of the channel from the cycle after its last re-centred word
        EV_HANDOVER: tk_handover(ev[0], last_at);

        default: begin
          fail($sformatf("model returned event type %0d", kind));
          sb_failed = 1;
          return;
        end
      endcase
      sb_events++;
    end
    sb_done = 1;
  endtask

  // ---------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------
  function automatic int pick_pattern();
    int choice;
    if ($value$plusargs("PATTERN=%d", choice)) return choice;
    return $urandom_range(2);
  endfunction

  // MIN_RUN at TAPS_PER_UI 256 is half the coarse step, as in the scan settings of the
  // specification (16 at S 32), which keeps it at twice the device's jitter or more at
  // every rate. Other builds draw it from 1 to min(S, 8) to vary the search.
  function automatic int pick_min_run(int coarse);
    int min_run;
    if (T == 256) min_run = (coarse / 2 > 0) ? coarse / 2 : 1;
    else min_run = $urandom_range((coarse < 8) ? coarse : 8, 1);
    void'($value$plusargs("MIN_RUN=%d", min_run));
    return min_run;
  endfunction

  // Scan settings that cover every drawn eye, gate range over every window
  task automatic setup_train(int f, int step_en);
    int lo_min;
    int hi_max;
    int start;
    int points;
    int coarse;
    lo_min = 1 << 30;
    hi_max = 0;
    for (int unit = 0; unit < NUM_LANES; unit++) begin
      if (win_lo[unit] < lo_min) lo_min = win_lo[unit];
      if (win_hi[unit] > hi_max) hi_max = win_hi[unit];
    end
    start              = $urandom_range(lo_min - 1 > 2 * T - 1 ? 2 * T - 1 : lo_min - 1);
    points             = (hi_max + T - start) / T + 1 + $urandom_range(2);
    coarse             = (T / 8 > 0) ? T / 8 : 1;
    void'($value$plusargs("COARSE_STEP=%d", coarse));
    tr_step_en[f]      = step_en;
    tr_pattern[f]      = pick_pattern();
    tr_coarse_step[f]  = coarse;
    cfg_passes[f]      = pick_passes(f);
    cfg_settle[f]      = $urandom_range(16, 2);
    cfg_min_run[f]     = pick_min_run(coarse);
    cfg_gate_start[f]  = {8'(start / T), 8'(start % T)};
    cfg_gate_points[f] = points;
    apb_write(fsp_addr(f, FSP_TRAIN_CFG), {8'h0, 8'(cfg_settle[f]), 5'h0, 3'(cfg_passes[f]),
                                            8'(step_en)});
    apb_write(fsp_addr(f, FSP_EYE_CFG), {16'h0, 8'(cfg_min_run[f]), 8'(coarse)});
    apb_write(fsp_addr(f, FSP_GATE_CFG), {8'h0, 8'(points), cfg_gate_start[f]});
    // A 2D step at TAPS_PER_UI 256 with P = 7 runs past the reset STEP_LIMIT of 200,000
    // cycles, so the limit is raised as firmware would for these settings
    if (T == 256) apb_write(fsp_addr(f, FSP_STEP_LIMIT), 32'd2_000_000);
    if ((step_en & 8'h7B) != 0)
      apb_write(16'(32'(REG_FSP2_BASE) + 32'h10 * f), {14'h0, 2'(tr_pattern[f]), 8'h0, 8'd32});
    for (int kind = 0; kind < NUM_KINDS; kind++) dflt[f][kind] = KIND_RESET_VALUE[kind];
    dflt[f][KIND_RD_VREF] = 16'd52;
    dflt[f][KIND_WR_VREF] = 16'd36;
    apb_write(dflt_addr(f, int'(KIND_RD_VREF)), {16'h0, dflt[f][KIND_RD_VREF]});
    apb_write(dflt_addr(f, int'(KIND_WR_VREF)), {16'h0, dflt[f][KIND_WR_VREF]});
    $display(
        "set point %0d: steps 0x%02h passes %0d settle %0d S %0d F %0d pattern %0d gate 0x%04h x %0d",
        f, step_en, cfg_passes[f], cfg_settle[f], coarse, cfg_min_run[f], tr_pattern[f],
        cfg_gate_start[f], points);
  endtask

  task automatic boot_train(int num_sets, int step_en);
    dram_ready_pct  = $urandom_range(95, 40);
    dram_jitter_pct = $urandom_range(20);
    void'($value$plusargs("READY_PCT=%d", dram_ready_pct));
    void'($value$plusargs("JITTER_PCT=%d", dram_jitter_pct));
    $display("cmd_req_ready %0d%%, gate edge jitter %0d%%", dram_ready_pct, dram_jitter_pct);
    reset_dut($urandom_range(6, 3));
    wait_init_done();
    init_expectations();
    load_mr_table();
    geometry_to_model();
    for (int f = 0; f < num_sets; f++) setup_train(f, step_en);
    apb_write(REG_IRQ_ENABLE, 32'h7F);
  endtask

  // ---------------------------------------------------------------------
  // JOB AND END-OF-JOB CHECKS
  // ---------------------------------------------------------------------
  // One training handshake with the scoreboard beside it. The DFI cycle count runs from
  // the rise of dfi_init_start to the rise of dfi_init_complete.
  task automatic train_job(int f, bit first);
    longint start_cycle;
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
    // The controller's start is seen at the next rising edge
    start_cycle = cycle + 1;
    if (first) begin
      dfi_first_init(f, $urandom_range(20, 2));
    end else begin
      dfi_freq_start(f, $urandom_range(60, 5));
      dfi_freq_end();
    end
    tr_job_cycles = cycle - start_cycle;
    $display("set point %0d: job of %0d DFI cycles, %0d events matched", f, tr_job_cycles,
             sb_events);
    repeat (4) @(posedge clk);
    if (!sb_done && !sb_failed)
      fail($sformatf("set point %0d: the job ended before the expected sequence, after %0d events",
                     f, sb_events));
    sb_abort = 1;
    @(posedge clk);
    sb_abort = 0;
    if (sb_done && q_wr.size() != 0) fail($sformatf("%0d extra training writes", q_wr.size()));
    if (sb_done && q_beat.size() != 0) fail($sformatf("%0d extra commands", q_beat.size()));
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
    q_beat.delete();
    q_rec.delete();
    trim_wr_allowed = 0;
    allowed_ops     = '0;
  endtask

  // Every word, SP_VALID and TRAIN_STATUS after training set point f
  task automatic check_job(int f);
    logic [31:0] irq_status;
    int          step_err;
    step_err = mrw_model_job_step_err() & 8'hFF;
    if (step_err != sb_step_err)
      fail($sformatf("model step errors 0x%02h at the end event, 0x%02h after", sb_step_err, step_err));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!slot_defined(slot)) continue;
        exp_word[f][ch][slot]   = 16'(mrw_model_job_word(ch, slot));
        exp_shadow[f][ch][slot] = exp_word[f][ch][slot];
      end
    end
    exp_step_err[f] = step_err;
    check_trim_bus_words($sformatf("after training set point %0d", f), exp_word[f]);
    check_windows(f);
    apb_expect(REG_SP_VALID, 32'(1) << f, 32'(1) << f, "SP_VALID");
    apb_expect(REG_TRAIN_STATUS, (32'(f) << 12) | 32'(step_err), 32'h0000_71FF, "TRAIN_STATUS");
    apb_read(REG_IRQ_STATUS, irq_status);
    check_eq("IRQ_STATUS", longint'(irq_status & 32'h7), (step_err != 0) ? 6 : 2);
    apb_write(REG_IRQ_STATUS, 32'h7F);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (tr_step_en[f][6] && dram.wr_vref[ch] != int'(exp_word[f][ch][SLOT_WR_VREF][6:0]))
        fail($sformatf("ch %0d: DRAM write Vref %0d after training, WR_VREF word %0d", ch,
                       dram.wr_vref[ch], exp_word[f][ch][SLOT_WR_VREF][6:0]));
    end
  endtask

  // ---------------------------------------------------------------------
  // CENTRING
  // ---------------------------------------------------------------------
  function automatic int linear_of(logic [15:0] word);
    return int'(word[15:8]) * T + int'(word[7:0]);
  endfunction

  // The RTL's trained words, read through the active window, against the true centres
  // of the C routine. A channel is a hit when every trained word is within 2 taps.
  task automatic check_centring(int f);
    real         centre[32];
    real         err;
    real         worst;
    int          mask;
    int          vref;
    string       where;
    logic [31:0] data;
    logic [15:0] word   [SLOTS];
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        word[slot] = 16'h0;
        if (slot_defined(slot)) begin
          apb_read(active_addr(ch, slot), data);
          word[slot] = data[15:0];
        end
      end
      worst = 0.0;
      where = "";
      if (tr_step_en[f][0]) begin
        vref = int'(word[SLOT_CA_VREF][6:0]);
        mask = mrw_model_true_centers(ch, 0, vref, centre);
        err  = real'(linear_of(word[SLOT_CA_DLY])) - centre[0];
        if (err < 0) err = -err;
        if (err > worst) begin
          worst = err;
          where = "CA";
        end
      end
      for (int lane = 0; lane < L; lane++) begin
        int base;
        base = lane * SLOTS_PER_LANE;
        if (tr_step_en[f][1]) begin
          mask = mrw_model_true_centers(ch, 1, 0, centre);
          err  = real'(linear_of(word[base+SLOT_WL_DQS])) - centre[lane];
          if (err < 0) err = -err;
          if (err > worst) begin
            worst = err;
            where = $sformatf("WL lane %0d", lane);
          end
        end
        if (tr_step_en[f][2]) begin
          mask = mrw_model_true_centers(ch, 2, 0, centre);
          err  = real'(linear_of(word[base+SLOT_GATE])) - centre[lane];
          if (err < 0) err = -err;
          if (err > worst) begin
            worst = err;
            where = $sformatf("gate lane %0d", lane);
          end
        end
        if (tr_step_en[f][3] || tr_step_en[f][4]) begin
          vref = int'(word[base+SLOT_RD_VREF][6:0]);
          mask = mrw_model_true_centers(ch, 3, vref, centre);
          for (int bit_index = 0; bit_index < 8; bit_index++) begin
            err = real'(linear_of(word[base+SLOT_RD_DQ0+bit_index])) - centre[lane*8+bit_index];
            if (err < 0) err = -err;
            if (err > worst) begin
              worst = err;
              where = $sformatf("read DQ %0d", lane * 8 + bit_index);
            end
          end
        end
        if (tr_step_en[f][5] || tr_step_en[f][6]) begin
          vref = int'(word[SLOT_WR_VREF][6:0]);
          mask = mrw_model_true_centers(ch, 5, vref, centre);
          for (int bit_index = 0; bit_index < 8; bit_index++) begin
            err = real'(linear_of(word[base+SLOT_WR_DQ0+bit_index])) - centre[lane*8+bit_index];
            if (err < 0) err = -err;
            if (err > worst) begin
              worst = err;
              where = $sformatf("write DQ %0d", lane * 8 + bit_index);
            end
          end
        end
      end
      $display("centring: channel seed %0d %s worst %.1f taps%s", dram.channel_seed[ch],
               (worst <= 2.0) ? "hit" : "miss", worst, (worst > 0.0) ? {" at ", where} : "");
    end
  endtask

  // ---------------------------------------------------------------------
  // GEOMETRY CORNERS
  // ---------------------------------------------------------------------
  // Every eye centre on a UI boundary, a tap or two either side, so every window spans it
  function automatic void geometry_straddle();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      dram.ca_c[ch] = 2 * T + $urandom_range(4) - 2;
      for (int lane = 0; lane < L; lane++) begin
        int width;
        width = dram.g_hi[ch][lane] - dram.g_lo[ch][lane];
        dram.g_lo[ch][lane] = 3 * T - width / 2 + $urandom_range(4) - 2;
        dram.g_hi[ch][lane] = dram.g_lo[ch][lane] + width;
      end
      for (int unit = 0; unit < 8 * L; unit++) begin
        dram.rd_c[ch][unit] = (1 + $urandom_range(1)) * T + $urandom_range(4) - 2;
        dram.wr_c[ch][unit] = (1 + $urandom_range(1)) * T + $urandom_range(4) - 2;
      end
    end
  endfunction

  // Read and write eyes of 2H + 1 taps below the coarse step S, one alignment per DQ
  // against the coarse grid, at a Vref equal to the default so H(v) = H0, without jitter
  function automatic void geometry_narrow(int coarse);
    int h0;
    h0 = (coarse - 2) / 2;
    if (h0 < 1) h0 = 1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      dram.jitter[ch]  = 0;
      dram.wr_vopt[ch] = dram.wr_vref[ch];
      for (int lane = 0; lane < L; lane++) begin
        dram.rd_vopt[ch][lane] = 52;
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          int unit;
          unit = lane * 8 + bit_index;
          dram.rd_h0[ch][unit] = h0;
          dram.wr_h0[ch][unit] = h0;
          dram.rd_c[ch][unit]  = 2 * T + ((lane * 8 + bit_index + ch) % coarse);
          dram.wr_c[ch][unit]  = T + T / 2 + ((lane * 8 + bit_index + 3 * ch) % coarse);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------
  task automatic test_train_steps(int step_en, bit centring);
    boot_train(1, step_en);
    train_job(0, 1);
    check_job(0);
    if (centring) check_centring(0);
  endtask

  // Initial training of one set point against the cycle budget of the requirements
  task automatic test_train_time();
    longint limit;
    limit = 600_000;
    boot_train(1, 8'hFF);
    train_job(0, 1);
    check_job(0);
    $display("training time: %0d DFI cycles from dfi_init_start to dfi_init_complete, limit %0d",
             tr_job_cycles, limit);
    if (tr_job_cycles > limit)
      fail($sformatf("training took %0d DFI cycles, above %0d", tr_job_cycles, limit));
  endtask

  // Full training whose centres feed the centring statistic. CENTRING_SEED sets the seed
  // of channel 0 and the others follow it.
  task automatic test_train_centring(int step_en);
    int unsigned base;
    if ($value$plusargs("CENTRING_SEED=%d", base))
      for (int ch = 0; ch < NUM_CH; ch++) dram.set_channel_seed(ch, base + ch);
    boot_train(1, step_en);
    train_job(0, 1);
    check_job(0);
    check_centring(0);
  endtask

  // Write leveling of seeded channels: the trained WL word of every lane must lie on the
  // clock period of the true 0-to-1 edge, that is less than one UI from it, because the
  // feedback repeats every two UI and a word a period off still agrees with the model.
  task automatic test_train_wl_period(int step_en);
    int unsigned base;
    real         edge_taps [32];
    int          mask;
    int          err;
    logic [31:0] data;
    if ($value$plusargs("CENTRING_SEED=%d", base))
      for (int ch = 0; ch < NUM_CH; ch++) dram.set_channel_seed(ch, base + ch);
    boot_train(1, step_en | 8'h02);
    train_job(0, 1);
    check_job(0);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      mask = mrw_model_true_centers(ch, 1, 0, edge_taps);
      for (int lane = 0; lane < L; lane++) begin
        apb_read(active_addr(ch, lane * SLOTS_PER_LANE + SLOT_WL_DQS), data);
        err = linear_of(data[15:0]) - int'(edge_taps[lane]);
        $display("write leveling: channel seed %0d lane %0d word 0x%04h, true edge %0d, error %0d taps",
                 dram.channel_seed[ch], lane, data[15:0], int'(edge_taps[lane]), err);
        if (!mask[lane] || err >= T || err <= -T)
          fail($sformatf("ch %0d lane %0d: WL word 0x%04h is %0d taps from the true edge %0d, not on its clock period",
                         ch, lane, data[15:0], err, int'(edge_taps[lane])));
      end
    end
  endtask

  task automatic test_train_corner(int kind);
    int steps;
    boot_train(0, 0);
    case (kind)
      0: begin
        geometry_straddle();
        if (!$value$plusargs("STEPS=%h", steps)) steps = 8'hFF;
      end
      1: begin
        geometry_narrow((T / 8 > 0) ? T / 8 : 1);
        steps = 8'h28;
      end
      default: begin
        int unit;
        unit = $urandom_range(8 * L - 1);
        dram.rd_h0[0][unit] = 0;
        dram.wr_h0[0][(unit + 3) % (8 * L)] = 0;
        $display("ch 0: no read eye on DQ %0d, no write eye on DQ %0d", unit, (unit + 3) % (8 * L));
        steps = 8'h7F;
      end
    endcase
    geometry_to_model();
    setup_train(0, steps);
    train_job(0, 1);
    check_job(0);
    check_centring(0);
    if (kind == 2 && (exp_step_err[0] & 8'h68) == 0)
      fail("no step error for a DQ without an eye");
  endtask

  // The command port stalls past STEP_LIMIT after a few commands. The step that stops is
  // the one of the first command left on offer. That is channel 0 for every step but the
  // OSC step alone, whose first channel has only three commands.
  task automatic test_train_stall(int step_en);
    int          limit;
    int          taken;
    int          stuck_ch;
    logic [31:0] status;
    boot_train(1, step_en);
    limit = $urandom_range(6000, 3000);
    apb_write(fsp_addr(0, FSP_STEP_LIMIT), 32'(limit));
    taken = $urandom_range(12, 4);
    trim_wr_allowed = 1;
    allowed_ops     = 16'h01FF;
    stuck_ch        = -1;
    q_beat.delete();
    fork
      begin
        while (q_beat.size() < taken) @(posedge clk);
        $display("command port stalled for %0d cycles after %0d commands", limit + 1500, taken);
        dram.stall_ready(limit + 1500);
        // Sampled between edges, where the offer and ready belong to the same cycle
        do @(negedge clk); while (!(cmd_req_valid === 1'b1 && cmd_req_ready === 1'b0));
        stuck_ch = int'(cmd_req_ch);
        $display("[%0d] ch %0d: op %0d left on offer by the stall", cycle, stuck_ch, cmd_req_op);
      end
    join_none
    dfi_first_init(0, $urandom_range(20, 2));
    disable fork;
    trim_wr_allowed = 0;
    allowed_ops     = '0;

    // The last commands are the recovery MRWs of every channel
    if (q_beat.size() < 4 * NUM_CH) begin
      fail($sformatf("%0d commands, fewer than the recovery MRWs", q_beat.size()));
    end else begin
      int first;
      first = q_beat.size() - 4 * NUM_CH;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int k = 0; k < 4; k++) begin
          beat_rec_t beat;
          int entry;
          logic [7:0] opcode;
          beat = q_beat[first+4*ch+k];
          case (k)
            0: entry = int'(MRT_CBT_EXIT);
            1: entry = int'(MRT_WL_EXIT);
            2: entry = int'(MRT_CA_VREF);
            default: entry = int'(MRT_WR_VREF);
          endcase
          opcode = mrt_opcode[entry];
          if (k == 2) opcode = {opcode[7], dflt[0][KIND_CA_VREF][6:0]};
          if (k == 3) opcode = {opcode[7], dflt[0][KIND_WR_VREF][6:0]};
          if (beat.op != CMD_MRW || int'(beat.ch) != ch || beat.addr != mrt_addr[entry] ||
              beat.opcode != opcode)
            fail($sformatf("recovery MRW %0d of ch %0d: op %0d ch %0d addr 0x%02h opcode 0x%02h, expected addr 0x%02h opcode 0x%02h",
                           k, ch, beat.op, beat.ch, beat.addr, beat.opcode, mrt_addr[entry], opcode));
        end
      end
    end
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
    q_beat.delete();
    q_rec.delete();

    // Channel 0 back at its defaults and the later channels never trained, the set point
    // not trained, the time-out reported
    load_default_words(0);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_on_bus(slot) && bus_word(ch, slot) !== bus_value(exp_word[0][ch][slot], slot))
          fail($sformatf("ch %0d slot %0d after the time-out: 0x%04h, default 0x%04h", ch, slot,
                         bus_word(ch, slot), exp_word[0][ch][slot]));
      end
    end
    apb_expect(REG_SP_VALID, 32'h0, 32'h1, "SP_VALID after the time-out");
    if (stuck_ch < 0) fail("no command left on offer by the stall");
    apb_expect(REG_TRAIN_STATUS, 32'h100 | (32'(stuck_ch) << 9), 32'h0000_7700,
               "TRAIN_STATUS after the time-out");
    apb_expect(REG_IRQ_STATUS, 32'h6, 32'h6, "IRQ_STATUS after the time-out");
    apb_read(REG_STATUS, status);
    check_eq("STATUS.FAULT", longint'(status[1]), 0);
  endtask

  // Switch to an untrained set point after another was trained and, with +TRACK=1,
  // tracked under drift, with a step disabled (DR-02). Set point 0 keeps its shadow
  // words, apart from the kinds tracking moves when it runs.
  task automatic test_train_switch(int step_en);
    int skip;
    int track;
    skip  = $urandom_range(6);
    track = 0;
    void'($value$plusargs("SKIP=%d", skip));
    void'($value$plusargs("TRACK=%d", track));
    boot_train(2, step_en);
    setup_train(1, step_en & ~(1 << skip));
    train_job(0, 1);
    check_job(0);
    if (track != 0) begin
      ctrl_track_en = 1;
      allowed_ops   = (16'(1) << CMD_OSC_START) | (16'(1) << CMD_MRR);
      apb_write(REG_CTRL, 32'h2);
      dram.start_drift(2000, 0);
      $display("tracking set point 0 under a drift of 1 tap per 2000 cycles");
      repeat (30_000) @(posedge clk);
      $display("write DQS-to-DQ drift %0d taps before the switch", dram.wr_drift());

      // Tracking stops before the switch so the end-of-job reads see still words
      apb_write(REG_CTRL, 32'h0);
      repeat (200) @(posedge clk);
      begin
        logic [31:0] data;
        bit          moved;
        moved = 0;
        for (int ch = 0; ch < NUM_CH; ch++)
        for (int lane = 0; lane < L; lane++) begin
          apb_read(active_addr(ch, lane * SLOTS_PER_LANE + SLOT_WR_OFS), data);
          $display("ch %0d lane %0d: write DQ offset %0d taps", ch, lane, $signed(data[15:0]));
          if (data[15:0] != 16'h0) moved = 1;
        end
        if (!moved) fail("tracking moved no write DQ offset before the switch");
      end
      ctrl_track_en = 0;
      allowed_ops   = '0;
    end else begin
      repeat ($urandom_range(2000, 200)) @(posedge clk);
    end
    $display("switch to set point 1 with step %0d disabled", skip);
    train_job(1, 0);
    check_job(1);
    for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) begin
      trim_kind_e kind;
      kind = slot_kind(SLOT_W'(slot));
      if (!slot_defined(slot)) continue;
      if (track != 0 && kind inside {KIND_WR_DQ, KIND_WR_OFS, KIND_GATE, KIND_GATE_OFS}) continue;
      apb_expect(shadow_addr(ch, 0, slot), {16'h0, exp_shadow[0][ch][slot]}, 32'hFFFF_FFFF,
                 $sformatf("set point 0 shadow ch %0d slot %0d after the switch", ch, slot));
    end
    apb_expect(REG_SP_VALID, 32'h3, 32'h3, "SP_VALID after both trainings");
  endtask

  // Switches among four trained set points, each restore against the model's stream and
  // the DRAM's Vrefs (DR-03). With +DRIFT=1 the delays drift while the set points wait,
  // so the closing pass of every restore has to move the gate and write DQ words.
  task automatic test_train_restore(int step_en);
    int sets;
    int current;
    int drift;
    sets  = (NUM_FSP < 4) ? NUM_FSP : 4;
    drift = 0;
    void'($value$plusargs("DRIFT=%d", drift));
    boot_train(sets, step_en);
    for (int f = 0; f < sets; f++) begin
      if (drift != 0) apb_write(16'(32'(REG_FSP2_BASE) + 32'h10 * f + 32'hC), 32'h0400_1000);
      train_job(f, f == 0);
      check_job(f);
    end
    if (drift != 0) dram.start_drift(20_000, 20_000);
    current = sets - 1;
    for (int k = 0; k < 6; k++) begin
      int f;
      do f = $urandom_range(sets - 1); while (f == current);
      current = f;
      if (drift != 0) begin
        repeat ($urandom_range(100_000, 60_000)) @(posedge clk);
        $display("drift %0d taps before restoring set point %0d", dram.wr_drift(), f);
      end
      trim_wr_allowed = 1;
      allowed_ops     = 16'h01FF;
      q_beat.delete();
      q_rec.delete();
      q_wr.delete();
      fork
        sb_job(f, 1);
      join_none
      dfi_freq_start(f, $urandom_range(60, 5));
      dfi_freq_end();
      repeat (4) @(posedge clk);
      if (!sb_done && !sb_failed)
        fail($sformatf("restore of set point %0d ended before the expected sequence, after %0d events",
                       f, sb_events));
      sb_abort = 1;
      @(posedge clk);
      sb_abort = 0;
      if (sb_done && q_wr.size() != 0) fail($sformatf("restore: %0d extra trim writes", q_wr.size()));
      if (sb_done && q_beat.size() != 0) fail($sformatf("restore: %0d extra commands", q_beat.size()));
      trim_wr_allowed = 0;
      allowed_ops     = '0;

      // The DRAM holds the set point's Vrefs, and every word is the model's
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (dram.ca_vref[ch] != int'(exp_shadow[f][ch][SLOT_CA_VREF][6:0]))
          fail($sformatf("set point %0d ch %0d: DRAM CA Vref %0d, word %0d", f, ch,
                         dram.ca_vref[ch], exp_shadow[f][ch][SLOT_CA_VREF][6:0]));
        if (dram.wr_vref[ch] != int'(exp_shadow[f][ch][SLOT_WR_VREF][6:0]))
          fail($sformatf("set point %0d ch %0d: DRAM write Vref %0d, word %0d", f, ch,
                         dram.wr_vref[ch], exp_shadow[f][ch][SLOT_WR_VREF][6:0]));
        for (int slot = 0; slot < SLOTS; slot++)
        if (slot_defined(slot)) exp_word[f][ch][slot] = 16'(mrw_model_job_word(ch, slot));
      end
      check_trim_bus_words($sformatf("after restoring set point %0d", f), exp_word[f]);
      for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++)
      if (slot_defined(slot))
        apb_expect(active_addr(ch, slot), {16'h0, exp_word[f][ch][slot]}, 32'hFFFF_FFFF,
                   $sformatf("restored set point %0d active ch %0d slot %0d", f, ch, slot));
      for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++) exp_shadow[f][ch][slot] = exp_word[f][ch][slot];
      q_wr.delete();
      q_cmd.delete();
      q_gate.delete();
      q_beat.delete();
      q_rec.delete();
      $display("restore of set point %0d checked", f);
    end
  endtask

  // Tracking alone under a drift of the write DQS-to-DQ delay and of the read gate that
  // starts when training ends: every write DQ word's and gate word's move since training
  // against the device model's drift, sampled every 4,096 cycles. Training misses and
  // drift during training are left out, so a tracking fault shows here on its own.
  task automatic test_drift_follow(int step_en);
    int     drift_cycles;
    int     run_cycles;
    int     trained [NUM_CH][8*L];
    int     gate    [NUM_CH][L];
    int     worst;
    int     worst_gate;
    string  where;
    longint osc_k;
    longint shortest;
    int     rate;
    drift_cycles = 20_000;
    run_cycles   = 200_000;
    void'($value$plusargs("DRIFT_CYCLES=%d", drift_cycles));
    void'($value$plusargs("DRIFT_RUN=%d", run_cycles));
    if (!$value$plusargs("RATE=%d", rate)) rate = 4266;
    boot_train(1, step_en);
    apb_write(fsp_addr(0, FSP_RATE), 32'(rate));
    dram.rate_mts = rate;

    // K puts the count near 30,000 at the shortest drawn delay (3 UI at 4266 MT/s), so one
    // count stays far below a tap, and the plausibility window takes a drift of a few
    // percent
    shortest = longint'(3 * T) * rate / 4266;
    if (shortest < 1) shortest = 1;
    osc_k = longint'(30_000) * shortest;
    if (osc_k > 64'h00FF_FFFF) osc_k = 64'h00FF_FFFF;
    apb_write(fsp_addr(0, FSP_OSC_K), 32'(osc_k));
    apb_write(16'(32'(REG_FSP2_BASE) + 32'hC), 32'h0400_1000);
    dram.osc_k = osc_k;
    $display("rate %0d MT/s, OSC_K %0d, write DQS-to-DQ delay %0d taps on ch 0", rate, osc_k,
             dram.dqs2dq_taps(0));

    trim_wr_allowed = 1;
    allowed_ops     = 16'h01FF;
    dfi_first_init(0, $urandom_range(20, 2));
    trim_wr_allowed = 0;
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
    q_beat.delete();
    q_rec.delete();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int unit = 0; unit < 8 * L; unit++)
        trained[ch][unit] = linear_of(bus_word(ch, (unit / 8) * SLOTS_PER_LANE + SLOT_WR_DQ0 + unit % 8));
      for (int lane = 0; lane < L; lane++) gate[ch][lane] = linear_of(gate_word(ch, lane));
    end

    // The monitor only reports a gate off the window centre, so the gate's residual is
    // taken against its own trained value plus the drift
    dram.start_drift(drift_cycles, drift_cycles);
    dram.gate_monitor_on = 1;
    tr_gate_monitor      = 1;
    ctrl_track_en        = 1;
    allowed_ops          = (16'(1) << CMD_OSC_START) | (16'(1) << CMD_MRR);
    apb_write(REG_CTRL, 32'h6);
    worst      = 0;
    worst_gate = 0;
    where      = "";
    for (int sample = 0; sample < run_cycles / 4096; sample++) begin
      repeat (4096) @(posedge clk);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int unit = 0; unit < 8 * L; unit++) begin
          int residual;
          residual = linear_of(bus_word(ch, (unit / 8) * SLOTS_PER_LANE + SLOT_WR_DQ0 + unit % 8)) -
              trained[ch][unit] - dram.wr_drift();
          if (residual < 0) residual = -residual;
          if (residual > worst) begin
            worst = residual;
            where = $sformatf("ch %0d DQ %0d", ch, unit);
          end
        end
        for (int lane = 0; lane < L; lane++) begin
          int residual;
          residual = linear_of(gate_word(ch, lane)) - gate[ch][lane] - dram.gate_drift();
          if (residual < 0) residual = -residual;
          if (residual > worst_gate) worst_gate = residual;
        end
      end
    end
    $display("drift residual: write DQ worst %0d taps (%s), gate worst %0d taps, over %0d cycles at 1 tap per %0d cycles, drift %0d taps",
             worst, where, worst_gate, run_cycles, drift_cycles, dram.wr_drift());
    if (worst > 3) fail($sformatf("write DQ drift residual %0d taps, above 3", worst));
    if (worst_gate > 3) fail($sformatf("gate drift residual %0d taps, above 3", worst_gate));
    if (dram.wr_drift() == 0) fail("no drift during the run");
    apb_write(REG_CTRL, 32'h0);
    tr_gate_monitor      = 0;
    dram.gate_monitor_on = 0;
    phy_gate_early       = '0;
    phy_gate_late        = '0;
    repeat (200) @(posedge clk);
    ctrl_track_en = 0;
    allowed_ops   = '0;
  endtask

  // ---------------------------------------------------------------------
  // DRIFT RESIDUAL
  // ---------------------------------------------------------------------
  // Controller of ctrlupd windows for the gate steps, offered only with the handshake idle
  bit tr_ctrlupd_on;
  int tr_upd_wait  [NUM_CH];
  int tr_upd_hold  [NUM_CH];
  bit tr_upd_acked [NUM_CH];

  always @(negedge clk) begin
    if (tr_ctrlupd_on) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (dfi_ctrlupd_req[ch] !== 1'b1) begin
          if (tr_upd_wait[ch] > 0) begin
            tr_upd_wait[ch]--;
          end else if (dfi_init_complete === 1'b1 && dfi_init_start !== 1'b1) begin
            dfi_ctrlupd_req[ch] <= 1'b1;
            tr_upd_hold[ch]  = $urandom_range(120, 16);
            tr_upd_acked[ch] = 0;
          end
        end else begin
          if (dfi_ctrlupd_ack[ch] === 1'b1) tr_upd_acked[ch] = 1;
          if (tr_upd_hold[ch] > 0) tr_upd_hold[ch]--;
          if ((tr_upd_acked[ch] && dfi_ctrlupd_ack[ch] !== 1'b1) || tr_upd_hold[ch] == 0) begin
            dfi_ctrlupd_req[ch] <= 1'b0;
            tr_upd_wait[ch] = $urandom_range(2000, 200);
          end
        end
      end
    end
  end

  // Residual monitor. From the cycle dfi_init_complete is first high, every write DQ and
  // gate trim on the bus is compared with its true centre plus the device model's drift in
  // that cycle. The residuals change only with the bus or the drift, so they are worked
  // out again only then.
  bit     rs_on;
  bit     rs_started;
  longint rs_first_cycle;
  longint rs_cycles;
  real    rs_wr_centre   [NUM_CH][8*L];
  real    rs_gate_centre [NUM_CH][L];
  int     rs_gate_width  [NUM_CH][L];
  logic [NUM_LANES*128-1:0] rs_prev_wr;
  logic [ NUM_LANES*16-1:0] rs_prev_gate;
  logic [NUM_LANES*128-1:0] rs_trained_wr;
  logic [ NUM_LANES*16-1:0] rs_trained_gate;
  int     rs_prev_wr_drift;
  int     rs_prev_gate_drift;
  int     rs_start_wr_drift;
  int     rs_osc_starts  [NUM_CH];
  int     rs_bus_moves;
  longint rs_run_cycles;

  // Worst figures per kind (0 write DQ, 1 gate): at dfi_init_complete, over the run, and over
  // the second half of the run, once tracking has taken up what training left
  longint rs_settle_cycle;
  real    rs_at_complete [2];
  real    rs_worst       [2];
  real    rs_settled     [2];
  string  rs_where       [2];
  longint rs_worst_cycle [2];

  function automatic real rs_abs(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic int rs_wr_linear(logic [NUM_LANES*128-1:0] bus, int ch, int unit);
    return linear_of(bus[(ch*8*L+unit)*16+:16]);
  endfunction

  function automatic int rs_gate_linear(logic [NUM_LANES*16-1:0] bus, int ch, int lane);
    return linear_of(bus[(ch*L+lane)*16+:16]);
  endfunction

  function automatic void rs_measure(bit first);
    int wr_drift;
    int gate_drift;
    wr_drift   = dram.wr_drift();
    gate_drift = dram.gate_drift();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int unit = 0; unit < 8 * L; unit++) begin
        real residual;
        residual = rs_abs(real'(rs_wr_linear(trim_wr_dq, ch, unit)) -
                          (rs_wr_centre[ch][unit] + real'(wr_drift)));
        if (first && residual > 2.0)
          $display("ch %0d DQ %0d at dfi_init_complete: write DQ %0d, true centre %.1f plus drift %0d",
                   ch, unit, rs_wr_linear(trim_wr_dq, ch, unit), rs_wr_centre[ch][unit], wr_drift);
        if (first && residual > rs_at_complete[0]) rs_at_complete[0] = residual;
        if (cycle >= rs_settle_cycle && residual > rs_settled[0]) rs_settled[0] = residual;
        if (residual > rs_worst[0]) begin
          rs_worst[0]       = residual;
          rs_worst_cycle[0] = cycle;
          rs_where[0]       = $sformatf("ch %0d DQ %0d", ch, unit);
        end
      end
      for (int lane = 0; lane < L; lane++) begin
        real residual;
        residual = rs_abs(real'(rs_gate_linear(trim_gate, ch, lane)) -
                          (rs_gate_centre[ch][lane] + real'(gate_drift)));
        if (first)
          $display("ch %0d lane %0d at dfi_init_complete: gate %0d, true centre %.1f of a window %0d taps wide, plus drift %0d",
                   ch, lane, rs_gate_linear(trim_gate, ch, lane), rs_gate_centre[ch][lane],
                   rs_gate_width[ch][lane], gate_drift);
        if (first && residual > rs_at_complete[1]) rs_at_complete[1] = residual;
        if (cycle >= rs_settle_cycle && residual > rs_settled[1]) rs_settled[1] = residual;
        if (residual > rs_worst[1]) begin
          rs_worst[1]       = residual;
          rs_worst_cycle[1] = cycle;
          rs_where[1]       = $sformatf("ch %0d lane %0d", ch, lane);
        end
      end
    end
    rs_prev_wr         = trim_wr_dq;
    rs_prev_gate       = trim_gate;
    rs_prev_wr_drift   = wr_drift;
    rs_prev_gate_drift = gate_drift;
  endfunction

  // Write DQ words and drift at the oscillator step of every channel, and the drift at its
  // closing-pass measurement, so a miss at dfi_init_complete can be split into what the
  // write eye search left and what the closing pass moved
  int rs_train_osc [NUM_CH];
  int rs_base_drift[NUM_CH];
  int rs_close_drift[NUM_CH];
  int rs_base_wr   [NUM_CH][8*L];

  function automatic void rs_training_report();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      real worst;
      real sum;
      int  move;
      if (rs_train_osc[ch] < 2) begin
        $display("ch %0d: %0d OSC_START commands in training, expected the step's and the closing pass's",
                 ch, rs_train_osc[ch]);
        continue;
      end
      worst = 0.0;
      sum   = 0.0;
      for (int unit = 0; unit < 8 * L; unit++) begin
        real error;
        error = real'(rs_base_wr[ch][unit]) - (rs_wr_centre[ch][unit] + real'(rs_base_drift[ch]));
        sum += error;
        if (rs_abs(error) > worst) worst = rs_abs(error);
      end
      move = rs_wr_linear(trim_wr_dq, ch, 0) - rs_base_wr[ch][0];
      $display("ch %0d write DQ: at the oscillator step (drift %0d) worst %.1f taps and mean %.2f taps from the true centres; the closing pass moved DQ 0 by %0d taps for a drift of %0d",
               ch, rs_base_drift[ch], worst, sum / real'(8 * L), move,
               rs_close_drift[ch] - rs_base_drift[ch]);
    end
  endfunction

  always @(posedge clk) begin
    if (rs_on && rst_n && dfi_init_complete !== 1'b1 && cmd_req_valid === 1'b1 &&
        cmd_req_ready === 1'b1 && cmd_req_op == CMD_OSC_START && int'(cmd_req_ch) < NUM_CH) begin
      int ch;
      ch = int'(cmd_req_ch);
      if (rs_train_osc[ch] == 0) begin
        rs_base_drift[ch] = dram.wr_drift();
        for (int unit = 0; unit < 8 * L; unit++) rs_base_wr[ch][unit] = rs_wr_linear(trim_wr_dq, ch, unit);
      end else begin
        rs_close_drift[ch] = dram.wr_drift();
      end
      rs_train_osc[ch]++;
    end
    if (rs_on && rst_n && dfi_init_complete === 1'b1) begin
      if (!rs_started) begin
        rs_started          = 1;
        rs_first_cycle      = cycle;
        rs_settle_cycle     = cycle + rs_run_cycles / 2;
        rs_trained_wr       = trim_wr_dq;
        rs_trained_gate     = trim_gate;
        rs_start_wr_drift   = dram.wr_drift();
        rs_training_report();
        rs_measure(1);
      end else if (cycle == rs_settle_cycle || trim_wr_dq !== rs_prev_wr || trim_gate !== rs_prev_gate ||
                   dram.wr_drift() != rs_prev_wr_drift || dram.gate_drift() != rs_prev_gate_drift) begin
        if (trim_wr_dq !== rs_prev_wr || trim_gate !== rs_prev_gate) rs_bus_moves++;
        rs_measure(0);
      end
      rs_cycles++;
      if (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1 && cmd_req_op == CMD_OSC_START &&
          int'(cmd_req_ch) < NUM_CH)
        rs_osc_starts[int'(cmd_req_ch)]++;
    end
  end

  // The device model holds the channel in picoseconds, so away from 4266 MT/s the C routine
  // gets every scaled parameter in taps of the active rate. The gate window keeps its taps.
  function automatic void rs_geometry_at_rate();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      mrw_model_chan_set(ch, GEO_CA_C, 0, dram.at_rate(dram.ca_c[ch]));
      mrw_model_chan_set(ch, GEO_CA_H0, 0, dram.at_rate(dram.ca_h0[ch]));
      mrw_model_chan_set(ch, GEO_CA_SLOPE, 0, dram.at_rate(dram.ca_slope[ch]));
      for (int lane = 0; lane < L; lane++) begin
        mrw_model_chan_set(ch, GEO_WL_E, lane, dram.at_rate(dram.wl_e[ch][lane]));
        mrw_model_chan_set(ch, GEO_RD_SLOPE, lane, dram.at_rate(dram.rd_slope[ch][lane]));
      end
      for (int unit = 0; unit < 8 * L; unit++) begin
        mrw_model_chan_set(ch, GEO_RD_C, unit, dram.at_rate(dram.rd_c[ch][unit]));
        mrw_model_chan_set(ch, GEO_RD_H0, unit, dram.at_rate(dram.rd_h0[ch][unit]));
        mrw_model_chan_set(ch, GEO_WR_C, unit, dram.at_rate(dram.wr_c[ch][unit]));
        mrw_model_chan_set(ch, GEO_WR_H0, unit, dram.at_rate(dram.wr_h0[ch][unit]));
      end
      mrw_model_chan_set(ch, GEO_WR_SLOPE, 0, dram.at_rate(dram.wr_slope[ch]));
      mrw_model_chan_set(ch, GEO_JITTER, 0, dram.at_rate(dram.jitter[ch]));
      mrw_model_chan_set(ch, GEO_TDQS2DQ, 0, dram.at_rate(dram.tdqs2dq[ch]));
    end
  endfunction

  // True centres of the C channel routine, from the channel parameters alone. The write eye
  // centre is the same at every Vref code.
  function automatic void rs_true_centres();
    real centre[32];
    int  open;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      open = mrw_model_true_centers(ch, 5, int'(dflt[0][KIND_WR_VREF][6:0]), centre);
      for (int unit = 0; unit < 8 * L; unit++) rs_wr_centre[ch][unit] = centre[unit];
      open = mrw_model_true_centers(ch, 2, 0, centre);
      for (int lane = 0; lane < L; lane++) begin
        int lo;
        int hi;
        void'(mrw_model_true_window(ch, 2, lane, 0, lo, hi));
        rs_gate_centre[ch][lane] = centre[lane];
        rs_gate_width[ch][lane]  = hi - lo + 1;
        if (!open[lane]) fail($sformatf("ch %0d lane %0d: the C routine gives no gate window", ch, lane));
      end
    end
  endfunction

  // Drift of the write DQS-to-DQ delay and of the read gate, 1 tap per 20,000 cycles by
  // default, from before dfi_init_start through training and a run with oscillator and
  // gate tracking. Every write DQ and gate trim stays within 3 taps of its true centre
  // plus the drift from the cycle dfi_init_complete rises on.
  task automatic test_drift_residual(int step_en);
    int          drift_cycles;
    int          run_cycles;
    int          rate;
    int          interval;
    int          window;
    int          max_drift;
    longint      osc_k;
    longint      shortest;
    longint      train_start;
    longint      count;
    logic [31:0] data;
    string       kind_name [2];
    kind_name    = '{"write DQ", "gate"};
    drift_cycles = 20_000;
    run_cycles   = 400_000;
    void'($value$plusargs("DRIFT_CYCLES=%d", drift_cycles));
    void'($value$plusargs("DRIFT_RUN=%d", run_cycles));
    if (!$value$plusargs("RATE=%d", rate)) rate = 4266;
    boot_train(1, step_en);
    apb_write(fsp_addr(0, FSP_RATE), 32'(rate));
    dram.rate_mts = rate;

    // Scan step and minimum run follow the rate, as firmware would set them, so the scan
    // spans the same time at every rate
    if (rate != 4266) begin
      int coarse;
      rs_geometry_at_rate();
      coarse = dram.at_rate((T / 8 > 0) ? T / 8 : 1);
      if (coarse < 1) coarse = 1;
      void'($value$plusargs("COARSE_STEP=%d", coarse));
      tr_coarse_step[0] = coarse;
      cfg_min_run[0]    = pick_min_run(coarse);
      apb_write(fsp_addr(0, FSP_EYE_CFG), {16'h0, 8'(cfg_min_run[0]), 8'(coarse)});
      $display("set point 0 at %0d MT/s: S %0d F %0d", rate, coarse, cfg_min_run[0]);
    end
    rs_true_centres();

    // K puts the count near 30,000 at the shortest drawn delay (3 UI at 4266 MT/s), so one
    // count stays far below a tap
    shortest = longint'(3 * T) * rate / 4266;
    if (shortest < 1) shortest = 1;
    osc_k = longint'(30_000) * shortest;
    if (osc_k > 64'h00FF_FFFF) osc_k = 64'h00FF_FFFF;
    apb_write(fsp_addr(0, FSP_OSC_K), 32'(osc_k));
    dram.osc_k = osc_k;

    // The plausibility window takes the count change of the whole drift of the test at the
    // shortest delay, with a training of up to a million cycles, so a rejected count
    // points at the block and not at the setting
    max_drift = (drift_cycles == 0) ? 0 : (1_000_000 + run_cycles) / drift_cycles;
    if (max_drift < 0) begin
      max_drift = 1 - max_drift;
      count     = osc_k / ((shortest > max_drift) ? shortest - max_drift : 1) - osc_k / shortest;
    end else begin
      max_drift = max_drift + 1;
      count     = osc_k / shortest - osc_k / (shortest + max_drift);
    end
    window = int'(count + count / 4 + 16);
    if (window > 32'h7FFF) window = 32'h7FFF;
    apb_write(16'(32'(REG_FSP2_BASE) + 32'hC), {16'h0400, 16'(window)});
    apb_read(fsp_addr(0, FSP_TRACK_CFG), data);
    interval = (data[15:0] == 0) ? 1 : int'(data[15:0]);
    $display("rate %0d MT/s, OSC_K %0d, window %0d counts, interval %0d cycles, write DQS-to-DQ delay %0d taps on ch 0",
             rate, osc_k, window, interval, dram.dqs2dq_taps(0));
    if (run_cycles < 10 * interval)
      fail($sformatf("run of %0d cycles is shorter than ten intervals of %0d", run_cycles, interval));

    // Drift, gate monitor, tracking and the ctrlupd controller all start before
    // dfi_init_start. Neither loop runs during the handshake.
    for (int k = 0; k < 2; k++) begin
      rs_at_complete[k] = 0.0;
      rs_worst[k]       = 0.0;
      rs_settled[k]     = 0.0;
      rs_where[k]       = "";
      rs_worst_cycle[k] = 0;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      rs_osc_starts[ch] = 0;
      rs_train_osc[ch]  = 0;
      tr_upd_wait[ch]   = $urandom_range(2000, 200);
    end
    rs_bus_moves  = 0;
    rs_cycles     = 0;
    rs_run_cycles = run_cycles;
    rs_started    = 0;
    dram.start_drift(drift_cycles, drift_cycles);
    dram.gate_monitor_on = 1;
    tr_gate_monitor      = 1;
    tr_ctrlupd_on        = 1;
    ctrl_track_en        = 1;
    apb_write(REG_CTRL, 32'h6);

    // Training with the job scoreboard beside it, and the tracking scoreboard following the
    // channels the closing pass hands to gate tracking, then both loops in the run
    trim_wr_allowed = 1;
    allowed_ops     = 16'h01FF;
    load_default_words(0);
    tk_begin_job(0);
    q_beat.delete();
    q_rec.delete();
    q_wr.delete();
    fork
      sb_job(0);
    join_none
    @(posedge clk);
    // The controller's start is seen at the next rising edge
    train_start = cycle + 1;
    rs_on       = 1;
    dfi_first_init(0, $urandom_range(20, 2));
    trim_wr_allowed = 0;
    allowed_ops     = (16'(1) << CMD_OSC_START) | (16'(1) << CMD_MRR);
    repeat (4) @(posedge clk);
    if (!sb_done && !sb_failed)
      fail($sformatf("the job ended before the expected sequence, after %0d events", sb_events));
    sb_abort = 1;
    @(posedge clk);
    sb_abort = 0;
    if (sb_done && q_wr.size() != 0) fail($sformatf("%0d extra training writes", q_wr.size()));
    $display("training of %0d DFI cycles under drift, %0d events matched, step errors 0x%02h, drift %0d taps at dfi_init_complete",
             rs_first_cycle - train_start, sb_events, sb_step_err, rs_start_wr_drift);

    // The words at dfi_init_complete are the model's training result
    if (sb_done) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int unit = 0; unit < 8 * L; unit++) begin
          int slot;
          slot = (unit / 8) * SLOTS_PER_LANE + SLOT_WR_DQ0 + unit % 8;
          if (rs_trained_wr[(ch*8*L+unit)*16+:16] !== 16'(mrw_model_job_word(ch, slot)))
            fail($sformatf("ch %0d DQ %0d: write DQ word 0x%04h at dfi_init_complete, model 0x%04h",
                           ch, unit, rs_trained_wr[(ch*8*L+unit)*16+:16], mrw_model_job_word(ch, slot)));
        end
        for (int lane = 0; lane < L; lane++) begin
          int slot;
          slot = lane * SLOTS_PER_LANE + SLOT_GATE;
          if (rs_trained_gate[(ch*L+lane)*16+:16] !== 16'(mrw_model_job_word(ch, slot)))
            fail($sformatf("ch %0d lane %0d: gate word 0x%04h at dfi_init_complete, model 0x%04h", ch,
                           lane, rs_trained_gate[(ch*L+lane)*16+:16], mrw_model_job_word(ch, slot)));
        end
      end
    end
    apb_read(REG_IRQ_STATUS, data);
    $display("IRQ_STATUS 0x%03h after training", data[8:0]);
    if (data[8]) fail("oscillator count rejected in the closing pass, with the window over the whole drift");
    apb_write(REG_IRQ_STATUS, 32'h1FF);

    while (cycle < rs_first_cycle + longint'(run_cycles)) @(posedge clk);
    rs_on = 0;
    if (!rs_started) fail("no trim sampled after dfi_init_complete");

    // The run is long enough, and nothing was rejected or timed out
    apb_read(REG_IRQ_STATUS, data);
    if (data[8]) fail("oscillator count rejected during the run, with the window over the whole drift");
    if (data[4]) fail("phyupd request timed out with a controller that grants");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      $display("ch %0d: %0d oscillator measurements", ch, rs_osc_starts[ch]);
      if (rs_osc_starts[ch] < 10)
        fail($sformatf("ch %0d: %0d oscillator measurements in the run, fewer than ten", ch,
                       rs_osc_starts[ch]));
    end
    if (dram.wr_drift() - rs_start_wr_drift < 10)
      fail($sformatf("drift of %0d taps in the run, fewer than 10", dram.wr_drift() - rs_start_wr_drift));

    for (int k = 0; k < 2; k++) begin
      $display("drift residual %s: worst %.1f taps (%s, %0d cycles after dfi_init_complete), %.1f taps at dfi_init_complete, %.1f taps over the second half of the run",
               kind_name[k], rs_worst[k], rs_where[k], rs_worst_cycle[k] - rs_first_cycle,
               rs_at_complete[k], rs_settled[k]);
      if (rs_worst[k] > 3.0)
        fail($sformatf("%s drift residual %.1f taps, above 3", kind_name[k], rs_worst[k]));
    end
    $display("drift residual: %0d cycles sampled, %0d bus moves, drift %0d taps in training and %0d in the run at 1 tap per %0d cycles",
             rs_cycles, rs_bus_moves, rs_start_wr_drift, dram.wr_drift() - rs_start_wr_drift,
             drift_cycles);

    apb_write(REG_CTRL, 32'h0);
    tr_ctrlupd_on        = 0;
    dfi_ctrlupd_req      = '0;
    tr_gate_monitor      = 0;
    dram.gate_monitor_on = 0;
    phy_gate_early       = '0;
    phy_gate_late        = '0;
    repeat (200) @(posedge clk);
    $display("drift residual: %0d gate steps landed during the job", tk_job_gate_ops);
    tk_check("after the drift residual run");
    tk_end();
    ctrl_track_en = 0;
    allowed_ops   = '0;
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
    q_beat.delete();
    q_rec.delete();
  endtask

  int tr_geometry_steps[3] = '{0, 3, 5};

  // The device model's windows against the C routine's, for many channel seeds and every
  // Vref code, so the two readings of the geometry agree before any training uses them
  task automatic test_dram_geometry();
    int checked;
    checked = 0;
    for (int round = 0; round < 20; round++) begin
      for (int ch = 0; ch < NUM_CH; ch++) dram.set_channel_seed(ch, seed * 1000 + round * 16 + ch);
      geometry_to_model();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        foreach (tr_geometry_steps[s]) begin
          int step;
          int units;
          step  = tr_geometry_steps[s];
          units = (step == 0) ? 1 : 8 * L;
          for (int unit = 0; unit < units; unit++) begin
            for (int vref = 0; vref < 128; vref++) begin
              int sv_lo;
              int sv_hi;
              int c_lo;
              int c_hi;
              bit sv_open;
              int c_open;
              sv_open = dram.unit_window(step, ch, unit, vref, sv_lo, sv_hi);
              c_open  = mrw_model_true_window(ch, step, unit, vref, c_lo, c_hi);
              if (sv_open != (c_open != 0) || (sv_open && (sv_lo != c_lo || sv_hi != c_hi)))
                fail($sformatf(
                     "seed %0d step %0d unit %0d vref %0d: device window %0d [%0d, %0d], C routine %0d [%0d, %0d]",
                     dram.channel_seed[ch], step, unit, vref, sv_open, sv_lo, sv_hi, c_open, c_lo,
                     c_hi));
              checked++;
            end
          end
        end
      end
    end
    $display("dram_geometry: %0d windows compared", checked);
  endtask

  // The tests run in processes of their own, so the simulator's build splits them out of
  // the test-control process
  string train_test;
  event  train_go_steps;
  event  train_go_cases;
  event  train_go_other;
  event  train_test_done;

  function automatic int train_steps_arg();
    int steps;
    if (!$value$plusargs("STEPS=%h", steps)) steps = 8'hFF;
    return steps;
  endfunction

  initial begin
    forever begin
      @(train_go_steps);
      // One call site per test task, because the task is inlined at every call
      begin
        int steps;
        bit centring;
        steps    = -1;
        centring = 1;
        case (train_test)
          "train_full": steps = train_steps_arg();
          "train_ca": steps = 8'h01;
          "train_wl": steps = 8'h02;
          "train_gate": steps = 8'h04;
          "train_rd_dq": steps = 8'h08;
          "train_rd_2d": steps = 8'h10;
          "train_wr_dq": steps = 8'h20;
          "train_wr_2d": steps = 8'h40;
          "train_osc": begin
            steps    = 8'h80;
            centring = 0;
          end
          "train_skip": begin
            int skip;
            skip = $urandom_range(7);
            void'($value$plusargs("SKIP=%d", skip));
            $display("step %0d disabled", skip);
            steps = train_steps_arg() & ~(1 << skip);
          end
          "train_time": test_train_time();
          "train_wl_period": test_train_wl_period(train_steps_arg());
          default: test_train_centring(train_steps_arg());
        endcase
        if (steps >= 0) test_train_steps(steps, centring);
      end
      ->train_test_done;
    end
  end

  initial begin
    forever begin
      @(train_go_cases);
      case (train_test)
        "train_straddle", "train_narrow", "train_no_eye":
          test_train_corner(train_test == "train_straddle" ? 0 : train_test == "train_narrow" ? 1 : 2);
        "train_stall": test_train_stall(train_steps_arg());
        "train_switch": test_train_switch(train_steps_arg());
        default: test_train_restore(train_steps_arg());
      endcase
      ->train_test_done;
    end
  end

  initial begin
    forever begin
      @(train_go_other);
      case (train_test)
        "dram_geometry": test_dram_geometry();
        "drift_follow": test_drift_follow(train_steps_arg());
        default: test_drift_residual(train_steps_arg());
      endcase
      ->train_test_done;
    end
  end

  task automatic train_tests(input string name, output bit ran);
    ran = 1'b1;
    train_test = name;
    if (name inside {"train_full", "train_ca", "train_wl", "train_gate", "train_rd_dq",
                     "train_rd_2d", "train_wr_dq", "train_wr_2d", "train_osc", "train_skip",
                     "train_time", "train_centring", "train_wl_period"})
      ->train_go_steps;
    else if (name inside {"train_straddle", "train_narrow", "train_no_eye", "train_stall",
                          "train_switch", "train_restore"})
      ->train_go_cases;
    else if (name inside {"dram_geometry", "drift_residual", "drift_follow"})
      ->train_go_other;
    else ran = 1'b0;
    if (ran) @(train_test_done);
  endtask
