// ctl_lin_if: cmd_rx to lin_chk. Row staging and the commit of rows with the order k; the
// checker's armed, alarm and mismatch-count state come back for STATUS.
interface ctl_lin_if #(
    parameter int M = 4,
    parameter int K_MAX = 4
);
  logic row_wr;  // one-cycle strobe: stage row_mask into staged row row_idx
  logic [2:0] row_idx;
  logic [M*K_MAX-1:0] row_mask;  // bit d*M+j selects y_j at window position d (0 oldest)
  logic commit;  // one-cycle strobe: staged rows and commit_k become active
  logic [3:0] commit_k;  // 0 disarms, 1..K_MAX arms
  logic armed;
  logic alarm;
  logic [6:0] mismatch_count;  // saturating count of mismatches after the reported one

  modport ctl(
      output row_wr,
      output row_idx,
      output row_mask,
      output commit,
      output commit_k,
      input armed,
      input alarm,
      input mismatch_count
  );

  modport lin(
      input row_wr,
      input row_idx,
      input row_mask,
      input commit,
      input commit_k,
      output armed,
      output alarm,
      output mismatch_count
  );
endinterface
