// Probe, trim-write and command-handshake assertions of the training sequencer.
module mrw_train_seq_chk
  import mrw_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              safe_eng_abort,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only PASSES and the trim-write valid are checked
    input fsp_cfg_t          regs_eng_cfg,
    input logic              cmd_req_ready,
    input logic              cmd_rsp_valid,
    input logic        [1:0] cmd_rsp_ch,
    input logic              cmd_rsp_last,
    input logic              eng_cmd_valid,
    input cmd_req_t          eng_cmd_req,
    input trim_wr_t          eng_drv_trim_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              seq_eye_probe_ack,
    input logic              eye_seq_done,
    input logic              eng_dfi_job_done,
    input job_status_e       eng_dfi_job_status
);

  localparam int unsigned RSP_CNT_W = 8;

  logic probe_accept;
  logic [MAX_CH-1:0] probe_rsp_end;
  logic [MAX_CH-1:0][RSP_CNT_W-1:0] rsp_outstanding_q;
  logic rsp_any_outstanding;

  logic probe_open_q;
  logic [2:0] probe_count_q;
  logic [2:0] probe_passes_q;
  logic probe_open_now;
  logic [2:0] probe_count_now;
  logic probe_close;
  logic drain_q;  // a command offered when a step limit ended the job

  assign probe_accept = eng_cmd_valid && cmd_req_ready && (eng_cmd_req.op == CMD_GATE_PROBE);

  // RESPONSES OUTSTANDING PER CHANNEL
  always_comb begin
    rsp_any_outstanding = 1'b0;
    for (int ch = 0; ch < MAX_CH; ch++) begin
      probe_rsp_end[ch] = cmd_rsp_valid && cmd_rsp_last && (cmd_rsp_ch == CH_W'(ch));
      rsp_any_outstanding |= (rsp_outstanding_q[ch] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_outstanding_q <= '0;
    end else begin
      for (int ch = 0; ch < MAX_CH; ch++) begin
        if (probe_accept && (eng_cmd_req.ch == CH_W'(ch)) && !probe_rsp_end[ch]) begin
          rsp_outstanding_q[ch] <= rsp_outstanding_q[ch] + 1'b1;
        end else if (!(probe_accept && (eng_cmd_req.ch == CH_W'(ch))) && probe_rsp_end[ch] &&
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
    end else if (safe_eng_abort) begin
      probe_open_q <= 1'b0;
      probe_count_q <= '0;
      probe_passes_q <= '0;
      drain_q <= 1'b0;
    end else begin
      if (seq_eye_probe_ack) begin
        probe_open_q   <= 1'b1;
        probe_passes_q <= regs_eng_cfg.passes;
        probe_count_q  <= probe_accept ? 3'd1 : 3'd0;
      end else if (probe_close) begin
        probe_open_q <= 1'b0;
      end else if (probe_accept) begin
        probe_count_q <= probe_count_q + 1'b1;
      end
      if (eng_dfi_job_done && (eng_dfi_job_status == JOB_TIMEOUT) && eng_cmd_valid &&
          !cmd_req_ready) begin
        drain_q <= 1'b1;
      end else if (eng_cmd_valid && cmd_req_ready) begin
        drain_q <= 1'b0;
      end
    end
  end

  // ASSERTIONS
  a_no_trim_write_with_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      eng_drv_trim_wr.valid |-> !rsp_any_outstanding)
  else $error("trim write while a probe response is outstanding");

  a_probe_cmd_inside_probe :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      probe_accept && !drain_q |-> probe_open_now && (probe_count_now < regs_eng_cfg.passes))
  else $error("probe command outside a probe or beyond P");

  a_probe_has_p_cmds :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      probe_close && !(eng_dfi_job_done && (eng_dfi_job_status == JOB_TIMEOUT)) |->
      (probe_count_q == probe_passes_q))
  else $error("probe closed with %0d commands, P is %0d", probe_count_q, probe_passes_q);

  a_cmd_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || safe_eng_abort)
      eng_cmd_valid && !cmd_req_ready |=> eng_cmd_valid && $stable(
      eng_cmd_req
  ))
  else $error("command dropped or changed before it was taken");

endmodule

bind mrw_train_seq mrw_train_seq_chk u_train_seq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .safe_eng_abort    (safe_eng_abort),
    .regs_eng_cfg      (regs_eng_cfg),
    .cmd_req_ready     (cmd_req_ready),
    .cmd_rsp_valid     (cmd_rsp_valid),
    .cmd_rsp_ch        (cmd_rsp_ch),
    .cmd_rsp_last      (cmd_rsp_last),
    .eng_cmd_valid     (eng_cmd_valid),
    .eng_cmd_req       (eng_cmd_req),
    .eng_drv_trim_wr   (eng_drv_trim_wr),
    .seq_eye_probe_ack (seq_eye_probe_ack),
    .eye_seq_done      (eye_seq_done),
    .eng_dfi_job_done  (eng_dfi_job_done),
    .eng_dfi_job_status(eng_dfi_job_status)
);
