// Reference records and data of the miss file testbench.
package gl_mshr_tb_pkg;
  import gl_pkg::*;

  // PHASES OF A LINE'S MISS
  typedef enum int {
    PhQueue,  // waits in the pending-miss queue
    PhMshr,   // holds an MSHR
    PhFill,   // both beats in, line visible in the fill buffer until install done
    PhDone    // out of every compare, answers may remain
  } phase_e;

  typedef enum int {
    LdWait,      // not yet accepted, or told to retry
    LdAccepted,  // a target in a miss
    LdAnswered,
    LdKilled
  } ld_state_e;

  typedef class miss_c;

  class load_c;
    int                    serial;
    logic      [LdIdW-1:0] id;
    logic      [LineW-1:0] line;
    logic      [ OffW-1:0] offset;
    gl_size_e              size;
    logic                  sign;
    int                    pipe;
    ld_state_e             state;
    int                    kill_cycle;
    miss_c                 miss;
  endclass

  class miss_c;
    int                     serial;
    logic       [LineW-1:0] line;
    gl_req_op_e             op;
    logic                   upgrade;  // loads retry
    logic                   granted;  // Comp arrived, no more targets
    phase_e                 phase;
    int                     count;
    logic                   first_half;  // offset[5] of the first target
    logic                   requested;
    int                     txn;
    int                     gen;
    logic       [      1:0] beats;
    logic       [      1:0] error;
    gl_moesi_e              grant;
    int                     wake_cycle;  // install done or failed fill, -1 before
    int                     full_cycle;  // last beat in, -1 before
    load_c                  loads                                                      [$];
    int                     stores                                                     [$];
    logic                   amo;
    logic                   inst_sent;
    logic       [      2:0] first_code;  // grant field of the first beat
    logic                   voided;  // read answered by Comp, list not yet handed over
    int                     void_cycle;
    logic                   ack_held;  // CompAck waits for the install
    int                     ack_cycle;  // cycle the CompAck became owed
    int                     ack_passed;  // other CompAcks sent while this one was due
    logic       [      1:0] sent;  // beats the home has sent through the port
    logic                   failing;  // a flagged beat was reported, takes no target
    int                     fail_cycle;
  endclass

  // home data of one fetch of a line
  function automatic logic [WordW-1:0] home_word(logic [LineW-1:0] line, int gen, int word);
    logic [WordW-1:0] mix;
    mix = 64'(line) * 64'h9e37_79b9_7f4a_7c15;
    return mix ^ (64'(gen) << 40) ^ (64'(word) << 3) ^ 64'h0123_4567_89ab_cdef;
  endfunction

  function automatic logic [BeatW-1:0] home_beat(logic [LineW-1:0] line, int gen, int beat);
    logic [BeatW-1:0] data;
    for (int w = 0; w < 4; w++) data[w*WordW+:WordW] = home_word(line, gen, beat * 4 + w);
    return data;
  endfunction

  // a is younger than b in the load queue, written from the id definition
  function automatic logic id_younger(logic [LdIdW-1:0] a, logic [LdIdW-1:0] b);
    logic [LdIdW-1:0] distance;
    distance = a - b;
    return distance != 0 && distance < (1 << (LdIdW - 1));
  endfunction

endpackage
