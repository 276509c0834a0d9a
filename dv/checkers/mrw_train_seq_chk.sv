// Probe, trim-write and command-handshake assertions of the training sequencer.
module mrw_train_seq_chk
  import mrw_pkg::*;
#(
    parameter int unsigned BEAT_W = 128
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     safe_eng_abort,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only PASSES and the trim-write valid are checked
    input fsp_cfg_t                 regs_eng_cfg,
    input logic                     dfi_eng_job_start,
    input logic                     cmd_req_ready,
    input logic                     cmd_rsp_valid,
    input logic        [       1:0] cmd_rsp_ch,
    input logic                     cmd_rsp_last,
    input logic                     eng_cmd_valid,
    input cmd_req_t                 eng_cmd_req,
    input logic        [BEAT_W-1:0] eng_cmd_data,
    input trim_wr_t                 eng_drv_trim_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     seq_eye_probe_ack,
    input logic                     eye_seq_done,
    input logic                     eng_dfi_job_done,
    input job_status_e              eng_dfi_job_status
);

  localparam int unsigned RSP_CNT_W = 8;

  logic                             cmd_accept;
  logic                             pass_accept;  // the command that closes one pass of a probe
  logic                             rsp_accept;  // a command that is answered
  logic                             timeout_end;
  logic [MAX_CH-1:0]                rsp_end;
  logic [MAX_CH-1:0][RSP_CNT_W-1:0] rsp_outstanding_q;
  logic                             rsp_any_outstanding;

  logic                             probe_open_q;
  logic [       2:0]                probe_count_q;
  logic [       2:0]                probe_passes_q;
  logic                             probe_open_now;
  logic [       2:0]                probe_count_now;
  logic                             probe_close;
  logic                             drain_q;  // a command offered when a step limit ended the job
  logic                             fifo_half_q;  // FIFO_WR beat 0 taken, beat 1 owed
  logic                             job_q;  // a training or restore job runs

  assign cmd_accept = eng_cmd_valid && cmd_req_ready;
  assign pass_accept = cmd_accept && (eng_cmd_req.op inside {CMD_CBT_PAT, CMD_WL_PULSE,
                                                             CMD_RDQ_CAL, CMD_GATE_PROBE,
                                                             CMD_FIFO_RD});
  // A command taken after a step-limit stop is answered stale, so it is not counted
  assign rsp_accept = (pass_accept || (cmd_accept && (eng_cmd_req.op == CMD_MRR))) && !drain_q;
  assign timeout_end = eng_dfi_job_done && (eng_dfi_job_status == JOB_TIMEOUT);

  // RESPONSES OUTSTANDING PER CHANNEL
  // Counts restart at a step-limit stop, because the block discards the
  // responses that were owed then and the engine never sees them.
  always_comb begin
    rsp_any_outstanding = 1'b0;
    for (int ch = 0; ch < MAX_CH; ch++) begin
      rsp_end[ch] = cmd_rsp_valid && cmd_rsp_last && (cmd_rsp_ch == CH_W'(ch));
      rsp_any_outstanding |= (rsp_outstanding_q[ch] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_outstanding_q <= '0;
    end else if (safe_eng_abort || timeout_end) begin
      rsp_outstanding_q <= '0;
    end else begin
      for (int ch = 0; ch < MAX_CH; ch++) begin
        if (rsp_accept && (eng_cmd_req.ch == CH_W'(ch)) && !rsp_end[ch]) begin
          rsp_outstanding_q[ch] <= rsp_outstanding_q[ch] + 1'b1;
        end else if (!(rsp_accept && (eng_cmd_req.ch == CH_W'(ch))) && rsp_end[ch] &&
                     (rsp_outstanding_q[ch] != '0)) begin
          rsp_outstanding_q[ch] <= rsp_outstanding_q[ch] - 1'b1;
        end
      end
    end
  end

  // COMMANDS OF THE OPEN PROBE
  assign probe_open_now = probe_open_q || seq_eye_probe_ack;
  assign probe_count_now = seq_eye_probe_ack ? 3'd0 : probe_count_q;
  assign probe_close = probe_open_q && (eng_drv_trim_wr.valid || eye_seq_done || eng_dfi_job_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_open_q <= 1'b0;
      probe_count_q <= '0;
      probe_passes_q <= '0;
      drain_q <= 1'b0;
      fifo_half_q <= 1'b0;
      job_q <= 1'b0;
    end else if (safe_eng_abort) begin
      probe_open_q <= 1'b0;
      probe_count_q <= '0;
      probe_passes_q <= '0;
      drain_q <= 1'b0;
      fifo_half_q <= 1'b0;
      job_q <= 1'b0;
    end else begin
      if (seq_eye_probe_ack) begin
        probe_open_q   <= 1'b1;
        probe_passes_q <= regs_eng_cfg.passes;
        probe_count_q  <= pass_accept ? 3'd1 : 3'd0;
      end else if (probe_close) begin
        probe_open_q <= 1'b0;
      end else if (pass_accept) begin
        probe_count_q <= probe_count_q + 1'b1;
      end
      if (timeout_end && eng_cmd_valid && !cmd_req_ready) begin
        drain_q <= 1'b1;
      end else if (cmd_accept) begin
        drain_q <= 1'b0;
      end
      if (cmd_accept) begin
        fifo_half_q <= (eng_cmd_req.op == CMD_FIFO_WR) && !eng_cmd_req.last;
      end
      if (dfi_eng_job_start) begin
        job_q <= 1'b1;
      end else if (eng_dfi_job_done) begin
        job_q <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  a_no_trim_write_with_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      eng_drv_trim_wr.valid |-> !rsp_any_outstanding)
  else $error("trim write while a probe response is outstanding");

  a_trim_write_inside_job :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      eng_drv_trim_wr.valid |-> job_q)
  else $error("trim write outside a training or restore job");

  a_probe_cmd_inside_probe :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      pass_accept && !drain_q |->
      probe_open_now && (probe_count_now < regs_eng_cfg.passes))
  else $error("probe command outside a probe or beyond P");

  a_probe_has_p_cmds :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      probe_close && !timeout_end |-> (probe_count_q == probe_passes_q))
  else $error("probe closed with %0d commands, P is %0d", probe_count_q, probe_passes_q);

  a_cmd_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      eng_cmd_valid && !cmd_req_ready |=> eng_cmd_valid && $stable(
      eng_cmd_req
  ) && $stable(
      eng_cmd_data
  ))
  else $error("command dropped or changed before it was taken");

  a_fifo_wr_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      cmd_accept && fifo_half_q |-> (eng_cmd_req.op == CMD_FIFO_WR) && eng_cmd_req.last)
  else $error("FIFO_WR beat 0 not followed by its beat 1");

  a_fifo_wr_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      cmd_accept && (eng_cmd_req.op == CMD_FIFO_WR) && eng_cmd_req.last |-> fifo_half_q)
  else $error("FIFO_WR beat 1 without its beat 0");

  a_data_only_on_fifo_wr :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      eng_cmd_valid && (eng_cmd_req.op != CMD_FIFO_WR) |-> (eng_cmd_data == '0))
  else $error("command data on a command other than FIFO_WR");

endmodule

bind mrw_train_seq mrw_train_seq_chk #(
    .BEAT_W(BEAT_W)
) u_train_seq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .safe_eng_abort    (safe_eng_abort),
    .regs_eng_cfg      (regs_eng_cfg),
    .dfi_eng_job_start (dfi_eng_job_start),
    .cmd_req_ready     (cmd_req_ready),
    .cmd_rsp_valid     (cmd_rsp_valid),
    .cmd_rsp_ch        (cmd_rsp_ch),
    .cmd_rsp_last      (cmd_rsp_last),
    .eng_cmd_valid     (eng_cmd_valid),
    .eng_cmd_req       (eng_cmd_req),
    .eng_cmd_data      (eng_cmd_data),
    .eng_drv_trim_wr   (eng_drv_trim_wr),
    .seq_eye_probe_ack (seq_eye_probe_ack),
    .eye_seq_done      (eye_seq_done),
    .eng_dfi_job_done  (eng_dfi_job_done),
    .eng_dfi_job_status(eng_dfi_job_status)
);
