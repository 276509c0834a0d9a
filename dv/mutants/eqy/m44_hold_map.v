// A flop whose asynchronous load takes its own output holds while the load is active.
(* techmap_celltype = "$aldff" *)
module m44_hold_map #(
    parameter WIDTH = 0,
    parameter CLK_POLARITY = 1'b1,
    parameter ALOAD_POLARITY = 1'b1
) (
    input CLK,
    input ALOAD,
    input [WIDTH-1:0] AD,
    input [WIDTH-1:0] D,
    output [WIDTH-1:0] Q
);
  \$dffe #(
      .WIDTH(WIDTH),
      .CLK_POLARITY(CLK_POLARITY),
      .EN_POLARITY(!ALOAD_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .EN(ALOAD),
      .D(D),
      .Q(Q)
  );
endmodule
