// ls_cmd_chk: bound assertions of ls_cmd: stream rules on cmd and on the reply stream, exactly
// one reply word per rejected, READ or STATUS command, busy as the operation state, legal state
// encoding, and no configuration change while an operation runs.
module ls_cmd_chk
  import lin_solve_pkg::*;
#(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [CMD_W-1:0] cmd_data,
    input logic busy,
    input logic [1:0] op_state,
    input logic [ERR_W-1:0] reject_reason,
    input logic cap_start,
    input logic solve_start,
    input logic op_abort,
    input logic op_done,
    input logic [N-1:0][N-1:0] a_rows,
    input logic [N-1:0][L-1:0] b_rows,
    input logic [M-1:0][N-1:0] c_rows,
    input logic [M-1:0][L-1:0] d_rows,
    input logic [DIM_N_W+DIM_M_W+DIM_L_W-1:0] dims,
    input logic [LEN_W-1:0] win_len,
    input logic rep_valid,
    input logic rep_ready,
    input logic [CMD_W-1:0] rep_data
);
  logic cmd_take;
  logic [OPC_W-1:0] opcode;
  logic rejected;
  logic wants_reply;

  assign cmd_take = cmd_valid && cmd_ready;
  assign opcode = cmd_data[OPC_LSB+:OPC_W];
  assign rejected = reject_reason != ERR_NONE;
  assign wants_reply = rejected || opcode == OPC_READ || opcode == OPC_STATUS;

  ls_stream_chk #(
      .W(CMD_W)
  ) u_cmd_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_valid),
      .ready(cmd_ready),
      .data (cmd_data)
  );

  ls_stream_chk #(
      .W(CMD_W)
  ) u_rep_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rep_valid),
      .ready(rep_ready),
      .data (rep_data)
  );

  // ---------------------------------------------------------------- replies
  // cmd_ready stays low while a reply waits, and a taken reply is not followed by another
  // without a new command: so every such command gives exactly one word.
  a_reply_blocks_commands :
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid |-> !cmd_ready);

  a_reply_once :
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid && rep_ready |=> !rep_valid);

  a_reject_gives_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && rejected |=> rep_valid
      && rep_data[31:28] == RT_ERROR
      && rep_data[27:24] == $past(
      reject_reason
  ) && rep_data[23:20] == $past(
      opcode
  ) && rep_data[19:0] == '0);

  a_read_gives_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && !rejected && opcode == OPC_READ |=> rep_valid && rep_data[31:28] == RT_READ);

  a_status_gives_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && !rejected && opcode == OPC_STATUS |=> rep_valid
      && rep_data[31:28] == RT_STATUS);

  a_other_no_reply :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take && !wants_reply |=> !rep_valid);

  // ---------------------------------------------------------------- operation state
  a_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_state == OP_IDLE || op_state == OP_CAPTURE || op_state == OP_SOLVE);

  a_busy_is_op :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (op_state != OP_IDLE));

  a_one_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cap_start, solve_start, op_abort}
  ));

  a_cap_start_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) cap_start |-> op_state == OP_CAPTURE);

  a_solve_start_in_solve :
  assert property (@(posedge clk) disable iff (!rst_n) solve_start |-> op_state == OP_SOLVE);

  a_done_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |-> op_state != OP_IDLE);

  // Writes while busy are refused, so the configuration holds through every operation, and the
  // window length through every solve.
  a_config_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) op_state != OP_IDLE |=> $stable(
      a_rows
  ) && $stable(
      b_rows
  ) && $stable(
      c_rows
  ) && $stable(
      d_rows
  ) && $stable(
      dims
  ));

  a_window_frozen_in_solve :
  assert property (@(posedge clk) disable iff (!rst_n) op_state == OP_SOLVE |=> $stable(win_len));

  a_reset_values :
  assert property (@(posedge clk) !rst_n |=> cmd_ready && !busy && !rep_valid);

  // ---------------------------------------------------------------- coverage
  c_busy_reject :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_take && reject_reason == ERR_BUSY);

  c_abort_in_capture :
  cover property (@(posedge clk) disable iff (!rst_n) op_abort && op_state == OP_CAPTURE);

  c_abort_in_solve :
  cover property (@(posedge clk) disable iff (!rst_n) op_abort && op_state == OP_SOLVE);
endmodule

bind ls_cmd ls_cmd_chk #(
    .N(N),
    .M(M),
    .L(L)
) u_ls_cmd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_data(cmd_data),
    .busy(busy),
    .op_state(op_q),
    .reject_reason(reject_reason),
    .cap_start(ctl.cap_start),
    .solve_start(ctl.solve_start),
    .op_abort(ctl.op_abort),
    .op_done(ctl.op_done),
    .a_rows(cfg.a_rows),
    .b_rows(cfg.b_rows),
    .c_rows(cfg.c_rows),
    .d_rows(cfg.d_rows),
    .dims({cfg.dim_n, cfg.dim_m, cfg.dim_l}),
    .win_len(cfg.win_len),
    .rep_valid(rep.valid),
    .rep_ready(rep.ready),
    .rep_data(rep.data)
);
