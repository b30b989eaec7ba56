// lin_solve_chk: bound assertions of the lin_solve top level: one result group per SOLVE, its
// five words back to back and in order, one CAPTURE word per CAPTURE, no operation word without
// an operation, UNIQUE exactly when s(0) is fully determined, rank at most n, one ERROR word on
// res per rejected command, each one owed held in the reply path, and known outputs out of reset.
module lin_solve_chk
  import lin_solve_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmd_ready,
    input logic res_valid,
    input logic res_ready,
    input logic [CMD_W-1:0] res_data,
    input logic busy,
    input logic cap_start,
    input logic solve_start,
    input logic cmd_reject,
    input logic rep_valid,
    input logic [TYPE_W-1:0] rep_type,  // type of the word ls_cmd holds for ls_report
    input logic [DIM_N_W-1:0] dim_n,
    input logic [RANK_W-1:0] rank,
    input logic solving
);
  logic res_take;
  logic [TYPE_W-1:0] res_type;
  logic [15:0] n_full;

  assign res_take = res_valid && res_ready;
  assign res_type = res_data[31:28];
  assign n_full   = 16'((32'd1 << dim_n) - 1);

  // ---------------------------------------------------------------- result groups
  // group_pos is the word of the group expected next: 0 no group started, 1 INIT_MASK .. 4
  // FINAL_VALUE.
  logic group_owed;
  logic capture_owed;
  logic [2:0] group_pos;
  logic [ST_W-1:0] header_status;
  logic [3:0] errors_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_owed <= 1'b0;
      capture_owed <= 1'b0;
      group_pos <= '0;
      header_status <= ST_UNIQUE;
      errors_owed <= '0;
    end else begin
      if (solve_start) begin
        group_owed <= 1'b1;
      end else if (res_take && res_type == RT_FINAL_VALUE) begin
        group_owed <= 1'b0;
      end
      if (cap_start) begin
        capture_owed <= 1'b1;
      end else if (res_take && res_type == RT_CAPTURE) begin
        capture_owed <= 1'b0;
      end
      if (res_take) begin
        unique case (res_type)
          RT_HEADER: begin
            group_pos <= 3'd1;
            header_status <= res_data[27:25];
          end
          RT_INIT_MASK, RT_INIT_VALUE, RT_FINAL_MASK: group_pos <= group_pos + 3'd1;
          RT_FINAL_VALUE: group_pos <= '0;
          default: ;
        endcase
      end
      errors_owed <= errors_owed + (cmd_reject ? 4'd1 : 4'd0)
          - ((res_take && res_type == RT_ERROR) ? 4'd1 : 4'd0);
    end
  end

  a_header_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_HEADER |-> group_owed && group_pos == '0);

  a_group_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && group_pos != '0 |-> 32'(res_type) == 32'(RT_HEADER) + 32'(group_pos));

  a_state_word_in_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type >= RT_INIT_MASK && res_type <= RT_FINAL_VALUE |-> group_pos != '0);

  a_capture_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_CAPTURE |-> capture_owed);

  a_one_operation_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !(group_owed && capture_owed));

  a_nothing_owed_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> !group_owed && !capture_owed && group_pos == '0);

  a_unique_iff_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_INIT_MASK && header_status != ST_ABORTED
      && header_status != ST_INCONSISTENT
      |-> (header_status == ST_UNIQUE) == (res_data[15:0] == n_full));

  a_header_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_HEADER |-> res_data[27:25] <= ST_ABORTED);

  // From the cycle after solve_start, the rank is this solve's, and n holds until the group is out.
  a_rank_at_most_n :
  assert property (@(posedge clk) disable iff (!rst_n)
      solving && !solve_start |-> rank <= RANK_W'(dim_n));

  // ---------------------------------------------------------------- errors
  // An ERROR word owed (its command rejected, the word not yet taken on res) sits in one of the
  // two stages of the reply path: ls_cmd's reply register, which holds cmd_ready low until
  // ls_report has taken the word, or ls_report's one-word output register (doc/lin_solve.rst,
  // "Command flow", "ls_report"). So two may be owed in legal use, one in each stage, and the
  // count owed equals the ERROR words the stages hold: a word lost, duplicated or invented on its
  // way breaks the equality in the cycle it happens.
  logic [1:0] errors_held;

  assign errors_held = 2'(rep_valid && rep_type == RT_ERROR)
      + 2'(res_valid && res_type == RT_ERROR);

  a_error_per_reject :
  assert property (@(posedge clk) disable iff (!rst_n) errors_owed == 4'(errors_held));

  a_error_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_ERROR |-> errors_owed != '0);

  // ---------------------------------------------------------------- outputs
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      cmd_ready
  ) && !$isunknown(
      res_valid
  ) && !$isunknown(
      busy
  ));

  c_partial :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_HEADER && res_data[27:25] == ST_PARTIAL);

  c_unique :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_HEADER && res_data[27:25] == ST_UNIQUE);

  c_inconsistent :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_HEADER && res_data[27:25] == ST_INCONSISTENT);

  c_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_HEADER && res_data[27:25] == ST_ABORTED);
endmodule

bind lin_solve lin_solve_chk u_lin_solve_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_ready(cmd_ready),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_data(res_data),
    .busy(busy),
    .cap_start(ctl.cap_start),
    .solve_start(ctl.solve_start),
    .cmd_reject(u_ls_cmd.cmd_take && u_ls_cmd.reject_reason != 4'd0),
    .rep_valid(replies.valid),
    .rep_type(replies.data[31:28]),
    .dim_n(cfg.dim_n),
    .rank(sol.rank),
    .solving(u_ls_cmd.op_q == lin_solve_pkg::OP_SOLVE)
);
