// lin_solve: initial- and final-state solver for GF(2) linear blocks (doc/lin_solve.rst). Flat
// ports; the units talk through the interfaces instanced here. Every output is driven from a
// register.
module lin_solve
  import lin_solve_pkg::*;
#(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16,
    parameter int CAPTURE_TIMEOUT = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    output logic cmd_ready,
    input logic [31:0] cmd_data,
    output logic res_valid,
    input logic res_ready,
    output logic [31:0] res_data,
    input logic lin_valid,
    input logic [L-1:0] lin_u,
    input logic [M-1:0] lin_y,
    output logic busy
);

  // Supported parameter ranges: the fixed command and result fields are sized for these.
  if (N < 1 || N > N_LIMIT) begin : g_bad_n
    $error("lin_solve: N=%0d outside 1..16", N);
  end
  if (M < 1 || M > M_LIMIT) begin : g_bad_m
    $error("lin_solve: M=%0d outside 1..8", M);
  end
  if (L < 1 || L > L_LIMIT) begin : g_bad_l
    $error("lin_solve: L=%0d outside 1..8", L);
  end
  if (T_MAX < 1 || T_MAX > T_LIMIT) begin : g_bad_t_max
    $error("lin_solve: T_MAX=%0d outside 1..32", T_MAX);
  end
  if (CAPTURE_TIMEOUT < 1 || CAPTURE_TIMEOUT > 65535) begin : g_bad_timeout
    $error("lin_solve: CAPTURE_TIMEOUT=%0d outside 1..65535", CAPTURE_TIMEOUT);
  end

  ls_ctl_if ctl ();

  ls_cfg_if #(
      .N(N),
      .M(M),
      .L(L)
  ) cfg ();

  ls_cap_if cap ();

  ls_win_if #(
      .M(M),
      .L(L)
  ) gen_win ();

  ls_win_if #(
      .M(M),
      .L(L)
  ) cmd_win ();

  ls_row_if #(.N(N)) rows ();

  ls_sol_if sol ();

  ls_word_if replies ();

  ls_cmd #(
      .N(N),
      .M(M),
      .L(L),
      .T_MAX(T_MAX)
  ) u_ls_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_data(cmd_data),
      .busy(busy),
      .ctl(ctl.cmd),
      .cfg(cfg.cmd),
      .cap(cap.cmd),
      .win(cmd_win.reader),
      .rep(replies.src)
  );

  ls_capture #(
      .M(M),
      .L(L),
      .T_MAX(T_MAX),
      .CAPTURE_TIMEOUT(CAPTURE_TIMEOUT)
  ) u_ls_capture (
      .clk(clk),
      .rst_n(rst_n),
      .lin_valid(lin_valid),
      .lin_u(lin_u),
      .lin_y(lin_y),
      .ctl(ctl.capture),
      .cap(cap.capture),
      .gen_rd(gen_win.store),
      .cmd_rd(cmd_win.store)
  );

  ls_eqgen #(
      .N(N),
      .M(M),
      .L(L),
      .T_MAX(T_MAX)
  ) u_ls_eqgen (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.eqgen),
      .cfg  (cfg.eqgen),
      .win  (gen_win.reader),
      .row  (rows.gen)
  );

  ls_elim #(
      .N(N)
  ) u_ls_elim (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.elim),
      .row  (rows.elim),
      .sol  (sol.elim)
  );

  ls_report #(
      .N(N)
  ) u_ls_report (
      .clk(clk),
      .rst_n(rst_n),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data(res_data),
      .ctl(ctl.report),
      .cfg(cfg.report),
      .cap(cap.report),
      .sol(sol.report),
      .rep(replies.dst)
  );

endmodule
