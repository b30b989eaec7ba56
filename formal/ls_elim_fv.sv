// ls_elim_fv: formal environment of ls_elim: any row in any cycle (coefficients, right-hand side,
// kind, tag and last free), any solve_start and ABORT strobes, the first cycle in reset. The
// pivot form must hold whatever ls_eqgen sends.
module ls_elim_fv
  import lin_solve_pkg::*;
#(
    parameter int N = 8
) (
    input logic clk,
    input logic rst_n,
    input logic solve_start,
    input logic op_abort,
    input logic row_valid,
    input logic [N-1:0] row_coef,
    input logic row_rhs,
    input logic [KIND_W-1:0] row_kind,
    input logic [SAMPLE_W-1:0] row_sample,
    input logic [INDEX_W-1:0] row_index,
    input logic row_last
);
  ls_ctl_if ctl ();
  ls_row_if #(.N(N)) row ();
  ls_sol_if sol ();

  ls_elim #(
      .N(N)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.elim),
      .row  (row.elim),
      .sol  (sol.elim)
  );

  assign ctl.cap_start = 1'b0;
  assign ctl.cap_len = '0;
  assign ctl.solve_start = solve_start;
  assign ctl.op_abort = op_abort;
  assign ctl.op_done = 1'b0;
  assign row.valid = row_valid;
  assign row.coef = row_coef;
  assign row.rhs = row_rhs;
  assign row.kind = row_kind;
  assign row.sample = row_sample;
  assign row.index = row_index;
  assign row.last = row_last;

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end
endmodule
