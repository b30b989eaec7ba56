// res_tx: result-stream merger of twig-seq. Round-robin arbitration among the report streams of
// cmd_rx (0), walker (1) and lin_chk (2) into a two-entry buffer that drives res_valid and
// res_data straight from registers.
module res_tx
  import twig_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    word_stream_if.dst cmd_src,
    word_stream_if.dst walk_src,
    word_stream_if.dst lin_src,
    output logic res_valid,
    input logic res_ready,
    output logic [CMD_W-1:0] res_data
);

  localparam int N_SRC = 3;
  localparam logic [1:0] SRC_CMD = 2'd0;
  localparam logic [1:0] SRC_WALK = 2'd1;
  localparam logic [1:0] SRC_LIN = 2'd2;

  logic [N_SRC-1:0] src_valid;
  logic [CMD_W-1:0] src_data  [N_SRC];
  logic [N_SRC-1:0] src_grant;

  assign src_valid[SRC_CMD]  = cmd_src.valid;
  assign src_valid[SRC_WALK] = walk_src.valid;
  assign src_valid[SRC_LIN]  = lin_src.valid;
  assign src_data[SRC_CMD]   = cmd_src.data;
  assign src_data[SRC_WALK]  = walk_src.data;
  assign src_data[SRC_LIN]   = lin_src.data;

  // ---------------------------------------------------------------- buffer
  // head is the word on res, tail the one behind it. A shift structure rather than a circular
  // buffer keeps res_data a plain register output with no read mux behind it.
  logic head_valid_q;
  logic [CMD_W-1:0] head_data_q;
  logic tail_valid_q;
  logic [CMD_W-1:0] tail_data_q;

  logic room;
  logic pop;
  logic push;
  logic [CMD_W-1:0] push_data;

  // Room depends on the buffer alone, not on res_ready in the same cycle, so no path runs from
  // res_ready to any source's ready. One free entry is enough for one word per cycle: a word
  // popped and a word pushed in the same cycle leave one entry in use.
  assign room = !tail_valid_q;
  assign pop  = head_valid_q && res_ready;

  // ---------------------------------------------------------------- arbitration
  // Round robin: the first requesting source after the last one granted wins. After reset the
  // last grant points at lin_chk, so the order starts at cmd_rx.
  logic [1:0] last_grant_q;
  logic [1:0] grant_idx;

  function automatic logic [1:0] next_src(input logic [1:0] src);
    return (src == SRC_LIN) ? SRC_CMD : src + 2'd1;
  endfunction

  always_comb begin
    logic [1:0] first_choice;
    logic [1:0] second_choice;
    first_choice = next_src(last_grant_q);
    second_choice = next_src(first_choice);
    push = 1'b0;
    grant_idx = last_grant_q;
    if (room) begin
      if (src_valid[first_choice]) begin
        push = 1'b1;
        grant_idx = first_choice;
      end else if (src_valid[second_choice]) begin
        push = 1'b1;
        grant_idx = second_choice;
      end else if (src_valid[last_grant_q]) begin
        push = 1'b1;
      end
    end
    src_grant = '0;
    src_grant[grant_idx] = push;
  end

  assign push_data = src_data[grant_idx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
      head_data_q  <= '0;
      tail_data_q  <= '0;
      last_grant_q <= SRC_LIN;
    end else begin
      if (push) begin
        last_grant_q <= grant_idx;
      end
      if (pop) begin
        // The tail word, if any, moves up. A full buffer takes no word, so an incoming word
        // can only meet a pop with the tail empty, and it replaces the popped head.
        head_valid_q <= tail_valid_q || push;
        head_data_q  <= tail_valid_q ? tail_data_q : push_data;
        tail_valid_q <= 1'b0;
      end else if (push) begin
        if (head_valid_q) begin
          tail_valid_q <= 1'b1;
          tail_data_q  <= push_data;
        end else begin
          head_valid_q <= 1'b1;
          head_data_q  <= push_data;
        end
      end
    end
  end

  // ---------------------------------------------------------------- outputs
  assign cmd_src.ready = src_grant[SRC_CMD];
  assign walk_src.ready = src_grant[SRC_WALK];
  assign lin_src.ready = src_grant[SRC_LIN];

  assign res_valid = head_valid_q;
  assign res_data = head_data_q;

endmodule
