// lin_chk_seen: lin_chk as cmd_rx sees it, for equivalence proofs. cmd_rx takes the active-row
// readback only into the word of a ROW_ACTIVE READ, and its range check admits that READ only
// for row < L, so rd_active_mask is masked to the rows below L; every other output is as is.
module lin_chk_seen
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
    input logic rep_ready,
    output logic lin_rec_valid,
    output logic [L-1:0] lin_rec_u,
    output logic lin_rec_checked,
    output logic lin_rec_mismatch,
    output logic lin_alarm,
    output logic commit_ack,
    output logic armed,
    output logic alarm,
    output logic [5:0] mismatch_count,
    output logic [M*K_MAX-1:0] rd_staged_mask,
    output logic [M*K_MAX-1:0] rd_active_mask_seen,
    output logic [3:0] order_k,
    output logic inj_armed,
    output logic [L-1:0] inj_pending_bits,
    output logic rep_valid,
    output logic [31:0] rep_data
);
  ctl_lin_if #(
      .M(M),
      .L(L),
      .K_MAX(K_MAX)
  ) ctl ();
  word_stream_if rep ();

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

  assign commit_ack = ctl.commit_ack;
  assign armed = ctl.armed;
  assign alarm = ctl.alarm;
  assign mismatch_count = ctl.mismatch_count;
  assign rd_staged_mask = ctl.rd_staged_mask;
  assign rd_active_mask_seen = (int'(rd_row) < L) ? ctl.rd_active_mask : '0;
  assign order_k = ctl.order_k;
  assign inj_armed = ctl.inj_armed;
  assign inj_pending_bits = ctl.inj_pending_bits;
  assign rep_valid = rep.valid;
  assign rep_data = rep.data;
endmodule
