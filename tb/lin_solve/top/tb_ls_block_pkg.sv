// tb_ls_block_pkg: the GF(2) linear block under test, s(t+1) = A s(t) + B u(t),
// y(t) = C s(t) + D u(t), from its row masks (row r of A: bit c is A[r][c]).
package tb_ls_block_pkg;
  import tb_ls_common_pkg::*;

  class tb_ls_block;
    int n;
    int m;
    int l;
    logic [STATE_W-1:0] a_rows[STATE_W];
    logic [TAP_W-1:0] b_rows[STATE_W];
    logic [STATE_W-1:0] c_rows[TAP_W];
    logic [TAP_W-1:0] d_rows[TAP_W];
    logic [STATE_W-1:0] state;
    longint unsigned samples;

    function new();
      define(0, 0, 0);
    endfunction

    function void define(int n_states, int n_outputs, int n_inputs);
      n = n_states;
      m = n_outputs;
      l = n_inputs;
      foreach (a_rows[r]) a_rows[r] = '0;
      foreach (b_rows[r]) b_rows[r] = '0;
      foreach (c_rows[i]) c_rows[i] = '0;
      foreach (d_rows[i]) d_rows[i] = '0;
      state = '0;
    endfunction

    function logic [STATE_W-1:0] state_mask();
      return STATE_W'((32'd1 << n) - 1);
    endfunction

    function logic [TAP_W-1:0] input_mask();
      return TAP_W'((32'd1 << l) - 1);
    endfunction

    function logic [TAP_W-1:0] output_mask();
      return TAP_W'((32'd1 << m) - 1);
    endfunction

    // The block's outputs for input u in its present state (inputs beyond l are not the
    // block's; outputs beyond m are 0).
    function logic [TAP_W-1:0] output_for(logic [TAP_W-1:0] u);
      logic [TAP_W-1:0] y;
      logic [TAP_W-1:0] used;
      used = u & input_mask();
      y = '0;
      for (int i = 0; i < m; i++) y[i] = ^(c_rows[i] & state_mask() & state) ^ ^(d_rows[i] & used);
      return y;
    endfunction

    function void advance(logic [TAP_W-1:0] u);
      logic [STATE_W-1:0] next;
      logic [  TAP_W-1:0] used;
      used = u & input_mask();
      next = '0;
      for (int r = 0; r < n; r++)
      next[r] = ^(a_rows[r] & state_mask() & state) ^ ^(b_rows[r] & used);
      state = next;
      samples++;
    endfunction
  endclass

endpackage
