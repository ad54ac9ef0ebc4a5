// Response buffer of one load port, merging pipe results and fill answers.
module gl_ld_pipe_rsp
  import gl_pkg::*;
#(
  parameter type ld_rsp_t = gl_ld_rsp_t,
  parameter type ld_kill_t = gl_ld_kill_t,
  parameter int unsigned Depth = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // PIPE RESULTS, S3 OLDER THAN S2
  input  logic    s3_busy_i,   // S3 holds a load with a reserved entry
  input  logic    s3_valid_i,
  input  ld_rsp_t s3_rsp_i,
  input  logic    s3_mark_i,
  input  logic    s2_valid_i,
  input  ld_rsp_t s2_rsp_i,
  input  logic    s2_mark_i,
  output logic    s2_room_o,

  // FILL ANSWERS
  input  logic         fill_valid_i,
  input  gl_fill_rsp_t fill_rsp_i,
  output logic         fill_stop_o,

  // KILL AND NOTICE ORDER
  input  logic     ld_kill_valid_i,
  input  ld_kill_t ld_kill_i,
  input  logic     notice_mark_i,
  output logic     marked_o,

  // CORE
  output logic    ld_rsp_valid_o,
  output ld_rsp_t ld_rsp_o,
  input  logic    ld_rsp_stop_i,
  output logic    empty_o
);

  localparam int unsigned CountW = unsigned'($clog2(Depth + 1));
  localparam int unsigned IndexW = unsigned'($clog2(Depth));
  localparam int unsigned NumWrites = 3;

  function automatic logic killed(logic [LdIdW-1:0] id, logic kill_valid, ld_kill_t kill);
    return kill_valid && ld_kill_covers(id, kill.id, kill.younger);
  endfunction

  // ENTRIES
  // Entry 0 is the head and drives the port directly. Entries stay packed
  // toward the head, so the occupied entries are exactly 0 to count-1.
  logic    [ Depth-1:0] ent_live_q;  // cleared by a kill, dropped at the head
  logic    [ Depth-1:0] ent_mark_q;
  ld_rsp_t [ Depth-1:0] ent_rsp_q;
  logic    [CountW-1:0] count_q;
  logic                 fill_wait_q;  // a fill answer was refused last cycle
  logic                 ready_q;

  logic    [ Depth-1:0] ent_valid;
  logic    [ Depth-1:0] ent_live_d;
  logic    [ Depth-1:0] ent_mark_d;
  ld_rsp_t [ Depth-1:0] ent_rsp_d;
  logic    [CountW-1:0] count_d;

  assign ent_valid = ~({Depth{1'b1}} << count_q);

  // ROOM
  // S2 and the fill path decide from registered counts only. S3's load
  // already holds its entry. When a fill answer has waited, S2 leaves it one.
  logic [CountW:0] used;
  logic [CountW:0] free;
  logic            fill_first;

  assign used        = (CountW + 1)'(count_q) + (CountW + 1)'(s3_busy_i);
  assign free        = (CountW + 1)'(Depth) - used;
  assign fill_first  = fill_wait_q & ~s3_busy_i;

  assign s2_room_o   = ready_q & (fill_first ? free >= 2 : free >= 1);
  assign fill_stop_o = ~ready_q | s3_busy_i | (fill_first ? free < 1 : free < 2);

  // FILL ALIGNMENT
  ld_rsp_t fill_rsp;

  always_comb begin
    fill_rsp = '0;
    fill_rsp.id = fill_rsp_i.id;
    fill_rsp.data = ld_align(fill_rsp_i.word, fill_rsp_i.offset, fill_rsp_i.size, fill_rsp_i.sign);
    fill_rsp.status = fill_rsp_i.error ? LdError : LdOk;
  end

  // WRITES IN ORDER
  logic    [NumWrites-1:0] wr_valid;
  ld_rsp_t [NumWrites-1:0] wr_rsp;
  logic    [NumWrites-1:0] wr_mark;
  logic                    fill_take;

  assign fill_take = fill_valid_i & ~fill_stop_o;

  // A write whose id is killed in this cycle is dropped on the way in.
  always_comb begin
    wr_valid[0] = s3_valid_i;
    wr_rsp[0]   = s3_rsp_i;
    wr_mark[0]  = s3_mark_i;
    wr_valid[1] = s2_valid_i;
    wr_rsp[1]   = s2_rsp_i;
    wr_mark[1]  = s2_mark_i;
    wr_valid[2] = fill_take;
    wr_rsp[2]   = fill_rsp;
    wr_mark[2]  = 1'b0;
    for (int unsigned w = 0; w < NumWrites; w++) begin
      wr_valid[w] = wr_valid[w] & ~killed(wr_rsp[w].id, ld_kill_valid_i, ld_kill_i);
      wr_mark[w]  = wr_mark[w] | notice_mark_i;
    end
  end

  // HEAD
  logic head_killed;
  logic pop;

  assign head_killed    = killed(ent_rsp_q[0].id, ld_kill_valid_i, ld_kill_i);

  // A dead or killed head leaves without a transfer.
  assign pop            = ent_valid[0] & (~ent_live_q[0] | head_killed | ~ld_rsp_stop_i);

  // The kill wins over a transfer in its own cycle, so valid drops at once.
  assign ld_rsp_valid_o = ent_valid[0] & ent_live_q[0] & ~head_killed;
  assign ld_rsp_o       = ent_rsp_q[0];

  // NEXT STATE
  always_comb begin
    logic [CountW-1:0] slot;

    ent_live_d = ent_live_q;
    ent_mark_d = ent_mark_q;
    ent_rsp_d  = ent_rsp_q;
    if (pop) begin
      ent_live_d = ent_live_q >> 1;
      ent_mark_d = ent_mark_q >> 1;
      for (int unsigned i = 0; i + 1 < Depth; i++) begin
        ent_rsp_d[i] = ent_rsp_q[i+1];
      end
    end

    for (int unsigned i = 0; i < Depth; i++) begin
      ent_live_d[i] = ent_live_d[i] & ~killed(ent_rsp_d[i].id, ld_kill_valid_i, ld_kill_i);
      ent_mark_d[i] = ent_mark_d[i] | notice_mark_i;
    end

    slot = count_q - CountW'(pop);
    for (int unsigned w = 0; w < NumWrites; w++) begin
      if (wr_valid[w] && slot < CountW'(Depth)) begin
        ent_live_d[IndexW'(slot)] = 1'b1;
        ent_mark_d[IndexW'(slot)] = wr_mark[w];
        ent_rsp_d[IndexW'(slot)]  = wr_rsp[w];
        slot                      = slot + 1'b1;
      end
    end
    count_d = slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_live_q  <= '0;
      ent_mark_q  <= '0;
      count_q     <= '0;
      fill_wait_q <= 1'b0;
      ready_q     <= 1'b0;
    end else begin
      ent_live_q  <= ent_live_d;
      ent_mark_q  <= ent_mark_d;
      count_q     <= count_d;
      fill_wait_q <= fill_valid_i & fill_stop_o;
      ready_q     <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    ent_rsp_q <= ent_rsp_d;
  end

  assign marked_o = |(ent_valid & ent_live_q & ent_mark_q);

  assign empty_o  = count_q == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  logic [CountW:0] num_writes;

  always_comb begin
    num_writes = '0;
    for (int unsigned w = 0; w < NumWrites; w++) begin
      num_writes = num_writes + (CountW + 1)'(wr_valid[w]);
    end
  end

  a_count_bound :
  assert property (disable iff (!rst_ni) count_q <= CountW'(Depth));

  a_no_overflow :
  assert property (disable iff (!rst_ni)
    (CountW + 1)'(count_q) - (CountW + 1)'(pop) + num_writes <= (CountW + 1)'(Depth));

  a_s3_reserved :
  assert property (disable iff (!rst_ni) s3_valid_i |-> s3_busy_i);

  a_s2_room :
  assert property (disable iff (!rst_ni) s2_valid_i |-> s2_room_o);

  logic rsp_held;
  logic rsp_present;
  logic fill_killed;
  logic fill_held;

  assign rsp_held    = ld_rsp_valid_o & ld_rsp_stop_i;
  assign rsp_present = ld_rsp_valid_o | head_killed;
  assign fill_killed = killed(fill_rsp_i.id, ld_kill_valid_i, ld_kill_i);
  assign fill_held   = fill_valid_i & fill_stop_o & ~fill_killed;

  // A held response may only vanish through a kill.
  a_rsp_persist :
  assert property (disable iff (!rst_ni) rsp_held |=> rsp_present && $stable(ld_rsp_o));

  a_fill_persist :
  assert property (disable iff (!rst_ni) fill_held |=> fill_valid_i && $stable(fill_rsp_i));

  a_known :
  assert property (disable iff (!rst_ni) !$isunknown({ld_rsp_valid_o, fill_stop_o, s2_room_o}));
`endif

endmodule
