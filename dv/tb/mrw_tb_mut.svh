  // ---------------------------------------------------------------------
  // TABLE SCRUBBER
  // ---------------------------------------------------------------------
  localparam int TS_ENTRIES = MRT_ENTRIES + NUM_FSP * NUM_KINDS;  // one walk of both tables
  localparam int TS_LATENCY = 4;  // step to SBE_COUNT and IRQ_STATUS.SBE

  logic [15:0] ts_value     [TS_ENTRIES];
  int          ts_active;
  longint      ts_anchor_at;
  int          ts_anchor;
  int          ts_period;

  function automatic int ts_step_period(int interval);
    return interval < 3 ? 3 : interval;
  endfunction

  function automatic bit ts_is_mrt(int index);
    return index < MRT_ENTRIES;
  endfunction

  function automatic int ts_fsp(int index);
    return (index - MRT_ENTRIES) / NUM_KINDS;
  endfunction

  function automatic int ts_kind(int index);
    return (index - MRT_ENTRIES) % NUM_KINDS;
  endfunction

  function automatic logic [15:0] ts_addr(int index);
    if (ts_is_mrt(index)) return 16'(32'(REG_MRT_BASE) + 4 * index);
    return dflt_addr(ts_fsp(index), ts_kind(index));
  endfunction

  function automatic string ts_name(int index);
    if (ts_is_mrt(index)) return $sformatf("MR entry %0d", index);
    return $sformatf("default f %0d kind %0d", ts_fsp(index), ts_kind(index));
  endfunction

  // The row decoders of the active set point correct its default words in every cycle, so
  // the scrubber's own corrections are seen only outside that row
  function automatic bit ts_seen_by_scrub(int index);
    return ts_is_mrt(index) || ts_fsp(index) != ts_active;
  endfunction

  function automatic logic [21:0] ts_stored(int index);
    if (ts_is_mrt(index)) return dut.u_apb_regs.u_cfg_tables.mrt_cw_q[index];
    return dut.u_apb_regs.u_cfg_tables.dflt_cw_q[ts_fsp(index)][ts_kind(index)];
  endfunction

  task automatic ts_flip_now(int index, logic [21:0] mask);
    if (ts_is_mrt(index))
      dut.u_apb_regs.u_cfg_tables.mrt_cw_q[index] = dut.u_apb_regs.u_cfg_tables.mrt_cw_q[index] ^ mask;
    else
      dut.u_apb_regs.u_cfg_tables.dflt_cw_q[ts_fsp(index)][ts_kind(index)] =
          dut.u_apb_regs.u_cfg_tables.dflt_cw_q[ts_fsp(index)][ts_kind(index)] ^ mask;
  endtask

  task automatic ts_flip(int index);
    ts_flip_now(index, 22'(1) << $urandom_range(21));
    $display("[%0d] single-bit flip in %s", cycle, ts_name(index));
  endtask

  // First cycle with irq high, -1 when none by the limit
  task automatic ts_wait_irq(longint limit, output longint at);
    at = -1;
    while (cycle <= limit) begin
      @(posedge clk);
      if (irq === 1'b1) begin
        at = cycle;
        break;
      end
    end
  endtask

  // Corrected codeword in the table and one count in its field, then both cleared
  task automatic ts_check_corrected(int index, string what);
    logic [31:0] expected;
    if (ts_stored(index) !== 22'(mrw_model_secded_encode(int'(ts_value[index]))))
      fail($sformatf("%s: %s holds 0x%06h after the scrub, clean codeword 0x%06h", what,
                     ts_name(index), ts_stored(index),
                     22'(mrw_model_secded_encode(int'(ts_value[index])))));
    expected = ts_is_mrt(index) ? 32'h0100_0000 : 32'h0001_0000;
    apb_expect(REG_SBE_COUNT, expected, 32'hFFFF_FFFF, $sformatf("%s: SBE_COUNT", what));
    apb_write(REG_SBE_COUNT, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'h20);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail($sformatf("%s: irq high after IRQ_STATUS.SBE was cleared", what));
  endtask

  // Flip one bit of an entry and wait for the step that visits it, d steps after the anchor
  // step, or a whole walk later when that step is too close to tell from the flip
  task automatic ts_visit(int index, string what);
    int     distance;
    longint due;
    longint at;
    distance = (index - ts_anchor + TS_ENTRIES) % TS_ENTRIES;
    if (distance == 0) distance = TS_ENTRIES;
    due = ts_anchor_at + longint'(distance) * ts_period;
    if (due - cycle < 3 * TS_LATENCY) due += longint'(TS_ENTRIES) * ts_period;
    if (index == ts_anchor) ts_check_corrected(ts_anchor, "previous step");
    @(posedge clk);
    #2;
    ts_flip(index);
    if (index != ts_anchor) ts_check_corrected(ts_anchor, "previous step");
    ts_wait_irq(due + TS_LATENCY, at);
    if (at < 0) begin
      fail($sformatf("%s: %s not corrected by cycle %0d, %0d steps of %0d cycles after %s",
                     what, ts_name(index), due + TS_LATENCY, (due - ts_anchor_at) / ts_period,
                     ts_period, ts_name(ts_anchor)));
      return;
    end
    if (at < due - TS_LATENCY)
      fail($sformatf("%s: %s corrected at cycle %0d, %0d cycles early for a walk of %0d cycles a step",
                     what, ts_name(index), at, due - at, ts_period));
    $display("[%0d] %s corrected, predicted %0d", at, ts_name(index), due);
    ts_anchor_at = at;
    ts_anchor    = index;
  endtask

  task automatic ts_random_target(output int index);
    do index = $urandom_range(TS_ENTRIES - 1); while (!ts_seen_by_scrub(index));
  endtask

  task automatic test_table_scrub();
    int          interval;
    int          index;
    int          next;
    int          steps;
    int          targets[$];
    int          expected_mrt;
    int          expected_dflt;
    longint      flip_at;
    longint      at;
    longint      stop_at;
    longint      start;
    logic [31:0] data;
    reset_dut($urandom_range(6, 3));
    wait_init_done();
    apb_read(REG_STATUS, data);
    ts_active = int'(data[10:8]);

    // Distinct contents in both tables
    for (int i = 0; i < TS_ENTRIES; i++) begin
      ts_value[i] = 16'($urandom);
      apb_write(ts_addr(i), {16'h0, ts_value[i]});
    end
    apb_write(REG_SBE_COUNT, 32'h0);
    apb_write(REG_IRQ_STATUS, 32'h1FF);
    apb_write(REG_IRQ_ENABLE, 32'h20);

    // Walk order and spacing, steps far enough apart to tell neighbours apart
    interval  = $urandom_range(100, 40);
    ts_period = ts_step_period(interval);
    apb_write(REG_SCRUB_CFG, 32'(interval));
    repeat (300) @(posedge clk);
    ts_random_target(index);
    flip_at = cycle;
    @(posedge clk);
    #2;
    ts_flip(index);
    ts_wait_irq(flip_at + longint'(TS_ENTRIES) * ts_period + TS_LATENCY + 2, at);
    if (at < 0) begin
      fail($sformatf("%s not corrected within one walk of %0d steps of %0d cycles", ts_name(index),
                     TS_ENTRIES, ts_period));
      return;
    end
    $display("[%0d] %s corrected %0d cycles after its flip, INTERVAL %0d", at, ts_name(index),
             at - flip_at, interval);
    ts_anchor_at = at;
    ts_anchor    = index;

    targets.push_back((index + 1) % TS_ENTRIES);
    targets.push_back((index + 3) % TS_ENTRIES);
    targets.push_back(MRT_ENTRIES - 1);
    targets.push_back(TS_ENTRIES - 1);
    targets.push_back(0);
    targets.push_back(ts_active == 0 ? MRT_ENTRIES + NUM_KINDS : MRT_ENTRIES);
    targets.push_back(TS_ENTRIES - NUM_KINDS);
    for (int i = 0; i < 3; i++) begin
      ts_random_target(next);
      targets.push_back(next);
    end
    foreach (targets[i]) begin
      if (!ts_seen_by_scrub(targets[i])) continue;
      ts_visit(targets[i], $sformatf("target %0d", i));
    end

    // Stopped between two steps: no step while INTERVAL is 0, then the walk resumes where it
    // stopped as soon as INTERVAL is written again
    steps = 1;
    while (ts_anchor_at + longint'(steps) * ts_period + ts_period / 2 < cycle + 40 ||
           !ts_seen_by_scrub((ts_anchor + steps + 1) % TS_ENTRIES))
      steps++;
    next = (ts_anchor + steps + 1) % TS_ENTRIES;
    stop_at = ts_anchor_at + longint'(steps) * ts_period + ts_period / 2;
    ts_check_corrected(ts_anchor, "last target");
    while (cycle < stop_at - 3) @(posedge clk);
    apb_write(REG_SCRUB_CFG, 32'h0);
    @(posedge clk);
    #2;
    ts_flip(next);
    ts_wait_irq(cycle + 2 * TS_ENTRIES * ts_period, at);
    if (at >= 0) fail($sformatf("%s corrected at cycle %0d with INTERVAL 0", ts_name(next), at));
    start = cycle;
    apb_write(REG_SCRUB_CFG, 32'(interval));
    ts_wait_irq(cycle + TS_LATENCY + 4, at);
    if (at < 0)
      fail($sformatf("%s, next in the walk, not corrected as INTERVAL was written again",
                     ts_name(next)));
    else
      $display("[%0d] %s corrected %0d cycles after the write of INTERVAL began", at,
               ts_name(next), at - start);
    ts_anchor_at = at;
    ts_anchor    = next;
    ts_visit((next + 2) % TS_ENTRIES, "after the restart");

    // Fastest walk: every entry outside the active row holds an error, at most one is
    // corrected per step, and all of them within one walk
    ts_check_corrected(ts_anchor, "last target");
    apb_write(REG_SCRUB_CFG, 32'h0);
    repeat (ts_period + 8) @(posedge clk);
    apb_write(REG_SBE_COUNT, 32'h0);
    interval      = $urandom_range(3, 1);
    ts_period     = ts_step_period(interval);
    expected_mrt  = 0;
    expected_dflt = 0;
    @(posedge clk);
    #2;
    for (int i = 0; i < TS_ENTRIES; i++) begin
      if (!ts_seen_by_scrub(i)) continue;
      ts_flip_now(i, 22'(1) << $urandom_range(21));
      if (ts_is_mrt(i)) expected_mrt++;
      else expected_dflt++;
    end
    apb_write(REG_SCRUB_CFG, 32'(interval));
    start = cycle;
    do begin
      int corrected;
      apb_read(REG_SBE_COUNT, data);
      corrected = int'(data[31:24]) + int'(data[23:16]);
      if (data[15:0] != 16'h0) fail($sformatf("SBE_COUNT 0x%08h counts shadow or active words", data));
      if (corrected > int'((cycle - start) / ts_period) + 2)
        fail($sformatf("%0d corrections %0d cycles after INTERVAL %0d was written", corrected,
                       cycle - start, interval));
      if (corrected == expected_mrt + expected_dflt) break;
    end while (cycle - start < TS_ENTRIES * ts_period + 40);
    $display("[%0d] INTERVAL %0d: %0d MR and %0d default corrections in %0d cycles", cycle,
             interval, data[31:24], data[23:16], cycle - start);
    check_eq("SBE_COUNT MR field after one fast walk", longint'(data[31:24]), expected_mrt);
    check_eq("SBE_COUNT default field after one fast walk", longint'(data[23:16]), expected_dflt);
    for (int i = 0; i < TS_ENTRIES; i++) begin
      if (ts_stored(i) !== 22'(mrw_model_secded_encode(int'(ts_value[i]))))
        fail($sformatf("%s holds 0x%06h after the fast walk, clean codeword 0x%06h", ts_name(i),
                       ts_stored(i), 22'(mrw_model_secded_encode(int'(ts_value[i])))));
    end

    // Read back through APB: the values, and nothing left to correct
    apb_write(REG_SCRUB_CFG, 32'h0);
    apb_write(REG_SBE_COUNT, 32'h0);
    for (int i = 0; i < TS_ENTRIES; i++)
      apb_expect(ts_addr(i), {16'h0, ts_value[i]}, 32'hFFFF_FFFF, ts_name(i));
    apb_expect(REG_SBE_COUNT, 32'h0, 32'hFFFF_FFFF, "SBE_COUNT after reading both tables back");
    if (fault !== 1'b0) fail("fault raised by single-bit errors in the tables");
  endtask

  // TESTS OF SURVIVING MUTANTS
  task automatic mut_tests(input string name, output bit ran);
    ran = 1'b1;
    case (name)
      "table_scrub": test_table_scrub();
      default: ran = 1'b0;
    endcase
  endtask
