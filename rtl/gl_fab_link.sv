// Link handshake of the fabric port.
module gl_fab_link (
  input logic clk_i,
  input logic rst_ni,

  output logic link_req_o,
  input  logic link_ack_i,

  output logic link_up_o
);

  typedef enum logic [1:0] {
    LinkIdle    = 2'd0,
    LinkRequest = 2'd1,
    LinkUp      = 2'd2
  } link_state_e;

  // STATE
  link_state_e state_q;
  link_state_e state_d;
  logic        req_q;
  logic        req_d;
  logic        ack_q;

  // ACKNOWLEDGE SAMPLE
  // The sampled acknowledge resets high, so the request stays low until a
  // real low has been seen. After a short reset of the cache alone the home
  // may still be tearing down the old link with its acknowledge high.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b1;
    end else begin
      ack_q <= link_ack_i;
    end
  end

  // HANDSHAKE
  always_comb begin
    state_d = state_q;
    req_d   = req_q;
    case (state_q)
      LinkIdle: begin
        if (!ack_q) begin
          state_d = LinkRequest;
          req_d   = 1'b1;
        end
      end
      LinkRequest: begin
        if (ack_q) state_d = LinkUp;
      end
      LinkUp: begin
        // The home ended the link. Drop the request for at least one cycle
        // and start a new handshake.
        if (!ack_q) begin
          state_d = LinkIdle;
          req_d   = 1'b0;
        end
      end
      default: begin
        state_d = LinkIdle;
        req_d   = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LinkIdle;
      req_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      req_q   <= req_d;
    end
  end

  assign link_req_o = req_q;
  assign link_up_o  = req_q & ack_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // Checked only while reset is asserted
  a_req_low_in_reset :
  assert property (disable iff (rst_ni) !link_req_o);

  a_req_matches_state :
  assert property (disable iff (!rst_ni) req_q == (state_q != LinkIdle));

  a_req_rises_after_ack_low :
  assert property (disable iff (!rst_ni) $rose(req_q) |-> !$past(ack_q));

  a_up_needs_request :
  assert property (disable iff (!rst_ni) link_up_o |-> link_req_o);

  a_state_legal :
  assert property (disable iff (!rst_ni) state_q inside {LinkIdle, LinkRequest, LinkUp});
`endif

endmodule
