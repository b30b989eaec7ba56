// ls_eqgen: walks the window and emits one row per cycle to the eliminator: the T*m equations
// (C A^t) s(0) = y(t) + C q(t) + D u(t) in sample order, then output order, then the s(0)
// queries e_j and the s(T) queries [row j of A^T | q_j(T)] (doc/lin_solve.rst, "ls_eqgen").
module ls_eqgen
  import lin_solve_pkg::*;
#(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16
) (
    input logic clk,
    input logic rst_n,
    ls_ctl_if.eqgen ctl,
    ls_cfg_if.eqgen cfg,
    ls_win_if.reader win,
    ls_row_if.gen row
);

  typedef enum logic [1:0] {
    EG_IDLE,
    EG_EQ,    // equations, sample t_q, output idx_q
    EG_INIT,  // s(0) queries, bit idx_q
    EG_FINAL  // s(T) queries, bit idx_q
  } eg_state_t;

  eg_state_t state_q;
  logic [SAMPLE_W-1:0] t_q;
  logic [INDEX_W-1:0] idx_q;
  logic [N-1:0][N-1:0] power_q;  // W = A^t, row r = row r of A^t
  logic [N-1:0] drift_q;  // q(t): the inputs' contribution to the state

  // ---------------------------------------------------------------- runtime dimensions
  // Every matrix bit at a row or column beyond n, l or m is used as 0, so stale contents of the
  // registers beyond the dimensions never reach a row.
  logic [N-1:0] n_mask;
  logic [L-1:0] l_mask;
  logic [N-1:0][N-1:0] a_eff;
  logic [N-1:0][L-1:0] b_eff;

  always_comb begin
    for (int bit_idx = 0; bit_idx < N; bit_idx++) begin
      n_mask[bit_idx] = DIM_N_W'(bit_idx) < cfg.dim_n;
    end
    for (int bit_idx = 0; bit_idx < L; bit_idx++) begin
      l_mask[bit_idx] = DIM_L_W'(bit_idx) < cfg.dim_l;
    end
    for (int r = 0; r < N; r++) begin
      a_eff[r] = n_mask[r] ? (cfg.a_rows[r] & n_mask) : '0;
      b_eff[r] = n_mask[r] ? (cfg.b_rows[r] & l_mask) : '0;
    end
  end

  // ---------------------------------------------------------------- the current sample
  logic [L-1:0] sample_u;
  logic sample_y;
  logic [N-1:0] c_sel;
  logic [L-1:0] d_sel;

  assign win.rd_index = t_q;
  assign sample_u = win.rd_u & l_mask;

  always_comb begin
    sample_y = 1'b0;
    c_sel = '0;
    d_sel = '0;
    for (int out = 0; out < M; out++) begin
      if (idx_q == INDEX_W'(out)) begin
        sample_y = win.rd_y[out];
        c_sel = cfg.c_rows[out] & n_mask;
        d_sel = cfg.d_rows[out] & l_mask;
      end
    end
  end

  // ---------------------------------------------------------------- row arithmetic
  logic [N-1:0] eq_coef;  // C_i A^t
  logic eq_rhs;
  logic [N-1:0][N-1:0] power_next;  // A^(t+1) = A A^t
  logic [N-1:0] drift_next;  // q(t+1) = A q(t) + B u(t)
  logic [N-1:0] query_unit;  // e_j
  logic [N-1:0] final_coef;  // row j of A^T
  logic final_rhs;  // q_j(T)

  always_comb begin
    eq_coef = '0;
    for (int k = 0; k < N; k++) begin
      if (c_sel[k]) begin
        eq_coef = eq_coef ^ power_q[k];
      end
    end
    eq_rhs = sample_y ^ (^(c_sel & drift_q)) ^ (^(d_sel & sample_u));
  end

  always_comb begin
    for (int r = 0; r < N; r++) begin
      power_next[r] = '0;
      for (int k = 0; k < N; k++) begin
        if (a_eff[r][k]) begin
          power_next[r] = power_next[r] ^ power_q[k];
        end
      end
      drift_next[r] = (^(a_eff[r] & drift_q)) ^ (^(b_eff[r] & sample_u));
    end
  end

  always_comb begin
    query_unit = '0;
    final_coef = '0;
    final_rhs  = 1'b0;
    for (int j = 0; j < N; j++) begin
      if (idx_q == INDEX_W'(j)) begin
        query_unit[j] = 1'b1;
        final_coef = power_q[j];
        final_rhs = drift_q[j];
      end
    end
  end

  // ---------------------------------------------------------------- schedule
  logic last_output;
  logic last_sample;
  logic last_bit;

  assign last_output = idx_q == INDEX_W'(cfg.dim_m - 1'b1);
  // ls_cmd never starts a solve with a window longer than T_MAX; stopping there as well keeps
  // the walk inside the storage whatever the length says.
  assign last_sample = ({1'b0, t_q} == (cfg.win_len - 1'b1)) || (t_q == SAMPLE_W'(T_MAX - 1));
  assign last_bit = idx_q == INDEX_W'(cfg.dim_n - 1'b1);

  logic row_valid_q;
  logic [N-1:0] row_coef_q;
  logic row_rhs_q;
  logic [KIND_W-1:0] row_kind_q;
  logic [SAMPLE_W-1:0] row_sample_q;
  logic [INDEX_W-1:0] row_index_q;
  logic row_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= EG_IDLE;
      t_q <= '0;
      idx_q <= '0;
      row_valid_q <= 1'b0;
      row_last_q <= 1'b0;
    end else begin
      row_valid_q <= 1'b0;
      row_last_q  <= 1'b0;
      if (ctl.op_abort) begin
        state_q <= EG_IDLE;
      end else if (ctl.solve_start) begin
        state_q <= EG_EQ;
        t_q <= '0;
        idx_q <= '0;
      end else begin
        unique case (state_q)
          EG_EQ: begin
            row_valid_q <= 1'b1;
            if (last_output) begin
              idx_q <= '0;
              if (last_sample) begin
                state_q <= EG_INIT;
                t_q <= '0;
              end else begin
                t_q <= t_q + 1'b1;
              end
            end else begin
              idx_q <= idx_q + 1'b1;
            end
          end
          EG_INIT: begin
            row_valid_q <= 1'b1;
            if (last_bit) begin
              state_q <= EG_FINAL;
              idx_q   <= '0;
            end else begin
              idx_q <= idx_q + 1'b1;
            end
          end
          EG_FINAL: begin
            row_valid_q <= 1'b1;
            if (last_bit) begin
              state_q <= EG_IDLE;
              row_last_q <= 1'b1;
              idx_q <= '0;
            end else begin
              idx_q <= idx_q + 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // W and q restart at every solve and advance after the last output of each sample. Row payload
  // is loaded in every cycle a row is formed and read only with row_valid.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_q <= '0;
      drift_q <= '0;
    end else if (ctl.solve_start) begin
      for (int r = 0; r < N; r++) begin
        power_q[r] <= '0;
        power_q[r][r] <= n_mask[r];
      end
      drift_q <= '0;
    end else if (state_q == EG_EQ && last_output) begin
      power_q <= power_next;
      drift_q <= drift_next;
    end
  end

  always_ff @(posedge clk) begin
    unique case (state_q)
      EG_INIT: begin
        row_coef_q <= query_unit;
        row_rhs_q <= 1'b0;
        row_kind_q <= ROW_INIT;
        row_sample_q <= '0;
      end
      EG_FINAL: begin
        row_coef_q <= final_coef;
        row_rhs_q <= final_rhs;
        row_kind_q <= ROW_FINAL;
        row_sample_q <= '0;
      end
      default: begin
        row_coef_q <= eq_coef;
        row_rhs_q <= eq_rhs;
        row_kind_q <= ROW_EQ;
        row_sample_q <= t_q;
      end
    endcase
    row_index_q <= idx_q;
  end

  assign row.valid = row_valid_q;
  assign row.coef = row_coef_q;
  assign row.rhs = row_rhs_q;
  assign row.kind = row_kind_q;
  assign row.sample = row_sample_q;
  assign row.index = row_index_q;
  assign row.last = row_last_q;

endmodule
