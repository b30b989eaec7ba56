// lin_chk: input-reconstruction checker for a GF(2) linear block (doc/spec.rst, "Units/lin_chk").
// The reconstruction circuit of D. V. Speransky, "Lectures on the Theory of Experiments with
// Finite Automata", lecture "Linear automata essentially without information loss": output shift
// registers feeding an XOR network rebuild u(t-k+1), which is compared with the applied input.
module lin_chk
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
    output logic lin_rec_valid,
    output logic [L-1:0] lin_rec_u,
    output logic lin_rec_checked,
    output logic lin_rec_mismatch,
    output logic lin_alarm,
    ctl_lin_if.lin ctl,
    word_stream_if.src rep
);

  localparam int WIN_W = M * K_MAX;  // y window bits, also the width of one row mask
  localparam int U_WIN_W = L * K_MAX;  // applied-input window bits
  localparam int FLUSH_W = (K_MAX > 1) ? $clog2(K_MAX) : 1;
  localparam logic [R_SAMPLE_W-1:0] SAMPLE_MAX = '1;
  localparam logic [R_LINCNT_W-1:0] COUNT_MAX = '1;

  // ---------------------------------------------------------------- configuration
  // Staged rows keep the host's layout (bit d*M+j = y_(j+1) at window position d, 0 oldest).
  // Active rows are stored re-indexed by sample age (bit a*M+j = y_(j+1) of the sample taken a
  // samples before the current one): the commit does the k-dependent realignment once, so the
  // per-sample XOR network needs no mux on k, and the bits at positions d >= k drop out here.
  // READ un-maps them back to the host's layout.
  logic [WIN_W-1:0] staged_rows[L];
  logic [WIN_W-1:0] active_rows[L];
  logic [WIN_W-1:0] commit_rows[L];
  logic [3:0] order_k;  // committed order; 0 = disarmed
  logic commit_k_legal;
  logic commit_take;  // the commit takes effect at this edge

  always_comb begin
    for (int row = 0; row < L; row++) begin
      commit_rows[row] = '0;
      for (int order = 1; order <= K_MAX; order++) begin
        if (ctl.commit_k == 4'(order)) begin
          for (int age = 0; age < order; age++) begin
            commit_rows[row][age*M+:M] = staged_rows[row][(order-1-age)*M+:M];
          end
        end
      end
    end
  end

  // cmd_rx refuses k > K_MAX; should one arrive anyway, it disarms rather than index past the
  // windows.
  assign commit_k_legal = (ctl.commit_k <= 4'(K_MAX));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int row = 0; row < L; row++) begin
        staged_rows[row] <= '0;
        active_rows[row] <= '0;
      end
      order_k <= '0;
    end else begin
      for (int row = 0; row < L; row++) begin
        if (ctl.row_wr && ctl.row_idx == 3'(row)) begin
          staged_rows[row] <= ctl.row_mask;
        end
        if (commit_take) begin
          active_rows[row] <= commit_rows[row];
        end
      end
      if (commit_take) begin
        order_k <= commit_k_legal ? ctl.commit_k : '0;
      end
    end
  end

  // ---------------------------------------------------------------- sample windows
  // Age-ordered windows: bits [a*M +: M] of y_window are the outputs of the sample a samples
  // old, age 0 being the current lin_y, so the record is computed in the cycle of its sample.
  // Only K_MAX-1 past samples are stored.
  logic [  WIN_W-1:0] y_window;
  logic [U_WIN_W-1:0] u_window;

  if (K_MAX > 1) begin : g_history
    logic [  WIN_W-M-1:0] y_history;
    logic [U_WIN_W-L-1:0] u_history;

    // Reset keeps lin_rec_u known for the unchecked records that read pre-reset positions.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        y_history <= '0;
        u_history <= '0;
      end else if (lin_valid) begin
        y_history <= y_window[WIN_W-M-1:0];
        u_history <= u_window[U_WIN_W-L-1:0];
      end
    end

    assign y_window = {y_history, lin_y};
    assign u_window = {u_history, lin_u};
  end else begin : g_no_history
    assign y_window = lin_y;
    assign u_window = lin_u;
  end

  // ---------------------------------------------------------------- reconstruction and compare
  logic [L-1:0] net_u;  // u'(t-k+1) from the XOR network
  logic [L-1:0] rec_u;  // the same, with an applied self-test injection
  logic [L-1:0] applied_u;  // u(t-k+1) from the delay line
  logic [L-1:0] diff_u;
  logic inj_armed;
  logic [L-1:0] inj_bits;
  logic inj_apply;

  always_comb begin
    for (int row = 0; row < L; row++) begin
      net_u[row] = ^(active_rows[row] & y_window);
    end
  end

  // The injection inverts the reconstructed input, so the compare, the alarm and the report see
  // it exactly as a fault of the checked block.
  assign rec_u = inj_apply ? (net_u ^ inj_bits) : net_u;

  always_comb begin
    applied_u = '0;
    for (int age = 0; age < K_MAX; age++) begin
      if (order_k == 4'(age + 1)) begin
        applied_u = u_window[age*L+:L];
      end
    end
  end

  assign diff_u = rec_u ^ applied_u;

  // ---------------------------------------------------------------- flush and sample index
  // After a commit with order k the first k-1 records read windows that still hold samples of
  // the previous configuration: flush_left counts them down and they go out unchecked. Every
  // later record is checked, so the count of checked records is the index of the sample whose
  // u is being compared, which is what the LIN_MISMATCH verdict reports.
  logic [FLUSH_W-1:0] flush_left;
  logic [R_SAMPLE_W-1:0] check_index;
  logic armed;
  logic checked_now;
  logic mismatch_now;
  logic first_mismatch;
  logic report_load;

  assign armed = (order_k != '0);
  assign checked_now = lin_valid && armed && (flush_left == '0);
  assign inj_apply = checked_now && inj_armed;
  assign mismatch_now = checked_now && (diff_u != '0);
  // lin_alarm low means no mismatch yet since the commit. The commit waits for the report slot,
  // so the slot is always free for the first mismatch of a configuration.
  assign first_mismatch = mismatch_now && !lin_alarm;
  assign report_load = first_mismatch && !rep.valid;

  // The commit waits while a report is held, and lets a first mismatch of this cycle queue its
  // report for the old configuration first, so no configuration's first mismatch loses its
  // verdict. A sample in the commit cycle is judged with the old configuration, then the counts
  // restart.
  assign commit_take = ctl.commit && !rep.valid && !first_mismatch;
  assign ctl.commit_ack = commit_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_left  <= '0;
      check_index <= '0;
    end else if (commit_take) begin
      flush_left  <= (commit_k_legal && ctl.commit_k != '0) ? FLUSH_W'(ctl.commit_k - 4'd1) : '0;
      check_index <= '0;
    end else if (lin_valid && armed) begin
      if (flush_left != '0) begin
        flush_left <= flush_left - 1'b1;
      end else if (check_index != SAMPLE_MAX) begin
        check_index <= check_index + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- record stream
  // The flags are qualified by lin_rec_valid so they read as pulses; lin_rec_u holds between
  // records.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lin_rec_valid <= 1'b0;
      lin_rec_u <= '0;
      lin_rec_checked <= 1'b0;
      lin_rec_mismatch <= 1'b0;
    end else begin
      lin_rec_valid <= lin_valid;
      lin_rec_checked <= checked_now;
      lin_rec_mismatch <= mismatch_now;
      if (lin_valid) begin
        lin_rec_u <= rec_u;
      end
    end
  end

  // ---------------------------------------------------------------- alarm and mismatch count
  logic [R_LINCNT_W-1:0] mismatch_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lin_alarm <= 1'b0;
      mismatch_count <= '0;
    end else if (commit_take) begin
      lin_alarm <= 1'b0;
      mismatch_count <= '0;
    end else if (mismatch_now) begin
      lin_alarm <= 1'b1;
      // Every mismatch but the reported one is counted.
      if (!report_load && mismatch_count != COUNT_MAX) begin
        mismatch_count <= mismatch_count + 1'b1;
      end
    end
  end

  assign ctl.armed = armed;
  assign ctl.alarm = lin_alarm;
  assign ctl.mismatch_count = mismatch_count;

  // ---------------------------------------------------------------- self-test
  // One armed injection; a new LIN_TEST replaces it. It is used up by the first checked record
  // after the arming edge, so it waits through a flush. A record checked at the arming edge
  // consumes the injection armed before, and the new one waits for the next record. A commit
  // cancels it: the host re-arms for the new configuration.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inj_armed <= 1'b0;
      inj_bits  <= '0;
    end else if (commit_take) begin
      inj_armed <= 1'b0;
      inj_bits  <= '0;
    end else if (ctl.inj_arm) begin
      inj_armed <= 1'b1;
      inj_bits  <= ctl.inj_bits;
    end else if (inj_apply) begin
      inj_armed <= 1'b0;
      inj_bits  <= '0;
    end
  end

  // ---------------------------------------------------------------- readback
  logic [WIN_W-1:0] staged_sel;
  logic [WIN_W-1:0] active_sel;
  logic [WIN_W-1:0] active_host;

  always_comb begin
    staged_sel = '0;
    active_sel = '0;
    for (int row = 0; row < L; row++) begin
      if (ctl.rd_row == 3'(row)) begin
        staged_sel = staged_rows[row];
        active_sel = active_rows[row];
      end
    end
    // Window position d of order k is age k-1-d; positions d >= k have no age and read 0.
    active_host = '0;
    for (int order = 1; order <= K_MAX; order++) begin
      if (order_k == 4'(order)) begin
        for (int age = 0; age < order; age++) begin
          active_host[(order-1-age)*M+:M] = active_sel[age*M+:M];
        end
      end
    end
  end

  assign ctl.rd_staged_mask = staged_sel;
  assign ctl.rd_active_mask = active_host;
  assign ctl.order_k = order_k;
  assign ctl.inj_armed = inj_armed;
  assign ctl.inj_pending_bits = inj_bits;

  // ---------------------------------------------------------------- report
  // One pending LIN_MISMATCH verdict. lin_chk never waits for res_tx: a mismatch that finds the
  // slot busy is counted instead of queued.
  logic report_injected;
  logic [R_SAMPLE_W-1:0] report_sample;
  logic [R_BITS_W-1:0] report_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rep.valid <= 1'b0;
      report_injected <= 1'b0;
      report_sample <= '0;
      report_bits <= '0;
    end else if (report_load) begin
      rep.valid <= 1'b1;
      report_injected <= inj_apply;
      report_sample <= check_index;
      report_bits <= R_BITS_W'(diff_u);
    end else if (rep.ready) begin
      rep.valid <= 1'b0;
    end
  end

  assign rep.data = make_lin_verdict(report_injected, report_sample, report_bits);

endmodule
