// Recovery MRWs after an aborted or timed-out job, the offer of the FIFO_WR finish and the offer hold of the command port.
module mrw_recovery
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    localparam int unsigned BEAT_W       = 64 * LANES_PER_CH,
    localparam int unsigned LIMIT_W      = 24,
    localparam int unsigned VREF_W       = 7
) (
    input logic clk,
    input logic rst_n,

    // HANDSHAKE
    input  logic            dfi_rec_start,
    output logic            rec_dfi_done,
    output logic            rec_dfi_timeout,
    output logic [CH_W-1:0] rec_dfi_timeout_ch,

    // REGISTERS
    input  logic       [  LIMIT_W-1:0] regs_rec_step_limit,
    input  logic       [   VREF_W-1:0] regs_rec_ca_vref,       // default code, active set point
    input  logic                       regs_rec_ca_vref_ue,
    input  logic       [   VREF_W-1:0] regs_rec_wr_vref,
    input  logic                       regs_rec_wr_vref_ue,
    output logic                       rec_regs_mrt_rd_valid,
    output logic       [MRT_IDX_W-1:0] rec_regs_mrt_rd_idx,
    input  mrt_entry_t                 regs_rec_mrt_rd_data,

    // ENGINE SIDE OF THE COMMAND PORT
    input  logic                  eng_cmd_valid,
    input  cmd_req_t              eng_cmd_req,
    input  logic     [BEAT_W-1:0] eng_cmd_data,
    output logic                  rec_eng_cmd_ready,

    // COMMAND PORT
    input  logic                  filt_rec_block,       // the offer is held back this cycle
    input  logic                  filt_rec_cmd_ready,
    input  logic                  filt_rec_fin_valid,   // beat 1 of an open FIFO_WR is owed
    input  logic     [  CH_W-1:0] filt_rec_fin_ch,
    input  logic                  filt_rec_fin_open,    // a stopped burst may still need it
    output logic                  rec_filt_hold_valid,
    output logic                  rec_cmd_sel,
    output logic                  rec_cmd_valid,
    output cmd_req_t              rec_cmd_req,
    output logic     [BEAT_W-1:0] rec_cmd_data
);

  localparam int unsigned ITEMS = 4;  // CBT_EXIT, WL_EXIT, CA_VREF, WR_VREF
  localparam int unsigned ITEM_W = 2;
  localparam logic [ITEM_W-1:0] ITEM_LAST = ITEM_W'(ITEMS - 1);
  localparam logic [CH_W-1:0] CH_LAST = CH_W'(NUM_CH - 1);
  localparam logic [ITEM_W-1:0] ITEM_CA_VREF = 2'd2;
  localparam logic [ITEM_W-1:0] ITEM_WR_VREF = 2'd3;

  typedef enum logic [1:0] {
    REC_IDLE  = 2'd0,
    REC_FETCH = 2'd1,  // MR table entries into the entry registers
    REC_WAIT  = 2'd2,  // an earlier offer still on the port
    REC_ISSUE = 2'd3
  } rec_state_e;

  // MR table index of each item
  function automatic logic [MRT_IDX_W-1:0] item_entry(input logic [ITEM_W-1:0] item);
    unique case (item)
      2'd0: return MRT_CBT_EXIT;
      2'd1: return MRT_WL_EXIT;
      2'd2: return MRT_CA_VREF;
      default: return MRT_WR_VREF;
    endcase
  endfunction

  // HOLD OF AN OFFER NOT YET TAKEN
  // The hold keeps the port stable when engine A drops or corrupts its offer
  // at an abort. An orphaned hold is no longer the engines' command, so they
  // do not see its transfer.
  logic                       hold_valid_q;
  logic                       hold_valid_d;
  logic                       hold_orphan_q;
  logic                       hold_orphan_d;
  cmd_req_t                   hold_req_q;
  logic       [   BEAT_W-1:0] hold_data_q;
  logic                       hold_load;

  // SEQUENCER REGISTERS
  rec_state_e                 state_q;
  rec_state_e                 state_d;
  logic                       own_valid_q;  // a recovery MRW is on offer
  logic                       own_valid_d;
  cmd_req_t                   own_req_q;
  cmd_req_t                   own_req_d;
  logic       [     CH_W-1:0] own_ch_q;
  logic       [     CH_W-1:0] own_ch_d;
  logic       [   ITEM_W-1:0] own_item_q;
  logic       [   ITEM_W-1:0] own_item_d;
  logic       [   ITEM_W-1:0] fetch_idx_q;
  logic       [   ITEM_W-1:0] fetch_idx_d;
  logic       [   ITEM_W-1:0] rd_item_q;  // item of the read in flight
  logic       [   ITEM_W-1:0] rd_item_d;
  logic                       fetch_cap_q;  // MR data arrives this cycle
  logic                       fetch_cap_d;
  logic       [   ITEM_W-1:0] fetch_cap_idx_q;
  logic       [   ITEM_W-1:0] fetch_cap_idx_d;
  mrt_entry_t [    ITEMS-1:0] entry_q;
  logic       [    ITEMS-1:0] entry_en;
  logic       [  LIMIT_W-1:0] timer_q;
  logic       [  LIMIT_W-1:0] timer_d;
  logic                       done_q;
  logic                       done_d;
  logic                       timeout_q;
  logic                       timeout_d;
  logic       [     CH_W-1:0] timeout_ch_q;
  logic       [     CH_W-1:0] timeout_ch_d;
  logic                       rd_valid_q;
  logic                       rd_valid_d;
  logic       [MRT_IDX_W-1:0] rd_idx_q;
  logic       [MRT_IDX_W-1:0] rd_idx_d;

  // FIFO_WR FINISH
  logic                       fin_valid;
  cmd_req_t                   fin_req;

  // PORT VIEW
  logic                       port_valid;
  logic       [     CH_W-1:0] port_ch;
  logic                       port_take;
  logic                       port_busy;
  logic                       timer_expired;
  logic       [  LIMIT_W-1:0] limit;
  logic       [   VREF_W-1:0] ca_code;
  logic       [   VREF_W-1:0] wr_code;

  // Offer priority: held engine command, FIFO_WR finish, recovery MRW
  assign rec_cmd_sel   = hold_valid_q || fin_valid || own_valid_q;
  assign rec_cmd_valid = rec_cmd_sel;
  assign rec_cmd_data  = hold_valid_q ? hold_data_q : '0;

  always_comb begin
    if (hold_valid_q) begin
      rec_cmd_req = hold_req_q;
    end else if (fin_valid) begin
      rec_cmd_req = fin_req;
    end else begin
      rec_cmd_req = own_req_q;
    end
  end

  // The response filter may hold an offer back. It is not on the port then,
  // so it neither runs the offer timer nor loads the hold.
  assign port_valid = (rec_cmd_sel || eng_cmd_valid) && !filt_rec_block;
  assign port_ch = rec_cmd_sel ? rec_cmd_req.ch : eng_cmd_req.ch;
  assign port_take = port_valid && filt_rec_cmd_ready;
  assign port_busy = hold_valid_q || eng_cmd_valid || fin_valid || filt_rec_fin_open;

  assign rec_eng_cmd_ready = filt_rec_cmd_ready && !own_valid_q && !fin_valid && !hold_orphan_q;

  // A zero limit counts as one cycle.
  assign limit = (regs_rec_step_limit == '0) ? LIMIT_W'(1) : regs_rec_step_limit;
  assign timer_expired = port_valid && !filt_rec_cmd_ready && (timer_q + LIMIT_W'(1) >= limit);

  // The reset value stands in for an uncorrectable default word.
  localparam logic [VREF_W-1:0] CA_VREF_RESET = KIND_RESET_VALUE[KIND_CA_VREF][VREF_W-1:0];
  localparam logic [VREF_W-1:0] WR_VREF_RESET = KIND_RESET_VALUE[KIND_WR_VREF][VREF_W-1:0];

  assign ca_code   = regs_rec_ca_vref_ue ? CA_VREF_RESET : regs_rec_ca_vref;
  assign wr_code   = regs_rec_wr_vref_ue ? WR_VREF_RESET : regs_rec_wr_vref;

  // HOLD
  assign hold_load = !rec_cmd_sel && eng_cmd_valid && !filt_rec_cmd_ready && !filt_rec_block;

  always_comb begin
    hold_valid_d  = hold_valid_q;
    hold_orphan_d = hold_orphan_q;
    if (hold_valid_q && filt_rec_cmd_ready) begin
      hold_valid_d  = 1'b0;
      hold_orphan_d = 1'b0;
    end else if (hold_valid_q && !eng_cmd_valid) begin
      hold_orphan_d = 1'b1;
    end else if (hold_load) begin
      hold_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q  <= 1'b0;
      hold_orphan_q <= 1'b0;
    end else begin
      hold_valid_q  <= hold_valid_d;
      hold_orphan_q <= hold_orphan_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_req_q  <= '0;
      hold_data_q <= '0;
    end else if (hold_load) begin
      hold_req_q  <= eng_cmd_req;
      hold_data_q <= eng_cmd_data;
    end
  end

  // FIFO_WR FINISH
  // The response filter keeps track of the open burst, under the lockstep.
  assign fin_valid = filt_rec_fin_valid;
  assign fin_req = '{
          ch: filt_rec_fin_ch,
          op: CMD_FIFO_WR,
          mr_addr: '0,
          mr_opcode: '0,
          last: 1'b1
      };

  // NEXT RECOVERY MRW
  function automatic cmd_req_t item_req(input logic [CH_W-1:0] ch, input logic [ITEM_W-1:0] item,
                                        input mrt_entry_t entry, input logic [VREF_W-1:0] ca,
                                        input logic [VREF_W-1:0] wr);
    cmd_req_t req;
    req.ch        = ch;
    req.op        = CMD_MRW;
    req.mr_addr   = entry.addr;
    req.mr_opcode = entry.opcode;
    req.last      = 1'b1;
    if (item == ITEM_CA_VREF) begin
      req.mr_opcode = {entry.opcode[7], ca};
    end else if (item == ITEM_WR_VREF) begin
      req.mr_opcode = {entry.opcode[7], wr};
    end
    return req;
  endfunction

  // SEQUENCER
  always_comb begin
    state_d         = state_q;
    own_valid_d     = own_valid_q;
    own_req_d       = own_req_q;
    own_ch_d        = own_ch_q;
    own_item_d      = own_item_q;
    fetch_idx_d     = fetch_idx_q;
    fetch_cap_d     = rd_valid_q;
    fetch_cap_idx_d = rd_item_q;
    rd_item_d       = rd_item_q;
    timer_d         = timer_q;
    done_d          = 1'b0;
    timeout_d       = 1'b0;
    timeout_ch_d    = timeout_ch_q;
    rd_valid_d      = 1'b0;
    rd_idx_d        = rd_idx_q;
    entry_en        = '0;

    // a stuck MRW left by a timeout stays on offer until it is taken
    if (own_valid_q && port_take && !hold_valid_q && !fin_valid) begin
      own_valid_d = 1'b0;
    end

    if (fetch_cap_q) begin
      entry_en[fetch_cap_idx_q] = 1'b1;
    end

    // offer timer, restarted by every transfer
    if (state_q != REC_IDLE) begin
      if (port_take) begin
        timer_d = '0;
      end else if (port_valid) begin
        timer_d = timer_q + LIMIT_W'(1);
      end
    end

    unique case (state_q)
      REC_IDLE: begin
        if (dfi_rec_start) begin
          fetch_idx_d = '0;
          timer_d     = '0;
          state_d     = REC_FETCH;
        end
      end

      REC_FETCH: begin
        rd_valid_d  = 1'b1;
        rd_idx_d    = item_entry(fetch_idx_q);
        rd_item_d   = fetch_idx_q;
        fetch_idx_d = fetch_idx_q + ITEM_W'(1);
        if (fetch_idx_q == ITEM_LAST) begin
          state_d = REC_WAIT;
        end
      end

      // The last entry lands two cycles after its read leaves.
      REC_WAIT: begin
        if (timer_expired) begin
          done_d       = 1'b1;
          timeout_d    = 1'b1;
          timeout_ch_d = port_ch;
          state_d      = REC_IDLE;
        end else if (!port_busy && !own_valid_d && !rd_valid_q && !fetch_cap_q) begin
          own_valid_d = 1'b1;
          own_ch_d    = '0;
          own_item_d  = '0;
          own_req_d   = item_req('0, '0, entry_q[0], ca_code, wr_code);
          timer_d     = '0;
          state_d     = REC_ISSUE;
        end
      end

      REC_ISSUE: begin
        if (timer_expired) begin
          done_d       = 1'b1;
          timeout_d    = 1'b1;
          timeout_ch_d = own_ch_q;
          state_d      = REC_IDLE;
        end else if (port_take && own_valid_q && !hold_valid_q && !fin_valid) begin
          if (own_item_q == ITEM_LAST && own_ch_q == CH_LAST) begin
            done_d  = 1'b1;
            state_d = REC_IDLE;
          end else begin
            own_valid_d = 1'b1;
            own_item_d  = own_item_q + ITEM_W'(1);
            own_ch_d    = (own_item_q == ITEM_LAST) ? own_ch_q + CH_W'(1) : own_ch_q;
            own_req_d   = item_req(own_ch_d, own_item_d, entry_q[own_item_d], ca_code, wr_code);
          end
        end
      end

      default: state_d = REC_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= REC_IDLE;
      own_valid_q     <= 1'b0;
      own_req_q       <= '0;
      own_ch_q        <= '0;
      own_item_q      <= '0;
      fetch_idx_q     <= '0;
      rd_item_q       <= '0;
      fetch_cap_q     <= 1'b0;
      fetch_cap_idx_q <= '0;
      timer_q         <= '0;
      done_q          <= 1'b0;
      timeout_q       <= 1'b0;
      timeout_ch_q    <= '0;
      rd_valid_q      <= 1'b0;
      rd_idx_q        <= '0;
    end else begin
      state_q         <= state_d;
      own_valid_q     <= own_valid_d;
      own_req_q       <= own_req_d;
      own_ch_q        <= own_ch_d;
      own_item_q      <= own_item_d;
      fetch_idx_q     <= fetch_idx_d;
      rd_item_q       <= rd_item_d;
      fetch_cap_q     <= fetch_cap_d;
      fetch_cap_idx_q <= fetch_cap_idx_d;
      timer_q         <= timer_d;
      done_q          <= done_d;
      timeout_q       <= timeout_d;
      timeout_ch_q    <= timeout_ch_d;
      rd_valid_q      <= rd_valid_d;
      rd_idx_q        <= rd_idx_d;
    end
  end

  // ENTRY REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      for (int item = 0; item < ITEMS; item++) begin
        if (entry_en[item]) begin
          entry_q[item] <= regs_rec_mrt_rd_data;
        end
      end
    end
  end

  // OUTPUTS
  assign rec_dfi_done          = done_q;
  assign rec_dfi_timeout       = timeout_q;
  assign rec_dfi_timeout_ch    = timeout_ch_q;
  assign rec_regs_mrt_rd_valid = rd_valid_q;
  assign rec_regs_mrt_rd_idx   = rd_idx_q;
  assign rec_filt_hold_valid   = hold_valid_q;

endmodule
