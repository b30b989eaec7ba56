// ls_elim_seen: ls_elim as ls_report sees it, for equivalence proofs. Query results are read only
// with q_valid; aborted, inconsistent and the bad tag only from done until the next solve_start
// (held there, as the specification has them); done and the live rank always. The first cycle
// is reset.
module ls_elim_seen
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
    input logic row_last,
    // {done, q_valid, query fields, rank, end fields}, each masked
    output logic [RANK_W+SAMPLE_W+OUT_W+INDEX_W+7:0] seen
);
  ls_ctl_if ctl ();
  ls_row_if #(.N(N)) row ();
  ls_sol_if sol ();

  // Formal-only initial value: the proof starts in reset and the outputs count from then on.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  ls_elim #(
      .N(N)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n && started),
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

  logic done;
  logic q_valid;
  logic ended_q;  // a done has come since the last solve_start
  logic end_visible;
  logic [INDEX_W+2:0] query_seen;
  logic [SAMPLE_W+OUT_W+1:0] end_seen;

  assign done = started && sol.done;
  assign q_valid = started && sol.q_valid;
  assign end_visible = done || ended_q;
  assign query_seen = q_valid ? {sol.q_final, sol.q_index, sol.q_known, sol.q_value} : '0;
  assign end_seen = end_visible ? {sol.aborted, sol.inconsistent, sol.bad_sample, sol.bad_output}
      : '0;

  // Registered, so that no masking strobe is itself a port the proof cuts the design at.
  always_ff @(posedge clk) begin
    ended_q <= rst_n && started && !solve_start && end_visible;
    seen <= {done, q_valid, query_seen, started ? sol.rank : '0, end_seen};
  end
endmodule
