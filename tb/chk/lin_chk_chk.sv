// lin_chk_chk: bound assertions of lin_chk: one record per sample, the flush after a commit
// counted independently, the sticky alarm, the mismatch count and at most one LIN_MISMATCH
// report per commit, with its sample index and bits.
module lin_chk_chk
  import twig_seq_pkg::*;
#(
    parameter int L = 2,
    parameter int K_MAX = 4
) (
    input logic clk,
    input logic rst_n,
    input logic lin_valid,
    input logic [L-1:0] lin_u,
    input logic lin_rec_valid,
    input logic [L-1:0] lin_rec_u,
    input logic lin_rec_checked,
    input logic lin_rec_mismatch,
    input logic lin_alarm,
    input logic row_wr,
    input logic [2:0] row_idx,
    input logic commit,
    input logic [3:0] commit_k,
    input logic armed,
    input logic alarm,
    input logic [R_LINCNT_W-1:0] mismatch_count,
    input logic rep_valid,
    input logic rep_ready,
    input logic [31:0] rep_data
);
  localparam int SINCE_W = $clog2(K_MAX + 1);
  localparam logic [R_SAMPLE_W-1:0] SAMPLE_MAX = '1;
  localparam logic [R_LINCNT_W-1:0] COUNT_MAX = '1;

  // ---------------------------------------------------------------- reference counts
  // The order in force and the samples taken since the commit, in sample time: a commit takes
  // effect at its edge, so a sample in the commit cycle still counts for the old configuration.
  logic [3:0] order_k;
  logic [SINCE_W-1:0] samples_since;
  logic expect_checked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_k <= '0;
      samples_since <= '0;
    end else if (commit) begin
      order_k <= commit_k;
      samples_since <= '0;
    end else if (lin_valid && (int'(samples_since) < K_MAX)) begin
      samples_since <= samples_since + 1'b1;
    end
  end

  // The sample is the (samples_since+1)-th of its configuration; the first k-1 are flushed.
  assign expect_checked = (order_k != '0) && (int'(samples_since) + 1 >= int'(order_k));

  // The checker's own delay line of applied inputs: the record of a sample compares u'(t-k+1)
  // with u(t-k+1), registered here as applied_u alongside the record.
  logic [L-1:0] u_history [K_MAX];
  logic [L-1:0] applied_u;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied_u <= '0;
      for (int age = 0; age < K_MAX; age++) begin
        u_history[age] <= '0;
      end
    end else if (lin_valid) begin
      applied_u <= (order_k <= 4'd1) ? lin_u : u_history[int'(order_k)-2];
      u_history[0] <= lin_u;
      for (int age = 1; age < K_MAX; age++) begin
        u_history[age] <= u_history[age-1];
      end
    end
  end

  // Record time runs one cycle behind sample time: the record in the cycle after a commit still
  // belongs to the old configuration, so the per-commit counts restart one cycle late.
  logic commit_q;
  logic rep_valid_q;
  logic rep_ready_q;
  logic new_report;
  logic [1:0] reports_in_interval;
  logic [R_SAMPLE_W-1:0] checked_in_interval;
  lin_verdict_word_t report_word;

  assign report_word = rep_data;
  // A word is new when valid and the slot was empty or its previous word was taken.
  assign new_report  = rep_valid && (!rep_valid_q || rep_ready_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      rep_valid_q <= 1'b0;
      rep_ready_q <= 1'b0;
      reports_in_interval <= '0;
      checked_in_interval <= '0;
    end else begin
      commit_q <= commit;
      rep_valid_q <= rep_valid;
      rep_ready_q <= rep_ready;
      if (commit_q) begin
        reports_in_interval <= '0;
        checked_in_interval <= '0;
      end else begin
        if (new_report && (reports_in_interval != '1)) begin
          reports_in_interval <= reports_in_interval + 1'b1;
        end
        if (lin_rec_valid && lin_rec_checked && (checked_in_interval != SAMPLE_MAX)) begin
          checked_in_interval <= checked_in_interval + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- interface contract
  a_commit_k_legal :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> (int'(commit_k) <= K_MAX));

  a_row_idx_legal :
  assert property (@(posedge clk) disable iff (!rst_n) row_wr |-> (int'(row_idx) < L));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        lin_valid,
        row_wr,
        commit,
        lin_rec_valid,
        lin_rec_checked,
        lin_rec_mismatch,
        lin_alarm,
        rep_valid
      }
  ));

  // ---------------------------------------------------------------- record stream
  a_record_per_sample :
  assert property (@(posedge clk) disable iff (!rst_n) lin_valid |=> lin_rec_valid);

  a_no_record_without_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !lin_valid |=> !lin_rec_valid);

  a_flags_only_on_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lin_rec_valid |-> !lin_rec_checked && !lin_rec_mismatch);

  a_rec_u_known :
  assert property (@(posedge clk) disable iff (!rst_n) lin_rec_valid |-> !$isunknown(lin_rec_u));

  a_unchecked_during_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      lin_valid && !expect_checked |=> !lin_rec_checked);

  a_checked_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      lin_valid && expect_checked |=> lin_rec_checked);

  a_mismatch_is_checked :
  assert property (@(posedge clk) disable iff (!rst_n) lin_rec_mismatch |-> lin_rec_checked);

  a_mismatch_compares_applied_u :
  assert property (@(posedge clk) disable iff (!rst_n)
      lin_rec_valid && lin_rec_checked |-> lin_rec_mismatch == (lin_rec_u != applied_u));

  // ---------------------------------------------------------------- alarm and count
  a_armed :
  assert property (@(posedge clk) disable iff (!rst_n) armed == (order_k != '0));

  a_alarm_status :
  assert property (@(posedge clk) disable iff (!rst_n) alarm == lin_alarm);

  a_alarm_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) lin_alarm && !commit |=> lin_alarm);

  a_alarm_cleared_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> !lin_alarm);

  a_alarm_rises_with_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lin_alarm |=> !lin_alarm || (lin_rec_valid && lin_rec_mismatch));

  // Every mismatch of the current configuration leaves the alarm high in its own record cycle.
  a_mismatch_raises_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |=> !lin_rec_mismatch || lin_alarm);

  a_count_needs_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) !lin_alarm |-> (mismatch_count == '0));

  a_count_cleared_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> (mismatch_count == '0));

  a_count_steps_on_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |=> (mismatch_count == $past(
      mismatch_count
  )) || (lin_rec_mismatch && (int'(mismatch_count) == int'($past(
      mismatch_count
  )) + 1)));

  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      !commit && (mismatch_count == COUNT_MAX) |=> (mismatch_count == COUNT_MAX));

  // ---------------------------------------------------------------- report
  a_report_with_its_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_report |-> lin_rec_valid && lin_rec_mismatch);

  // The reported mismatch is the one mismatch that is not counted.
  a_reported_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) new_report && !commit_q |-> $stable(
      mismatch_count
  ));

  a_one_report_per_commit :
  assert property (@(posedge clk) disable iff (!rst_n) new_report |-> (reports_in_interval == '0));

  // Every record after the flush is checked, so the checked records before this one number the
  // sample whose input mismatched.
  a_report_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_report |-> (report_word.sample == checked_in_interval));

  a_report_bits_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_report |-> (report_word.bits == R_BITS_W'(applied_u ^ lin_rec_u)));

  a_report_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid |-> (report_word.rtype == RTYPE_VERDICT) && (report_word.status == ST_LIN_MISMATCH));

  a_report_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid |-> (report_word.bits != '0) && ((report_word.bits >> L) == '0));

  stream_chk #(
      .W(32),
      .ALLOW_DROP(1'b0)
  ) u_rep_stream_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rep_valid),
      .ready(rep_ready),
      .data(rep_data),
      .drop_ok(1'b0)
  );

  // ---------------------------------------------------------------- coverage
  c_first_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) new_report);
  c_report_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rep_valid && !rep_ready);
  c_report_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) !lin_alarm ##1 lin_alarm && !new_report);
  c_commit_with_sample :
  cover property (@(posedge clk) disable iff (!rst_n) commit && lin_valid);
  c_commit_with_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) commit ##1 lin_rec_mismatch);
  c_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) mismatch_count == COUNT_MAX);
  c_order_k_max :
  cover property (@(posedge clk) disable iff (!rst_n) lin_rec_checked && (int'(order_k) == K_MAX));
endmodule

bind lin_chk lin_chk_chk #(
    .L(L),
    .K_MAX(K_MAX)
) u_lin_chk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lin_valid(lin_valid),
    .lin_u(lin_u),
    .lin_rec_valid(lin_rec_valid),
    .lin_rec_u(lin_rec_u),
    .lin_rec_checked(lin_rec_checked),
    .lin_rec_mismatch(lin_rec_mismatch),
    .lin_alarm(lin_alarm),
    .row_wr(ctl.row_wr),
    .row_idx(ctl.row_idx),
    .commit(ctl.commit),
    .commit_k(ctl.commit_k),
    .armed(ctl.armed),
    .alarm(ctl.alarm),
    .mismatch_count(ctl.mismatch_count),
    .rep_valid(rep.valid),
    .rep_ready(rep.ready),
    .rep_data(rep.data)
);
