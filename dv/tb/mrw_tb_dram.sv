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

    // TRIM BUS
    input logic [                  NUM_CH*16-1:0] trim_ca_dly,
    input logic [   NUM_CH*LANES_PER_CH*16-1:0] trim_wl_dqs,
    input logic [   NUM_CH*LANES_PER_CH*16-1:0] trim_gate,
    input logic [    NUM_CH*LANES_PER_CH*7-1:0] trim_rd_vref,
    input logic [NUM_CH*LANES_PER_CH*8*16-1:0] trim_rd_dq,
    input logic [NUM_CH*LANES_PER_CH*8*16-1:0] trim_wr_dq,

    // DEVICE SET-UP
    input int tb_dram_ready_pct,
    input int tb_dram_jitter_pct,
    input logic [7:0] tb_dram_cal_lo_addr,
    input logic [7:0] tb_dram_cal_hi_addr,
    input logic [7:0] tb_dram_cal_inv_addr,
    input logic [7:0] tb_dram_mrt_addr[MRT_ENTRIES],
    input int tb_dram_win_lo[NUM_CH*LANES_PER_CH],
    input int tb_dram_win_hi[NUM_CH*LANES_PER_CH],
    input bit tb_dram_win_none[NUM_CH*LANES_PER_CH],

    // GATE RESULTS, ONE PER ACCEPTED GATE_PROBE
    output logic                    dram_tb_gate_valid_q,
    output logic [             1:0] dram_tb_gate_ch_q,
    output logic [LANES_PER_CH-1:0] dram_tb_gate_pass_q,

    // RESULTS, ONE PER ACCEPTED COMMAND WITH A RESPONSE
    output logic        dram_tb_rec_valid_q,
    output logic [ 1:0] dram_tb_rec_ch_q,
    output logic [ 3:0] dram_tb_rec_op_q,
    output logic [31:0] dram_tb_rec_pass_q,
    output logic [ 7:0] dram_tb_rec_byte_q,
    output int          dram_tb_errors
);

  localparam int L = LANES_PER_CH;
  localparam int T = TAPS_PER_UI;
  localparam int BEAT_W = 64 * L;
  localparam int NUM_LANES = NUM_CH * L;
  localparam int UNITS = 8 * L;
  localparam int SNAP_W = L * 135;

  // Trim classes whose words must hold while a response of their probe is owed
  localparam int CLS_NONE = -1;
  localparam int CLS_GATE = 0;
  localparam int CLS_CA = 1;
  localparam int CLS_WL = 2;
  localparam int CLS_RD = 3;
  localparam int CLS_WR = 4;
  localparam int NUM_CLS = 5;

  typedef struct {
    longint            due;
    logic [1:0]        ch;
    int                beats;
    logic [BEAT_W-1:0] data[2];
    int                cls;
  } rsp_t;

  rsp_t                rsp_queue         [     $];
  longint              cycle;
  int                  stall_left;
  int                  beat_index;
  longint              tail_cycle;

  // Response hold: nothing leaves before hold_until; hold_arm_left counts the
  // response-bearing commands still to be accepted before a hold of hold_arm_cycles starts
  longint              hold_until;
  int                  hold_arm_left;
  longint              hold_arm_cycles;

  // Calibration pattern per channel, learnt from MRWs
  logic   [       7:0] pat_lo            [NUM_CH];
  logic   [       7:0] pat_hi            [NUM_CH];
  logic   [       7:0] pat_inv           [NUM_CH];

  // Device state per channel, learnt from MRWs and commands
  int                  ca_vref           [NUM_CH];
  int                  wr_vref           [NUM_CH];
  bit                  cbt_mode          [NUM_CH];
  bit                  wl_mode           [NUM_CH];
  logic   [       7:0] mr_value          [NUM_CH]       [256];
  logic   [      14:0] osc_count         [NUM_CH];
  logic   [BEAT_W-1:0] fifo_data         [NUM_CH]       [2];
  logic   [UNITS-1:0]  fifo_bad          [NUM_CH];
  int                  fifo_jitter       [NUM_CH]       [UNITS];
  longint              osc_k;
  int                  rate_mts;         // data rate of the active set point, set by the test

  // CHANNEL GEOMETRY
  // Positions are linear taps. Unit windows are [C - H(v), C + H(v)] with
  // H(v) = max(0, H0 - floor(|v - VOPT| * SLOPE / 16)); H(v) = 0 means no eye.
  // Skews, eye widths, slopes, jitter and the write DQS-to-DQ delay are drawn in taps at
  // 4266 MT/s and held in picoseconds, so at_rate gives them in taps of the active rate.
  // The gate window stays in taps at every rate, because the read latency and preamble
  // it follows are counted in clock periods.
  int unsigned         channel_seed      [NUM_CH];
  int                  ca_c              [NUM_CH];
  int                  ca_h0             [NUM_CH];
  int                  ca_vopt           [NUM_CH];
  int                  ca_slope          [NUM_CH];
  int                  wl_e              [NUM_CH]       [L];
  bit                  wl_stuck          [NUM_CH]       [L];  // feedback low at every phase
  int                  g_lo              [NUM_CH]       [L];
  int                  g_hi              [NUM_CH]       [L];
  int                  rd_c              [NUM_CH]       [UNITS];
  int                  rd_h0             [NUM_CH]       [UNITS];
  int                  rd_vopt           [NUM_CH]       [L];
  int                  rd_slope          [NUM_CH]       [L];
  int                  wr_c              [NUM_CH]       [UNITS];
  int                  wr_h0             [NUM_CH]       [UNITS];
  int                  wr_vopt           [NUM_CH];
  int                  wr_slope          [NUM_CH];
  int                  jitter            [NUM_CH];
  int                  tdqs2dq           [NUM_CH];

  // Drift of the write DQS-to-DQ delay and of the read gate, cycles per tap (0 off,
  // negative for a falling delay) from drift_start on
  longint              drift_start;
  int                  drift_wr_cycles;
  int                  drift_gate_cycles;

  // Gate monitor of normal read traffic: a lane whose gate trim sits more than a tap
  // before the drifted window centre reports the burst late, more than a tap after it
  // early, on about one cycle in eight
  bit                  gate_monitor_on;
  logic [NUM_LANES-1:0] monitor_early;
  logic [NUM_LANES-1:0] monitor_late;

  // Responses owed per channel and trim class, and the trims they were taken at
  int                  outstanding       [NUM_CH]       [NUM_CLS];
  logic   [SNAP_W-1:0] snapshot          [NUM_CH]       [NUM_CLS];
  logic   [  L*16-1:0] gate_snapshot     [NUM_CH];

  // Request hold check
  logic                held_valid;
  logic   [       1:0] held_ch;
  logic   [       3:0] held_op;
  logic   [       7:0] held_addr;
  logic   [       7:0] held_opcode;
  logic                held_last;
  logic   [BEAT_W-1:0] held_data;
  int                  fifo_wr_beat;
  logic   [      31:0] probe_pass;
  logic   [       7:0] probe_byte;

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

  function automatic int command_class(logic [3:0] op);
    case (op)
      CMD_GATE_PROBE: return CLS_GATE;
      CMD_CBT_PAT: return CLS_CA;
      CMD_WL_PULSE: return CLS_WL;
      CMD_RDQ_CAL: return CLS_RD;
      CMD_FIFO_RD: return CLS_WR;
      default: return CLS_NONE;
    endcase
  endfunction

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] value;
    for (int w = 0; w < BEAT_W / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  // ---------------------------------------------------------------------
  // GEOMETRY
  // ---------------------------------------------------------------------
  // Counter-based generator, so the geometry of a channel depends on its seed alone
  function automatic int unsigned mix32(int unsigned value);
    value = value ^ (value >> 16);
    value = value * 32'h85EB_CA6B;
    value = value ^ (value >> 13);
    value = value * 32'hC2B2_AE35;
    value = value ^ (value >> 16);
    return value;
  endfunction

  int unsigned draw_state;

  function automatic int draw(int lo, int hi);
    draw_state = draw_state + 32'h9E37_79B9;
    if (hi <= lo) return lo;
    return lo + int'(mix32(draw_state) % (hi - lo + 1));
  endfunction

  function automatic void draw_channel(int ch, int unsigned seed);
    int base;
    channel_seed[ch] = seed;
    draw_state = mix32(seed ^ 32'h5EED_0000);
    ca_c[ch] = draw(T, 3 * T - 1);
    ca_h0[ch] = draw(T / 2, 3 * T / 4);
    ca_vopt[ch] = draw(24, 56);
    ca_slope[ch] = draw(T / 8, T / 4);
    for (int lane = 0; lane < L; lane++) begin
      wl_e[ch][lane] = draw(T, 3 * T / 2);
      wl_stuck[ch][lane] = 0;
      g_lo[ch][lane] = draw(2 * T, 4 * T);
      g_hi[ch][lane] = g_lo[ch][lane] + draw(T + T / 4, 2 * T) - 1;
      rd_vopt[ch][lane] = draw(44, 60);
      rd_slope[ch][lane] = draw(T / 8, T / 4);
      base = draw(T, 2 * T - 1);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        rd_c[ch][lane*8+bit_index]  = base + draw(0, T);
        rd_h0[ch][lane*8+bit_index] = draw(T / 4, T / 3);
      end
      base = draw(T, 2 * T - 1);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        wr_c[ch][lane*8+bit_index]  = base + draw(0, T);
        wr_h0[ch][lane*8+bit_index] = draw(T / 4, T / 3);
      end
    end
    wr_vopt[ch] = draw(28, 44);
    wr_slope[ch] = draw(T / 8, T / 4);
    jitter[ch] = draw(0, (T >= 64) ? T / 32 : 1);
    tdqs2dq[ch] = draw(3 * T, 6 * T);
  endfunction

  // Redraw one channel from a new seed
  function automatic void set_channel_seed(int ch, int unsigned seed);
    draw_channel(ch, seed);
  endfunction

  // Taps at 4266 MT/s to taps at rate_mts, rounded half away from zero. A tap is
  // 1e6 / (rate * T) ps long, so the count scales with the rate, and it is exact at 4266.
  function automatic int at_rate(int taps);
    longint scaled;
    scaled = longint'(taps < 0 ? -taps : taps) * longint'(rate_mts) * 2 + 4266;
    scaled = scaled / (2 * 4266);
    return (taps < 0) ? -int'(scaled) : int'(scaled);
  endfunction

  function automatic int half_width(int h0, int vopt, int slope, int vref);
    int distance;
    int h;
    distance = (vref > vopt) ? vref - vopt : vopt - vref;
    h = h0 - (distance * slope) / 16;
    return (h > 0) ? h : 0;
  endfunction

  // No-jitter window of one unit of a step (0 CA, 3 read DQ, 5 write DQ) at a Vref code;
  // 0 when it has none
  function automatic bit unit_window(int step, int ch, int unit, int vref, output int lo,
                                     output int hi);
    int centre;
    int h;
    case (step)
      0: begin
        centre = at_rate(ca_c[ch]);
        h = half_width(at_rate(ca_h0[ch]), ca_vopt[ch], at_rate(ca_slope[ch]), vref);
      end
      3: begin
        centre = at_rate(rd_c[ch][unit]);
        h = half_width(at_rate(rd_h0[ch][unit]), rd_vopt[ch][unit/8], at_rate(rd_slope[ch][unit/8]),
                       vref);
      end
      default: begin
        centre = at_rate(wr_c[ch][unit]) + wr_drift();
        h = half_width(at_rate(wr_h0[ch][unit]), wr_vopt[ch], at_rate(wr_slope[ch]), vref);
      end
    endcase
    lo = centre - h;
    hi = centre + h;
    return h > 0;
  endfunction

  function automatic bit unit_passes(int step, int ch, int unit, int vref, int position);
    int lo;
    int hi;
    if (!unit_window(step, ch, unit, vref, lo, hi)) return 0;
    return position >= lo && position <= hi;
  endfunction

  function automatic int draw_jitter(int ch);
    int j;
    j = at_rate(jitter[ch]);
    return $urandom_range(2 * j) - j;
  endfunction

  // Drift in taps at the current cycle
  function automatic int drift_taps(int cycles_per_tap);
    longint elapsed;
    if (cycles_per_tap == 0 || cycle < drift_start) return 0;
    elapsed = cycle - drift_start;
    if (cycles_per_tap > 0) return int'(elapsed / cycles_per_tap);
    return -int'(elapsed / (-cycles_per_tap));
  endfunction

  function automatic int wr_drift();
    return drift_taps(drift_wr_cycles);
  endfunction

  function automatic int gate_drift();
    return drift_taps(drift_gate_cycles);
  endfunction

  // Start drift now, in cycles per tap for each delay
  function automatic void start_drift(int wr_cycles_per_tap, int gate_cycles_per_tap);
    drift_start       = cycle;
    drift_wr_cycles   = wr_cycles_per_tap;
    drift_gate_cycles = gate_cycles_per_tap;
  endfunction

  function automatic int word_linear(logic [15:0] word, string what);
    if (int'(word[7:0]) >= T) fail($sformatf("%s: tap field 0x%02h >= TAPS_PER_UI", what, word[7:0]));
    return int'(word[15:8]) * T + int'(word[7:0]);
  endfunction

  function automatic logic [SNAP_W-1:0] class_trims(int ch, int cls);
    logic [SNAP_W-1:0] value;
    value = '0;
    case (cls)
      CLS_GATE: value[L*16-1:0] = trim_gate[ch*L*16+:L*16];
      CLS_CA: value[15:0] = trim_ca_dly[ch*16+:16];
      CLS_WL: value[L*16-1:0] = trim_wl_dqs[ch*L*16+:L*16];
      CLS_RD: value = {trim_rd_vref[ch*L*7+:L*7], trim_rd_dq[ch*L*128+:L*128]};
      CLS_WR: value[L*128-1:0] = trim_wr_dq[ch*L*128+:L*128];
      default: value = '0;
    endcase
    return value;
  endfunction

  // ---------------------------------------------------------------------
  // ANSWERS
  // ---------------------------------------------------------------------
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

  // Flip at least one of the 16 transfers of one DQ in a two-beat burst
  function automatic void corrupt_dq(ref logic [BEAT_W-1:0] data[2], input int unit);
    int flips;
    int changed;
    changed = 0;
    flips = 1 + (($urandom_range(3) == 0) ? $urandom_range(6) : 0);
    for (int k = 0; k < flips; k++) begin
      int xfer;
      xfer = $urandom_range(15);
      data[xfer/8][unit*8+xfer%8] = ~data[xfer/8][unit*8+xfer%8];
      changed = changed ^ (1 << xfer);
    end
    if (changed == 0) data[0][unit*8] = ~data[0][unit*8];
  endfunction

  function automatic int gate_linear(int ch, int lane, output bit bad_tap);
    logic [15:0] word;
    word = trim_gate[(ch*L+lane)*16+:16];
    bad_tap = (int'(word[7:0]) >= T);
    return int'(word[15:8]) * T + int'(word[7:0]);
  endfunction

  function automatic int edge_jitter();
    if ($urandom_range(99) >= tb_dram_jitter_pct) return 0;
    return ($urandom_range(1) == 1) ? 1 : -1;
  endfunction

  // Hold every queued and every later response for the next cycles, then release them
  // in order. The trim-hold check drops the held responses, because a step limit or an
  // abort may reload the trims while they wait.
  function automatic void hold_responses(longint cycles);
    hold_until = cycle + cycles;
    foreach (rsp_queue[i]) begin
      if (rsp_queue[i].cls != CLS_NONE) outstanding[int'(rsp_queue[i].ch)][rsp_queue[i].cls]--;
      rsp_queue[i].cls = CLS_NONE;
      if (rsp_queue[i].due < hold_until) rsp_queue[i].due = hold_until;
    end
    if (tail_cycle < hold_until) tail_cycle = hold_until;
    $display("dram: responses held until cycle %0d", hold_until);
  endfunction

  // End a hold early or late: every queued response leaves from the given cycle, in order
  function automatic void release_responses(longint at);
    hold_until = at;
    foreach (rsp_queue[i]) rsp_queue[i].due = at;
    tail_cycle = at;
  endfunction

  // Let the trim-hold check follow the bus, for tests whose safe-state load moves trims
  // under a probe in flight
  function automatic void follow_trims();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int cls = 0; cls < NUM_CLS; cls++) snapshot[ch][cls] = class_trims(ch, cls);
      gate_snapshot[ch] = trim_gate[ch*L*16+:L*16];
    end
  endfunction

  // Keep cmd_req_ready low for the next cycles
  function automatic void stall_ready(int cycles);
    stall_left = cycles;
  endfunction

  // Start such a hold once the given number of commands with a response has been taken
  function automatic void hold_after_commands(int commands, longint cycles);
    hold_arm_left   = commands;
    hold_arm_cycles = cycles;
  endfunction

  function automatic void learn_mrw(int c, logic [7:0] addr, logic [7:0] opcode);
    mr_value[c][addr] = opcode;
    if (addr == tb_dram_cal_lo_addr) pat_lo[c] = opcode;
    if (addr == tb_dram_cal_hi_addr) pat_hi[c] = opcode;
    if (addr == tb_dram_cal_inv_addr) pat_inv[c] = opcode;
    if (addr === tb_dram_mrt_addr[MRT_CA_VREF]) ca_vref[c] = int'(opcode[6:0]);
    if (addr === tb_dram_mrt_addr[MRT_WR_VREF]) wr_vref[c] = int'(opcode[6:0]);
    if (addr === tb_dram_mrt_addr[MRT_CBT_ENTER]) cbt_mode[c] = 1;
    if (addr === tb_dram_mrt_addr[MRT_CBT_EXIT]) cbt_mode[c] = 0;
    if (addr === tb_dram_mrt_addr[MRT_WL_ENTER]) wl_mode[c] = 1;
    if (addr === tb_dram_mrt_addr[MRT_WL_EXIT]) wl_mode[c] = 0;
  endfunction

  // Write DQS-to-DQ delay in taps at the data rate of the active set point
  function automatic longint dqs2dq_taps(int c);
    return longint'(at_rate(tdqs2dq[c]));
  endfunction

  // Oscillator count of the current write DQS-to-DQ delay, rounded
  function automatic logic [14:0] oscillator_count(int c);
    longint delay;
    longint count;
    delay = dqs2dq_taps(c) + longint'(wr_drift());
    if (delay < 1) delay = 1;
    count = (osc_k + delay / 2) / delay;
    if (count > 32767) count = 32767;
    return 15'(count);
  endfunction

  // One FIFO_WR beat: the data is stored per DQ, corrupted where the write DQ delay
  // (with this command's jitter) is outside the bit's write eye at the write Vref
  function automatic void fifo_write(int c, int beat, logic [BEAT_W-1:0] data);
    logic [BEAT_W-1:0] burst[2];
    if (beat == 0) begin
      fifo_bad[c] = '0;
      for (int unit = 0; unit < UNITS; unit++) fifo_jitter[c][unit] = draw_jitter(c);
    end
    fifo_data[c][beat] = data;
    if (beat == 0) return;
    for (int unit = 0; unit < UNITS; unit++) begin
      int position;
      position = word_linear(trim_wr_dq[(c*UNITS+unit)*16+:16], "write DQ trim") +
          fifo_jitter[c][unit];
      if (!unit_passes(5, c, unit, wr_vref[c], position)) begin
        burst = fifo_data[c];
        corrupt_dq(burst, unit);
        fifo_data[c] = burst;
        fifo_bad[c][unit] = 1'b1;
      end
    end
  endfunction

  // Answer of one accepted command, with the per-unit pass mask it carries
  function automatic void accept_command(logic [1:0] ch, logic [3:0] op, logic [7:0] addr,
                                         logic [7:0] opcode, output logic [31:0] pass,
                                         output logic [7:0] answer_byte);
    rsp_t              rsp;
    int                beats;
    int                c;
    logic [BEAT_W-1:0] burst[2];
    c           = int'(ch);
    beats       = response_beats(op);
    pass        = '0;
    answer_byte = '0;
    if (op == CMD_MRW && c < NUM_CH) learn_mrw(c, addr, opcode);
    if (op == CMD_OSC_START && c < NUM_CH) osc_count[c] = oscillator_count(c);
    if (beats == 0) return;
    rsp.ch      = ch;
    rsp.beats   = beats;
    rsp.cls     = CLS_NONE;
    rsp.data[0] = random_beat();
    rsp.data[1] = random_beat();
    if (c < NUM_CH) begin
      case (op)
        CMD_MRR: begin
          if (addr === tb_dram_mrt_addr[MRT_OSC_LSB]) answer_byte = osc_count[c][7:0];
          else if (addr === tb_dram_mrt_addr[MRT_OSC_MSB]) answer_byte = {1'b0, osc_count[c][14:8]};
          else answer_byte = mr_value[c][addr];
          rsp.data[0][7:0] = answer_byte;
        end

        CMD_CBT_PAT: begin
          int position;
          if (!cbt_mode[c]) fail($sformatf("ch %0d CBT_PAT outside command-bus training", c));
          position = word_linear(trim_ca_dly[c*16+:16], "CA trim") + draw_jitter(c);
          if (unit_passes(0, c, 0, ca_vref[c], position)) begin
            pass[0] = 1'b1;
            rsp.data[0][7:0] = opcode;
          end else begin
            rsp.data[0][7:0] = opcode ^ 8'($urandom_range(255, 1));
          end
          answer_byte = rsp.data[0][7:0];
        end

        CMD_WL_PULSE: begin
          if (!wl_mode[c]) fail($sformatf("ch %0d WL_PULSE outside write leveling", c));
          for (int lane = 0; lane < L; lane++) begin
            int phase;
            phase = word_linear(trim_wl_dqs[(c*L+lane)*16+:16], "WL DQS trim") + draw_jitter(c) -
                at_rate(wl_e[c][lane]);
            phase = ((phase % (2 * T)) + 2 * T) % (2 * T);
            pass[lane] = (phase < T) && !wl_stuck[c][lane];
            rsp.data[0][lane*64+:64] = pass[lane] ? '1 : '0;
          end
        end

        CMD_RDQ_CAL: begin
          for (int lane = 0; lane < L; lane++) begin
            logic [127:0] expected;
            expected = lane_expected(c, lane);
            rsp.data[0][lane*64+:64] = expected[63:0];
            rsp.data[1][lane*64+:64] = expected[127:64];
          end
          for (int unit = 0; unit < UNITS; unit++) begin
            int lane;
            int position;
            lane = unit / 8;
            position = word_linear(trim_rd_dq[(c*UNITS+unit)*16+:16], "read DQ trim") +
                draw_jitter(c);
            if (unit_passes(3, c, unit, int'(trim_rd_vref[(c*L+lane)*7+:7]), position)) begin
              pass[unit] = 1'b1;
            end else begin
              burst = rsp.data;
              corrupt_dq(burst, unit);
              rsp.data = burst;
            end
          end
        end

        CMD_FIFO_RD: begin
          rsp.data = fifo_data[c];
          pass[UNITS-1:0] = ~fifo_bad[c];
        end

        CMD_GATE_PROBE: begin
          for (int lane = 0; lane < L; lane++) begin
            int position;
            logic [127:0] expected;
            int lo;
            int hi;
            bit bad_tap;
            position = gate_linear(c, lane, bad_tap);
            if (bad_tap) fail($sformatf("ch %0d lane %0d gate tap field >= TAPS_PER_UI", ch, lane));
            lo = tb_dram_win_lo[c*L+lane] + gate_drift() + edge_jitter();
            hi = tb_dram_win_hi[c*L+lane] + gate_drift() + edge_jitter();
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
        end

        default: begin
        end
      endcase
      rsp.cls = command_class(op);
      if (hold_until > cycle) rsp.cls = CLS_NONE;
      if (rsp.cls != CLS_NONE) begin
        if (outstanding[c][rsp.cls] == 0) begin
          snapshot[c][rsp.cls] = class_trims(c, rsp.cls);
          if (rsp.cls == CLS_GATE) gate_snapshot[c] = trim_gate[c*L*16+:L*16];
        end
        outstanding[c][rsp.cls]++;
      end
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
  endfunction

  // ---------------------------------------------------------------------
  // REQUEST SIDE
  // ---------------------------------------------------------------------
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
      dram_tb_rec_valid_q  <= 1'b0;
      if (cmd_req_valid && cmd_req_ready) begin
        if ($isunknown({cmd_req_ch, cmd_req_op, cmd_req_mr_addr, cmd_req_mr_opcode, cmd_req_last}))
          fail("command fields unknown at transfer");
        if (int'(cmd_req_op) > 8) fail($sformatf("reserved operation code %0d", cmd_req_op));
        if (int'(cmd_req_ch) >= NUM_CH) fail($sformatf("channel %0d beyond NUM_CH", cmd_req_ch));
        if (cmd_req_op == CMD_FIFO_WR) begin
          if (cmd_req_last !== (fifo_wr_beat == 1)) fail("FIFO_WR last flag on the wrong beat");
          if (int'(cmd_req_ch) < NUM_CH) fifo_write(int'(cmd_req_ch), fifo_wr_beat, cmd_req_data);
          fifo_wr_beat <= (fifo_wr_beat == 1) ? 0 : 1;
        end else begin
          if (fifo_wr_beat != 0) fail("FIFO_WR cut short by another operation");
          if (cmd_req_last !== 1'b1) fail("single-beat command without cmd_req_last");
          if (cmd_req_data !== '0) fail("command data not zero outside FIFO_WR");
          accept_command(cmd_req_ch, cmd_req_op, cmd_req_mr_addr, cmd_req_mr_opcode, probe_pass,
                         probe_byte);
          if (response_beats(cmd_req_op) != 0) begin
            dram_tb_rec_valid_q <= 1'b1;
            dram_tb_rec_ch_q    <= cmd_req_ch;
            dram_tb_rec_op_q    <= cmd_req_op;
            dram_tb_rec_pass_q  <= probe_pass;
            dram_tb_rec_byte_q  <= probe_byte;
          end
          if (cmd_req_op == CMD_GATE_PROBE && int'(cmd_req_ch) < NUM_CH) begin
            dram_tb_gate_valid_q <= 1'b1;
            dram_tb_gate_ch_q    <= cmd_req_ch;
            dram_tb_gate_pass_q  <= probe_pass[L-1:0];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // RESPONSE SIDE
  // ---------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_queue.delete();
      beat_index <= 0;
      tail_cycle = 0;
      rsp_valid_next <= 1'b0;
      rsp_last_next  <= 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++)
      for (int cls = 0; cls < NUM_CLS; cls++) outstanding[ch][cls] = 0;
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
            if (rsp_queue[0].cls != CLS_NONE)
              outstanding[int'(rsp_queue[0].ch)][rsp_queue[0].cls]--;
            void'(rsp_queue.pop_front());
            beat_index <= 0;
          end else begin
            beat_index <= beat_index + 1;
          end
        end else begin
          tail_cycle = tail_cycle + 1;
        end
      end

      // Trims of a probe hold while a response of it is owed
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int cls = 0; cls < NUM_CLS; cls++) begin
          if (cls == CLS_GATE) snapshot[ch][cls][L*16-1:0] = gate_snapshot[ch];
          if (outstanding[ch][cls] > 0 && class_trims(ch, cls) !== snapshot[ch][cls]) begin
            fail($sformatf("ch %0d %s trim changed while a response of its probe was outstanding",
                           ch, (cls == CLS_GATE) ? "gate" : (cls == CLS_CA) ? "CA" :
                           (cls == CLS_WL) ? "WL DQS" : (cls == CLS_RD) ? "read DQ or Vref" :
                           "write DQ"));
            snapshot[ch][cls] = class_trims(ch, cls);
            if (cls == CLS_GATE) gate_snapshot[ch] = trim_gate[ch*L*16+:L*16];
          end
        end
      end
    end
  end

  // verilator lint_on BLKSEQ

  // GATE MONITOR
  always @(posedge clk) begin
    monitor_early <= '0;
    monitor_late  <= '0;
    if (rst_n && gate_monitor_on) begin
      for (int unit = 0; unit < NUM_LANES; unit++) begin
        int position;
        int centre;
        bit bad_tap;
        position = gate_linear(unit / L, unit % L, bad_tap);
        centre   = (tb_dram_win_lo[unit] + tb_dram_win_hi[unit]) / 2 + gate_drift();
        if ($urandom_range(7) == 0) begin
          monitor_late[unit]  <= (position < centre - 1);
          monitor_early[unit] <= (position > centre + 1);
        end
      end
    end
  end

  // Inputs of the block change half a cycle away from its sampling edge
  always @(negedge clk) begin
    cmd_req_ready <= ready_next;
    cmd_rsp_valid <= rsp_valid_next;
    cmd_rsp_ch    <= rsp_ch_next;
    cmd_rsp_last  <= rsp_last_next;
    cmd_rsp_data  <= rsp_data_next;
  end

  initial begin
    int unsigned run_seed;
    dram_tb_errors       = 0;
    cycle                = 0;
    stall_left           = 0;
    tail_cycle           = 0;
    hold_until           = 0;
    hold_arm_left        = 0;
    hold_arm_cycles      = 0;
    drift_start          = 0;
    drift_wr_cycles      = 0;
    drift_gate_cycles    = 0;
    osc_k                = 64'h10_0000;
    rate_mts             = 4266;
    gate_monitor_on      = 0;
    monitor_early        = '0;
    monitor_late         = '0;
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
    dram_tb_rec_valid_q  = 1'b0;
    dram_tb_rec_ch_q     = '0;
    dram_tb_rec_op_q     = '0;
    dram_tb_rec_pass_q   = '0;
    dram_tb_rec_byte_q   = '0;
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      pat_lo[ch]    = 8'h00;
      pat_hi[ch]    = 8'h00;
      pat_inv[ch]   = 8'h00;
      ca_vref[ch]   = int'(KIND_RESET_VALUE[KIND_CA_VREF]);
      wr_vref[ch]   = int'(KIND_RESET_VALUE[KIND_WR_VREF]);
      cbt_mode[ch]  = 0;
      wl_mode[ch]   = 0;
      osc_count[ch] = '0;
      fifo_bad[ch]  = '0;
      fifo_data[ch][0] = '0;
      fifo_data[ch][1] = '0;
      for (int addr = 0; addr < 256; addr++) mr_value[ch][addr] = 8'h00;
      for (int cls = 0; cls < NUM_CLS; cls++) begin
        outstanding[ch][cls] = 0;
        snapshot[ch][cls]    = '0;
      end
      gate_snapshot[ch] = '0;
      draw_channel(ch, run_seed * 16 + ch);
    end
  end

endmodule
