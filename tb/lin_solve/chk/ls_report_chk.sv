// ls_report_chk: bound assertions of ls_report: stream rules on res, legal sequence state, an
// operation's end strobe only with its last word, replies only between operation words, the
// HEADER before its state words, and no word dropped, duplicated or changed on its way to res.
module ls_report_chk
  import lin_solve_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic res_valid,
    input logic res_ready,
    input logic [CMD_W-1:0] res_data,
    input logic [2:0] seq,
    input logic op_done,
    input logic op_pending,
    input logic sol_done,
    input logic cap_done,
    input logic rep_valid,
    input logic rep_ready,
    input logic [CMD_W-1:0] rep_data
);
  localparam logic [2:0] SEQ_LAST = 3'd6;  // RP_FINAL_VALUE

  logic [TYPE_W-1:0] res_type;

  assign res_type = res_data[31:28];

  ls_stream_chk #(
      .W(CMD_W)
  ) u_res_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(res_valid),
      .ready(res_ready),
      .data (res_data)
  );

  a_seq_legal :
  assert property (@(posedge clk) disable iff (!rst_n) seq <= SEQ_LAST);

  a_done_on_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_done |-> res_valid && res_ready
      && (res_type == RT_CAPTURE || res_type == RT_FINAL_VALUE));

  a_last_word_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_ready && (res_type == RT_CAPTURE || res_type == RT_FINAL_VALUE) |-> op_done);

  a_operation_first :
  assert property (@(posedge clk) disable iff (!rst_n) op_pending |-> !rep_ready);

  a_type_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_type >= RT_HEADER && res_type <= RT_ERROR);

  // ---------------------------------------------------------------- order and delivery
  // The repeat of formal/ls_report_props.sv (its a_fv_res_held is u_res_stream's a_valid_held and
  // a_data_stable). Owed on res: a group after done (HEADER not yet taken), the group's next word
  // (group_pos 1 = INIT_MASK .. 4 = FINAL_VALUE), a CAPTURE word, and the reply taken from ls_cmd.
  logic res_take;
  logic rep_take;
  logic is_state_word;
  logic is_reply;
  logic group_owed;
  logic [2:0] group_pos;
  logic capture_owed;
  logic reply_owed;
  logic [CMD_W-1:0] reply_word;
  logic op_open;  // an end strobe has come and its operation's last word is not yet taken

  assign res_take = res_valid && res_ready;
  assign rep_take = rep_valid && rep_ready;
  assign is_state_word = res_type >= RT_INIT_MASK && res_type <= RT_FINAL_VALUE;
  assign is_reply = res_type >= RT_READ && res_type <= RT_ERROR;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_owed <= 1'b0;
      group_pos <= '0;
      capture_owed <= 1'b0;
      reply_owed <= 1'b0;
      reply_word <= '0;
      op_open <= 1'b0;
    end else begin
      if (sol_done) begin
        group_owed <= 1'b1;
      end else if (res_take && res_type == RT_HEADER) begin
        group_owed <= 1'b0;
      end
      if (res_take && res_type == RT_HEADER) begin
        group_pos <= 3'd1;
      end else if (res_take && group_pos == 3'd4) begin
        group_pos <= '0;
      end else if (res_take && group_pos != '0) begin
        group_pos <= group_pos + 3'd1;
      end
      if (cap_done) begin
        capture_owed <= 1'b1;
      end else if (res_take && res_type == RT_CAPTURE) begin
        capture_owed <= 1'b0;
      end
      if (rep_take) begin
        reply_owed <= 1'b1;
        reply_word <= rep_data;
      end else if (res_take && is_reply) begin
        reply_owed <= 1'b0;
      end
      if (sol_done || cap_done) begin
        op_open <= 1'b1;
      end else if (op_done) begin
        op_open <= 1'b0;
      end
    end
  end

  a_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) res_take && is_state_word |-> group_pos != '0);

  a_group_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && group_pos != '0 |-> 32'(res_type) == 32'(RT_HEADER) + 32'(group_pos));

  a_header_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_HEADER |-> group_owed);

  a_capture_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_CAPTURE |-> capture_owed);

  a_reply_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && is_reply |-> reply_owed && res_data == reply_word);

  a_reply_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_take && reply_owed |-> res_take && is_reply);

  a_nothing_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      !res_valid |-> !group_owed && group_pos == '0 && !capture_owed && !reply_owed);

  // What the formal environment assumes of the other units: one operation at a time, so no end
  // strobe while the last one's words are still owed, and never both at once.
  a_one_operation_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      sol_done || cap_done |-> !(sol_done && cap_done) && !(op_open && !op_done));

  a_reset_values :
  assert property (@(posedge clk) !rst_n |=> !res_valid);
endmodule

bind ls_report ls_report_chk u_ls_report_chk (
    .clk(clk),
    .rst_n(rst_n),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_data(res_data),
    .seq(seq_q),
    .op_done(ctl.op_done),
    .op_pending(op_pending),
    .sol_done(sol.done),
    .cap_done(cap.done),
    .rep_valid(rep.valid),
    .rep_ready(rep.ready),
    .rep_data(rep.data)
);
