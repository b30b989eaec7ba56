// ls_cmd_chk: bound assertions of ls_cmd: stream rules on cmd and on the reply stream, exactly
// one reply word per rejected, READ or STATUS command and none for the others (decoded from the
// specification), busy as the operation state, legal state encoding, and no configuration change
// while an operation runs.
module ls_cmd_chk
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

  // ---------------------------------------------------------------- one word per command
  // The repeat of formal/ls_cmd_props.sv: which commands owe a word, and which word, decoded from
  // the command table and the code tables of the specification and ls_cmd's visible state.
  logic [DIM_N_W-1:0] dim_n;
  logic [DIM_M_W-1:0] dim_m;
  logic rep_take;
  int unsigned row_field;
  logic spec_out_of_range;
  logic [ERR_W-1:0] spec_reason;
  logic spec_owes_word;
  logic [TYPE_W-1:0] spec_word_type;

  assign dim_n = dims[DIM_M_W+DIM_L_W+:DIM_N_W];
  assign dim_m = dims[DIM_L_W+:DIM_M_W];
  assign rep_take = rep_valid && rep_ready;
  assign row_field = 32'(cmd_data[20:16]);

  always_comb begin
    case (opcode)
      OPC_SET_DIM:
      spec_out_of_range = (32'(cmd_data[20:16]) > N) || (32'(cmd_data[11:8]) > M)
          || (32'(cmd_data[3:0]) > L);
      OPC_WR_A, OPC_WR_C:
      spec_out_of_range = (row_field >= ((opcode == OPC_WR_A) ? N : M))
          || ((32'(cmd_data[15:0]) >> N) != 0);
      OPC_WR_B, OPC_WR_D:
      spec_out_of_range = (row_field >= ((opcode == OPC_WR_B) ? N : M))
          || ((32'(cmd_data[7:0]) >> L) != 0);
      OPC_CAPTURE: spec_out_of_range = (cmd_data[5:0] == 6'd0) || (32'(cmd_data[5:0]) > T_MAX);
      OPC_READ:
      case (cmd_data[26:24])
        RD_A, RD_B: spec_out_of_range = row_field >= N;
        RD_C, RD_D: spec_out_of_range = row_field >= M;
        RD_SAMPLE: spec_out_of_range = row_field >= 32'(win_len);
        RD_DIM: spec_out_of_range = 1'b0;
        default: spec_out_of_range = 1'b1;
      endcase
      default: spec_out_of_range = 1'b0;
    endcase
  end

  always_comb begin
    if (opcode >= 4'hC) begin
      spec_reason = ERR_UNKNOWN_OP;
    end else if (spec_out_of_range) begin
      spec_reason = ERR_RANGE;
    end else if (busy && (opcode inside {OPC_CLEAR, OPC_SET_DIM, OPC_WR_A, OPC_WR_B, OPC_WR_C,
                                         OPC_WR_D, OPC_CAPTURE, OPC_SOLVE})) begin
      spec_reason = ERR_BUSY;
    end else if (opcode == OPC_SOLVE && (dim_n == '0 || dim_m == '0)) begin
      spec_reason = ERR_NO_DIM;
    end else if (opcode == OPC_SOLVE && win_len == '0) begin
      spec_reason = ERR_NO_WINDOW;
    end else begin
      spec_reason = ERR_NONE;
    end
  end

  assign spec_owes_word = (spec_reason != ERR_NONE) || (opcode == OPC_READ)
      || (opcode == OPC_STATUS);
  assign spec_word_type = (spec_reason != ERR_NONE) ? RT_ERROR
      : (opcode == OPC_READ) ? RT_READ : RT_STATUS;

  // Per command, from its take to the next take: whether it owes a word, which, and the words
  // it has given.
  logic owes_q;
  logic [TYPE_W-1:0] owed_type_q;
  logic [CMD_W-1:0] owed_error_q;
  logic [1:0] words_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owes_q <= 1'b0;
      owed_type_q <= RT_ERROR;
      owed_error_q <= '0;
      words_q <= '0;
    end else if (cmd_take) begin
      owes_q <= spec_owes_word;
      owed_type_q <= spec_word_type;
      owed_error_q <= make_error(spec_reason, opcode);
      words_q <= '0;
    end else if (rep_take && words_q != 2'd3) begin
      words_q <= words_q + 1'b1;
    end
  end

  a_no_second_word :
  assert property (@(posedge clk) disable iff (!rst_n) rep_take |-> owes_q && words_q == '0);

  a_word_offered :
  assert property (@(posedge clk) disable iff (!rst_n) owes_q && words_q == '0 |-> rep_valid);

  a_no_take_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take |-> !rep_valid && !(owes_q && words_q == '0));

  a_word_type :
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid |-> rep_data[31:28] == owed_type_q);

  a_error_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid && owed_type_q == RT_ERROR |-> rep_data == owed_error_q);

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
    .L(L),
    .T_MAX(T_MAX)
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
