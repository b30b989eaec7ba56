// res_tx_chk: bound assertions of res_tx: stream rules on res and on its inputs, one grant per
// cycle in round-robin order, and a two-entry reference buffer that sees every word leave res
// in the order it was taken, none lost, none duplicated.
module res_tx_chk
  import twig_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [2:0] src_valid,  // 0 cmd_rx, 1 walker, 2 lin_chk
    input logic [2:0] src_ready,
    input logic [CMD_W-1:0] cmd_data,
    input logic [CMD_W-1:0] walk_data,
    input logic [CMD_W-1:0] lin_data,
    input logic res_valid,
    input logic res_ready,
    input logic [CMD_W-1:0] res_data
);
  localparam int N_SRC = 3;
  localparam int DEPTH = 2;

  logic [CMD_W-1:0] src_data[N_SRC];
  logic [N_SRC-1:0] src_take;
  logic res_take;

  assign src_data[0] = cmd_data;
  assign src_data[1] = walk_data;
  assign src_data[2] = lin_data;
  assign src_take = src_valid & src_ready;
  assign res_take = res_valid && res_ready;

  // ---------------------------------------------------------------- stream rules
  stream_chk #(
      .W(CMD_W)
  ) u_res_stream (
      .clk(clk),
      .rst_n(rst_n),
      .valid(res_valid),
      .ready(res_ready),
      .data(res_data),
      .drop_ok(1'b0)
  );

  stream_chk #(
      .W(CMD_W)
  ) u_cmd_stream (
      .clk(clk),
      .rst_n(rst_n),
      .valid(src_valid[0]),
      .ready(src_ready[0]),
      .data(cmd_data),
      .drop_ok(1'b0)
  );

  stream_chk #(
      .W(CMD_W)
  ) u_walk_stream (
      .clk(clk),
      .rst_n(rst_n),
      .valid(src_valid[1]),
      .ready(src_ready[1]),
      .data(walk_data),
      .drop_ok(1'b0)
  );

  stream_chk #(
      .W(CMD_W)
  ) u_lin_stream (
      .clk(clk),
      .rst_n(rst_n),
      .valid(src_valid[2]),
      .ready(src_ready[2]),
      .data(lin_data),
      .drop_ok(1'b0)
  );

  // ---------------------------------------------------------------- reference buffer
  // A shift buffer of the words taken, in the order taken. Since only one source is taken per
  // cycle, checking res against it checks per-source order, loss and duplication at once.
  logic [CMD_W-1:0] ref_word[DEPTH+1];
  logic [1:0] ref_count;
  logic [1:0] granted_q;
  logic [1:0] taken_src;
  logic [CMD_W-1:0] taken_word;

  always_comb begin
    taken_src  = '0;
    taken_word = '0;
    for (int src = 0; src < N_SRC; src++) begin
      if (src_take[src]) begin
        taken_src  = 2'(src);
        taken_word = src_data[src];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count <= '0;
      granted_q <= 2'd2;
    end else begin
      if (src_take != '0) begin
        granted_q <= taken_src;
      end
      if (res_take) begin
        for (int slot = 0; slot < DEPTH; slot++) begin
          ref_word[slot] <= ref_word[slot+1];
        end
      end
      if (src_take != '0) begin
        ref_word[ref_count-(res_take?2'd1 : 2'd0)] <= taken_word;
      end
      ref_count <= ref_count + ((src_take != '0) ? 2'd1 : 2'd0) - (res_take ? 2'd1 : 2'd0);
    end
  end

  a_buffer_at_most_two :
  assert property (@(posedge clk) disable iff (!rst_n) ref_count <= 2'd2);

  a_valid_iff_buffered :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid == (ref_count != '0));

  a_word_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> (res_data == ref_word[0]));

  // ---------------------------------------------------------------- arbitration
  // The expected winner: the first requesting source after the last one granted.
  logic [1:0] expected_src;
  logic any_request;

  always_comb begin
    expected_src = granted_q;
    for (int step = N_SRC - 1; step >= 1; step--) begin
      if (src_valid[(32'(granted_q)+step)%N_SRC]) begin
        expected_src = 2'((32'(granted_q) + step) % N_SRC);
      end
    end
  end

  assign any_request = src_valid != '0;

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(src_ready));

  // ready is a grant: it goes only to a requesting source, and only with room in the buffer.
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (src_ready & ~src_valid) == '0);

  a_no_grant_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) ref_count == 2'd2 |-> src_ready == '0);

  // Work conserving: with room, some requesting source is taken in the same cycle. The room
  // comes from the reference count, which never looks at res_ready in the same cycle.
  a_grant_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_request && (ref_count < 2'd2) |-> src_ready != '0);

  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) src_take != '0 |-> src_take[expected_src]);

  a_reset_values :
  assert property (@(posedge clk) !rst_n |=> !res_valid);

  // ---------------------------------------------------------------- coverage
  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) ref_count == 2'd2);

  c_all_request :
  cover property (@(posedge clk) disable iff (!rst_n) src_valid == 3'b111);

  // All three requesting in the first cycle out of reset: the grant order starts at cmd_rx.
  logic rst_q;
  always_ff @(posedge clk) rst_q <= rst_n;

  c_all_request_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) !rst_q && src_valid == 3'b111);

  c_stream_every_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) res_take ##1 res_take ##1 res_take);
endmodule

bind res_tx res_tx_chk u_res_tx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .src_valid({lin_src.valid, walk_src.valid, cmd_src.valid}),
    .src_ready({lin_src.ready, walk_src.ready, cmd_src.ready}),
    .cmd_data(cmd_src.data),
    .walk_data(walk_src.data),
    .lin_data(lin_src.data),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_data(res_data)
);
