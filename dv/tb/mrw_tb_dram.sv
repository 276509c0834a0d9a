module mrw_tb_dram
  import mrw_pkg::*;
#(
    parameter int NUM_CH       = 2,
    parameter int LANES_PER_CH = 2,
    parameter int TAPS_PER_UI  = 64
) (
    input logic clk,
    input logic rst_n,

    // COMMAND REQUEST
    input  logic                       cmd_req_valid,
    output logic                       cmd_req_ready,
    input  logic [                1:0] cmd_req_ch,
    input  logic [                3:0] cmd_req_op,
    input  logic [                7:0] cmd_req_mr_addr,
    input  logic [                7:0] cmd_req_mr_opcode,
    input  logic                       cmd_req_last,
    input  logic [64*LANES_PER_CH-1:0] cmd_req_data,

    // COMMAND RESPONSE
    output logic                       cmd_rsp_valid,
    output logic [                1:0] cmd_rsp_ch,
    output logic                       cmd_rsp_last,
    output logic [64*LANES_PER_CH-1:0] cmd_rsp_data,

    // GATE TRIMS
    input logic [NUM_CH*LANES_PER_CH*16-1:0] trim_gate,

    // DEVICE SET-UP
    input int tb_dram_ready_pct,
    input int tb_dram_jitter_pct,
    input logic [7:0] tb_dram_cal_lo_addr,
    input logic [7:0] tb_dram_cal_hi_addr,
    input logic [7:0] tb_dram_cal_inv_addr,
    input int tb_dram_win_lo[NUM_CH*LANES_PER_CH],
    input int tb_dram_win_hi[NUM_CH*LANES_PER_CH],
    input bit tb_dram_win_none[NUM_CH*LANES_PER_CH],

    // GATE RESULTS, ONE PER ACCEPTED GATE_PROBE
    output logic                    dram_tb_gate_valid_q,
    output logic [             1:0] dram_tb_gate_ch_q,
    output logic [LANES_PER_CH-1:0] dram_tb_gate_pass_q,
    output int                      dram_tb_errors
);

  localparam int L = LANES_PER_CH;
  localparam int T = TAPS_PER_UI;
  localparam int BEAT_W = 64 * L;
  localparam int NUM_LANES = NUM_CH * L;

  typedef struct {
    longint            due;
    logic [1:0]        ch;
    int                beats;
    logic [BEAT_W-1:0] data[2];
    bit                gate;
  } rsp_t;

  rsp_t                rsp_queue       [     $];
  longint              cycle;
  int                  stall_left;
  int                  beat_index;
  longint              tail_cycle;

  // Calibration pattern per channel, learnt from MRWs
  logic   [       7:0] pat_lo          [NUM_CH];
  logic   [       7:0] pat_hi          [NUM_CH];
  logic   [       7:0] pat_inv         [NUM_CH];

  // Gate probes in flight per channel and the gate trims they were taken at
  int                  gate_outstanding[NUM_CH];
  logic   [  L*16-1:0] gate_snapshot   [NUM_CH];

  // Response hold: nothing leaves before hold_until; hold_arm_left counts the
  // response-bearing commands still to be accepted before a hold of hold_arm_cycles starts
  longint              hold_until;
  int                  hold_arm_left;
  longint              hold_arm_cycles;

  // Request hold check
  logic                held_valid;
  logic   [       1:0] held_ch;
  logic   [       3:0] held_op;
  logic   [       7:0] held_addr;
  logic   [       7:0] held_opcode;
  logic                held_last;
  logic   [BEAT_W-1:0] held_data;
  int                  fifo_wr_beat;
  logic   [     L-1:0] probe_pass;

  // Port values made on a rising edge, driven at the falling edge
  logic                ready_next;
  logic                rsp_valid_next;
  logic   [       1:0] rsp_ch_next;
  logic                rsp_last_next;
  logic   [BEAT_W-1:0] rsp_data_next;

  function automatic void fail(string msg);
    dram_tb_errors++;
    $display("ERROR: dram: %s", msg);
  endfunction

  function automatic int response_beats(logic [3:0] op);
    case (op)
      CMD_MRR, CMD_CBT_PAT, CMD_WL_PULSE: return 1;
      CMD_FIFO_RD, CMD_RDQ_CAL, CMD_GATE_PROBE: return 2;
      default: return 0;
    endcase
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] value;
    for (int w = 0; w < BEAT_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // Expected calibration data of one lane, beat 1 in the upper half
  function automatic logic [127:0] lane_expected(int ch, int lane);
    logic [127:0] value;
    logic [ 15:0] pattern;
    pattern = {pat_hi[ch], pat_lo[ch]};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      for (int xfer = 0; xfer < 16; xfer++) begin
        value[(xfer/8)*64+bit_index*8+(xfer%8)] = pattern[xfer] ^ pat_inv[ch][bit_index];
      end
    end
    return value;
  endfunction

  function automatic int gate_linear(int ch, int lane, output bit bad_tap);
    logic [15:0] word;
    word = trim_gate[(ch*L+lane)*16+:16];
    bad_tap = (int'(word[7:0]) >= T);
    return int'(word[15:8]) * T + int'(word[7:0]);
  endfunction

  // Hold every queued and every later response for the next cycles, then release them
  // in order. The gate-trim check drops the held responses, because a step limit or an
  // abort may reload the trims while they wait.
  function automatic void hold_responses(longint cycles);
    hold_until = cycle + cycles;
    foreach (rsp_queue[i]) begin
      if (rsp_queue[i].gate) gate_outstanding[int'(rsp_queue[i].ch)]--;
      rsp_queue[i].gate = 0;
      if (rsp_queue[i].due < hold_until) rsp_queue[i].due = hold_until;
    end
    if (tail_cycle < hold_until) tail_cycle = hold_until;
    $display("dram: responses held until cycle %0d", hold_until);
  endfunction

  // Start such a hold once the given number of commands with a response has been taken
  function automatic void hold_after_commands(int commands, longint cycles);
    hold_arm_left   = commands;
    hold_arm_cycles = cycles;
  endfunction

  function automatic int edge_jitter();
    if ($urandom_range(99) >= tb_dram_jitter_pct) return 0;
    return ($urandom_range(1) == 1) ? 1 : -1;
  endfunction

  // Answer of one accepted command
  function automatic bit accept_command(logic [1:0] ch, logic [3:0] op, logic [7:0] addr,
                                        logic [7:0] opcode, output logic [L-1:0] pass);
    rsp_t rsp;
    int   beats;
    int   c;
    c     = int'(ch);
    beats = response_beats(op);
    pass  = '0;
    if (op == CMD_MRW && int'(ch) < NUM_CH) begin
      if (addr == tb_dram_cal_lo_addr) pat_lo[c] = opcode;
      if (addr == tb_dram_cal_hi_addr) pat_hi[c] = opcode;
      if (addr == tb_dram_cal_inv_addr) pat_inv[c] = opcode;
    end
    if (beats == 0) return 0;
    rsp.ch    = ch;
    rsp.beats = beats;
    rsp.gate  = 0;
    rsp.data[0] = random_beat();
    rsp.data[1] = random_beat();
    if (op == CMD_GATE_PROBE && int'(ch) < NUM_CH) begin
      for (int lane = 0; lane < L; lane++) begin
        int position;
        logic [127:0] expected;
        int lo;
        int hi;
        bit bad_tap;
        position = gate_linear(c, lane, bad_tap);
        if (bad_tap) fail($sformatf("ch %0d lane %0d gate tap field >= TAPS_PER_UI", ch, lane));
        lo = tb_dram_win_lo[c*L+lane] + edge_jitter();
        hi = tb_dram_win_hi[c*L+lane] + edge_jitter();
        expected = lane_expected(c, lane);
        rsp.data[0][lane*64+:64] = expected[63:0];
        rsp.data[1][lane*64+:64] = expected[127:64];
        if (!tb_dram_win_none[c*L+lane] && position >= lo && position <= hi) begin
          pass[lane] = 1'b1;
        end else begin
          int flips;
          flips = 1 + (($urandom_range(3) == 0) ? $urandom_range(20) : 0);
          for (int k = 0; k < flips; k++) begin
            int beat;
            int bit_index;
            beat                      = $urandom_range(1);
            bit_index                 = lane * 64 + $urandom_range(63);
            rsp.data[beat][bit_index] = ~rsp.data[beat][bit_index];
          end
          // An even number of flips on one bit cancels, so make sure one bit differs
          if ({rsp.data[1][lane*64+:64], rsp.data[0][lane*64+:64]} == expected) begin
            rsp.data[0][lane*64] = ~rsp.data[0][lane*64];
          end
        end
      end
      rsp.gate = 1;
      if (gate_outstanding[c] == 0) gate_snapshot[c] = trim_gate[c*L*16+:L*16];
      gate_outstanding[c]++;
    end
    if (hold_until > cycle && rsp.gate) begin
      gate_outstanding[c]--;
      rsp.gate = 0;
    end
    rsp.due = cycle + 64'($urandom_range(32, 16));
    if (rsp.due < hold_until) rsp.due = hold_until;
    if (rsp.due <= tail_cycle) rsp.due = tail_cycle + 1;
    tail_cycle = rsp.due + longint'(beats) - 1;
    rsp_queue.push_back(rsp);
    if (hold_arm_left > 0) begin
      hold_arm_left--;
      if (hold_arm_left == 0) hold_responses(hold_arm_cycles);
    end
    return op == CMD_GATE_PROBE && int'(ch) < NUM_CH;
  endfunction

  // REQUEST SIDE
  // verilator lint_off BLKSEQ
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid   <= 1'b0;
      fifo_wr_beat <= 0;
    end else begin
      cycle <= cycle + 1;

      // Backpressure with occasional long stalls
      if (stall_left > 0) begin
        stall_left <= stall_left - 1;
        ready_next <= 1'b0;
      end else if ($urandom_range(199) == 0) begin
        stall_left <= $urandom_range(60, 10);
        ready_next <= 1'b0;
      end else begin
        ready_next <= ($urandom_range(99) < tb_dram_ready_pct);
      end

      // Held request must not change before the transfer
      if (held_valid) begin
        if (!cmd_req_valid) fail("cmd_req_valid dropped before the transfer");
        else if (cmd_req_ch !== held_ch || cmd_req_op !== held_op ||
                 cmd_req_mr_addr !== held_addr || cmd_req_mr_opcode !== held_opcode ||
                 cmd_req_last !== held_last || cmd_req_data !== held_data)
          fail("command payload changed while waiting for ready");
      end
      held_valid           <= cmd_req_valid && !cmd_req_ready;
      held_ch              <= cmd_req_ch;
      held_op              <= cmd_req_op;
      held_addr            <= cmd_req_mr_addr;
      held_opcode          <= cmd_req_mr_opcode;
      held_last            <= cmd_req_last;
      held_data            <= cmd_req_data;

      dram_tb_gate_valid_q <= 1'b0;
      if (cmd_req_valid && cmd_req_ready) begin
        if ($isunknown({cmd_req_ch, cmd_req_op, cmd_req_mr_addr, cmd_req_mr_opcode, cmd_req_last}))
          fail("command fields unknown at transfer");
        if (int'(cmd_req_op) > 8) fail($sformatf("reserved operation code %0d", cmd_req_op));
        if (int'(cmd_req_ch) >= NUM_CH) fail($sformatf("channel %0d beyond NUM_CH", cmd_req_ch));
        if (cmd_req_op == CMD_FIFO_WR) begin
          if (cmd_req_last !== (fifo_wr_beat == 1)) fail("FIFO_WR last flag on the wrong beat");
          fifo_wr_beat <= (fifo_wr_beat == 1) ? 0 : 1;
        end else begin
          if (fifo_wr_beat != 0) fail("FIFO_WR cut short by another operation");
          if (cmd_req_last !== 1'b1) fail("single-beat command without cmd_req_last");
          if (cmd_req_data !== '0) fail("command data not zero outside FIFO_WR");
          if (accept_command(
                  cmd_req_ch, cmd_req_op, cmd_req_mr_addr, cmd_req_mr_opcode, probe_pass
              )) begin
            dram_tb_gate_valid_q <= 1'b1;
            dram_tb_gate_ch_q    <= cmd_req_ch;
            dram_tb_gate_pass_q  <= probe_pass;
          end
        end
      end
    end
  end

  // RESPONSE SIDE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_queue.delete();
      beat_index <= 0;
      tail_cycle = 0;
      rsp_valid_next <= 1'b0;
      rsp_last_next  <= 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++) gate_outstanding[ch] = 0;
    end else begin
      rsp_valid_next <= 1'b0;
      rsp_last_next  <= 1'b0;
      rsp_data_next  <= random_beat();
      if (rsp_queue.size() > 0 && rsp_queue[0].due <= cycle) begin
        // Gaps between beats of one response now and then
        if (beat_index == 0 || $urandom_range(9) != 0) begin
          rsp_valid_next <= 1'b1;
          rsp_ch_next    <= rsp_queue[0].ch;
          rsp_data_next  <= rsp_queue[0].data[beat_index];
          if (beat_index == rsp_queue[0].beats - 1) begin
            rsp_last_next <= 1'b1;
            if (rsp_queue[0].gate) gate_outstanding[int'(rsp_queue[0].ch)]--;
            void'(rsp_queue.pop_front());
            beat_index <= 0;
          end else begin
            beat_index <= beat_index + 1;
          end
        end else begin
          tail_cycle = tail_cycle + 1;
        end
      end

      // Gate trims hold while a probe of their channel is in flight
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (gate_outstanding[ch] > 0 && trim_gate[ch*L*16+:L*16] !== gate_snapshot[ch])
          fail($sformatf("ch %0d gate trim changed while a GATE_PROBE response was outstanding", ch
               ));
      end
    end
  end

  // verilator lint_on BLKSEQ

  // Inputs of the block change half a cycle away from its sampling edge
  always @(negedge clk) begin
    cmd_req_ready <= ready_next;
    cmd_rsp_valid <= rsp_valid_next;
    cmd_rsp_ch    <= rsp_ch_next;
    cmd_rsp_last  <= rsp_last_next;
    cmd_rsp_data  <= rsp_data_next;
  end

  initial begin
    dram_tb_errors       = 0;
    cycle                = 0;
    stall_left           = 0;
    tail_cycle           = 0;
    hold_until           = 0;
    hold_arm_left        = 0;
    hold_arm_cycles      = 0;
    cmd_req_ready        = 1'b0;
    ready_next           = 1'b0;
    rsp_valid_next       = 1'b0;
    rsp_ch_next          = '0;
    rsp_last_next        = 1'b0;
    rsp_data_next        = '0;
    cmd_rsp_valid        = 1'b0;
    cmd_rsp_ch           = '0;
    cmd_rsp_last         = 1'b0;
    cmd_rsp_data         = '0;
    dram_tb_gate_valid_q = 1'b0;
    dram_tb_gate_ch_q    = '0;
    dram_tb_gate_pass_q  = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      pat_lo[ch] = 8'h00;
      pat_hi[ch] = 8'h00;
      pat_inv[ch] = 8'h00;
      gate_outstanding[ch] = 0;
    end
  end

endmodule
