// ls_elim_chk: bound assertions of ls_elim: the pivots stay in reduced row-echelon form after
// every cycle, every reduced row is 0 in the pivot columns, the rank is the number of pivots and
// at most N, a frozen eliminator changes no pivot, and every done belongs to a started solve.
module ls_elim_chk
  import lin_solve_pkg::*;
#(
    parameter int N = 8
) (
    input logic clk,
    input logic rst_n,
    input logic solve_start,
    input logic op_abort,
    input logic [1:0] state,
    input logic [N-1:0] piv_valid,
    input logic [N-1:0][N:0] piv,
    input logic [RANK_W-1:0] rank,
    input logic row_valid,
    input logic [KIND_W-1:0] row_kind,
    input logic [N:0] reduced,
    input logic done,
    input logic aborted,
    input logic inconsistent,
    input logic q_valid
);
  localparam logic [1:0] EL_IDLE = 2'd0;
  localparam logic [1:0] EL_RUN = 2'd1;
  localparam logic [1:0] EL_FROZEN = 2'd2;

  // Pivot c is 1 in column c, 0 below it and 0 in every other pivot's column; a free slot is 0.
  // One flag per clause, as in the formal checker formal/ls_elim_props.sv, whose properties these
  // assertions repeat.
  logic own_column_set;
  logic other_pivots_clear;
  logic nothing_below;
  logic free_slots_zero;

  always_comb begin
    own_column_set = 1'b1;
    other_pivots_clear = 1'b1;
    nothing_below = 1'b1;
    free_slots_zero = 1'b1;
    for (int slot = 0; slot < N; slot++) begin
      if (piv_valid[slot]) begin
        if (!piv[slot][slot]) begin
          own_column_set = 1'b0;
        end
        for (int col = 0; col < N; col++) begin
          if (col < slot && piv[slot][col]) begin
            nothing_below = 1'b0;
          end
          if (col != slot && piv_valid[col] && piv[slot][col]) begin
            other_pivots_clear = 1'b0;
          end
        end
      end else if (piv[slot] != '0) begin
        free_slots_zero = 1'b0;
      end
    end
  end

  a_own_column_set :
  assert property (@(posedge clk) disable iff (!rst_n) own_column_set);

  a_other_pivots_clear :
  assert property (@(posedge clk) disable iff (!rst_n) other_pivots_clear);

  a_nothing_below :
  assert property (@(posedge clk) disable iff (!rst_n) nothing_below);

  a_free_slots_zero :
  assert property (@(posedge clk) disable iff (!rst_n) free_slots_zero);

  // The rank is the number of pivots, except after an ABORT, which reports rank 0 and leaves the
  // pivots until the next solve_start clears them.
  a_rank_counts_pivots :
  assert property (@(posedge clk) disable iff (!rst_n) !aborted |-> 32'(rank) == $countones(
      piv_valid
  ));

  // A row reduced by the pivots is 0 in every valid pivot column.
  a_reduced_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (reduced[N-1:0] & piv_valid) == '0);

  a_rank_at_most_n :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rank) <= N);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == EL_IDLE || state == EL_RUN || state == EL_FROZEN);

  a_frozen_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == EL_FROZEN && !solve_start |=> $stable(
      piv
  ) && $stable(
      piv_valid
  ));

  a_frozen_inconsistent :
  assert property (@(posedge clk) disable iff (!rst_n) state == EL_FROZEN |-> inconsistent);

  a_no_query_when_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) state == EL_FROZEN |=> !q_valid || $past(
      solve_start
  ));

  a_query_follows_row :
  assert property (@(posedge clk) disable iff (!rst_n) q_valid |-> $past(
      row_valid
  ) && $past(
      row_kind
  ) != ROW_EQ);

  // A solve is open from solve_start to its done; done comes only from an open solve.
  logic solve_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      solve_open <= 1'b0;
    end else if (solve_start) begin
      solve_open <= 1'b1;
    end else if (done) begin
      solve_open <= 1'b0;
    end
  end

  a_done_from_solve :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> solve_open);

  a_abort_ends :
  assert property (@(posedge clk) disable iff (!rst_n) op_abort && state != EL_IDLE |=> done
      && aborted && rank == '0);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      done
  ) && !$isunknown(
      q_valid
  ) && !$isunknown(
      piv_valid
  ));

  c_inconsistent :
  cover property (@(posedge clk) disable iff (!rst_n) done && inconsistent);

  c_full_rank :
  cover property (@(posedge clk) disable iff (!rst_n) done && !aborted && 32'(rank) == N);
endmodule

bind ls_elim ls_elim_chk #(
    .N(N)
) u_ls_elim_chk (
    .clk(clk),
    .rst_n(rst_n),
    .solve_start(ctl.solve_start),
    .op_abort(ctl.op_abort),
    .state(state_q),
    .piv_valid(piv_valid_q),
    .piv(piv_q),
    .rank(rank_q),
    .row_valid(row.valid),
    .row_kind(row.kind),
    .reduced(reduced),
    .done(done_q),
    .aborted(aborted_q),
    .inconsistent(inconsistent_q),
    .q_valid(q_valid_q)
);
