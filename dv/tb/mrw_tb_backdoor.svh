// ---------------------------------------------------------------------
// SHADOW BANK BACKDOOR
// ---------------------------------------------------------------------
// In the macro build the RAM wrapper tiles a bank of more than 4096 bits onto SRAM
// models of 256 words each, and a 22-bit word takes one column. The rule is repeated
// here because a generate condition cannot read the wrapper's own parameter.
localparam int BACKDOOR_DEPTH = NUM_FSP * SLOTS;
localparam int BACKDOOR_MACRO_WORDS = 256;
`ifdef MRW_MACROS
localparam bit BACKDOOR_MACRO = BACKDOOR_DEPTH * TRIM_CW_W > 4096;
`else
localparam bit BACKDOOR_MACRO = 1'b0;
`endif
localparam int BACKDOOR_ROWS = (BACKDOOR_DEPTH + BACKDOOR_MACRO_WORDS - 1) / BACKDOOR_MACRO_WORDS;

event                 backdoor_request_ev;
int                   backdoor_served;  // requests served
int                   backdoor_ch;
int                   backdoor_index;
bit                   backdoor_write;
logic [TRIM_CW_W-1:0] backdoor_word;

for (genvar gch = 0; gch < NUM_CH; gch++) begin : g_backdoor
  if (!BACKDOOR_MACRO) begin : g_flops
    always @(backdoor_request_ev) begin
      if (backdoor_ch == gch) begin
        if (backdoor_write)
          dut.u_trim_store.g_bank[gch].u_ram.g_array.mem[backdoor_index] = backdoor_word;
        else backdoor_word = dut.u_trim_store.g_bank[gch].u_ram.g_array.mem[backdoor_index];
        backdoor_served++;
      end
    end
  end
`ifdef MRW_MACROS
  // The SRAM model is read only in the macro build, and Verilator resolves the path
  // before it drops a branch
  else begin : g_macros
    for (genvar row = 0; row < BACKDOOR_ROWS; row++) begin : g_row
      always @(backdoor_request_ev) begin
        if (backdoor_ch == gch && backdoor_index / BACKDOOR_MACRO_WORDS == row) begin
          if (backdoor_write)
            dut.u_trim_store.g_bank[gch].u_ram.g_macro.g_row[row].g_tile_row.g_col[0].u_macro.poke(
                8'(backdoor_index), 32'(backdoor_word));
          else
            backdoor_word = TRIM_CW_W'(
                dut.u_trim_store.g_bank[gch].u_ram.g_macro.g_row[row].g_tile_row.g_col[0].u_macro.peek(
                8'(backdoor_index)));
          backdoor_served++;
        end
      end
    end
  end
`endif
end

// A request is served in the same time step. The caller waits on the count of served
// requests, which holds whichever process the simulator runs first.
task automatic shadow_read(int ch, int index, output logic [TRIM_CW_W-1:0] word);
  int request;
  if (ch >= NUM_CH || index >= BACKDOOR_DEPTH) begin
    fail($sformatf("shadow backdoor: no word %0d in channel %0d", index, ch));
    word = 'x;
    return;
  end
  backdoor_ch    = ch;
  backdoor_index = index;
  backdoor_write = 1'b0;
  request = backdoor_served + 1;
  ->backdoor_request_ev;
  wait (backdoor_served == request);
  word = backdoor_word;
endtask

task automatic shadow_write(int ch, int index, logic [TRIM_CW_W-1:0] word);
  int request;
  if (ch >= NUM_CH || index >= BACKDOOR_DEPTH) begin
    fail($sformatf("shadow backdoor: no word %0d in channel %0d", index, ch));
    return;
  end
  backdoor_ch    = ch;
  backdoor_index = index;
  backdoor_write = 1'b1;
  backdoor_word  = word;
  request = backdoor_served + 1;
  ->backdoor_request_ev;
  wait (backdoor_served == request);
endtask
