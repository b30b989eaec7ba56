// ls_cmd_fv: formal environment of ls_cmd: any command stream, any back-pressure on the reply
// stream, and the other units free (any op_done, any end of capture with any status and length,
// any window sample); the first cycle in reset.
module ls_cmd_fv
  import lin_solve_pkg::*;
#(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic [CMD_W-1:0] cmd_data,
    input logic op_done,
    input logic cap_done,
    input logic [ST_W-1:0] cap_status,
    input logic [LEN_W-1:0] cap_length,
    input logic [L-1:0] win_u,
    input logic [M-1:0] win_y,
    input logic rep_ready
);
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
  ) win ();
  ls_word_if rep ();
  logic cmd_ready;
  logic busy;

  ls_cmd #(
      .N(N),
      .M(M),
      .L(L),
      .T_MAX(T_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_data(cmd_data),
      .busy(busy),
      .ctl(ctl.cmd),
      .cfg(cfg.cmd),
      .cap(cap.cmd),
      .win(win.reader),
      .rep(rep.src)
  );

  assign ctl.op_done = op_done;
  assign cap.done = cap_done;
  assign cap.status = cap_status;
  assign cap.taken = '0;
  assign cap.length = cap_length;
  assign win.rd_u = win_u;
  assign win.rd_y = win_y;
  assign rep.ready = rep_ready;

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
