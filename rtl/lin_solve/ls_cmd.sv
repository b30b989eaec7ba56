// ls_cmd: command decoder of lin_solve. Takes one command word per cycle, range- and state-checks
// it, holds the A, B, C, D registers, the dimensions, the window length and the operation state,
// starts captures and solves through registered strobes, and answers READ, STATUS and every
// rejected command with exactly one word.
module ls_cmd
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
    output logic cmd_ready,
    input logic [CMD_W-1:0] cmd_data,
    output logic busy,
    ls_ctl_if.cmd ctl,
    ls_cfg_if.cmd cfg,
    ls_cap_if.cmd cap,
    ls_win_if.reader win,
    ls_word_if.src rep
);

  // A limit of the form "no set bit at or above P" becomes a mask of the field bits to refuse.
  localparam logic [F_SMASK_W-1:0] SMASK_BAD_BITS = ~F_SMASK_W'((1 << N) - 1);
  localparam logic [F_IMASK_W-1:0] IMASK_BAD_BITS = ~F_IMASK_W'((1 << L) - 1);
  localparam logic [F_ROW_W-1:0] N_ROWS = F_ROW_W'(N);
  localparam logic [F_ROW_W-1:0] M_ROWS = F_ROW_W'(M);
  localparam logic [F_DIM_N_W-1:0] DIM_N_MAX = F_DIM_N_W'(N);
  localparam logic [F_DIM_M_W-1:0] DIM_M_MAX = F_DIM_M_W'(M);
  localparam logic [F_DIM_L_W-1:0] DIM_L_MAX = F_DIM_L_W'(L);
  localparam logic [F_LEN_W-1:0] LEN_MAX = F_LEN_W'(T_MAX);
  localparam logic [7:0] ERRORS_MAX = 8'hFF;

  // ---------------------------------------------------------------- command fields
  logic [OPC_W-1:0] opcode;
  logic [F_ROW_W-1:0] f_row;
  logic [F_SMASK_W-1:0] f_smask;
  logic [F_IMASK_W-1:0] f_imask;
  logic [F_DIM_N_W-1:0] f_dim_n;
  logic [F_DIM_M_W-1:0] f_dim_m;
  logic [F_DIM_L_W-1:0] f_dim_l;
  logic [F_LEN_W-1:0] f_len;
  logic [F_TARGET_W-1:0] f_target;

  assign opcode = cmd_data[OPC_LSB+:OPC_W];
  assign f_row = cmd_data[F_ROW_LSB+:F_ROW_W];
  assign f_smask = cmd_data[F_SMASK_LSB+:F_SMASK_W];
  assign f_imask = cmd_data[F_IMASK_LSB+:F_IMASK_W];
  assign f_dim_n = cmd_data[F_DIM_N_LSB+:F_DIM_N_W];
  assign f_dim_m = cmd_data[F_DIM_M_LSB+:F_DIM_M_W];
  assign f_dim_l = cmd_data[F_DIM_L_LSB+:F_DIM_L_W];
  assign f_len = cmd_data[F_LEN_LSB+:F_LEN_W];
  assign f_target = cmd_data[F_TARGET_LSB+:F_TARGET_W];

  // Reserved bits: the host writes 0 and the specification has them ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] reserved_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  assign reserved_bits = {cmd_data[27], cmd_data[23:21]};

  // ---------------------------------------------------------------- registers
  logic [N-1:0][N-1:0] a_rows_q;
  logic [N-1:0][L-1:0] b_rows_q;
  logic [M-1:0][N-1:0] c_rows_q;
  logic [M-1:0][L-1:0] d_rows_q;
  logic [DIM_N_W-1:0] dim_n_q;
  logic [DIM_M_W-1:0] dim_m_q;
  logic [DIM_L_W-1:0] dim_l_q;
  logic [LEN_W-1:0] win_len_q;
  op_state_t op_q;
  op_state_t op_d;
  logic busy_q;
  logic cmd_ready_q;
  logic rep_valid_q;
  logic [CMD_W-1:0] rep_data_q;
  logic [7:0] errors_q;
  logic cap_start_q;
  logic [LEN_W-1:0] cap_len_q;
  logic solve_start_q;
  logic abort_q;

  // ---------------------------------------------------------------- checks
  logic cmd_take;
  logic opcode_known;
  logic is_config;  // refused while an operation runs
  logic range_bad;
  logic [ERR_W-1:0] reject_reason;
  logic accept;
  logic makes_reply;

  assign cmd_take = cmd_valid && cmd_ready_q;

  always_comb begin
    opcode_known = 1'b1;
    is_config = 1'b0;
    range_bad = 1'b0;
    unique case (opcode)
      OPC_NOP, OPC_STATUS, OPC_ABORT: ;
      OPC_CLEAR, OPC_SOLVE: is_config = 1'b1;
      OPC_SET_DIM: begin
        is_config = 1'b1;
        range_bad = (f_dim_n > DIM_N_MAX) || (f_dim_m > DIM_M_MAX) || (f_dim_l > DIM_L_MAX);
      end
      OPC_WR_A: begin
        is_config = 1'b1;
        range_bad = (f_row >= N_ROWS) || |(f_smask & SMASK_BAD_BITS);
      end
      OPC_WR_B: begin
        is_config = 1'b1;
        range_bad = (f_row >= N_ROWS) || |(f_imask & IMASK_BAD_BITS);
      end
      OPC_WR_C: begin
        is_config = 1'b1;
        range_bad = (f_row >= M_ROWS) || |(f_smask & SMASK_BAD_BITS);
      end
      OPC_WR_D: begin
        is_config = 1'b1;
        range_bad = (f_row >= M_ROWS) || |(f_imask & IMASK_BAD_BITS);
      end
      OPC_CAPTURE: begin
        is_config = 1'b1;
        range_bad = (f_len == '0) || (f_len > LEN_MAX);
      end
      OPC_READ: begin
        unique case (f_target)
          RD_A, RD_B: range_bad = f_row >= N_ROWS;
          RD_C, RD_D: range_bad = f_row >= M_ROWS;
          RD_SAMPLE: range_bad = {1'b0, f_row} >= win_len_q;
          RD_DIM: range_bad = 1'b0;
          default: range_bad = 1'b1;
        endcase
      end
      default: opcode_known = 1'b0;
    endcase
  end

  // First failing check names the reason: UNKNOWN_OP, RANGE, BUSY, NO_DIM, NO_WINDOW.
  always_comb begin
    reject_reason = ERR_NONE;
    if (!opcode_known) begin
      reject_reason = ERR_UNKNOWN_OP;
    end else if (range_bad) begin
      reject_reason = ERR_RANGE;
    end else if (is_config && op_q != OP_IDLE) begin
      reject_reason = ERR_BUSY;
    end else if (opcode == OPC_SOLVE && (dim_n_q == '0 || dim_m_q == '0)) begin
      reject_reason = ERR_NO_DIM;
    end else if (opcode == OPC_SOLVE && win_len_q == '0) begin
      reject_reason = ERR_NO_WINDOW;
    end
  end

  assign accept = cmd_take && reject_reason == ERR_NONE;
  assign makes_reply = reject_reason != ERR_NONE || opcode == OPC_READ || opcode == OPC_STATUS;

  // ---------------------------------------------------------------- reply words
  // READ and STATUS are answered from the registers as they are in the cycle the command is
  // taken, which already holds the effect of every earlier command.
  logic [15:0] read_data;
  logic [CMD_W-1:0] reply_word;

  assign win.rd_index = f_row;

  always_comb begin
    read_data = '0;
    unique case (f_target)
      RD_A: begin
        for (int row = 0; row < N; row++) begin
          if (f_row == F_ROW_W'(row)) begin
            read_data = 16'(a_rows_q[row]);
          end
        end
      end
      RD_B: begin
        for (int row = 0; row < N; row++) begin
          if (f_row == F_ROW_W'(row)) begin
            read_data = 16'(b_rows_q[row]);
          end
        end
      end
      RD_C: begin
        for (int row = 0; row < M; row++) begin
          if (f_row == F_ROW_W'(row)) begin
            read_data = 16'(c_rows_q[row]);
          end
        end
      end
      RD_D: begin
        for (int row = 0; row < M; row++) begin
          if (f_row == F_ROW_W'(row)) begin
            read_data = 16'(d_rows_q[row]);
          end
        end
      end
      RD_SAMPLE: read_data = {8'(win.rd_u), 8'(win.rd_y)};
      RD_DIM: read_data = {3'b000, dim_n_q, dim_m_q, dim_l_q};
      default: read_data = '0;
    endcase
  end

  always_comb begin
    if (reject_reason != ERR_NONE) begin
      reply_word = make_error(reject_reason, opcode);
    end else if (opcode == OPC_STATUS) begin
      reply_word = make_status(op_q, win_len_q, errors_q);
    end else begin
      reply_word = make_read(f_target, (f_target == RD_DIM) ? '0 : f_row, read_data);
    end
  end

  // ---------------------------------------------------------------- operation state
  // The state is set by the accepting cycle, so a command right behind a CAPTURE or SOLVE is
  // already checked as busy, and cleared when ls_report hands the operation's last word to res.
  always_comb begin
    op_d = op_q;
    if (accept && opcode == OPC_CAPTURE) begin
      op_d = OP_CAPTURE;
    end else if (accept && opcode == OPC_SOLVE) begin
      op_d = OP_SOLVE;
    end else if (ctl.op_done) begin
      op_d = OP_IDLE;
    end
  end

  // ---------------------------------------------------------------- control state
  logic rep_valid_d;

  assign rep_valid_d = (cmd_take && makes_reply) || (rep_valid_q && !rep.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q <= OP_IDLE;
      busy_q <= 1'b0;
      cmd_ready_q <= 1'b1;
      rep_valid_q <= 1'b0;
      errors_q <= '0;
      win_len_q <= '0;
      cap_start_q <= 1'b0;
      solve_start_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      op_q <= op_d;
      busy_q <= op_d != OP_IDLE;
      // cmd_ready is low exactly while a reply waits for ls_report.
      cmd_ready_q <= !rep_valid_d;
      rep_valid_q <= rep_valid_d;
      if (cmd_take && reject_reason != ERR_NONE && errors_q != ERRORS_MAX) begin
        errors_q <= errors_q + 8'd1;
      end
      if (accept && opcode == OPC_CAPTURE) begin
        win_len_q <= '0;
      end else if (cap.done && cap.status == ST_CAPTURED) begin
        win_len_q <= cap.length;
      end
      cap_start_q <= accept && opcode == OPC_CAPTURE;
      solve_start_q <= accept && opcode == OPC_SOLVE;
      abort_q <= accept && opcode == OPC_ABORT;
    end
  end

  // ---------------------------------------------------------------- matrices and dimensions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_rows_q <= '0;
      b_rows_q <= '0;
      c_rows_q <= '0;
      d_rows_q <= '0;
      dim_n_q  <= '0;
      dim_m_q  <= '0;
      dim_l_q  <= '0;
    end else if (accept) begin
      unique case (opcode)
        OPC_CLEAR: begin
          a_rows_q <= '0;
          b_rows_q <= '0;
          c_rows_q <= '0;
          d_rows_q <= '0;
          dim_n_q  <= '0;
          dim_m_q  <= '0;
          dim_l_q  <= '0;
        end
        OPC_SET_DIM: begin
          dim_n_q <= f_dim_n;
          dim_m_q <= f_dim_m;
          dim_l_q <= f_dim_l;
        end
        OPC_WR_A: begin
          for (int row = 0; row < N; row++) begin
            if (f_row == F_ROW_W'(row)) begin
              a_rows_q[row] <= f_smask[N-1:0];
            end
          end
        end
        OPC_WR_B: begin
          for (int row = 0; row < N; row++) begin
            if (f_row == F_ROW_W'(row)) begin
              b_rows_q[row] <= f_imask[L-1:0];
            end
          end
        end
        OPC_WR_C: begin
          for (int row = 0; row < M; row++) begin
            if (f_row == F_ROW_W'(row)) begin
              c_rows_q[row] <= f_smask[N-1:0];
            end
          end
        end
        OPC_WR_D: begin
          for (int row = 0; row < M; row++) begin
            if (f_row == F_ROW_W'(row)) begin
              d_rows_q[row] <= f_imask[L-1:0];
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Payload registers need no reset: each is loaded with its strobe or valid and read only
  // while that is high, or held as the operation's parameter.
  always_ff @(posedge clk) begin
    if (cmd_take && makes_reply) begin
      rep_data_q <= reply_word;
    end
    if (accept && opcode == OPC_CAPTURE) begin
      cap_len_q <= f_len;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign cmd_ready = cmd_ready_q;
  assign busy = busy_q;

  assign ctl.cap_start = cap_start_q;
  assign ctl.cap_len = cap_len_q;
  assign ctl.solve_start = solve_start_q;
  assign ctl.op_abort = abort_q;

  assign cfg.a_rows = a_rows_q;
  assign cfg.b_rows = b_rows_q;
  assign cfg.c_rows = c_rows_q;
  assign cfg.d_rows = d_rows_q;
  assign cfg.dim_n = dim_n_q;
  assign cfg.dim_m = dim_m_q;
  assign cfg.dim_l = dim_l_q;
  assign cfg.win_len = win_len_q;

  assign rep.valid = rep_valid_q;
  assign rep.data = rep_data_q;

endmodule
