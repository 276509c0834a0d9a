// Micro-instruction format and program ROM of the training sequencer.
package mrw_ucode_pkg;

  import mrw_pkg::*;

  // ---------------------------------------------------------------------
  // INSTRUCTION FORMAT
  // ---------------------------------------------------------------------
  localparam int unsigned UC_ADDR_W = 8;
  localparam int unsigned UC_DEPTH = 2 ** UC_ADDR_W;

  typedef logic [UC_ADDR_W-1:0] uc_addr_t;

  typedef enum logic [4:0] {
    OP_JOB_END      = 5'd0,   // job done pulse, or the oscillator job's done pulse
    OP_STEP_BEGIN   = 5'd1,   // start step timer, or branch to target if the step is off
    OP_STEP_END     = 5'd2,
    OP_CH_LOOP      = 5'd3,   // next channel and branch to target, or fall through
    OP_JMP          = 5'd4,
    OP_TRD_UNITS    = 5'd5,   // read the word of every unit as its default
    OP_TRD_WORD     = 5'd6,   // read one channel word into the scratch word
    OP_MRW          = 5'd7,   // MR table read, then MRW of the entry
    OP_PAT_LOAD     = 5'd8,
    OP_EYE_START    = 5'd9,   // search over the units, step settings
    OP_EYE_WAIT     = 5'd10,  // wait for a probe, or branch to target when done
    OP_PROBE        = 5'd11,  // trim writes, settle, P passes, P results
    OP_EYE_WB       = 5'd12,  // centre or left edge per unit, or its default
    OP_WAIT         = 5'd13,  // SETTLE or OSC_RUNTIME idle cycles
    OP_TWR          = 5'd14,  // scratch word to the offset, mode from the instruction
    OP_TRD_VREF     = 5'd15,  // read the Vref word of every group as its default
    OP_VREF_START   = 5'd16,
    OP_VREF_WAIT    = 5'd17,  // wait for a grid point, or branch to target when done
    OP_VREF_TWR     = 5'd18,  // receiver Vref writes of the point
    OP_VREF_CODE    = 5'd19,  // group 0 code of the point into the scratch word
    OP_VREF_ACK     = 5'd20,  // point taken, its search starts
    OP_VREF_WB      = 5'd21,  // chosen code or default per group
    OP_CMD          = 5'd22,  // command without MR table entry
    OP_MRR          = 5'd23,  // MR table read, MRR, response byte kept
    OP_OSC_WORD     = 5'd24,  // {1, count} into the scratch word
    OP_CH_FIRST     = 5'd25,  // back to channel 0
    OP_FIX_START    = 5'd26,  // oscillator correction of the closing pass and its writes
    OP_EYE_RECENTER = 5'd28,  // fine scans around the unit defaults
    OP_TRACK_ON     = 5'd29,  // gate tracking of the channel for the rest of the job
    OP_STEP_FIXED   = 5'd30   // start step timer whatever STEP_EN holds
  } uc_op_e;

  typedef enum logic [1:0] {
    PAT_NONE = 2'd0,
    PAT_LO   = 2'd1,  // also the low count byte of OP_MRR
    PAT_HI   = 2'd2,  // also the high count byte of OP_MRR
    PAT_INV  = 2'd3
  } uc_pat_e;

  // Units of a search and the slots they own
  typedef enum logic [1:0] {
    UNITS_ONE   = 2'd0,  // unit 0, lane 0 slot
    UNITS_LANES = 2'd1,  // unit l is lane l
    UNITS_BITS  = 2'd2   // unit u is DQ u, bit u % 8 of lane u / 8
  } uc_units_e;

  // Word of each unit in a write-back walk
  typedef enum logic [1:0] {
    WALK_EYE        = 2'd0,  // centre or left edge, or the unit's default
    WALK_VREF_POINT = 2'd1,  // receiver Vref code of a grid point
    WALK_VREF       = 2'd2   // chosen Vref code, or the group's default code
  } uc_walk_e;

  // Where a trim read lands
  typedef enum logic [1:0] {
    DST_UNIT    = 2'd0,   // default of a unit
    DST_VREF    = 2'd1,   // default Vref word of a group, or a lane's WR_OFS word
    DST_SCRATCH = 2'd2
  } uc_dst_e;

  typedef enum logic {
    WAIT_SETTLE = 1'b0,
    WAIT_OSC    = 1'b1
  } uc_wait_e;

  typedef struct packed {
    uc_op_e               op;
    step_e                step;
    logic [4:0]           offset;     // slot offset inside a lane block
    uc_units_e            unit_set;
    logic [MRT_IDX_W-1:0] entry;
    cmd_op_e              cmd;        // CMD_FIFO_WR stands for a FIFO pass
    trim_wr_mode_e        mode;
    uc_pat_e              pat;        // MRW opcode also kept as pattern byte
    logic                 vref;       // MRW opcode bits 6:0 from the scratch word
    logic                 left_edge;  // OP_EYE_WB writes the left edge
    uc_wait_e             wait_for;
    uc_addr_t             target;
  } uc_inst_t;

  // Slot of unit u of a search
  function automatic logic [SLOT_W-1:0] unit_slot(input uc_units_e unit_set, input logic [4:0] unit,
                                                  input logic [4:0] offset);
    unique case (unit_set)
      UNITS_LANES: return {unit[LANE_W-1:0], offset};
      UNITS_BITS:  return {unit[LANE_W+2:3], offset + {2'b00, unit[2:0]}};
      default:     return {LANE_W'(0), offset};
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // ENTRY POINTS AND LABELS
  // ---------------------------------------------------------------------
  localparam uc_addr_t L_TRAIN = 8'd0;
  localparam uc_addr_t L_CA_WAIT = 8'd6;
  localparam uc_addr_t L_CA_WB = 8'd9;
  localparam uc_addr_t L_WL = 8'd12;
  localparam uc_addr_t L_WL_WAIT = 8'd16;
  localparam uc_addr_t L_WL_WB = 8'd19;
  localparam uc_addr_t L_GATE = 8'd22;
  localparam uc_addr_t L_GATE_WAIT = 8'd29;
  localparam uc_addr_t L_GATE_WB = 8'd32;
  localparam uc_addr_t L_RD_DQ = 8'd34;
  localparam uc_addr_t L_RD_DQ_WAIT = 8'd41;
  localparam uc_addr_t L_RD_DQ_WB = 8'd44;
  localparam uc_addr_t L_RD_2D = 8'd46;
  localparam uc_addr_t L_RD_POINT = 8'd54;
  localparam uc_addr_t L_RD_POINT_WAIT = 8'd57;
  localparam uc_addr_t L_RD_FINAL = 8'd60;
  localparam uc_addr_t L_RD_FINAL_WAIT = 8'd62;
  localparam uc_addr_t L_RD_FINAL_WB = 8'd65;
  localparam uc_addr_t L_WR_DQ = 8'd67;
  localparam uc_addr_t L_WR_DQ_WAIT = 8'd70;
  localparam uc_addr_t L_WR_DQ_WB = 8'd73;
  localparam uc_addr_t L_WR_2D = 8'd75;
  localparam uc_addr_t L_WR_POINT = 8'd79;
  localparam uc_addr_t L_WR_POINT_WAIT = 8'd84;
  localparam uc_addr_t L_WR_FINAL = 8'd87;
  localparam uc_addr_t L_WR_FINAL_WAIT = 8'd91;
  localparam uc_addr_t L_WR_FINAL_WB = 8'd94;
  localparam uc_addr_t L_OSC = 8'd96;
  localparam uc_addr_t L_CH_NEXT = 8'd104;
  localparam uc_addr_t L_CLOSE = 8'd105;
  localparam uc_addr_t L_CLOSE_CH = 8'd107;
  localparam uc_addr_t L_CLOSE_WAIT = 8'd114;
  localparam uc_addr_t L_CLOSE_WB = 8'd117;
  localparam uc_addr_t L_CLOSE_OSC = 8'd121;
  localparam uc_addr_t L_CLOSE_START = 8'd123;
  localparam uc_addr_t L_CLOSE_READ = 8'd127;
  localparam uc_addr_t L_TRAIN_END = 8'd138;
  localparam uc_addr_t L_RESTORE = 8'd140;
  localparam uc_addr_t L_RESTORE_CH = 8'd141;
  localparam uc_addr_t L_DRIFT_START = 8'd150;
  localparam uc_addr_t L_DRIFT_READ = 8'd152;

  // ---------------------------------------------------------------------
  // INSTRUCTION BUILDERS
  // ---------------------------------------------------------------------
  function automatic uc_inst_t uc_plain(input uc_op_e op);
    uc_inst_t inst;
    inst          = '0;
    inst.op       = op;
    inst.step     = STEP_CA;
    inst.unit_set = UNITS_ONE;
    inst.cmd      = CMD_MRW;
    inst.mode     = TWR_WORD;
    inst.pat      = PAT_NONE;
    inst.wait_for = WAIT_SETTLE;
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

  function automatic uc_inst_t uc_fixed_step(input step_e step);
    uc_inst_t inst;
    inst      = uc_plain(OP_STEP_FIXED);
    inst.step = step;
    return inst;
  endfunction

  function automatic uc_inst_t uc_slot(input uc_op_e op, input logic [4:0] offset);
    uc_inst_t inst;
    inst        = uc_plain(op);
    inst.offset = offset;
    return inst;
  endfunction

  function automatic uc_inst_t uc_units(input uc_op_e op, input uc_units_e unit_set,
                                        input logic [4:0] offset);
    uc_inst_t inst;
    inst          = uc_slot(op, offset);
    inst.unit_set = unit_set;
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

  function automatic uc_inst_t uc_mrr(input logic [MRT_IDX_W-1:0] entry, input uc_pat_e pat);
    uc_inst_t inst;
    inst       = uc_plain(OP_MRR);
    inst.entry = entry;
    inst.pat   = pat;
    return inst;
  endfunction

  function automatic uc_inst_t uc_probe(input uc_units_e unit_set, input logic [4:0] offset,
                                        input cmd_op_e cmd);
    uc_inst_t inst;
    inst     = uc_units(OP_PROBE, unit_set, offset);
    inst.cmd = cmd;
    return inst;
  endfunction

  function automatic uc_inst_t uc_eye_wb(input uc_units_e unit_set, input logic [4:0] offset,
                                         input logic left_edge);
    uc_inst_t inst;
    inst           = uc_units(OP_EYE_WB, unit_set, offset);
    inst.left_edge = left_edge;
    return inst;
  endfunction

  function automatic uc_inst_t uc_wait(input uc_wait_e wait_for);
    uc_inst_t inst;
    inst          = uc_plain(OP_WAIT);
    inst.wait_for = wait_for;
    return inst;
  endfunction

  function automatic uc_inst_t uc_cmd(input cmd_op_e cmd);
    uc_inst_t inst;
    inst     = uc_plain(OP_CMD);
    inst.cmd = cmd;
    return inst;
  endfunction

  function automatic uc_inst_t uc_twr(input logic [4:0] offset, input trim_wr_mode_e mode);
    uc_inst_t inst;
    inst      = uc_slot(OP_TWR, offset);
    inst.mode = mode;
    return inst;
  endfunction

  // ---------------------------------------------------------------------
  // PROGRAM ROM
  // ---------------------------------------------------------------------
  // Addresses without an entry end the job.
  // verilog_format: off
  localparam uc_inst_t UCODE_ROM[UC_DEPTH] = '{
      // CA training at the CA Vref of the active word
      L_TRAIN: uc_step(STEP_CA, L_WL),
      L_TRAIN + 1: uc_units(OP_TRD_UNITS, UNITS_ONE, 5'(SLOT_CA_DLY)),
      L_TRAIN + 2: uc_mrw(MRT_CBT_ENTER, PAT_NONE, 1'b0),
      L_TRAIN + 3: uc_slot(OP_TRD_WORD, 5'(SLOT_CA_VREF)),
      L_TRAIN + 4: uc_mrw(MRT_CA_VREF, PAT_NONE, 1'b1),
      L_TRAIN + 5: uc_units(OP_EYE_START, UNITS_ONE, 5'(SLOT_CA_DLY)),
      L_CA_WAIT: uc_branch(OP_EYE_WAIT, L_CA_WB),
      L_CA_WAIT + 1: uc_probe(UNITS_ONE, 5'(SLOT_CA_DLY), CMD_CBT_PAT),
      L_CA_WAIT + 2: uc_branch(OP_JMP, L_CA_WAIT),
      L_CA_WB: uc_eye_wb(UNITS_ONE, 5'(SLOT_CA_DLY), 1'b0),
      L_CA_WB + 1: uc_mrw(MRT_CBT_EXIT, PAT_NONE, 1'b0),
      L_CA_WB + 2: uc_plain(OP_STEP_END),

      // write leveling, left edge of the DQS feedback
      L_WL: uc_step(STEP_WL, L_GATE),
      L_WL + 1: uc_units(OP_TRD_UNITS, UNITS_LANES, 5'(SLOT_WL_DQS)),
      L_WL + 2: uc_mrw(MRT_WL_ENTER, PAT_NONE, 1'b0),
      L_WL + 3: uc_units(OP_EYE_START, UNITS_LANES, 5'(SLOT_WL_DQS)),
      L_WL_WAIT: uc_branch(OP_EYE_WAIT, L_WL_WB),
      L_WL_WAIT + 1: uc_probe(UNITS_LANES, 5'(SLOT_WL_DQS), CMD_WL_PULSE),
      L_WL_WAIT + 2: uc_branch(OP_JMP, L_WL_WAIT),
      L_WL_WB: uc_eye_wb(UNITS_LANES, 5'(SLOT_WL_DQS), 1'b1),
      L_WL_WB + 1: uc_mrw(MRT_WL_EXIT, PAT_NONE, 1'b0),
      L_WL_WB + 2: uc_plain(OP_STEP_END),

      // read gate
      L_GATE: uc_step(STEP_GATE, L_RD_DQ),
      L_GATE + 1: uc_units(OP_TRD_UNITS, UNITS_LANES, 5'(SLOT_GATE)),
      L_GATE + 2: uc_mrw(MRT_RDQCAL_LO, PAT_LO, 1'b0),
      L_GATE + 3: uc_mrw(MRT_RDQCAL_HI, PAT_HI, 1'b0),
      L_GATE + 4: uc_mrw(MRT_RDQCAL_INV, PAT_INV, 1'b0),
      L_GATE + 5: uc_plain(OP_PAT_LOAD),
      L_GATE + 6: uc_units(OP_EYE_START, UNITS_LANES, 5'(SLOT_GATE)),
      L_GATE_WAIT: uc_branch(OP_EYE_WAIT, L_GATE_WB),
      L_GATE_WAIT + 1: uc_probe(UNITS_LANES, 5'(SLOT_GATE), CMD_GATE_PROBE),
      L_GATE_WAIT + 2: uc_branch(OP_JMP, L_GATE_WAIT),
      L_GATE_WB: uc_eye_wb(UNITS_LANES, 5'(SLOT_GATE), 1'b0),
      L_GATE_WB + 1: uc_plain(OP_STEP_END),

      // read DQ deskew
      L_RD_DQ: uc_step(STEP_RD_DQ, L_RD_2D),
      L_RD_DQ + 1: uc_units(OP_TRD_UNITS, UNITS_BITS, 5'(SLOT_RD_DQ0)),
      L_RD_DQ + 2: uc_mrw(MRT_RDQCAL_LO, PAT_LO, 1'b0),
      L_RD_DQ + 3: uc_mrw(MRT_RDQCAL_HI, PAT_HI, 1'b0),
      L_RD_DQ + 4: uc_mrw(MRT_RDQCAL_INV, PAT_INV, 1'b0),
      L_RD_DQ + 5: uc_plain(OP_PAT_LOAD),
      L_RD_DQ + 6: uc_units(OP_EYE_START, UNITS_BITS, 5'(SLOT_RD_DQ0)),
      L_RD_DQ_WAIT: uc_branch(OP_EYE_WAIT, L_RD_DQ_WB),
      L_RD_DQ_WAIT + 1: uc_probe(UNITS_BITS, 5'(SLOT_RD_DQ0), CMD_RDQ_CAL),
      L_RD_DQ_WAIT + 2: uc_branch(OP_JMP, L_RD_DQ_WAIT),
      L_RD_DQ_WB: uc_eye_wb(UNITS_BITS, 5'(SLOT_RD_DQ0), 1'b0),
      L_RD_DQ_WB + 1: uc_plain(OP_STEP_END),

      // read 2D, receiver Vref per lane
      L_RD_2D: uc_step(STEP_RD_2D, L_WR_DQ),
      L_RD_2D + 1: uc_units(OP_TRD_UNITS, UNITS_BITS, 5'(SLOT_RD_DQ0)),
      L_RD_2D + 2: uc_units(OP_TRD_VREF, UNITS_LANES, 5'(SLOT_RD_VREF)),
      L_RD_2D + 3: uc_mrw(MRT_RDQCAL_LO, PAT_LO, 1'b0),
      L_RD_2D + 4: uc_mrw(MRT_RDQCAL_HI, PAT_HI, 1'b0),
      L_RD_2D + 5: uc_mrw(MRT_RDQCAL_INV, PAT_INV, 1'b0),
      L_RD_2D + 6: uc_plain(OP_PAT_LOAD),
      L_RD_2D + 7: uc_units(OP_VREF_START, UNITS_LANES, 5'(SLOT_RD_VREF)),
      L_RD_POINT: uc_branch(OP_VREF_WAIT, L_RD_FINAL),
      L_RD_POINT + 1: uc_slot(OP_VREF_TWR, 5'(SLOT_RD_VREF)),
      L_RD_POINT + 2: uc_plain(OP_VREF_ACK),
      L_RD_POINT_WAIT: uc_branch(OP_EYE_WAIT, L_RD_POINT),
      L_RD_POINT_WAIT + 1: uc_probe(UNITS_BITS, 5'(SLOT_RD_DQ0), CMD_RDQ_CAL),
      L_RD_POINT_WAIT + 2: uc_branch(OP_JMP, L_RD_POINT_WAIT),
      L_RD_FINAL: uc_units(OP_VREF_WB, UNITS_LANES, 5'(SLOT_RD_VREF)),
      L_RD_FINAL + 1: uc_units(OP_EYE_START, UNITS_BITS, 5'(SLOT_RD_DQ0)),
      L_RD_FINAL_WAIT: uc_branch(OP_EYE_WAIT, L_RD_FINAL_WB),
      L_RD_FINAL_WAIT + 1: uc_probe(UNITS_BITS, 5'(SLOT_RD_DQ0), CMD_RDQ_CAL),
      L_RD_FINAL_WAIT + 2: uc_branch(OP_JMP, L_RD_FINAL_WAIT),
      L_RD_FINAL_WB: uc_eye_wb(UNITS_BITS, 5'(SLOT_RD_DQ0), 1'b0),
      L_RD_FINAL_WB + 1: uc_plain(OP_STEP_END),

      // write DQ eye through the DRAM FIFO
      L_WR_DQ: uc_step(STEP_WR_DQ, L_WR_2D),
      L_WR_DQ + 1: uc_units(OP_TRD_UNITS, UNITS_BITS, 5'(SLOT_WR_DQ0)),
      L_WR_DQ + 2: uc_units(OP_EYE_START, UNITS_BITS, 5'(SLOT_WR_DQ0)),
      L_WR_DQ_WAIT: uc_branch(OP_EYE_WAIT, L_WR_DQ_WB),
      L_WR_DQ_WAIT + 1: uc_probe(UNITS_BITS, 5'(SLOT_WR_DQ0), CMD_FIFO_WR),
      L_WR_DQ_WAIT + 2: uc_branch(OP_JMP, L_WR_DQ_WAIT),
      L_WR_DQ_WB: uc_eye_wb(UNITS_BITS, 5'(SLOT_WR_DQ0), 1'b0),
      L_WR_DQ_WB + 1: uc_plain(OP_STEP_END),

      // write 2D, DRAM write Vref of the channel
      L_WR_2D: uc_step(STEP_WR_2D, L_OSC),
      L_WR_2D + 1: uc_units(OP_TRD_UNITS, UNITS_BITS, 5'(SLOT_WR_DQ0)),
      L_WR_2D + 2: uc_units(OP_TRD_VREF, UNITS_ONE, 5'(SLOT_WR_VREF)),
      L_WR_2D + 3: uc_units(OP_VREF_START, UNITS_ONE, 5'(SLOT_WR_VREF)),
      L_WR_POINT: uc_branch(OP_VREF_WAIT, L_WR_FINAL),
      L_WR_POINT + 1: uc_plain(OP_VREF_CODE),
      L_WR_POINT + 2: uc_mrw(MRT_WR_VREF, PAT_NONE, 1'b1),
      L_WR_POINT + 3: uc_wait(WAIT_SETTLE),
      L_WR_POINT + 4: uc_plain(OP_VREF_ACK),
      L_WR_POINT_WAIT: uc_branch(OP_EYE_WAIT, L_WR_POINT),
      L_WR_POINT_WAIT + 1: uc_probe(UNITS_BITS, 5'(SLOT_WR_DQ0), CMD_FIFO_WR),
      L_WR_POINT_WAIT + 2: uc_branch(OP_JMP, L_WR_POINT_WAIT),
      L_WR_FINAL: uc_units(OP_VREF_WB, UNITS_ONE, 5'(SLOT_WR_VREF)),
      L_WR_FINAL + 1: uc_mrw(MRT_WR_VREF, PAT_NONE, 1'b1),
      L_WR_FINAL + 2: uc_wait(WAIT_SETTLE),
      L_WR_FINAL + 3: uc_units(OP_EYE_START, UNITS_BITS, 5'(SLOT_WR_DQ0)),
      L_WR_FINAL_WAIT: uc_branch(OP_EYE_WAIT, L_WR_FINAL_WB),
      L_WR_FINAL_WAIT + 1: uc_probe(UNITS_BITS, 5'(SLOT_WR_DQ0), CMD_FIFO_WR),
      L_WR_FINAL_WAIT + 2: uc_branch(OP_JMP, L_WR_FINAL_WAIT),
      L_WR_FINAL_WB: uc_eye_wb(UNITS_BITS, 5'(SLOT_WR_DQ0), 1'b0),
      L_WR_FINAL_WB + 1: uc_plain(OP_STEP_END),

      // oscillator baseline
      L_OSC: uc_step(STEP_OSC, L_CH_NEXT),
      L_OSC + 1: uc_cmd(CMD_OSC_START),
      L_OSC + 2: uc_wait(WAIT_OSC),
      L_OSC + 3: uc_mrr(MRT_OSC_LSB, PAT_LO),
      L_OSC + 4: uc_mrr(MRT_OSC_MSB, PAT_HI),
      L_OSC + 5: uc_plain(OP_OSC_WORD),
      L_OSC + 6: uc_twr(5'(SLOT_OSC_BASE), TWR_WORD),
      L_OSC + 7: uc_plain(OP_STEP_END),

      // next channel
      L_CH_NEXT: uc_branch(OP_CH_LOOP, L_TRAIN),

      // Closing pass when OSC is on. The gate of every channel is re-centred and
      // then followed by gate tracking, and the oscillators of all channels run
      // together at the end. The calibration pattern is sent again, because a
      // restore or a job without the read steps has not set it in the DRAM.
      L_CLOSE: uc_step(STEP_OSC, L_TRAIN_END),
      L_CLOSE + 1: uc_plain(OP_CH_FIRST),
      L_CLOSE_CH: uc_step(STEP_OSC, L_TRAIN_END),
      L_CLOSE_CH + 1: uc_units(OP_TRD_UNITS, UNITS_LANES, 5'(SLOT_GATE)),
      L_CLOSE_CH + 2: uc_mrw(MRT_RDQCAL_LO, PAT_LO, 1'b0),
      L_CLOSE_CH + 3: uc_mrw(MRT_RDQCAL_HI, PAT_HI, 1'b0),
      L_CLOSE_CH + 4: uc_mrw(MRT_RDQCAL_INV, PAT_INV, 1'b0),
      L_CLOSE_CH + 5: uc_plain(OP_PAT_LOAD),
      L_CLOSE_CH + 6: uc_units(OP_EYE_RECENTER, UNITS_LANES, 5'(SLOT_GATE)),
      L_CLOSE_WAIT: uc_branch(OP_EYE_WAIT, L_CLOSE_WB),
      L_CLOSE_WAIT + 1: uc_probe(UNITS_LANES, 5'(SLOT_GATE), CMD_GATE_PROBE),
      L_CLOSE_WAIT + 2: uc_branch(OP_JMP, L_CLOSE_WAIT),
      L_CLOSE_WB: uc_eye_wb(UNITS_LANES, 5'(SLOT_GATE), 1'b0),
      L_CLOSE_WB + 1: uc_plain(OP_TRACK_ON),
      L_CLOSE_WB + 2: uc_plain(OP_STEP_END),
      L_CLOSE_WB + 3: uc_branch(OP_CH_LOOP, L_CLOSE_CH),

      // oscillators of all channels
      L_CLOSE_OSC: uc_step(STEP_OSC, L_TRAIN_END),
      L_CLOSE_OSC + 1: uc_plain(OP_CH_FIRST),
      L_CLOSE_START: uc_cmd(CMD_OSC_START),
      L_CLOSE_START + 1: uc_branch(OP_CH_LOOP, L_CLOSE_START),
      L_CLOSE_START + 2: uc_wait(WAIT_OSC),
      L_CLOSE_START + 3: uc_plain(OP_CH_FIRST),
      L_CLOSE_READ: uc_step(STEP_OSC, L_TRAIN_END),
      L_CLOSE_READ + 1: uc_slot(OP_TRD_WORD, 5'(SLOT_OSC_BASE)),
      L_CLOSE_READ + 2: uc_units(OP_TRD_UNITS, UNITS_BITS, 5'(SLOT_WR_DQ0)),
      L_CLOSE_READ + 3: uc_units(OP_TRD_VREF, UNITS_LANES, 5'(SLOT_WR_OFS)),
      L_CLOSE_READ + 4: uc_mrr(MRT_OSC_LSB, PAT_LO),
      L_CLOSE_READ + 5: uc_mrr(MRT_OSC_MSB, PAT_HI),
      L_CLOSE_READ + 6: uc_plain(OP_FIX_START),
      L_CLOSE_READ + 7: uc_plain(OP_OSC_WORD),
      L_CLOSE_READ + 8: uc_twr(5'(SLOT_OSC_BASE), TWR_WORD),
      L_CLOSE_READ + 9: uc_plain(OP_STEP_END),
      L_CLOSE_READ + 10: uc_branch(OP_CH_LOOP, L_CLOSE_READ),
      L_TRAIN_END: uc_plain(OP_JOB_END),

      // RESTORE, CA Vref then write Vref of each channel, then the closing pass
      // The MRWs of every channel and their settle are one step under the step limit.
      L_RESTORE: uc_fixed_step(STEP_OSC),
      L_RESTORE_CH: uc_slot(OP_TRD_WORD, 5'(SLOT_CA_VREF)),
      L_RESTORE_CH + 1: uc_mrw(MRT_CA_VREF, PAT_NONE, 1'b1),
      L_RESTORE_CH + 2: uc_slot(OP_TRD_WORD, 5'(SLOT_WR_VREF)),
      L_RESTORE_CH + 3: uc_mrw(MRT_WR_VREF, PAT_NONE, 1'b1),
      L_RESTORE_CH + 4: uc_branch(OP_CH_LOOP, L_RESTORE_CH),
      L_RESTORE_CH + 5: uc_plain(OP_WAIT),
      L_RESTORE_CH + 6: uc_plain(OP_STEP_END),
      L_RESTORE_CH + 7: uc_branch(OP_JMP, L_CLOSE),

      // OSCILLATOR JOBS OF THE TRACKER, commands only inside the channel's window
      L_DRIFT_START: uc_cmd(CMD_OSC_START),
      L_DRIFT_START + 1: uc_plain(OP_JOB_END),
      L_DRIFT_READ: uc_slot(OP_TRD_WORD, 5'(SLOT_OSC_BASE)),
      L_DRIFT_READ + 1: uc_units(OP_TRD_UNITS, UNITS_LANES, 5'(SLOT_WR_OFS)),
      L_DRIFT_READ + 2: uc_mrr(MRT_OSC_LSB, PAT_LO),
      L_DRIFT_READ + 3: uc_mrr(MRT_OSC_MSB, PAT_HI),
      L_DRIFT_READ + 4: uc_plain(OP_JOB_END),
      default: uc_plain(OP_JOB_END)
  };
  // verilog_format: on

endpackage
