// Free sender that keeps an offered item until it transfers.
module gl_formal_source #(
  parameter int unsigned DataW = 8
) (
  input logic clk_i,
  input logic rst_ni,

  input logic             free_valid_i,
  input logic [DataW-1:0] free_data_i,

  output logic             valid_o,
  output logic [DataW-1:0] data_o,
  input  logic             stop_i
);

  logic             held_q;
  logic [DataW-1:0] held_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= 1'b0;
    else held_q <= valid_o & stop_i;
  end

  always_ff @(posedge clk_i) begin
    held_data_q <= data_o;
  end

  assign valid_o = held_q | free_valid_i;
  assign data_o  = held_q ? held_data_q : free_data_i;

endmodule
