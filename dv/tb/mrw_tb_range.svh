  // ---------------------------------------------------------------------
  // SHADOW FILL
  // ---------------------------------------------------------------------
  // Delay words keep their tap field below T and Vref words their upper bits clear, so
  // every value is one the trim bus and the device model take as they are
  function automatic logic [15:0] range_fill_value(int slot);
    trim_kind_e kind;
    kind = slot_kind(SLOT_W'(slot));
    if (kind inside {KIND_CA_VREF, KIND_WR_VREF, KIND_RD_VREF}) return {9'h0, 7'($urandom)};
    if (kind inside {KIND_WR_OFS, KIND_GATE_OFS, KIND_OSC_BASE}) return 16'($urandom);
    return {8'($urandom), 8'($urandom_range(T - 1))};
  endfunction

  // A value of its slot's kind that no other written word holds, where the kind has room
  function automatic logic [15:0] range_distinct_value(int slot, ref bit used[logic [15:0]]);
    logic [15:0] value;
    int          tries;
    tries = 0;
    do begin
      value = range_fill_value(slot);
      tries++;
    end while (used.exists(value) && tries < 64);
    used[value] = 1;
    return value;
  endfunction

  // Every defined shadow word of every set point written with its own value and read
  // back, in a random order across banks and set points
  task automatic range_fill_all(string what);
    int   order[$];
    bit   used [logic [15:0]];
    bit   aborted;
    for (int f = 0; f < NUM_FSP; f++)
    for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++)
    if (slot_defined(slot)) order.push_back((f * NUM_CH + ch) * SLOTS + slot);
    order.shuffle();
    foreach (order[i]) begin
      int f;
      int ch;
      int slot;
      slot = order[i] % SLOTS;
      ch   = (order[i] / SLOTS) % NUM_CH;
      f    = order[i] / (SLOTS * NUM_CH);
      exp_shadow[f][ch][slot] = range_distinct_value(slot, used);
      apb_model(1, shadow_addr(ch, f, slot), {16'h0, exp_shadow[f][ch][slot]}, 4'hF, aborted);
    end
    order.shuffle();
    foreach (order[i]) begin
      int f;
      int ch;
      int slot;
      slot = order[i] % SLOTS;
      ch   = (order[i] / SLOTS) % NUM_CH;
      f    = order[i] / (SLOTS * NUM_CH);
      apb_expect(shadow_addr(ch, f, slot), {16'h0, exp_shadow[f][ch][slot]}, 32'hFFFF_FFFF,
                 $sformatf("%s: shadow ch %0d f %0d slot %0d", what, ch, f, slot));
    end
    $display("%s: %0d shadow words written and read back", what, order.size());
  endtask

  // Double-bit error written into a shadow word through the RAM wrapper's write data
  // port, so it works whatever the wrapper builds the bank from. The port is forced for
  // the one cycle in which the bank writes the armed address.
  bit          range_corrupt_armed;
  int          range_corrupt_ch;
  int          range_corrupt_addr;
  logic [21:0] range_corrupt_mask;
  longint      range_corrupt_at;

  for (genvar gch = 0; gch < NUM_CH; gch++) begin : g_range_corrupt
    logic [21:0] corrupt_value;
    bit          corrupt_forced;
    initial corrupt_forced = 0;
    always @(negedge clk) begin
      if (corrupt_forced) begin
        release dut.u_trim_store.g_bank[gch].u_ram.ram_wdata;
        corrupt_forced = 0;
      end
      if (range_corrupt_armed && range_corrupt_ch == gch &&
          dut.u_trim_store.g_bank[gch].u_ram.ram_en === 1'b1 &&
          dut.u_trim_store.g_bank[gch].u_ram.ram_we === 1'b1 &&
          int'(dut.u_trim_store.g_bank[gch].u_ram.ram_addr) == range_corrupt_addr) begin
        corrupt_value = 22'(dut.u_trim_store.g_bank[gch].u_ram.ram_wdata) ^ range_corrupt_mask;
        force dut.u_trim_store.g_bank[gch].u_ram.ram_wdata = corrupt_value;
        corrupt_forced      = 1;
        range_corrupt_armed = 0;
        range_corrupt_at    = cycle;
      end
    end
  end

  // An uncorrectable shadow word of set point f, not the active one, found by the
  // scrubber: safe state with the active set point's defaults, cause and location, both
  // valid bits cleared, the word repaired, and a clear
  task automatic range_corrupt_shadow(int f, int active);
    int          ch;
    int          slot;
    int          first;
    int          second;
    longint      limit;
    logic [15:0] value;
    logic [31:0] sp_valid;
    ch = $urandom_range(NUM_CH - 1);
    do slot = $urandom_range(SLOTS - 1); while (!slot_defined(slot));
    first = $urandom_range(21);
    do second = $urandom_range(21); while (second == first);
    apb_read(REG_SP_VALID, sp_valid);
    dut.u_lockstep_chk.fault_injected = 1'b1;
    fault_expected         = 1;
    range_corrupt_ch       = ch;
    range_corrupt_addr     = f * SLOTS + slot;
    range_corrupt_mask     = (22'(1) << first) | (22'(1) << second);
    range_corrupt_at       = -1;
    range_corrupt_armed    = 1;
    value                  = range_fill_value(slot);
    apb_write(shadow_addr(ch, f, slot), {16'h0, value});
    if (range_corrupt_at < 0) begin
      range_corrupt_armed = 0;
      fail($sformatf("shadow write of ch %0d address %0d not seen at the RAM", ch, f * SLOTS + slot));
      return;
    end
    $display("[%0d] ch %0d set point %0d slot %0d written with bits %0d and %0d flipped",
             range_corrupt_at, ch, f, slot, first, second);

    // The scrubber walks every address within NUM_FSP * SLOTS steps of 3 cycles
    limit = cycle + 8 * NUM_FSP * SLOTS + 2000;
    while (fault !== 1'b1 && cycle < limit) @(posedge clk);
    if (fault !== 1'b1) begin
      fail("no fault after the uncorrectable shadow word was written");
      return;
    end
    $display("[%0d] fault %0d cycles after the write", cycle, cycle - range_corrupt_at);
    repeat (70) @(posedge clk);
    load_default_words(active);
    check_trim_bus_words("after the uncorrectable shadow word", exp_word[active]);
    apb_expect(REG_FAULT_INFO, {9'h0, 7'(slot), 6'h0, 2'(ch), 1'b0, 3'(f), 1'b0, 3'd2}, 32'h007F_037F,
               "FAULT_INFO");
    apb_expect(REG_SP_VALID, sp_valid & ~((32'(1) << f) | (32'(1) << active)), 32'hFFFF_FFFF,
               "SP_VALID after the uncorrectable shadow word");
    apb_expect(shadow_addr(ch, f, slot), {16'h0, reset_word(slot)}, 32'hFFFF_FFFF,
               "repaired shadow word");
    exp_shadow[f][ch][slot] = reset_word(slot);
    apb_write(REG_COMMAND, 32'h1);
    repeat (3) @(posedge clk);
    check_eq("fault output after FAULT_CLEAR", longint'(fault), 0);
    fault_expected = 0;
    dut.u_lockstep_chk.fault_injected = 1'b0;
    apb_write(REG_IRQ_STATUS, 32'h1FF);
  endtask

  // Every shadow address through the APB, every set point trained with its mirror checked,
  // bulk loads of the written words at every switch, with the scrubber walking every bank
  // throughout
  task automatic range_shadow_fill();
    bit aborted;
    int order[$];
    boot_and_setup(NUM_FSP);
    apb_write(REG_SCRUB_CFG, 32'h3);

    // Init sweep, and refusals of every undefined slot and of set points beyond the build
    for (int f = 0; f < NUM_FSP; f++)
    for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_defined(slot)) begin
        apb_expect(shadow_addr(ch, f, slot), {16'h0, reset_word(slot)}, 32'hFFFF_FFFF,
                   $sformatf("shadow ch %0d f %0d slot %0d after the sweep", ch, f, slot));
      end else begin
        apb_model(0, shadow_addr(ch, f, slot), 0, 0, aborted);
        apb_model(1, shadow_addr(ch, f, slot), $urandom, 4'hF, aborted);
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (NUM_FSP < MAX_FSP) apb_model(1, shadow_addr(ch, NUM_FSP, 0), $urandom, 4'hF, aborted);
      if (NUM_FSP < MAX_FSP) apb_model(0, shadow_addr(ch, NUM_FSP, 0), 0, 0, aborted);
    end

    // Every set point trained, a shadow write to it refused during its handshake
    for (int f = 0; f < NUM_FSP; f++) begin
      if (f > 0) begin
        fork
          shadow_write_refused(f);
        join_none
      end
      train_and_check(f, f == 0);
    end

    // Written words of every set point reach the trim bus through a bulk load
    range_fill_all("first fill");
    for (int f = 0; f < NUM_FSP; f++) order.push_back(f);
    order.shuffle();
    foreach (order[i]) begin
      int f;
      f = order[i];
      for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++) exp_word[f][ch][slot] = exp_shadow[f][ch][slot];
      restore_and_check(f);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (dram.ca_vref[ch] != int'(exp_shadow[f][ch][SLOT_CA_VREF][6:0]))
          fail($sformatf("set point %0d ch %0d: DRAM CA Vref %0d, shadow word %0d", f, ch,
                         dram.ca_vref[ch], exp_shadow[f][ch][SLOT_CA_VREF][6:0]));
        if (dram.wr_vref[ch] != int'(exp_shadow[f][ch][SLOT_WR_VREF][6:0]))
          fail($sformatf("set point %0d ch %0d: DRAM write Vref %0d, shadow word %0d", f, ch,
                         dram.wr_vref[ch], exp_shadow[f][ch][SLOT_WR_VREF][6:0]));
      end
    end

    // New values over the old ones, then the scrubber's count
    range_fill_all("second fill");
    apb_expect(REG_SBE_COUNT, 32'h0, 32'hFFFF_FFFF, "SBE_COUNT");
    apb_expect(REG_SP_VALID, (32'(1) << NUM_FSP) - 1, 32'hFFFF_FFFF, "SP_VALID");

    // An uncorrectable word of the first or last set point, whichever is not active
    range_corrupt_shadow((order[NUM_FSP-1] == 0) ? NUM_FSP - 1 : 0, order[NUM_FSP-1]);
    range_fill_all("fill after the repair");
    apb_expect(REG_SBE_COUNT, 32'h0, 32'hFFFF_FFFF, "SBE_COUNT at the end");
  endtask

  // ---------------------------------------------------------------------
  // RATE SWITCHING
  // ---------------------------------------------------------------------
  int range_rate[3] = '{4266, 533, 1600};

  // Channel parameters at a rate to the model, the gate windows as they are
  function automatic void range_geometry_at(int rate);
    int saved;
    saved         = dram.rate_mts;
    dram.rate_mts = rate;
    geometry_to_model();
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
    end
    dram.rate_mts = saved;
  endfunction

  // The device model's windows at the active rate against the model's, every unit and
  // Vref code
  function automatic void range_compare_windows(int rate);
    int checked;
    checked = 0;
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
                   "%0d MT/s ch %0d step %0d unit %0d vref %0d: device window %0d [%0d, %0d], model %0d [%0d, %0d]",
                   rate, ch, step, unit, vref, sv_open, sv_lo, sv_hi, c_open, c_lo, c_hi));
            checked++;
          end
        end
      end
    end
    $display("%0d MT/s: %0d windows compared with the model", rate, checked);
  endfunction

  // The active set point's rate, with the DRAM's clock and oscillator constant changed
  // while no command is outstanding
  function automatic void range_use_rate(int f, longint k);
    dram.rate_mts = range_rate[f];
    dram.osc_k    = k;
  endfunction

  // Scan step, minimum run and oscillator constant of a set point follow its rate, as
  // firmware would set them, so the scan covers the same time span at every rate
  task automatic range_setup_rate(int f, output longint k);
    int coarse;
    int min_run;
    int saved;
    saved         = dram.rate_mts;
    dram.rate_mts = range_rate[f];
    coarse        = dram.at_rate((T / 8 > 0) ? T / 8 : 1);
    dram.rate_mts = saved;
    if (coarse < 1) coarse = 1;
    min_run           = pick_min_run(coarse);
    tr_coarse_step[f] = coarse;
    cfg_min_run[f]    = min_run;
    k                 = (longint'(32'h10_0000) * range_rate[f] + 2133) / 4266;
    apb_write(fsp_addr(f, FSP_RATE), 32'(range_rate[f]));
    apb_write(fsp_addr(f, FSP_EYE_CFG), {16'h0, 8'(min_run), 8'(coarse)});
    apb_write(fsp_addr(f, FSP_OSC_K), 32'(k));
    $display("set point %0d: %0d MT/s, S %0d F %0d OSC_K %0d", f, range_rate[f], coarse, min_run, k);
  endtask

  // Trained words, read through the active window, against the true centres at the
  // set point's rate. Returns the number of words more than 2 taps away.
  task automatic range_check_centres(int f, string what, output int misses);
    real         centre [32];
    real         err;
    real         worst;
    int          mask;
    logic [31:0] data;
    logic [15:0] word   [SLOTS];
    range_geometry_at(range_rate[f]);
    misses = 0;
    worst  = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        word[slot] = 16'h0;
        if (slot_defined(slot)) begin
          apb_read(active_addr(ch, slot), data);
          word[slot] = data[15:0];
        end
      end
      for (int step = 0; step < 6; step++) begin
        int units;
        int vref;
        string name;
        if (step == 4) continue;
        if (!(tr_step_en[f][step] || (step == 3 && tr_step_en[f][4]) ||
              (step == 5 && tr_step_en[f][6])))
          continue;
        case (step)
          0: vref = int'(word[SLOT_CA_VREF][6:0]);
          5: vref = int'(word[SLOT_WR_VREF][6:0]);
          default: vref = 0;
        endcase
        units = (step == 0) ? 1 : (step < 3) ? L : 8 * L;
        for (int unit = 0; unit < units; unit++) begin
          int slot;
          case (step)
            0: slot = SLOT_CA_DLY;
            1: slot = unit * SLOTS_PER_LANE + SLOT_WL_DQS;
            2: slot = unit * SLOTS_PER_LANE + SLOT_GATE;
            3: slot = (unit / 8) * SLOTS_PER_LANE + SLOT_RD_DQ0 + unit % 8;
            default: slot = (unit / 8) * SLOTS_PER_LANE + SLOT_WR_DQ0 + unit % 8;
          endcase
          if (step == 3) vref = int'(word[(unit/8)*SLOTS_PER_LANE+SLOT_RD_VREF][6:0]);
          mask = mrw_model_true_centers(ch, step, vref, centre);
          err  = real'(linear_of(word[slot])) - centre[unit];
          if (err < 0) err = -err;
          if (err > worst) worst = err;
          if (err > 2.0) begin
            misses++;
            name = (step == 0) ? "CA" : (step == 1) ? "WL" : (step == 2) ? "gate" :
                (step == 3) ? "read DQ" : "write DQ";
            $display("centre miss: %s, set point %0d at %0d MT/s, ch %0d %s %0d: word %0d, true centre %.1f",
                     what, f, range_rate[f], ch, name, unit, linear_of(word[slot]), centre[unit]);
          end
        end
      end
    end
    $display("%s: set point %0d at %0d MT/s, worst %.1f taps from the true centre, %0d misses", what,
             f, range_rate[f], worst, misses);
  endtask

  // Restore of set point f against the model's stream, the DRAM's Vrefs and every word
  task automatic range_restore(int f);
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
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (dram.ca_vref[ch] != int'(exp_shadow[f][ch][SLOT_CA_VREF][6:0]))
        fail($sformatf("set point %0d ch %0d: DRAM CA Vref %0d, word %0d", f, ch, dram.ca_vref[ch],
                       exp_shadow[f][ch][SLOT_CA_VREF][6:0]));
      if (dram.wr_vref[ch] != int'(exp_shadow[f][ch][SLOT_WR_VREF][6:0]))
        fail($sformatf("set point %0d ch %0d: DRAM write Vref %0d, word %0d", f, ch,
                       dram.wr_vref[ch], exp_shadow[f][ch][SLOT_WR_VREF][6:0]));
      for (int slot = 0; slot < SLOTS; slot++)
      if (slot_defined(slot)) exp_word[f][ch][slot] = 16'(mrw_model_job_word(ch, slot));
    end
    check_trim_bus_words($sformatf("after restoring set point %0d", f), exp_word[f]);
    for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slot_defined(slot)) continue;
      apb_expect(active_addr(ch, slot), {16'h0, exp_word[f][ch][slot]}, 32'hFFFF_FFFF,
                 $sformatf("restored set point %0d active ch %0d slot %0d", f, ch, slot));
      exp_shadow[f][ch][slot] = exp_word[f][ch][slot];
    end
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
    q_beat.delete();
    q_rec.delete();
  endtask

  // Set points at 4266, 533 and 1600 MT/s trained in one run, then switched among
  task automatic range_rate_switch(int step_en);
    longint k      [3];
    int     misses;
    int     total;
    int     order  [6] = '{1, 0, 2, 1, 2, 0};
    boot_train(3, step_en);
    for (int f = 0; f < 3; f++) range_setup_rate(f, k[f]);
    for (int f = 0; f < 3; f++) begin
      dram.rate_mts = range_rate[f];
      range_geometry_at(range_rate[f]);
      range_compare_windows(range_rate[f]);
    end
    total = 0;
    for (int f = 0; f < 3; f++) begin
      range_use_rate(f, k[f]);
      train_job(f, f == 0);
      check_job(f);
      range_check_centres(f, "training", misses);
      total += misses;
    end
    foreach (order[i]) begin
      range_use_rate(order[i], k[order[i]]);
      range_restore(order[i]);
      range_check_centres(order[i], $sformatf("switch %0d", i), misses);
      total += misses;
      $display("switch %0d to set point %0d at %0d MT/s checked", i, order[i], range_rate[order[i]]);
    end

    // Shadow words of every set point after the last switch
    for (int f = 0; f < 3; f++)
    for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slot_defined(slot)) continue;
      apb_expect(shadow_addr(ch, f, slot), {16'h0, exp_shadow[f][ch][slot]}, 32'hFFFF_FFFF,
                 $sformatf("set point %0d shadow ch %0d slot %0d at the end", f, ch, slot));
    end
    apb_expect(REG_SP_VALID, 32'h7, 32'h7, "SP_VALID at the end");
    $display("rate switch: %0d trained words more than 2 taps from their true centres", total);
    if (total != 0) fail($sformatf("%0d trained words more than 2 taps from the true centre", total));
  endtask

  // ---------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------
  string range_test;
  event  range_go;
  event  range_done;

  initial begin
    forever begin
      @(range_go);
      case (range_test)
        "shadow_fill": range_shadow_fill();
        default: range_rate_switch(train_steps_arg());
      endcase
      ->range_done;
    end
  end

  task automatic range_tests(input string name, output bit ran);
    ran = name inside {"shadow_fill", "rate_switch"};
    if (ran) begin
      range_test = name;
      ->range_go;
      @(range_done);
    end
  endtask
