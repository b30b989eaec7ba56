// ls_eqgen_chk: bound assertions of ls_eqgen: rows follow the specified order (equations by
// sample then output, s(0) queries, s(T) queries), back to back, T*m + 2n of them with the last
// one marked, none outside a solve, and no coefficient at or beyond n.
module ls_eqgen_chk
  import lin_solve_pkg::*;
#(
    parameter int N = 8
) (
    input logic clk,
    input logic rst_n,
    input logic solve_start,
    input logic op_abort,
    input logic [DIM_N_W-1:0] dim_n,
    input logic [DIM_M_W-1:0] dim_m,
    input logic [LEN_W-1:0] win_len,
    input logic row_valid,
    input logic [N-1:0] row_coef,
    input logic [KIND_W-1:0] row_kind,
    input logic [SAMPLE_W-1:0] row_sample,
    input logic [INDEX_W-1:0] row_index,
    input logic row_last
);
  // The checker's own walk through the schedule.
  logic in_solve;
  logic [KIND_W-1:0] exp_kind;
  logic [SAMPLE_W-1:0] exp_sample;
  logic [INDEX_W-1:0] exp_index;
  logic [10:0] row_count;
  logic exp_last;
  logic [N-1:0] beyond_n;

  assign exp_last = exp_kind == ROW_FINAL && 32'(exp_index) == 32'(dim_n) - 1;

  always_comb begin
    for (int col = 0; col < N; col++) begin
      beyond_n[col] = 32'(col) >= 32'(dim_n);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_solve   <= 1'b0;
      exp_kind   <= ROW_EQ;
      exp_sample <= '0;
      exp_index  <= '0;
      row_count  <= '0;
    end else if (op_abort) begin
      in_solve <= 1'b0;
    end else if (solve_start) begin
      in_solve   <= 1'b1;
      exp_kind   <= ROW_EQ;
      exp_sample <= '0;
      exp_index  <= '0;
      row_count  <= '0;
    end else if (row_valid) begin
      row_count <= row_count + 1'b1;
      exp_index <= exp_index + 1'b1;
      if (exp_kind == ROW_EQ && 32'(exp_index) == 32'(dim_m) - 1) begin
        exp_index <= '0;
        if (32'(exp_sample) == 32'(win_len) - 1) begin
          exp_kind   <= ROW_INIT;
          exp_sample <= '0;
        end else begin
          exp_sample <= exp_sample + 1'b1;
        end
      end else if (exp_kind == ROW_INIT && 32'(exp_index) == 32'(dim_n) - 1) begin
        exp_kind  <= ROW_FINAL;
        exp_index <= '0;
      end else if (exp_last) begin
        in_solve <= 1'b0;
      end
    end
  end

  a_row_in_solve :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> in_solve);

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid |-> row_kind == exp_kind && row_sample == exp_sample && row_index == exp_index);

  a_last_marked :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row_last == exp_last);

  a_row_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_last |-> 32'(row_count) + 1 == 32'(win_len) * 32'(dim_m) + 2 * 32'(dim_n));

  a_no_coef_beyond_n :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> (row_coef & beyond_n) == '0);

  a_first_row :
  assert property (@(posedge clk) disable iff (!rst_n) solve_start ##1 !op_abort |=> row_valid);

  a_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && !row_last && !op_abort |=> row_valid);

  a_none_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) op_abort |=> !row_valid);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(row_valid));

  c_final_row :
  cover property (@(posedge clk) disable iff (!rst_n) row_valid && row_last);
endmodule

bind ls_eqgen ls_eqgen_chk #(
    .N(N)
) u_ls_eqgen_chk (
    .clk(clk),
    .rst_n(rst_n),
    .solve_start(ctl.solve_start),
    .op_abort(ctl.op_abort),
    .dim_n(cfg.dim_n),
    .dim_m(cfg.dim_m),
    .win_len(cfg.win_len),
    .row_valid(row.valid),
    .row_coef(row.coef),
    .row_kind(row.kind),
    .row_sample(row.sample),
    .row_index(row.index),
    .row_last(row.last)
);
