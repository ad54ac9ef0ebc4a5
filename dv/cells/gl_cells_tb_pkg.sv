// Item type and random helpers shared by the cell testbench.
package gl_cells_tb_pkg;

  typedef struct packed {
    logic [31:0] seq;
    logic [15:0] check;
  } item_t;

  function automatic logic [15:0] item_check(logic [31:0] seq);
    return seq[15:0] ^ seq[31:16] ^ 16'ha5c3;
  endfunction

  function automatic item_t make_item(logic [31:0] seq);
    item_t item;
    item.seq   = seq;
    item.check = item_check(seq);
    return item;
  endfunction

  // xorshift32, so every simulator draws the same sequence for one seed
  function automatic logic [31:0] next_rand(logic [31:0] state);
    logic [31:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic logic [31:0] seed_state(int unsigned seed, int unsigned salt);
    logic [31:0] x;
    x = 32'h9e3779b9 ^ (seed * 32'h85ebca6b) ^ (salt * 32'hc2b2ae35);
    if (x == '0) x = 32'h1;
    return next_rand(next_rand(x));
  endfunction

endpackage
