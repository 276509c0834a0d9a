// Single-port RAM wrapper, flop array or tiled SRAM macros with a registered read.
module mrw_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 22
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ram_en,
    input  logic                     ram_we,
    input  logic [$clog2(DEPTH)-1:0] ram_addr,
    input  logic [        WIDTH-1:0] ram_wdata,
    output logic [        WIDTH-1:0] ram_rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

`ifdef MRW_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;  // larger arrays go to macros
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_array

    logic [ WIDTH-1:0] mem           [DEPTH];
    logic [ WIDTH-1:0] rdata_q;
    logic              addr_in_range;
    logic [ADDR_W-1:0] addr_safe;

    // ADDRESS RANGE
    // At a depth that is not a power of two, an address past the end drops its
    // write and reads zero, as a missing macro row does in the macro build.
    assign addr_in_range = 32'(ram_addr) < DEPTH;
    assign addr_safe     = addr_in_range ? ram_addr : '0;

    // STORAGE
    always_ff @(posedge clk) begin
      if (ram_en && ram_we && addr_in_range) begin
        mem[addr_safe] <= ram_wdata;
      end
    end

    // READ REGISTER
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rdata_q <= '0;
      end else if (ram_en && !ram_we) begin
        rdata_q <= addr_in_range ? mem[addr_safe] : '0;
      end
    end

    assign ram_rdata = rdata_q;

  end else begin : g_macro

    // Every macro is fakeram7_256x32. The array is tiled by depth into rows and by
    // width into columns, and the top column is padded with zeros.
    localparam int unsigned MACRO_DEPTH = 256;
    localparam int unsigned MACRO_WIDTH = 32;
    localparam int unsigned MACRO_ADDR_W = 8;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
    localparam int unsigned ROW_SLOTS = 1 << ROW_W;
    localparam int unsigned PAD_WIDTH = COLS * MACRO_WIDTH;

    logic [       ROW_W-1:0] row_sel;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [   PAD_WIDTH-1:0] wdata_padded;
    logic [   PAD_WIDTH-1:0] row_rdata    [ROW_SLOTS];
    logic [       ROW_W-1:0] rd_row_q;
    logic [   PAD_WIDTH-1:0] rdata_padded;

    // ADDRESS SPLIT
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign row_sel    = ram_addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = ram_addr[MACRO_ADDR_W-1:0];
    end else begin : g_one_row
      assign row_sel    = '0;
      assign macro_addr = MACRO_ADDR_W'(ram_addr);
    end

    assign wdata_padded = PAD_WIDTH'(ram_wdata);

    // MACRO TILES
    for (genvar row = 0; row < ROW_SLOTS; row++) begin : g_row
      if (row < ROWS) begin : g_tile_row
        for (genvar col = 0; col < COLS; col++) begin : g_col
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (ram_en && (row_sel == ROW_W'(row))),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end else begin : g_no_row
        assign row_rdata[row] = '0;
      end
    end

    // READ ROW SELECT
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_row_q <= '0;
      end else if (ram_en && !ram_we) begin
        rd_row_q <= row_sel;
      end
    end

    assign rdata_padded = row_rdata[rd_row_q];
    assign ram_rdata    = rdata_padded[WIDTH-1:0];

    if (PAD_WIDTH > WIDTH) begin : g_pad
      logic [PAD_WIDTH-WIDTH-1:0] unused_pad;
      assign unused_pad = rdata_padded[PAD_WIDTH-1:WIDTH];
    end

  end

endmodule
