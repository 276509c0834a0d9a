  // ---------------------------------------------------------------------
  // TRACKING SCOREBOARD
  // ---------------------------------------------------------------------
  typedef enum int {
    TK_IDLE,
    TK_STARTED,
    TK_LSB,
    TK_MSB
  } tk_phase_e;

  typedef struct {
    logic [3:0] op;
    int         part;  // 1 LSB, 2 MSB of a tracking read, 0 other
  } tk_owed_t;

  bit          tk_on;        // scoreboard running
  bit          tk_known;     // model words known from a scored job, else rules only
  bit          tk_synced;    // model words match the active bank
  int          tk_fsp;
  int          tk_arm;       // set point whose expected words the next handshake leaves
  bit          tk_bus_live_prev;
  logic [NUM_LANES*128-1:0] tk_prev_wr;
  logic [ NUM_LANES*16-1:0] tk_prev_gate;
  logic [NUM_LANES*128-1:0] tk_prev_rd;
  logic [ NUM_LANES*16-1:0] tk_prev_wl;
  logic [  NUM_LANES*7-1:0] tk_prev_vref;
  logic [    NUM_CH*16-1:0] tk_prev_ca;

  // Per-cycle history, index 0 the current cycle
  logic [NUM_CH-1:0] tk_open_hist[4];
  bit                tk_wr_run_hist[4];
  bit                tk_gate_run_hist[4];

  // Measurements
  tk_phase_e   tk_phase        [NUM_CH];
  longint      tk_start_taken  [NUM_CH];
  longint      tk_drop_at      [NUM_CH];   // sample at which the start's drop is applied
  longint      tk_drop_offer   [NUM_CH];
  bit          tk_cancelled    [NUM_CH];
  int          tk_closed       [NUM_CH];
  int          tk_lsb          [NUM_CH];
  longint      tk_read_done    [NUM_CH];
  longint      tk_new_req_at   [NUM_CH];   // first rise of the request after the last read
  int          tk_unacked      [NUM_CH];   // cycles the request has been high without ack
  bit          tk_timed_out    [NUM_CH];   // the last request ended by its time-out
  longint      tk_giveup_at    [NUM_CH];   // last cycle the window had been closed for a give-up
  longint      tk_sure_from    [NUM_CH];   // write steps surely pending from this cycle
  longint      tk_req_low_at   [NUM_CH];
  longint      tk_req_low_by   [NUM_CH];
  bit          tk_req_low_seen [NUM_CH];
  longint      tk_steps_check  [NUM_CH];
  longint      tk_conv_until   [NUM_CH];   // end of the conversion's time bound
  longint      tk_last_op      [NUM_CH];
  tk_owed_t    tk_owed         [NUM_CH][$];
  bit          tk_rsp_mid      [NUM_CH];
  bit          tk_offer_on;
  longint      tk_offer_cycle;
  bit          tk_offer_read;   // oscillator read first offered in its measurement's turn
  int          tk_prev_xfer_ch;
  int          tk_prev_xfer_part;
  int          tk_open_wait;

  // Channels the closing pass handed to gate tracking while the job runs
  bit          tk_handed       [NUM_CH];
  longint      tk_handed_at    [NUM_CH];   // cycle of the channel's last re-centred word
  bit          tk_job_on;                  // a scored job runs
  longint      tk_job_last;                // cycle of the job's last training write, -1 unknown
  longint      tk_votes_done;              // last cycle whose gate samples were counted
  bit          tk_complete_prev;
  int          tk_job_wait;
  logic [NUM_LANES-1:0] tk_early_hist [8];
  logic [NUM_LANES-1:0] tk_late_hist  [8];
  logic [NUM_CH-1:0]    tk_job_qual_hist [4];  // gate steps may land without a window

  // Gate requests, per-cycle history as above
  logic [NUM_CH-1:0] tk_gate_on_hist  [4];
  logic [NUM_CH-1:0] tk_req_hist      [4];
  logic [NUM_CH-1:0] tk_ack_hist      [4];
  bit                tk_busy_hist     [4];
  bit                tk_osc_en_hist   [4];
  logic [NUM_CH-1:0] tk_gate_hold;             // model, in the last cycle evaluated
  longint      tk_gate_rise_at [NUM_CH];
  longint      tk_open_from    [NUM_CH];       // first cycle of the channel's open window
  int          tk_live_count;
  int          tk_osc_off_count;               // cycles since CTRL.TRACK_EN was last seen set

  // Forced oscillator counts, one per OSC_START of the channel
  int          tk_force        [NUM_CH][$];
  int          tk_force_now    [NUM_CH];

  // The device model latched its count at the transfer; the forced one replaces it before
  // the first MRR can be taken
  always @(negedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++)
      if (tk_force_now[ch] >= 0) begin
        dram.osc_count[ch] = 15'(tk_force_now[ch]);
        tk_force_now[ch]   = -1;
      end
  end

  // Counts
  int          tk_write_ops;
  int          tk_gate_ops;
  int          tk_reads;
  int          tk_rejects;
  int          tk_gate_fired;
  int          tk_cancels;
  int          tk_job_gate_ops;
  int          tk_gate_raises;
  int          tk_gate_timeouts;
  int          tk_gate_giveups;
  int          tk_req_checked;
  int          tk_gate_wait_worst;             // pending to applied, gate requests only
  longint      tk_last_gate_at;
  bit          tk_debug;
  int          phase_wanted_q[2] = '{TK_STARTED, TK_MSB};

  function automatic int tk_reg(logic [15:0] addr);
    int value;
    void'(mrw_model_reg_read(int'(addr), value));
    return value;
  endfunction

  function automatic logic [15:0] tk_osc_cfg_addr(int f);
    return 16'(32'(REG_FSP2_BASE) + 32'h10 * f + 32'hC);
  endfunction

  function automatic int tk_rsp_beats(logic [3:0] op);
    case (op)
      CMD_MRR, CMD_CBT_PAT, CMD_WL_PULSE: return 1;
      CMD_FIFO_RD, CMD_RDQ_CAL, CMD_GATE_PROBE: return 2;
      default: return 0;
    endcase
  endfunction

  function automatic int tk_linear(logic [15:0] word);
    return int'(word[15:8]) * T + int'(word[7:0]);
  endfunction

  function automatic logic [15:0] tk_wr_bus(int ch, int lane, int b);
    return trim_wr_dq[((ch*L+lane)*8+b)*16+:16];
  endfunction

  // Scoreboard on, model words from the expected words of set point f (known) or none
  function automatic void tk_begin(int f, bit known);
    tk_fsp   = f;
    tk_known = known;
    mrw_model_track_stop(1, 1);
    if (known)
      for (int ch = 0; ch < NUM_CH; ch++)
        for (int slot = 0; slot < SLOTS; slot++)
          mrw_model_track_set_word(ch, slot, int'(exp_word[f][ch][slot]));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      tk_phase[ch]        = TK_IDLE;
      tk_cancelled[ch]    = 0;
      tk_drop_at[ch]      = -1;
      tk_req_low_at[ch]   = -1;
      tk_req_low_by[ch]   = -1;
      tk_steps_check[ch]  = -1;
      tk_sure_from[ch]    = -1;
    end
    mrw_model_track_clear_flags();
    tk_synced = dfi_init_complete === 1'b1;
    tk_arm    = -1;
    tk_on     = 1;
  endfunction

  // Model words of the active bank from words of the slots, e.g. a set point's defaults
  function automatic void tk_begin_words(int f, logic [15:0] words[NUM_CH][SLOTS]);
    tk_begin(f, 0);
    tk_known = 1;
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++)
        mrw_model_track_set_word(ch, slot, int'(words[ch][slot]));
  endfunction

  function automatic void tk_end();
    tk_on     = 0;
    tk_synced = 0;
  endfunction

  // After the next handshake the model takes the words of the scored job
  function automatic void tk_begin_job(int f);
    tk_begin(f, 0);
    tk_known = 1;
    tk_arm   = -2;
  endfunction

  // Called by the job scoreboard at the start and end of every scored job
  function automatic void tk_job_begin();
    tk_job_on   = 1;
    tk_job_last = -1;
    for (int ch = 0; ch < NUM_CH; ch++) tk_handed[ch] = 0;
  endfunction

  function automatic void tk_job_end(longint at);
    tk_job_last = at;
  endfunction

  function automatic bit tk_job_running(longint at);
    return tk_job_on && (tk_job_last < 0 || at <= tk_job_last + 3);
  endfunction

  function automatic int tk_handed_mask();
    int mask;
    mask = 0;
    for (int ch = 0; ch < NUM_CH; ch++) if (tk_handed[ch]) mask |= 1 << ch;
    return mask;
  endfunction

  // The closing pass handed ch over after its training write in cycle at. The model starts
  // from the job's words, and the samples of the cycles already passed are counted now.
  function automatic void tk_handover(int ch, longint at);
    int ctrl;
    int fired;
    if (ch < 0 || ch >= NUM_CH) return;
    if (tk_votes_done - at > 7) begin
      fail($sformatf("ch %0d: hand-over of cycle %0d seen in cycle %0d, too late to count its samples",
                     ch, at, cycle));
      return;
    end
    for (int slot = 0; slot < SLOTS; slot++)
      mrw_model_track_set_word(ch, slot, mrw_model_job_word(ch, slot));
    void'(mrw_model_track_gate_cycle_mask(at, 1 << ch, 0, 0, 0));
    tk_handed[ch]    = 1;
    tk_handed_at[ch] = at;
    ctrl             = tk_reg(REG_CTRL);
    for (longint c = at + 1; c <= tk_votes_done; c++) begin
      fired = mrw_model_track_gate_cycle_mask(c, 1 << ch, (ctrl[2] && fault !== 1'b1) ? 1 << ch : 0,
                                              int'(tk_early_hist[c%8]), int'(tk_late_hist[c%8]));
      if (fired != 0) $display("[%0d] ch %0d: gate step pending at the hand-over", cycle, ch);
    end
    $display("[%0d] ch %0d handed to gate tracking after the training write of cycle %0d", cycle, ch, at);
  endfunction

  // Owed responses are followed at every cycle, so the queue stays aligned over jobs
  function automatic void tk_commands();
    int ch;
    int part;
    if (cmd_req_valid === 1'b1 && !tk_offer_on) begin
      tk_offer_on    = 1;
      tk_offer_cycle = cycle;
      ch             = int'(cmd_req_ch);
      tk_offer_read  = 0;
      if (tk_on && tk_synced && ch < NUM_CH) begin
        bit tracking;
        tracking = cmd_req_op == CMD_OSC_START ||
            (cmd_req_op == CMD_MRR && (cmd_req_mr_addr == mrt_addr[MRT_OSC_LSB] ||
                                       cmd_req_mr_addr == mrt_addr[MRT_OSC_MSB]));
        if (tracking && !tk_open_hist[0][ch])
          fail($sformatf("ch %0d: tracking command op %0d first offered with the window closed",
                         ch, cmd_req_op));
        if (cmd_req_op == CMD_OSC_START) begin
          if (tk_phase[ch] != TK_IDLE)
            fail($sformatf("ch %0d: OSC_START offered during a measurement", ch));
          tk_drop_offer[ch] = cycle;
          tk_drop_at[ch]    = cycle + 2;
          if (tk_debug)
            $display("[%0d] tk: ch %0d OSC_START offered, write steps 0x%0h pending", cycle, ch,
                     mrw_model_track_write_pending(ch));
        end
        tk_offer_read = cmd_req_op == CMD_MRR &&
            ((cmd_req_mr_addr == mrt_addr[MRT_OSC_LSB] && tk_phase[ch] == TK_STARTED) ||
             (cmd_req_mr_addr == mrt_addr[MRT_OSC_MSB] && tk_phase[ch] == TK_LSB));
        if (cmd_req_op == CMD_MRR && cmd_req_mr_addr == mrt_addr[MRT_OSC_LSB] &&
            tk_phase[ch] == TK_STARTED &&
            cycle - tk_start_taken[ch] < longint'(tk_reg(fsp_addr(tk_fsp, FSP_TRACK_CFG)) >>> 16))
          fail($sformatf("ch %0d: OSC_LSB read offered %0d cycles after OSC_START, OSC_RUNTIME %0d",
                         ch, cycle - tk_start_taken[ch],
                         tk_reg(fsp_addr(tk_fsp, FSP_TRACK_CFG)) >>> 16));
      end
    end
    if (cmd_req_valid !== 1'b1 || cmd_req_ready !== 1'b1) return;
    tk_offer_on = 0;
    ch          = int'(cmd_req_ch);
    part        = 0;
    if (ch >= NUM_CH) return;
    if (tk_on && tk_synced) begin
      if (cmd_req_op == CMD_OSC_START) begin
        // A start left on offer by a give-up begins no measurement. Otherwise the give-up
        // count goes on from the window the start was offered in.
        if (tk_giveup_at[ch] >= tk_offer_cycle) begin
          $display("[%0d] ch %0d: OSC_START of a given-up measurement taken, on offer since cycle %0d",
                   cycle, ch, tk_offer_cycle);
        end else begin
          tk_phase[ch]       = TK_STARTED;
          tk_start_taken[ch] = cycle;
          tk_cancelled[ch]   = 0;
        end
        if (tk_force[ch].size() > 0) tk_force_now[ch] = tk_force[ch].pop_front();
      end else if (cmd_req_op == CMD_MRR && cmd_req_mr_addr == mrt_addr[MRT_OSC_LSB]) begin
        // A read first offered before its measurement was cancelled stays on offer until it
        // is taken. Its response is not converted, and no read of that measurement follows.
        if (tk_phase[ch] == TK_IDLE && tk_offer_read) begin
          $display("[%0d] ch %0d: OSC_LSB read of a cancelled measurement taken, on offer since cycle %0d",
                   cycle, ch, tk_offer_cycle);
        end else begin
          if (tk_phase[ch] != TK_STARTED)
            fail($sformatf("ch %0d: OSC_LSB read without its OSC_START", ch));
          tk_phase[ch] = TK_LSB;
          part         = 1;
        end
      end else if (cmd_req_op == CMD_MRR && cmd_req_mr_addr == mrt_addr[MRT_OSC_MSB]) begin
        if (tk_prev_xfer_ch != ch || tk_prev_xfer_part != 1)
          fail($sformatf("ch %0d: a command came between the two oscillator reads", ch));
        if (tk_phase[ch] == TK_IDLE && tk_offer_read) begin
          $display("[%0d] ch %0d: OSC_MSB read of a cancelled measurement taken, on offer since cycle %0d",
                   cycle, ch, tk_offer_cycle);
        end else begin
          if (tk_phase[ch] != TK_LSB)
            fail($sformatf("ch %0d: OSC_MSB read without its OSC_LSB read", ch));
          tk_phase[ch] = TK_MSB;
          part         = 2;
        end
      end
    end
    if (tk_debug)
      $display("[%0d] tk: ch %0d op %0d addr 0x%02h part %0d phase %0d", cycle, ch, cmd_req_op,
               cmd_req_mr_addr, part, tk_phase[ch]);
    tk_prev_xfer_ch   = ch;
    tk_prev_xfer_part = part;
    if (tk_rsp_beats(cmd_req_op) > 0) tk_owed[ch].push_back('{op: cmd_req_op, part: part});
  endfunction

  // Check, conversion and steps of a read whose second MRR is back
  function automatic void tk_convert(int ch, int lsb, int msb);
    int info[6];
    int mask;
    string steps;
    mrw_model_track_config(tk_reg(fsp_addr(tk_fsp, FSP_TRACK_CFG)),
                           tk_reg(fsp_addr(tk_fsp, FSP_OSC_K)), tk_reg(tk_osc_cfg_addr(tk_fsp)));
    if (!tk_known) begin
      tk_phase[ch] = TK_IDLE;
      return;
    end
    mask = mrw_model_track_read(ch, lsb, msb, info);
    tk_reads++;
    tk_read_done[ch]  = cycle;
    tk_new_req_at[ch] = -1;
    tk_conv_until[ch] = mask > 0 ? cycle + 48 * NUM_CH : -1;
    if (mask < 0) begin
      tk_rejects++;
      tk_req_low_at[ch] = cycle + 5;
      $display("[%0d] ch %0d: count %0d, baseline %0d rejected", cycle, ch, info[0], info[1]);
    end else begin
      steps = "";
      for (int lane = 0; lane < L; lane++)
        steps = {steps, $sformatf(" %0d", mrw_model_track_pending(ch, lane, 0))};
      $display("[%0d] ch %0d: count %0d, baseline %0d, E(n) %0d, E(b) %0d, desired %0d, steps%s",
               cycle, ch, info[0], info[1], $unsigned(info[2]), $unsigned(info[3]), info[4], steps);
      for (int lane = 0; lane < L; lane++) begin
        int step;
        bit railed;
        step   = mrw_model_track_pending(ch, lane, 0);
        railed = step != 0;
        for (int b = 0; b < 8; b++) begin
          int position;
          position = tk_linear(16'(mrw_model_track_word(ch, lane * SLOTS_PER_LANE + SLOT_WR_DQ0 + b)));
          if ((step < 0 && position > 0) || (step > 0 && position < 256 * T - 1)) railed = 0;
        end
        if (railed)
          fail($sformatf("ch %0d lane %0d: write step %0d into words at their limit, which the trim bus cannot show",
                         ch, lane, step));
      end
      if (mask == 0) begin
        tk_req_low_by[ch]   = cycle + 48 * NUM_CH;
        tk_req_low_seen[ch] = 0;
      end else begin
        tk_sure_from[ch]   = cycle + 48 * NUM_CH;
        tk_steps_check[ch] = cycle + 48 * NUM_CH;
        tk_last_op[ch]     = -1;
      end
    end
    tk_phase[ch] = TK_IDLE;
  endfunction

  function automatic void tk_responses();
    int       ch;
    tk_owed_t owed;
    if (cmd_rsp_valid !== 1'b1) return;
    ch = int'(cmd_rsp_ch);
    if (ch >= NUM_CH) return;
    if (!tk_rsp_mid[ch]) begin
      if (tk_owed[ch].size() == 0) return;
      owed = tk_owed[ch].pop_front();
      if (tk_debug)
        $display("[%0d] tk: ch %0d response op %0d part %0d phase %0d, %0d owed left", cycle, ch,
                 owed.op, owed.part, tk_phase[ch], tk_owed[ch].size());
      if (tk_on && tk_synced && owed.part == 1) tk_lsb[ch] = int'(cmd_rsp_data[7:0]);
      if (tk_on && tk_synced && owed.part == 2 && tk_phase[ch] == TK_MSB) begin
        if (tk_cancelled[ch]) begin
          tk_cancels++;
          tk_phase[ch] = TK_IDLE;
          $display("[%0d] ch %0d: read cancelled by the closed window", cycle, ch);
        end else begin
          tk_convert(ch, tk_lsb[ch], int'(cmd_rsp_data[7:0]));
        end
      end
    end
    tk_rsp_mid[ch] = cmd_rsp_last !== 1'b1;
  endfunction

  // Priority of a lane operation: channel, lane, then gate before write
  function automatic int tk_key(int ch, int lane, bit gate);
    return (ch * L + lane) * 2 + (gate ? 0 : 1);
  endfunction

  function automatic bit tk_sure_pending(int ch, int lane, bit gate, longint at);
    if (mrw_model_track_pending(ch, lane, gate) == 0) return 0;
    if (gate) return mrw_model_track_gate_since(ch, lane) <= at - 2;
    // A request raised after the read is a new measurement's or a gate request's. The new
    // measurement drops the steps in the cycle after its window is first seen open.
    return tk_sure_from[ch] >= 0 && tk_sure_from[ch] <= at &&
        !(tk_new_req_at[ch] >= 0 && tk_new_req_at[ch] <= at);
  endfunction

  // One lane operation applied in cycle at, seen now on the trim bus
  function automatic void tk_operation(int ch, int lane, bit gate, longint at);
    int step;
    int seen;
    string what;
    bit job_op;
    what   = $sformatf("ch %0d lane %0d %s step applied in cycle %0d", ch, lane,
                       gate ? "gate" : "write", at);
    job_op = gate && tk_job_qual_hist[2][ch];
    if (job_op) what = {what, " during the job"};
    if (!job_op) begin
      if (!tk_open_hist[2][ch]) fail($sformatf("%s: window closed in that cycle", what));
      if (gate ? !(tk_gate_run_hist[2] || tk_gate_run_hist[1] || tk_gate_run_hist[3]) :
                 !(tk_wr_run_hist[2] || tk_wr_run_hist[1] || tk_wr_run_hist[3]))
        fail($sformatf("%s: its loop is not running", what));
    end
    for (int c = 0; c < NUM_CH; c++)
      for (int l = 0; l < L; l++)
        for (int g = 0; g < 2; g++)
          if (tk_key(c, l, g == 0) < tk_key(ch, lane, gate) &&
              ((tk_open_hist[2][c] && (g == 0 ? tk_gate_run_hist[2] : tk_wr_run_hist[2])) ||
               (g == 0 && tk_job_qual_hist[2][c] && gj_quiet(c, at))) &&
              tk_sure_pending(c, l, g == 0, at))
            fail($sformatf("%s before the pending %s step of ch %0d lane %0d", what,
                           g == 0 ? "gate" : "write", c, l));

    if (gate) begin
      longint since;
      seen  = tk_linear(trim_gate[(ch*L+lane)*16+:16]) - tk_linear(tk_prev_gate[(ch*L+lane)*16+:16]);
      since = mrw_model_track_gate_since(ch, lane);
      step  = mrw_model_track_apply(ch, lane, 1, at);
      tk_gate_ops++;
      tk_last_gate_at = at;
      if (step == 0) begin
        fail($sformatf("%s: the model has no gate step pending (moved %0d)", what, seen));
        return;
      end
      if (job_op) begin
        tk_job_gate_ops++;
        if (mrw_model_job_gate_step(ch, lane, step) < 0)
          fail($sformatf("%s: the job model has not handed the channel over", what));
        $display("[%0d] %s: %0d", cycle, what, step);
      end else begin
        if (at - since > tk_gate_wait_worst) tk_gate_wait_worst = int'(at - since);

        // Alone, a gate step goes in the first cycles of the window its request opened
        if (!tk_osc_en_hist[2] && !tk_osc_en_hist[3] &&
            at > ((since > tk_open_from[ch]) ? since : tk_open_from[ch]) + 2 * NUM_LANES)
          fail($sformatf("%s: pending from cycle %0d, window open from cycle %0d", what, since,
                         tk_open_from[ch]));
      end
      if ((tk_known || job_op) && trim_gate[(ch*L+lane)*16+:16] !==
                      16'(mrw_model_track_word(ch, lane * SLOTS_PER_LANE + SLOT_GATE)))
        fail($sformatf("%s: gate 0x%04h, model 0x%04h (step %0d)", what,
                       trim_gate[(ch*L+lane)*16+:16],
                       mrw_model_track_word(ch, lane * SLOTS_PER_LANE + SLOT_GATE), step));
      if (!tk_known && seen != step)
        fail($sformatf("%s: gate moved %0d, model step %0d", what, seen, step));
      return;
    end

    tk_write_ops++;
    if (!tk_known) begin
      seen = tk_linear(tk_wr_bus(ch, lane, 0)) - tk_linear(tk_prev_wr[((ch*L+lane)*8)*16+:16]);
      for (int b = 1; b < 8; b++)
        if (tk_linear(tk_wr_bus(ch, lane, b)) - tk_linear(tk_prev_wr[((ch*L+lane)*8+b)*16+:16]) != seen)
          fail($sformatf("%s: the write DQ words of the lane moved by different steps", what));
      if (seen == 0 || seen > 4 || seen < -4) fail($sformatf("%s: step %0d", what, seen));
      return;
    end
    step = mrw_model_track_apply(ch, lane, 0, at);
    if (step == 0) begin
      fail($sformatf("%s: the model has no write step pending", what));
      return;
    end
    for (int b = 0; b < 8; b++)
      if (tk_wr_bus(ch, lane, b) !== 16'(mrw_model_track_word(ch, lane * SLOTS_PER_LANE + SLOT_WR_DQ0 + b)))
        fail($sformatf("%s: DQ %0d 0x%04h, model 0x%04h (step %0d)", what, b, tk_wr_bus(ch, lane, b),
                       mrw_model_track_word(ch, lane * SLOTS_PER_LANE + SLOT_WR_DQ0 + b), step));
    tk_last_op[ch]    = at;
    tk_conv_until[ch] = -1;
    $display("[%0d] %s: %0d", cycle, what, step);
    if (tk_sure_from[ch] < 0 || tk_sure_from[ch] > at + 1) tk_sure_from[ch] = at + 1;
    if (mrw_model_track_write_pending(ch) == 0) begin
      tk_req_low_at[ch]  = at + 3;
      tk_steps_check[ch] = -1;
      tk_sure_from[ch]   = -1;
    end
  endfunction

  // Lane operations seen on the trim bus, two cycles after they were applied
  function automatic void tk_bus();
    int ops;
    ops = 0;
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int lane = 0; lane < L; lane++) begin
        bit gate_moved;
        bit wr_moved;
        gate_moved = trim_gate[(ch*L+lane)*16+:16] !== tk_prev_gate[(ch*L+lane)*16+:16];
        wr_moved   = trim_wr_dq[(ch*L+lane)*128+:128] !== tk_prev_wr[(ch*L+lane)*128+:128];
        if (gate_moved) begin
          tk_operation(ch, lane, 1, cycle - 2);
          ops++;
        end
        if (wr_moved) begin
          tk_operation(ch, lane, 0, cycle - 2);
          ops++;
        end
      end
    if (ops > 1) fail($sformatf("%0d lane operations applied in cycle %0d", ops, cycle - 2));
    if (tk_prev_rd !== trim_rd_dq || tk_prev_wl !== trim_wl_dqs || tk_prev_vref !== trim_rd_vref ||
        tk_prev_ca !== trim_ca_dly)
      fail("a trim other than write DQ and gate moved while tracking");
  endfunction

  // Gate steps of handed-over channels while the job runs. A channel's gate words are no
  // longer written by the job, and its own last word is on the bus well before any step
  // could land.
  function automatic void tk_job_bus();
    int ops;
    ops = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!tk_handed[ch] || cycle < tk_handed_at[ch] + 8) continue;
      for (int lane = 0; lane < L; lane++)
        if (trim_gate[(ch*L+lane)*16+:16] !== tk_prev_gate[(ch*L+lane)*16+:16]) begin
          tk_operation(ch, lane, 1, cycle - 2);
          ops++;
        end
    end
    if (ops > 1) fail($sformatf("%0d gate steps applied in cycle %0d of the job", ops, cycle - 2));
  endfunction

  // Gate request of every channel in the cycle two back, whose lane operations are known
  // now. With oscillator tracking off the request is the gate's alone and is compared
  // cycle by cycle.
  function automatic void tk_gate_requests();
    longint at;
    int     gate_wait;
    int     resp;
    int     flags;
    at   = cycle - 2;
    gate_wait = tk_reg(tk_osc_cfg_addr(tk_fsp)) >>> 16;
    resp = tk_reg(fsp_addr(tk_fsp, FSP_UPD_CFG)) & 32'hFFF;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bit measuring;
      bit alone;
      measuring = tk_osc_en_hist[2] && (tk_phase[ch] != TK_IDLE ||
                                        mrw_model_track_write_pending(ch) != 0 || tk_req_hist[2][ch]);
      flags = mrw_model_track_gate_request(ch, at, int'(tk_gate_on_hist[2][ch]), int'(tk_busy_hist[2]),
                                           int'(tk_open_hist[2][ch]), int'(tk_ack_hist[2][ch]),
                                           int'(measuring), gate_wait, resp);
      tk_gate_hold[ch] = flags[0];
      if (flags[2]) begin
        tk_gate_raises++;
        tk_gate_rise_at[ch] = at + 1;
        if (tk_debug) $display("[%0d] tk: ch %0d gate request held from cycle %0d", cycle, ch, at);
      end
      if (flags[3]) tk_gate_timeouts++;
      if (flags[4]) begin
        tk_gate_giveups++;
        $display("[%0d] ch %0d: window given up in cycle %0d with a gate step waiting", cycle, ch, at);
      end
      // A measurement's request may outlive TRACK_EN by a few cycles
      alone = tk_on && tk_synced && tk_live_count > 4 && tk_osc_off_count > 16 &&
          tk_phase[ch] == TK_IDLE &&
          mrw_model_track_write_pending(ch) == 0 && !tk_busy_hist[0] && !tk_busy_hist[3];
      for (int i = 0; i < 4; i++)
        if (tk_osc_en_hist[i] || tk_gate_on_hist[i][ch] != tk_gate_on_hist[2][ch]) alone = 0;
      if (alone) begin
        tk_req_checked++;
        if (tk_req_hist[2][ch] != flags[1])
          fail($sformatf("ch %0d: dfi_phyupd_req %0d in cycle %0d, the gate request rule gives %0d (GATE_WAIT %0d, TPHYUPD_RESP %0d)",
                         ch, tk_req_hist[2][ch], at, flags[1], gate_wait, resp));
      end
    end
  endfunction

  // The measurement's request may stay up for a gate request
  function automatic bit tk_gate_involved(int ch);
    if (tk_gate_hold[ch] || cycle - tk_last_gate_at < 8) return 1;
    for (int lane = 0; lane < L; lane++) if (mrw_model_track_pending(ch, lane, 1) != 0) return 1;
    return 0;
  endfunction

  function automatic void tk_snapshot();
    tk_prev_wr   = trim_wr_dq;
    tk_prev_gate = trim_gate;
    tk_prev_rd   = trim_rd_dq;
    tk_prev_wl   = trim_wl_dqs;
    tk_prev_vref = trim_rd_vref;
    tk_prev_ca   = trim_ca_dly;
  endfunction

  always @(posedge clk) begin
    logic [NUM_CH-1:0] open;
    logic [NUM_CH-1:0] job_run;
    logic [NUM_CH-1:0] job_qual;
    logic [NUM_CH-1:0] gate_on;
    int                ctrl;
    bit                bus_live;
    bit                wr_run;
    bit                gate_run;
    bit                busy;
    int                early;
    int                late;
    int                resp;
    int                fired;
    open = (dfi_ctrlupd_req & dfi_ctrlupd_ack) | (dfi_phyupd_req & dfi_phyupd_ack);
    for (int i = 3; i > 0; i--) begin
      tk_open_hist[i]     = tk_open_hist[i-1];
      tk_wr_run_hist[i]   = tk_wr_run_hist[i-1];
      tk_gate_run_hist[i] = tk_gate_run_hist[i-1];
      tk_job_qual_hist[i] = tk_job_qual_hist[i-1];
      tk_gate_on_hist[i]  = tk_gate_on_hist[i-1];
      tk_req_hist[i]      = tk_req_hist[i-1];
      tk_ack_hist[i]      = tk_ack_hist[i-1];
      tk_busy_hist[i]     = tk_busy_hist[i-1];
      tk_osc_en_hist[i]   = tk_osc_en_hist[i-1];
    end
    ctrl     = tk_reg(REG_CTRL);
    busy     = dfi_init_complete !== 1'b1 || dfi_init_start === 1'b1;
    wr_run   = ctrl[1] && dfi_init_complete === 1'b1 && fault !== 1'b1;
    gate_run = ctrl[2] && dfi_init_complete === 1'b1 && fault !== 1'b1;

    // Handed-over channels run their gate loop through the rest of the handshake, and their
    // steps land without a window while the job runs
    job_run  = '0;
    job_qual = '0;
    for (int ch = 0; ch < NUM_CH; ch++)
      if (tk_handed[ch] && dfi_init_complete !== 1'b1 && ctrl[2] && fault !== 1'b1) begin
        job_run[ch]  = 1'b1;
        job_qual[ch] = tk_job_running(cycle);
      end
    gate_on = gate_run ? '1 : job_run;
    for (int ch = 0; ch < NUM_CH; ch++) if (open[ch] && !tk_open_hist[1][ch]) tk_open_from[ch] = cycle;
    tk_open_hist[0]     = open;
    tk_wr_run_hist[0]   = wr_run;
    tk_gate_run_hist[0] = gate_run;
    tk_job_qual_hist[0] = job_qual;
    tk_gate_on_hist[0]  = gate_on;
    tk_req_hist[0]      = dfi_phyupd_req;

    // Request rises and time-outs
    resp = tk_reg(fsp_addr(tk_fsp, FSP_UPD_CFG)) & 32'hFFF;
    if (resp < 1) resp = 1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (dfi_phyupd_req[ch] === 1'b1 && !tk_req_hist[1][ch]) begin
        tk_timed_out[ch] = 0;
        if (tk_new_req_at[ch] < 0 && tk_read_done[ch] >= 0) tk_new_req_at[ch] = cycle;
      end
      if (dfi_phyupd_req[ch] !== 1'b1 && tk_req_hist[1][ch] && tk_unacked[ch] >= resp)
        tk_timed_out[ch] = 1;
      tk_unacked[ch] = (dfi_phyupd_req[ch] === 1'b1 && dfi_phyupd_ack[ch] !== 1'b1) ?
          tk_unacked[ch] + 1 : 0;
    end
    tk_ack_hist[0]      = dfi_phyupd_ack;
    tk_busy_hist[0]     = busy;
    tk_osc_en_hist[0]   = ctrl[1];
    tk_osc_off_count    = ctrl[1] ? 0 : tk_osc_off_count + 1;
    early = 0;
    late  = 0;
    for (int unit = 0; unit < NUM_LANES; unit++) begin
      early[unit] = phy_gate_early[unit] === 1'b1;
      late[unit]  = phy_gate_late[unit] === 1'b1;
    end
    tk_early_hist[cycle%8] = NUM_LANES'(early);
    tk_late_hist[cycle%8]  = NUM_LANES'(late);

    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        tk_owed[ch].delete();
        tk_rsp_mid[ch] = 0;
        tk_handed[ch]  = 0;
      end
      tk_offer_on = 0;
      tk_synced   = 0;
      tk_job_on   = 0;
    end else begin
      // Safe-state entry ends the job and its hand-overs
      if (fault === 1'b1) for (int ch = 0; ch < NUM_CH; ch++) tk_handed[ch] = 0;

      // Loads reach the trim bus only after dfi_init_start falls or at a fault
      if (tk_synced && (fault === 1'b1 || (dfi_init_complete !== 1'b1 && dfi_init_start !== 1'b1))) begin
        tk_synced = 0;
        if (tk_on) $display("[%0d] tracking scoreboard paused for a load", cycle);
      end
      if (tk_on && !tk_synced && (!tk_known || tk_arm != -1) && dfi_init_complete === 1'b1 &&
          fault !== 1'b1) begin
        tk_synced = 1;

        // Gate loops of handed-over channels go on without a break
        mrw_model_track_stop(1, 0);
        void'(mrw_model_track_gate_cycle_mask(cycle, ~tk_handed_mask(), 0, 0, 0));
        if (tk_arm >= 0) begin
          tk_fsp = tk_arm;
          for (int ch = 0; ch < NUM_CH; ch++)
            for (int slot = 0; slot < SLOTS; slot++)
              mrw_model_track_set_word(ch, slot, int'(exp_word[tk_arm][ch][slot]));
          tk_arm = -1;
        end else if (tk_arm == -2) begin
          for (int ch = 0; ch < NUM_CH; ch++)
            for (int slot = 0; slot < SLOTS; slot++)
              mrw_model_track_set_word(ch, slot, mrw_model_job_word(ch, slot));
          tk_arm = -1;
        end
        for (int ch = 0; ch < NUM_CH; ch++) tk_phase[ch] = TK_IDLE;
        tk_live_count = 0;
      end
      bus_live = tk_on && tk_synced;
      tk_live_count++;

      if (bus_live && tk_bus_live_prev) begin
        // Drops of the starts offered two cycles ago, after the operations before them
        tk_bus();
        for (int ch = 0; ch < NUM_CH; ch++)
          if (tk_drop_at[ch] == cycle) begin
            mrw_model_track_start(ch);
            tk_drop_at[ch]     = -1;
            tk_steps_check[ch] = -1;
            tk_sure_from[ch]   = -1;
          end
      end else if (tk_handed_mask() != 0) begin
        tk_job_bus();
      end
      tk_commands();
      tk_responses();

      // Gate votes of this cycle, every channel while tracking runs, else the handed-over ones
      fired = 0;
      // A gate step applied in the cycle dfi_init_start is first seen reaches the bus two
      // cycles later, so the model keeps its pending steps one cycle into the handshake,
      // with no sample counted, and drops them after that step has been matched
      if (bus_live && !gate_run && tk_gate_run_hist[1] && ctrl[2] && fault !== 1'b1 &&
          dfi_init_complete !== 1'b1)
        fired = mrw_model_track_gate_cycle(cycle, 1, 0, 0);
      else if (bus_live)
        fired = mrw_model_track_gate_cycle(cycle, gate_run, early, late);
      else if (tk_handed_mask() != 0)
        fired = mrw_model_track_gate_cycle_mask(cycle, tk_handed_mask(), int'(job_run), early, late);
      tk_votes_done = cycle;
      for (int unit = 0; unit < NUM_LANES; unit++)
        if (fired[unit]) begin
          tk_gate_fired++;
          $display("[%0d] ch %0d lane %0d: gate step %0d pending", cycle, unit / L, unit % L,
                   mrw_model_track_pending(unit / L, unit % L, 1));
        end
      if (bus_live || tk_handed_mask() != 0) tk_gate_requests();

      // Every surely pending gate step of a handed-over channel lands while the job runs
      if (!bus_live && job_qual != '0) begin
        bit waiting;
        waiting = 0;
        for (int ch = 0; ch < NUM_CH; ch++)
          for (int lane = 0; lane < L; lane++)
            if (job_qual[ch] && tk_sure_pending(ch, lane, 1, cycle)) waiting = 1;
        tk_job_wait = waiting ? tk_job_wait + 1 : 0;
        if (tk_job_wait == 64 + 2 * NUM_LANES)
          fail("gate steps of handed-over channels pending for 64 cycles of the job without a lane operation");
      end else begin
        tk_job_wait = 0;
      end

      // The register model sees a CTRL write up to a cycle away from the block, so pending
      // write steps are dropped once the loop has been off for three samples
      if (bus_live) begin
        if (!wr_run && !tk_wr_run_hist[1] && !tk_wr_run_hist[2]) begin
          mrw_model_track_stop(1, 0);
          for (int ch = 0; ch < NUM_CH; ch++) begin
            if (tk_debug && tk_phase[ch] != TK_IDLE)
              $display("[%0d] tk: ch %0d measurement in phase %0d cancelled, the loop is off", cycle,
                       ch, tk_phase[ch]);
            tk_phase[ch]       = TK_IDLE;
            tk_steps_check[ch] = -1;
            tk_sure_from[ch]   = -1;
            tk_conv_until[ch]  = -1;
          end
        end

        // Request drop times and reads cancelled by a closed window
        resp = tk_reg(fsp_addr(tk_fsp, FSP_UPD_CFG)) & 32'hFFF;
        if (resp < 1) resp = 1;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          tk_closed[ch] = open[ch] ? 0 : tk_closed[ch] + 1;
          if (tk_conv_until[ch] >= cycle && tk_closed[ch] == resp + 2 && wr_run &&
              tk_wr_run_hist[1] && tk_wr_run_hist[2]) begin
            fail($sformatf("ch %0d: window closed %0d cycles during a conversion, which may or may not have been cut; the stimulus must not do this",
                           ch, resp + 2));
            tk_conv_until[ch] = -1;
          end
          if (tk_closed[ch] == resp + 3) tk_giveup_at[ch] = cycle;
          if (tk_closed[ch] >= resp + 3) begin
            if (tk_phase[ch] == TK_MSB) begin
              tk_cancelled[ch] = 1;
            end else if (tk_phase[ch] != TK_IDLE) begin
              tk_phase[ch] = TK_IDLE;
              tk_cancels++;
              $display("[%0d] ch %0d: measurement ended by the closed window before its read", cycle, ch);
            end
          end
          if (tk_req_low_at[ch] == cycle) begin
            if (dfi_phyupd_req[ch] !== 1'b0 && !tk_gate_involved(ch) && tk_new_req_at[ch] < 0)
              fail($sformatf("ch %0d: dfi_phyupd_req still high after its measurement ended", ch));
            tk_req_low_at[ch] = -1;
          end
          if (tk_req_low_by[ch] >= 0) begin
            if (dfi_phyupd_req[ch] !== 1'b1 || tk_gate_involved(ch)) tk_req_low_seen[ch] = 1;
            if (tk_req_low_by[ch] == cycle) begin
              if (!tk_req_low_seen[ch])
                fail($sformatf("ch %0d: request held %0d cycles after a read with no step", ch,
                               48 * NUM_CH));
              tk_req_low_by[ch] = -1;
            end
          end
          if (tk_steps_check[ch] == cycle) begin
            if (mrw_model_track_write_pending(ch) != 0 && tk_last_op[ch] < 0 &&
                dfi_phyupd_req[ch] !== 1'b1 && tk_closed[ch] < resp && !tk_timed_out[ch])
              fail($sformatf("ch %0d: request dropped %0d cycles after the read, steps 0x%0h pending",
                             ch, 48 * NUM_CH, mrw_model_track_write_pending(ch)));
            tk_steps_check[ch] = -1;
          end
        end

        // Surely pending steps go in an open window
        if (open != '0 && tk_known) begin
          bit waiting;
          waiting = 0;
          for (int ch = 0; ch < NUM_CH; ch++)
            for (int lane = 0; lane < L; lane++)
              if (open[ch] && ((gate_run && tk_sure_pending(ch, lane, 1, cycle)) ||
                               (wr_run && tk_sure_pending(ch, lane, 0, cycle))))
                waiting = 1;
          tk_open_wait = waiting ? tk_open_wait + 1 : 0;
          if (tk_open_wait == 64 + 2 * NUM_LANES)
            fail("steps pending for 64 cycles of an open window without a lane operation");
        end else begin
          tk_open_wait = 0;
        end
      end
      if (bus_live && (trim_gate !== tk_prev_gate || trim_wr_dq !== tk_prev_wr)) tk_open_wait = 0;
      if (trim_gate !== tk_prev_gate) tk_job_wait = 0;
      tk_snapshot();
      tk_bus_live_prev = bus_live;

      // The handshake's end returns handed-over channels to the usual rules
      if (dfi_init_complete === 1'b1 && !tk_complete_prev) begin
        for (int ch = 0; ch < NUM_CH; ch++) tk_handed[ch] = 0;
        tk_job_on = 0;
      end
    end
    tk_complete_prev = dfi_init_complete === 1'b1;
  end

  initial begin
    tk_on             = 0;
    tk_known          = 0;
    tk_synced         = 0;
    tk_fsp            = 0;
    tk_arm            = -1;
    tk_debug          = $test$plusargs("TK_DEBUG");
    tk_bus_live_prev  = 0;
    tk_offer_on       = 0;
    tk_offer_read     = 0;
    tk_prev_xfer_ch   = -1;
    tk_prev_xfer_part = 0;
    tk_open_wait      = 0;
    tk_write_ops      = 0;
    tk_gate_ops       = 0;
    tk_reads          = 0;
    tk_rejects        = 0;
    tk_gate_fired     = 0;
    tk_cancels        = 0;
    tk_job_on         = 0;
    tk_job_last       = -1;
    tk_votes_done     = 0;
    tk_complete_prev  = 0;
    tk_job_wait       = 0;
    tk_job_gate_ops   = 0;
    tk_gate_raises    = 0;
    tk_gate_timeouts  = 0;
    tk_gate_giveups   = 0;
    tk_req_checked    = 0;
    tk_gate_wait_worst = 0;
    tk_live_count     = 0;
    tk_osc_off_count  = 0;
    tk_gate_hold      = '0;
    for (int i = 0; i < 4; i++) begin
      tk_open_hist[i]     = '0;
      tk_wr_run_hist[i]   = 0;
      tk_gate_run_hist[i] = 0;
      tk_job_qual_hist[i] = '0;
      tk_gate_on_hist[i]  = '0;
      tk_req_hist[i]      = '0;
      tk_ack_hist[i]      = '0;
      tk_busy_hist[i]     = 1;
      tk_osc_en_hist[i]   = 0;
    end
    for (int i = 0; i < 8; i++) begin
      tk_early_hist[i] = '0;
      tk_late_hist[i]  = '0;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      tk_phase[ch]        = TK_IDLE;
      tk_rsp_mid[ch]      = 0;
      tk_drop_at[ch]      = -1;
      tk_req_low_at[ch]   = -1;
      tk_req_low_by[ch]   = -1;
      tk_steps_check[ch]  = -1;
      tk_sure_from[ch]    = -1;
      tk_closed[ch]       = 0;
      tk_cancelled[ch]    = 0;
      tk_last_op[ch]      = -1;
      tk_force_now[ch]    = -1;
      tk_read_done[ch]    = -1;
      tk_new_req_at[ch]   = -1;
      tk_unacked[ch]      = 0;
      tk_timed_out[ch]    = 0;
      tk_giveup_at[ch]    = -1;
      tk_conv_until[ch]   = -1;
      tk_handed[ch]       = 0;
      tk_handed_at[ch]    = -1;
      tk_gate_rise_at[ch] = -1;
      tk_open_from[ch]    = -1;
    end
  end

  // ---------------------------------------------------------------------
  // END CHECKS
  // ---------------------------------------------------------------------
  // Trim bus and active words of every lane against the model
  task automatic tk_check_body(string what);
    logic [15:0] word;
    if (!tk_known) return;
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int lane = 0; lane < L; lane++) begin
        int base;
        base = lane * SLOTS_PER_LANE;
        for (int b = 0; b < 8; b++) begin
          word = 16'(mrw_model_track_word(ch, base + SLOT_WR_DQ0 + b));
          if (tk_wr_bus(ch, lane, b) !== word)
            fail($sformatf("%s: trim bus WR_DQ ch %0d lane %0d bit %0d 0x%04h, model 0x%04h", what,
                           ch, lane, b, tk_wr_bus(ch, lane, b), word));
          apb_expect(active_addr(ch, base + SLOT_WR_DQ0 + b), {16'h0, word}, 32'hFFFF_FFFF,
                     $sformatf("%s: WR_DQ ch %0d lane %0d bit %0d", what, ch, lane, b));
        end
        word = 16'(mrw_model_track_word(ch, base + SLOT_GATE));
        if (gate_word(ch, lane) !== word)
          fail($sformatf("%s: trim bus GATE ch %0d lane %0d 0x%04h, model 0x%04h", what, ch, lane,
                         gate_word(ch, lane), word));
        apb_expect(active_addr(ch, base + SLOT_GATE), {16'h0, word}, 32'hFFFF_FFFF,
                   $sformatf("%s: GATE ch %0d lane %0d", what, ch, lane));
        apb_expect(active_addr(ch, base + SLOT_WR_OFS),
                   {16'h0, 16'(mrw_model_track_word(ch, base + SLOT_WR_OFS))}, 32'hFFFF_FFFF,
                   $sformatf("%s: WR_OFS ch %0d lane %0d", what, ch, lane));
        apb_expect(active_addr(ch, base + SLOT_GATE_OFS),
                   {16'h0, 16'(mrw_model_track_word(ch, base + SLOT_GATE_OFS))}, 32'hFFFF_FFFF,
                   $sformatf("%s: GATE_OFS ch %0d lane %0d", what, ch, lane));
      end
    apb_expect(active_addr(0, SLOT_OSC_BASE), {16'h0, 16'(mrw_model_track_word(0, SLOT_OSC_BASE))},
               32'hFFFF_FFFF, $sformatf("%s: OSC_BASE ch 0", what));
    $display("%s: %0d reads (%0d rejected, %0d cancelled), %0d write and %0d gate operations, %0d gate steps voted",
             what, tk_reads, tk_rejects, tk_cancels, tk_write_ops, tk_gate_ops, tk_gate_fired);
  endtask

  // OSC_REJECT and DELTA_SAT against the model since the flags were last cleared
  task automatic tk_check_irq(string what);
    logic [31:0] data;
    int          flags;
    apb_read(REG_IRQ_STATUS, data);
    flags = mrw_model_track_flags();
    check_eq($sformatf("%s: IRQ_STATUS.OSC_REJECT", what), longint'(data[8]), longint'(flags & 1));
    check_eq($sformatf("%s: IRQ_STATUS.DELTA_SAT", what), longint'(data[7]),
             longint'((flags >> 1) & 1));
  endtask

  task automatic tk_clear_irq();
    apb_write(REG_IRQ_STATUS, 32'h180);
    mrw_model_track_clear_flags();
  endtask

  // The checks read over APB, so they run in the one server process of the drift tests
  task automatic tk_check(string what);
    tk_check_body(what);
  endtask

  // ---------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------
  // A controller that raises ctrlupd requests at random and ends each after its acknowledge
  // falls or after a while without one
  bit          tk_ctrl_random;
  bit          tk_ctrl_hold;   // requests end only after their acknowledge
  int          tk_ctrl_count [NUM_CH];
  bit          tk_ctrl_acked [NUM_CH];

  always @(negedge clk) begin
    if (tk_ctrl_random) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (dfi_ctrlupd_req[ch] !== 1'b1) begin
          if (tk_ctrl_count[ch] > 0) tk_ctrl_count[ch]--;
          else begin
            dfi_ctrlupd_req[ch]    = 1'b1;
            tk_ctrl_count[ch]      = $urandom_range(200, 20);
            tk_ctrl_acked[ch]      = 0;
          end
        end else begin
          if (dfi_ctrlupd_ack[ch] === 1'b1) tk_ctrl_acked[ch] = 1;
          if (tk_ctrl_count[ch] > 0) tk_ctrl_count[ch]--;
          if ((tk_ctrl_acked[ch] && dfi_ctrlupd_ack[ch] !== 1'b1) ||
              (tk_ctrl_count[ch] == 0 && !tk_ctrl_hold)) begin
            dfi_ctrlupd_req[ch]    = 1'b0;
            tk_ctrl_count[ch]      = $urandom_range(600, 50);
          end
        end
      end
    end
  end

  initial begin
    tk_ctrl_random = 0;
    tk_ctrl_hold   = $test$plusargs("CTRL_HOLD");
    foreach (tk_ctrl_count[ch]) tk_ctrl_count[ch] = 0;
  end

  // Boot as the drift tests do, with the write DQ defaults some ten UI from zero so that no
  // write step saturates
  task automatic tk_boot(int sets, int trained, int steps);
    dr_boot_only(sets, steps);
    for (int f = 0; f < sets; f++) begin
      dflt[f][KIND_WR_DQ] = {8'd9, 8'(T / 2)};
      apb_write(dflt_addr(f, int'(KIND_WR_DQ)), {16'h0, dflt[f][KIND_WR_DQ]});
    end
    for (int f = 0; f < trained; f++) dr_job(f, f == 0);
    for (int f = 0; f < sets; f++) dr_config(f, 2048, 64);
    apb_write(REG_PHYUPD_TO, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
  endtask

  // Tracking registers of set point f
  task automatic tk_config(int f, int interval, int runtime, int resp, int k, int window);
    apb_write(fsp_addr(f, FSP_TRACK_CFG), {16'(runtime), 16'(interval)});
    apb_write(fsp_addr(f, FSP_UPD_CFG), {8'h0, 12'h080, 12'(resp)});
    apb_write(fsp_addr(f, FSP_OSC_K), 32'(k));
    apb_write(tk_osc_cfg_addr(f), {16'(dr_gate_wait), 16'(window)});
  endtask

  // Loops off, then no window open for a few cycles. APB transfers start on a rising edge.
  task automatic tk_quiet();
    longint start;
    @(posedge clk);
    apb_write(REG_CTRL, 32'h0);
    start = cycle;
    while (((dfi_phyupd_req & dfi_phyupd_ack) != '0 || dfi_ctrlupd_ack != '0) &&
           cycle - start < 5000)
      @(posedge clk);
    repeat (8) @(posedge clk);
    ctrl_track_en = 0;
  endtask

  // The controller asks for a ctrlupd window on ch: the acknowledge must come exactly when
  // the model has a step pending there, and then every step goes in
  task automatic tk_probe(int ch, string what);
    bit     expect_ack;
    bit     acked;
    longint start;
    expect_ack = 0;
    for (int lane = 0; lane < L; lane++)
      if (mrw_model_track_pending(ch, lane, 1) != 0 ||
          (ctrl_track_en && mrw_model_track_pending(ch, lane, 0) != 0))
        expect_ack = 1;
    corner_drive_on = 1;
    @(negedge clk);
    corner_ctrlupd_req[ch] = 1'b1;
    acked = 0;
    start = cycle;
    while (cycle - start < 100) begin
      @(posedge clk);
      if (dfi_ctrlupd_ack[ch] === 1'b1) acked = 1;
      if (acked && dfi_ctrlupd_ack[ch] !== 1'b1) break;
    end
    @(negedge clk);
    corner_ctrlupd_req[ch] = 1'b0;
    repeat (4) @(posedge clk);
    if (acked != expect_ack)
      fail($sformatf("%s: ch %0d ctrlupd %s, the model has %s", what, ch,
                     acked ? "acknowledged" : "not acknowledged",
                     expect_ack ? "a step pending" : "no step pending"));
    for (int lane = 0; lane < L; lane++)
      if (mrw_model_track_pending(ch, lane, 1) != 0)
        fail($sformatf("%s: ch %0d lane %0d gate step still pending after the window", what, ch,
                       lane));
  endtask

  // Gate pulses on one lane over the cycles lo to hi (as the scoreboard counts them)
  task automatic tk_pulses(int unit, bit late, bit both, longint lo, longint hi);
    corner_drive_on = 1;
    while (1) begin
      @(negedge clk);
      corner_gate_late[unit]  = (cycle >= lo && cycle <= hi) && (late || both);
      corner_gate_early[unit] = (cycle >= lo && cycle <= hi) && (!late || both);
      if (cycle > hi) break;
    end
  endtask

  task automatic tk_pulse_count(int unit, bit late, int count);
    longint lo;
    @(negedge clk);
    lo = cycle + 2;
    tk_pulses(unit, late, 0, lo, lo + count - 1);
  endtask

  // Tracking for a number of cycles with the loops of ctrl on
  task automatic tk_run(int ctrl, int cycles);
    ctrl_track_en = ctrl[1];
    allowed_ops   = '1;
    apb_write(REG_CTRL, 32'(ctrl));
    repeat (cycles) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------
  // Counts at the plausibility window edges, both sides, and a zero count
  task automatic tk_window_edge();
    int window;
    int runtime;
    int base;
    tk_boot(1, 1, DR_STEPS);
    window  = $urandom_range(160, 40);
    runtime = $urandom_range(300, 16);
    tk_config(0, 1800, runtime, 64, 32'h10_0000, window);
    tk_begin(0, 1);
    tk_clear_irq();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      base = int'(exp_word[0][ch][SLOT_OSC_BASE][14:0]);
      tk_force[ch].delete();
      tk_force[ch].push_back(base + window);
      tk_force[ch].push_back(base + window + 1);
      tk_force[ch].push_back(base - window - 1);
      tk_force[ch].push_back(base - window);
      tk_force[ch].push_back(0);
      tk_force[ch].push_back(base + $urandom_range(window));
      tk_force[ch].push_back(base - window);
      $display("ch %0d: baseline %0d, window %0d, OSC_RUNTIME %0d", ch, base, window, runtime);
    end
    tk_run(2, 13 * 1800);
    for (int ch = 0; ch < NUM_CH; ch++)
      if (tk_force[ch].size() != 0)
        fail($sformatf("ch %0d: %0d forced counts left, too few measurements", ch,
                       tk_force[ch].size()));
    tk_quiet();
    if (tk_rejects < 3 * NUM_CH)
      fail($sformatf("stimulus: %0d rejected counts, %0d expected", tk_rejects, 3 * NUM_CH));
    tk_check("window edges");
    tk_check_irq("window edges");
    tk_end();
  endtask

  // OSC_K and OSC_RUNTIME differ between set point 0 and set point 1
  task automatic tk_k_runtime();
    int k       [2];
    int runtime [2];
    tk_boot(2, 0, DR_STEPS);
    for (int f = 0; f < 2; f++) begin
      k[f]       = $urandom_range(32'h30_0000, 32'h08_0000);
      runtime[f] = $urandom_range(400, 16);
      tk_config(f, 1024 + 512 * f, runtime[f], 64, k[f], 32'h7FFF);
      $display("set point %0d: OSC_K 0x%06h, OSC_RUNTIME %0d", f, k[f], runtime[f]);
    end
    dram.osc_k = k[0];
    dr_job(0, 1);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    tk_begin(0, 1);
    dram.start_drift(-250, 0);
    tk_run(2, 12_000);
    tk_quiet();
    tk_check("set point 0");
    tk_check_irq("set point 0");
    tk_end();

    dram.osc_k = k[1];
    dr_job(1, 0);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    tk_begin(1, 1);
    tk_run(2, 12_000);
    tk_quiet();
    tk_check("set point 1");
    tk_check_irq("set point 1");
    if (tk_write_ops < 2 * NUM_CH * L)
      fail($sformatf("stimulus: %0d write steps over both set points", tk_write_ops));
    tk_end();
  endtask

  // A drift of some 40 taps built up while the controller withholds every window, caught up
  // by many measurements of 4-tap steps
  task automatic tk_large_drift();
    int full;
    tk_boot(1, 1, DR_STEPS);
    tk_config(0, 400, 32, 64, 32'h10_0000, 32'h7FFF);
    tk_begin(0, 1);
    tk_clear_irq();
    dram.start_drift($urandom_range(1) ? 150 : -150, 0);
    upd_grant_on = 1;
    upd_grant    = '0;
    tk_run(2, 6000);
    upd_grant_on = 0;
    full         = tk_write_ops;
    repeat (16_000) @(posedge clk);
    tk_quiet();
    $display("drift %0d taps", dram.wr_drift());
    if (tk_write_ops - full < 6 * NUM_CH * L)
      fail($sformatf("stimulus: %0d write steps after the windows were granted", tk_write_ops - full));
    tk_check("after the drift was caught up");
    tk_check_irq("after the drift was caught up");
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int lane = 0; lane < L; lane++) begin
        int offset;
        offset = int'($signed(16'(mrw_model_track_word(ch, lane * SLOTS_PER_LANE + SLOT_WR_OFS))));
        if (offset > -20 && offset < 20)
          fail($sformatf("stimulus: ch %0d lane %0d offset %0d after the drift", ch, lane, offset));
      end
    tk_end();
  endtask

  // Per channel: the read is let through, then the window opens for one cycle at a time until
  // one lane has moved; the rest stays pending past the request's time-out, and a ctrlupd
  // window takes it
  task automatic tk_cut_one(int ch, int resp, output bit done);
    longint start;
    int     ops;
    done = 0;
    start = cycle;
    while (tk_read_done[ch] < start && cycle - start < 8000) begin
      @(negedge clk);
      upd_grant[ch] = dfi_phyupd_req[ch] === 1'b1;
    end
    @(negedge clk);
    upd_grant[ch] = 1'b0;
    if (tk_read_done[ch] < start) begin
      fail($sformatf("ch %0d: no oscillator read in 8000 cycles", ch));
      return;
    end
    if (mrw_model_track_write_pending(ch) == 0) return;
    repeat (48 * NUM_CH + 8) @(negedge clk);
    ops = tk_write_ops;
    while (tk_write_ops == ops && cycle - start < 20_000 && dfi_phyupd_req[ch] === 1'b1) begin
      @(negedge clk);
      upd_grant[ch] = 1'b1;
      @(negedge clk);
      upd_grant[ch] = 1'b0;
      repeat (4) @(negedge clk);
    end
    if (tk_write_ops == ops) return;
    $display("[%0d] ch %0d: window cut after one lane, pending 0x%0h", cycle, ch,
             mrw_model_track_write_pending(ch));
    repeat (resp + 16) @(negedge clk);
    done = mrw_model_track_write_pending(ch) != 0;
    tk_probe(ch, "steps left by a cut window");
    if (mrw_model_track_write_pending(ch) != 0)
      fail($sformatf("ch %0d: write steps 0x%0h left after the ctrlupd window", ch,
                     mrw_model_track_write_pending(ch)));
  endtask

  task automatic tk_cut_window();
    int cuts;
    tk_boot(1, 1, DR_STEPS);
    tk_config(0, 30_000, 40, 300, 32'h10_0000, 32'h7FFF);
    tk_begin(0, 1);
    tk_clear_irq();
    dram.start_drift(-60, 0);
    repeat (1500) @(posedge clk);
    upd_grant_on = 1;
    upd_grant    = '0;
    cuts         = 0;
    ctrl_track_en = 1;
    allowed_ops   = '1;
    apb_write(REG_CTRL, 32'h2);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      fork
        automatic int c = ch;
        begin
          bit cut;
          tk_cut_one(c, 300, cut);
          if (cut) cuts++;
        end
      join_none
    end
    wait fork;
    tk_quiet();
    upd_grant_on = 0;
    if (cuts == 0) fail("stimulus: no window was cut with steps left");
    tk_check("after windows cut after one lane");
    tk_check_irq("after windows cut after one lane");
    tk_end();
  endtask

  // Gate votes at the threshold and around the settle after a step, on one lane each way
  task automatic tk_gate_lane(int ch, int lane, bit late);
    int     unit;
    longint at;
    string  what;
    unit = ch * L + lane;
    what = $sformatf("ch %0d lane %0d %s", ch, lane, late ? "late" : "early");

    // One short of the threshold, back by one, a cancelling pair, then over it
    tk_pulse_count(unit, late, 7);
    repeat (4) @(posedge clk);
    check_eq({what, ": vote after 7 pulses"}, mrw_model_track_vote(ch, lane), late ? 7 : -7);
    tk_probe(ch, {what, ": 7 pulses"});
    tk_pulse_count(unit, !late, 1);
    tk_pulses(unit, late, 1, cycle + 1, cycle + 3);
    tk_pulse_count(unit, late, 1);
    repeat (4) @(posedge clk);
    check_eq({what, ": vote after the early pulse and the pairs"}, mrw_model_track_vote(ch, lane),
             late ? 7 : -7);
    tk_pulse_count(unit, late, 3);
    repeat (4) @(posedge clk);
    if (mrw_model_track_pending(ch, lane, 1) != (late ? 1 : -1))
      fail({what, ": the model has no step after 8 pulses"});
    tk_probe(ch, {what, ": 8 pulses"});
    at = tk_last_gate_at;

    // Pulses on every cycle of the settle and 7 after it: no step
    tk_pulses(unit, late, 0, at + 1, at + 64 + 7);
    repeat (4) @(posedge clk);
    tk_probe(ch, {what, ": 7 pulses after the settle"});
    tk_pulse_count(unit, !late, 7);
    repeat (4) @(posedge clk);
    check_eq({what, ": vote back at 0"}, mrw_model_track_vote(ch, lane), 0);

    // A step, then pulses through the settle and 8 after it: a step
    tk_pulse_count(unit, late, 8);
    repeat (4) @(posedge clk);
    tk_probe(ch, {what, ": 8 more pulses"});
    at = tk_last_gate_at;
    tk_pulses(unit, late, 0, at + 1, at + 64 + 8);
    repeat (4) @(posedge clk);
    if (mrw_model_track_pending(ch, lane, 1) == 0)
      fail({what, ": the model has no step after 8 pulses past the settle"});
    tk_probe(ch, {what, ": 8 pulses after the settle"});
  endtask

  task automatic tk_gate_burst();
    tk_boot(1, 1, 8'h04);
    tk_begin(0, 1);
    tk_clear_irq();
    apb_write(REG_CTRL, 32'h4);
    repeat (8) @(posedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int lane;
      lane = $urandom_range(L - 1);
      tk_gate_lane(ch, lane, $urandom_range(1));
      tk_gate_lane(ch, (lane + 1) % L, $urandom_range(1));
    end
    tk_quiet();
    if (tk_gate_ops < 6 * NUM_CH) fail($sformatf("stimulus: %0d gate steps", tk_gate_ops));
    tk_check("after gate bursts");
    tk_check_irq("after gate bursts");
    tk_end();
  endtask

  // Write steps left by a cut window and a gate step pending when the controller switches
  // to another trained set point: nothing of them reaches the new one
  task automatic tk_switch_pending();
    int     ch;
    int     lane;
    longint start;
    logic [15:0] words[NUM_CH][SLOTS];
    bit     done;
    tk_boot(2, 0, DR_STEPS);
    setup_train(1, 8'h04);
    dflt[1][KIND_WR_DQ] = {8'd9, 8'(T / 2)};
    dr_job(1, 1);
    dr_job(0, 0);
    tk_config(0, 30_000, 40, 300, 32'h10_0000, 32'h7FFF);
    tk_config(1, 30_000, 40, 300, 32'h10_0000, 32'h7FFF);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    tk_begin(0, 1);
    dram.start_drift(-60, 0);
    repeat (1500) @(posedge clk);

    // Write steps left pending on one channel, a gate step on another lane
    ch            = $urandom_range(NUM_CH - 1);
    upd_grant_on  = 1;
    upd_grant     = '0;
    ctrl_track_en = 1;
    allowed_ops   = '1;
    apb_write(REG_CTRL, 32'h6);
    start = cycle;
    while (tk_read_done[ch] < start && cycle - start < 8000) begin
      @(negedge clk);
      upd_grant = dfi_phyupd_req;
    end
    @(negedge clk);
    upd_grant = '0;
    repeat (48 * NUM_CH + 8) @(posedge clk);
    if (mrw_model_track_write_pending(ch) == 0)
      fail($sformatf("stimulus: ch %0d has no write step pending", ch));
    lane = $urandom_range(L - 1);
    tk_pulse_count(ch * L + lane, $urandom_range(1), 8);
    repeat (4) @(posedge clk);
    if (mrw_model_track_pending(ch, lane, 1) == 0)
      fail($sformatf("stimulus: ch %0d lane %0d has no gate step pending", ch, lane));
    for (int c = 0; c < NUM_CH; c++)
      for (int slot = 0; slot < SLOTS; slot++) words[c][slot] = 16'(mrw_model_track_word(c, slot));

    // Switch to set point 1, restored from shadow with no closing pass
    tk_arm          = 1;
    trim_wr_allowed = 1;
    corner_hs_start(1, $urandom_range(20, 3), 1);
    corner_hs_end("switch with steps pending");
    trim_wr_allowed = 0;
    upd_grant_on    = 0;
    repeat (2000) @(posedge clk);
    for (int c = 0; c < NUM_CH; c++) tk_probe(c, "after the switch");
    tk_quiet();
    tk_check("set point 1 after the switch");
    tk_end();

    // Set point 0 kept in shadow what was applied before the switch
    for (int c = 0; c < NUM_CH; c++)
      for (int l = 0; l < L; l++) begin
        int slot;
        slot = l * SLOTS_PER_LANE + SLOT_WR_OFS;
        apb_expect(shadow_addr(c, 0, slot), {16'h0, words[c][slot]}, 32'hFFFF_FFFF,
                   $sformatf("set point 0 shadow WR_OFS ch %0d lane %0d", c, l));
        slot = l * SLOTS_PER_LANE + SLOT_GATE;
        apb_expect(shadow_addr(c, 0, slot), {16'h0, words[c][slot]}, 32'hFFFF_FFFF,
                   $sformatf("set point 0 shadow GATE ch %0d lane %0d", c, l));
      end
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
  endtask

  // Both loops under drift, with random phyupd grants and ctrlupd windows, every
  // measurement of every channel overlapping with the others
  task automatic tk_drift_run();
    int cycles;
    if (!$value$plusargs("TRACK_RUN=%d", cycles)) cycles = 40_000;
    tk_boot(1, 1, DR_STEPS);
    tk_config(0, $urandom_range(1500, 300), $urandom_range(100, 8), 64, 32'h10_0000, 32'h7FFF);
    tk_begin(0, 1);
    tk_clear_irq();
    dram.start_drift($urandom_range(1) ? 400 : -400, $urandom_range(1) ? 900 : -900);
    corner_drive_on      = 0;
    tk_ctrl_random       = 1;
    tk_run(6, 8);

    // Gate samples only while the gate loop surely runs, so the votes count the same samples
    dram.gate_monitor_on = 1;
    tr_gate_monitor      = 1;
    repeat (cycles) @(posedge clk);
    tr_gate_monitor      = 0;
    dram.gate_monitor_on = 0;
    @(negedge clk);
    phy_gate_early       = '0;
    phy_gate_late        = '0;
    repeat (4) @(posedge clk);
    tk_ctrl_random       = 0;
    @(negedge clk);
    dfi_ctrlupd_req      = '0;
    @(posedge clk);
    tk_quiet();
    if (tk_write_ops < 2 * NUM_CH * L) fail($sformatf("stimulus: %0d write steps", tk_write_ops));
    if (tk_gate_ops < NUM_CH * L) fail($sformatf("stimulus: %0d gate steps", tk_gate_ops));
    tk_check("after tracking under drift");
    tk_check_irq("after tracking under drift");
    tk_end();
  endtask


  // Restore handshake to trained set point f, every event against the model from the shadow
  // words expected for f, and every word checked after it
  task automatic tk_restore(int f);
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
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++)
        if (slot_defined(slot)) exp_word[f][ch][slot] = 16'(mrw_model_job_word(ch, slot));
    check_trim_bus_words($sformatf("after restoring set point %0d", f), exp_word[f]);
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++)
        if (slot_defined(slot))
          apb_expect(active_addr(ch, slot), {16'h0, exp_word[f][ch][slot]}, 32'hFFFF_FFFF,
                     $sformatf("restored set point %0d active ch %0d slot %0d", f, ch, slot));
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
    q_beat.delete();
    q_rec.delete();
  endtask

  // Tracked words of set point 1 go to its shadow and come back through a restore, whose
  // closing pass starts from them; tracking then goes on from the restored words
  task automatic tk_restore_tracked();
    tk_boot(2, 2, DR_STEPS);
    tk_config(1, 700, 48, 64, 32'h10_0000, 32'h7FFF);
    tk_begin(1, 1);
    dram.start_drift($urandom_range(1) ? 300 : -300, 0);
    tk_run(2, 8000);
    tk_quiet();
    tk_check("set point 1 tracked");
    tk_end();
    if (tk_write_ops < NUM_CH * L) fail($sformatf("stimulus: %0d write steps", tk_write_ops));
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++)
        if (slot_defined(slot)) exp_shadow[1][ch][slot] = 16'(mrw_model_track_word(ch, slot));

    // Away to set point 0 and back: the shadow of 1 holds the tracked words
    tk_restore(0);
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++)
        if (slot_defined(slot))
          apb_expect(shadow_addr(ch, 1, slot), {16'h0, exp_shadow[1][ch][slot]}, 32'hFFFF_FFFF,
                     $sformatf("set point 1 shadow ch %0d slot %0d after tracking", ch, slot));
    repeat (3000) @(posedge clk);
    tk_restore(1);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    tk_begin(1, 1);
    tk_run(2, 6000);
    tk_quiet();
    tk_check("set point 1 tracked after its restore");
    tk_check_irq("set point 1 tracked after its restore");
    tk_end();
  endtask


  // Ch 0's window closes for good after its OSC_START, and in a later measurement after its
  // second MRR with the responses held: the measurement ends, no read follows, the held
  // responses are consumed without a step, and the next measurement runs as usual
  task automatic tk_read_cancel();
    int          resp;
    int          phase_wanted;
    longint      start;
    logic [31:0] data;
    resp = $urandom_range(60, 20);
    tk_boot(1, 1, DR_STEPS);
    tk_config(0, 3000, 500, resp, 32'h10_0000, 32'h7FFF);
    tk_begin(0, 1);
    tk_clear_irq();
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    dram.start_drift($urandom_range(1) ? 300 : -300, 0);
    repeat (2000) @(posedge clk);
    upd_grant_on  = 1;
    upd_grant     = '0;
    ctrl_track_en = 1;
    allowed_ops   = '1;
    apb_write(REG_CTRL, 32'h2);
    foreach (phase_wanted_q[i]) begin
      phase_wanted = phase_wanted_q[i];
      start        = cycle;
      while (tk_phase[0] != tk_phase_e'(phase_wanted) && cycle - start < 8000) begin
        @(negedge clk);
        upd_grant = dfi_phyupd_req;
      end
      if (tk_phase[0] != tk_phase_e'(phase_wanted)) begin
        fail($sformatf("stimulus: ch 0 never reached phase %0d", phase_wanted));
        break;
      end
      if (phase_wanted == TK_MSB) dram.hold_responses(resp + 200);
      $display("[%0d] ch 0: window closed in phase %0d", cycle, phase_wanted);
      repeat (resp + 400) begin
        @(negedge clk);
        upd_grant    = dfi_phyupd_req;
        upd_grant[0] = 1'b0;
      end
      if (phase_wanted == TK_MSB) tk_probe(0, "after the read cancelled with its responses held");
    end
    upd_grant_on = 0;
    repeat (6000) @(posedge clk);
    tk_quiet();
    if (tk_cancels != 2) fail($sformatf("%0d measurements ended by the closed window, 2 expected", tk_cancels));
    if (tk_reads < 2) fail($sformatf("stimulus: %0d reads", tk_reads));
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.RSP_ERR after the held responses", longint'(data[6]), 0);
    tk_check("after two measurements ended by a closed window");
    tk_check_irq("after two measurements ended by a closed window");
    tk_end();
  endtask

  // Gate drift with oscillator tracking off and no ctrlupd request: each gate step raises
  // its channel's phyupd request GATE_WAIT cycles into its wait (checked cycle by cycle),
  // and lands in the first cycles of the window the grant opens
  task automatic tk_gate_phyupd();
    int          gate_wait;
    int          resp;
    int          cycles;
    logic [31:0] data;
    if (!$value$plusargs("TRACK_RUN=%d", cycles)) cycles = 60_000;
    tk_boot(1, 1, DR_STEPS);
    gate_wait    = $urandom_range(600, 1);
    resp         = $urandom_range(80, 16);
    dr_gate_wait = gate_wait;
    tk_config(0, 30_000, 64, resp, 32'h10_0000, 32'h7FFF);
    dr_gate_wait = 16'h0400;
    $display("GATE_WAIT %0d, TPHYUPD_RESP %0d", gate_wait, resp);
    tk_begin(0, 1);
    tk_clear_irq();
    apb_write(REG_IRQ_STATUS, 32'h10);
    apb_write(REG_PHYUPD_TO, 32'h0);
    dram.start_drift(0, $urandom_range(1) ? 1200 : -1200);
    corner_drive_on  = 0;
    dfi_ctrlupd_req  = '0;
    ctrl_gate_req_en = 1;
    tk_run(4, 8);
    dram.gate_monitor_on = 1;
    tr_gate_monitor      = 1;
    repeat (cycles) @(posedge clk);
    tr_gate_monitor      = 0;
    dram.gate_monitor_on = 0;
    @(negedge clk);
    phy_gate_early       = '0;
    phy_gate_late        = '0;
    repeat (gate_wait + 200) @(posedge clk);
    tk_quiet();
    ctrl_gate_req_en = 0;
    $display("%0d gate steps, %0d gate requests, %0d time-outs, %0d request cycles compared, worst %0d cycles from pending to applied",
             tk_gate_ops, tk_gate_raises, tk_gate_timeouts, tk_req_checked, tk_gate_wait_worst);
    if (tk_gate_ops < NUM_CH * L) fail($sformatf("stimulus: %0d gate steps", tk_gate_ops));
    if (tk_gate_raises == 0) fail("stimulus: no gate request");
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int lane = 0; lane < L; lane++)
        if (mrw_model_track_pending(ch, lane, 1) != 0)
          fail($sformatf("ch %0d lane %0d: gate step still pending at the end", ch, lane));
    apb_read(REG_PHYUPD_TO, data);
    check_eq("PHYUPD_TIMEOUTS", longint'(data[15:0]), longint'(tk_gate_timeouts));
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.PHYUPD_TIMEOUT", longint'(data[4]), longint'(tk_gate_timeouts > 0));
    tk_check("after gate steps through phyupd windows");
    tk_check_irq("after gate steps through phyupd windows");
    tk_end();
  endtask

  // A gate step on one lane of every channel in the same cycles while the controller
  // withholds every phyupd acknowledge: each request high TPHYUPD_RESP cycles, raised again
  // GATE_WAIT + TPHYUPD_RESP + 2 cycles after the previous one, every time-out counted with
  // the channels' simultaneous ones one each, and no trim moved. Granted, each step lands
  // and the request falls.
  task automatic tk_gate_phyupd_withhold();
    int          gate_wait;
    int          resp;
    int          period;
    int          rounds;
    int          lane     [NUM_CH];
    int          unit;
    int          falls;
    longint      since    [NUM_CH];
    longint      lo;
    longint      start;
    bit          late;
    logic [31:0] data;
    tk_boot(1, 1, DR_STEPS);
    gate_wait    = $urandom_range(300, 1);
    resp         = $urandom_range(80, 1);
    period       = gate_wait + resp + 2;
    rounds       = 4;
    dr_gate_wait = gate_wait;
    tk_config(0, 30_000, 64, resp, 32'h10_0000, 32'h7FFF);
    dr_gate_wait = 16'h0400;
    $display("GATE_WAIT %0d, TPHYUPD_RESP %0d", gate_wait, resp);
    tk_begin(0, 1);
    tk_clear_irq();
    apb_write(REG_IRQ_STATUS, 32'h10);
    apb_write(REG_PHYUPD_TO, 32'h0);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      dr_rise[ch].delete();
      dr_fall[ch].delete();
      lane[ch] = $urandom_range(L - 1);
    end
    upd_grant_on     = 1;
    upd_grant        = '0;
    ctrl_gate_req_en = 1;
    tk_run(4, 8);
    snapshot_trims();

    // Eight samples on one lane of every channel
    late            = $urandom_range(1);
    corner_drive_on = 1;
    @(negedge clk);
    lo = cycle + 2;
    while (1) begin
      @(negedge clk);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        unit                    = ch * L + lane[ch];
        corner_gate_late[unit]  = late && cycle >= lo && cycle < lo + 8;
        corner_gate_early[unit] = !late && cycle >= lo && cycle < lo + 8;
      end
      if (cycle >= lo + 8) break;
    end
    repeat (4) @(posedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      since[ch] = mrw_model_track_gate_since(ch, lane[ch]);
      if (mrw_model_track_pending(ch, lane[ch], 1) == 0)
        fail($sformatf("stimulus: ch %0d lane %0d has no gate step pending", ch, lane[ch]));
    end
    repeat (rounds * period + 8) @(posedge clk);
    if (!trims_unchanged()) fail("trims moved while every phyupd request was withheld");

    // Rises, highs and the counter
    falls = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (dr_rise[ch].size() < rounds) begin
        fail($sformatf("ch %0d: %0d requests in %0d cycles, %0d expected", ch, dr_rise[ch].size(),
                       rounds * period, rounds));
        continue;
      end
      check_eq($sformatf("ch %0d: first request rise", ch), dr_rise[ch][0],
               since[ch] + longint'((gate_wait > 1) ? gate_wait : 1) + 1);
      foreach (dr_fall[ch][i]) begin
        check_eq($sformatf("ch %0d: cycles high of request %0d", ch, i), dr_fall[ch][i] - dr_rise[ch][i],
                 longint'((resp > 1) ? resp : 1));
        if (i > 0)
          check_eq($sformatf("ch %0d: cycles between requests %0d and %0d", ch, i - 1, i),
                   dr_rise[ch][i] - dr_rise[ch][i-1], longint'(period));
        falls++;
      end
    end
    apb_read(REG_PHYUPD_TO, data);
    check_eq("PHYUPD_TIMEOUTS after the withheld requests", longint'(data[15:0]), longint'(falls));
    check_eq("model time-outs", longint'(tk_gate_timeouts), longint'(falls));
    apb_read(REG_IRQ_STATUS, data);
    check_eq("IRQ_STATUS.PHYUPD_TIMEOUT", longint'(data[4]), 1);
    apb_write(REG_IRQ_STATUS, 32'h10);

    // Granted at once from now on
    start = cycle;
    while (cycle - start < 4 * period + 200) begin
      bit left;
      @(negedge clk);
      upd_grant = dfi_phyupd_req;
      left      = 0;
      for (int ch = 0; ch < NUM_CH; ch++) if (mrw_model_track_pending(ch, lane[ch], 1) != 0) left = 1;
      if (!left && cycle - tk_last_gate_at > 8) break;
    end
    repeat (8) @(posedge clk);
    if (dfi_phyupd_req !== '0) fail($sformatf("dfi_phyupd_req 0x%0h after every gate step landed", dfi_phyupd_req));
    for (int ch = 0; ch < NUM_CH; ch++)
      if (mrw_model_track_pending(ch, lane[ch], 1) != 0)
        fail($sformatf("ch %0d lane %0d: gate step not applied after the grant", ch, lane[ch]));
    apb_read(REG_PHYUPD_TO, data);
    check_eq("PHYUPD_TIMEOUTS after the grant", longint'(data[15:0]), longint'(tk_gate_timeouts));
    upd_grant_on = 0;
    tk_quiet();
    ctrl_gate_req_en = 0;
    $display("%0d gate requests, %0d time-outs, %0d give-ups, %0d request cycles compared",
             tk_gate_raises, tk_gate_timeouts, tk_gate_giveups, tk_req_checked);
    tk_check("after the withheld gate requests");
    tk_check_irq("after the withheld gate requests");
    tk_end();
  endtask

  // ---------------------------------------------------------------------
  // SHORT UPDATE WINDOWS
  // ---------------------------------------------------------------------
  // The controller and the monitor run as processes of the test alone, so that the
  // random draws of the other tests stay as they were.
  bit                sw_on = 0;
  bit                sw_check = 0;
  int                sw_drift_offers = 0;
  int                sw_early_offers = 0;      // in the first two cycles of a window
  int                sw_start_offers = 0;      // in the cycle dfi_init_start was first seen
  int                sw_job_offers = 0;
  int                sw_window_errors = 0;
  int                sw_handshake_errors = 0;
  bit                sw_start_prev;
  longint            sw_start_at;
  int                sw_open_run [NUM_CH];     // cycles the window has been open, this one included

  // A controller that grants phyupd windows of one to six cycles a few cycles after the
  // request, sometimes several under one request and sometimes none, and raises ctrlupd
  // requests of one to seven cycles at random
  task automatic sw_controller();
    int                delay        [NUM_CH];  // cycles to the next acknowledge
    int                length       [NUM_CH];  // acknowledge cycles left
    bit                withhold     [NUM_CH];  // no further acknowledge for this request
    int                ctrl_wait    [NUM_CH];
    int                ctrl_length  [NUM_CH];
    logic [NUM_CH-1:0] req_prev;
    req_prev = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      delay[ch]       = 0;
      length[ch]      = 0;
      withhold[ch]    = 0;
      ctrl_wait[ch]   = $urandom_range(400, 2);
      ctrl_length[ch] = 0;
    end
    while (sw_on) begin
      @(negedge clk);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        // Phyupd acknowledge
        if (dfi_phyupd_req[ch] !== 1'b1) begin
          upd_grant[ch] = 1'b0;
          length[ch]    = 0;
          withhold[ch]  = 0;
        end else begin
          if (!req_prev[ch]) begin
            withhold[ch] = $urandom_range(7) == 0;
            delay[ch]    = $urandom_range(5, 1);
            length[ch]   = 0;
          end
          if (length[ch] > 0) begin
            length[ch]--;
            if (length[ch] == 0) begin
              upd_grant[ch] = 1'b0;
              if ($urandom_range(9) == 0) withhold[ch] = 1;
              else if ($urandom_range(2) == 0) delay[ch] = $urandom_range(3, 1);
              else delay[ch] = $urandom_range(80, 4);
            end
          end else if (!withhold[ch]) begin
            if (delay[ch] > 0) delay[ch]--;
            if (delay[ch] == 0) begin
              upd_grant[ch] = 1'b1;
              length[ch]    = $urandom_range(6, 1);
            end
          end
        end
        req_prev[ch] = dfi_phyupd_req[ch] === 1'b1;

        // Ctrlupd request
        if (ctrl_length[ch] > 0) begin
          ctrl_length[ch]--;
          if (ctrl_length[ch] == 0) begin
            dfi_ctrlupd_req[ch] = 1'b0;
            ctrl_wait[ch]       = $urandom_range(400, 2);
          end
        end else if (ctrl_wait[ch] > 0) begin
          ctrl_wait[ch]--;
        end else begin
          dfi_ctrlupd_req[ch] = 1'b1;
          ctrl_length[ch]     = $urandom_range(7, 1);
        end
      end
    end
    upd_grant       = '0;
    dfi_ctrlupd_req = '0;
  endtask

  function automatic string sw_cmd_text();
    if (cmd_req_op == CMD_OSC_START) return "OSC_START";
    if (cmd_req_op == CMD_MRR && cmd_req_mr_addr == mrt_addr[MRT_OSC_LSB]) return "OSC_LSB MRR";
    if (cmd_req_op == CMD_MRR && cmd_req_mr_addr == mrt_addr[MRT_OSC_MSB]) return "OSC_MSB MRR";
    return $sformatf("command op %0d addr 0x%02h", cmd_req_op, cmd_req_mr_addr);
  endfunction

  // Every command offered outside a training or restore job must be a drift-tracking
  // command first offered in a cycle in which its channel's window is open. Once the block
  // has seen dfi_init_start, no command is offered until the start has fallen, and after
  // that only the job's commands until dfi_init_complete rises.
  function automatic void sw_first_offer(logic [NUM_CH-1:0] open);
    int    ch;
    string what;
    ch   = int'(cmd_req_ch);
    what = sw_cmd_text();
    if (ch >= NUM_CH) begin
      fail($sformatf("%s offered to channel %0d", what, ch));
      return;
    end
    if (sw_start_prev) begin
      sw_handshake_errors++;
      fail($sformatf("ch %0d: %s first offered in cycle %0d, after dfi_init_start was seen in cycle %0d and before it fell",
                     ch, what, cycle, sw_start_at));
      return;
    end
    if (dfi_init_complete !== 1'b1) begin
      sw_job_offers++;
      return;
    end
    if (cmd_req_op != CMD_OSC_START && !(cmd_req_op == CMD_MRR &&
        (cmd_req_mr_addr == mrt_addr[MRT_OSC_LSB] || cmd_req_mr_addr == mrt_addr[MRT_OSC_MSB])))
      fail($sformatf("ch %0d: %s offered outside a handshake is no drift-tracking command", ch, what));
    if (!open[ch]) begin
      sw_window_errors++;
      fail($sformatf("ch %0d: %s first offered in cycle %0d with its window closed (phyupd req %0d ack %0d, ctrlupd req %0d ack %0d)",
                     ch, what, cycle, dfi_phyupd_req[ch], dfi_phyupd_ack[ch], dfi_ctrlupd_req[ch],
                     dfi_ctrlupd_ack[ch]));
      return;
    end
    sw_drift_offers++;
    if (sw_open_run[ch] <= 2) sw_early_offers++;
    if (dfi_init_start === 1'b1) sw_start_offers++;
  endfunction

  // A command is first offered in the cycle cmd_req_valid rises, or in the cycle after a
  // transfer with cmd_req_valid still high
  task automatic sw_monitor();
    logic [NUM_CH-1:0] open;
    bit                valid_prev;
    bit                take_prev;
    valid_prev    = 0;
    take_prev     = 0;
    sw_start_prev = 0;
    sw_start_at   = -1;
    foreach (sw_open_run[ch]) sw_open_run[ch] = 0;
    while (sw_check) begin
      @(posedge clk);
      open = (dfi_phyupd_req & dfi_phyupd_ack) | (dfi_ctrlupd_req & dfi_ctrlupd_ack);
      for (int ch = 0; ch < NUM_CH; ch++) sw_open_run[ch] = open[ch] === 1'b1 ? sw_open_run[ch] + 1 : 0;
      if (dfi_init_start === 1'b1 && !sw_start_prev) sw_start_at = cycle;
      if (rst_n && cmd_req_valid === 1'b1 && (!valid_prev || take_prev)) sw_first_offer(open);
      valid_prev    = rst_n && cmd_req_valid === 1'b1;
      take_prev     = valid_prev && cmd_req_ready === 1'b1;
      sw_start_prev = rst_n && dfi_init_start === 1'b1;
    end
  endtask

  // Handshake to index f during tracking, started in a cycle with a window open when one
  // opens soon. The start is held until no command has been on the port for 100 cycles, so
  // a tracking command left on offer and its response come before the job's. A training
  // of an untrained set point is scored against the model, and the tracking model goes on
  // from its words. Any other index loads nothing, and tracking resumes from the words it
  // had.
  int sw_handshakes;
  int sw_open_starts;

  task automatic sw_handshake(int f, bit train);
    longint start;
    longint quiet;
    int     hold;
    bit     open_at_start;
    start = cycle;
    if ($urandom_range(2) != 0)
      while (((dfi_phyupd_req & dfi_phyupd_ack) | (dfi_ctrlupd_req & dfi_ctrlupd_ack)) == '0 &&
             cycle - start < 3000)
        @(posedge clk);
    if (dfi_init_complete !== 1'b1) fail("handshake started without dfi_init_complete");
    freq_hs            = 1;
    drv_dfi_frequency  = 5'(f);
    drv_dfi_init_start = 1'b1;
    @(posedge clk);
    open_at_start = ((dfi_phyupd_req & dfi_phyupd_ack) | (dfi_ctrlupd_req & dfi_ctrlupd_ack)) != '0;
    sw_handshakes++;
    if (open_at_start) sw_open_starts++;
    $display("[%0d] handshake to index %0d%s, window %s", cycle, f, train ? " (training)" : "",
             open_at_start ? "open" : "closed");
    drv_dfi_frequency = 5'($urandom);
    @(posedge clk);
    if (dfi_init_complete !== 1'b0) fail("dfi_init_complete not dropped in the cycle after start");

    // Held through a random time and until the port has been quiet
    hold  = $urandom_range(40, 3);
    quiet = 0;
    start = cycle;
    while ((cycle - start < hold || quiet < 100) && cycle - start < 5000) begin
      @(posedge clk);
      quiet = (cmd_req_valid === 1'b1) ? 0 : quiet + 1;
    end
    if (quiet < 100) fail("command held on offer for 5000 cycles of a handshake");

    if (train) begin
      q_beat.delete();
      q_rec.delete();
      q_wr.delete();
      trim_wr_allowed = 1;
      load_default_words(f);
      tk_fsp = f;
      tk_arm = -2;
      dram.gate_monitor_on = 0;
      tr_gate_monitor      = 0;
      @(negedge clk);
      phy_gate_early = '0;
      phy_gate_late  = '0;
      fork
        sb_job(f);
      join_none
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++)
        for (int slot = 0; slot < SLOTS; slot++)
          exp_word[tk_fsp][ch][slot] = 16'(mrw_model_track_word(ch, slot));
      tk_arm = tk_fsp;
    end
    @(posedge clk);
    drv_dfi_init_start = 1'b0;
    start = cycle;
    while (dfi_init_complete !== 1'b1 && cycle - start < 400_000) @(posedge clk);
    if (dfi_init_complete !== 1'b1) fail($sformatf("handshake to index %0d not complete after 400000 cycles", f));
    @(posedge clk);
    freq_hs = 0;

    if (train) begin
      if (!sb_done)
        fail($sformatf("set point %0d: training ended before the expected sequence, after %0d events",
                       f, sb_events));
      for (int ch = 0; ch < NUM_CH; ch++)
        for (int slot = 0; slot < SLOTS; slot++)
          if (slot_defined(slot)) exp_word[f][ch][slot] = 16'(mrw_model_job_word(ch, slot));
      check_trim_bus_words($sformatf("after training set point %0d during tracking", f), exp_word[f]);
      sb_abort = 1;
      @(posedge clk);
      sb_abort = 0;
      if (sb_done && q_wr.size() != 0) fail($sformatf("%0d extra training writes", q_wr.size()));
      if (sb_done && q_beat.size() != 0) fail($sformatf("%0d extra commands", q_beat.size()));
      q_wr.delete();
      q_beat.delete();
      q_rec.delete();
      trim_wr_allowed      = 0;
      dram.gate_monitor_on = 1;
      tr_gate_monitor      = 1;
      apb_expect(REG_SP_VALID, 32'(1) << f, 32'(1) << f, "SP_VALID after the training");
      apb_expect(REG_STATUS, 32'(f) << 8, 32'h0000_0700, "STATUS.ACTIVE_FSP after the training");
    end else begin
      apb_expect(REG_IRQ_STATUS, 32'h8, 32'h8, "IRQ_STATUS.FREQ_ERR after an out-of-range index");
      apb_write(REG_IRQ_STATUS, 32'h8);
      apb_expect(REG_STATUS, 32'(tk_fsp) << 8, 32'h0000_0700,
                 "STATUS.ACTIVE_FSP after an out-of-range index");
    end
    q_cmd.delete();
    q_gate.delete();
  endtask

  // Both loops under drift with short, random windows and handshakes during tracking: a
  // training of set point 1 and out-of-range indices
  task automatic tk_short_window();
    int          cycles;
    int          interval;
    int          runtime;
    int          resp;
    bit          trained;
    int          tracked;
    int          next_hs;
    logic [31:0] data;
    if (!$value$plusargs("TRACK_RUN=%d", cycles)) cycles = 40_000;
    tk_boot(2, 1, DR_STEPS);
    interval = $urandom_range(900, 400);
    runtime  = $urandom_range(60, 8);
    resp     = $urandom_range(400, 300);
    for (int f = 0; f < 2; f++) tk_config(f, interval, runtime, resp, 32'h10_0000, 32'h7FFF);
    $display("INTERVAL %0d, OSC_RUNTIME %0d, TPHYUPD_RESP %0d", interval, runtime, resp);
    tk_begin(0, 1);
    tk_clear_irq();
    apb_write(REG_PHYUPD_TO, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    dram.start_drift($urandom_range(1) ? 400 : -400, $urandom_range(1) ? 900 : -900);
    corner_drive_on = 0;
    tk_ctrl_random  = 0;
    upd_grant_on    = 1;
    upd_grant       = '0;
    sw_handshakes   = 0;
    sw_open_starts  = 0;
    sw_on           = 1;
    sw_check        = 1;
    fork
      sw_controller();
      sw_monitor();
    join_none
    tk_run(6, 8);
    dram.gate_monitor_on = 1;
    tr_gate_monitor      = 1;

    // Half the tracking cycles on set point 0, the training, the other half on set point 1
    trained = 0;
    tracked = 0;
    next_hs = $urandom_range(4000, 1500);
    while (tracked < cycles) begin
      @(posedge clk);
      tracked++;
      if (!trained && tracked >= cycles / 2) begin
        sw_handshake(1, 1);
        trained = 1;
      end else if (tracked >= next_hs) begin
        sw_handshake($urandom_range(31, NUM_FSP), 0);
        next_hs = tracked + $urandom_range(4000, 1500);
      end
    end

    // Quiet, with no window left to open, before the words are read
    tr_gate_monitor      = 0;
    dram.gate_monitor_on = 0;
    @(negedge clk);
    phy_gate_early = '0;
    phy_gate_late  = '0;
    repeat (4) @(posedge clk);
    tk_quiet();
    sw_on = 0;
    repeat (4) @(posedge clk);
    sw_check = 0;

    $display("%0d drift commands first offered in an open window, %0d of them in its first two cycles and %0d in the cycle dfi_init_start was seen; %0d job commands; %0d handshakes, %0d started with a window open",
             sw_drift_offers, sw_early_offers, sw_start_offers, sw_job_offers, sw_handshakes,
             sw_open_starts);
    $display("%0d commands first offered with the window closed, %0d during a handshake before dfi_init_start fell",
             sw_window_errors, sw_handshake_errors);
    if (!trained) fail("stimulus: set point 1 was not trained during tracking");
    if (sw_handshakes < 3) fail($sformatf("stimulus: %0d handshakes", sw_handshakes));
    if (sw_job_offers == 0) fail("stimulus: no command of the training job");
    if (sw_drift_offers < 4 * NUM_CH) fail($sformatf("stimulus: %0d drift commands", sw_drift_offers));
    if (tk_write_ops < NUM_CH * L) fail($sformatf("stimulus: %0d write steps", tk_write_ops));
    apb_read(REG_PHYUPD_TO, data);
    $display("%0d phyupd time-outs", data[15:0]);
    if (data[15:0] == 0) fail("stimulus: no phyupd request timed out");
    apb_expect(REG_IRQ_STATUS, 32'h10, 32'h10, "IRQ_STATUS.PHYUPD_TIMEOUT after time-outs");
    tk_check("after short windows and handshakes");
    tk_check_irq("after short windows and handshakes");
    tk_end();
  endtask

  // DISPATCH
  task automatic track_tests(input string name, output bit ran);
    ran = name inside {"track_window_edge", "track_k_runtime", "track_large_drift",
                         "track_cut_window", "track_gate_burst", "track_switch_pending",
                         "track_drift_run", "track_restore", "track_read_cancel",
                         "gate_phyupd", "gate_phyupd_withhold", "upd_short_window"};
    if (!ran) return;
    corner_running = 1;
    case (name)
      "track_window_edge":    tk_window_edge();
      "track_k_runtime":      tk_k_runtime();
      "track_large_drift":    tk_large_drift();
      "track_cut_window":     tk_cut_window();
      "track_gate_burst":     tk_gate_burst();
      "track_switch_pending": tk_switch_pending();
      "track_drift_run":      tk_drift_run();
      "track_restore":        tk_restore_tracked();
      "track_read_cancel":    tk_read_cancel();
      "gate_phyupd":          tk_gate_phyupd();
      "gate_phyupd_withhold": tk_gate_phyupd_withhold();
      "upd_short_window":     tk_short_window();
      default:                fail($sformatf("unknown tracking test %s", name));
    endcase
  endtask
