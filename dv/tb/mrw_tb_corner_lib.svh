// ---------------------------------------------------------------------
// CORNER TEST TASKS
// ---------------------------------------------------------------------
localparam longint CORNER_SAFE_BOUND = 64;  // cycles from a cause to defaults on the trim bus
localparam longint CORNER_HS_BOUND = 60000;  // cycles from the fall of dfi_init_start to complete

longint corner_fault_cycle;  // first edge with fault high, -1 while low
longint corner_complete_cycle;  // last rise of dfi_init_complete

always @(posedge clk) begin
  if (fault === 1'b1 && corner_fault_cycle < 0) corner_fault_cycle <= cycle;
  if (fault !== 1'b1) corner_fault_cycle <= -1;
  if (dfi_init_complete === 1'b1 && !prev_complete) corner_complete_cycle <= cycle;
end

initial begin
  corner_fault_cycle    = -1;
  corner_complete_cycle = -1;
end

// The safe-state load may move trims under a probe in flight, which the device model
// otherwise reports, so its snapshots follow the bus while an expected fault is latched.
bit corner_running;

always @(negedge clk) begin
  if (corner_running && fault_expected && fault === 1'b1) dram.follow_trims();
end

// Active-bank word of a slot: lane 0 keeps slots 0 to 24, later lanes 21 words each
function automatic int corner_word(int slot);
  int lane;
  lane = slot / SLOTS_PER_LANE;
  if (lane == 0) return slot;
  return 25 + LANE_WORDS * (lane - 1) + slot % SLOTS_PER_LANE;
endfunction

function automatic int corner_random_slot(bit on_bus);
  int slot;
  do
  slot = $urandom_range(SLOTS - 1);
  while (!slot_defined(
      slot
  ) || (on_bus && !slot_on_bus(
      slot
  )));
  return slot;
endfunction

function automatic void corner_default_words_body(int f, int bad_kind,
                                                  output logic [15:0] words[NUM_CH][SLOTS]);
  for (int ch = 0; ch < NUM_CH; ch++) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      int kind;
      if (!slot_defined(slot)) begin
        words[ch][slot] = 16'h0000;
        continue;
      end
      kind = int'(slot_kind(SLOT_W'(slot)));
      words[ch][slot] = (kind == bad_kind) ? KIND_RESET_VALUE[kind] : dflt[f][kind];
    end
  end
endfunction

function automatic bit corner_bus_matches(logic [15:0] words[NUM_CH][SLOTS]);
  for (int ch = 0; ch < NUM_CH; ch++)
  for (int slot = 0; slot < SLOTS; slot++) begin
    if (slot_on_bus(slot) && bus_word(ch, slot) !== bus_value(words[ch][slot], slot)) return 0;
  end
  return 1;
endfunction

function automatic logic [15:0] corner_split(int linear);
  return {8'(linear / T), 8'(linear % T)};
endfunction

function automatic int corner_linear(logic [15:0] word);
  return int'(word[15:8]) * T + int'(word[7:0]);
endfunction

// ---------------------------------------------------------------------
// INJECTION
// ---------------------------------------------------------------------

// One flop of one engine flipped, called just after a rising edge
task automatic corner_upset(bit engine_b, output longint at);
  fault_expected = 1;
  dut.u_lockstep_chk.fault_injected = 1'b1;
  if (engine_b)
    dut.u_lockstep.u_engine_b.u_eye.u_units.best_len_q[0][0] = ~dut.u_lockstep.u_engine_b.u_eye.u_units.best_len_q[0][0];
  else
    dut.u_lockstep.u_engine_a.u_eye.u_units.best_len_q[0][0] = ~dut.u_lockstep.u_engine_a.u_eye.u_units.best_len_q[0][0];
  at = cycle;
  $display("[%0d] upset in engine %s", cycle, engine_b ? "B" : "A");
endtask

// Double flips in the stores
function automatic int corner_two_bit_mask();
  int first;
  int second;
  first = $urandom_range(21);
  do second = $urandom_range(21); while (second == first);
  return (1 << first) | (1 << second);
endfunction

task automatic corner_flip_active(int ch, int slot, int mask);
  fault_expected = 1;
  dut.u_trim_driver.active_cw_q[ch][corner_word(slot)] =
      dut.u_trim_driver.active_cw_q[ch][corner_word(slot)] ^ TRIM_CW_W'(mask);
endtask

task automatic corner_flip_default(int f, int kind, int mask);
  fault_expected = 1;
  dut.u_apb_regs.u_cfg_tables.dflt_cw_q[f][kind] =
    dut.u_apb_regs.u_cfg_tables.dflt_cw_q[f][kind] ^ TRIM_CW_W'(mask);
endtask

task automatic corner_flip_shadow(int f, int ch, int slot, int mask);
  logic [TRIM_CW_W-1:0] word;
  fault_expected = 1;
  shadow_read(ch, f * SLOTS + slot, word);
  shadow_write(ch, f * SLOTS + slot, word ^ TRIM_CW_W'(mask));
endtask

// ---------------------------------------------------------------------
// SINGLE-BIT FLIPS ON WATCHED ACTIVE WORDS
// ---------------------------------------------------------------------
// After every edge each watched word that reads clean gets one bit flipped, so every
// write or load that lands on it meets a pending correction in its landing cycle.
bit          corner_sbe_on;
int          corner_sbe_ch                                                            [$];
int          corner_sbe_slot                                                          [$];
logic [15:0] corner_sbe_prev                                                          [$];
bit          corner_sbe_dirty                                                         [$];
int          corner_sbe_count;
int          corner_sbe_landed;  // value changes that landed on a word holding a flip

task automatic corner_sbe_watch(int ch, int slot);
  int data;
  void'(mrw_model_secded_decode(
      int'(dut.u_trim_driver.active_cw_q[ch][corner_word(slot)]), data
  ));
  corner_sbe_ch.push_back(ch);
  corner_sbe_slot.push_back(slot);
  corner_sbe_prev.push_back(16'(data));
  corner_sbe_dirty.push_back(0);
endtask

task automatic corner_sbe_clear();
  corner_sbe_on = 0;
  corner_sbe_ch.delete();
  corner_sbe_slot.delete();
  corner_sbe_prev.delete();
  corner_sbe_dirty.delete();
endtask

always @(posedge clk) begin
  if (corner_sbe_on) begin
    #1;
    foreach (corner_sbe_ch[i]) begin
      int          data;
      int          status;
      logic [21:0] cw;
      cw     = dut.u_trim_driver.active_cw_q[corner_sbe_ch[i]][corner_word(corner_sbe_slot[i])];
      status = mrw_model_secded_decode(int'(cw), data);
      if (status == 2)
        fail($sformatf(
             "watched active word ch %0d slot %0d uncorrectable",
             corner_sbe_ch[i],
             corner_sbe_slot[i]
             ));
      if (16'(data) != corner_sbe_prev[i] && corner_sbe_dirty[i]) corner_sbe_landed++;
      corner_sbe_prev[i]  = 16'(data);
      corner_sbe_dirty[i] = 1;
      if (status == 0) begin
        dut.u_trim_driver.active_cw_q[corner_sbe_ch[i]][corner_word(corner_sbe_slot[i])] = cw ^
            22'(1 << $urandom_range(21));
        corner_sbe_count++;
      end
    end
  end
end

initial begin
  corner_sbe_on     = 0;
  corner_sbe_count  = 0;
  corner_sbe_landed = 0;
end

// ---------------------------------------------------------------------
// SAFE-STATE CHECKS
// ---------------------------------------------------------------------

// Fault and the defaults on the trim bus within the bound from the cause
task automatic corner_expect_safe_body(string what, longint from,
                                       logic [15:0] words[NUM_CH][SLOTS]);
  bit at_defaults;
  at_defaults = 0;
  while (cycle - from <= CORNER_SAFE_BOUND) begin
    if (fault === 1'b1 && corner_bus_matches(words)) begin
      at_defaults = 1;
      break;
    end
    @(posedge clk);
  end
  if (fault !== 1'b1)
    fail($sformatf("%s: no fault %0d cycles after the cause", what, cycle - from));
  else if (!at_defaults)
    check_trim_bus_words($sformatf("%s: %0d cycles after the cause", what, cycle - from), words);
  else
    $display(
        "[%0d] %s: fault and defaults %0d cycles after the cause", cycle, what, cycle - from
    );
endtask

// Fault registers; a negative set point, ch or index is not compared
task automatic corner_expect_info_body(string what, int cause, int f, int ch, int index);
  logic [31:0] info;
  logic [31:0] status;
  logic [31:0] irq_status;
  apb_read(REG_FAULT_INFO, info);
  check_eq($sformatf("%s: FAULT_INFO cause", what), longint'(info[2:0]), longint'(cause));
  if (f >= 0)
    check_eq($sformatf("%s: FAULT_INFO set point", what), longint'(info[6:4]), longint'(f));
  if (ch >= 0)
    check_eq($sformatf("%s: FAULT_INFO channel", what), longint'(info[9:8]), longint'(ch));
  if (index >= 0)
    check_eq($sformatf("%s: FAULT_INFO index", what), longint'(info[22:16]), longint'(index));
  apb_read(REG_STATUS, status);
  check_eq($sformatf("%s: STATUS.FAULT", what), longint'(status[1]), 1);
  apb_read(REG_IRQ_STATUS, irq_status);
  check_eq($sformatf("%s: IRQ_STATUS.FAULT", what), longint'(irq_status[0]), 1);
  @(posedge clk);
  check_eq($sformatf("%s: fault output", what), longint'(fault), 1);
  check_eq($sformatf("%s: irq output", what), longint'(irq), 1);
endtask



task automatic corner_hold_body(string what, logic [15:0] words[NUM_CH][SLOTS], int cycles);
  repeat (cycles) begin
    @(posedge clk);
    if (!corner_bus_matches(words)) begin
      check_trim_bus_words($sformatf("%s: trim bus moved", what), words);
      break;
    end
  end
endtask

task automatic corner_clear_fault_body();
  logic [31:0] status;
  apb_write(REG_COMMAND, 32'h1);
  repeat (3) @(posedge clk);
  check_eq("fault output after FAULT_CLEAR", longint'(fault), 0);
  apb_read(REG_STATUS, status);
  check_eq("STATUS.FAULT after FAULT_CLEAR", longint'(status[1]), 0);
  fault_expected = 0;
  apb_write(REG_IRQ_STATUS, 32'h3F);
endtask

// No training write after the fault rose, beyond one cycle of the engines' own pipeline
function automatic void corner_no_write_after(string what, longint at);
  foreach (q_wr[i])
  if (q_wr[i].cycle > at + 1)
    fail($sformatf("%s: training write at %0d, fault at %0d", what, q_wr[i].cycle, at));
endfunction

// ---------------------------------------------------------------------
// HANDSHAKES
// ---------------------------------------------------------------------

// Frequency change up to the fall of dfi_init_start; trims may move only by a safe-state
// entry during the hold
task automatic corner_hs_start(int f, int hold, bit check_trims);
  bit fault_before;
  fault_before = (fault === 1'b1);
  if (dfi_init_complete !== 1'b1) fail("frequency change started without dfi_init_complete");
  snapshot_trims();
  freq_hs            = 1;
  drv_dfi_frequency  = 5'(f);
  drv_dfi_init_start = 1'b1;
  @(posedge clk);
  drv_dfi_frequency = 5'($urandom);
  @(posedge clk);
  if (dfi_init_complete !== 1'b0) fail("dfi_init_complete not dropped in the cycle after start");
  repeat (hold) begin
    @(posedge clk);
    if (cmd_req_valid !== 1'b0) fail("command offered before dfi_init_start fell");
    if (check_trims && (fault_before || fault !== 1'b1) && !trims_unchanged())
      fail("trim bus changed before dfi_init_start fell");
  end
  drv_dfi_init_start = 1'b0;
endtask

task automatic corner_hs_end(string what);
  longint start;
  start = cycle;
  while (dfi_init_complete !== 1'b1 && cycle - start < CORNER_HS_BOUND) @(posedge clk);
  if (dfi_init_complete !== 1'b1)
    fail($sformatf("%s: handshake not complete after %0d cycles", what, CORNER_HS_BOUND));
  @(posedge clk);
  freq_hs = 0;
endtask

// Training handshake of set point f against the model, irq_extra naming IRQ_STATUS bits
// expected besides TRAIN_DONE and TRAIN_ERR
task automatic corner_train_body(int f, bit first, logic [31:0] irq_extra);
  logic [31:0] status;
  logic [31:0] irq_status;
  logic [31:0] expected_irq;
  q_wr.delete();
  q_cmd.delete();
  q_gate.delete();
  trim_wr_allowed = 1;
  allowed_ops     = (16'(1) << CMD_MRW) | (16'(1) << CMD_GATE_PROBE);
  exp_step_err[f] = 0;
  load_default_words(f);
  sb_done = 0;
  fork
    sb_train(f);
  join_none
  if (first) begin
    drv_dfi_frequency  = 5'(f);
    drv_dfi_init_start = 1'b1;
    repeat (SWEEP_CYCLES + $urandom_range(20, 2)) @(posedge clk);
    drv_dfi_init_start = 1'b0;
  end else begin
    dfi_freq_start(f, $urandom_range(40, 3));
  end
  corner_hs_end($sformatf("training of set point %0d", f));
  repeat (4) @(posedge clk);
  $display("[%0d] set point %0d: training handshake complete", cycle, f);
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
  apb_expect(REG_SP_VALID, 32'(1) << f, 32'(1) << f, "SP_VALID after training");
  apb_expect(REG_TRAIN_STATUS, (32'(f) << 12) | ((exp_step_err[f] != 0) ? 32'h4 : 32'h0),
             32'h0000_77FF, "TRAIN_STATUS");
  apb_read(REG_STATUS, status);
  check_eq("STATUS after training", longint'(status[11:0] & 12'hF0F), longint'({
           1'b1, 3'(f), 4'b0000, 4'b0001}));
  expected_irq = 32'h2 | irq_extra | ((exp_step_err[f] != 0) ? 32'h4 : 32'h0);
  apb_read(REG_IRQ_STATUS, irq_status);
  check_eq("IRQ_STATUS after training", longint'(irq_status), longint'(expected_irq));
  apb_write(REG_IRQ_STATUS, 32'h3F);
endtask

// ---------------------------------------------------------------------
// GATE TRACKING
// ---------------------------------------------------------------------
// Driven one time unit after the falling edge, so that a value a task sets at that edge is
// taken in the same cycle.
bit                   corner_drive_on;
logic [NUM_LANES-1:0] corner_gate_early;
logic [NUM_LANES-1:0] corner_gate_late;
logic [   NUM_CH-1:0] corner_ctrlupd_req;

always @(negedge clk) begin
  if (corner_drive_on) begin
    #1;
    phy_gate_early  = corner_gate_early;
    phy_gate_late   = corner_gate_late;
    dfi_ctrlupd_req = corner_ctrlupd_req;
  end
end

initial begin
  corner_drive_on    = 0;
  corner_gate_early  = '0;
  corner_gate_late   = '0;
  corner_ctrlupd_req = '0;
end

// Gate-monitor pulses on one lane until its channel has a step pending
task automatic corner_gate_pending(int ch, int lane, bit late, output bit ok);
  int unit;
  int pulses;
  unit            = ch * L + lane;
  pulses          = 0;
  ok              = 0;
  corner_drive_on = 1;
  while (pulses < 20000) begin
    @(negedge clk);
    if (dut.eng_dfi_step_pending[ch] === 1'b1) begin
      ok = 1;
      break;
    end
    corner_gate_late[unit]  = late;
    corner_gate_early[unit] = !late;
    @(negedge clk);
    corner_gate_late[unit]  = 1'b0;
    corner_gate_early[unit] = 1'b0;
    pulses++;
  end
  @(posedge clk);
  if (!ok)
    fail($sformatf("ch %0d lane %0d: no gate step pending after %0d pulses", ch, lane, pulses));
  else
    $display(
        "[%0d] ch %0d lane %0d: gate step pending after %0d %s pulses",
        cycle,
        ch,
        lane,
        pulses,
        late ? "late" : "early"
    );
endtask

// Update window on one channel until a gate delta is issued into it
task automatic corner_window_delta(int ch, output trim_delta_t delta, output longint at,
                                   output bit ok);
  longint start;
  ok    = 0;
  start = cycle;
  corner_drive_on = 1;
  @(negedge clk);
  corner_ctrlupd_req[ch] = 1'b1;
  while (cycle - start < 4000) begin
    @(posedge clk);
    if (dut.eng_drv_delta.valid === 1'b1 && int'(dut.eng_drv_delta.ch) == ch) begin
      delta = dut.eng_drv_delta;
      at    = cycle;
      ok    = 1;
      break;
    end
  end
  if (!ok) fail($sformatf("ch %0d: no delta issued in the update window", ch));
endtask

// The controller keeps its request until the acknowledge falls, then drops it
task automatic corner_window_close(int ch);
  longint start;
  start = cycle;
  while (dfi_ctrlupd_ack[ch] === 1'b1 && cycle - start < 5000) @(posedge clk);
  @(negedge clk);
  corner_ctrlupd_req[ch] = 1'b0;
  @(posedge clk);
endtask

// Gate word after a signed step of taps
function automatic logic [15:0] corner_gate_moved(logic [15:0] word, logic [3:0] step);
  return corner_split(corner_linear(word) + int'($signed(step)));
endfunction

// ---------------------------------------------------------------------
// CALL SERVER
// ---------------------------------------------------------------------
// The simulator used for line coverage inlines every task at every call site, so the large
// checks run in one server process and the tests only post requests to it.
typedef enum int {
  CORNER_REQ_TRAIN,
  CORNER_REQ_SAFE,
  CORNER_REQ_INFO,
  CORNER_REQ_BUS,
  CORNER_REQ_CLEAR,
  CORNER_REQ_VALID,
  CORNER_REQ_BOOT,
  CORNER_REQ_DEFAULTS,
  CORNER_REQ_HOLD,
  CORNER_REQ_MIRROR
} corner_req_e;

corner_req_e        corner_req;
string              corner_arg_what;
int                 corner_arg_int   [     4];
longint             corner_arg_cycle;
logic        [31:0] corner_arg_word  [     2];
logic        [15:0] corner_arg_words [NUM_CH] [SLOTS];
event               corner_go;
event               corner_done;

initial begin
  forever begin
    @(corner_go);
    case (corner_req)
      CORNER_REQ_TRAIN:
      corner_train_body(corner_arg_int[0], 1'(corner_arg_int[1]), corner_arg_word[0]);
      CORNER_REQ_SAFE:
      corner_expect_safe_body(corner_arg_what, corner_arg_cycle, corner_arg_words);
      CORNER_REQ_INFO:
      corner_expect_info_body(corner_arg_what, corner_arg_int[0], corner_arg_int[1],
                              corner_arg_int[2], corner_arg_int[3]);
      CORNER_REQ_BUS: check_trim_bus_words(corner_arg_what, corner_arg_words);
      CORNER_REQ_CLEAR: corner_clear_fault_body();
      CORNER_REQ_VALID:
      apb_expect(REG_SP_VALID, corner_arg_word[0], corner_arg_word[1], $sformatf(
                 "%s: SP_VALID", corner_arg_what));
      CORNER_REQ_BOOT: boot_and_setup(corner_arg_int[0]);
      CORNER_REQ_DEFAULTS:
      corner_default_words_body(corner_arg_int[0], corner_arg_int[1], corner_arg_words);
      CORNER_REQ_HOLD: corner_hold_body(corner_arg_what, corner_arg_words, corner_arg_int[0]);
      CORNER_REQ_MIRROR: corner_mirror_compare_body(corner_arg_what, corner_arg_int[0]);
      default: fail("unknown corner request");
    endcase
    ->corner_done;
  end
end

// Callers post from just after a rising edge, as the APB tasks expect
task automatic corner_call(corner_req_e req);
  corner_req = req;
  ->corner_go;
  @(corner_done);
endtask

task automatic corner_train(int f, bit first, logic [31:0] irq_extra);
  corner_arg_int[0]  = f;
  corner_arg_int[1]  = int'(first);
  corner_arg_word[0] = irq_extra;
  corner_call(CORNER_REQ_TRAIN);
endtask

task automatic corner_expect_safe(string what, longint from, logic [15:0] words[NUM_CH][SLOTS]);
  corner_arg_what  = what;
  corner_arg_cycle = from;
  corner_arg_words = words;
  corner_call(CORNER_REQ_SAFE);
endtask

task automatic corner_expect_info(string what, int cause, int f, int ch, int index);
  corner_arg_what = what;
  corner_arg_int  = '{cause, f, ch, index};
  corner_call(CORNER_REQ_INFO);
endtask

task automatic corner_check_bus(string what, logic [15:0] words[NUM_CH][SLOTS]);
  corner_arg_what  = what;
  corner_arg_words = words;
  corner_call(CORNER_REQ_BUS);
endtask

task automatic corner_clear_fault();
  corner_call(CORNER_REQ_CLEAR);
endtask

task automatic corner_expect_sp_valid(string what, logic [31:0] expected, logic [31:0] mask);
  corner_arg_what    = what;
  corner_arg_word[0] = expected;
  corner_arg_word[1] = mask;
  corner_call(CORNER_REQ_VALID);
endtask

task automatic corner_boot(int sets);
  corner_arg_int[0] = sets;
  corner_call(CORNER_REQ_BOOT);
endtask

// Default words of set point f with the reset value for one kind (none when bad_kind < 0)
task automatic corner_default_words(int f, int bad_kind,
                                    output logic [15:0] words[NUM_CH][SLOTS]);
  corner_arg_int[0] = f;
  corner_arg_int[1] = bad_kind;
  corner_call(CORNER_REQ_DEFAULTS);
  words = corner_arg_words;
endtask

// Trim bus held at the given words for a number of cycles
task automatic corner_hold(string what, logic [15:0] words[NUM_CH][SLOTS], int cycles);
  corner_arg_what   = what;
  corner_arg_words  = words;
  corner_arg_int[0] = cycles;
  corner_call(CORNER_REQ_HOLD);
endtask

// Active and shadow words of set point f equal to each other and to the expected words
task automatic corner_mirror_compare(string what, int f);
  corner_arg_what   = what;
  corner_arg_int[0] = f;
  corner_call(CORNER_REQ_MIRROR);
endtask
