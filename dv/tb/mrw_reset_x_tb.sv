module mrw_reset_x_tb;

  // Default build, the only one that is synthesized
  localparam int NUM_CH = 2;
  localparam int L = 2;
  localparam int T = 64;
  localparam int NUM_FSP = 4;
  localparam int BEAT_W = 64 * L;
  localparam int NUM_LANES = NUM_CH * L;
  localparam int SWEEP_CYCLES = NUM_FSP * 32 * L;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 3000;

  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] ACTIVE_BASE = 16'h1000;
  localparam int ACTIVE_CH_STRIDE = 'h200;

  import "DPI-C" function void mrw_model_build(
    input int num_ch,
    input int lanes,
    input int taps,
    input int num_fsp
  );
  import "DPI-C" function void mrw_model_reg_reset();
  import "DPI-C" function int mrw_model_reg_read(
    input  int addr,
    output int rdata
  );

  // ---------------------------------------------------------------------
  // DUT PORTS
  // ---------------------------------------------------------------------
  logic                      clk;
  logic                      rst_n;
  logic                      fault;
  logic                      irq;

  logic                      apb_psel;
  logic                      apb_penable;
  logic                      apb_pwrite;
  logic [              15:0] apb_paddr;
  logic [              31:0] apb_pwdata;
  logic [               3:0] apb_pstrb;
  logic [               2:0] apb_pprot;
  logic [              31:0] apb_prdata;
  logic                      apb_pready;
  logic                      apb_pslverr;

  logic                      dfi_init_start;
  logic [               4:0] dfi_frequency;
  logic                      dfi_init_complete;
  logic [        NUM_CH-1:0] dfi_phyupd_req;
  logic [      2*NUM_CH-1:0] dfi_phyupd_type;
  logic [        NUM_CH-1:0] dfi_phyupd_ack;
  logic [        NUM_CH-1:0] dfi_ctrlupd_req;
  logic [        NUM_CH-1:0] dfi_ctrlupd_ack;

  logic                      cmd_req_valid;
  logic                      cmd_req_ready;
  logic [               1:0] cmd_req_ch;
  logic [               3:0] cmd_req_op;
  logic [               7:0] cmd_req_mr_addr;
  logic [               7:0] cmd_req_mr_opcode;
  logic                      cmd_req_last;
  logic [        BEAT_W-1:0] cmd_req_data;
  logic                      cmd_rsp_valid;
  logic [               1:0] cmd_rsp_ch;
  logic                      cmd_rsp_last;
  logic [        BEAT_W-1:0] cmd_rsp_data;

  logic [     NUM_LANES-1:0] phy_gate_early;
  logic [     NUM_LANES-1:0] phy_gate_late;

  logic [     NUM_CH*16-1:0] trim_ca_dly;
  logic [  NUM_LANES*16-1:0] trim_wl_dqs;
  logic [  NUM_LANES*16-1:0] trim_gate;
  logic [   NUM_LANES*7-1:0] trim_rd_vref;
  logic [NUM_LANES*8*16-1:0] trim_rd_dq;
  logic [NUM_LANES*8*16-1:0] trim_wr_dq;

  mrw_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .fault            (fault),
      .irq              (irq),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .dfi_init_start   (dfi_init_start),
      .dfi_frequency    (dfi_frequency),
      .dfi_init_complete(dfi_init_complete),
      .dfi_phyupd_req   (dfi_phyupd_req),
      .dfi_phyupd_type  (dfi_phyupd_type),
      .dfi_phyupd_ack   (dfi_phyupd_ack),
      .dfi_ctrlupd_req  (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack  (dfi_ctrlupd_ack),
      .cmd_req_valid    (cmd_req_valid),
      .cmd_req_ready    (cmd_req_ready),
      .cmd_req_ch       (cmd_req_ch),
      .cmd_req_op       (cmd_req_op),
      .cmd_req_mr_addr  (cmd_req_mr_addr),
      .cmd_req_mr_opcode(cmd_req_mr_opcode),
      .cmd_req_last     (cmd_req_last),
      .cmd_req_data     (cmd_req_data),
      .cmd_rsp_valid    (cmd_rsp_valid),
      .cmd_rsp_ch       (cmd_rsp_ch),
      .cmd_rsp_last     (cmd_rsp_last),
      .cmd_rsp_data     (cmd_rsp_data),
      .phy_gate_early   (phy_gate_early),
      .phy_gate_late    (phy_gate_late),
      .trim_ca_dly      (trim_ca_dly),
      .trim_wl_dqs      (trim_wl_dqs),
      .trim_gate        (trim_gate),
      .trim_rd_vref     (trim_rd_vref),
      .trim_rd_dq       (trim_rd_dq),
      .trim_wr_dq       (trim_wr_dq)
  );

  // ---------------------------------------------------------------------
  // OUTPUT GROUPS
  // ---------------------------------------------------------------------
  // Control outputs, and the data outputs that the specification defines at every cycle.
  // It leaves none of them undefined after reset, so an unknown bit in either group fails.
  localparam int NUM_OUTPUTS = 21;

  string  out_name    [NUM_OUTPUTS];
  bit     out_control [NUM_OUTPUTS];
  bit     out_unknown [NUM_OUTPUTS];
  longint out_first_x [NUM_OUTPUTS];
  int     out_x_cycles[NUM_OUTPUTS];

  function automatic bit output_unknown(int index);
    case (index)
      0: return $isunknown(fault);
      1: return $isunknown(irq);
      2: return $isunknown(apb_pready);
      3: return $isunknown(apb_pslverr);
      4: return $isunknown(dfi_init_complete);
      5: return $isunknown(dfi_phyupd_req);
      6: return $isunknown(dfi_phyupd_type);
      7: return $isunknown(dfi_ctrlupd_ack);
      8: return $isunknown(cmd_req_valid);
      9: return $isunknown(apb_prdata);
      10: return $isunknown(cmd_req_ch);
      11: return $isunknown(cmd_req_op);
      12: return $isunknown(cmd_req_mr_addr);
      13: return $isunknown(cmd_req_mr_opcode);
      14: return $isunknown(cmd_req_last);
      15: return $isunknown(cmd_req_data);
      16: return $isunknown(trim_ca_dly);
      17: return $isunknown(trim_wl_dqs);
      18: return $isunknown(trim_gate);
      19: return $isunknown(trim_rd_vref);
      default: return $isunknown({trim_rd_dq, trim_wr_dq});
    endcase
  endfunction

  initial begin
    out_name = '{
        "fault",
        "irq",
        "apb_pready",
        "apb_pslverr",
        "dfi_init_complete",
        "dfi_phyupd_req",
        "dfi_phyupd_type",
        "dfi_ctrlupd_ack",
        "cmd_req_valid",
        "apb_prdata",
        "cmd_req_ch",
        "cmd_req_op",
        "cmd_req_mr_addr",
        "cmd_req_mr_opcode",
        "cmd_req_last",
        "cmd_req_data",
        "trim_ca_dly",
        "trim_wl_dqs",
        "trim_gate",
        "trim_rd_vref",
        "trim_rd_dq and trim_wr_dq"
    };
    for (int i = 0; i < NUM_OUTPUTS; i++) begin
      out_control[i]  = i < 9;
      out_unknown[i]  = 0;
      out_first_x[i]  = -1;
      out_x_cycles[i] = 0;
    end
  end

  // ---------------------------------------------------------------------
  // TESTBENCH STATE
  // ---------------------------------------------------------------------
  longint cycle;
  longint release_cycle;  // edge count at which rst_n rose
  bit     in_reset;
  bit     out_of_reset;
  int     errors;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR: [%0d] %s", cycle, msg);
  endfunction

  // Expected trim bus word of one slot in reset, from the register model's active window
  function automatic logic [15:0] reset_word(int ch, int slot);
    int data;
    if (mrw_model_reg_read(int'(ACTIVE_BASE) + ACTIVE_CH_STRIDE * ch + 4 * slot, data) != 0)
      return 16'hxxxx;
    return 16'(data);
  endfunction

  // In-reset values of the specification's Reset section
  function automatic void check_in_reset();
    if (apb_pready !== 1'b0) fail("apb_pready not low in reset");
    if (dfi_init_complete !== 1'b0) fail("dfi_init_complete not low in reset");
    if (dfi_phyupd_req !== '0) fail("dfi_phyupd_req not low in reset");
    if (dfi_ctrlupd_ack !== '0) fail("dfi_ctrlupd_ack not low in reset");
    if (cmd_req_valid !== 1'b0) fail("cmd_req_valid not low in reset");
    if (fault !== 1'b0) fail("fault not low in reset");
    if (irq !== 1'b0) fail("irq not low in reset");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (trim_ca_dly[ch*16+:16] !== reset_word(ch, 21))
        fail($sformatf(
             "trim_ca_dly ch %0d 0x%0h in reset, expected 0x%0h",
             ch,
             trim_ca_dly[ch*16+:16],
             reset_word(
                 ch, 21
             )
             ));
      for (int lane = 0; lane < L; lane++) begin
        int unit;
        unit = ch * L + lane;
        if (trim_wl_dqs[unit*16+:16] !== reset_word(ch, 32 * lane + 16))
          fail($sformatf(
               "trim_wl_dqs ch %0d lane %0d 0x%0h in reset", ch, lane, trim_wl_dqs[unit*16+:16]));
        if (trim_gate[unit*16+:16] !== reset_word(ch, 32 * lane + 17))
          fail($sformatf(
               "trim_gate ch %0d lane %0d 0x%0h in reset", ch, lane, trim_gate[unit*16+:16]));
        if (trim_rd_vref[unit*7+:7] !== 7'(reset_word(ch, 32 * lane + 18)))
          fail($sformatf(
               "trim_rd_vref ch %0d lane %0d 0x%0h in reset", ch, lane, trim_rd_vref[unit*7+:7]));
        for (int b = 0; b < 8; b++) begin
          if (trim_rd_dq[(unit*8+b)*16+:16] !== reset_word(ch, 32 * lane + b))
            fail($sformatf(
                 "trim_rd_dq ch %0d lane %0d bit %0d 0x%0h in reset",
                 ch,
                 lane,
                 b,
                 trim_rd_dq[(unit*8+b)*16+:16]
                 ));
          if (trim_wr_dq[(unit*8+b)*16+:16] !== reset_word(ch, 32 * lane + 8 + b))
            fail($sformatf(
                 "trim_wr_dq ch %0d lane %0d bit %0d 0x%0h in reset",
                 ch,
                 lane,
                 b,
                 trim_wr_dq[(unit*8+b)*16+:16]
                 ));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // CLOCK AND MONITOR
  // ---------------------------------------------------------------------
  // Outputs are sampled on the falling edge, away from the edge at which the netlist's
  // flops change, because the cell models have no delays.
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (in_reset && cycle > 0) check_in_reset();
    if (out_of_reset) begin
      for (int i = 0; i < NUM_OUTPUTS; i++) begin
        if (output_unknown(i)) begin
          if (!out_unknown[i]) out_first_x[i] = cycle - release_cycle;
          out_unknown[i] = 1;
          out_x_cycles[i]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // APB READ
  // ---------------------------------------------------------------------
  // Driven on the falling edge. The transfer completes at the rising edge after the falling
  // edge that sees apb_pready high.
  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output bit slverr);
    int waits;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = addr;
    @(negedge clk);
    apb_penable = 1'b1;
    waits       = 0;
    forever begin
      @(negedge clk);
      if (apb_pready === 1'b1) break;
      if (apb_pready !== 1'b0) fail($sformatf("apb_pready unknown in the access to 0x%04h", addr));
      waits++;
      if (waits > 4 * SWEEP_CYCLES) begin
        fail($sformatf("APB read of 0x%04h never completed", addr));
        break;
      end
    end
    data   = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  // Every active word and its PSLVERR against the register model, which holds reset values
  task automatic check_active_window();
    logic [31:0] data;
    bit          slverr;
    int          exp_err;
    int          exp_data;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int slot = 0; slot < 32 * L; slot++) begin
        logic [15:0] addr;
        addr    = 16'(int'(ACTIVE_BASE) + ACTIVE_CH_STRIDE * ch + 4 * slot);
        exp_err = mrw_model_reg_read(int'(addr), exp_data);
        apb_read(addr, data, slverr);
        if (slverr !== (exp_err != 0))
          fail($sformatf("read of 0x%04h: PSLVERR %b, expected %0d", addr, slverr, exp_err != 0));
        else if (exp_err == 0 && data !== 32'(exp_data))
          fail($sformatf("read of 0x%04h: 0x%08h, expected 0x%08h", addr, data, exp_data));
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // TEST
  // ---------------------------------------------------------------------
  initial begin
    logic [31:0] status;
    bit          slverr;
    int          polls;
    int          bad;

    // Every input known from time 0, reset held from time 0, the netlist's state unknown
    rst_n           = 1'b0;
    apb_psel        = 1'b0;
    apb_penable     = 1'b0;
    apb_pwrite      = 1'b0;
    apb_paddr       = '0;
    apb_pwdata      = '0;
    apb_pstrb       = '0;
    apb_pprot       = '0;
    dfi_init_start  = 1'b0;
    dfi_frequency   = '0;
    dfi_phyupd_ack  = '0;
    dfi_ctrlupd_req = '0;
    cmd_req_ready   = 1'b0;
    cmd_rsp_valid   = 1'b0;
    cmd_rsp_ch      = '0;
    cmd_rsp_last    = 1'b0;
    cmd_rsp_data    = '0;
    phy_gate_early  = '0;
    phy_gate_late   = '0;
    cycle           = 0;
    errors          = 0;
    in_reset        = 1;
    out_of_reset    = 0;
    release_cycle   = 0;
    mrw_model_build(NUM_CH, L, T, NUM_FSP);
    mrw_model_reg_reset();
    $display("test reset_x: NUM_CH %0d LANES_PER_CH %0d TAPS_PER_UI %0d NUM_FSP %0d", NUM_CH, L, T,
             NUM_FSP);

    // Release between edges. The block leaves reset on the second rising edge after it, and
    // the reset values hold until then.
    repeat (RESET_CYCLES) @(posedge clk);
    #2;
    rst_n         = 1'b1;
    release_cycle = cycle;
    @(posedge clk);
    @(posedge clk);
    #1;
    in_reset     = 0;
    out_of_reset = 1;

    // Idle through the init sweep, polling STATUS.INIT_DONE
    polls        = 0;
    do begin
      apb_read(REG_STATUS, status, slverr);
      polls++;
    end while (status[0] !== 1'b1 && polls < SWEEP_CYCLES);
    if (status[0] !== 1'b1) fail($sformatf("STATUS.INIT_DONE not set, STATUS 0x%08h", status));
    if (slverr !== 1'b0) fail("PSLVERR on a STATUS read");

    check_active_window();
    while (cycle - release_cycle < RUN_CYCLES) @(negedge clk);

    // REPORT
    $display("simulated cycles: %0d", cycle);
    bad = 0;
    $display("outputs after reset, %0d cycles from the release of rst_n:", cycle - release_cycle);
    for (int i = 0; i < NUM_OUTPUTS; i++) begin
      if (out_unknown[i]) begin
        $display("  %s (%s): unknown in %0d cycles, first %0d cycles after the release",
                 out_name[i], out_control[i] ? "control" : "data", out_x_cycles[i], out_first_x[i]);
        bad++;
      end else begin
        $display("  %s (%s): known", out_name[i], out_control[i] ? "control" : "data");
      end
    end
    if (bad != 0) fail($sformatf("%0d output group(s) unknown after reset", bad));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d check(s) failed", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
