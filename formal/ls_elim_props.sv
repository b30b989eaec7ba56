// ls_elim_props: the formal checker of ls_elim's reduced row-echelon form, bound into ls_elim for
// SymbiYosys, one clocked expression each; the twins in simulation are in
// tb/lin_solve/chk/ls_elim_chk.sv.
module ls_elim_props
  import lin_solve_pkg::*;
#(
    parameter int N = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] piv_valid,
    input logic [N-1:0][N:0] piv,
    input logic [RANK_W-1:0] rank,
    input logic aborted,
    input logic [N:0] reduced
);
  // Each flag is the conjunction over all slots of one clause of the form.
  logic own_column_set;  // a valid pivot c is 1 in column c
  logic other_pivots_clear;  // and 0 in every other valid pivot's column
  logic nothing_below;  // and 0 in every column below c
  logic free_slots_zero;  // a slot without a pivot holds 0
  logic [RANK_W-1:0] pivot_count;

  always_comb begin
    own_column_set = 1'b1;
    other_pivots_clear = 1'b1;
    nothing_below = 1'b1;
    free_slots_zero = 1'b1;
    pivot_count = '0;
    for (int slot = 0; slot < N; slot++) begin
      if (piv_valid[slot]) begin
        pivot_count = pivot_count + 1'b1;
        if (!piv[slot][slot]) begin
          own_column_set = 1'b0;
        end
        for (int col = 0; col < N; col++) begin
          if (col != slot && piv_valid[col] && piv[slot][col]) begin
            other_pivots_clear = 1'b0;
          end
          if (col < slot && piv[slot][col]) begin
            nothing_below = 1'b0;
          end
        end
      end else if (piv[slot] != '0) begin
        free_slots_zero = 1'b0;
      end
    end
  end

  a_fv_own_column_set :
  assert property (@(posedge clk) !rst_n || own_column_set);
  a_fv_other_pivots_clear :
  assert property (@(posedge clk) !rst_n || other_pivots_clear);
  a_fv_nothing_below :
  assert property (@(posedge clk) !rst_n || nothing_below);
  a_fv_free_slots_zero :
  assert property (@(posedge clk) !rst_n || free_slots_zero);

  // The rank is the number of pivots held, except after an ABORT, which reports rank 0 and
  // leaves the pivots until the next solve_start clears them.
  a_fv_rank_counts_pivots :
  assert property (@(posedge clk) !rst_n || aborted || (rank == pivot_count));

  // An incoming row reduced by the pivots is 0 in every valid pivot column, so the leading free
  // column is never a pivot's.
  a_fv_reduced_clear :
  assert property (@(posedge clk) !rst_n || ((reduced[N-1:0] & piv_valid) == '0));
endmodule

bind ls_elim ls_elim_props #(
    .N(N)
) u_ls_elim_props (
    .clk(clk),
    .rst_n(rst_n),
    .piv_valid(piv_valid_q),
    .piv(piv_q),
    .rank(rank_q),
    .aborted(aborted_q),
    .reduced(reduced)
);
