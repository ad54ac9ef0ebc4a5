// REQ ordering of the fabric port: MSHR reads against the state pipe's queue.
module gl_fab_req
  import gl_pkg::*;
#(
  parameter type req_flit_t = gl_req_flit_t,
  parameter int unsigned QueueDepth = 4,
  parameter int unsigned ReadBurst = 4,  // reads sent in a row while the queue waits
  localparam int unsigned CountW = $clog2(QueueDepth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // MSHR READS AND UPGRADES
  input  logic      read_valid_i,
  input  req_flit_t read_i,
  output logic      read_stop_o,

  // STATE PIPE EVICT, WRITEBACK, WRITECLEAN
  input  logic                   pipe_valid_i,
  input  req_flit_t              pipe_i,
  output logic                   pipe_stop_o,
  output logic      [CountW-1:0] pipe_count_o,

  // TO THE REQ LINK
  output logic      out_valid_o,
  output req_flit_t out_o,
  input  logic      out_stop_i
);

  localparam int unsigned BurstW = $clog2(ReadBurst + 1);
  localparam logic [BurstW-1:0] BurstMax = BurstW'(ReadBurst);

  // READ BUFFER
  // A read passes the buffer in its arrival cycle, so the only cycle it spends
  // in the port is the REQ flit register.
  logic      read_valid;
  req_flit_t read_head;
  logic      read_stop;

  gl_fab_bypass #(
    .T(req_flit_t)
  ) u_read_buf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(read_valid_i),
    .data_i (read_i),
    .stop_o (read_stop_o),
    .valid_o(read_valid),
    .data_o (read_head),
    .stop_i (read_stop)
  );

  // STATE PIPE QUEUE
  logic                       queue_valid;
  req_flit_t                  queue_head;
  logic                       queue_stop;
  logic      [    CountW-1:0] queue_count;
  logic      [QueueDepth-1:0] slot_valid;
  req_flit_t [QueueDepth-1:0] slot_data;
  logic                       queue_full;

  gl_fab_queue #(
    .T    (req_flit_t),
    .Depth(QueueDepth)
  ) u_pipe_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (1'b0),
    .valid_i     (pipe_valid_i),
    .data_i      (pipe_i),
    .stop_o      (pipe_stop_o),
    .valid_o     (queue_valid),
    .data_o      (queue_head),
    .stop_i      (queue_stop),
    .count_o     (queue_count),
    .slot_valid_o(slot_valid),
    .slot_data_o (slot_data)
  );

  assign queue_full   = (queue_count == CountW'(QueueDepth));
  assign pipe_count_o = queue_count;

  // EVICT COMPARE
  // An Evict still waiting at the queue input counts as queued, so a read
  // presented in the same cycle cannot pass it.
  logic [QueueDepth-1:0] slot_match;
  logic                  input_match;
  logic                  read_blocked;

  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      slot_match[i] = slot_valid[i] && slot_data[i].op == ReqEvict
                      && slot_data[i].line == read_head.line;
    end
  end

  assign input_match  = pipe_valid_i && pipe_i.op == ReqEvict && pipe_i.line == read_head.line;
  assign read_blocked = read_valid && ((slot_match != '0) || input_match);

  // ARBITRATION
  // Reads go first. The queue wins when it is full, when a read waits on one
  // of its Evicts, or after ReadBurst reads have passed it in a row.
  logic [BurstW-1:0] burst_q;
  logic              queue_turn;
  logic              grant_read;
  logic              grant_queue;
  logic              read_fire;
  logic              queue_fire;

  assign queue_turn  = queue_full || burst_q == BurstMax || read_blocked;
  assign grant_queue = queue_valid && (queue_turn || !read_valid);
  assign grant_read  = read_valid && !read_blocked && !grant_queue;

  // The grant may change while the link waits for a credit, so valid is
  // offered only when it can be taken.
  assign out_valid_o = !out_stop_i && (grant_read || grant_queue);
  assign out_o       = grant_queue ? queue_head : read_head;

  assign read_fire   = grant_read && !out_stop_i;
  assign queue_fire  = grant_queue && !out_stop_i;
  assign read_stop   = !read_fire;
  assign queue_stop  = !queue_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q <= '0;
    end else if (queue_fire || !queue_valid) begin
      burst_q <= '0;
    end else if (read_fire && burst_q != BurstMax) begin
      burst_q <= burst_q + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  logic pipe_held;

  assign pipe_held = pipe_valid_i & pipe_stop_o;

  a_read_not_past_evict :
  assert property (disable iff (!rst_ni) read_fire |-> slot_match == '0 && !input_match);

  a_one_grant :
  assert property (disable iff (!rst_ni) !(grant_read && grant_queue));

  a_queue_wait_bound :
  assert property (disable iff (!rst_ni)
    queue_valid && !out_stop_i && burst_q == BurstMax |-> queue_fire);

  a_read_ops :
  assert property (disable iff (!rst_ni)
    read_valid_i |-> read_i.op inside {ReqReadShared, ReqReadUnique, ReqUpgrade});

  a_pipe_ops :
  assert property (disable iff (!rst_ni)
    pipe_valid_i |-> pipe_i.op inside {ReqWriteBack, ReqWriteClean, ReqEvict});

  a_pipe_persist :
  assert property (disable iff (!rst_ni) pipe_held |=> pipe_valid_i && $stable(pipe_i));
`endif

endmodule
