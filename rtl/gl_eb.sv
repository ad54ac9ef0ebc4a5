// Two-entry elastic buffer of "Synchronous Elastic Systems", section "Basics of elastic systems".
module gl_eb #(
  parameter type T = logic
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic valid_i,
  input  T     data_i,
  output logic stop_o,

  output logic valid_o,
  output T     data_o,
  input  logic stop_i
);

  // STATE
  logic main_valid_q;
  logic main_valid_d;
  T     main_data_q;
  T     main_data_d;
  logic skid_valid_q;
  logic skid_valid_d;
  T     skid_data_q;

  logic in_fire;
  logic out_free;

  assign in_fire  = valid_i & ~stop_o;
  assign out_free = ~main_valid_q | ~stop_i;

  // NEXT STATE
  // The skid entry fills only while the main entry is held, so it always
  // holds the younger item and moves up when the main entry leaves.
  always_comb begin
    main_valid_d = main_valid_q;
    main_data_d  = main_data_q;
    skid_valid_d = skid_valid_q;

    if (out_free) begin
      if (skid_valid_q) begin
        main_valid_d = 1'b1;
        main_data_d  = skid_data_q;
        skid_valid_d = 1'b0;
      end else begin
        main_valid_d = in_fire;
        main_data_d  = data_i;
      end
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (out_free) main_data_q <= main_data_d;
    if (!out_free && in_fire) skid_data_q <= data_i;
  end

  assign valid_o = main_valid_q;
  assign data_o  = main_data_q;
  assign stop_o  = skid_valid_q | ~rst_ni;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  logic in_held;
  logic out_held;

  assign in_held  = valid_i & stop_o;
  assign out_held = valid_o & stop_i;

  a_skid_behind_main :
  assert property (disable iff (!rst_ni) skid_valid_q |-> main_valid_q);

  a_in_persist :
  assert property (disable iff (!rst_ni) in_held |=> valid_i && $stable(data_i));

  a_out_persist :
  assert property (disable iff (!rst_ni) out_held |=> valid_o && $stable(data_o));

  a_known :
  assert property (disable iff (!rst_ni) !$isunknown({valid_o, stop_o}));
`endif

endmodule
