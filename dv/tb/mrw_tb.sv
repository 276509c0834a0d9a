module mrw_tb
  import mrw_pkg::*;
#(
    parameter int NUM_CH       = 2,
    parameter int LANES_PER_CH = 2,
    parameter int TAPS_PER_UI  = 64,
    parameter int NUM_FSP      = 4
);

  localparam int L = LANES_PER_CH;
  localparam int T = TAPS_PER_UI;
  localparam int BEAT_W = 64 * L;
  localparam int NUM_LANES = NUM_CH * L;
  localparam int SLOTS = SLOTS_PER_LANE * L;
  localparam int SWEEP_CYCLES = NUM_FSP * 32 * L;
  localparam int APB_MAX_WAITS = 4 * SWEEP_CYCLES + 2000;

  `include "mrw_model_dpi.svh"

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

`ifdef MRW_GATE_LEVEL
  // The cell models have no delays, so the netlist is clocked a little after the testbench,
  // which samples its outputs on the same edge. Every input changes on the falling edge.
  logic dut_clk;
  assign #1 dut_clk = clk;
`endif

  // The netlist is the default build and has no parameters
  mrw_top
`ifndef MRW_GATE_LEVEL
  #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI),
      .NUM_FSP     (NUM_FSP)
  )
`endif
  dut (
`ifdef MRW_GATE_LEVEL
      .clk              (dut_clk),
`else
      .clk              (clk),
`endif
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
  // DRAM AND COMMAND RESPONDER
  // ---------------------------------------------------------------------
  int           dram_ready_pct;
  int           dram_jitter_pct;
  logic [  7:0] dram_cal_lo_addr;
  logic [  7:0] dram_cal_hi_addr;
  logic [  7:0] dram_cal_inv_addr;
  int           win_lo            [NUM_LANES];
  int           win_hi            [NUM_LANES];
  bit           win_none          [NUM_LANES];
  logic         dram_gate_valid;
  logic [  1:0] dram_gate_ch;
  logic [L-1:0] dram_gate_pass;
  logic [  7:0] dram_mrt_addr     [MRT_ENTRIES];
  logic         dram_rec_valid;
  logic [  1:0] dram_rec_ch;
  logic [  3:0] dram_rec_op;
  logic [ 31:0] dram_rec_pass;
  logic [  7:0] dram_rec_byte;
  int           dram_errors;

  mrw_tb_dram #(
      .NUM_CH      (NUM_CH),
      .LANES_PER_CH(LANES_PER_CH),
      .TAPS_PER_UI (TAPS_PER_UI)
  ) dram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_req_valid       (cmd_req_valid),
      .cmd_req_ready       (cmd_req_ready),
      .cmd_req_ch          (cmd_req_ch),
      .cmd_req_op          (cmd_req_op),
      .cmd_req_mr_addr     (cmd_req_mr_addr),
      .cmd_req_mr_opcode   (cmd_req_mr_opcode),
      .cmd_req_last        (cmd_req_last),
      .cmd_req_data        (cmd_req_data),
      .cmd_rsp_valid       (cmd_rsp_valid),
      .cmd_rsp_ch          (cmd_rsp_ch),
      .cmd_rsp_last        (cmd_rsp_last),
      .cmd_rsp_data        (cmd_rsp_data),
      .trim_ca_dly         (trim_ca_dly),
      .trim_wl_dqs         (trim_wl_dqs),
      .trim_gate           (trim_gate),
      .trim_rd_vref        (trim_rd_vref),
      .trim_rd_dq          (trim_rd_dq),
      .trim_wr_dq          (trim_wr_dq),
      .tb_dram_ready_pct   (dram_ready_pct),
      .tb_dram_jitter_pct  (dram_jitter_pct),
      .tb_dram_cal_lo_addr (dram_cal_lo_addr),
      .tb_dram_cal_hi_addr (dram_cal_hi_addr),
      .tb_dram_cal_inv_addr(dram_cal_inv_addr),
      .tb_dram_mrt_addr    (dram_mrt_addr),
      .tb_dram_win_lo      (win_lo),
      .tb_dram_win_hi      (win_hi),
      .tb_dram_win_none    (win_none),
      .dram_tb_gate_valid_q(dram_gate_valid),
      .dram_tb_gate_ch_q   (dram_gate_ch),
      .dram_tb_gate_pass_q (dram_gate_pass),
      .dram_tb_rec_valid_q (dram_rec_valid),
      .dram_tb_rec_ch_q    (dram_rec_ch),
      .dram_tb_rec_op_q    (dram_rec_op),
      .dram_tb_rec_pass_q  (dram_rec_pass),
      .dram_tb_rec_byte_q  (dram_rec_byte),
      .dram_tb_errors      (dram_errors)
  );

  // ---------------------------------------------------------------------
  // TESTBENCH STATE
  // ---------------------------------------------------------------------
  string              test_name;
  int unsigned        seed;
  longint             cycle;
  longint             max_cycles;
  int                 errors;
  int                 since_release;
  bit                 finished;
  bit                 fault_expected;   // set by the fault tests around an injection

  // Firmware copy of the MR table, defaults and set-point configuration
  logic        [ 7:0] mrt_addr       [MRT_ENTRIES];
  logic        [ 7:0] mrt_opcode     [MRT_ENTRIES];
  logic        [15:0] dflt           [    NUM_FSP] [NUM_KINDS];
  int                 cfg_passes     [    NUM_FSP];
  int                 cfg_settle     [    NUM_FSP];
  int                 cfg_min_run    [    NUM_FSP];
  logic        [15:0] cfg_gate_start [    NUM_FSP];
  int                 cfg_gate_points[    NUM_FSP];
  bit                 ctrl_track_en;
  bit                 ctrl_gate_req_en;  // gate tracking may raise phyupd requests

  // Expected active and shadow contents per set point
  logic        [15:0] exp_word       [    NUM_FSP] [   NUM_CH] [SLOTS];
  logic        [15:0] exp_shadow     [    NUM_FSP] [   NUM_CH] [SLOTS];
  int                 exp_step_err   [    NUM_FSP];

  // Observed traffic
  typedef struct {
    longint   cycle;
    trim_wr_t wr;
  } wr_rec_t;

  typedef struct {
    longint          cycle;
    longint          offer_cycle;
    logic [1:0]      ch;
    logic [3:0]      op;
    logic [7:0]      addr;
    logic [7:0]      opcode;
    logic [L*16-1:0] gate;         // gate trims of the channel at the transfer
  } cmd_rec_t;

  typedef struct {
    longint       cycle;
    logic [1:0]   ch;
    logic [L-1:0] pass;
  } gate_rec_t;

  wr_rec_t                q_wr                [$];
  cmd_rec_t               q_cmd               [$];
  gate_rec_t              q_gate              [$];
  longint                 offer_cycle;
  bit                     offer_pending;
  bit                     trim_wr_allowed;
  bit        [      15:0] allowed_ops;
  bit                     freq_hs;
  bit                     prev_complete;
  logic      [NUM_CH-1:0] prev_phyupd_req;
  logic      [NUM_CH-1:0] prev_ctrlupd_req;
  logic      [NUM_CH-1:0] prev_ctrlupd_ack;
  logic      [NUM_CH-1:0] ctrlupd_acked;    // the request in progress has had its acknowledge
  bit                     traffic_stop;
  bit                     sb_abort;
  bit                     sb_done;
  bit                     held_cmd_pending;  // a stop left this offer on the port, not yet taken
  bit                     held_gate_skip;  // gate result of the held command still to come
  longint                 held_cmd_taken;  // edge at which the held command was taken
  int                     apb_gap_max;
  longint                 complete_rise_cycle;

  // Training writes of a restore that changed a word, in the model's order
  typedef struct {
    longint      cycle;
    int          ch;
    int          slot;
    logic [15:0] word;
  } change_rec_t;

  change_rec_t            sb_changes          [$];

  // Values set by the tasks on a rising edge, driven at the falling edge
  logic                   drv_apb_psel;
  logic                   drv_apb_penable;
  logic                   drv_apb_pwrite;
  logic      [      15:0] drv_apb_paddr;
  logic      [      31:0] drv_apb_pwdata;
  logic      [       3:0] drv_apb_pstrb;
  logic      [       2:0] drv_apb_pprot;
  logic                   drv_dfi_init_start;
  logic      [       4:0] drv_dfi_frequency;

  // ---------------------------------------------------------------------
  // CLOCK
  // ---------------------------------------------------------------------
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Inputs change half a cycle away from the sampling edge
  always @(negedge clk) begin
    apb_psel       <= drv_apb_psel;
    apb_penable    <= drv_apb_penable;
    apb_pwrite     <= drv_apb_pwrite;
    apb_paddr      <= drv_apb_paddr;
    apb_pwdata     <= drv_apb_pwdata;
    apb_pstrb      <= drv_apb_pstrb;
    apb_pprot      <= drv_apb_pprot;
    dfi_init_start <= drv_dfi_init_start;
    dfi_frequency  <= drv_dfi_frequency;
  end

  // ---------------------------------------------------------------------
  // CHECK TASKS
  // ---------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    $display("ERROR: [%0d] %s", cycle, msg);
  endfunction

  function automatic void check_eq(string what, longint seen, longint expected);
    if (seen != expected) fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  function automatic logic [15:0] reset_word(int slot);
    trim_kind_e kind;
    kind = slot_kind(SLOT_W'(slot));
    if (kind == KIND_NONE) return 16'h0000;
    return KIND_RESET_VALUE[kind];
  endfunction

  function automatic bit slot_defined(int slot);
    return slot < SLOTS && slot_kind(SLOT_W'(slot)) != KIND_NONE;
  endfunction

  function automatic logic [15:0] active_addr(int ch, int slot);
    return 16'(32'h1000 + 32'h200 * ch + 4 * slot);
  endfunction

  function automatic logic [15:0] shadow_addr(int ch, int f, int slot);
    return 16'(32'h4000 + 32'h1000 * ch + 32'h200 * f + 4 * slot);
  endfunction

  function automatic logic [15:0] fsp_addr(int f, logic [15:0] offset);
    return 16'(32'(REG_FSP_BASE) + 32'(FSP_STRIDE) * f + 32'(offset));
  endfunction

  function automatic logic [15:0] dflt_addr(int f, int kind);
    return 16'(32'(REG_DFLT_BASE) + 32'h40 * f + 4 * kind);
  endfunction

  // Trim-bus word of one slot as the bus shows it
  function automatic logic [15:0] bus_word(int ch, int slot);
    int lane;
    int offset;
    lane   = slot / SLOTS_PER_LANE;
    offset = slot % SLOTS_PER_LANE;
    if (offset < 8) return trim_rd_dq[((ch*L+lane)*8+offset)*16+:16];
    if (offset < 16) return trim_wr_dq[((ch*L+lane)*8+offset-8)*16+:16];
    if (offset == SLOT_WL_DQS) return trim_wl_dqs[(ch*L+lane)*16+:16];
    if (offset == SLOT_GATE) return trim_gate[(ch*L+lane)*16+:16];
    if (offset == SLOT_RD_VREF) return {9'd0, trim_rd_vref[(ch*L+lane)*7+:7]};
    if (offset == SLOT_CA_DLY) return trim_ca_dly[ch*16+:16];
    return 16'hxxxx;
  endfunction

  function automatic bit slot_on_bus(int slot);
    int offset;
    offset = slot % SLOTS_PER_LANE;
    if (!slot_defined(slot)) return 0;
    return offset < 19 || (slot == SLOT_CA_DLY);
  endfunction

  function automatic logic [15:0] bus_value(logic [15:0] word, int slot);
    if (slot % SLOTS_PER_LANE == SLOT_RD_VREF) return {9'd0, word[6:0]};
    return word;
  endfunction

  function automatic void check_trim_bus_words(string what, logic [15:0] words[NUM_CH][SLOTS]);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_on_bus(slot) && bus_word(ch, slot) !== bus_value(words[ch][slot], slot))
          fail($sformatf(
               "%s: trim bus ch %0d slot %0d shows 0x%0h, expected 0x%0h",
               what,
               ch,
               slot,
               bus_word(
                   ch, slot
               ),
               bus_value(
                   words[ch][slot], slot
               )
               ));
      end
    end
  endfunction

  function automatic void check_trim_bus_reset();
    logic [15:0] words[NUM_CH][SLOTS];
    for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) words[ch][slot] = reset_word(slot);
    check_trim_bus_words("in reset", words);
  endfunction

  function automatic logic [L*16-1:0] channel_gates(logic [1:0] ch);
    if (int'(ch) >= NUM_CH) return 'x;
    return trim_gate[int'(ch)*L*16+:L*16];
  endfunction

  function automatic logic [15:0] gate_word(int ch, int lane);
    return trim_gate[(ch*L+lane)*16+:16];
  endfunction

  // ---------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------
  logic [    NUM_CH*16-1:0] snap_ca;
  logic [ NUM_LANES*16-1:0] snap_wl;
  logic [ NUM_LANES*16-1:0] snap_gate;
  logic [  NUM_LANES*7-1:0] snap_vref;
  logic [NUM_LANES*128-1:0] snap_rd;
  logic [NUM_LANES*128-1:0] snap_wr;

  function automatic void snapshot_trims();
    snap_ca   = trim_ca_dly;
    snap_wl   = trim_wl_dqs;
    snap_gate = trim_gate;
    snap_vref = trim_rd_vref;
    snap_rd   = trim_rd_dq;
    snap_wr   = trim_wr_dq;
  endfunction

  function automatic bit trims_unchanged();
    return snap_ca === trim_ca_dly && snap_wl === trim_wl_dqs && snap_gate === trim_gate &&
        snap_vref === trim_rd_vref && snap_rd === trim_rd_dq && snap_wr === trim_wr_dq;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!finished && max_cycles > 0 && cycle > max_cycles) begin
      fail($sformatf("watchdog: no end after %0d cycles", max_cycles));
      finish_test();
    end

    if (!rst_n) since_release <= 0;
    else if (since_release < 1000) since_release <= since_release + 1;

    // Inside reset, including the two synchronizer edges. The first edge is skipped because a
    // random start state can hold the synchronized reset low already, so no falling edge
    // resets the flops before that edge.
    if (cycle == 0) begin
    end else if (!rst_n || since_release < 2) begin
      if (apb_pready !== 1'b0) fail("apb_pready not low in reset");
      if (dfi_init_complete !== 1'b0) fail("dfi_init_complete not low in reset");
      if (dfi_phyupd_req !== '0) fail("dfi_phyupd_req not low in reset");
      if (dfi_ctrlupd_ack !== '0) fail("dfi_ctrlupd_ack not low in reset");
      if (cmd_req_valid !== 1'b0) fail("cmd_req_valid not low in reset");
      if (fault !== 1'b0) fail("fault not low in reset");
      if (irq !== 1'b0) fail("irq not low in reset");
      check_trim_bus_reset();
    end else begin
      if ($isunknown(
              {
                fault,
                irq,
                apb_pready,
                dfi_init_complete,
                dfi_phyupd_req,
                dfi_phyupd_type,
                dfi_ctrlupd_ack,
                cmd_req_valid
              }
          ))
        fail("control output unknown after reset");
      if ($isunknown({trim_ca_dly, trim_wl_dqs, trim_gate, trim_rd_vref, trim_rd_dq, trim_wr_dq}))
        fail("trim bus unknown after reset");
      if (apb_pready === 1'b1 && $isunknown({apb_prdata, apb_pslverr}))
        fail("APB read data or PSLVERR unknown with PREADY");
      if (cmd_req_valid === 1'b1 && $isunknown(
              {cmd_req_ch, cmd_req_op, cmd_req_mr_addr,
                                                 cmd_req_mr_opcode, cmd_req_last, cmd_req_data}
          ))
        fail("command payload unknown with cmd_req_valid");
      if (!fault_expected && fault !== 1'b0) fail("fault raised");
      if (dfi_phyupd_type !== '0) fail("dfi_phyupd_type not zero");
      // The acknowledge is a flop, so it may stay high for the first cycle without the request
      if ((dfi_ctrlupd_ack & ~prev_ctrlupd_req) != '0)
        fail("dfi_ctrlupd_ack without a request in the cycle before");
      if ((dfi_ctrlupd_ack & ~prev_ctrlupd_ack & ctrlupd_acked) != '0)
        fail("dfi_ctrlupd_ack raised a second time for one request");
      if (!ctrl_track_en && !ctrl_gate_req_en && (dfi_phyupd_req & ~prev_phyupd_req) != '0)
        fail("dfi_phyupd_req raised with CTRL.TRACK_EN clear and no gate request expected");
`ifndef MRW_GATE_LEVEL
      if (!fault_expected && dut.ls_safe_mismatch === 1'b1) fail("lockstep mismatch");

      // Training writes
      if (dut.eng_drv_trim_wr.valid === 1'b1) begin
        if (!trim_wr_allowed) fail("training trim write outside a training job");
        q_wr.push_back('{cycle: cycle, wr: dut.eng_drv_trim_wr});
      end
`endif

      // Command transfers
      if (cmd_req_valid === 1'b1 && !offer_pending) begin
        offer_cycle   <= cycle;
        offer_pending <= 1'b1;
      end
      if (dram_gate_valid) begin
        if (held_gate_skip) held_gate_skip = 0;
        else q_gate.push_back('{cycle: cycle, ch: dram_gate_ch, pass: dram_gate_pass});
      end
      if (cmd_req_valid === 1'b1 && cmd_req_ready === 1'b1) begin
        offer_pending <= 1'b0;
        if (!allowed_ops[cmd_req_op])
          fail($sformatf("unexpected command op %0d ch %0d", cmd_req_op, cmd_req_ch));
        // A command a stop left on offer belongs to no job, so the scoreboards never see it
        if (held_cmd_pending) begin
          held_cmd_pending = 0;
          held_cmd_taken   = cycle;
          held_gate_skip   = cmd_req_op == CMD_GATE_PROBE;
        end else begin
          q_cmd.push_back('{cycle: cycle, offer_cycle: offer_pending ? offer_cycle : cycle,
                          ch: cmd_req_ch, op: cmd_req_op, addr: cmd_req_mr_addr,
                          opcode: cmd_req_mr_opcode, gate: channel_gates(cmd_req_ch)});
        end
      end

      // Handshake rules of a frequency change
      if (freq_hs && dfi_init_complete && !prev_complete && dfi_init_start)
        fail("dfi_init_complete rose while dfi_init_start was high");
      if (dfi_init_complete && !prev_complete) complete_rise_cycle <= cycle;

      if (irq !== 1'b0 && irq !== 1'b1) fail("irq unknown");
    end
    prev_complete    <= (dfi_init_complete === 1'b1);
    prev_phyupd_req  <= dfi_phyupd_req;
    prev_ctrlupd_req <= rst_n ? dfi_ctrlupd_req : '0;
    prev_ctrlupd_ack <= rst_n ? dfi_ctrlupd_ack : '0;
    ctrlupd_acked    <= rst_n ? (ctrlupd_acked | dfi_ctrlupd_ack) & dfi_ctrlupd_req : '0;
  end

  // PHY update grant
  always @(negedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (dfi_phyupd_req[ch] === 1'b1 && $urandom_range(3) == 0) dfi_phyupd_ack[ch] <= 1'b1;
      else if (dfi_phyupd_req[ch] !== 1'b1) dfi_phyupd_ack[ch] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // APB DRIVER
  // ---------------------------------------------------------------------
  task automatic apb_idle_gap();
    int gap;
    gap = ($urandom_range(2) == 0) ? 0 : $urandom_range(apb_gap_max);
    repeat (gap) @(posedge clk);
  endtask

  // One transfer, started and ended on a rising edge
  task automatic apb_xfer_body(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                               input logic [3:0] strb, output logic [31:0] rdata,
                               output bit slverr, output int waits, output bit aborted);
    aborted = 0;
    waits   = 0;
    rdata   = '0;
    slverr  = 0;
    drv_apb_psel    = 1'b1;
    drv_apb_penable = 1'b0;
    drv_apb_pwrite  = write;
    drv_apb_paddr   = addr;
    drv_apb_pwdata  = write ? wdata : 32'($urandom);
    drv_apb_pstrb   = write ? strb : 4'h0;
    drv_apb_pprot   = 3'($urandom);
    @(posedge clk);
    if (!rst_n) aborted = 1;
    else drv_apb_penable = 1'b1;
    while (!aborted) begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1;
      end else if (apb_pready === 1'b1) begin
        break;
      end else begin
        if (apb_pready !== 1'b0) fail("apb_pready unknown in the access phase");
        waits++;
        if (waits > APB_MAX_WAITS) begin
          fail($sformatf("APB access to 0x%04h never completed", addr));
          aborted = 1;
        end
      end
    end
    if (!aborted) begin
      rdata  = apb_prdata;
      slverr = apb_pslverr;
    end
    drv_apb_psel    = 1'b0;
    drv_apb_penable = 1'b0;
  endtask

  // Transfers run in one server process, because the simulator used for line coverage
  // inlines every task at every call site and this one has several hundred.
  bit          apb_srv_busy;
  bit          apb_srv_write;
  logic [15:0] apb_srv_addr;
  logic [31:0] apb_srv_wdata;
  logic [ 3:0] apb_srv_strb;
  logic [31:0] apb_srv_rdata;
  bit          apb_srv_slverr;
  int          apb_srv_waits;
  bit          apb_srv_aborted;
  event        apb_srv_go;
  event        apb_srv_done;

  initial begin
    apb_srv_busy = 0;
    forever begin
      @(apb_srv_go);
      apb_xfer_body(apb_srv_write, apb_srv_addr, apb_srv_wdata, apb_srv_strb, apb_srv_rdata,
                    apb_srv_slverr, apb_srv_waits, apb_srv_aborted);
      ->apb_srv_done;
    end
  end

  task automatic apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                          output int waits, output bit aborted);
    wait (!apb_srv_busy);
    apb_srv_busy  = 1;
    apb_srv_write = write;
    apb_srv_addr  = addr;
    apb_srv_wdata = wdata;
    apb_srv_strb  = strb;
    ->apb_srv_go;
    @(apb_srv_done);
    rdata        = apb_srv_rdata;
    slverr       = apb_srv_slverr;
    waits        = apb_srv_waits;
    aborted      = apb_srv_aborted;
    apb_srv_busy = 0;
  endtask

  // Wait states against the access type of the address
  function automatic void check_waits(logic [15:0] addr, int waits, bit slverr);
    int access;
    if (addr[1:0] != 2'b00) return;
    access = mrw_model_reg_access(int'(addr));
    if (access == 7) begin
      if (!slverr && waits < 2)
        fail($sformatf(
             "shadow access 0x%04h done after %0d wait states, expected 2 or more", addr, waits));
    end else if (access >= 0) begin
      if (waits != 1)
        fail($sformatf("access 0x%04h took %0d wait states, expected 1", addr, waits));
    end
  endfunction

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit          slverr;
    int          waits;
    bit          aborted;
    apb_idle_gap();
    apb_xfer(1, addr, data, 4'hF, rdata, slverr, waits, aborted);
    if (aborted) return;
    if (slverr) fail($sformatf("write 0x%08h to 0x%04h: unexpected PSLVERR", data, addr));
    else void'(mrw_model_reg_write(int'(addr), int'(data), 32'hF));
    check_waits(addr, waits, slverr);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    bit slverr;
    int waits;
    bit aborted;
    apb_idle_gap();
    apb_xfer(0, addr, 32'h0, 4'h0, data, slverr, waits, aborted);
    if (aborted) return;
    if (slverr) fail($sformatf("read of 0x%04h: unexpected PSLVERR", addr));
    check_waits(addr, waits, slverr);
  endtask

  task automatic apb_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "%s (0x%04h): read 0x%08h, expected 0x%08h under mask 0x%08h",
           what,
           addr,
           data,
           expected,
           mask
           ));
  endtask

  // Transfer checked against the register model
  task automatic apb_model(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb, output bit aborted);
    logic [31:0] rdata;
    bit          slverr;
    int          waits;
    int          exp_err;
    int          exp_data;
    apb_idle_gap();
    apb_xfer(write, addr, wdata, strb, rdata, slverr, waits, aborted);
    if (aborted) return;
    if (write) begin
      exp_err = mrw_model_reg_write(int'(addr), int'(wdata), int'(strb));
      if (slverr != (exp_err != 0))
        fail($sformatf(
             "write 0x%08h strb %h to 0x%04h: PSLVERR %0d, expected %0d",
             wdata,
             strb,
             addr,
             slverr,
             exp_err
             ));
    end else begin
      exp_err = mrw_model_reg_read(int'(addr), exp_data);
      if (slverr != (exp_err != 0))
        fail($sformatf("read of 0x%04h: PSLVERR %0d, expected %0d", addr, slverr, exp_err));
      else if (!slverr && rdata !== 32'(exp_data))
        fail($sformatf("read of 0x%04h: 0x%08h, expected 0x%08h", addr, rdata, exp_data));
    end
    check_waits(addr, waits, slverr);
  endtask

  // ---------------------------------------------------------------------
  // RESET AND DFI CONTROLLER
  // ---------------------------------------------------------------------
  task automatic reset_dut(int cycles);
    sb_abort = 1;
    #3;
    rst_n = 1'b0;
    drv_apb_psel    = 1'b0;
    drv_apb_penable = 1'b0;
    drv_dfi_init_start = 1'b0;
    repeat (cycles) @(posedge clk);
    #4;
    rst_n = 1'b1;
    q_wr.delete();
    q_cmd.delete();
    q_gate.delete();
    sb_abort = 0;
    trim_wr_allowed = 0;
    freq_hs = 0;
    held_cmd_pending = 0;
    held_gate_skip = 0;
    // Two synchronizer edges
    @(posedge clk);
    @(posedge clk);
  endtask

  task automatic wait_init_done();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      apb_read(REG_STATUS, status);
      polls++;
    end while (status[0] !== 1'b1 && polls < SWEEP_CYCLES + 100);
    if (status[0] !== 1'b1) fail("STATUS.INIT_DONE never set");
  endtask

  task automatic wait_complete();
    while (dfi_init_complete !== 1'b1) @(posedge clk);
  endtask

  task automatic dfi_first_init(int f, int hold);
    drv_dfi_frequency  = 5'(f);
    drv_dfi_init_start = 1'b1;
    repeat (hold) @(posedge clk);
    drv_dfi_init_start = 1'b0;
    wait_complete();
  endtask

  // Frequency change up to the fall of dfi_init_start, before which nothing may move
  task automatic dfi_freq_start(int f, int hold);
    if (dfi_init_complete !== 1'b1) fail("frequency change started without dfi_init_complete");
    snapshot_trims();
    freq_hs = 1;
    drv_dfi_frequency = 5'(f);
    drv_dfi_init_start = 1'b1;
    @(posedge clk);
    // dfi_frequency counts only where dfi_init_start rose
    drv_dfi_frequency = 5'($urandom);
    @(posedge clk);
    if (dfi_init_complete !== 1'b0) fail("dfi_init_complete not dropped in the cycle after start");
    repeat (hold) begin
      @(posedge clk);
      if (cmd_req_valid !== 1'b0 && !held_cmd_pending)
        fail("command offered before dfi_init_start fell");
      if (!trims_unchanged()) fail("trim bus changed before dfi_init_start fell");
`ifndef MRW_GATE_LEVEL
      if (dut.eng_drv_trim_wr.valid === 1'b1) fail("training write before dfi_init_start fell");
`endif
      if (dfi_init_complete !== 1'b0) fail("dfi_init_complete high during the frequency change");
    end
    drv_dfi_init_start = 1'b0;
  endtask

  task automatic dfi_freq_end();
    wait_complete();
    @(posedge clk);
    freq_hs = 0;
  endtask

  // ---------------------------------------------------------------------
  // FIRMWARE
  // ---------------------------------------------------------------------
  task automatic choose_windows(int min_run);
    int lo_bound;
    for (int unit = 0; unit < NUM_LANES; unit++) begin
      int width;
      int kind;
      win_none[unit] = 0;
      kind = $urandom_range(9);
      kind = (kind == 0) ? 0 : (kind < 3) ? 1 : (kind < 7) ? 2 : 3;
      lo_bound = 2 * T;
      case (kind)
        0: width = min_run + $urandom_range(2);
        1: width = T / 2 + $urandom_range(T / 2);
        2: width = T + min_run + $urandom_range(2 * T);
        default: width = T + $urandom_range(T / 2);
      endcase
      if (kind == 3) win_lo[unit] = $urandom_range(5, 3) * T - width / 2;
      else win_lo[unit] = lo_bound + $urandom_range(3 * T);
      win_hi[unit] = win_lo[unit] + width - 1;
    end
    if (seed % 3 == 2) win_none[$urandom_range(NUM_LANES-1)] = 1;
    for (int unit = 0; unit < NUM_LANES; unit++)
      $display(
          "window ch %0d lane %0d: [%0d, %0d]%s",
          unit / L,
          unit % L,
          win_lo[unit],
          win_hi[unit],
          win_none[unit] ? " none" : ""
      );
  endtask

  task automatic load_mr_table();
    logic [7:0] used[$];
    for (int entry = 0; entry < 11; entry++) begin
      logic [7:0] addr;
      do addr = 8'($urandom); while (addr inside {used});
      used.push_back(addr);
      mrt_addr[entry]   = addr;
      mrt_opcode[entry] = 8'($urandom);
      apb_write(16'(REG_MRT_BASE + 4 * entry), {16'h0, mrt_addr[entry], mrt_opcode[entry]});
    end
    dram_cal_lo_addr  = mrt_addr[MRT_RDQCAL_LO];
    dram_cal_hi_addr  = mrt_addr[MRT_RDQCAL_HI];
    dram_cal_inv_addr = mrt_addr[MRT_RDQCAL_INV];
  endtask

  function automatic int pick_passes(int f);
    int choice;
    if ($value$plusargs("PASSES=%d", choice)) return choice;
    case ((seed + f) % 4)
      0: return 3;
      1: return 1;
      2: return 5;
      default: return 7;
    endcase
  endfunction

  // Gate-only training of set point f, with the coarse range over every window
  task automatic setup_set_point(int f);
    int lo_min;
    int hi_max;
    int start;
    int points;
    lo_min = 1 << 30;
    hi_max = 0;
    for (int unit = 0; unit < NUM_LANES; unit++) begin
      if (win_lo[unit] < lo_min) lo_min = win_lo[unit];
      if (win_hi[unit] > hi_max) hi_max = win_hi[unit];
    end
    start              = $urandom_range(lo_min - 1 > 2 * T - 1 ? 2 * T - 1 : lo_min - 1);
    points             = (hi_max + T - start) / T + 1 + $urandom_range(2);
    cfg_passes[f]      = pick_passes(f);
    cfg_settle[f]      = $urandom_range(16, 2);
    cfg_min_run[f]     = $urandom_range(10, 1);
    cfg_gate_start[f]  = {8'(start / T), 8'(start % T)};
    cfg_gate_points[f] = points;
    apb_write(fsp_addr(f, FSP_TRAIN_CFG), {8'h0, 8'(cfg_settle[f]), 5'h0, 3'(cfg_passes[f]), 8'h04
              });
    apb_write(fsp_addr(f, FSP_EYE_CFG), {16'h0, 8'(cfg_min_run[f]), 8'h08});
    apb_write(fsp_addr(f, FSP_GATE_CFG), {8'h0, 8'(points), cfg_gate_start[f]});

    // Defaults of the set point, some of them changed
    for (int kind = 0; kind < NUM_KINDS; kind++) dflt[f][kind] = KIND_RESET_VALUE[kind];
    if ($urandom_range(1) == 1) begin
      dflt[f][KIND_GATE] = {8'($urandom_range(6)), 8'($urandom_range(T - 1))};
      apb_write(dflt_addr(f, int'(KIND_GATE)), {16'h0, dflt[f][KIND_GATE]});
    end
    dflt[f][KIND_CA_VREF] = 16'($urandom_range(127));
    dflt[f][KIND_WR_VREF] = 16'($urandom_range(127));
    apb_write(dflt_addr(f, int'(KIND_CA_VREF)), {16'h0, dflt[f][KIND_CA_VREF]});
    apb_write(dflt_addr(f, int'(KIND_WR_VREF)), {16'h0, dflt[f][KIND_WR_VREF]});
    $display("set point %0d: passes %0d settle %0d min_run %0d gate_start 0x%04h points %0d", f,
             cfg_passes[f], cfg_settle[f], cfg_min_run[f], cfg_gate_start[f], points);
  endtask

  task automatic init_expectations();
    for (int f = 0; f < NUM_FSP; f++) begin
      exp_step_err[f] = 0;
      for (int ch = 0; ch < NUM_CH; ch++)
      for (int slot = 0; slot < SLOTS; slot++) begin
        exp_word[f][ch][slot]   = reset_word(slot);
        exp_shadow[f][ch][slot] = reset_word(slot);
      end
    end
  endtask

  function automatic void load_default_words(int f);
    for (int ch = 0; ch < NUM_CH; ch++)
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_defined(slot)) exp_word[f][ch][slot] = dflt[f][slot_kind(SLOT_W'(slot))];
      else exp_word[f][ch][slot] = 16'h0000;
    end
  endfunction

  // ---------------------------------------------------------------------
  // GATE TRAINING SCOREBOARD
  // ---------------------------------------------------------------------
  task automatic pop_wr(output wr_rec_t rec, output bit ok);
    ok = 0;
    while (q_wr.size() == 0) begin
      if (sb_abort) return;
      @(posedge clk);
    end
    rec = q_wr.pop_front();
    ok  = 1;
  endtask

  task automatic pop_cmd(output cmd_rec_t rec, output bit ok);
    ok = 0;
    while (q_cmd.size() == 0) begin
      if (sb_abort) return;
      @(posedge clk);
    end
    rec = q_cmd.pop_front();
    ok  = 1;
  endtask

  task automatic pop_gate(output gate_rec_t rec, output bit ok);
    ok = 0;
    while (q_gate.size() == 0) begin
      if (sb_abort) return;
      @(posedge clk);
    end
    rec = q_gate.pop_front();
    ok  = 1;
  endtask

  task automatic expect_mrw(int ch, int entry, logic [7:0] opcode, string what, output longint at,
                            output bit ok);
    cmd_rec_t rec;
    pop_cmd(rec, ok);
    at = rec.cycle;
    if (!ok) return;
    if (rec.op != CMD_MRW || rec.ch != 2'(ch) || rec.addr != mrt_addr[entry] ||
        rec.opcode != opcode) begin
      fail($sformatf(
           "%s: seen op %0d ch %0d addr 0x%02h opcode 0x%02h, expected MRW ch %0d addr 0x%02h opcode 0x%02h",
           what,
           rec.op,
           rec.ch,
           rec.addr,
           rec.opcode,
           ch,
           mrt_addr[entry],
           opcode
           ));
    end
  endtask

  task automatic expect_wr(int ch, int slot, int mode, int data, string what, output longint at,
                           output bit ok);
    wr_rec_t rec;
`ifdef MRW_GATE_LEVEL
    // The netlist has no trim-write port. The probe positions are checked on the trim bus
    // at every probe command, and the final words after the job.
    at = 0;
    ok = 1;
    return;
`endif
    pop_wr(rec, ok);
    at = rec.cycle;
    if (!ok) return;
    if (rec.wr.ch != 2'(ch) || int'(rec.wr.slot) != slot || int'(rec.wr.mode) != mode ||
        int'(rec.wr.data) != data) begin
      fail($sformatf(
           "%s: seen mode %0d ch %0d slot %0d data 0x%04h, expected mode %0d ch %0d slot %0d data 0x%04h",
           what,
           rec.wr.mode,
           rec.wr.ch,
           rec.wr.slot,
           rec.wr.data,
           mode,
           ch,
           slot,
           data
           ));
    end
  endtask

  // Gate step of every channel for set point f, compared with the model
  task automatic sb_train(int f);
    int        pos       [32];
    int        center    [32];
    int        dflt_words[32];
    int        slot      [32];
    int        mode      [32];
    int        data      [32];
    int        mask;
    int        uniform;
    int        count;
    int        found;
    int        probes;
    longint    at;
    longint    last_wr;
    longint    last_cmd;
    bit        ok;
    cmd_rec_t  cmd;
    gate_rec_t result;
    sb_done  = 0;
    last_cmd = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expect_mrw(ch, int'(MRT_RDQCAL_LO), mrt_opcode[MRT_RDQCAL_LO], "RDQCAL_LO MRW", at, ok);
      if (!ok) return;

      // Defaults as the trim bus shows them when the step starts
      for (int lane = 0; lane < 32; lane++) dflt_words[lane] = 0;
      for (int lane = 0; lane < L; lane++) begin
        dflt_words[lane] = int'(gate_word(ch, lane));
        check_eq($sformatf("ch %0d lane %0d gate default on the trim bus", ch, lane),
                 longint'(dflt_words[lane]), longint'(dflt[f][KIND_GATE]));
      end
      expect_mrw(ch, int'(MRT_RDQCAL_HI), mrt_opcode[MRT_RDQCAL_HI], "RDQCAL_HI MRW", at, ok);
      if (!ok) return;
      expect_mrw(ch, int'(MRT_RDQCAL_INV), mrt_opcode[MRT_RDQCAL_INV], "RDQCAL_INV MRW", at, ok);
      if (!ok) return;
      last_wr = at;

      mrw_model_eye_begin(L, (1 << L) - 1, int'(cfg_gate_start[f]), T, cfg_gate_points[f],
                          cfg_min_run[f], cfg_passes[f]);
      probes = 0;
      while (mrw_model_eye_next(
          pos, mask, uniform
      ) != 0) begin
        count = mrw_model_gate_probe_writes(L, uniform, mask, pos, slot, mode, data);
        for (int i = 0; i < count; i++) begin
          expect_wr(ch, slot[i], mode[i], data[i], $sformatf(
                    "f %0d ch %0d probe %0d write %0d", f, ch, probes, i), at, ok);
          if (!ok) return;
`ifndef MRW_GATE_LEVEL
          if (at <= last_wr && i > 0) fail("trim writes of one probe out of order");
`endif
          last_wr = at;
        end
        for (int p = 0; p < cfg_passes[f]; p++) begin
          pop_cmd(cmd, ok);
          if (!ok) return;
          if (cmd.op != CMD_GATE_PROBE || cmd.ch != 2'(ch))
            fail($sformatf(
                 "probe %0d command %0d: op %0d ch %0d, expected GATE_PROBE ch %0d",
                 probes,
                 p,
                 cmd.op,
                 cmd.ch,
                 ch
                 ));
          if (p == 0 && count > 0 && cmd.offer_cycle - last_wr < longint'(cfg_settle[f]))
            fail($sformatf(
                 "probe %0d: first command %0d cycles after the last trim write, SETTLE %0d",
                 probes,
                 cmd.offer_cycle - last_wr,
                 cfg_settle[f]
                 ));
          if (cmd.cycle < last_wr) fail("probe command before its trim writes");
          for (int lane = 0; lane < L; lane++) begin
            if (mask[lane] && cmd.gate[lane*16+:16] !== 16'(uniform ? pos[0] : pos[lane]))
              fail($sformatf(
                   "probe %0d command %0d: lane %0d gate trim 0x%04h, probe position 0x%04h",
                   probes,
                   p,
                   lane,
                   cmd.gate[lane*16+:16],
                   16'(uniform ? pos[0] : pos[lane])
                   ));
          end
          if (p > 0 && cmd.offer_cycle > last_cmd + 1)
            fail($sformatf(
                 "probe %0d command %0d offered %0d cycles after the previous transfer",
                 probes,
                 p,
                 cmd.offer_cycle - last_cmd
                 ));
          last_cmd = cmd.cycle;
          pop_gate(result, ok);
          if (!ok) return;
          mrw_model_eye_command(int'(result.pass));
        end
        probes++;
      end

      found = mrw_model_eye_result(center);
      count = mrw_model_gate_final_writes(L, found, center, dflt_words, slot, data);
      for (int i = 0; i < count; i++) begin
        expect_wr(ch, slot[i], int'(TWR_WORD), data[i], $sformatf(
                  "f %0d ch %0d final write %0d", f, ch, i), at, ok);
        if (!ok) return;
        exp_word[f][ch][slot[i]] = 16'(data[i]);
      end
      if ((found & ((1 << L) - 1)) != (1 << L) - 1) exp_step_err[f] = 1;
      $display("f %0d ch %0d: %0d probes, found mask 0x%0h", f, ch, probes, found);
      for (int lane = 0; lane < L; lane++)
      $display("  lane %0d: word 0x%04h", lane, exp_word[f][ch][lane*SLOTS_PER_LANE+SLOT_GATE]);
    end
    sb_done = 1;
  endtask

  // Training handshake with the scoreboard running beside it
  task automatic train_and_check(int f, bit first);
    trim_wr_allowed = 1;
    allowed_ops     = (16'(1) << CMD_MRW) | (16'(1) << CMD_GATE_PROBE);
    load_default_words(f);
    sb_done = 0;
    fork
      sb_train(f);
    join_none
    if (first) begin
      dfi_first_init(f, SWEEP_CYCLES + $urandom_range(20, 2));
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
    check_trained(f);
  endtask

  // Block state after training set point f
  task automatic check_trained(int f);
    logic [31:0] status;
    logic [31:0] irq_status;
    check_trim_bus_words($sformatf("after training set point %0d", f), exp_word[f]);
    check_windows(f);
    apb_expect(REG_SP_VALID, 32'(1) << f, 32'(1) << f, "SP_VALID");
    apb_expect(REG_TRAIN_STATUS, (32'(f) << 12) | ((exp_step_err[f] != 0) ? 32'h4 : 32'h0),
               32'h0000_77FF, "TRAIN_STATUS");
    apb_read(REG_STATUS, status);
    status = status & 32'h0000_0F0F;
    check_eq("STATUS", longint'(status), longint'({20'h0, 1'b1, 3'(f), 4'b0000, 4'b0001}));
    apb_read(REG_IRQ_STATUS, irq_status);
    check_eq("IRQ_STATUS", longint'(irq_status), (exp_step_err[f] != 0) ? 6 : 2);
    @(posedge clk);
    check_eq("irq output", longint'(irq), 1);
    apb_write(REG_IRQ_STATUS, 32'h3F);
    apb_expect(REG_IRQ_STATUS, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after clear");
    repeat (2) @(posedge clk);
    check_eq("irq output after clear", longint'(irq), 0);
  endtask

  // Active window and shadow window of set point f
  task automatic check_windows(int f);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (!slot_defined(slot)) continue;
        apb_expect(active_addr(ch, slot), {16'h0, exp_word[f][ch][slot]}, 32'hFFFF_FFFF, $sformatf(
                   "active ch %0d slot %0d", ch, slot));
        apb_expect(shadow_addr(ch, f, slot), {16'h0, exp_shadow[f][ch][slot]}, 32'hFFFF_FFFF,
                   $sformatf("shadow ch %0d f %0d slot %0d", ch, f, slot));
      end
    end
  endtask

  // Common start of the training tests
  task automatic boot_and_setup(int num_sets);
    dram_ready_pct  = $urandom_range(95, 20);
    dram_jitter_pct = $urandom_range(30);
    void'($value$plusargs("READY_PCT=%d", dram_ready_pct));
    void'($value$plusargs("JITTER_PCT=%d", dram_jitter_pct));
    $display("cmd_req_ready %0d%%, edge jitter %0d%%", dram_ready_pct, dram_jitter_pct);
    reset_dut($urandom_range(6, 3));
    wait_init_done();
    init_expectations();
    choose_windows(10);
    load_mr_table();
    for (int f = 0; f < num_sets; f++) setup_set_point(f);
    apb_write(REG_IRQ_ENABLE, 32'h3F);
  endtask

  // The netlist has no internal nets, so the feature files that reach into the design, and
  // those that depend on them, are left out of the gate-level build.
  `include "mrw_tb_tests.svh"
`ifndef MRW_GATE_LEVEL
  `include "mrw_tb_backdoor.svh"
  `include "mrw_tb_fault.svh"
  `include "mrw_tb_corner.svh"
  `include "mrw_tb_dfi.svh"
  `include "mrw_tb_shadow.svh"
  `include "mrw_tb_train.svh"
  `include "mrw_tb_rsp.svh"
  `include "mrw_tb_scrub.svh"
  `include "mrw_tb_drift.svh"
  `include "mrw_tb_track.svh"
  `include "mrw_tb_range.svh"
  `include "mrw_tb_track_step.svh"
  `include "mrw_tb_gate_job.svh"
  `include "mrw_tb_error_path.svh"
  `include "mrw_tb_restore.svh"
`endif

  // ---------------------------------------------------------------------
  // TEST CONTROL
  // ---------------------------------------------------------------------
  initial begin
    string dump_file;
    if ($value$plusargs("DUMP=%s", dump_file)) begin
      $dumpfile(dump_file);
      $dumpvars(0, mrw_tb);
    end
  end

  task automatic finish_test();
    finished = 1;
    errors += dram_errors;
    $display("simulated cycles: %0d", cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d check(s) failed", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  initial begin
    // With its initial-edge option the Verilator build clocks every flop once at time 0, on
    // the random start state. rst_n is low from time 0, so the device model takes its reset
    // branch there, and the bound checkers stay off until the reset has reached the flops.
    $assertoff(0, dut);
    rst_n              = 1'b0;
    apb_psel           = 1'b0;
    apb_penable        = 1'b0;
    apb_pwrite         = 1'b0;
    apb_paddr          = '0;
    apb_pwdata         = '0;
    apb_pstrb          = '0;
    apb_pprot          = '0;
    dfi_init_start     = 1'b0;
    dfi_frequency      = '0;
    drv_apb_psel       = 1'b0;
    drv_apb_penable    = 1'b0;
    drv_apb_pwrite     = 1'b0;
    drv_apb_paddr      = '0;
    drv_apb_pwdata     = '0;
    drv_apb_pstrb      = '0;
    drv_apb_pprot      = '0;
    drv_dfi_init_start = 1'b0;
    drv_dfi_frequency  = '0;
    dfi_phyupd_ack     = '0;
    dfi_ctrlupd_req    = '0;
    phy_gate_early     = '0;
    phy_gate_late      = '0;
    cycle              = 0;
    errors             = 0;
    since_release      = 0;
    finished           = 0;
    fault_expected     = 0;
    offer_pending      = 0;
    offer_cycle        = 0;
    trim_wr_allowed    = 0;
    allowed_ops        = '0;
    freq_hs            = 0;
    prev_complete      = 0;
    prev_phyupd_req    = '0;
    prev_ctrlupd_req   = '0;
    prev_ctrlupd_ack   = '0;
    ctrlupd_acked      = '0;
    traffic_stop       = 0;
    sb_abort           = 0;
    sb_done            = 0;
    ctrl_track_en      = 0;
    ctrl_gate_req_en   = 0;
    apb_gap_max        = 3;
    dram_ready_pct     = 70;
    dram_jitter_pct    = 20;
    dram_cal_lo_addr   = 8'h00;
    dram_cal_hi_addr   = 8'h00;
    dram_cal_inv_addr  = 8'h00;
    for (int unit = 0; unit < NUM_LANES; unit++) begin
      win_lo[unit]   = 0;
      win_hi[unit]   = -1;
      win_none[unit] = 1;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "gate_train";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    void'($urandom(seed));
    $display("test %s seed %0d NUM_CH %0d LANES_PER_CH %0d TAPS_PER_UI %0d NUM_FSP %0d", test_name,
             seed, NUM_CH, L, T, NUM_FSP);
    mrw_model_build(NUM_CH, L, T, NUM_FSP);
    mrw_model_reg_reset();

    // Reset held from time 0, checkers on once it has reached the flops
    #1;
    rst_n = 1'b0;
    #1;
    $asserton(0, dut);
    @(posedge clk);
    case (test_name)
      "reg_access":    test_reg_access();
      "reset_traffic": test_reset_traffic();
      "boot_random", "gate_train": test_gate_train();
      "freq_change":   test_freq_change();
      default: begin
        bit ran;
`ifdef MRW_GATE_LEVEL
        ran = 0;
`else
        fault_tests(test_name, ran);
        if (!ran) corner_tests(test_name, ran);
        if (!ran) dfi_tests(test_name, ran);
        if (!ran) shadow_tests(test_name, ran);
        if (!ran) train_tests(test_name, ran);
        if (!ran) rsp_tests(test_name, ran);
        if (!ran) scrub_tests(test_name, ran);
        if (!ran) drift_tests(test_name, ran);
        if (!ran) track_tests(test_name, ran);
        if (!ran) range_tests(test_name, ran);
        if (!ran) track_step_tests(test_name, ran);
        if (!ran) gate_job_tests(test_name, ran);
        if (!ran) error_path_tests(test_name, ran);
        if (!ran) restore_tests(test_name, ran);
`endif
        if (!ran) fail($sformatf("unknown test %s", test_name));
      end
    endcase
    repeat (10) @(posedge clk);
    finish_test();
  end

endmodule
