// Simulation model of the 256 x 32 one-port SRAM macro, registered read.
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  localparam int unsigned WORDS = 256;

  logic [31:0] mem[WORDS];

  // STORAGE
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // READ PORT
  // The output is driven unknown after a write or an idle cycle, as the macro does
  // not hold it, so a stale read shows up in simulation.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  // TESTBENCH ACCESS
  // One word read or written without the clock, for fault injection. Call them away
  // from a clock edge to avoid a race with the storage process.
  function automatic logic [31:0] peek(input logic [7:0] addr);
    return mem[addr];
  endfunction

  function automatic void poke(input logic [7:0] addr, input logic [31:0] data);
    mem[addr] = data;
  endfunction

endmodule
