// ---------------------------------------------------------------------
// REG_ACCESS
// ---------------------------------------------------------------------
function automatic void add_addr(ref logic [15:0] list[$], input int addr);
  list.push_back(16'(addr));
endfunction

// Every mapped address of the build and a sample of holes around them
task automatic build_addr_list(ref logic [15:0] list[$]);
  for (int addr = 0; addr < 'h40; addr += 4) add_addr(list, addr);
  for (int f = 0; f <= NUM_FSP && f < MAX_FSP; f++)
    for (int offset = 0; offset < 'h20; offset += 4) add_addr(list, 'h40 + 'h20 * f + offset);
  add_addr(list, 'h1FC);
  for (int entry = 0; entry < 34; entry++) add_addr(list, 'h200 + 4 * entry);
  add_addr(list, 'h2FC);
  for (int f = 0; f <= NUM_FSP && f < MAX_FSP; f++)
    for (int kind = 0; kind < 16; kind++) add_addr(list, 'h300 + 'h40 * f + 4 * kind);
  for (int ch = 0; ch <= NUM_CH && ch < MAX_CH; ch++)
    for (int slot = 0; slot < 128; slot++) begin
      if (ch < NUM_CH || slot % 7 == 0) add_addr(list, 'h1000 + 'h200 * ch + 4 * slot);
    end
  for (int ch = 0; ch <= NUM_CH && ch < MAX_CH; ch++)
    for (int f = 0; f <= NUM_FSP && f < MAX_FSP; f++)
      for (int slot = 0; slot < 128; slot++) begin
        if ((ch < NUM_CH && f < NUM_FSP) || slot % 9 == 0)
          add_addr(list, 'h4000 + 'h1000 * ch + 'h200 * f + 4 * slot);
      end
  for (int i = 0; i < 64; i++) add_addr(list, {$urandom} & 32'hFFFC);
endtask

task automatic test_reg_access();
  logic [15:0] list    [$];
  bit          aborted;
  int          access;
  reset_dut($urandom_range(6, 3));
  wait_init_done();
  mrw_model_reg_reset();
  build_addr_list(list);
  list.shuffle();
  $display("reg_access: %0d addresses", list.size());

  // Reset values first, before any write changes them
  foreach (list[i]) apb_model(0, list[i], 0, 0, aborted);

  foreach (list[i]) begin
    logic [15:0] addr;
    logic [31:0] pattern;
    addr   = list[i];
    access = mrw_model_reg_access(int'(addr));
    for (int k = 0; k < 3; k++) begin
      case (k)
        0: pattern = $urandom;
        1: pattern = 32'hFFFF_FFFF;
        default: pattern = 32'h0000_0000;
      endcase
      // LOCK stays clear until the end of the test
      if (addr == REG_CTRL) begin
        pattern[0] = 1'b0;
        if (pattern[1]) ctrl_track_en = 1;
      end
      apb_model(1, addr, pattern, 4'hF, aborted);
      if (addr == REG_CTRL && !pattern[1]) ctrl_track_en = 0;
      apb_model(0, addr, 0, 0, aborted);
    end

    // Partial strobes
    apb_model(1, addr, $urandom, 4'($urandom_range(14)), aborted);
    apb_model(0, addr, 0, 0, aborted);

    // Misaligned addresses next to it
    apb_model(0, addr + 16'($urandom_range(3, 1)), 0, 0, aborted);
    apb_model(1, addr + 16'($urandom_range(3, 1)), $urandom, 4'hF, aborted);
    apb_model(0, addr, 0, 0, aborted);
  end

  // Every PASSES value of one set point
  for (int passes = 0; passes < 8; passes++) begin
    logic [15:0] addr;
    addr = fsp_addr($urandom_range(NUM_FSP - 1), FSP_TRAIN_CFG);
    apb_model(1, addr, {8'h0, 8'($urandom), 5'($urandom), 3'(passes), 8'($urandom)}, 4'hF, aborted);
    apb_model(0, addr, 0, 0, aborted);
  end

  // Lock the default table
  apb_model(1, REG_CTRL, 32'h1, 4'hF, aborted);
  apb_model(0, REG_CTRL, 0, 0, aborted);
  apb_model(1, REG_CTRL, 32'h0, 4'hF, aborted);
  apb_model(0, REG_CTRL, 0, 0, aborted);
  apb_expect(REG_CTRL, 32'h1, 32'h1, "CTRL.LOCK after writing 0");
  for (int f = 0; f < NUM_FSP; f++)
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      apb_model(1, dflt_addr(f, kind), $urandom, 4'hF, aborted);
      apb_model(0, dflt_addr(f, kind), 0, 0, aborted);
    end
endtask

// ---------------------------------------------------------------------
// GATE_TRAIN AND BOOT_RANDOM
// ---------------------------------------------------------------------
task automatic test_gate_train();
  boot_and_setup(1);
  train_and_check(0, 1);
endtask

// ---------------------------------------------------------------------
// FREQ_CHANGE
// ---------------------------------------------------------------------

// A shadow write to the set point under training is refused
task automatic shadow_write_refused(int f);
  logic [31:0] rdata;
  bit          slverr;
  int          waits;
  bit          aborted;
  int          ch;
  int          slot;
  repeat ($urandom_range(400, 50)) @(posedge clk);
  if (dfi_init_complete !== 1'b0) return;
  ch = $urandom_range(NUM_CH - 1);
  do slot = $urandom_range(SLOTS - 1); while (!slot_defined(slot));
  apb_xfer(1, shadow_addr(ch, f, slot), $urandom, 4'hF, rdata, slverr, waits, aborted);
  if (dfi_init_complete !== 1'b0) begin
    $display("shadow write during the handshake not checked: the handshake ended first");
    return;
  end
  if (!slverr) fail($sformatf("shadow write to set point %0d during its handshake: no PSLVERR", f));
  else $display("shadow write to set point %0d during its handshake refused", f);
endtask

task automatic restore_and_check(int f);
  int              settle_seen;
  int              extra;
  bit              closing;
  cmd_rec_t        cmd;
  logic     [31:0] irq_status;
  logic     [31:0] status;
  allowed_ops     = (16'(1) << CMD_MRW) | (16'(1) << CMD_GATE_PROBE);
  trim_wr_allowed = 1;
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
  dfi_freq_start(f, $urandom_range(60, 5));
  dfi_freq_end();
  trim_wr_allowed = 0;
  allowed_ops     = '0;

  // Restore MRWs of every channel
  if (q_cmd.size() < 2 * NUM_CH)
    fail($sformatf("restore: %0d commands, expected %0d MRWs", q_cmd.size(), 2 * NUM_CH));
  for (int ch = 0; ch < NUM_CH && q_cmd.size() > 0; ch++) begin
    for (int k = 0; k < 2 && q_cmd.size() > 0; k++) begin
      int entry;
      int slot;
      logic [7:0] opcode;
      entry  = (k == 0) ? int'(MRT_CA_VREF) : int'(MRT_WR_VREF);
      slot   = (k == 0) ? SLOT_CA_VREF : SLOT_WR_VREF;
      opcode = {mrt_opcode[entry][7], exp_shadow[f][ch][slot][6:0]};
      cmd    = q_cmd.pop_front();
      if (cmd.op != CMD_MRW || cmd.ch != 2'(ch) || cmd.addr != mrt_addr[entry] ||
          cmd.opcode != opcode)
        fail($sformatf(
             "restore MRW %0d of ch %0d: op %0d ch %0d addr 0x%02h opcode 0x%02h, expected addr 0x%02h opcode 0x%02h",
             k,
             ch,
             cmd.op,
             cmd.ch,
             cmd.addr,
             cmd.opcode,
             mrt_addr[entry],
             opcode
             ));
      settle_seen = int'(complete_rise_cycle - cmd.cycle);
    end
  end
  extra   = q_cmd.size();
  closing = (extra > 0) || (q_wr.size() > 0);
  if (closing) begin
    $display("restore: closing pass seen, %0d commands and %0d trim writes after the MRWs", extra,
             q_wr.size());
    foreach (q_cmd[i])
    if (q_cmd[i].op != CMD_GATE_PROBE) fail($sformatf("restore: unexpected op %0d", q_cmd[i].op));
    foreach (q_wr[i])
    if (slot_kind(q_wr[i].wr.slot) != KIND_GATE)
      fail("restore: trim write of a kind other than GATE");
  end else if (settle_seen < cfg_settle[f]) begin
    fail($sformatf(
         "restore: handshake completed %0d cycles after the last MRW, SETTLE %0d",
         settle_seen,
         cfg_settle[f]
         ));
  end

  // Trim bus back at the trained words, or inside the windows after a closing pass
  if (!closing) begin
    check_trim_bus_words($sformatf("after restoring set point %0d", f), exp_word[f]);
  end else begin
    for (int ch = 0; ch < NUM_CH; ch++)
    for (int lane = 0; lane < L; lane++) begin
      int unit;
      int lin;
      logic [15:0] word;
      unit = ch * L + lane;
      word = gate_word(ch, lane);
      lin = int'(word[15:8]) * T + int'(word[7:0]);
      exp_word[f][ch][lane*SLOTS_PER_LANE+SLOT_GATE] = gate_word(ch, lane);
      if (!win_none[unit] && (lin < win_lo[unit] || lin > win_hi[unit]))
        fail($sformatf(
             "restore closing pass: ch %0d lane %0d gate %0d outside window [%0d, %0d]",
             ch,
             lane,
             lin,
             win_lo[unit],
             win_hi[unit]
             ));
    end
    check_trim_bus_words($sformatf("after restoring set point %0d", f), exp_word[f]);
  end
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();

  apb_read(REG_STATUS, status);
  status = status & 32'h0000_0F0F;
  check_eq("STATUS after restore", longint'(status), longint'({20'h0, 1'b1, 3'(f), 4'b0000, 4'b0001
           }));
  apb_read(REG_IRQ_STATUS, irq_status);
  check_eq("IRQ_STATUS after restore, TRAIN_DONE ignored", longint'(irq_status) & 64'hFFFF_FFFD, 0);
  if (!closing) begin
    for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slot_defined(slot)) continue;
      apb_expect(active_addr(ch, slot), {16'h0, exp_word[f][ch][slot]}, 32'hFFFF_FFFF, $sformatf(
                 "active ch %0d slot %0d after restore", ch, slot));
    end
  end
  apb_write(REG_IRQ_STATUS, 32'h3F);
endtask

task automatic bad_index_and_check(int active);
  int          f_bad;
  logic [31:0] status;
  logic [31:0] irq_status;
  f_bad           = $urandom_range(31, NUM_FSP);
  allowed_ops     = '0;
  trim_wr_allowed = 0;
  q_cmd.delete();
  dfi_freq_start(f_bad, $urandom_range(30, 3));
  while (dfi_init_complete !== 1'b1) begin
    @(posedge clk);
    if (!trims_unchanged())
      fail($sformatf("trim bus changed during the handshake to index %0d", f_bad));
  end
  @(posedge clk);
  freq_hs = 0;
  if (q_cmd.size() != 0) fail("commands during an out-of-range handshake");
  apb_read(REG_STATUS, status);
  check_eq("STATUS.ACTIVE_FSP after an out-of-range index", longint'(status[10:8]),
           longint'(active));
  apb_read(REG_IRQ_STATUS, irq_status);
  check_eq("IRQ_STATUS after an out-of-range index", longint'(irq_status), 8);
  @(posedge clk);
  check_eq("irq output with FREQ_ERR", longint'(irq), 1);
  apb_write(REG_IRQ_STATUS, 32'h8);
  apb_expect(REG_SP_VALID, 32'h3, 32'hFFFF_FFFF, "SP_VALID after an out-of-range index");
  if (!trims_unchanged()) fail("trim bus changed after an out-of-range index");
endtask

task automatic test_freq_change();
  boot_and_setup(2);
  train_and_check(0, 1);

  // Untrained set point 1 trains
  fork
    shadow_write_refused(1);
  join_none
  train_and_check(1, 0);
  apb_expect(REG_SP_VALID, 32'h3, 32'hFFFF_FFFF, "SP_VALID after two trainings");

  // Trained set point 0 is restored
  restore_and_check(0);

  // Index beyond NUM_FSP
  bad_index_and_check(0);
endtask

// ---------------------------------------------------------------------
// RESET_TRAFFIC
// ---------------------------------------------------------------------

// Register traffic against the model until reset cuts it
task automatic random_traffic();
  bit aborted;
  logic [15:0] addrs[$];
  for (int f = 0; f < NUM_FSP; f++)
    for (int offset = 0; offset < 'h20; offset += 4) addrs.push_back(fsp_addr(f, 16'(offset)));
  for (int entry = 0; entry < MRT_ENTRIES; entry++) addrs.push_back(16'(REG_MRT_BASE + 4 * entry));
  addrs.push_back(REG_IRQ_ENABLE);
  addrs.push_back(REG_ID);
  addrs.push_back(REG_PARAM);
  while (!traffic_stop) begin
    logic [15:0] addr;
    addr = addrs[$urandom_range(addrs.size()-1)];
    apb_model(1'($urandom_range(1)), addr, $urandom, 4'hF, aborted);
    if (aborted) break;
  end
endtask

task automatic in_reset_hold(int cycles);
  traffic_stop = 1;
  #3;
  rst_n              = 1'b0;
  sb_abort           = 1;
  drv_apb_psel       = 1'b0;
  drv_apb_penable    = 1'b0;
  drv_dfi_init_start = 1'b0;
  repeat (cycles) @(posedge clk);
  #4;
  rst_n = 1'b1;
  q_wr.delete();
  q_cmd.delete();
  q_gate.delete();
  trim_wr_allowed = 0;
  freq_hs = 0;
  sb_abort = 0;
  mrw_model_reg_reset();
  @(posedge clk);
  @(posedge clk);
endtask

// First cycle after reset: an APB access and dfi_init_start together
task automatic first_cycle_start(bit write);
  logic [31:0] rdata;
  bit          slverr;
  int          waits;
  bit          aborted;
  int          exp_data;
  logic [31:0] value;
  logic [15:0] addr;
  addr = fsp_addr(0, FSP_TRAIN_CFG);
  value = {8'h0, 8'(cfg_settle[0]), 5'h0, 3'(cfg_passes[0]), 8'h04};
  drv_dfi_frequency = 5'd0;
  drv_dfi_init_start = 1'b1;
  if (write) begin
    apb_xfer(1, addr, value, 4'hF, rdata, slverr, waits, aborted);
    if (aborted || slverr) fail("first-cycle write to TRAIN_CFG failed");
    check_waits(addr, waits, slverr);
    void'(mrw_model_reg_write(int'(addr), int'(value), 32'hF));
    apb_expect(addr, value, 32'hFFFF_FFFF, "TRAIN_CFG after a first-cycle write");
  end else begin
    apb_xfer(0, addr, 0, 0, rdata, slverr, waits, aborted);
    void'(mrw_model_reg_read(int'(addr), exp_data));
    if (aborted || slverr) fail("first-cycle read of TRAIN_CFG failed");
    check_eq("first-cycle read of TRAIN_CFG", longint'(rdata), longint'(32'(exp_data)));
    check_waits(addr, waits, slverr);
    apb_write(addr, value);
  end
endtask

// A shadow read in the first cycle after reset waits for the init sweep
task automatic shadow_read_in_sweep();
  logic [31:0] rdata;
  bit          slverr;
  int          waits;
  bit          aborted;
  int          ch;
  int          f;
  int          slot;
  ch = $urandom_range(NUM_CH - 1);
  f  = $urandom_range(NUM_FSP - 1);
  do slot = $urandom_range(SLOTS - 1); while (!slot_defined(slot));
  apb_xfer(0, shadow_addr(ch, f, slot), 0, 0, rdata, slverr, waits, aborted);
  if (aborted || slverr) fail("shadow read during the init sweep failed");
  check_eq($sformatf("shadow ch %0d f %0d slot %0d read during the sweep", ch, f, slot),
           longint'(rdata), longint'(reset_word(slot)));
  if (waits < SWEEP_CYCLES / 2)
    fail($sformatf(
         "shadow read during the init sweep done after %0d wait states, sweep %0d",
         waits,
         SWEEP_CYCLES
         ));
  $display("shadow read during the sweep: %0d wait states", waits);
endtask

// Firmware set-up of set point 0 while the init sweep runs
task automatic quick_setup();
  apb_gap_max = 0;
  load_mr_table();
  apb_write(fsp_addr(0, FSP_EYE_CFG), {16'h0, 8'(cfg_min_run[0]), 8'h08});
  apb_write(fsp_addr(0, FSP_GATE_CFG), {8'h0, 8'(cfg_gate_points[0]), cfg_gate_start[0]});
  apb_write(REG_IRQ_ENABLE, 32'h3F);
  for (int kind = 0; kind < NUM_KINDS; kind++) dflt[0][kind] = KIND_RESET_VALUE[kind];
  apb_gap_max = 3;
endtask

task automatic test_reset_traffic();
  bit aborted;
  int cut;
  boot_and_setup(1);

  // Reset in the middle of register traffic
  traffic_stop = 0;
  fork
    random_traffic();
  join_none
  repeat ($urandom_range(300, 40)) @(posedge clk);
  in_reset_hold($urandom_range(6, 3));
  shadow_read_in_sweep();
  for (int f = 0; f < NUM_FSP; f++)
    for (int offset = 0; offset < 'h20; offset += 4)
      apb_model(0, fsp_addr(f, 16'(offset)), 0, 0, aborted);
  for (int entry = 0; entry < MRT_ENTRIES; entry++)
    apb_model(0, 16'(REG_MRT_BASE + 4 * entry), 0, 0, aborted);

  // Reset in the middle of training
  in_reset_hold($urandom_range(6, 3));
  trim_wr_allowed = 1;
  allowed_ops     = (16'(1) << CMD_MRW) | (16'(1) << CMD_GATE_PROBE);
  first_cycle_start(1);
  quick_setup();
  cut = SWEEP_CYCLES + int'($urandom_range(3000, 300));
  repeat (cut) @(posedge clk);
  if (q_wr.size() == 0) fail("no training write before the reset in training");
  $display("reset %0d cycles into the job, %0d trim writes seen", cut, q_wr.size());
  in_reset_hold($urandom_range(6, 3));

  // Clean start from the first cycle, trained and checked
  init_expectations();
  trim_wr_allowed = 1;
  allowed_ops     = (16'(1) << CMD_MRW) | (16'(1) << CMD_GATE_PROBE);
  first_cycle_start(0);
  quick_setup();
  load_default_words(0);
  sb_done = 0;
  fork
    sb_train(0);
  join_none
  repeat (SWEEP_CYCLES + 10) @(posedge clk);
  drv_dfi_init_start = 1'b0;
  wait_complete();
  repeat (4) @(posedge clk);
  if (!sb_done) fail("set point 0: training ended before the expected sequence");
  sb_abort = 1;
  @(posedge clk);
  sb_abort = 0;
  if (q_wr.size() != 0) fail($sformatf("%0d extra training writes", q_wr.size()));
  if (q_cmd.size() != 0) fail($sformatf("%0d extra commands", q_cmd.size()));
  trim_wr_allowed = 0;
  allowed_ops     = '0;
  for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) exp_shadow[0][ch][slot] = exp_word[0][ch][slot];
  check_trained(0);
endtask
