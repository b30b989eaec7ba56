// ls_report_props: the formal checker of ls_report's word order and delivery, bound into
// ls_report for SymbiYosys, one clocked expression each; the twins in simulation are in
// tb/lin_solve/chk/ls_report_chk.sv and its res stream checker.
module ls_report_props
  import lin_solve_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic res_valid,
    input logic res_ready,
    input logic [CMD_W-1:0] res_data,
    input logic sol_done,
    input logic cap_done,
    input logic rep_valid,
    input logic rep_ready,
    input logic [CMD_W-1:0] rep_data,
    input logic op_done
);
  logic res_take;
  logic rep_take;
  logic [TYPE_W-1:0] res_type;
  logic is_state_word;
  logic is_reply;

  assign res_take = res_valid && res_ready;
  assign rep_take = rep_valid && rep_ready;
  assign res_type = res_data[31:28];
  assign is_state_word = res_type >= RT_INIT_MASK && res_type <= RT_FINAL_VALUE;
  assign is_reply = res_type >= RT_READ && res_type <= RT_ERROR;

  // What is owed on res: a group after ls_elim's done (its HEADER not yet taken), the group's
  // next word after its HEADER (group_pos 1 = INIT_MASK .. 4 = FINAL_VALUE), a CAPTURE word
  // after ls_capture's done, and the reply taken from ls_cmd with its data.
  logic in_reset_q;
  logic res_valid_q;
  logic res_ready_q;
  logic [CMD_W-1:0] res_data_q;
  logic group_owed_q;
  logic [2:0] group_pos_q;
  logic capture_owed_q;
  logic reply_owed_q;
  logic [CMD_W-1:0] reply_q;

  always_ff @(posedge clk) begin
    in_reset_q  <= !rst_n;
    res_valid_q <= res_valid;
    res_ready_q <= res_ready;
    res_data_q  <= res_data;
    if (!rst_n) begin
      group_owed_q <= 1'b0;
      group_pos_q <= '0;
      capture_owed_q <= 1'b0;
      reply_owed_q <= 1'b0;
    end else begin
      if (sol_done) begin
        group_owed_q <= 1'b1;
      end else if (res_take && res_type == RT_HEADER) begin
        group_owed_q <= 1'b0;
      end
      if (res_take && res_type == RT_HEADER) begin
        group_pos_q <= 3'd1;
      end else if (res_take && group_pos_q == 3'd4) begin
        group_pos_q <= '0;
      end else if (res_take && group_pos_q != '0) begin
        group_pos_q <= group_pos_q + 3'd1;
      end
      if (cap_done) begin
        capture_owed_q <= 1'b1;
      end else if (res_take && res_type == RT_CAPTURE) begin
        capture_owed_q <= 1'b0;
      end
      if (rep_take) begin
        reply_owed_q <= 1'b1;
        reply_q <= rep_data;
      end else if (res_take && is_reply) begin
        reply_owed_q <= 1'b0;
      end
    end
  end

  // Under back-pressure the word on res stays, unchanged, until it is taken.
  a_fv_res_held :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || !(res_valid_q && !res_ready_q)
      || (res_valid && res_data == res_data_q));

  // A group starts with its HEADER and its four state words follow back to back, in order.
  a_fv_header_first :
  assert property (@(posedge clk) !rst_n || !(res_take && is_state_word && group_pos_q == '0));
  a_fv_group_in_order :
  assert property (@(posedge clk)
      !rst_n || !(res_take && group_pos_q != '0
      && 32'(res_type) != 32'(RT_HEADER) + 32'(group_pos_q)));

  // No word is duplicated: a HEADER or CAPTURE word only when owed, a reply only once and as
  // ls_cmd gave it.
  a_fv_header_owed :
  assert property (@(posedge clk) !rst_n || !(res_take && res_type == RT_HEADER && !group_owed_q));
  a_fv_capture_owed :
  assert property (@(posedge clk)
      !rst_n || !(res_take && res_type == RT_CAPTURE && !capture_owed_q));
  a_fv_reply_unchanged :
  assert property (@(posedge clk)
      !rst_n || !(res_take && is_reply && !(reply_owed_q && res_data == reply_q)));

  // No word is dropped: a reply is not taken over one still owed, and nothing owed waits while
  // res is empty.
  a_fv_reply_not_overwritten :
  assert property (@(posedge clk) !rst_n || !(rep_take && reply_owed_q && !(res_take && is_reply)));
  a_fv_nothing_dropped :
  assert property (@(posedge clk)
      !rst_n || res_valid
      || !(group_owed_q || group_pos_q != '0 || capture_owed_q || reply_owed_q));

  // ls_cmd's operation ends exactly with the operation's last word.
  a_fv_done_on_last_word :
  assert property (@(posedge clk)
      !rst_n || (op_done == (res_take && (res_type == RT_FINAL_VALUE || res_type == RT_CAPTURE))));
endmodule

bind ls_report ls_report_props u_ls_report_props (
    .clk(clk),
    .rst_n(rst_n),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_data(res_data),
    .sol_done(sol.done),
    .cap_done(cap.done),
    .rep_valid(rep.valid),
    .rep_ready(rep.ready),
    .rep_data(rep.data),
    .op_done(ctl.op_done)
);
