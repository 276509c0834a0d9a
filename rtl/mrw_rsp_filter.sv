// Owed-response counters, stale give-up and channel drain, command hold and FIFO_WR finish of one lockstep side.
module mrw_rsp_filter
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    localparam int unsigned BEAT_W       = 64 * LANES_PER_CH,
    localparam int unsigned LIMIT_W      = 24,
    localparam int unsigned SIG_W        = 64
) (
    input logic clk,
    input logic rst_n,

    // STOP EVENTS
    input logic                      safe_eng_abort,
    input logic                      eng_filt_job_done,
    input job_status_e               eng_filt_job_status,
    input logic        [LIMIT_W-1:0] regs_filt_step_limit,

    // COMMAND PORT
    input  logic               mux_filt_cmd_valid,
    input  logic    [CH_W-1:0] mux_filt_cmd_ch,
    input  cmd_op_e            mux_filt_cmd_op,
    input  logic               mux_filt_cmd_last,
    input  logic               cmd_req_ready,
    output logic               filt_cmd_valid,
    output logic               filt_rec_cmd_ready,
    output logic               filt_rec_block,

    // FIFO_WR FINISH
    input  logic            eng_filt_cmd_valid,   // the side's engine offers a command
    input  logic            rec_filt_hold_valid,  // the recovery unit holds an engine offer
    output logic            filt_rec_fin_valid,
    output logic [CH_W-1:0] filt_rec_fin_ch,
    output logic            filt_rec_fin_open,    // an open burst may still need its beat 1

    // RESPONSE PORT
    input  logic              cmd_rsp_valid,
    input  logic [  CH_W-1:0] cmd_rsp_ch,
    input  logic              cmd_rsp_last,
    input  logic [BEAT_W-1:0] cmd_rsp_data,
    output logic              filt_eng_rsp_valid,
    output logic [  CH_W-1:0] filt_eng_rsp_ch,
    output logic              filt_eng_rsp_last,
    output logic [BEAT_W-1:0] filt_eng_rsp_data,

    // REGISTER FILE
    output logic            filt_regs_rsp_err,
    output logic            filt_regs_drain_timeout,
    output logic [CH_W-1:0] filt_regs_drain_ch,

    // LOCKSTEP WRAPPER
    input  logic             ls_filt_drain_all,  // every channel enters the drain
    input  logic             ls_filt_clear,      // every flop back to its reset value
    output logic             filt_ls_idle,
    output logic [SIG_W-1:0] filt_ls_signature
);

  localparam int unsigned OWED_W = 4;  // P is at most 7, so at most 8 owed per channel
  // Beats and takes that may extend a drain, above the 19 a channel can have
  // when it keeps the latency bound (8 two-beat responses, one command taken
  // from the port and its two beats).
  localparam int unsigned DRAIN_EVENTS = 20 * NUM_CH;
  localparam int unsigned EVENTS_W = $clog2(DRAIN_EVENTS + 1);

  typedef logic [OWED_W-1:0] owed_t;

  // Judgement of a response, taken at its first beat
  typedef enum logic [1:0] {
    RSP_PASS  = 2'd0,  // owed to the engines, passed on
    RSP_STALE = 2'd1,  // owed to a stopped job, consumed
    RSP_DROP  = 2'd2   // owed nothing, dropped and reported
  } rsp_kind_e;

  function automatic logic has_response(input cmd_op_e op);
    unique case (op)
      CMD_MRR, CMD_FIFO_RD, CMD_RDQ_CAL, CMD_CBT_PAT, CMD_WL_PULSE, CMD_GATE_PROBE: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // STOP DETECTION
  // ---------------------------------------------------------------------
  // A stop pulse comes from a step limit (the job end of this side's
  // engine) or the first cycle of an abort. While the abort lasts every owed
  // response is stale, which also covers a command the engines left on offer.
  logic abort_q;
  logic stop_pulse;
  logic stop_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else if (ls_filt_clear) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= safe_eng_abort;
    end
  end

  assign stop_pulse = (safe_eng_abort && !abort_q) ||
      (eng_filt_job_done && (eng_filt_job_status == JOB_TIMEOUT));
  assign stop_level = stop_pulse || safe_eng_abort;

  // ---------------------------------------------------------------------
  // COMMAND HOLD
  // ---------------------------------------------------------------------
  // A command is held back only before it reaches the port. An offer that
  // is already on the port when responses turn stale or a drain begins
  // stays there, so the valid-ready rule holds.
  logic [NUM_CH-1:0] stale_nz;
  logic [NUM_CH-1:0] drain_now;  // draining this cycle, entry included
  logic              offer_on_port_q;
  logic              block;
  logic              take;

  logic              offer_held;

  always_comb begin
    offer_held = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (32'(mux_filt_cmd_ch) == ch) begin
        offer_held = stale_nz[ch] || drain_now[ch];
      end
    end
  end

  assign block              = offer_held && !offer_on_port_q;
  assign filt_cmd_valid     = mux_filt_cmd_valid && !block;
  assign filt_rec_cmd_ready = cmd_req_ready && !block;
  assign filt_rec_block     = mux_filt_cmd_valid && block;
  assign take               = filt_cmd_valid && cmd_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_on_port_q <= 1'b0;
    end else if (ls_filt_clear) begin
      offer_on_port_q <= 1'b0;
    end else begin
      offer_on_port_q <= filt_cmd_valid && !cmd_req_ready;
    end
  end

  // A command still offered when a step limit stops the job is no longer
  // awaited by the engines, so its response is counted as stale.
  logic after_stop_q;
  logic after_stop_d;

  always_comb begin
    after_stop_d = after_stop_q;
    if (take) begin
      after_stop_d = 1'b0;
    end
    if (stop_pulse && mux_filt_cmd_valid && !take) begin
      after_stop_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_stop_q <= 1'b0;
    end else if (ls_filt_clear) begin
      after_stop_q <= 1'b0;
    end else begin
      after_stop_q <= after_stop_d;
    end
  end

  // ---------------------------------------------------------------------
  // OWED AND STALE COUNTS
  // ---------------------------------------------------------------------
  owed_t     [NUM_CH-1:0] live_q;
  owed_t     [NUM_CH-1:0] live_d;
  owed_t     [NUM_CH-1:0] stale_q;
  owed_t     [NUM_CH-1:0] stale_d;
  logic      [NUM_CH-1:0] in_rsp_q;  // a response has begun and not ended
  logic      [NUM_CH-1:0] in_rsp_d;
  rsp_kind_e [NUM_CH-1:0] kind_q;
  rsp_kind_e [NUM_CH-1:0] kind_d;
  logic      [NUM_CH-1:0] stale_add;  // a response turned stale this cycle
  logic                   beat_pass;
  logic                   beat_drop;
  logic                   beat_drain;
  logic                   drain_expire;

  always_comb begin
    live_d    = live_q;
    stale_d   = stale_q;
    in_rsp_d  = in_rsp_q;
    kind_d    = kind_q;
    stale_add = '0;
    beat_pass  = 1'b0;
    beat_drain = 1'b0;
    beat_drop  = (32'(cmd_rsp_ch) >= NUM_CH);  // no such channel

    // stale responses given up, their channels drain below
    if (drain_expire) begin
      stale_d = '0;
    end

    for (int ch = 0; ch < NUM_CH; ch++) begin
      // stop: every owed response of the channel turns stale, one in
      // flight included
      if (stop_level) begin
        stale_d[ch]   = stale_d[ch] + live_q[ch];
        stale_add[ch] = (live_q[ch] != '0);
        live_d[ch]    = '0;
        if (in_rsp_q[ch] && kind_q[ch] == RSP_PASS) begin
          kind_d[ch] = RSP_STALE;
        end
      end

      // response beat, judged at the first one
      if (cmd_rsp_valid && 32'(cmd_rsp_ch) == ch) begin
        if (!in_rsp_q[ch]) begin
          if (stale_d[ch] != '0) begin
            kind_d[ch] = RSP_STALE;
          end else if (live_d[ch] != '0) begin
            kind_d[ch] = RSP_PASS;
          end else begin
            kind_d[ch] = RSP_DROP;
          end
        end
        in_rsp_d[ch] = !cmd_rsp_last;
        beat_pass    = (kind_d[ch] == RSP_PASS);
        beat_drop    = (kind_d[ch] == RSP_DROP);
        if (cmd_rsp_last) begin
          if (kind_d[ch] == RSP_PASS) begin
            live_d[ch] = live_d[ch] - OWED_W'(1);
          end else if (kind_d[ch] == RSP_STALE && stale_d[ch] != '0) begin
            stale_d[ch] = stale_d[ch] - OWED_W'(1);
          end
        end
      end

      // command taken
      if (take && 32'(mux_filt_cmd_ch) == ch && has_response(mux_filt_cmd_op)) begin
        if (stop_level || after_stop_q) begin
          stale_d[ch]   = stale_d[ch] + OWED_W'(1);
          stale_add[ch] = 1'b1;
        end else begin
          live_d[ch] = live_d[ch] + OWED_W'(1);
        end
      end

      // A draining channel owes nothing and judges nothing. Its beats are
      // consumed and reported, and a command taken from the port is not counted.
      if (drain_now[ch]) begin
        live_d[ch]    = '0;
        stale_d[ch]   = '0;
        in_rsp_d[ch]  = 1'b0;
        stale_add[ch] = 1'b0;
        if (cmd_rsp_valid && 32'(cmd_rsp_ch) == ch) begin
          beat_pass  = 1'b0;
          beat_drop  = 1'b0;
          beat_drain = 1'b1;
        end
      end

      // unused judgement back to its reset value
      if (!in_rsp_d[ch]) begin
        kind_d[ch] = RSP_PASS;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= '0;
      stale_q  <= '0;
      in_rsp_q <= '0;
      kind_q   <= {NUM_CH{RSP_PASS}};
    end else if (ls_filt_clear) begin
      live_q   <= '0;
      stale_q  <= '0;
      in_rsp_q <= '0;
      kind_q   <= {NUM_CH{RSP_PASS}};
    end else begin
      live_q   <= live_d;
      stale_q  <= stale_d;
      in_rsp_q <= in_rsp_d;
      kind_q   <= kind_d;
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      stale_nz[ch] = (stale_q[ch] != '0);
    end
  end

  // ---------------------------------------------------------------------
  // GIVE-UP TIMER
  // ---------------------------------------------------------------------
  // Reloaded whenever a response turns stale, so every stale response gets
  // the full STEP_LIMIT. A zero limit counts as one cycle.
  logic [LIMIT_W-1:0] drain_left_q;
  logic [LIMIT_W-1:0] drain_left_d;
  logic [LIMIT_W-1:0] limit;
  logic               stale_any;
  logic [   CH_W-1:0] drain_ch;

  assign limit = (regs_filt_step_limit == '0) ? LIMIT_W'(1) : regs_filt_step_limit;
  assign stale_any = |stale_nz;
  // A count that turned stale without a reload (only an upset does that)
  // finds the timer at 0 and is given up at once instead of holding its
  // channel for ever.
  assign drain_expire = stale_any && (drain_left_q <= LIMIT_W'(1));

  always_comb begin
    drain_left_d = drain_left_q;
    if (|stale_add) begin
      drain_left_d = limit;
    end else if (!stale_any) begin
      drain_left_d = '0;
    end else if (drain_left_q != '0) begin
      drain_left_d = drain_left_q - LIMIT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_left_q <= '0;
    end else if (ls_filt_clear) begin
      drain_left_q <= '0;
    end else begin
      drain_left_q <= drain_left_d;
    end
  end

  // ---------------------------------------------------------------------
  // CHANNEL DRAIN
  // ---------------------------------------------------------------------
  // A given-up channel drains until it has been quiet for STEP_LIMIT
  // cycles, the latency bound of the port, so a late response is never
  // taken for a later command. One quiet counter serves every draining
  // channel, and a beat or taken command of one of them reloads it.
  // Only the first DRAIN_EVENTS of those after the last entry reload it, so
  // a port that never stops sending beats cannot hold the drain open.
  logic [  NUM_CH-1:0] drain_q;
  logic [  NUM_CH-1:0] drain_d;
  logic [  NUM_CH-1:0] drain_enter;
  logic [  NUM_CH-1:0] drain_busy;
  logic [ LIMIT_W-1:0] quiet_left_q;
  logic [ LIMIT_W-1:0] quiet_left_d;
  logic [EVENTS_W-1:0] drain_events_q;
  logic [EVENTS_W-1:0] drain_events_d;
  logic                drain_extend;
  logic                drain_event;
  logic                drain_leave;

  assign drain_enter = ls_filt_drain_all ? '1 : (drain_expire ? stale_nz : '0);
  assign drain_now   = drain_q | drain_enter;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      drain_busy[ch] = drain_now[ch] &&
          ((cmd_rsp_valid && 32'(cmd_rsp_ch) == ch) || (take && 32'(mux_filt_cmd_ch) == ch));
    end
  end

  assign drain_extend = |drain_busy && (drain_events_q != EVENTS_W'(DRAIN_EVENTS));
  assign drain_event  = |drain_enter || drain_extend;
  // A drain found with the counter at 0 (only an upset does that) ends at once.
  assign drain_leave  = |drain_q && !drain_event && (quiet_left_q <= LIMIT_W'(1));

  // extensions since the last entry, held at 0 while nothing drains
  always_comb begin
    drain_events_d = drain_events_q;
    if (|drain_enter || drain_leave || drain_q == '0) begin
      drain_events_d = '0;
    end else if (drain_extend) begin
      drain_events_d = drain_events_q + EVENTS_W'(1);
    end
  end

  always_comb begin
    quiet_left_d = quiet_left_q;
    drain_d      = drain_leave ? '0 : drain_now;
    if (drain_event) begin
      quiet_left_d = limit;
    end else if (drain_q == '0) begin
      quiet_left_d = '0;
    end else if (quiet_left_q != '0) begin
      quiet_left_d = quiet_left_q - LIMIT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q        <= '0;
      quiet_left_q   <= '0;
      drain_events_q <= '0;
    end else if (ls_filt_clear) begin
      drain_q        <= '0;
      quiet_left_q   <= '0;
      drain_events_q <= '0;
    end else begin
      drain_q        <= drain_d;
      quiet_left_q   <= quiet_left_d;
      drain_events_q <= drain_events_d;
    end
  end

  // lowest channel still draining
  always_comb begin
    drain_ch = '0;
    for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
      if (stale_nz[ch]) begin
        drain_ch = CH_W'(ch);
      end
    end
  end

  // ---------------------------------------------------------------------
  // FILTERED BEATS AND REPORTS
  // ---------------------------------------------------------------------
  logic              rsp_valid_q;
  logic [  CH_W-1:0] rsp_ch_q;
  logic              rsp_last_q;
  logic [BEAT_W-1:0] rsp_data_q;
  logic              rsp_err_q;
  logic              drain_timeout_q;
  logic [  CH_W-1:0] drain_ch_q;
  logic              rsp_we;

  assign rsp_we = cmd_rsp_valid && beat_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q     <= 1'b0;
      rsp_err_q       <= 1'b0;
      drain_timeout_q <= 1'b0;
    end else if (ls_filt_clear) begin
      rsp_valid_q     <= 1'b0;
      rsp_err_q       <= 1'b0;
      drain_timeout_q <= 1'b0;
    end else begin
      rsp_valid_q     <= rsp_we;
      rsp_err_q       <= cmd_rsp_valid && (beat_drop || beat_drain);
      drain_timeout_q <= drain_expire;
    end
  end

  // Nothing passes during an abort, so the beat register is cleared then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_ch_q   <= '0;
      rsp_last_q <= 1'b0;
      rsp_data_q <= '0;
    end else if (ls_filt_clear) begin
      rsp_ch_q   <= '0;
      rsp_last_q <= 1'b0;
      rsp_data_q <= '0;
    end else if (rsp_we || safe_eng_abort) begin
      rsp_ch_q   <= rsp_we ? cmd_rsp_ch : '0;
      rsp_last_q <= rsp_we && cmd_rsp_last;
      rsp_data_q <= rsp_we ? cmd_rsp_data : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_ch_q <= '0;
    end else if (ls_filt_clear) begin
      drain_ch_q <= '0;
    end else begin
      drain_ch_q <= drain_expire ? drain_ch : '0;
    end
  end

  // ---------------------------------------------------------------------
  // FIFO_WR FINISH
  // ---------------------------------------------------------------------
  // After a stop the engines never send beat 1 of a FIFO_WR whose beat 0
  // was taken, unless it is already on offer. The port would be left in
  // the middle of a burst, so the recovery unit offers beat 1 with zero
  // data when this side asks for it.
  //
  // The state is kept twice and the request needs both copies. An upset
  // that fakes an open burst would otherwise send a lone beat 1 once the
  // safe-state abort, itself a stop, arms the finish.
  typedef struct packed {
    logic            open;   // beat 0 taken, beat 1 not yet
    logic [CH_W-1:0] ch;
    logic            armed;  // a stopped engine may leave a FIFO_WR open
    logic            fin;    // beat 1 of our own on offer
  } finish_t;

  function automatic finish_t finish_next(
      input finish_t now, input logic take_now, input cmd_op_e op, input logic last,
      input logic [CH_W-1:0] ch, input logic stop, input logic held, input logic engine_offer);
    finish_t next;
    next = now;

    if (take_now && op == CMD_FIFO_WR) begin
      next.open = !last;
      next.ch   = ch;
    end

    if (now.fin && take_now && !held) begin
      next.fin = 1'b0;
    end else if (now.armed && now.open && !now.fin && !held && !engine_offer) begin
      next.fin = 1'b1;
    end

    // armed from the stop until nothing the engines left can open a burst
    if (stop) begin
      next.armed = 1'b1;
    end else if (!next.open && !held && !engine_offer && !now.fin) begin
      next.armed = 1'b0;
    end

    if (!next.open && !next.fin) begin
      next.ch = '0;
    end
    return next;
  endfunction

  logic               fifo_open_q;
  logic    [CH_W-1:0] fifo_ch_q;
  logic               stop_armed_q;
  logic               fin_valid_q;
  finish_t            finish_twin_q;  // second copy of the four flops above
  finish_t            finish_now;
  finish_t            finish_d;
  finish_t            finish_twin_d;
  logic               finish_agree;

  assign finish_now = '{
          open: fifo_open_q,
          ch: fifo_ch_q,
          armed: stop_armed_q,
          fin: fin_valid_q
      };

  assign finish_d = finish_next(
      finish_now,
      take,
      mux_filt_cmd_op,
      mux_filt_cmd_last,
      mux_filt_cmd_ch,
      stop_pulse,
      rec_filt_hold_valid,
      eng_filt_cmd_valid
  );

  assign finish_twin_d = finish_next(
      finish_twin_q,
      take,
      mux_filt_cmd_op,
      mux_filt_cmd_last,
      mux_filt_cmd_ch,
      stop_pulse,
      rec_filt_hold_valid,
      eng_filt_cmd_valid
  );

  assign finish_agree = (finish_now == finish_twin_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_open_q   <= 1'b0;
      fifo_ch_q     <= '0;
      stop_armed_q  <= 1'b0;
      fin_valid_q   <= 1'b0;
      finish_twin_q <= '0;
    end else if (ls_filt_clear) begin
      fifo_open_q   <= 1'b0;
      fifo_ch_q     <= '0;
      stop_armed_q  <= 1'b0;
      fin_valid_q   <= 1'b0;
      finish_twin_q <= '0;
    end else begin
      fifo_open_q   <= finish_d.open;
      fifo_ch_q     <= finish_d.ch;
      stop_armed_q  <= finish_d.armed;
      fin_valid_q   <= finish_d.fin;
      finish_twin_q <= finish_twin_d;
    end
  end

  // ---------------------------------------------------------------------
  // STATE SIGNATURE
  // ---------------------------------------------------------------------
  // XOR fold of every flop, so a single upset always changes the signature.
  localparam int unsigned KIND_W = $bits(rsp_kind_e);
  localparam int unsigned STATE_W = 3 + NUM_CH * (2 * OWED_W + 2 + KIND_W) + 2 * LIMIT_W +
      EVENTS_W + (4 + 2 * CH_W + BEAT_W) + 2 * (3 + CH_W);
  localparam int unsigned SIG_WORDS = (STATE_W + SIG_W - 1) / SIG_W;

  logic [        STATE_W-1:0] state_bits;
  logic [SIG_WORDS*SIG_W-1:0] state_padded;
  logic [          SIG_W-1:0] signature;

  assign state_bits = {
    abort_q,
    offer_on_port_q,
    after_stop_q,
    live_q,
    stale_q,
    in_rsp_q,
    kind_q,
    drain_left_q,
    drain_q,
    quiet_left_q,
    drain_events_q,
    rsp_valid_q,
    rsp_ch_q,
    rsp_last_q,
    rsp_data_q,
    rsp_err_q,
    drain_timeout_q,
    drain_ch_q,
    fifo_open_q,
    fifo_ch_q,
    stop_armed_q,
    fin_valid_q,
    finish_twin_q
  };

  assign state_padded = (SIG_WORDS * SIG_W)'(state_bits);

  always_comb begin
    signature = '0;
    for (int word = 0; word < SIG_WORDS; word++) begin
      signature ^= state_padded[word*SIG_W+:SIG_W];
    end
  end

  // ---------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------
  assign filt_rec_fin_valid      = finish_agree && fin_valid_q;
  assign filt_rec_fin_ch         = fifo_ch_q;
  assign filt_rec_fin_open       = finish_agree && stop_armed_q && fifo_open_q;
  assign filt_ls_idle            = (drain_now == '0) && !stale_any && !filt_rec_fin_open;
  assign filt_eng_rsp_valid      = rsp_valid_q;
  assign filt_eng_rsp_ch         = rsp_ch_q;
  assign filt_eng_rsp_last       = rsp_last_q;
  assign filt_eng_rsp_data       = rsp_data_q;
  assign filt_regs_rsp_err       = rsp_err_q;
  assign filt_regs_drain_timeout = drain_timeout_q;
  assign filt_regs_drain_ch      = drain_ch_q;
  assign filt_ls_signature       = signature;

endmodule
