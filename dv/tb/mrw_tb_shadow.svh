// ---------------------------------------------------------------------
// SHADOW ACCESS
// ---------------------------------------------------------------------
logic [TRIM_CW_W-1:0] sh_mem      [NUM_CH][NUM_FSP*SLOTS];

task automatic sh_read_banks();
  for (int ch = 0; ch < NUM_CH; ch++)
    for (int i = 0; i < NUM_FSP * SLOTS; i++) shadow_read(ch, i, sh_mem[ch][i]);
endtask

// ---------------------------------------------------------------------
// SHADOW_TO_BUS
// ---------------------------------------------------------------------
task automatic sh_to_bus();
  logic [15:0] used[$];
  logic [ 6:0] vref_used[$];
  longint      start;
  corner_running = 1;
  boot_and_setup(2);
  train_and_check(0, 1);
  train_and_check(1, 0);

  // Gate words near their trained centres, the rest anywhere, all distinct
  for (int ch = 0; ch < NUM_CH; ch++) begin
    for (int lane = 0; lane < L; lane++) begin
      int slot;
      slot = lane * SLOTS_PER_LANE + SLOT_GATE;
      exp_shadow[0][ch][slot] = corner_split(corner_linear(exp_shadow[0][ch][slot]) + ch * L + lane
                                             + 1);
      used.push_back(exp_shadow[0][ch][slot]);
    end
  end
  for (int ch = 0; ch < NUM_CH; ch++) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      int          offset;
      logic [15:0] value;
      offset = slot % SLOTS_PER_LANE;
      if (offset == SLOT_RD_VREF) begin
        logic [6:0] code;
        do code = 7'($urandom); while (code inside {vref_used});
        vref_used.push_back(code);
        exp_shadow[0][ch][slot] = {9'h0, code};
      end else if (offset < 16 || offset == SLOT_WL_DQS) begin
        do value = {8'($urandom_range(15)), 8'($urandom_range(T - 1))}; while (value inside {used});
        used.push_back(value);
        exp_shadow[0][ch][slot] = value;
      end else if (offset != SLOT_GATE) begin
        continue;
      end
      apb_write(shadow_addr(ch, 0, slot), {16'h0, exp_shadow[0][ch][slot]});
    end
  end
  check_windows(1);
  for (int ch = 0; ch < NUM_CH; ch++)
  for (int slot = 0; slot < SLOTS; slot++) begin
    if (!slot_defined(slot)) continue;
    apb_expect(shadow_addr(ch, 0, slot), {16'h0, exp_shadow[0][ch][slot]}, 32'hFFFF_FFFF,
               $sformatf("shadow ch %0d f 0 slot %0d before the switch", ch, slot));
  end

  // Back to set point 0: the bus holds the shadow words by the first restore MRW
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
  allowed_ops     = DF_TRAIN_OPS;
  trim_wr_allowed = 1;
  dfi_freq_start(0, $urandom_range(40, 3));
  start = cycle;
  while (cmd_req_valid !== 1'b1 && dfi_init_complete !== 1'b1 && cycle - start < 5000)
    @(posedge clk);
  if (cmd_req_valid !== 1'b1) fail("no restore MRW after the switch back");
  check_trim_bus_words("bulk load at the first restore MRW", exp_shadow[0]);
  dfi_freq_end();
  trim_wr_allowed = 0;
  allowed_ops     = '0;
  df_check_restore_mrws(0, "switch back");

  // The closing pass may move the gates only
  for (int ch = 0; ch < NUM_CH; ch++)
  for (int lane = 0; lane < L; lane++) begin
    int slot;
    slot = lane * SLOTS_PER_LANE + SLOT_GATE;
    exp_shadow[0][ch][slot] = gate_word(ch, lane);
  end
  check_trim_bus_words("after the switch back", exp_shadow[0]);
  q_cmd.delete();
  q_wr.delete();
  q_gate.delete();
endtask

// ---------------------------------------------------------------------
// SHADOW_SWEEP
// ---------------------------------------------------------------------
task automatic sh_sweep();
  int          zero_cw;
  int          defined;
  int          undefined;
  bit          aborted;
  reset_dut($urandom_range(6, 3));
  wait_init_done();
  zero_cw   = mrw_model_secded_encode(0);
  defined   = 0;
  undefined = 0;
  sh_read_banks();
  #1;
  @(posedge clk);
  for (int f = 0; f < NUM_FSP; f++) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        int expected_cw;
        expected_cw = slot_defined(slot) ? mrw_model_secded_encode(int'(reset_word(slot))) :
            zero_cw;
        if (sh_mem[ch][f*SLOTS+slot] !== TRIM_CW_W'(expected_cw))
          fail($sformatf(
               "shadow RAM ch %0d f %0d slot %0d: 0x%06h, expected 0x%06h",
               ch,
               f,
               slot,
               sh_mem[ch][f*SLOTS+slot],
               expected_cw
               ));
        if (slot_defined(slot)) begin
          apb_expect(shadow_addr(ch, f, slot), {16'h0, reset_word(slot)}, 32'hFFFF_FFFF,
                     $sformatf("shadow ch %0d f %0d slot %0d after the sweep", ch, f, slot));
          defined++;
        end else begin
          apb_model(0, shadow_addr(ch, f, slot), 0, 0, aborted);
          undefined++;
        end
      end
    end
  end
  $display("%0d defined shadow words read, %0d undefined slots checked in the RAM", defined,
           undefined);
  check_eq("defined shadow words", longint'(defined), longint'(NUM_FSP * NUM_CH * (21 * L + 4)));
  apb_expect(REG_SBE_COUNT, 32'h0, 32'hFFFF_FFFF, "SBE_COUNT after the sweep");
endtask

// The tests run in a process of their own, as the fault tests do
string sh_test;
event  sh_test_go;
event  sh_test_done;

initial begin
  forever begin
    @(sh_test_go);
    case (sh_test)
      "shadow_to_bus": sh_to_bus();
      "shadow_sweep":  sh_sweep();
      default:         fail($sformatf("unknown shadow test %s", sh_test));
    endcase
    ->sh_test_done;
  end
end

task automatic shadow_tests(input string name, output bit ran);
  ran = name inside {"shadow_to_bus", "shadow_sweep"};
  if (ran) begin
    sh_test = name;
    ->sh_test_go;
    @(sh_test_done);
  end
endtask
