// ctl_lin_if: cmd_rx to lin_chk. Row staging, the commit request with the order k and its
// acknowledge, and the self-test arm; the checker's state and the readback of its rows, k and
// armed injection come back for STATUS and READ.
interface ctl_lin_if #(
    parameter int M = 4,
    parameter int L = 2,
    parameter int K_MAX = 4
);
  logic row_wr;  // one-cycle strobe: stage row_mask into staged row row_idx
  logic [2:0] row_idx;
  logic [M*K_MAX-1:0] row_mask;  // bit d*M+j selects y_j at window position d (0 oldest)
  logic commit;  // request level, held with commit_k until commit_ack
  logic [3:0] commit_k;  // 0 disarms, 1..K_MAX arms
  logic commit_ack;  // combinational: the commit takes effect at this edge
  logic inj_arm;  // one-cycle strobe (LIN_TEST): arm the one-shot injection of inj_bits
  logic [L-1:0] inj_bits;
  logic armed;
  logic alarm;
  logic [5:0] mismatch_count;  // saturating count of mismatches after the reported one
  logic [2:0] rd_row;  // row READ names
  logic [M*K_MAX-1:0] rd_staged_mask;  // combinational, host layout
  logic [M*K_MAX-1:0] rd_active_mask;  // combinational, host layout, positions d >= k read 0
  logic [3:0] order_k;  // committed k
  logic inj_armed;  // an injection waits for its checked record
  logic [L-1:0] inj_pending_bits;

  modport ctl(
      output row_wr,
      output row_idx,
      output row_mask,
      output commit,
      output commit_k,
      input commit_ack,
      output inj_arm,
      output inj_bits,
      input armed,
      input alarm,
      input mismatch_count,
      output rd_row,
      input rd_staged_mask,
      input rd_active_mask,
      input order_k,
      input inj_armed,
      input inj_pending_bits
  );

  modport lin(
      input row_wr,
      input row_idx,
      input row_mask,
      input commit,
      input commit_k,
      output commit_ack,
      input inj_arm,
      input inj_bits,
      output armed,
      output alarm,
      output mismatch_count,
      input rd_row,
      output rd_staged_mask,
      output rd_active_mask,
      output order_k,
      output inj_armed,
      output inj_pending_bits
  );
endinterface
