// Core model of the committed-store channel, with the sb_empty_o checks.
module gl_tb_store
  import gl_pkg::*;
  import gl_tb_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge
) (
  input logic clk_i,
  input logic dut_rst_ni,

  output logic       st_valid_o,
  output gl_st_req_t st_o,
  input  logic       st_stop_i,
  input  logic       sb_empty_i
);

  class gl_tb_store_item;
    logic [LineW-1:0] line;
    logic [      2:0] word;
    logic [      7:0] mask;
    logic [     63:0] data;
    int               index;  // the reference model's number, -1 for a misaligned mask
    bit               sent;
  endclass

  // SETTINGS
  longint unsigned seed;
  int unsigned num_stores;
  int unsigned store_pct;  // chance per cycle of a new store
  int unsigned bubble_pct;
  int unsigned misalign_pct;
  bit ordered;  // the whole program is drawn before traffic and the core model releases it

  // STATE
  gl_tb_rng plan_rng;
  gl_tb_rng time_rng;
  logic [LineW-1:0] pool[$];
  gl_tb_store_item script[$];
  gl_tb_store_item offer;
  gl_tb_store_item planned[$];
  int unsigned next_store;  // first store of the program not yet offered
  bit traffic;
  bit paused;
  bit was_reset;
  bit aligned_last_edge;  // an aligned store transferred at the previous edge
  bit empty_seen_low;

  // STATISTICS
  int unsigned drawn;
  longint unsigned transferred;
  longint unsigned misaligned_sent;
  longint unsigned stop_cycles;
  longint unsigned bubbles;  // cycles a released store was held back
  longint unsigned empty_rises;
  longint unsigned last_transfer_cycle;
  longint unsigned offer_cycle;
  logic [PaW-1:3] first_misaligned_wpa;
  logic [PaW-1:3] last_misaligned_wpa;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stores=%d", num_stores)) num_stores = 0;
    if (!$value$plusargs("store_pct=%d", store_pct)) store_pct = 30;
    if (!$value$plusargs("store_bubble_pct=%d", bubble_pct)) bubble_pct = 0;
    if (!$value$plusargs("st_misalign_pct=%d", misalign_pct)) misalign_pct = 0;
    ordered = $test$plusargs("ordered_stores");
    plan_rng = new(seed, 20);
    time_rng = new(seed, 21);
    offer = null;
    traffic = 1'b0;
    paused = 1'b0;
    st_valid_o = 1'b0;
    st_o = '0;
  end

  // MASKS
  function automatic logic [7:0] aligned_mask(int unsigned size, int unsigned slot);
    case (size)
      0: return 8'h01 << slot;
      1: return 8'h03 << (2 * (slot % 4));
      2: return 8'h0f << (4 * (slot % 2));
      default: return 8'hff;
    endcase
  endfunction

  function automatic logic [7:0] misaligned_mask();
    logic [7:0] mask;
    do mask = 8'(plan_rng.next()); while (st_mask_aligned(mask) && mask != 8'h00);
    return mask;
  endfunction

  function automatic gl_tb_store_item make(logic [LineW-1:0] line, logic [2:0] word,
                                           logic [7:0] mask);
    gl_tb_store_item item = new;
    ensure_line(line);
    item.line  = line;
    item.word  = word;
    item.mask  = mask;
    item.data  = gl_ref_fresh(64'(line), int'(word), plan_rng.next());
    item.index = -1;
    if (st_mask_aligned(mask))
      item.index = gl_ref_st_offer(64'(line), int'(word), int'(mask), item.data);
    return item;
  endfunction

  function automatic gl_tb_store_item draw();
    logic [LineW-1:0] line = pool[plan_rng.below(pool.size())];
    logic [2:0] word = 3'(plan_rng.below(8));
    logic [7:0] mask;
    if (plan_rng.chance(misalign_pct)) mask = misaligned_mask();
    else mask = aligned_mask(plan_rng.below(4), plan_rng.below(8));
    drawn++;
    return make(line, word, mask);
  endfunction

  // a scripted store goes ahead of the random ones
  function automatic void push(logic [LineW-1:0] line, logic [2:0] word, logic [7:0] mask);
    script.push_back(make(line, word, mask));
  endfunction

  function automatic bit done();
    return offer == null && script.size() == 0 && (!traffic || drawn >= num_stores) &&
        next_store >= planned.size();
  endfunction

  // ORDERED PROGRAM
  // Every store is drawn and offered to the reference model before any traffic, so its data
  // does not depend on which stores were live when it was drawn.
  function automatic void plan_program();
    if (!ordered || planned.size() != 0 || num_stores == 0) return;
    while (drawn < num_stores) planned.push_back(draw());
  endfunction

  function automatic int unsigned program_size();
    return planned.size();
  endfunction

  // PA[55:3] of a store, and whether it can change memory at all
  function automatic logic [LineW+2:0] program_word(int unsigned index);
    return {planned[index].line, planned[index].word};
  endfunction

  function automatic bit program_effective(int unsigned index);
    return planned[index].index >= 0;
  endfunction

  function automatic bit program_sent(int unsigned index);
    return planned[index].sent;
  endfunction

  always @(posedge clk_i) step();

  task automatic step();
    bit aligned_now = 1'b0;

    // IN RESET
    // The offered store stays valid through reset and must transfer in the first cycle after it.
    if (!dut_rst_ni) begin
      if (!was_reset) gl_ref_st_reset(64'(cycle));
      was_reset = 1'b1;
      aligned_last_edge = 1'b0;
      if (!sb_empty_i) tb_error("sb_empty_o is low during reset");
      if (offer == null && script.size() != 0) begin
        offer = script.pop_front();
        offer_cycle = cycle;
        st_valid_o <= 1'b1;
        st_o.wpa   <= {offer.line, offer.word};
        st_o.mask  <= offer.mask;
        st_o.data  <= offer.data;
      end
      return;
    end
    if (was_reset && offer != null && st_stop_i)
      tb_error("a store waiting through reset is not taken in the first cycle after it");
    was_reset = 1'b0;

    // SB_EMPTY
    if (aligned_last_edge && sb_empty_i)
      tb_error("sb_empty_o is high in the cycle after a store transferred");
    if (sb_empty_i && !aligned_last_edge) begin
      if (empty_seen_low) empty_rises++;
      empty_seen_low = 1'b0;
      gl_ref_st_empty(64'(cycle));
    end
    if (!sb_empty_i) empty_seen_low = 1'b1;

    // TRANSFER
    if (st_valid_o && st_stop_i) stop_cycles++;
    if (st_valid_o && !st_stop_i) begin
      transferred++;
      last_transfer_cycle = cycle;
      if (offer.index >= 0) begin
        gl_ref_st_transfer(64'(offer.line), offer.index, 64'(cycle));
        aligned_now = 1'b1;
      end else begin
        if (misaligned_sent == 0) first_misaligned_wpa = {offer.line, offer.word};
        last_misaligned_wpa = {offer.line, offer.word};
        misaligned_sent++;
      end
      tb_note(2, $sformatf(
              "store line %h word %0d mask %02h data %016h",
              offer.line,
              offer.word,
              offer.mask,
              offer.data
              ));
      offer.sent = 1'b1;
      offer = null;
    end
    aligned_last_edge = aligned_now;

    // NEXT STORE
    if (offer == null) begin
      st_valid_o <= 1'b0;
      if (script.size() != 0) begin
        offer = script.pop_front();
      end else if (ordered) begin
        plan_program();
        if (traffic && !paused && next_store < gl_tb_top.u_core.stores_released()) begin
          if (time_rng.chance(bubble_pct)) bubbles++;
          else offer = planned[next_store++];
        end
      end else if (traffic && !paused && drawn < num_stores && pool.size() != 0 && !time_rng.chance(
              bubble_pct
          ) && time_rng.chance(
              store_pct
          )) begin
        offer = draw();
      end
      if (offer != null) begin
        offer_cycle = cycle;
        st_valid_o <= 1'b1;
        st_o.wpa   <= {offer.line, offer.word};
        st_o.mask  <= offer.mask;
        st_o.data  <= offer.data;
      end
    end
  endtask

endmodule
