// Probe and command issue of the training sequencer: trim writes, settle, passes and results.
module mrw_seq_issue
  import mrw_pkg::*;
  import mrw_ucode_pkg::*;
#(
    parameter int unsigned LANES_PER_CH = 2,
    parameter int unsigned NUM_UNITS    = 8 * LANES_PER_CH,
    parameter int unsigned BEAT_W       = 64 * LANES_PER_CH
) (
    input logic clk,
    input logic rst_n,
    input logic safe_eng_abort,

    // SEQUENCER REQUESTS
    input  logic                 seq_issue_stop,          // step limit: drop the probe
    input  logic      [CH_W-1:0] seq_issue_ch,
    input  logic      [     7:0] seq_issue_settle,
    input  logic      [     2:0] seq_issue_passes,
    input  trim_wr_t             seq_issue_twr,           // single trim write
    input  logic                 seq_issue_cmd_valid,     // single command
    input  cmd_req_t             seq_issue_cmd,
    input  logic                 seq_issue_offer_en,      // the loaded command may go on offer
    input  logic                 seq_issue_cmd_drop,      // withdraw it unless already on offer
    input  logic                 seq_issue_probe_start,
    input  cmd_op_e              seq_issue_probe_cmd,
    input  uc_units_e            seq_issue_probe_units,
    input  logic      [     4:0] seq_issue_probe_offset,
    output logic                 issue_seq_cmd_taken,
    output logic                 issue_seq_cmd_busy,
    output logic                 issue_seq_probe_done,

    // EYE SEARCH
    input  logic                   eye_seq_probe_uniform,
    input  logic   [NUM_UNITS-1:0] eye_seq_probe_mask,
    input  delay_t [NUM_UNITS-1:0] eye_seq_probe_pos,
    output logic                   seq_eye_probe_ack,
    output logic                   seq_eye_pass_valid,
    output logic   [NUM_UNITS-1:0] seq_eye_pass,

    // PATTERN UNIT
    output logic                 seq_pat_seed,
    output logic                 seq_pat_wr_next,
    input  logic [   BEAT_W-1:0] pat_seq_wr_data,
    output logic                 seq_pat_rsp_valid,
    output logic                 seq_pat_rsp_last,
    input  logic                 pat_seq_result_valid,
    input  logic [NUM_UNITS-1:0] pat_seq_unit_pass,

    // PORTS
    input  logic                  cmd_req_ready,
    input  logic                  cmd_rsp_valid,
    input  logic     [  CH_W-1:0] cmd_rsp_ch,
    input  logic                  cmd_rsp_last,
    output logic                  eng_cmd_valid,
    output cmd_req_t              eng_cmd_req,
    output logic     [BEAT_W-1:0] eng_cmd_data,
    output trim_wr_t              eng_drv_trim_wr,

    output logic [15:0] issue_seq_signature
);

  localparam int unsigned UNIT_IDX_W = (NUM_UNITS > 1) ? $clog2(NUM_UNITS) : 1;
  localparam int unsigned PASS_W = 3;

  typedef enum logic [2:0] {
    PR_IDLE    = 3'd0,
    PR_WRITE   = 3'd1,
    PR_SETTLE  = 3'd2,
    PR_CMD     = 3'd3,
    PR_COLLECT = 3'd4
  } probe_state_e;

  // Beats of one pass; a FIFO pass runs all three, any other pass only the first
  typedef enum logic [1:0] {
    BEAT_FIRST = 2'd0,   // the probe command, or FIFO_WR beat 0
    BEAT_WR1   = 2'd1,   // FIFO_WR beat 1
    BEAT_RD    = 2'd2    // FIFO_RD
  } pass_beat_e;

  typedef struct packed {
    probe_state_e         state;
    cmd_op_e              cmd;
    uc_units_e            unit_set;
    logic [4:0]           offset;
    logic [NUM_UNITS-1:0] left;       // units still to write
    logic [7:0]           settle;
    logic [PASS_W-1:0]    pass;       // pass of the command on offer
    pass_beat_e           beat;
    logic [PASS_W-1:0]    results;
    logic                 cmd_valid;
    logic                 offered;    // on offer and not taken
    cmd_req_t             cmd_req;
    trim_wr_t             trim_wr;
    logic                 probe_ack;
  } issue_ctrl_t;

  issue_ctrl_t ctrl_q;
  issue_ctrl_t ctrl_d;
  logic [BEAT_W-1:0] data_q;
  logic [BEAT_W-1:0] data_d;
  logic data_en;

  logic cmd_offer;
  logic cmd_accept;
  logic probe_open;
  logic fifo_probe;
  logic last_pass;
  logic [UNIT_IDX_W-1:0] write_unit;
  logic [NUM_UNITS-1:0] left_next;
  pass_beat_e beat_next;
  logic [PASS_W-1:0] pass_next;
  logic load_next;

  // Once on offer, a command stays there until it is taken, whatever the enable does.
  assign cmd_offer  = ctrl_q.cmd_valid && (ctrl_q.offered || seq_issue_offer_en);
  assign cmd_accept = cmd_offer && cmd_req_ready;
  assign fifo_probe = (ctrl_q.cmd == CMD_FIFO_WR);
  assign last_pass  = (ctrl_q.pass + 1'b1 == seq_issue_passes);

  // LOWEST UNIT LEFT TO WRITE
  always_comb begin
    write_unit = '0;
    for (int unit = NUM_UNITS - 1; unit >= 0; unit--) begin
      if (ctrl_q.left[unit]) begin
        write_unit = UNIT_IDX_W'(unit);
      end
    end
    left_next = ctrl_q.left & ~(NUM_UNITS'(1) << write_unit);
  end

  // COMMAND OF A PASS BEAT
  function automatic cmd_req_t pass_cmd(input cmd_op_e cmd, input pass_beat_e beat,
                                        input logic odd_pass, input logic [CH_W-1:0] ch);
    cmd_req_t req;
    req    = '0;
    req.ch = ch;
    req.op = cmd;
    req.last = 1'b1;
    if (cmd == CMD_CBT_PAT) begin
      req.mr_opcode = odd_pass ? 8'hA5 : 8'h5A;
    end
    if (cmd == CMD_FIFO_WR) begin
      req.last = (beat != BEAT_FIRST);
      if (beat == BEAT_RD) begin
        req.op = CMD_FIFO_RD;
      end
    end
    return req;
  endfunction

  // next beat after the one on offer is taken
  always_comb begin
    beat_next = BEAT_FIRST;
    pass_next = ctrl_q.pass + 1'b1;
    load_next = !last_pass;
    if (fifo_probe && (ctrl_q.beat == BEAT_FIRST)) begin
      beat_next = BEAT_WR1;
      pass_next = ctrl_q.pass;
      load_next = 1'b1;
    end else if (fifo_probe && (ctrl_q.beat == BEAT_WR1)) begin
      beat_next = BEAT_RD;
      pass_next = ctrl_q.pass;
      load_next = 1'b1;
    end
  end

  // RESPONSE ROUTING
  assign probe_open = (ctrl_q.state == PR_CMD) || (ctrl_q.state == PR_COLLECT);
  assign seq_pat_rsp_valid = cmd_rsp_valid && (cmd_rsp_ch == seq_issue_ch) && probe_open;
  assign seq_pat_rsp_last = cmd_rsp_last;
  assign seq_eye_pass_valid = pat_seq_result_valid && probe_open &&
                              (ctrl_q.results != seq_issue_passes);
  assign seq_eye_pass = pat_seq_unit_pass;

  // ISSUE
  always_comb begin
    ctrl_d = ctrl_q;
    ctrl_d.trim_wr = '0;
    ctrl_d.probe_ack = 1'b0;
    ctrl_d.offered = cmd_offer && !cmd_req_ready;
    data_d = data_q;
    data_en = 1'b0;
    seq_pat_wr_next = 1'b0;

    if (cmd_accept) begin
      ctrl_d.cmd_valid = 1'b0;
      ctrl_d.cmd_req = '0;
      data_d = '0;
      data_en = 1'b1;
    end
    if (seq_eye_pass_valid) begin
      ctrl_d.results = ctrl_q.results + 1'b1;
    end

    // single trim write or command of the sequencer
    if (seq_issue_twr.valid) begin
      ctrl_d.trim_wr = seq_issue_twr;
    end
    if (seq_issue_cmd_valid) begin
      ctrl_d.cmd_valid = 1'b1;
      ctrl_d.cmd_req   = seq_issue_cmd;
    end

    // a tracking command whose measurement ends before its window opens
    if (seq_issue_cmd_drop && !ctrl_q.offered) begin
      ctrl_d.cmd_valid = 1'b0;
      ctrl_d.cmd_req   = '0;
    end

    unique case (ctrl_q.state)
      PR_IDLE: begin
        if (seq_issue_probe_start) begin
          ctrl_d.cmd = seq_issue_probe_cmd;
          ctrl_d.unit_set = seq_issue_probe_units;
          ctrl_d.offset = seq_issue_probe_offset;
          ctrl_d.pass = '0;
          ctrl_d.beat = BEAT_FIRST;
          ctrl_d.results = '0;
          ctrl_d.settle = seq_issue_settle;
          ctrl_d.left = '0;
          ctrl_d.state = PR_SETTLE;
          // the CA step always writes its one word
          if (seq_issue_probe_units == UNITS_ONE) begin
            ctrl_d.trim_wr = '{
                valid: 1'b1,
                mode: TWR_WORD,
                ch: seq_issue_ch,
                slot: unit_slot(UNITS_ONE, '0, seq_issue_probe_offset),
                data: eye_seq_probe_pos[0]
            };
          end else if (eye_seq_probe_uniform) begin
            ctrl_d.trim_wr = '{
                valid: 1'b1,
                mode: TWR_CHANNEL,
                ch: seq_issue_ch,
                slot: unit_slot(UNITS_ONE, '0, seq_issue_probe_offset),
                data: eye_seq_probe_pos[0]
            };
          end else if (eye_seq_probe_mask != '0) begin
            ctrl_d.left  = eye_seq_probe_mask;
            ctrl_d.state = PR_WRITE;
          end
        end
      end

      // one word a cycle, ascending unit order
      PR_WRITE: begin
        ctrl_d.trim_wr = '{
            valid: 1'b1,
            mode: TWR_WORD,
            ch: seq_issue_ch,
            slot: unit_slot(ctrl_q.unit_set, 5'(write_unit), ctrl_q.offset),
            data: eye_seq_probe_pos[write_unit]
        };
        ctrl_d.left = left_next;
        if (left_next == '0) begin
          ctrl_d.state = PR_SETTLE;
        end
      end

      PR_SETTLE: begin
        if (ctrl_q.settle == '0) begin
          ctrl_d.cmd_valid = 1'b1;
          ctrl_d.cmd_req   = pass_cmd(ctrl_q.cmd, BEAT_FIRST, 1'b0, seq_issue_ch);
          if (fifo_probe) begin
            data_d = pat_seq_wr_data;
            data_en = 1'b1;
            seq_pat_wr_next = 1'b1;
          end
          ctrl_d.probe_ack = 1'b1;
          ctrl_d.state = PR_CMD;
        end else begin
          ctrl_d.settle = ctrl_q.settle - 1'b1;
        end
      end

      // passes back to back, each beat waits only for ready
      PR_CMD: begin
        if (cmd_accept) begin
          ctrl_d.pass = pass_next;
          ctrl_d.beat = beat_next;
          if (load_next) begin
            ctrl_d.cmd_valid = 1'b1;
            ctrl_d.cmd_req   = pass_cmd(ctrl_q.cmd, beat_next, pass_next[0], seq_issue_ch);
            if (fifo_probe && (beat_next != BEAT_RD)) begin
              data_d = pat_seq_wr_data;
              seq_pat_wr_next = 1'b1;
            end
          end else begin
            ctrl_d.state = PR_COLLECT;
          end
        end
      end

      PR_COLLECT: begin
        if (ctrl_q.results == seq_issue_passes) begin
          ctrl_d.state = PR_IDLE;
        end
      end

      default: begin
        ctrl_d.state = PR_IDLE;
      end
    endcase

    // A stop drops the probe. A beat on offer stays until it is taken, and a
    // FIFO_WR whose first beat is taken now still gets its second, with zero data.
    if (seq_issue_stop) begin
      ctrl_d.state = PR_IDLE;
      ctrl_d.left = '0;
      ctrl_d.settle = '0;
      ctrl_d.pass = '0;
      ctrl_d.beat = BEAT_FIRST;
      ctrl_d.results = '0;
      ctrl_d.trim_wr = '0;
      ctrl_d.probe_ack = 1'b0;
      seq_pat_wr_next = 1'b0;
      if (cmd_accept && (ctrl_q.cmd_req.op == CMD_FIFO_WR) && !ctrl_q.cmd_req.last) begin
        ctrl_d.cmd_valid = 1'b1;
        ctrl_d.cmd_req = '{
            ch: ctrl_q.cmd_req.ch,
            op: CMD_FIFO_WR,
            mr_addr: '0,
            mr_opcode: '0,
            last: 1'b1
        };
        data_d = '0;
        data_en = 1'b1;
      end else if (cmd_accept) begin
        ctrl_d.cmd_valid = 1'b0;
        ctrl_d.cmd_req = '0;
        data_d = '0;
        data_en = 1'b1;
      end else begin
        ctrl_d.cmd_valid = ctrl_q.cmd_valid;
        ctrl_d.cmd_req = ctrl_q.cmd_req;
        data_d = data_q;
        data_en = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= '0;
    end else if (safe_eng_abort) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q <= ctrl_d;
    end
  end

  // FIFO write data, loaded with its beat and cleared when the beat is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
    end else if (safe_eng_abort) begin
      data_q <= '0;
    end else if (data_en) begin
      data_q <= data_d;
    end
  end

  // OUTPUTS
  assign seq_pat_seed = seq_issue_probe_start && (ctrl_q.state == PR_IDLE);
  assign issue_seq_cmd_taken = cmd_accept;
  assign issue_seq_cmd_busy = ctrl_q.cmd_valid;
  assign issue_seq_probe_done = (ctrl_q.state == PR_COLLECT) &&
                                (ctrl_q.results == seq_issue_passes);

  assign eng_cmd_valid = cmd_offer && !safe_eng_abort;
  assign eng_cmd_req = ctrl_q.cmd_req;
  assign eng_cmd_data = data_q;
  assign eng_drv_trim_wr = safe_eng_abort ? '0 : ctrl_q.trim_wr;
  assign seq_eye_probe_ack = ctrl_q.probe_ack && !safe_eng_abort;

  // STATE SIGNATURE
  localparam int unsigned SIG_W = 16;
  localparam int unsigned STATE_W = $bits(issue_ctrl_t) + BEAT_W;
  localparam int unsigned SIG_CHUNKS = (STATE_W + SIG_W - 1) / SIG_W;

  logic [SIG_CHUNKS*SIG_W-1:0] state_bits;

  assign state_bits = (SIG_CHUNKS * SIG_W)'({ctrl_q, data_q});

  always_comb begin
    issue_seq_signature = '0;
    for (int chunk = 0; chunk < SIG_CHUNKS; chunk++) begin
      issue_seq_signature ^= state_bits[chunk*SIG_W+:SIG_W];
    end
  end

endmodule
