// ls_eqgen_seen: ls_eqgen as ls_elim and ls_capture see it, for equivalence proofs, with the
// configuration held from solve_start to the end of the solve as ls_cmd holds it (it refuses
// every write while busy). Row fields are read only with row valid; the window index always.
// The window returns any sample; the first cycle is reset.
module ls_eqgen_seen
  import lin_solve_pkg::*;
#(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16
) (
    input logic clk,
    input logic rst_n,
    input logic solve_start,
    input logic op_abort,
    input logic [N-1:0][N-1:0] a_rows,
    input logic [N-1:0][L-1:0] b_rows,
    input logic [M-1:0][N-1:0] c_rows,
    input logic [M-1:0][L-1:0] d_rows,
    input logic [DIM_N_W-1:0] dim_n,
    input logic [DIM_M_W-1:0] dim_m,
    input logic [DIM_L_W-1:0] dim_l,
    input logic [LEN_W-1:0] win_len,
    input logic [L-1:0] win_u,
    input logic [M-1:0] win_y,
    // {row valid, row fields masked by it, window index}
    output logic [N+KIND_W+SAMPLE_W+INDEX_W+SAMPLE_W+2:0] seen
);
  ls_ctl_if ctl ();
  ls_cfg_if #(
      .N(N),
      .M(M),
      .L(L)
  ) cfg ();
  ls_win_if #(
      .M(M),
      .L(L)
  ) win ();
  ls_row_if #(.N(N)) row ();

  // Formal-only initial value: the proof starts in reset and the outputs count from then on.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  ls_eqgen #(
      .N(N),
      .M(M),
      .L(L),
      .T_MAX(T_MAX)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n && started),
      .ctl  (ctl.eqgen),
      .cfg  (cfg.eqgen),
      .win  (win.reader),
      .row  (row.gen)
  );

  // The configuration as ls_cmd drives it: any value at solve_start, then held.
  logic [N-1:0][N-1:0] a_held;
  logic [N-1:0][L-1:0] b_held;
  logic [M-1:0][N-1:0] c_held;
  logic [M-1:0][L-1:0] d_held;
  logic [DIM_N_W-1:0] dim_n_held;
  logic [DIM_M_W-1:0] dim_m_held;
  logic [DIM_L_W-1:0] dim_l_held;
  logic [LEN_W-1:0] win_len_held;

  always_ff @(posedge clk) begin
    if (solve_start) begin
      a_held <= a_rows;
      b_held <= b_rows;
      c_held <= c_rows;
      d_held <= d_rows;
      dim_n_held <= dim_n;
      dim_m_held <= dim_m;
      dim_l_held <= dim_l;
      win_len_held <= win_len;
    end
  end

  assign ctl.cap_start = 1'b0;
  assign ctl.cap_len = '0;
  assign ctl.solve_start = solve_start;
  assign ctl.op_abort = op_abort;
  assign ctl.op_done = 1'b0;
  assign cfg.a_rows = solve_start ? a_rows : a_held;
  assign cfg.b_rows = solve_start ? b_rows : b_held;
  assign cfg.c_rows = solve_start ? c_rows : c_held;
  assign cfg.d_rows = solve_start ? d_rows : d_held;
  assign cfg.dim_n = solve_start ? dim_n : dim_n_held;
  assign cfg.dim_m = solve_start ? dim_m : dim_m_held;
  assign cfg.dim_l = solve_start ? dim_l : dim_l_held;
  assign cfg.win_len = solve_start ? win_len : win_len_held;
  assign win.rd_u = win_u;
  assign win.rd_y = win_y;

  logic row_valid;
  logic [N+KIND_W+SAMPLE_W+INDEX_W+1:0] row_seen;

  assign row_valid = started && row.valid;
  assign row_seen = row_valid ? {row.coef, row.rhs, row.kind, row.sample, row.index, row.last} : '0;

  // Registered, so that no masking strobe is itself a port the proof cuts the design at.
  always_ff @(posedge clk) begin
    seen <= {row_valid, row_seen, started ? win.rd_index : '0};
  end
endmodule
