// FAULT TESTS
`include "mrw_tb_upset.svh"

// ---------------------------------------------------------------------
// RESPONSE FILTER UPSETS
// ---------------------------------------------------------------------
// Written by hand from the filter's state flops, one copy on each side of the lockstep, and
// the flops of the side's resynchronisation controller (the last two)
localparam int FX_FILTER_VARS = 24;
localparam int FX_RESYNC_FIRST = 22;

function automatic string fx_filter_name(int index);
  case (index)
    0: return "abort_q";
    1: return "offer_on_port_q";
    2: return "after_stop_q";
    3: return "live_q";
    4: return "stale_q";
    5: return "in_rsp_q";
    6: return "kind_q";
    7: return "drain_left_q";
    8: return "rsp_valid_q";
    9: return "rsp_ch_q";
    10: return "rsp_last_q";
    11: return "rsp_data_q";
    12: return "rsp_err_q";
    13: return "drain_timeout_q";
    14: return "drain_ch_q";
    15: return "fifo_open_q";
    16: return "fifo_ch_q";
    17: return "stop_armed_q";
    18: return "fin_valid_q";
    19: return "drain_q";
    20: return "quiet_left_q";
    21: return "drain_events_q";
    22: return "resync state_q";
    default: return "resync flush_count_q";
  endcase
endfunction

`define FX_FILTER_WIDTH(name) $bits(dut.u_lockstep.u_filter_a.name)

function automatic int fx_filter_width(int index);
  case (index)
    0: return `FX_FILTER_WIDTH(abort_q);
    1: return `FX_FILTER_WIDTH(offer_on_port_q);
    2: return `FX_FILTER_WIDTH(after_stop_q);
    3: return `FX_FILTER_WIDTH(live_q);
    4: return `FX_FILTER_WIDTH(stale_q);
    5: return `FX_FILTER_WIDTH(in_rsp_q);
    6: return `FX_FILTER_WIDTH(kind_q);
    7: return `FX_FILTER_WIDTH(drain_left_q);
    8: return `FX_FILTER_WIDTH(rsp_valid_q);
    9: return `FX_FILTER_WIDTH(rsp_ch_q);
    10: return `FX_FILTER_WIDTH(rsp_last_q);
    11: return `FX_FILTER_WIDTH(rsp_data_q);
    12: return `FX_FILTER_WIDTH(rsp_err_q);
    13: return `FX_FILTER_WIDTH(drain_timeout_q);
    14: return `FX_FILTER_WIDTH(drain_ch_q);
    15: return `FX_FILTER_WIDTH(fifo_open_q);
    16: return `FX_FILTER_WIDTH(fifo_ch_q);
    17: return `FX_FILTER_WIDTH(stop_armed_q);
    18: return `FX_FILTER_WIDTH(fin_valid_q);
    19: return `FX_FILTER_WIDTH(drain_q);
    20: return `FX_FILTER_WIDTH(quiet_left_q);
    21: return `FX_FILTER_WIDTH(drain_events_q);
    22: return $bits(dut.u_lockstep.u_resync_a.state_q);
    default: return $bits(dut.u_lockstep.u_resync_a.flush_count_q);
  endcase
endfunction

`undef FX_FILTER_WIDTH

// One bit of one variable inverted by a plain write, as the engine upsets do
`define FX_FILTER_FLIP(copy, name) \
  dut.u_lockstep.copy.name = type(dut.u_lockstep.copy.name)'( \
      $bits(dut.u_lockstep.copy.name)'(dut.u_lockstep.copy.name) ^ \
      ($bits(dut.u_lockstep.copy.name)'(1) << bit_index))

`define FX_FILTER_CASE(copy, resync) \
  case (index) \
    0: `FX_FILTER_FLIP(copy, abort_q); \
    1: `FX_FILTER_FLIP(copy, offer_on_port_q); \
    2: `FX_FILTER_FLIP(copy, after_stop_q); \
    3: `FX_FILTER_FLIP(copy, live_q); \
    4: `FX_FILTER_FLIP(copy, stale_q); \
    5: `FX_FILTER_FLIP(copy, in_rsp_q); \
    6: `FX_FILTER_FLIP(copy, kind_q); \
    7: `FX_FILTER_FLIP(copy, drain_left_q); \
    8: `FX_FILTER_FLIP(copy, rsp_valid_q); \
    9: `FX_FILTER_FLIP(copy, rsp_ch_q); \
    10: `FX_FILTER_FLIP(copy, rsp_last_q); \
    11: `FX_FILTER_FLIP(copy, rsp_data_q); \
    12: `FX_FILTER_FLIP(copy, rsp_err_q); \
    13: `FX_FILTER_FLIP(copy, drain_timeout_q); \
    14: `FX_FILTER_FLIP(copy, drain_ch_q); \
    15: `FX_FILTER_FLIP(copy, fifo_open_q); \
    16: `FX_FILTER_FLIP(copy, fifo_ch_q); \
    17: `FX_FILTER_FLIP(copy, stop_armed_q); \
    18: `FX_FILTER_FLIP(copy, fin_valid_q); \
    19: `FX_FILTER_FLIP(copy, drain_q); \
    20: `FX_FILTER_FLIP(copy, quiet_left_q); \
    21: `FX_FILTER_FLIP(copy, drain_events_q); \
    22: `FX_FILTER_FLIP(resync, state_q); \
    default: `FX_FILTER_FLIP(resync, flush_count_q); \
  endcase

task automatic fx_filter_upset(input int copy, input int index, input int bit_index);
  if (copy == 0) begin
    `FX_FILTER_CASE(u_filter_a, u_resync_a)
  end else begin
    `FX_FILTER_CASE(u_filter_b, u_resync_b)
  end
endtask

`undef FX_FILTER_CASE
`undef FX_FILTER_FLIP

localparam int FX_LIMIT = 64;  // cycles from detection to defaults on the whole trim bus
localparam int FX_OUT_W = 4096;

typedef enum int {
  FX_STORE_MRT,
  FX_STORE_DFLT,
  FX_STORE_ACTIVE,
  FX_STORE_SHADOW
} fx_store_e;

// ---------------------------------------------------------------------
// ENGINE OUTPUTS
// ---------------------------------------------------------------------
wire [FX_OUT_W-1:0] fx_out_a = {
  dut.u_lockstep.u_engine_a.eng_cmd_valid,
  dut.u_lockstep.u_engine_a.eng_cmd_req,
  dut.u_lockstep.u_engine_a.eng_cmd_data,
  dut.u_lockstep.u_engine_a.eng_drv_trim_wr,
  dut.u_lockstep.u_engine_a.eng_drv_trim_rd,
  dut.u_lockstep.u_engine_a.eng_drv_delta,
  dut.u_lockstep.u_engine_a.eng_regs_mrt_rd_valid,
  dut.u_lockstep.u_engine_a.eng_regs_mrt_rd_idx,
  dut.u_lockstep.u_engine_a.eng_dfi_phyupd_req,
  dut.u_lockstep.u_engine_a.eng_dfi_step_pending,
  dut.u_lockstep.u_engine_a.eng_dfi_job_done,
  dut.u_lockstep.u_engine_a.eng_dfi_job_status,
  dut.u_lockstep.u_engine_a.eng_dfi_timeout_ch,
  dut.u_lockstep.u_engine_a.eng_dfi_step_err,
  dut.u_lockstep.u_engine_a.eng_ls_signature
};

wire [FX_OUT_W-1:0] fx_out_b = {
  dut.u_lockstep.u_engine_b.eng_cmd_valid,
  dut.u_lockstep.u_engine_b.eng_cmd_req,
  dut.u_lockstep.u_engine_b.eng_cmd_data,
  dut.u_lockstep.u_engine_b.eng_drv_trim_wr,
  dut.u_lockstep.u_engine_b.eng_drv_trim_rd,
  dut.u_lockstep.u_engine_b.eng_drv_delta,
  dut.u_lockstep.u_engine_b.eng_regs_mrt_rd_valid,
  dut.u_lockstep.u_engine_b.eng_regs_mrt_rd_idx,
  dut.u_lockstep.u_engine_b.eng_dfi_phyupd_req,
  dut.u_lockstep.u_engine_b.eng_dfi_step_pending,
  dut.u_lockstep.u_engine_b.eng_dfi_job_done,
  dut.u_lockstep.u_engine_b.eng_dfi_job_status,
  dut.u_lockstep.u_engine_b.eng_dfi_timeout_ch,
  dut.u_lockstep.u_engine_b.eng_dfi_step_err,
  dut.u_lockstep.u_engine_b.eng_ls_signature
};

wire fx_ue_seen = dut.store_safe_ue.valid === 1'b1 || dut.drv_safe_active_ue.valid === 1'b1 ||
      dut.regs_safe_mrt_ue.valid === 1'b1 || dut.regs_safe_dflt_ue.valid === 1'b1 ||
      dut.drv_safe_dflt_ue.valid === 1'b1;

// ---------------------------------------------------------------------
// FAULT TEST STATE
// ---------------------------------------------------------------------
logic [FX_OUT_W-1:0] fx_a_d1;
logic [FX_OUT_W-1:0] fx_a_d2;
int fx_state;  // 0 idle, 1 waiting for detection, 2 waiting for defaults
bit fx_by_store;
string fx_what;
longint fx_inject_cycle;
longint fx_detect_cycle;
int fx_latency;
int fx_latency_max;
int fx_injections;
int fx_cand[2];
bit fx_fault_prev;
longint fx_rise_cycle;
bit fx_rise_offer;
cmd_rec_t fx_rise_cmd;
int fx_cmd_mark;

// Trim bus held while the fault is latched
bit fx_hold;
logic [NUM_CH*16-1:0] fx_hold_ca;
logic [NUM_LANES*16-1:0] fx_hold_wl;
logic [NUM_LANES*16-1:0] fx_hold_gate;
logic [NUM_LANES*7-1:0] fx_hold_vref;
logic [NUM_LANES*128-1:0] fx_hold_rd;
logic [NUM_LANES*128-1:0] fx_hold_wr;

// Default words as the safe state loads them, reset value where a word was made uncorrectable
logic [15:0] fx_dflt[NUM_FSP][NUM_KINDS];
bit fx_dflt_bad[NUM_FSP][NUM_KINDS];

// Filter flops upset in turn instead of engine flops
bit fx_filter_only;
int fx_filter_base;  // first filter flop, +FILTER_FIRST or random
int fx_filter_span;  // filter flops taken in turn from the first, +FILTER_SPAN or all
int fx_filter_next;
int fx_filter_last;  // index of the filter flop upset last

// Update-window stimulus
bit fx_pulse_on;
bit fx_pulse_late[NUM_LANES];
bit fx_ctrlupd_on;
int fx_upd_count[NUM_CH];
bit fx_upd_acked[NUM_CH];

// Store flips
logic [21:0] fx_flip_value;

// Monitors and stimulus act only in the fault tests, other tests drive these ports themselves
bit fx_running;

initial begin
  fx_running     = 0;
  fx_filter_only = 0;
  fx_filter_base = 0;
  fx_filter_span = FX_FILTER_VARS;
  fx_filter_next = 0;
  fx_filter_last = 0;
  fx_state       = 0;
  fx_latency_max = -1;
  fx_injections  = 0;
  fx_hold        = 0;
  fx_pulse_on    = 0;
  fx_ctrlupd_on  = 0;
  fx_fault_prev  = 0;
  fx_rise_offer  = 0;
  fx_cmd_mark    = 0;
  foreach (fx_dflt_bad[f, k]) fx_dflt_bad[f][k] = 0;
end

// ---------------------------------------------------------------------
// DEFAULTS
// ---------------------------------------------------------------------
function automatic void fx_refresh_defaults();
  int data;
  for (int f = 0; f < NUM_FSP; f++)
  for (int k = 0; k < NUM_KINDS; k++) begin
    void'(mrw_model_reg_read(int'(dflt_addr(f, k)), data));
    fx_dflt[f][k] = fx_dflt_bad[f][k] ? KIND_RESET_VALUE[k] : 16'(data);
  end
endfunction

function automatic logic [15:0] fx_default_word(int f, int slot);
  trim_kind_e kind;
  kind = slot_kind(SLOT_W'(slot));
  if (kind == KIND_NONE) return 16'h0000;
  return fx_dflt[f][kind];
endfunction

function automatic bit fx_bus_default(int f);
  for (int ch = 0; ch < NUM_CH; ch++)
  for (int slot = 0; slot < SLOTS; slot++) begin
    if (slot_on_bus(slot) && bus_word(ch, slot) !== bus_value(fx_default_word(f, slot), slot))
      return 0;
  end
  return 1;
endfunction

function automatic void fx_check_bus_default(string what, int f);
  logic [15:0] words[NUM_CH][SLOTS];
  for (int ch = 0; ch < NUM_CH; ch++)
  for (int slot = 0; slot < SLOTS; slot++) words[ch][slot] = fx_default_word(f, slot);
  check_trim_bus_words(what, words);
endfunction

function automatic void fx_hold_snapshot();
  fx_hold_ca   = trim_ca_dly;
  fx_hold_wl   = trim_wl_dqs;
  fx_hold_gate = trim_gate;
  fx_hold_vref = trim_rd_vref;
  fx_hold_rd   = trim_rd_dq;
  fx_hold_wr   = trim_wr_dq;
endfunction

function automatic bit fx_hold_same();
  return fx_hold_ca === trim_ca_dly && fx_hold_wl === trim_wl_dqs && fx_hold_gate === trim_gate &&
        fx_hold_vref === trim_rd_vref && fx_hold_rd === trim_rd_dq && fx_hold_wr === trim_wr_dq;
endfunction

// ---------------------------------------------------------------------
// DETECTION AND LATENCY MONITOR
// ---------------------------------------------------------------------
always @(posedge clk) begin
  fx_a_d1 <= fx_out_a;
  fx_a_d2 <= fx_a_d1;

  // Command on offer when the engines stop
  if (fault === 1'b1 && !fx_fault_prev) begin
    fx_rise_cycle <= cycle;
    fx_rise_offer <= cmd_req_valid === 1'b1;
    fx_rise_cmd <= '{
        cycle: cycle,
        offer_cycle: cycle,
        ch: cmd_req_ch,
        op: cmd_req_op,
        addr: cmd_req_mr_addr,
        opcode: cmd_req_mr_opcode,
        gate: '0
    };
    fx_cmd_mark <= q_cmd.size();
  end
  fx_fault_prev <= fault === 1'b1;

  if (rst_n) begin
    case (fx_state)
      1: begin
        if (!fx_by_store && fx_out_b !== fx_a_d2) begin
          fx_detect_cycle <= cycle - 2;
          fx_state        <= 2;
        end else if (fx_by_store && fx_ue_seen) begin
          fx_detect_cycle <= cycle;
          fx_state        <= 2;
        end else if (cycle - fx_inject_cycle > 400) begin
          fail($sformatf("%s: no detection within 400 cycles of the injection", fx_what));
          fx_state <= 0;
        end
      end
      2: begin
        if (fault === 1'b1 && (fx_bus_default(fx_cand[0]) || fx_bus_default(fx_cand[1]))) begin
          fx_latency = int'(cycle - fx_detect_cycle);
          $display("injection %0d: %s at cycle %0d, detected at %0d, latency %0d cycles",
                   fx_injections, fx_what, fx_inject_cycle, fx_detect_cycle, fx_latency);
          if (fx_latency > fx_latency_max) fx_latency_max = fx_latency;
          if (fx_latency > FX_LIMIT)
            fail($sformatf("%s: %0d cycles to defaults, limit %0d", fx_what, fx_latency, FX_LIMIT));
          fx_state <= 0;
        end else if (cycle - fx_detect_cycle > 2000) begin
          fail($sformatf(
               "%s: fault %0b, trim bus not at the defaults of set point %0d or %0d 2000 cycles after detection",
               fx_what,
               fault,
               fx_cand[0],
               fx_cand[1]
               ));
          fx_latency_max = 1 << 30;
          fx_state <= 0;
        end
      end
      default: ;
    endcase
  end

  if (fx_running && fx_hold && fault === 1'b1 && !fx_hold_same()) begin
    fail("trim bus changed while the fault is latched and no handshake runs");
    fx_hold <= 0;
  end
end

// The safe-state default load may move trims under a probe in flight, which the device model
// otherwise reports, so its snapshots follow the bus while a fault is being handled.
always @(negedge clk) begin
  if (fx_running && fault_expected && (fault === 1'b1 || fx_state == 2)) dram.follow_trims();
end

// ---------------------------------------------------------------------
// UPDATE-WINDOW STIMULUS
// ---------------------------------------------------------------------
always @(negedge clk) begin
  if (fx_running) begin
    for (int unit = 0; unit < NUM_LANES; unit++) begin
      bit pulse;
      pulse = fx_pulse_on && $urandom_range(2) == 0;
      phy_gate_early[unit] <= pulse && !fx_pulse_late[unit];
      phy_gate_late[unit]  <= pulse && fx_pulse_late[unit];
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!fx_ctrlupd_on) begin
        dfi_ctrlupd_req[ch] <= 1'b0;
        fx_upd_count[ch] = $urandom_range(40, 2);
        fx_upd_acked[ch] = 0;
      end else if (dfi_ctrlupd_req[ch] !== 1'b1) begin
        if (fx_upd_count[ch] > 0) fx_upd_count[ch]--;
        if (fx_upd_count[ch] == 0) begin
          dfi_ctrlupd_req[ch] <= 1'b1;
          fx_upd_count[ch] = $urandom_range(120, 16);
          fx_upd_acked[ch] = 0;
        end
      end else begin
        if (dfi_ctrlupd_ack[ch] === 1'b1) fx_upd_acked[ch] = 1;
        if (fx_upd_count[ch] > 0) fx_upd_count[ch]--;
        if ((fx_upd_acked[ch] && dfi_ctrlupd_ack[ch] !== 1'b1) || fx_upd_count[ch] == 0) begin
          dfi_ctrlupd_req[ch] <= 1'b0;
          fx_upd_count[ch] = $urandom_range(40, 2);
        end
      end
    end
  end
end

// ---------------------------------------------------------------------
// STORE FLIPS
// ---------------------------------------------------------------------
function automatic int fx_active_word(int slot);
  int lane;
  lane = slot / SLOTS_PER_LANE;
  if (lane == 0) return slot;
  return 25 + LANE_WORDS * (lane - 1) + slot % SLOTS_PER_LANE;
endfunction

function automatic logic [15:0] fx_cw_data(logic [21:0] cw);
  logic [15:0] data;
  int          bit_index;
  bit_index = 0;
  for (int pos = 3; pos <= 21; pos++) begin
    if (pos == 4 || pos == 8 || pos == 16) continue;
    data[bit_index] = cw[pos];
    bit_index++;
  end
  return data;
endfunction

function automatic logic [21:0] fx_flip_mask(int bits);
  logic [21:0] mask;
  int          first;
  int          second;
  first = $urandom_range(21);
  mask  = 22'(1) << first;
  if (bits == 2) begin
    do second = $urandom_range(21); while (second == first);
    mask |= 22'(1) << second;
  end
  return mask;
endfunction

// Flip the bits of mask in one stored word, away from the clock edge
task automatic fx_flip(fx_store_e store, int f, int ch, int index, logic [21:0] mask);
  @(posedge clk);
  #2;
  case (store)
    FX_STORE_MRT:
    dut.u_apb_regs.u_cfg_tables.mrt_cw_q[index] = dut.u_apb_regs.u_cfg_tables.mrt_cw_q[index] ^ mask;
    FX_STORE_DFLT:
    dut.u_apb_regs.u_cfg_tables.dflt_cw_q[f][index] =
          dut.u_apb_regs.u_cfg_tables.dflt_cw_q[f][index] ^ mask;
    FX_STORE_ACTIVE:
    dut.u_trim_driver.active_cw_q[ch][fx_active_word(index)] =
        dut.u_trim_driver.active_cw_q[ch][fx_active_word(index)] ^ mask;
    default: begin
      shadow_read(ch, f * SLOTS + index, fx_flip_value);
      shadow_write(ch, f * SLOTS + index, fx_flip_value ^ mask);
      #1;
    end
  endcase
  $display("[%0d] flip mask 0x%06h in %s f %0d ch %0d index %0d", cycle, mask, store.name(), f, ch,
           index);
endtask

// ---------------------------------------------------------------------
// INJECTION AND SAFE-STATE CHECKS
// ---------------------------------------------------------------------
task automatic fx_arm(string what, bit by_store, int cand0, int cand1);
  fault_expected                    = 1;
  dut.u_lockstep_chk.fault_injected = 1'b1;
  fx_refresh_defaults();
  fx_what         = what;
  fx_by_store     = by_store;
  fx_cand[0]      = cand0;
  fx_cand[1]      = cand1;
  fx_inject_cycle = cycle;
  fx_injections++;
  fx_state = 1;
endtask

task automatic fx_upset(int engine, string phase, int cand0, int cand1);
  int index;
  int bit_index;
  if (fx_filter_only) begin
    index = UPSET_VARS + (fx_filter_base + fx_filter_next % fx_filter_span) % FX_FILTER_VARS;
    fx_filter_next++;
  end else begin
    index = $urandom_range(UPSET_VARS - 1);
  end
  if (index < UPSET_VARS) bit_index = $urandom_range(upset_width(index) - 1);
  else bit_index = $urandom_range(fx_filter_width(index - UPSET_VARS) - 1);
  @(posedge clk);
  #2;
  if (index < UPSET_VARS)
    fx_arm($sformatf("engine %s %s bit %0d (%s)", engine == 0 ? "A" : "B", upset_name(index),
                     bit_index, phase), 0, cand0, cand1);
  else
    fx_arm($sformatf("filter %s %s bit %0d (%s)", engine == 0 ? "A" : "B",
                     fx_filter_name(index - UPSET_VARS), bit_index, phase), 0, cand0, cand1);
  // The upset engine's own checkers see a state no legal sequence reaches, so they stay off
  // until the clear resets both engines. The block's response is checked here.
  if (engine == 0) $assertoff(0, dut.u_lockstep.u_engine_a);
  else $assertoff(0, dut.u_lockstep.u_engine_b);
  if (index < UPSET_VARS) begin
    upset(engine, index, bit_index);
  end else begin
    // The filter's state is folded into its side's signature, so the flip itself is the
    // first difference and the 64-cycle bound counts from it
    // The command checker models the port, which filter A drives wrongly until the safe state
    if (engine == 0) $assertoff(0, dut.u_cmd_chk);
    if (index - UPSET_VARS >= FX_RESYNC_FIRST) dut.u_lockstep_chk.resync_upset = 1'b1;
    fx_filter_upset(engine, index - UPSET_VARS, bit_index);
    fx_filter_last  = index - UPSET_VARS;
    fx_detect_cycle = cycle;
    fx_state        = 2;
  end
endtask

task automatic fx_wait_latency();
  longint start;
  start = cycle;
  while (fx_state != 0 && cycle - start < 3000) @(posedge clk);
  if (fx_state != 0) fail("latency monitor did not finish");
  fx_state = 0;
endtask

// Safe state after an injection; returns the set point FAULT_INFO names
// fsp0 and fsp1 are the set points FAULT_INFO may name (none for the MR table), active the
// valid bit that must be clear (-1: the one FAULT_INFO names)
task automatic fx_check_safe_body(int cause, int fsp0, int fsp1, int active, int ch, int index,
                                  bit check_ch, bit check_index, output int info_fsp);
  logic [31:0] data;
  fx_wait_latency();
  if (fault !== 1'b1) fail("fault output low after the injection");
  @(posedge clk);
  if (irq !== 1'b1) fail("irq low with IRQ_STATUS.FAULT enabled");
  apb_read(REG_IRQ_STATUS, data);
  if (data[0] !== 1'b1) fail($sformatf("IRQ_STATUS 0x%08h without FAULT", data));
  apb_read(REG_STATUS, data);
  if (data[1] !== 1'b1) fail($sformatf("STATUS 0x%08h without FAULT", data));
  apb_read(REG_FAULT_INFO, data);
  info_fsp = int'(data[6:4]);
  $display("FAULT_INFO 0x%08h: cause %0d set point %0d channel %0d index %0d", data, data[2:0],
           data[6:4], data[9:8], data[22:16]);
  check_eq("FAULT_INFO cause", longint'(data[2:0]), longint'(cause));
  if (cause != 5 && info_fsp != fsp0 && info_fsp != fsp1)
    fail($sformatf("FAULT_INFO set point %0d, expected %0d or %0d", info_fsp, fsp0, fsp1));
  if (check_ch) check_eq("FAULT_INFO channel", longint'(data[9:8]), longint'(ch));
  if (check_index) check_eq("FAULT_INFO index", longint'(data[22:16]), longint'(index));
  apb_read(REG_SP_VALID, data);
  if (active < 0) active = info_fsp;
  if (data[active] !== 1'b0)
    fail($sformatf("SP_VALID 0x%0h keeps the active set point %0d after the fault", data, active));
  if (cause == 2 && data[info_fsp] !== 1'b0)
    fail($sformatf("SP_VALID 0x%0h keeps set point %0d of the failing shadow word", data, info_fsp
         ));
endtask

// Commands after the engines stopped: the offered one, then the recovery MRWs of target f
function automatic void fx_check_recovery_body(int f, string what);
  cmd_rec_t seen[$];
  cmd_rec_t expected[$];
  for (int i = fx_cmd_mark; i < q_cmd.size(); i++) seen.push_back(q_cmd[i]);

  // The command on offer when the engines stopped is taken first
  if (seen.size() > 0 && fx_rise_offer && seen[0].op == fx_rise_cmd.op &&
        seen[0].ch == fx_rise_cmd.ch && seen[0].addr == fx_rise_cmd.addr &&
        seen[0].opcode == fx_rise_cmd.opcode)
    void'(seen.pop_front());
  for (int ch = 0; ch < NUM_CH; ch++) begin
    cmd_rec_t rec;
    rec.ch = 2'(ch);
    rec.op = CMD_MRW;
    rec.addr = mrt_addr[MRT_CBT_EXIT];
    rec.opcode = mrt_opcode[MRT_CBT_EXIT];
    expected.push_back(rec);
    rec.addr   = mrt_addr[MRT_WL_EXIT];
    rec.opcode = mrt_opcode[MRT_WL_EXIT];
    expected.push_back(rec);
    rec.addr   = mrt_addr[MRT_CA_VREF];
    rec.opcode = {mrt_opcode[MRT_CA_VREF][7], fx_dflt[f][KIND_CA_VREF][6:0]};
    expected.push_back(rec);
    rec.addr   = mrt_addr[MRT_WR_VREF];
    rec.opcode = {mrt_opcode[MRT_WR_VREF][7], fx_dflt[f][KIND_WR_VREF][6:0]};
    expected.push_back(rec);
  end

  if (seen.size() != expected.size()) begin
    fail($sformatf(
         "%s: %0d commands after the stop, expected %0d recovery MRWs (set point %0d)",
         what,
         seen.size(),
         expected.size(),
         f
         ));
  end
  for (int i = 0; i < expected.size() && i < seen.size(); i++) begin
    cmd_rec_t rec;
    rec = seen[i];
    if (rec.op != expected[i].op || rec.ch != expected[i].ch || rec.addr != expected[i].addr ||
          rec.opcode != expected[i].opcode) begin
      fail($sformatf(
           "%s: recovery command %0d is op %0d ch %0d addr 0x%02h opcode 0x%02h, expected MRW ch %0d addr 0x%02h opcode 0x%02h",
           what,
           i,
           rec.op,
           rec.ch,
           rec.addr,
           rec.opcode,
           expected[i].ch,
           expected[i].addr,
           expected[i].opcode
           ));
      break;
    end
  end
  fx_cmd_mark = q_cmd.size();
endfunction

// An upset of an owed count in a handshake gives up after one STEP_LIMIT and then holds
// the recovery MRWs in the drain for up to one more, so the wait allows five of the
// 200,000-cycle limits the fault tests use.
task automatic fx_wait_complete(string what);
  longint start;
  start = cycle;
  while (dfi_init_complete !== 1'b1 && cycle - start < 1_000_000) @(posedge clk);
  if (dfi_init_complete !== 1'b1) fail($sformatf("%s: handshake never completed", what));
  @(posedge clk);
  freq_hs = 0;
endtask

// Handshake request up to the fall of dfi_init_start
task automatic fx_hs_begin(int f, int hold);
  freq_hs            = dfi_init_complete === 1'b1;
  drv_dfi_frequency  = 5'(f);
  drv_dfi_init_start = 1'b1;
  @(posedge clk);
  drv_dfi_frequency = 5'($urandom);
  repeat (hold) @(posedge clk);
  drv_dfi_init_start = 1'b0;
endtask

// A handshake while the fault is latched: target's defaults, recovery MRWs, completion
task automatic fx_hs_under_fault_body(int f);
  fx_hold = 0;
  fx_cmd_mark = q_cmd.size();
  fx_rise_offer = 0;
  fx_refresh_defaults();
  $display("[%0d] handshake to set point %0d under the fault", cycle, f);
  fx_hs_begin(f, $urandom_range(30, 3));
  fx_wait_complete($sformatf("handshake to set point %0d under the fault", f));
  fx_check_bus_default($sformatf("after a handshake to set point %0d under the fault", f), f);
  fx_check_recovery_body(f, $sformatf("handshake to set point %0d under the fault", f));
  fx_hold_snapshot();
  fx_hold = 1;
endtask

task automatic fx_clear();
  logic [31:0] data;
  $display("[%0d] FAULT_CLEAR", cycle);
  repeat (20) @(posedge clk);
  if (q_cmd.size() != fx_cmd_mark)
    fail($sformatf("%0d commands while the fault was latched", q_cmd.size() - fx_cmd_mark));
  fx_hold = 0;
  apb_write(REG_COMMAND, 32'h1);
  repeat (4) @(posedge clk);
  $asserton(0, dut.u_lockstep.u_engine_a);
  $asserton(0, dut.u_lockstep.u_engine_b);
  if (fault !== 1'b0) fail("fault output still high after FAULT_CLEAR");
  apb_read(REG_STATUS, data);
  if (data[1] !== 1'b0) fail($sformatf("STATUS 0x%08h keeps FAULT after FAULT_CLEAR", data));
  apb_write(REG_IRQ_STATUS, 32'h3F);
  fault_expected = 0;
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
  fx_cmd_mark = 0;
endtask

// Gate training of set point f checked against the model, as the main tests do, with the
// interrupt bits of irq_extra allowed in IRQ_STATUS
task automatic fx_train_body(int f, bit first, logic [31:0] irq_extra);
  logic [31:0] status;
  logic [31:0] irq_status;
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
  trim_wr_allowed = 1;
  allowed_ops     = (16'(1) << CMD_MRW) | (16'(1) << CMD_GATE_PROBE);
  load_default_words(f);
  sb_done = 0;
  fork
    sb_train(f);
  join_none
  if (first) begin
    dfi_first_init(f, $urandom_range(20, 2));
  end else begin
    dfi_freq_start(f, $urandom_range(60, 5));
    dfi_freq_end();
  end
  repeat (4) @(posedge clk);
  if (!sb_done) fail($sformatf("set point %0d: training ended before the expected sequence", f));
  sb_abort = 1;
  @(posedge clk);
  sb_abort = 0;
  if (q_wr.size() != 0) fail($sformatf("%0d extra training writes", q_wr.size()));
  if (q_cmd.size() != 0) fail($sformatf("%0d extra commands", q_cmd.size()));
  q_wr.delete();
  q_cmd.delete();
  q_gate.delete();
  trim_wr_allowed = 0;
  allowed_ops     = '0;
  for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) exp_shadow[f][ch][slot] = exp_word[f][ch][slot];
  check_trim_bus_words($sformatf("after training set point %0d", f), exp_word[f]);
  check_windows(f);
  apb_expect(REG_SP_VALID, 32'(1) << f, 32'(1) << f, "SP_VALID");
  apb_expect(REG_TRAIN_STATUS, (32'(f) << 12) | ((exp_step_err[f] != 0) ? 32'h4 : 32'h0),
             32'h0000_77FF, "TRAIN_STATUS");
  apb_read(REG_STATUS, status);
  check_eq("STATUS", longint'(status & 32'h0000_0F0F), longint'({20'h0, 1'b1, 3'(f), 8'h01}));
  apb_read(REG_IRQ_STATUS, irq_status);
  check_eq("IRQ_STATUS", longint'(irq_status & ~irq_extra), (exp_step_err[f] != 0) ? 6 : 2);
  apb_write(REG_IRQ_STATUS, 32'h3F & ~irq_extra);
endtask

// ---------------------------------------------------------------------
// CALL SERVER
// ---------------------------------------------------------------------
// The simulator used for line coverage inlines every task at every call site, so the large
// checks run in one server process and the tests only post requests to it.
typedef enum int {
  FX_REQ_TRAIN,
  FX_REQ_SAFE,
  FX_REQ_UNDER_FAULT,
  FX_REQ_RECOVERY
} fx_req_e;

fx_req_e     fx_req;
int          fx_arg_int [8];
bit          fx_arg_bit [2];
logic [31:0] fx_arg_word;
string       fx_arg_what;
int          fx_arg_out;
event        fx_go;
event        fx_done;

initial begin
  forever begin
    @(fx_go);
    case (fx_req)
      FX_REQ_TRAIN: fx_train_body(fx_arg_int[0], fx_arg_bit[0], fx_arg_word);
      FX_REQ_SAFE:
      fx_check_safe_body(fx_arg_int[0], fx_arg_int[1], fx_arg_int[2], fx_arg_int[3],
                         fx_arg_int[4], fx_arg_int[5], fx_arg_bit[0], fx_arg_bit[1], fx_arg_out);
      FX_REQ_UNDER_FAULT: fx_hs_under_fault_body(fx_arg_int[0]);
      FX_REQ_RECOVERY: fx_check_recovery_body(fx_arg_int[0], fx_arg_what);
      default: fail("unknown fault-test request");
    endcase
    ->fx_done;
  end
end

task automatic fx_call(fx_req_e req);
  fx_req = req;
  ->fx_go;
  @(fx_done);
endtask

task automatic fx_train(int f, bit first, logic [31:0] irq_extra);
  fx_arg_int[0] = f;
  fx_arg_bit[0] = first;
  fx_arg_word   = irq_extra;
  fx_call(FX_REQ_TRAIN);
endtask

task automatic fx_check_safe(int cause, int fsp0, int fsp1, int active, int ch, int index,
                             bit check_ch, bit check_index, output int info_fsp);
  fx_arg_int = '{cause, fsp0, fsp1, active, ch, index, 0, 0};
  fx_arg_bit = '{check_ch, check_index};
  fx_call(FX_REQ_SAFE);
  info_fsp = fx_arg_out;
endtask

task automatic fx_hs_under_fault(int f);
  fx_arg_int[0] = f;
  fx_call(FX_REQ_UNDER_FAULT);
endtask

task automatic fx_check_recovery(int f, string what);
  fx_arg_int[0] = f;
  fx_arg_what   = what;
  fx_call(FX_REQ_RECOVERY);
endtask

// Clear, then retrain set point f, which has lost its valid bit
task automatic fx_recover(int f);
  if (fx_filter_only) begin
    fx_filter_restart(f);
    return;
  end
  fx_clear();
  fx_train(f, 0, 32'h0);
  dut.u_lockstep_chk.fault_injected = 1'b0;
endtask

// FAULT_CLEAR after a filter upset. With the copies in agreement (no mismatch in the clear's
// cycle w) the fault is low from w + 1. Otherwise every channel drains from w, e is the
// last cycle of it with a beat or a command taken, counting only the first 20 * NUM_CH such
// cycles after w, and the drain lasts through e + L. Filter A alone times the reset r: the
// first cycle with no offer on the port, with no drain and no FIFO_WR waiting for beat 1 in
// that cycle and the two before. A beat does not delay it. The fault is low from r + 6. The
// STEP_LIMIT of the active set point (L) is lowered for the clear, so the drain is short.
// A stale count of filter A after the drain is not followed, because no command with response
// beats is taken around these clears.
// After an upset of a resynchronisation controller the fall cycle is not predicted. The clear
// is written again, as software would, while the fault stays latched, up to FX_CLEAR_TRIES
// times, and the fault must then fall and hold like any other.
localparam int FX_CLEAR_TRIES = 4;
localparam int FX_CLEAR_HOLD = 200;  // cycles the fault must stay clear before the retrain
localparam int FX_RESYNC_LIMIT = 1500;

bit     fx_rs_armed;
longint fx_rs_w;
bit     fx_rs_resync;
longint fx_rs_e;
int     fx_rs_events;  // cycles after w that extended the drain
longint fx_rs_busy;  // last cycle with a drain or a FIFO_WR waiting for beat 1
longint fx_rs_r;
longint fx_rs_fall;
bit     fx_rs_fifo_open;

always @(posedge clk) begin
  bit fifo_waiting;
  fifo_waiting = fx_rs_fifo_open;
  if (rst_n && cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1 && cmd_req_op === CMD_FIFO_WR)
    fx_rs_fifo_open = cmd_req_last !== 1'b1;
  if (fx_rs_armed && rst_n) begin
    bit traffic;
    traffic = (cmd_rsp_valid === 1'b1 && int'(cmd_rsp_ch) < NUM_CH) ||
        (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1);
    if (fx_rs_w < 0) begin
      if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1 &&
          apb_pwrite === 1'b1 && apb_paddr === REG_COMMAND && apb_pwdata[0] === 1'b1) begin
        fx_rs_w      = cycle;
        fx_rs_resync = dut.ls_safe_mismatch === 1'b1;
        fx_rs_e      = cycle;
        fx_rs_events = 0;
        fx_rs_busy   = cycle;
      end
    end else if (fx_rs_fall < 0) begin
      if (traffic && cycle <= fx_rs_e + FX_RESYNC_LIMIT && fx_rs_events < 20 * NUM_CH) begin
        fx_rs_events++;
        fx_rs_e = cycle;
      end
      if (cycle <= fx_rs_e + FX_RESYNC_LIMIT || fifo_waiting) fx_rs_busy = cycle;
      if (fx_rs_r < 0 && cycle >= fx_rs_busy + 3 && cmd_req_valid !== 1'b1) fx_rs_r = cycle;
      if (fault !== 1'b1) fx_rs_fall = cycle;
    end
  end
end

initial begin
  fx_rs_armed     = 0;
  fx_rs_fifo_open = 0;
end

// One bit of a resynchronisation controller flipped while the clear is kept, in side A or B
task automatic fx_resync_upset();
  int side;
  int index;
  int bit_index;
  side  = $urandom_range(1);
  index = FX_RESYNC_FIRST + $urandom_range(1);
  repeat ($urandom_range(40, 1)) @(posedge clk);
  #2;
  if (fx_rs_fall >= 0) return;
  bit_index = $urandom_range(fx_filter_width(index) - 1);
  $display("[%0d] upset of filter %s %s bit %0d during the kept clear, state %0d", cycle,
           side == 0 ? "A" : "B", fx_filter_name(index), bit_index,
           side == 0 ? dut.u_lockstep.u_resync_a.state_q : dut.u_lockstep.u_resync_b.state_q);
  dut.u_lockstep_chk.resync_upset = 1'b1;
  fx_filter_upset(side, index, bit_index);
endtask

task automatic fx_filter_restart(int f);
  int          active;
  longint      expected;
  longint      start;
  logic [31:0] data;
  apb_read(REG_STATUS, data);
  active = int'(data[10:8]);
  apb_write(fsp_addr(active, FSP_STEP_LIMIT), 32'(FX_RESYNC_LIMIT));
  $display("[%0d] FAULT_CLEAR after a filter upset", cycle);
  repeat (20) @(posedge clk);
  if (q_cmd.size() != fx_cmd_mark)
    fail($sformatf("%0d commands while the fault was latched", q_cmd.size() - fx_cmd_mark));
  fx_hold     = 0;
  fx_rs_w     = -1;
  fx_rs_r     = -1;
  fx_rs_fall  = -1;
  fx_rs_armed = 1;
  apb_write(REG_COMMAND, 32'h1);
  if (fx_rs_resync && $test$plusargs("RESYNC_UPSET")) fx_resync_upset();
  start = cycle;
  while (fx_rs_fall < 0 && cycle - start < 20 * FX_RESYNC_LIMIT) @(posedge clk);
  if (dut.u_lockstep_chk.resync_upset) begin
    for (int t = 1; t < FX_CLEAR_TRIES && fx_rs_fall < 0; t++) begin
      $display("[%0d] FAULT_CLEAR written again after the controller upset", cycle);
      apb_write(REG_COMMAND, 32'h1);
      start = cycle;
      while (fx_rs_fall < 0 && cycle - start < 20 * FX_RESYNC_LIMIT) @(posedge clk);
    end
  end
  fx_rs_armed = 0;
  $asserton(0, dut.u_lockstep.u_engine_a);
  $asserton(0, dut.u_lockstep.u_engine_b);
  if (fx_rs_fall < 0) begin
    fail($sformatf("fault still latched %0d cycles after FAULT_CLEAR, upset in filter flop %s",
                   cycle - start, fx_filter_name(fx_filter_last)));
  end else begin
    expected = fx_rs_resync ? fx_rs_r + 6 : fx_rs_w + 1;
    $display("[%0d] FAULT_CLEAR in cycle %0d, %0s, fault low from %0d, expected %0d", cycle,
             fx_rs_w, fx_rs_resync ? $sformatf("copies apart, drain through %0d, reset in %0d",
             fx_rs_e + FX_RESYNC_LIMIT, fx_rs_r) : "copies in agreement", fx_rs_fall, expected);
    if (dut.u_lockstep_chk.resync_upset && fx_rs_resync)
      $display("[%0d] fall cycle not predicted after a controller upset", cycle);
    else if (fx_rs_fall != expected)
      fail($sformatf("fault low from cycle %0d after FAULT_CLEAR in %0d (%0s), expected %0d",
                     fx_rs_fall, fx_rs_w, fx_rs_resync ? "resynchronised" : "immediate",
                     expected));
    apb_read(REG_STATUS, data);
    if (data[1] !== 1'b0) fail($sformatf("STATUS 0x%08h keeps FAULT after the clear", data));
    apb_expect(REG_FAULT_INFO, 32'h0, 32'hFFFF_FFFF, "FAULT_INFO after the clear");
  end

  // The clear holds
  start = cycle;
  while (cycle - start < FX_CLEAR_HOLD && fault === 1'b0) @(posedge clk);
  if (fault !== 1'b0 || fx_rs_fall < 0) begin
    if (fx_rs_fall >= 0)
      fail($sformatf("fault latched again %0d cycles after it fell, upset in filter flop %s",
                     cycle - fx_rs_fall, fx_filter_name(fx_filter_last)));
    // The block is reset so the remaining injections still run
    fx_boot(NUM_FSP);
    mrw_model_reg_reset();
    fault_expected = 0;
    dut.u_lockstep_chk.fault_injected = 1'b0;
    dut.u_lockstep_chk.resync_upset   = 1'b0;
    $asserton(0, dut.u_cmd_chk);
    fx_setup(NUM_FSP);
    fx_cmd_mark = 0;
    fx_train(f, 1, 32'h0);
    return;
  end
  $display("[%0d] fault clear after the filter upset held for %0d cycles", cycle, FX_CLEAR_HOLD);
  fault_expected = 0;
  apb_write(fsp_addr(active, FSP_STEP_LIMIT), 32'd200000);
  apb_write(REG_IRQ_STATUS, 32'h1FF);
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
  fx_cmd_mark = 0;
  dut.u_lockstep_chk.resync_upset = 1'b0;
  $asserton(0, dut.u_cmd_chk);
  fx_train(f, 0, 32'h0);
  dut.u_lockstep_chk.fault_injected = 1'b0;
endtask

task automatic fx_boot(int sets);
  dram_ready_pct  = $urandom_range(95, 20);
  dram_jitter_pct = $urandom_range(30);
  $display("cmd_req_ready %0d%%, edge jitter %0d%%", dram_ready_pct, dram_jitter_pct);
  reset_dut($urandom_range(6, 3));
endtask

task automatic fx_setup(int sets);
  wait_init_done();
  init_expectations();
  choose_windows(10);
  load_mr_table();
  for (int f = 0; f < sets; f++) setup_set_point(f);
  apb_write(REG_IRQ_ENABLE, 32'h3F);
  allowed_ops = '1;
endtask

// ---------------------------------------------------------------------
// ENGINE UPSETS
// ---------------------------------------------------------------------
task automatic fx_boot_upset(int engine);
  int at;
  int info_fsp;
  at = $urandom_range(SWEEP_CYCLES, 2);
  fork
    begin
      repeat (at) @(posedge clk);
      fx_upset(engine, "boot", 0, 0);
    end
  join_none
  fx_setup(NUM_FSP);
  wait (fx_injections > 0);
  fx_check_safe(1, 0, 0, -1, 0, 0, 0, 0, info_fsp);
  fx_hold_snapshot();
  fx_hold = 1;

  // First init under the fault, then clear and train
  fx_hs_under_fault(0);
  fx_recover(0);
endtask

function automatic int fx_pick_other(int avoid);
  int f;
  do f = $urandom_range(NUM_FSP - 1); while (f == avoid);
  return f;
endfunction

// Upset during the gate step of a training job
task automatic fx_train_upset(int engine, ref int active);
  int     f;
  int     transfers;
  int     info_fsp;
  longint start;
  bit     job_running;
  f = fx_pick_other(active);
  apb_write(REG_SP_VALID, 32'(1) << f);
  q_cmd.delete();
  trim_wr_allowed = 1;
  allowed_ops = '1;
  transfers = $urandom_range(80, 1);
  fx_hs_begin(f, $urandom_range(40, 3));
  active = f;
  start  = cycle;
  while (q_cmd.size() < transfers && dfi_init_complete !== 1'b1) @(posedge clk);
  repeat ($urandom_range(12)) @(posedge clk);
  job_running = dfi_init_complete !== 1'b1;
  fx_upset(engine, $sformatf("training set point %0d after %0d commands", f, q_cmd.size()), f, f);
  fx_check_safe(1, f, f, -1, 0, 0, 0, 0, info_fsp);
  if (job_running) begin
    fx_wait_complete("training aborted by the fault");
    fx_check_bus_default($sformatf("after the aborted training of set point %0d", f), f);
    fx_check_recovery(f, "training aborted by the fault");
    fx_hold_snapshot();
    fx_hold = 1;
  end else begin
    fx_hold_snapshot();
    fx_hold = 1;
    fx_hs_under_fault(f);
  end
  trim_wr_allowed = 0;
  fx_recover(f);
endtask

// Upset around a frequency change, before or just after dfi_init_start falls
task automatic fx_handshake_upset(int engine, ref int active);
  int f;
  int old;
  int info_fsp;
  int hold;
  bit before_fall;
  bit completed;
  old = active;
  f   = $urandom_range(NUM_FSP - 1);
  q_cmd.delete();
  trim_wr_allowed = 1;
  allowed_ops = '1;
  before_fall = $urandom_range(1) == 0;
  hold = $urandom_range(40, 4);
  freq_hs = 1;
  drv_dfi_frequency = 5'(f);
  drv_dfi_init_start = 1'b1;
  @(posedge clk);
  drv_dfi_frequency = 5'($urandom);
  if (before_fall) begin
    repeat ($urandom_range(hold - 1)) @(posedge clk);
    fx_upset(engine, $sformatf("handshake %0d to %0d before dfi_init_start falls", old, f), old,
             old);
    fx_check_safe(1, old, old, -1, 0, 0, 0, 0, info_fsp);
    fx_cmd_mark = q_cmd.size();
    fx_rise_offer = 0;
    drv_dfi_init_start = 1'b0;
    fx_wait_complete("handshake under the fault");
  end else begin
    repeat (hold) @(posedge clk);
    drv_dfi_init_start = 1'b0;
    repeat ($urandom_range(40)) @(posedge clk);
    completed = dfi_init_complete === 1'b1;
    fx_upset(engine, $sformatf("handshake %0d to %0d after dfi_init_start fell", old, f), old, f);
    fx_check_safe(1, old, f, -1, 0, 0, 0, 0, info_fsp);
    if (!completed) fx_wait_complete("handshake aborted by the fault");
  end
  active = f;
  if (before_fall || !completed) begin
    fx_check_bus_default($sformatf("after the handshake to set point %0d", f), f);
    fx_check_recovery(f, "handshake with the fault");
    fx_hold_snapshot();
    fx_hold = 1;
  end else begin
    fx_hold_snapshot();
    fx_hold = 1;
    fx_hs_under_fault(f);
  end
  trim_wr_allowed = 0;

  // Retrain the set point that lost its valid bit
  active = info_fsp;
  if (fx_filter_only) begin
    fx_filter_restart(info_fsp);
    return;
  end
  fx_clear();
  fx_train(info_fsp, 0, 32'h0);
  dut.u_lockstep_chk.fault_injected = 1'b0;
endtask

// Upset while gate tracking waits for or uses a controller update window
task automatic fx_window_upset(int engine, int active);
  longint start;
  bit     in_window;
  int     info_fsp;
  apb_write(REG_CTRL, 32'h4);
  foreach (fx_pulse_late[unit]) fx_pulse_late[unit] = $urandom_range(1);
  fx_pulse_on   = 1;
  fx_ctrlupd_on = 1;
  in_window     = $urandom_range(3) != 0;
  start         = cycle;
  while (cycle - start < 100_000) begin
    @(posedge clk);
    if (in_window && (dfi_ctrlupd_req & dfi_ctrlupd_ack) != '0) break;
    if (!in_window && dut.u_lockstep.u_engine_a.eng_dfi_step_pending != '0) break;
  end
  if (cycle - start >= 100_000) begin
    fail($sformatf(
         "no %s within 100000 cycles of gate pulses",
         in_window ? "update window" : "pending gate step"
         ));
  end
  repeat ($urandom_range(3)) @(posedge clk);
  fx_upset(engine, in_window ? "update window" : "gate step pending", active, active);
  fx_check_safe(1, active, active, -1, 0, 0, 0, 0, info_fsp);
  fx_hold_snapshot();
  fx_hold = 1;
  fx_cmd_mark = q_cmd.size();
  repeat (50) @(posedge clk);
  if (dfi_ctrlupd_ack !== '0) fail("dfi_ctrlupd_ack high with the fault latched");
  fx_pulse_on   = 0;
  fx_ctrlupd_on = 0;
  apb_write(REG_CTRL, 32'h0);
  fx_recover(active);
endtask

task automatic fx_report_latency();
  if (fx_injections == 0) fail("no injection made");
  $display("latency max %0d cycles (target %0d)", fx_latency_max, FX_LIMIT);
  if (fx_latency_max > FX_LIMIT) fail("latency above the target");
endtask

task automatic test_fault_engine(int engine);
  int count;
  int active;
  if (!$value$plusargs("INJECTIONS=%d", count)) count = 6;
  fx_boot(NUM_FSP);
  fx_boot_upset(engine);
  active = 0;
  for (int i = 1; i < count; i++) begin
    $display("[%0d] injection phase %0d, active set point %0d", cycle, i, active);
    case ($urandom_range(
        2
    ))
      0: fx_train_upset(engine, active);
      1: fx_handshake_upset(engine, active);
      default: fx_window_upset(engine, active);
    endcase
  end
  fx_report_latency();
endtask

// Filter B alone holds a stopped FIFO_WR open. The state is taken from filter A at a real
// stop between the two beats of a FIFO_WR, and later written into filter B, fifo_open_q and
// its twin both, while filter A has no burst open. The clear is timed by filter A only, so
// it completes at r + 6, holds, and the set point is retrained with no block reset.
`define FX_FILTER_SET(name, value) \
  dut.u_lockstep.u_filter_b.name = type(dut.u_lockstep.u_filter_b.name)'( \
      $bits(dut.u_lockstep.u_filter_b.name)'(value))

task automatic test_fault_filter_b_open();
  int                f;
  int                info_fsp;
  longint            start;
  bit                seen;
  logic [      63:0] open_state[5];
  logic [      31:0] data;
  f = 1;
  fx_boot(NUM_FSP);
  fx_setup(NUM_FSP);
  fx_train(0, 1, 32'h0);

  // Write DQ step of set point 1, stopped by an engine upset after FIFO_WR beat 0
  apb_write(fsp_addr(f, FSP_TRAIN_CFG), {8'h0, 8'(cfg_settle[f]), 5'h0, 3'(cfg_passes[f]), 8'h20});
  q_cmd.delete();
  trim_wr_allowed = 1;
  allowed_ops     = '1;
  fx_hs_begin(f, $urandom_range(20, 3));
  seen  = 0;
  start = cycle;
  while (!seen && cycle - start < 200_000 && dfi_init_complete !== 1'b1) begin
    @(posedge clk);
    seen = cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1 && cmd_req_op === CMD_FIFO_WR &&
        cmd_req_last === 1'b0;
  end
  if (!seen) begin
    fail("stimulus: no FIFO_WR issued by the write DQ step");
    return;
  end
  #1;
  force dram.cmd_req_ready = 1'b0;
  fx_arm("engine A upset between the beats of a FIFO_WR", 0, f, f);
  $assertoff(0, dut.u_lockstep.u_engine_a);
  upset(0, 0, 0);
  fx_check_safe(1, f, f, -1, 0, 0, 0, 0, info_fsp);
  if (dut.u_lockstep.u_filter_a.fifo_open_q !== 1'b1 ||
      dut.u_lockstep.u_filter_a.filt_rec_fin_open !== 1'b1) begin
    fail("stimulus: filter A has no stopped FIFO_WR open after the upset");
    return;
  end
  open_state[0] = 64'(dut.u_lockstep.u_filter_a.fifo_open_q);
  open_state[1] = 64'(dut.u_lockstep.u_filter_a.fifo_ch_q);
  open_state[2] = 64'(dut.u_lockstep.u_filter_a.stop_armed_q);
  open_state[3] = 64'(dut.u_lockstep.u_filter_a.fin_valid_q);
  open_state[4] = 64'(dut.u_lockstep.u_filter_a.finish_twin_q);
  @(negedge clk);
  release dram.cmd_req_ready;
  fx_wait_complete("handshake stopped between the beats of a FIFO_WR");
  trim_wr_allowed = 0;
  fx_cmd_mark = q_cmd.size();
  fx_clear();
  dut.u_lockstep_chk.fault_injected = 1'b0;
  setup_set_point(f);

  // Both finish copies of filter B set while filter A is idle
  repeat (50) @(posedge clk);
  if (dut.u_lockstep.u_filter_a.filt_ls_idle !== 1'b1 ||
      dut.u_lockstep.u_filter_b.filt_ls_idle !== 1'b1) begin
    fail("stimulus: filters not idle before the upset of filter B");
    return;
  end
  @(posedge clk);
  #2;
  fx_arm("filter B open FIFO_WR state in both finish copies", 0, f, f);
  $assertoff(0, dut.u_lockstep.u_engine_b);
  `FX_FILTER_SET(fifo_open_q, open_state[0]);
  `FX_FILTER_SET(fifo_ch_q, open_state[1]);
  `FX_FILTER_SET(stop_armed_q, open_state[2]);
  `FX_FILTER_SET(fin_valid_q, open_state[3]);
  `FX_FILTER_SET(finish_twin_q, open_state[4]);
  fx_filter_last  = 15;
  fx_detect_cycle = cycle;
  fx_state        = 2;
  fx_check_safe(1, f, f, -1, 0, 0, 0, 0, info_fsp);
  repeat (20) @(posedge clk);
  if (dut.u_lockstep.u_filter_b.filt_rec_fin_open !== 1'b1)
    fail("stimulus: filter B does not hold the FIFO_WR open under the fault");
  if (dut.u_lockstep.u_filter_a.filt_ls_idle !== 1'b1)
    fail("stimulus: filter A not idle under the fault");
  fx_hold_snapshot();
  fx_hold     = 1;
  fx_cmd_mark = q_cmd.size();

  // Clear timed by filter A, then the retrain of every channel
  fx_filter_restart(f);
  apb_read(REG_STATUS, data);
  if (data[1] !== 1'b0) fail("fault latched after the retrain");
  if (dut.u_lockstep.u_filter_b.filt_ls_idle !== 1'b1)
    fail("filter B still holds state after the clear and the retrain");
  fx_report_latency();
endtask

`undef FX_FILTER_SET

// ---------------------------------------------------------------------
// SINGLE-BIT FLIPS
// ---------------------------------------------------------------------
task automatic fx_expect_sbe(int field, int low, int high, string what);
  logic [31:0] data;
  int          count;
  apb_read(REG_SBE_COUNT, data);
  count = int'(data[field*8+:8]);
  if (count < low || count > high)
    fail($sformatf(
         "%s: SBE_COUNT 0x%08h, field %0d is %0d, expected %0d to %0d",
         what,
         data,
         field,
         count,
         low,
         high
         ));
  apb_read(REG_IRQ_STATUS, data);
  if (data[5] !== 1'b1) fail($sformatf("%s: IRQ_STATUS 0x%08h without SBE", what, data));
  if (data[0] !== 1'b0) fail($sformatf("%s: IRQ_STATUS 0x%08h with FAULT", what, data));
  if (fault !== 1'b0) fail($sformatf("%s: fault raised", what));
  apb_write(REG_SBE_COUNT, 32'h0);
  apb_write(REG_IRQ_STATUS, 32'h3F);
  apb_expect(REG_SBE_COUNT, 32'h0, 32'hFFFF_FFFF, "SBE_COUNT after its clearing write");
endtask

function automatic int fx_random_slot(bit bus_only);
  int slot;
  do
  slot = $urandom_range(SLOTS - 1);
  while (!slot_defined(
      slot
  ) || (bus_only && !slot_on_bus(
      slot
  )));
  return slot;
endfunction

task automatic test_fault_store_single();
  int          active;
  int          entry;
  int          f;
  int          k;
  int          ch;
  int          slot;
  int          expected;
  logic [31:0] data;
  fx_boot(NUM_FSP);
  fx_setup(NUM_FSP);
  fx_train(0, 1, 32'h0);
  active = 0;

  // MR table, APB read
  entry  = $urandom_range(MRT_ENTRIES - 1);
  fx_flip(FX_STORE_MRT, 0, 0, entry, fx_flip_mask(1));
  repeat (10) @(posedge clk);
  void'(mrw_model_reg_read(int'(REG_MRT_BASE) + 4 * entry, expected));
  apb_expect(16'(REG_MRT_BASE + 4 * entry), 32'(expected), 32'hFFFF_FFFF,
             "MR entry, one bit flipped");
  fx_expect_sbe(3, 1, 1, "MR table read by APB");
  apb_write(16'(REG_MRT_BASE + 4 * entry), 32'(expected));

  // MR table, read by the engine during training
  for (int e = int'(MRT_RDQCAL_LO); e <= int'(MRT_RDQCAL_INV); e++)
    fx_flip(FX_STORE_MRT, 0, 0, e, fx_flip_mask(1));
  fx_train(1, 0, 32'h20);
  active = 1;
  fx_expect_sbe(3, 3, 255, "MR table read by the engine");
  for (int e = int'(MRT_RDQCAL_LO); e <= int'(MRT_RDQCAL_INV); e++)
    apb_write(16'(REG_MRT_BASE + 4 * e), {16'h0, mrt_addr[e], mrt_opcode[e]});

  // Default table, APB read of a row that is not active
  f = 2 + $urandom_range(NUM_FSP - 3);
  k = $urandom_range(NUM_KINDS - 1);
  fx_flip(FX_STORE_DFLT, f, 0, k, fx_flip_mask(1));
  repeat (10) @(posedge clk);
  void'(mrw_model_reg_read(int'(dflt_addr(f, k)), expected));
  apb_expect(dflt_addr(f, k), 32'(expected), 32'hFFFF_FFFF, "default word, one bit flipped");
  fx_expect_sbe(2, 1, 1, "default table read by APB");
  apb_write(dflt_addr(f, k), 32'(expected));

  // Default table, loaded by a training handshake
  f = 2;
  fx_flip(FX_STORE_DFLT, f, 0, int'(KIND_GATE), fx_flip_mask(1));
  fx_flip(FX_STORE_DFLT, f, 0, int'(KIND_RD_DQ), fx_flip_mask(1));
  fx_train(f, 0, 32'h20);
  active = f;
  fx_expect_sbe(2, 1, 255, "default words loaded by a handshake");
  apb_write(dflt_addr(f, int'(KIND_GATE)), {16'h0, dflt[f][KIND_GATE]});
  apb_write(dflt_addr(f, int'(KIND_RD_DQ)), {16'h0, dflt[f][KIND_RD_DQ]});

  // Active bank, one word at a time
  for (int i = 0; i < 3; i++) begin
    logic [21:0] clean;
    ch = $urandom_range(NUM_CH - 1);
    slot = fx_random_slot(0);
    clean = 22'(mrw_model_secded_encode(int'(exp_word[active][ch][slot])));
    snapshot_trims();
    fx_flip(FX_STORE_ACTIVE, active, ch, slot, fx_flip_mask(1));
    repeat (40) begin
      @(posedge clk);
      if (!trims_unchanged()) begin
        fail($sformatf("trim bus changed after a single-bit flip in ch %0d slot %0d", ch, slot));
        break;
      end
    end
    if (dut.u_trim_driver.active_cw_q[ch][fx_active_word(slot)] !== clean)
      fail($sformatf(
           "active ch %0d slot %0d: codeword 0x%06h not corrected in place, clean 0x%06h",
           ch,
           slot,
           dut.u_trim_driver.active_cw_q[ch][fx_active_word(
               slot
           )],
           clean
           ));
    apb_expect(active_addr(ch, slot), {16'h0, exp_word[active][ch][slot]}, 32'hFFFF_FFFF,
               "active word after a single-bit flip");
    fx_expect_sbe(1, 1, 1, $sformatf("active word ch %0d slot %0d", ch, slot));
  end

  // Shadow bank, APB read
  ch   = $urandom_range(NUM_CH - 1);
  slot = fx_random_slot(0);
  fx_flip(FX_STORE_SHADOW, 0, ch, slot, fx_flip_mask(1));
  repeat (10) @(posedge clk);
  apb_expect(shadow_addr(ch, 0, slot), {16'h0, exp_shadow[0][ch][slot]}, 32'hFFFF_FFFF,
             "shadow word, one bit flipped");
  fx_expect_sbe(0, 1, 1, "shadow word read by APB");
  apb_write(shadow_addr(ch, 0, slot), {16'h0, exp_shadow[0][ch][slot]});

  // Shadow bank, bulk load of a trained set point; the closing pass may move gate words only
  ch = $urandom_range(NUM_CH - 1);
  do
    slot = fx_random_slot(0);
  while (slot_kind(
      SLOT_W'(slot)
  ) inside {KIND_GATE, KIND_GATE_OFS, KIND_OSC_BASE, KIND_WR_OFS});
  fx_flip(FX_STORE_SHADOW, 0, ch, slot, fx_flip_mask(1));
  trim_wr_allowed = 1;
  allowed_ops = '1;
  q_cmd.delete();
  dfi_freq_start(0, $urandom_range(30, 3));
  dfi_freq_end();
  trim_wr_allowed = 0;
  for (int c = 0; c < NUM_CH; c++) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!slot_on_bus(s) || slot_kind(SLOT_W'(s)) == KIND_GATE) continue;
      if (bus_word(c, s) !== bus_value(exp_word[0][c][s], s))
        fail($sformatf(
             "restore after a shadow flip: ch %0d slot %0d shows 0x%04h, expected 0x%04h",
             c,
             s,
             bus_word(
                 c, s
             ),
             bus_value(
                 exp_word[0][c][s], s
             )
             ));
    end
  end
  for (int c = 0; c < NUM_CH; c++) begin
    for (int m = 0; m < 2; m++) begin
      int             at;
      cmd_rec_t       rec;
      logic     [7:0] opcode;
      int             vref_slot;
      int             entry_m;
      at = 2 * c + m;
      entry_m = m == 0 ? int'(MRT_CA_VREF) : int'(MRT_WR_VREF);
      vref_slot = m == 0 ? SLOT_CA_VREF : SLOT_WR_VREF;
      opcode = {mrt_opcode[entry_m][7], exp_shadow[0][c][vref_slot][6:0]};
      if (at >= q_cmd.size()) begin
        fail("restore after a shadow flip: restore MRW missing");
        break;
      end
      rec = q_cmd[at];
      if (rec.op != CMD_MRW || rec.ch != 2'(c) || rec.addr != mrt_addr[entry_m] ||
            rec.opcode != opcode)
        fail($sformatf(
             "restore MRW %0d: op %0d ch %0d addr 0x%02h opcode 0x%02h, expected opcode 0x%02h",
             at,
             rec.op,
             rec.ch,
             rec.addr,
             rec.opcode,
             opcode
             ));
    end
  end
  apb_expect(active_addr(ch, slot), {16'h0, exp_word[0][ch][slot]}, 32'hFFFF_FFFF,
             "active word restored from a flipped shadow word");
  fx_expect_sbe(0, 1, 255, "shadow word read by a bulk load");
  if (errors == 0) $display("single-bit flips: no fault, trims and values as expected");
endtask

// ---------------------------------------------------------------------
// DOUBLE-BIT FLIPS
// ---------------------------------------------------------------------

// After the clear the word must read back as the reset value of its kind. A word left
// uncorrectable is reported once, then rewritten so that the rest of the run still checks.
task automatic fx_expect_repaired(logic [15:0] addr, logic [15:0] value, string what);
  logic [31:0] rdata;
  bit          slverr;
  int          waits;
  bit          aborted;
  fault_expected = 1;
  apb_xfer(0, addr, 0, 0, rdata, slverr, waits, aborted);
  if (slverr || rdata !== {16'h0, value}) begin
    fail($sformatf(
         "%s (0x%04h) not repaired: read 0x%08h PSLVERR %0b, expected 0x%04h",
         what,
         addr,
         rdata,
         slverr,
         value
         ));
    if (slverr) begin
      apb_write(REG_CTRL, 32'h0);
      apb_write(addr, {16'h0, value});
      fx_hold = 0;
      fx_clear();
    end
  end
  repeat (4) @(posedge clk);
  fault_expected = 0;
endtask

// Flip two bits, make sure nothing reads the word for a while, then read it by APB
task automatic fx_double_apb(fx_store_e store, int f, int ch, int index, logic [15:0] addr,
                             logic [15:0] clean, int active, string what);
  logic [21:0] mask;
  logic [21:0] bad;
  logic [31:0] rdata;
  bit          slverr;
  int          waits;
  bit          aborted;
  mask = fx_flip_mask(2);
  fx_flip(store, f, ch, index, mask);
  repeat (20) @(posedge clk);
  if (fault !== 1'b0) fail($sformatf("%s: fault before any read of the word", what));
  bad = 22'(mrw_model_secded_encode(int'(clean))) ^ mask;
  fx_arm(what, 1, active, active);
  apb_xfer(0, addr, 0, 0, rdata, slverr, waits, aborted);
  if (!slverr) fail($sformatf("%s: read of 0x%04h without PSLVERR", what, addr));
  if (rdata[15:0] !== fx_cw_data(bad))
    fail($sformatf(
         "%s: read data 0x%04h, uncorrected data 0x%04h", what, rdata[15:0], fx_cw_data(bad)));
endtask

task automatic test_fault_store_double();
  int          active;
  int          entry;
  int          f;
  int          k;
  int          ch;
  int          slot;
  int          info_fsp;
  int          clean;
  logic [31:0] data;
  logic [31:0] scrub_cfg;
  fx_boot(NUM_FSP);
  fx_setup(NUM_FSP);
  fx_train(0, 1, 32'h0);
  fx_train(1, 0, 32'h0);
  fx_train(2, 0, 32'h0);
  active = 2;

  // MR table by APB
  entry  = $urandom_range(MRT_ENTRIES - 1);
  void'(mrw_model_reg_read(int'(REG_MRT_BASE) + 4 * entry, clean));
  fx_double_apb(FX_STORE_MRT, 0, 0, entry, 16'(REG_MRT_BASE + 4 * entry), 16'(clean), active,
                $sformatf("MR entry %0d, APB read", entry));
  fx_check_safe(5, 0, 0, active, 0, entry, 0, 1, info_fsp);
  apb_write(16'(REG_MRT_BASE + 4 * entry), 32'(clean));
  fx_hold_snapshot();
  fx_hold = 1;
  fx_recover(active);

  // Shadow word of a trained set point by APB
  ch   = $urandom_range(NUM_CH - 1);
  slot = fx_random_slot(0);
  fx_double_apb(FX_STORE_SHADOW, 0, ch, slot, shadow_addr(ch, 0, slot), exp_shadow[0][ch][slot],
                active, $sformatf("shadow f 0 ch %0d slot %0d, APB read", ch, slot));
  fx_check_safe(2, 0, 0, active, ch, slot, 1, 1, info_fsp);
  apb_read(REG_SP_VALID, data);
  if (data[active] !== 1'b0) fail($sformatf("SP_VALID 0x%0h keeps the active set point", data));
  fx_hold_snapshot();
  fx_hold = 1;
  fx_clear();
  fx_expect_repaired(shadow_addr(ch, 0, slot), reset_word(slot), "shadow word");
  exp_shadow[0][ch][slot] = reset_word(slot);
  fx_train(active, 0, 32'h0);
  dut.u_lockstep_chk.fault_injected = 1'b0;

  // Shadow word of set point 1 read by its bulk load
  ch = $urandom_range(NUM_CH - 1);
  slot = fx_random_slot(0);
  fx_flip(FX_STORE_SHADOW, 1, ch, slot, fx_flip_mask(2));
  repeat (20) @(posedge clk);
  if (fault !== 1'b0) fail("shadow double flip: fault before the bulk load");
  q_cmd.delete();
  trim_wr_allowed = 1;
  allowed_ops = '1;
  fx_arm($sformatf("shadow f 1 ch %0d slot %0d, bulk load", ch, slot), 1, active, 1);
  fx_hs_begin(1, $urandom_range(30, 3));
  fx_check_safe(2, 1, 1, 1, ch, slot, 1, 1, info_fsp);
  fx_wait_complete("bulk load with an uncorrectable shadow word");
  active = 1;
  fx_check_bus_default("after the bulk load with an uncorrectable shadow word", 1);
  fx_check_recovery(1, "bulk load with an uncorrectable shadow word");
  trim_wr_allowed = 0;
  fx_hold_snapshot();
  fx_hold = 1;
  fx_recover(1);

  // Active word
  ch   = $urandom_range(NUM_CH - 1);
  slot = fx_random_slot(0);
  fx_arm($sformatf("active ch %0d slot %0d", ch, slot), 1, active, active);
  fx_flip(FX_STORE_ACTIVE, active, ch, slot, fx_flip_mask(2));
  fx_check_safe(3, active, active, active, ch, slot, 1, 1, info_fsp);
  fx_hold_snapshot();
  fx_hold = 1;
  fx_recover(active);

  // MR table read by the engine during training of set point 0, which lost its valid bit.
  // The scrubber is stopped first, because its table walk would otherwise find the entry
  // before the engine reads it whenever the job's length puts the walk there.
  apb_read(REG_SCRUB_CFG, scrub_cfg);
  apb_write(REG_SCRUB_CFG, 32'h0);
  repeat (4) @(posedge clk);
  entry = $urandom_range(int'(MRT_RDQCAL_INV), int'(MRT_RDQCAL_LO));
  fx_flip(FX_STORE_MRT, 0, 0, entry, fx_flip_mask(2));
  repeat (20) @(posedge clk);
  if (fault !== 1'b0) fail("MR double flip: fault before the engine read");
  q_cmd.delete();
  trim_wr_allowed = 1;
  allowed_ops = '1;
  fx_arm($sformatf("MR entry %0d, engine read", entry), 1, 0, 0);
  fx_hs_begin(0, $urandom_range(30, 3));
  active = 0;
  fx_check_safe(5, 0, 0, 0, 0, entry, 0, 1, info_fsp);
  fx_wait_complete("training stopped by an uncorrectable MR entry");
  fx_check_bus_default("after the training stopped by an uncorrectable MR entry", 0);
  fx_check_recovery(0, "training stopped by an uncorrectable MR entry");
  trim_wr_allowed = 0;
  apb_write(16'(REG_MRT_BASE + 4 * entry), {16'h0, mrt_addr[entry], mrt_opcode[entry]});
  fx_hold_snapshot();
  fx_hold = 1;
  fx_recover(0);
  apb_write(REG_SCRUB_CFG, scrub_cfg);

  // Default table, locked, APB read of a row that is not active
  apb_write(REG_CTRL, 32'h1);
  f = NUM_FSP - 1;
  k = $urandom_range(NUM_KINDS - 1);
  void'(mrw_model_reg_read(int'(dflt_addr(f, k)), clean));
  fx_double_apb(FX_STORE_DFLT, f, 0, k, dflt_addr(f, k), 16'(clean), active, $sformatf(
                "default f %0d kind %0d, APB read", f, k));
  fx_check_safe(4, f, f, active, 0, k, 0, 1, info_fsp);
  fx_hold_snapshot();
  fx_hold = 1;
  fx_clear();
  fx_expect_repaired(dflt_addr(f, k), KIND_RESET_VALUE[k], "locked default word");
  fx_dflt_bad[f][k] = 1;
  dflt[f][k] = KIND_RESET_VALUE[k];
  fx_train(active, 0, 32'h0);
  dut.u_lockstep_chk.fault_injected = 1'b0;

  // Default table, loaded by the training handshake of set point f
  k = $urandom_range(NUM_KINDS - 1);
  fx_flip(FX_STORE_DFLT, f, 0, k, fx_flip_mask(2));
  repeat (20) @(posedge clk);
  if (fault !== 1'b0) fail("default double flip: fault before the load");
  fx_dflt_bad[f][k] = 1;
  q_cmd.delete();
  trim_wr_allowed = 1;
  allowed_ops = '1;
  fx_arm($sformatf("default f %0d kind %0d, handshake load", f, k), 1, active, f);
  fx_hs_begin(f, $urandom_range(30, 3));
  active = f;
  fx_check_safe(4, f, f, active, 0, k, 0, 1, info_fsp);
  fx_wait_complete("handshake loading an uncorrectable default word");
  fx_check_bus_default("after loading an uncorrectable default word", f);
  fx_check_recovery(f, "handshake loading an uncorrectable default word");
  trim_wr_allowed = 0;
  fx_hold_snapshot();
  fx_hold = 1;
  fx_clear();
  fx_expect_repaired(dflt_addr(f, k), KIND_RESET_VALUE[k], "default word loaded uncorrectable");
  dflt[f][k] = KIND_RESET_VALUE[k];
  fx_train(f, 0, 32'h0);
  dut.u_lockstep_chk.fault_injected = 1'b0;
  fx_report_latency();
endtask

// Each family of tests runs in a process of its own, so that the simulator used for line
// coverage, which inlines every task, writes each family as a separate function.
string fx_test;
event  fx_test_go;
event  fx_test_done;

initial begin
  forever begin
    @(fx_test_go);
    // One call site per test task, because the task is inlined at every call
    case (fx_test)
      "fault_engine_a", "fault_engine_b", "fault_filter_a", "fault_filter_b": begin
        if (fx_test inside {"fault_filter_a", "fault_filter_b"}) begin
          fx_filter_only = 1;
          if (!$value$plusargs("FILTER_FIRST=%d", fx_filter_base))
            fx_filter_base = $urandom_range(FX_FILTER_VARS - 1);
          if (!$value$plusargs("FILTER_SPAN=%d", fx_filter_span)) fx_filter_span = FX_FILTER_VARS;
          fx_filter_next = 0;
        end
        test_fault_engine(fx_test inside {"fault_engine_b", "fault_filter_b"});
      end
      "fault_filter_b_open": test_fault_filter_b_open();
      "fault_store_single": test_fault_store_single();
      "fault_store_double": test_fault_store_double();
      default: fail($sformatf("unknown fault test %s", fx_test));
    endcase
    ->fx_test_done;
  end
end

task automatic fault_tests(input string name, output bit ran);
  ran = name inside {"fault_engine_a", "fault_engine_b", "fault_filter_a", "fault_filter_b",
                       "fault_filter_b_open", "fault_store_single", "fault_store_double"};
  fx_running = ran;
  if (ran) begin
    fx_test = name;
    ->fx_test_go;
    @(fx_test_done);
  end
endtask
