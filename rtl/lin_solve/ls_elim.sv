// ls_elim: online Gauss-Jordan eliminator over GF(2). N pivot rows of N+1 bits, slot c holding
// the pivot led by column c, kept in reduced row-echelon form so that one row per cycle is
// reduced by all pivots at once and, if new, inserted with its column cleared from the others.
module ls_elim
  import lin_solve_pkg::*;
#(
    parameter int N = 8
) (
    input logic clk,
    input logic rst_n,
    ls_ctl_if.elim ctl,
    ls_row_if.elim row,
    ls_sol_if.elim sol
);

  localparam int ROW_W = N + 1;  // coefficients [N-1:0], right-hand side [N]

  typedef enum logic [1:0] {
    EL_IDLE,
    EL_RUN,    // taking rows
    EL_FROZEN  // an inconsistent equation was found: rows pass until the last one, unused
  } el_state_t;

  el_state_t state_q;
  logic [N-1:0] piv_valid_q;
  logic [N-1:0][ROW_W-1:0] piv_q;
  logic [RANK_W-1:0] rank_q;

  // ---------------------------------------------------------------- reduce
  // No pivot has a 1 in another pivot's column, so XORing in every pivot whose column is set
  // in the incoming row clears all of them at once: no pivot order, no chain of steps.
  logic [ROW_W-1:0] row_in;
  logic [ROW_W-1:0] reduced;
  logic [N-1:0] red_coef;
  logic red_rhs;
  logic red_free;  // a coefficient bit is left: the row is independent

  assign row_in = {row.rhs, row.coef};

  always_comb begin
    reduced = row_in;
    for (int col = 0; col < N; col++) begin
      if (piv_valid_q[col] && row.coef[col]) begin
        reduced = reduced ^ piv_q[col];
      end
    end
  end

  assign red_coef = reduced[N-1:0];
  assign red_rhs  = reduced[N];
  assign red_free = |red_coef;

  // ---------------------------------------------------------------- leading free column
  // One-hot of the lowest set coefficient bit. Each bit looks at an OR tree of the bits below
  // it rather than a ripple chain, which keeps the encoder a few gates deep at N = 16.
  logic [N-1:0] lead;

  always_comb begin
    for (int col = 0; col < N; col++) begin
      lead[col] = red_coef[col];
      for (int lower = 0; lower < col; lower++) begin
        if (red_coef[lower]) begin
          lead[col] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------- row decisions
  logic active;
  logic is_eq;
  logic insert;
  logic contradiction;
  logic query;

  assign active = row.valid && state_q == EL_RUN && !ctl.op_abort;
  assign is_eq = row.kind == ROW_EQ;
  assign insert = active && is_eq && red_free;
  assign contradiction = active && is_eq && !red_free && red_rhs;
  assign query = active && !is_eq;

  // ---------------------------------------------------------------- pivots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piv_valid_q <= '0;
      piv_q <= '0;
      rank_q <= '0;
    end else if (ctl.solve_start) begin
      piv_valid_q <= '0;
      piv_q <= '0;
      rank_q <= '0;
    end else if (ctl.op_abort && state_q != EL_IDLE) begin
      rank_q <= '0;
    end else if (insert) begin
      // The new pivot is zero in every pivot column, so XORing it into a pivot that has a 1 in
      // the new column clears that column and keeps the form reduced.
      for (int col = 0; col < N; col++) begin
        if (lead[col]) begin
          piv_valid_q[col] <= 1'b1;
          piv_q[col] <= reduced;
        end else if (piv_valid_q[col] && |(piv_q[col][N-1:0] & lead)) begin
          piv_q[col] <= piv_q[col] ^ reduced;
        end
      end
      rank_q <= rank_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------- solve state and results
  logic done_q;
  logic aborted_q;
  logic inconsistent_q;
  logic [SAMPLE_W-1:0] bad_sample_q;
  logic [OUT_W-1:0] bad_output_q;
  logic q_valid_q;
  logic q_final_q;
  logic [INDEX_W-1:0] q_index_q;
  logic q_known_q;
  logic q_value_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= EL_IDLE;
      done_q <= 1'b0;
      aborted_q <= 1'b0;
      inconsistent_q <= 1'b0;
      bad_sample_q <= '0;
      bad_output_q <= '0;
      q_valid_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      q_valid_q <= query;
      if (ctl.solve_start) begin
        state_q <= EL_RUN;
        aborted_q <= 1'b0;
        inconsistent_q <= 1'b0;
        bad_sample_q <= '0;
        bad_output_q <= '0;
      end else if (ctl.op_abort && state_q != EL_IDLE) begin
        // ABORT wins over a row in the same cycle, the last one included.
        state_q <= EL_IDLE;
        done_q <= 1'b1;
        aborted_q <= 1'b1;
        inconsistent_q <= 1'b0;
        bad_sample_q <= '0;
        bad_output_q <= '0;
      end else if (row.valid && state_q != EL_IDLE) begin
        if (contradiction) begin
          state_q <= EL_FROZEN;
          inconsistent_q <= 1'b1;
          bad_sample_q <= row.sample;
          bad_output_q <= row.index[OUT_W-1:0];
        end
        if (row.last) begin
          state_q <= EL_IDLE;
          done_q  <= 1'b1;
        end
      end
    end
  end

  // Query payload is loaded with every query and read only with q_valid.
  always_ff @(posedge clk) begin
    if (query) begin
      q_final_q <= row.kind == ROW_FINAL;
      q_index_q <= row.index;
      q_known_q <= !red_free;
      q_value_q <= !red_free && red_rhs;
    end
  end

  assign sol.q_valid = q_valid_q;
  assign sol.q_final = q_final_q;
  assign sol.q_index = q_index_q;
  assign sol.q_known = q_known_q;
  assign sol.q_value = q_value_q;
  assign sol.done = done_q;
  assign sol.aborted = aborted_q;
  assign sol.inconsistent = inconsistent_q;
  assign sol.rank = rank_q;
  assign sol.bad_sample = bad_sample_q;
  assign sol.bad_output = bad_output_q;

endmodule
