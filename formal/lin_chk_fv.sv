// lin_chk_fv: formal environment of lin_chk: free inputs, the first cycle in reset, and the
// command side held to what cmd_rx guarantees (a commit request holds k, k at most K_MAX).
module lin_chk_fv
  import twig_seq_pkg::*;
#(
    parameter int M = 4,
    parameter int L = 2,
    parameter int K_MAX = 4
) (
    input logic clk,
    input logic rst_n,
    input logic lin_valid,
    input logic [L-1:0] lin_u,
    input logic [M-1:0] lin_y,
    input logic row_wr,
    input logic [2:0] row_idx,
    input logic [M*K_MAX-1:0] row_mask,
    input logic commit,
    input logic [3:0] commit_k,
    input logic inj_arm,
    input logic [L-1:0] inj_bits,
    input logic [2:0] rd_row,
    input logic rep_ready
);
  ctl_lin_if #(
      .M(M),
      .L(L),
      .K_MAX(K_MAX)
  ) ctl ();
  word_stream_if rep ();

  logic lin_rec_valid;
  logic [L-1:0] lin_rec_u;
  logic lin_rec_checked;
  logic lin_rec_mismatch;
  logic lin_alarm;

  lin_chk #(
      .M(M),
      .L(L),
      .K_MAX(K_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .lin_valid(lin_valid),
      .lin_u(lin_u),
      .lin_y(lin_y),
      .lin_rec_valid(lin_rec_valid),
      .lin_rec_u(lin_rec_u),
      .lin_rec_checked(lin_rec_checked),
      .lin_rec_mismatch(lin_rec_mismatch),
      .lin_alarm(lin_alarm),
      .ctl(ctl.lin),
      .rep(rep.src)
  );

  assign ctl.row_wr = row_wr;
  assign ctl.row_idx = row_idx;
  assign ctl.row_mask = row_mask;
  assign ctl.commit = commit;
  assign ctl.commit_k = commit_k;
  assign ctl.inj_arm = inj_arm;
  assign ctl.inj_bits = inj_bits;
  assign ctl.rd_row = rd_row;
  assign rep.ready = rep_ready;

  logic started = 1'b0;
  logic commit_q;
  logic [3:0] commit_k_q;
  logic ack_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    commit_q <= commit;
    commit_k_q <= commit_k;
    ack_q <= ctl.commit_ack;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (commit_k <= 4'(K_MAX));
    // cmd_rx holds the request and its k until the acknowledge, and sends nothing else meanwhile.
    if (started && commit_q && !ack_q) begin
      assume (commit && commit_k == commit_k_q);
    end
    if (commit) begin
      assume (!row_wr && !inj_arm);
    end
  end
endmodule
