// tb_lin_block_pkg: GF(2) linear automaton s(t+1) = A s(t) + B u(t), y(t) = C s(t) + D u(t)
// standing in for the linear block tapped by lin_chk. Bit strings list element 1 first.
package tb_lin_block_pkg;
  import tb_common_pkg::*;

  localparam int MAX_ORDER = 64;

  class tb_lin_block;
    bit defined;
    int order;  // n, the state size
    logic [MAX_ORDER-1:0] a_rows[$];
    logic [MAX_ORDER-1:0] b_rows[$];
    logic [MAX_ORDER-1:0] c_rows[$];
    logic [MAX_ORDER-1:0] d_rows[$];
    logic [MAX_ORDER-1:0] state;

    function new();
      defined = 0;
      order   = 0;
      state   = '0;
    endfunction

    function void define(int n, int m, int l);
      if (m != cfg.m || l != cfg.l)
        $fatal(1, "linsys: m=%0d l=%0d, the design has M=%0d L=%0d", m, l, cfg.m, cfg.l);
      if (n < 1 || n > MAX_ORDER) $fatal(1, "linsys: n=%0d outside 1..%0d", n, MAX_ORDER);
      order = n;
      a_rows.delete();
      b_rows.delete();
      c_rows.delete();
      d_rows.delete();
      state   = '0;
      defined = 1;
    endfunction

    // "0110" -> bit 0 = first character.
    static function logic [MAX_ORDER-1:0] bits_of(string text, int width, string what);
      logic [MAX_ORDER-1:0] bits;
      bits = '0;
      if (text.len() != width)
        $fatal(1, "lin: %s '%s' has %0d bits, %0d expected", what, text, text.len(), width);
      for (int i = 0; i < width; i++) begin
        if (text[i] == "1") bits[i] = 1'b1;
        else if (text[i] != "0") $fatal(1, "lin: %s '%s' is not a bit string", what, text);
      end
      return bits;
    endfunction

    function void add_row(string matrix, string text);
      if (!defined) $fatal(1, "lin: %s row before linsys", matrix);
      case (matrix)
        "A": begin
          if (a_rows.size() >= order) $fatal(1, "lin: too many A rows");
          a_rows.push_back(bits_of(text, order, "A row"));
        end
        "B": begin
          if (b_rows.size() >= order) $fatal(1, "lin: too many B rows");
          b_rows.push_back(bits_of(text, cfg.l, "B row"));
        end
        "C": begin
          if (c_rows.size() >= cfg.m) $fatal(1, "lin: too many C rows");
          c_rows.push_back(bits_of(text, order, "C row"));
        end
        default: begin
          if (d_rows.size() >= cfg.m) $fatal(1, "lin: too many D rows");
          d_rows.push_back(bits_of(text, cfg.l, "D row"));
        end
      endcase
    endfunction

    function void set_state(string text);
      if (!defined) $fatal(1, "lin: linstate before linsys");
      state = bits_of(text, order, "linstate");
    endfunction

    function void check_complete();
      if (!defined || a_rows.size() != order || b_rows.size() != order || c_rows.size() != cfg.m ||
          d_rows.size() != cfg.m)
        $fatal(1, "lin: linear block incomplete (linsys and all A, B, C, D rows needed)");
    endfunction

    // y(t) = C s(t) + D u(t)
    function logic [M_MAX-1:0] output_for(logic [L_MAX-1:0] u);
      logic [M_MAX-1:0] y;
      logic [MAX_ORDER-1:0] u_wide;
      u_wide = MAX_ORDER'(u);
      y = '0;
      for (int j = 0; j < cfg.m; j++)
      y[j] = parity64(c_rows[j] & state) ^ parity64(d_rows[j] & u_wide);
      return y;
    endfunction

    // s(t+1) = A s(t) + B u(t)
    function void advance(logic [L_MAX-1:0] u);
      logic [MAX_ORDER-1:0] next;
      logic [MAX_ORDER-1:0] u_wide;
      next   = '0;
      u_wide = MAX_ORDER'(u);
      for (int i = 0; i < order; i++)
      next[i] = parity64(a_rows[i] & state) ^ parity64(b_rows[i] & u_wide);
      state = next;
    endfunction
  endclass

endpackage
