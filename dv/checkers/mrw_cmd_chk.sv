// Command-request port rules, bound into mrw_top.
module mrw_cmd_chk
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    localparam int unsigned BEAT_W       = 64 * LANES_PER_CH
) (
    input logic clk,
    input logic rst_n_sync,

    input logic              cmd_req_valid,
    input logic              cmd_req_ready,
    input logic [       1:0] cmd_req_ch,
    input logic [       3:0] cmd_req_op,
    input logic [       7:0] cmd_req_mr_addr,
    input logic [       7:0] cmd_req_mr_opcode,
    input logic              cmd_req_last,
    input logic [BEAT_W-1:0] cmd_req_data,

    // RESPONSES AND STOPS
    input logic cmd_rsp_valid,
    input logic [1:0] cmd_rsp_ch,
    input logic cmd_rsp_last,
    input logic safe_fault,
    input logic mux_cmd_valid,  // offer before the filter's hold
    input logic filt_eng_rsp_valid,
    input logic filt_regs_rsp_err,
    input logic eng_dfi_job_done,
    input job_status_e eng_dfi_job_status,
    input logic [23:0] step_limit,
    input logic drain_all,  // the wrapper drains every channel of filter A
    input logic filter_clear,  // the wrapper resets filter A
    input logic fault_injected  // a test upset a flop, the lockstep checker's bit
);

  logic [BEAT_W+22:0] payload;

  assign payload = {
    cmd_req_ch, cmd_req_op, cmd_req_mr_addr, cmd_req_mr_opcode, cmd_req_last, cmd_req_data
  };

  // From the edge after reset is seen, as in the DFI checker
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n_sync |=> !cmd_req_valid)
  else $error("cmd_req_valid high in reset");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid && !cmd_req_ready |=> cmd_req_valid)
  else $error("cmd_req_valid dropped before the transfer");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid && !cmd_req_ready |=> $stable(
      payload
  ))
  else $error("command payload changed while waiting for cmd_req_ready");

  a_known_op :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid |-> cmd_req_op <= 4'(CMD_GATE_PROBE))
  else $error("reserved command code %0d issued", cmd_req_op);

  a_channel_in_range :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid |-> 32'(cmd_req_ch) < NUM_CH)
  else $error("command for channel %0d beyond NUM_CH", cmd_req_ch);

  // Only FIFO_WR has two beats.
  a_single_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid && cmd_req_op != 4'(CMD_FIFO_WR) |-> cmd_req_last)
  else $error("command op %0d offered without cmd_req_last", cmd_req_op);

  // FIFO_WR BURSTS
  logic       fifo_open_q;
  logic [1:0] fifo_ch_q;
  logic       take;

  assign take = cmd_req_valid && cmd_req_ready;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      fifo_open_q <= 1'b0;
      fifo_ch_q   <= '0;
    end else if (take && cmd_req_op == 4'(CMD_FIFO_WR)) begin
      fifo_open_q <= !cmd_req_last;
      fifo_ch_q   <= cmd_req_ch;
    end else if (take) begin
      fifo_open_q <= 1'b0;
    end
  end

  a_fifo_wr_finished :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      take && fifo_open_q |->
      cmd_req_op == 4'(CMD_FIFO_WR) && cmd_req_ch == fifo_ch_q && cmd_req_last)
  else
    $error(
        "beat after an open FIFO_WR of channel %0d is op %0d channel %0d last %0b",
        fifo_ch_q,
        cmd_req_op,
        cmd_req_ch,
        cmd_req_last
    );

  // STALE RESPONSES
  // Model of the owed and stale counts from the port alone, by the rules of
  // the specification: a stop turns every owed response stale, a command
  // taken during an abort or left on offer by a stop is stale when it is
  // taken, a response is judged by its first beat, and the stale counts are
  // forgotten STEP_LIMIT cycles after a response last turned stale. Their
  // channels then drain: every beat is consumed and reported, no command is
  // counted or newly offered, until STEP_LIMIT cycles pass with no beat or
  // taken command on a draining channel.
  int                owed_q                                                     [NUM_CH];
  int                stale_q                                                    [NUM_CH];
  bit                in_rsp_q                                                   [NUM_CH];
  bit                rsp_live_q                                                 [NUM_CH];
  bit                rsp_drop_q                                                 [NUM_CH];
  bit                beat_pass_q;
  bit                beat_drop_q;
  bit                abort_q;
  bit                left_on_offer_q;
  bit                offer_seen_q;
  int                drain_left_q;
  int                quiet_left_q;
  int                drain_events_q;  // beats and takes that extended the drain
  logic [NUM_CH-1:0] stale_now;
  logic [NUM_CH-1:0] drain_q;
  logic [NUM_CH-1:0] drain_now;
  logic [NUM_CH-1:0] drain_enter;

  function automatic bit has_response(input logic [3:0] op);
    return op inside {4'(CMD_MRR), 4'(CMD_FIFO_RD), 4'(CMD_RDQ_CAL), 4'(CMD_CBT_PAT),
                      4'(CMD_WL_PULSE), 4'(CMD_GATE_PROBE)};
  endfunction

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      stale_now[ch] = stale_q[ch] != 0;
    end
  end

  // The give-up and the wrapper's drain request take effect in their own cycle.
  always_comb begin
    drain_enter = '0;
    if (drain_left_q == 1) drain_enter = stale_now;
    if (drain_all) drain_enter = '1;
    drain_now = drain_q | drain_enter;
  end

  always_ff @(posedge clk or negedge rst_n_sync) begin
    bit stop;
    bit added;
    if (!rst_n_sync) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        owed_q[ch]     <= 0;
        stale_q[ch]    <= 0;
        in_rsp_q[ch]   <= 0;
        rsp_live_q[ch] <= 0;
        rsp_drop_q[ch] <= 0;
      end
      beat_pass_q     <= 0;
      beat_drop_q     <= 0;
      abort_q         <= 0;
      left_on_offer_q <= 0;
      offer_seen_q    <= 0;
      drain_left_q    <= 0;
      quiet_left_q    <= 0;
      drain_events_q  <= 0;
      drain_q         <= '0;
    end else if (filter_clear) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        owed_q[ch]     <= 0;
        stale_q[ch]    <= 0;
        in_rsp_q[ch]   <= 0;
        rsp_live_q[ch] <= 0;
        rsp_drop_q[ch] <= 0;
      end
      beat_pass_q     <= 0;
      beat_drop_q     <= 0;
      abort_q         <= 0;
      left_on_offer_q <= 0;
      offer_seen_q    <= 0;
      drain_left_q    <= 0;
      quiet_left_q    <= 0;
      drain_events_q  <= 0;
      drain_q         <= '0;
    end else begin
      int owed[NUM_CH];
      int stale[NUM_CH];
      bit drain_busy;
      owed = owed_q;
      drain_busy = 0;
      stale = stale_q;
      stop = (safe_fault && !abort_q) || (eng_dfi_job_done && eng_dfi_job_status == JOB_TIMEOUT);
      added = 0;
      beat_pass_q <= 0;
      beat_drop_q <= cmd_rsp_valid && int'(cmd_rsp_ch) >= NUM_CH;
      if (drain_left_q == 1 && stale_now != '0) begin
        foreach (stale[ch]) stale[ch] = 0;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (stop || safe_fault) begin
          if (owed[ch] != 0) added = 1;
          stale[ch] += owed[ch];
          owed[ch] = 0;
          if (in_rsp_q[ch]) rsp_live_q[ch] <= 0;
        end
        if (cmd_rsp_valid && int'(cmd_rsp_ch) == ch) begin
          bit live;
          bit drop;
          live = (stop || safe_fault) ? 0 : rsp_live_q[ch];
          drop = rsp_drop_q[ch];
          if (!in_rsp_q[ch]) begin
            live = (stale[ch] == 0) && (owed[ch] != 0);
            drop = (stale[ch] == 0) && (owed[ch] == 0);
          end
          rsp_live_q[ch] <= live;
          rsp_drop_q[ch] <= drop;
          beat_pass_q    <= live;
          beat_drop_q    <= drop;
          in_rsp_q[ch]   <= !cmd_rsp_last;
          if (cmd_rsp_last) begin
            if (live) owed[ch]--;
            else if (stale[ch] != 0) stale[ch]--;
          end
        end
        if (drain_now[ch]) begin
          // everything of a draining channel is forgotten and its beats reported
          if ((cmd_rsp_valid && int'(cmd_rsp_ch) == ch) || (take && int'(cmd_req_ch) == ch)) begin
            drain_busy = 1;
          end
          if (cmd_rsp_valid && int'(cmd_rsp_ch) == ch) begin
            beat_pass_q <= 0;
            beat_drop_q <= 1;
          end
          owed[ch]  = 0;
          stale[ch] = 0;
          in_rsp_q[ch]   <= 0;
          rsp_live_q[ch] <= 0;
          rsp_drop_q[ch] <= 0;
        end else if (take && int'(cmd_req_ch) == ch && has_response(cmd_req_op)) begin
          if (stop || safe_fault || left_on_offer_q) begin
            stale[ch]++;
            added = 1;
          end else begin
            owed[ch]++;
          end
        end
      end
      // only the first 20 * NUM_CH beats and takes after an entry extend the drain
      if (drain_enter != '0) begin
        drain_events_q <= 0;
      end else if (drain_busy && drain_events_q < 20 * NUM_CH) begin
        drain_events_q <= drain_events_q + 1;
      end else begin
        drain_busy = 0;
      end
      if (drain_enter != '0 || drain_busy) begin
        quiet_left_q <= (step_limit == 0) ? 1 : int'(step_limit);
        drain_q      <= drain_now;
      end else if (drain_q != '0 && quiet_left_q <= 1) begin
        quiet_left_q   <= 0;
        drain_events_q <= 0;
        drain_q        <= '0;
      end else if (drain_q != '0) begin
        quiet_left_q <= quiet_left_q - 1;
      end
      owed_q  <= owed;
      stale_q <= stale;
      abort_q <= safe_fault;
      if (take) left_on_offer_q <= 0;
      if (stop && mux_cmd_valid && !take) left_on_offer_q <= 1;
      offer_seen_q <= cmd_req_valid && !cmd_req_ready;
      if (added) drain_left_q <= (step_limit == 0) ? 1 : int'(step_limit);
      else if (stale_now != '0 && drain_left_q != 0) drain_left_q <= drain_left_q - 1;
    end
  end

  // The model follows the specification, so it no longer matches the block
  // once a test has upset a flop of response filter A.
  logic model_off;

  assign model_off = !rst_n_sync || fault_injected;

  // An offer already on the port when its channel's responses turn stale
  // or a drain begins stays there, so only a command offered afresh is
  // checked.
  a_no_offer_while_held :
  assert property (@(posedge clk) disable iff (model_off)
      cmd_req_valid && !offer_seen_q && 32'(cmd_req_ch) < NUM_CH |->
      !stale_now[cmd_req_ch] && !drain_now[cmd_req_ch])
  else
    $error(
        "command of channel %0d offered while it has %0d stale responses or drains (%0b)",
        cmd_req_ch,
        stale_q[cmd_req_ch],
        drain_now[cmd_req_ch]
    );

  // The filter's counts are 4 bits wide
  logic counts_fit;

  always_comb begin
    counts_fit = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (owed_q[ch] > 15 || stale_q[ch] > 15) counts_fit = 1'b0;
    end
  end

  a_counts_fit :
  assert property (@(posedge clk) disable iff (model_off) counts_fit)
  else $error("more than 15 responses owed or stale on one channel");

  // Beats passed on and beats reported, one cycle after the port
  a_rsp_passed :
  assert property (@(posedge clk) disable iff (model_off) filt_eng_rsp_valid == beat_pass_q)
  else
    $error(
        "response beat %s",
        filt_eng_rsp_valid ? "passed on against the counts" : "owed but not passed on"
    );

  a_rsp_err :
  assert property (@(posedge clk) disable iff (model_off) filt_regs_rsp_err == beat_drop_q)
  else
    $error(
        "RSP_ERR %s",
        filt_regs_rsp_err ? "for a beat that was owed" : "missing for a beat owed nothing"
    );

  a_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid && cmd_req_op != 4'(CMD_FIFO_WR) |-> cmd_req_data == '0)
  else $error("non-zero data on a command other than FIFO_WR");

endmodule

bind mrw_top mrw_cmd_chk #(
    .NUM_CH      (NUM_CH),
    .LANES_PER_CH(LANES_PER_CH)
) u_cmd_chk (
    .clk               (clk),
    .rst_n_sync        (rst_n_sync),
    .cmd_req_valid     (cmd_req_valid),
    .cmd_req_ready     (cmd_req_ready),
    .cmd_req_ch        (cmd_req_ch),
    .cmd_req_op        (cmd_req_op),
    .cmd_req_mr_addr   (cmd_req_mr_addr),
    .cmd_req_mr_opcode (cmd_req_mr_opcode),
    .cmd_req_last      (cmd_req_last),
    .cmd_req_data      (cmd_req_data),
    .cmd_rsp_valid     (cmd_rsp_valid),
    .cmd_rsp_ch        (cmd_rsp_ch),
    .cmd_rsp_last      (cmd_rsp_last),
    .safe_fault        (safe_fault),
    .mux_cmd_valid     (mux_cmd_valid),
    .filt_eng_rsp_valid(u_lockstep.u_filter_a.filt_eng_rsp_valid),
    .filt_regs_rsp_err (filt_regs_rsp_err),
    .eng_dfi_job_done  (eng_dfi_job_done),
    .eng_dfi_job_status(eng_dfi_job_status),
    .step_limit        (regs_eng_cfg.step_limit),
    .drain_all         (u_lockstep.u_resync_a.resync_filt_drain_all),
    .filter_clear      (u_lockstep.u_resync_a.resync_filt_clear),
    .fault_injected    (u_lockstep_chk.fault_injected)
);
