// res_tx_fv: formal harness of res_tx. Every source offers words tagged with its own index and a
// running sequence number; as res_tx never looks at payload, the tags lose no generality.
module res_tx_fv
  import twig_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [2:0] offer,
    input logic res_ready
);
  localparam int N_SRC = 3;
  localparam int SEQ_W = 4;

  word_stream_if cmd_src ();
  word_stream_if walk_src ();
  word_stream_if lin_src ();
  logic res_valid;
  logic [CMD_W-1:0] res_data;

  res_tx dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_src(cmd_src.dst),
      .walk_src(walk_src.dst),
      .lin_src(lin_src.dst),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data(res_data)
  );

  logic init_done = 1'b0;  // formal start: the first cycle is in reset
  logic [N_SRC-1:0] src_valid;
  logic [N_SRC-1:0] src_ready;
  logic [N_SRC-1:0][SEQ_W-1:0] sent;  // words taken from each source
  logic [N_SRC-1:0][SEQ_W-1:0] received;  // words of each source taken from res
  logic [1:0] res_src;
  logic [SEQ_W-1:0] res_seq;

  assign cmd_src.valid = src_valid[0];
  assign walk_src.valid = src_valid[1];
  assign lin_src.valid = src_valid[2];
  assign cmd_src.data = {2'd0, 26'd0, sent[0]};
  assign walk_src.data = {2'd1, 26'd0, sent[1]};
  assign lin_src.data = {2'd2, 26'd0, sent[2]};
  assign src_ready = {lin_src.ready, walk_src.ready, cmd_src.ready};
  assign res_src = res_data[31:30];
  assign res_seq = res_data[SEQ_W-1:0];

  always_ff @(posedge clk) begin
    init_done <= 1'b1;
    if (!rst_n) begin
      src_valid <= '0;
      sent <= '0;
      received <= '0;
    end else begin
      // A source raises valid at will and holds it until its word is taken.
      src_valid <= (src_valid & ~src_ready) | offer;
      for (int src = 0; src < N_SRC; src++) begin
        if (src_valid[src] && src_ready[src]) begin
          sent[src] <= sent[src] + 1'b1;
        end
      end
      if (res_valid && res_ready) begin
        received[res_src] <= received[res_src] + 1'b1;
      end
    end
  end

  always_comb begin
    if (!init_done) begin
      assume (!rst_n);
    end
    if (init_done && rst_n) begin
      // Per source: words leave res in the order taken, none duplicated, none invented.
      if (res_valid) begin
        assert (res_src != 2'd3);
        assert (res_seq == received[res_src]);
      end
      // None lost: at most the two buffer entries are in flight, and none once res is empty.
      for (int src = 0; src < N_SRC; src++) begin
        assert (SEQ_W'(sent[src] - received[src]) <= SEQ_W'(2));
        if (!res_valid) begin
          assert (sent[src] == received[src]);
        end
      end
      assert ($countones(src_ready) <= 1);
    end
  end
endmodule
