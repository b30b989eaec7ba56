// ls_cmd_props: the formal checker of one reply word per command, bound into ls_cmd for
// SymbiYosys, one clocked expression each; the twins in simulation are in
// tb/lin_solve/chk/ls_cmd_chk.sv. Which commands owe a word, and which word, is decoded here from
// doc/lin_solve.rst ("Command encoding", "Code tables") and ls_cmd's visible state.
module ls_cmd_props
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
    input logic [DIM_N_W-1:0] dim_n,
    input logic [DIM_M_W-1:0] dim_m,
    input logic [LEN_W-1:0] win_len,
    input logic rep_valid,
    input logic rep_ready,
    input logic [CMD_W-1:0] rep_data
);
  logic cmd_take;
  logic rep_take;
  logic [OPC_W-1:0] opcode;
  int unsigned row_field;
  logic out_of_range;
  logic [ERR_W-1:0] reason;
  logic owes_word;
  logic [TYPE_W-1:0] word_type;

  assign cmd_take = cmd_valid && cmd_ready;
  assign rep_take = rep_valid && rep_ready;
  assign opcode = cmd_data[31:28];
  assign row_field = 32'(cmd_data[20:16]);

  // The command table's RANGE column.
  always_comb begin
    case (opcode)
      OPC_SET_DIM:
      out_of_range = (32'(cmd_data[20:16]) > N) || (32'(cmd_data[11:8]) > M)
          || (32'(cmd_data[3:0]) > L);
      OPC_WR_A, OPC_WR_C:
      out_of_range = (row_field >= ((opcode == OPC_WR_A) ? N : M))
          || ((32'(cmd_data[15:0]) >> N) != 0);
      OPC_WR_B, OPC_WR_D:
      out_of_range = (row_field >= ((opcode == OPC_WR_B) ? N : M))
          || ((32'(cmd_data[7:0]) >> L) != 0);
      OPC_CAPTURE: out_of_range = (cmd_data[5:0] == 6'd0) || (32'(cmd_data[5:0]) > T_MAX);
      OPC_READ:
      case (cmd_data[26:24])
        RD_A, RD_B: out_of_range = row_field >= N;
        RD_C, RD_D: out_of_range = row_field >= M;
        RD_SAMPLE: out_of_range = row_field >= 32'(win_len);
        RD_DIM: out_of_range = 1'b0;
        default: out_of_range = 1'b1;
      endcase
      default: out_of_range = 1'b0;
    endcase
  end

  // Checks in the specified order; the first that fails names the reason.
  always_comb begin
    if (opcode >= 4'hC) begin
      reason = ERR_UNKNOWN_OP;
    end else if (out_of_range) begin
      reason = ERR_RANGE;
    end else if (busy && (opcode inside {OPC_CLEAR, OPC_SET_DIM, OPC_WR_A, OPC_WR_B, OPC_WR_C,
                                         OPC_WR_D, OPC_CAPTURE, OPC_SOLVE})) begin
      reason = ERR_BUSY;
    end else if (opcode == OPC_SOLVE && (dim_n == '0 || dim_m == '0)) begin
      reason = ERR_NO_DIM;
    end else if (opcode == OPC_SOLVE && win_len == '0) begin
      reason = ERR_NO_WINDOW;
    end else begin
      reason = ERR_NONE;
    end
  end

  assign owes_word = (reason != ERR_NONE) || (opcode == OPC_READ) || (opcode == OPC_STATUS);
  assign word_type = (reason != ERR_NONE) ? RT_ERROR : (opcode == OPC_READ) ? RT_READ : RT_STATUS;

  // Per command, from its take to the next take: whether it owes a word, which, and the words
  // it has given.
  logic owes_q;
  logic [TYPE_W-1:0] type_q;
  logic [CMD_W-1:0] error_q;
  logic [1:0] words_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owes_q  <= 1'b0;
      type_q  <= RT_ERROR;
      error_q <= '0;
      words_q <= '0;
    end else if (cmd_take) begin
      owes_q  <= owes_word;
      type_q  <= word_type;
      error_q <= make_error(reason, opcode);
      words_q <= '0;
    end else if (rep_take && words_q != 2'd3) begin
      words_q <= words_q + 1'b1;
    end
  end

  // No command gives two words, and a command that owes none gives none.
  a_fv_no_second_word :
  assert property (@(posedge clk) !rst_n || !(rep_take && (!owes_q || words_q != '0)));

  // A command that owes a word offers it from the cycle after its take until it is taken, and no
  // command is taken before it is: so it gives exactly one.
  a_fv_word_offered :
  assert property (@(posedge clk) !rst_n || !(owes_q && words_q == '0 && !rep_valid));
  a_fv_no_take_while_owed :
  assert property (@(posedge clk) !rst_n || !(cmd_take && (rep_valid || (owes_q && words_q == '0))));

  // The word is the one the command owes: ERROR with the first failing check and the opcode, or
  // READ, or STATUS.
  a_fv_word_type :
  assert property (@(posedge clk) !rst_n || !(rep_valid && rep_data[31:28] != type_q));
  a_fv_error_word :
  assert property (@(posedge clk) !rst_n || !(rep_valid && type_q == RT_ERROR && rep_data != error_q));
endmodule

bind ls_cmd ls_cmd_props #(
    .N(N),
    .M(M),
    .L(L),
    .T_MAX(T_MAX)
) u_ls_cmd_props (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_data(cmd_data),
    .busy(busy),
    .dim_n(cfg.dim_n),
    .dim_m(cfg.dim_m),
    .win_len(cfg.win_len),
    .rep_valid(rep.valid),
    .rep_ready(rep.ready),
    .rep_data(rep.data)
);
