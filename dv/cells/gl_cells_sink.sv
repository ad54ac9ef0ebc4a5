// Testbench sink with random stop and an in-order scoreboard.
module gl_cells_sink
  import gl_cells_tb_pkg::*;
#(
  parameter string       Name    = "sink",
  parameter int unsigned Salt    = 0,
  parameter int unsigned MaxLoss = 0        // items a DUT may lose per reset or link drop
) (
  input logic        clk_i,
  input logic        rst_ni,
  input int unsigned seed_i,
  input int unsigned stop_pct_i,
  input logic        loss_event_i,

  input  logic  valid_i,
  input  item_t data_i,
  output logic  stop_o,

  output int unsigned received_o,
  output int unsigned expected_o,
  output int unsigned lost_o,
  output int unsigned errors_o
);

  logic [31:0] rand_q;
  int unsigned events_q;

  assign stop_o = (rand_q % 100) < stop_pct_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rand_q     <= seed_state(seed_i, Salt);
      received_o <= 0;
      expected_o <= 0;
      lost_o     <= 0;
      errors_o   <= 0;
      events_q   <= 0;
    end else begin
      rand_q <= next_rand(rand_q);

      if (valid_i && !stop_o) begin
        received_o <= received_o + 1;
        expected_o <= data_i.seq + 1;
        events_q   <= loss_event_i ? 1 : 0;

        if (data_i.check != item_check(data_i.seq)) begin
          errors_o <= errors_o + 1;
          $display("%s: corrupt item %0d at %0t", Name, data_i.seq, $time);
        end else if (data_i.seq < expected_o) begin
          errors_o <= errors_o + 1;
          $display("%s: item %0d duplicated or reordered, expected %0d at %0t", Name, data_i.seq,
                   expected_o, $time);
        end else if (data_i.seq > expected_o) begin
          if (data_i.seq - expected_o <= MaxLoss * events_q) begin
            lost_o <= lost_o + (data_i.seq - expected_o);
          end else begin
            errors_o <= errors_o + 1;
            $display("%s: items %0d to %0d lost at %0t (loss events %0d)", Name, expected_o,
                     data_i.seq - 1, $time, events_q);
          end
        end
      end else if (loss_event_i) begin
        events_q <= events_q + 1;
      end
    end
  end

endmodule
