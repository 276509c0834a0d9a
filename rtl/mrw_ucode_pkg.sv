// Micro-instruction format and program ROM of the training sequencer.
package mrw_ucode_pkg;

  import mrw_pkg::*;

  // ---------------------------------------------------------------------
  // INSTRUCTION FORMAT
  // ---------------------------------------------------------------------
  localparam int unsigned UC_ADDR_W = 6;
  localparam int unsigned UC_DEPTH = 2 ** UC_ADDR_W;

  typedef logic [UC_ADDR_W-1:0] uc_addr_t;

  typedef enum logic [3:0] {
    OP_JOB_END    = 4'd0,   // job done pulse, back to idle
    OP_STEP_BEGIN = 4'd1,   // start step timer, or branch to target if the step is off
    OP_STEP_END   = 4'd2,
    OP_CH_LOOP    = 4'd3,   // next channel and branch to target, or fall through
    OP_JMP        = 4'd4,
    OP_TRD_LANES  = 4'd5,   // read the offset's word of every lane as its default
    OP_TRD_WORD   = 4'd6,   // read one channel word into the scratch word
    OP_MRW        = 4'd7,   // MR table read, then MRW of the entry
    OP_PAT_LOAD   = 4'd8,
    OP_EYE_START  = 4'd9,
    OP_EYE_WAIT   = 4'd10,  // wait for a probe, or branch to target when done
    OP_PROBE      = 4'd11,  // trim writes, settle, P commands, P results
    OP_EYE_WB     = 4'd12,  // centre or default per lane
    OP_WAIT       = 4'd13,  // SETTLE idle cycles
    OP_TWR        = 4'd14   // scratch word to the offset, mode from the instruction
  } uc_op_e;

  typedef enum logic [1:0] {
    PAT_NONE = 2'd0,
    PAT_LO   = 2'd1,
    PAT_HI   = 2'd2,
    PAT_INV  = 2'd3
  } uc_pat_e;

  typedef struct packed {
    uc_op_e               op;
    step_e                step;
    logic [4:0]           offset;  // slot offset inside a lane block
    logic [MRT_IDX_W-1:0] entry;
    cmd_op_e              cmd;
    trim_wr_mode_e        mode;
    uc_pat_e              pat;     // MRW opcode also kept as pattern byte
    logic                 vref;    // MRW opcode bits 6:0 from the scratch word
    uc_addr_t             target;
  } uc_inst_t;

  // ---------------------------------------------------------------------
  // ENTRY POINTS AND LABELS
  // ---------------------------------------------------------------------
  localparam uc_addr_t L_TRAIN = 6'd0;
  localparam uc_addr_t L_WL = 6'd2;
  localparam uc_addr_t L_GATE = 6'd4;
  localparam uc_addr_t L_GATE_WAIT = 6'd11;
  localparam uc_addr_t L_GATE_WB = 6'd14;
  localparam uc_addr_t L_RD_DQ = 6'd16;
  localparam uc_addr_t L_RD_2D = 6'd18;
  localparam uc_addr_t L_WR_DQ = 6'd20;
  localparam uc_addr_t L_WR_2D = 6'd22;
  localparam uc_addr_t L_OSC = 6'd24;
  localparam uc_addr_t L_CH_NEXT = 6'd26;
  localparam uc_addr_t L_RESTORE = 6'd28;

  // ---------------------------------------------------------------------
  // INSTRUCTION BUILDERS
  // ---------------------------------------------------------------------
  function automatic uc_inst_t uc_plain(input uc_op_e op);
    uc_inst_t inst;
    inst      = '0;
    inst.op   = op;
    inst.step = STEP_CA;
    inst.cmd  = CMD_MRW;
    inst.mode = TWR_WORD;
    inst.pat  = PAT_NONE;
    return inst;
  endfunction

  function automatic uc_inst_t uc_branch(input uc_op_e op, input uc_addr_t target);
    uc_inst_t inst;
    inst        = uc_plain(op);
    inst.target = target;
    return inst;
  endfunction

  function automatic uc_inst_t uc_step(input step_e step, input uc_addr_t skip);
    uc_inst_t inst;
    inst      = uc_branch(OP_STEP_BEGIN, skip);
    inst.step = step;
    return inst;
  endfunction

  function automatic uc_inst_t uc_slot(input uc_op_e op, input logic [4:0] offset);
    uc_inst_t inst;
    inst        = uc_plain(op);
    inst.offset = offset;
    return inst;
  endfunction

  function automatic uc_inst_t uc_mrw(input logic [MRT_IDX_W-1:0] entry, input uc_pat_e pat,
                                      input logic vref);
    uc_inst_t inst;
    inst       = uc_plain(OP_MRW);
    inst.entry = entry;
    inst.pat   = pat;
    inst.vref  = vref;
    return inst;
  endfunction

  function automatic uc_inst_t uc_probe(input logic [4:0] offset, input cmd_op_e cmd);
    uc_inst_t inst;
    inst     = uc_slot(OP_PROBE, offset);
    inst.cmd = cmd;
    return inst;
  endfunction

  // ---------------------------------------------------------------------
  // PROGRAM ROM
  // ---------------------------------------------------------------------
  // Addresses without an entry end the job.
  // verilog_format: off
  localparam uc_inst_t UCODE_ROM[UC_DEPTH] = '{
      // TRAIN, steps in bit order for one channel
      L_TRAIN: uc_step(STEP_CA, L_WL),
      L_TRAIN + 1: uc_plain(OP_STEP_END),
      L_WL: uc_step(STEP_WL, L_GATE),
      L_WL + 1: uc_plain(OP_STEP_END),

      // read gate step
      L_GATE: uc_step(STEP_GATE, L_RD_DQ),
      L_GATE + 1: uc_slot(OP_TRD_LANES, 5'(SLOT_GATE)),
      L_GATE + 2: uc_mrw(MRT_RDQCAL_LO, PAT_LO, 1'b0),
      L_GATE + 3: uc_mrw(MRT_RDQCAL_HI, PAT_HI, 1'b0),
      L_GATE + 4: uc_mrw(MRT_RDQCAL_INV, PAT_INV, 1'b0),
      L_GATE + 5: uc_plain(OP_PAT_LOAD),
      L_GATE + 6: uc_plain(OP_EYE_START),
      L_GATE_WAIT: uc_branch(OP_EYE_WAIT, L_GATE_WB),
      L_GATE_WAIT + 1: uc_probe(5'(SLOT_GATE), CMD_GATE_PROBE),
      L_GATE_WAIT + 2: uc_branch(OP_JMP, L_GATE_WAIT),
      L_GATE_WB: uc_slot(OP_EYE_WB, 5'(SLOT_GATE)),
      L_GATE_WB + 1: uc_plain(OP_STEP_END),

      // steps not built yet, an enabled one only runs its timer
      L_RD_DQ: uc_step(STEP_RD_DQ, L_RD_2D),
      L_RD_DQ + 1: uc_plain(OP_STEP_END),
      L_RD_2D: uc_step(STEP_RD_2D, L_WR_DQ),
      L_RD_2D + 1: uc_plain(OP_STEP_END),
      L_WR_DQ: uc_step(STEP_WR_DQ, L_WR_2D),
      L_WR_DQ + 1: uc_plain(OP_STEP_END),
      L_WR_2D: uc_step(STEP_WR_2D, L_OSC),
      L_WR_2D + 1: uc_plain(OP_STEP_END),
      L_OSC: uc_step(STEP_OSC, L_CH_NEXT),
      L_OSC + 1: uc_plain(OP_STEP_END),

      // next channel
      L_CH_NEXT: uc_branch(OP_CH_LOOP, L_TRAIN),
      L_CH_NEXT + 1: uc_plain(OP_JOB_END),

      // RESTORE, CA Vref then write Vref of each channel
      L_RESTORE: uc_slot(OP_TRD_WORD, 5'(SLOT_CA_VREF)),
      L_RESTORE + 1: uc_mrw(MRT_CA_VREF, PAT_NONE, 1'b1),
      L_RESTORE + 2: uc_slot(OP_TRD_WORD, 5'(SLOT_WR_VREF)),
      L_RESTORE + 3: uc_mrw(MRT_WR_VREF, PAT_NONE, 1'b1),
      L_RESTORE + 4: uc_branch(OP_CH_LOOP, L_RESTORE),
      L_RESTORE + 5: uc_plain(OP_WAIT),
      L_RESTORE + 6: uc_plain(OP_JOB_END),
      default: uc_plain(OP_JOB_END)
  };
  // verilog_format: on

endpackage
