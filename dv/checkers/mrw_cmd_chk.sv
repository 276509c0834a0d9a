// Command-request port rules, bound into mrw_top.
module mrw_cmd_chk
  import mrw_pkg::*;
#(
    parameter  int unsigned NUM_CH       = 2,
    parameter  int unsigned LANES_PER_CH = 2,
    localparam int unsigned BEAT_W       = 64 * LANES_PER_CH
) (
    input logic clk,
    input logic rst_n_sync,

    input logic              cmd_req_valid,
    input logic              cmd_req_ready,
    input logic [       1:0] cmd_req_ch,
    input logic [       3:0] cmd_req_op,
    input logic [       7:0] cmd_req_mr_addr,
    input logic [       7:0] cmd_req_mr_opcode,
    input logic              cmd_req_last,
    input logic [BEAT_W-1:0] cmd_req_data
);

  logic [BEAT_W+22:0] payload;

  assign payload = {
    cmd_req_ch, cmd_req_op, cmd_req_mr_addr, cmd_req_mr_opcode, cmd_req_last, cmd_req_data
  };

  // From the edge after reset is seen, as in the DFI checker
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n_sync |=> !cmd_req_valid)
  else $error("cmd_req_valid high in reset");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid && !cmd_req_ready |=> cmd_req_valid)
  else $error("cmd_req_valid dropped before the transfer");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid && !cmd_req_ready |=> $stable(
      payload
  ))
  else $error("command payload changed while waiting for cmd_req_ready");

  a_known_op :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid |-> cmd_req_op <= 4'(CMD_GATE_PROBE))
  else $error("reserved command code %0d issued", cmd_req_op);

  a_channel_in_range :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid |-> 32'(cmd_req_ch) < NUM_CH)
  else $error("command for channel %0d beyond NUM_CH", cmd_req_ch);

  // Only FIFO_WR has two beats.
  a_single_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid && cmd_req_op != 4'(CMD_FIFO_WR) |-> cmd_req_last)
  else $error("command op %0d offered without cmd_req_last", cmd_req_op);

  a_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      cmd_req_valid && cmd_req_op != 4'(CMD_FIFO_WR) |-> cmd_req_data == '0)
  else $error("non-zero data on a command other than FIFO_WR");

endmodule

bind mrw_top mrw_cmd_chk #(
    .NUM_CH      (NUM_CH),
    .LANES_PER_CH(LANES_PER_CH)
) u_cmd_chk (
    .clk              (clk),
    .rst_n_sync       (rst_n_sync),
    .cmd_req_valid    (cmd_req_valid),
    .cmd_req_ready    (cmd_req_ready),
    .cmd_req_ch       (cmd_req_ch),
    .cmd_req_op       (cmd_req_op),
    .cmd_req_mr_addr  (cmd_req_mr_addr),
    .cmd_req_mr_opcode(cmd_req_mr_opcode),
    .cmd_req_last     (cmd_req_last),
    .cmd_req_data     (cmd_req_data)
);
