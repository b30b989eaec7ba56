// ls_report_chk: bound assertions of ls_report: stream rules on res, legal sequence state, an
// operation's end strobe only with its last word, and replies only between operation words.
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
    input logic rep_ready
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
    .rep_ready(rep.ready)
);
