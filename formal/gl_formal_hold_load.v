// Map for an asynchronous load whose load value is the register's own output.
(* techmap_celltype = "$aldff" *)
module gl_formal_hold_load #(
  parameter WIDTH = 1,
  parameter CLK_POLARITY = 1'b1,
  parameter ALOAD_POLARITY = 1'b1
) (
  input CLK,
  input ALOAD,
  input [WIDTH-1:0] AD,
  input [WIDTH-1:0] D,
  output [WIDTH-1:0] Q
);

  // The load holds the register, so it acts as a clock enable. The script
  // checks that AD is Q before this map is used.
  wire load = ALOAD == ALOAD_POLARITY;

  $dffe #(
    .WIDTH(WIDTH),
    .CLK_POLARITY(CLK_POLARITY),
    .EN_POLARITY(1'b0)
  ) _TECHMAP_REPLACE_ (
    .CLK(CLK),
    .EN(load),
    .D(D),
    .Q(Q)
  );

endmodule
