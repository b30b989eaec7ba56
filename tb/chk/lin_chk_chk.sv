// lin_chk_chk: bound assertions of lin_chk: one record per sample, the checker's own
// reconstruction of every checked record with the self-test inversion, the flush after a commit,
// the commit wait, the sticky alarm, the count, one LIN_MISMATCH report per commit and the
// readback, all from the ports.
module lin_chk_chk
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
    input logic lin_rec_valid,
    input logic [L-1:0] lin_rec_u,
    input logic lin_rec_checked,
    input logic lin_rec_mismatch,
    input logic lin_alarm,
    input logic row_wr,
    input logic [2:0] row_idx,
    input logic [M*K_MAX-1:0] row_mask,
    input logic commit,
    input logic [3:0] commit_k,
    input logic commit_ack,
    input logic inj_arm,
    input logic [L-1:0] inj_bits,
    input logic armed,
    input logic alarm,
    input logic [R_LINCNT_W-1:0] mismatch_count,
    input logic [2:0] rd_row,
    input logic [M*K_MAX-1:0] rd_staged_mask,
    input logic [M*K_MAX-1:0] rd_active_mask,
    input logic [3:0] order_k,
    input logic inj_armed,
    input logic [L-1:0] inj_pending_bits,
    input logic rep_valid,
    input logic rep_ready,
    input logic [31:0] rep_data
);
  localparam int MASK_W = M * K_MAX;
  localparam int SINCE_W = $clog2(K_MAX + 1);
  localparam logic [R_SAMPLE_W-1:0] SAMPLE_MAX = '1;
  localparam logic [R_LINCNT_W-1:0] COUNT_MAX = '1;

  logic commit_edge;
  assign commit_edge = commit && commit_ack;

  // ---------------------------------------------------------------- reference state
  // The configuration in force, the samples taken since its commit (a sample in the commit
  // cycle still belongs to the old one), the staged and active rows, the armed injection.
  logic [3:0] k_ref;
  logic [SINCE_W-1:0] samples_since;
  logic [MASK_W-1:0] staged_ref[L];
  logic [MASK_W-1:0] active_ref[L];
  logic inj_ref;
  logic [L-1:0] inj_bits_ref;
  logic [M-1:0] y_history[K_MAX];  // y_history[0] is the previous sample
  logic [L-1:0] u_history[K_MAX];
  logic expect_checked;

  assign expect_checked = (k_ref != '0) && (int'(samples_since) + 1 >= int'(k_ref));

  // The window of the current sample: position d holds y(t-k+1+d), d = k-1 being this sample.
  logic [MASK_W-1:0] window;
  logic [L-1:0] recon_u;
  logic [L-1:0] recon_inj_u;
  logic [L-1:0] applied_now;
  logic injected_now;
  logic mismatch_now;
  logic first_mismatch_now;

  always_comb begin
    window = '0;
    for (int d = 0; d < K_MAX; d++) begin
      if (d < int'(k_ref)) begin
        for (int j = 0; j < M; j++) begin
          window[d*M+j] = (d == int'(k_ref) - 1) ? lin_y[j] : y_history[int'(k_ref)-2-d][j];
        end
      end
    end
    for (int i = 0; i < L; i++) recon_u[i] = ^(active_ref[i] & window);
    applied_now = (k_ref <= 4'd1) ? lin_u : u_history[int'(k_ref)-2];
  end

  assign injected_now = lin_valid && expect_checked && inj_ref;
  assign recon_inj_u = recon_u ^ (injected_now ? inj_bits_ref : '0);
  assign mismatch_now = lin_valid && expect_checked && (recon_inj_u != applied_now);
  assign first_mismatch_now = mismatch_now && !lin_alarm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      k_ref <= '0;
      samples_since <= '0;
      inj_ref <= 1'b0;
      inj_bits_ref <= '0;
      for (int i = 0; i < L; i++) begin
        staged_ref[i] <= '0;
        active_ref[i] <= '0;
      end
      for (int age = 0; age < K_MAX; age++) begin
        y_history[age] <= '0;
        u_history[age] <= '0;
      end
    end else begin
      if (lin_valid) begin
        y_history[0] <= lin_y;
        u_history[0] <= lin_u;
        for (int age = 1; age < K_MAX; age++) begin
          y_history[age] <= y_history[age-1];
          u_history[age] <= u_history[age-1];
        end
      end
      if (commit_edge) begin
        k_ref <= commit_k;
        samples_since <= '0;
        for (int i = 0; i < L; i++) active_ref[i] <= staged_ref[i];
      end else if (lin_valid && (int'(samples_since) < K_MAX)) begin
        samples_since <= samples_since + 1'b1;
      end
      if (row_wr && (int'(row_idx) < L)) staged_ref[row_idx] <= row_mask;
      // At one edge: a checked sample uses the armed injection, then a new one is armed.
      if (commit_edge) begin
        inj_ref <= 1'b0;
      end else if (inj_arm) begin
        inj_ref <= 1'b1;
        inj_bits_ref <= inj_bits;
      end else if (injected_now) begin
        inj_ref <= 1'b0;
      end
    end
  end

  // The record's expected values, registered alongside it.
  logic [L-1:0] rec_u_q;
  logic [L-1:0] applied_q;
  logic injected_q;
  logic first_mismatch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_u_q <= '0;
      applied_q <= '0;
      injected_q <= 1'b0;
      first_mismatch_q <= 1'b0;
    end else begin
      rec_u_q <= recon_inj_u;
      applied_q <= applied_now;
      injected_q <= injected_now;
      first_mismatch_q <= first_mismatch_now;
    end
  end

  // Record time runs one cycle behind sample time, so the per-commit counts restart one cycle
  // late.
  logic commit_edge_q;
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
      commit_edge_q <= 1'b0;
      rep_valid_q <= 1'b0;
      rep_ready_q <= 1'b0;
      reports_in_interval <= '0;
      checked_in_interval <= '0;
    end else begin
      commit_edge_q <= commit_edge;
      rep_valid_q   <= rep_valid;
      rep_ready_q   <= rep_ready;
      if (commit_edge_q) begin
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

  a_inj_bits_legal :
  assert property (@(posedge clk) disable iff (!rst_n) inj_arm |-> (inj_bits != '0));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        lin_valid,
        row_wr,
        commit,
        inj_arm,
        lin_rec_valid,
        lin_rec_checked,
        lin_rec_mismatch,
        lin_alarm,
        rep_valid
      }
  ));

  a_commit_ack_known :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !$isunknown(commit_ack));

  // ---------------------------------------------------------------- commit wait
  // Acknowledged in the first cycle of the request with no report held and no first mismatch
  // in the cycle's sample.
  a_commit_ack_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> commit_ack == (!rep_valid && !first_mismatch_now));

  a_no_commit_with_report :
  assert property (@(posedge clk) disable iff (!rst_n) commit_edge |-> !rep_valid);

  a_no_commit_on_first_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) commit_edge |-> !first_mismatch_now);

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
      lin_rec_valid && lin_rec_checked |-> lin_rec_mismatch == (lin_rec_u != applied_q));

  // The checker's own reconstruction from the active rows, with the self-test's bits inverted
  // in the one record it applies to.
  a_rec_u_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      lin_rec_valid && lin_rec_checked |-> lin_rec_u == rec_u_q);

  // ---------------------------------------------------------------- self-test
  a_inj_armed_readback :
  assert property (@(posedge clk) disable iff (!rst_n) inj_armed == inj_ref);

  a_inj_bits_readback :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_armed |-> inj_pending_bits == inj_bits_ref);

  // An armed injection waits through every unchecked record.
  a_inj_not_on_unchecked :
  assert property (@(posedge clk) disable iff (!rst_n)
      lin_valid && !expect_checked && inj_ref && !commit_edge |=> inj_armed);

  // It is used by its record and then gone, unless a new one was armed at that edge.
  a_inj_used_once :
  assert property (@(posedge clk) disable iff (!rst_n) injected_now && !inj_arm |=> !inj_armed);

  a_inj_cancelled_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_edge |=> !inj_armed);

  // ---------------------------------------------------------------- readback
  a_order_k :
  assert property (@(posedge clk) disable iff (!rst_n) order_k == k_ref);

  a_armed :
  assert property (@(posedge clk) disable iff (!rst_n) armed == (k_ref != '0));

  logic [MASK_W-1:0] used_positions;
  always_comb begin
    used_positions = '0;
    for (int d = 0; d < K_MAX; d++) if (d < int'(k_ref)) used_positions[d*M+:M] = '1;
  end

  a_staged_readback :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(rd_row) < L) |-> rd_staged_mask == staged_ref[rd_row]);

  a_active_readback :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(rd_row) < L) |-> rd_active_mask == (active_ref[rd_row] &
      used_positions));

  // ---------------------------------------------------------------- alarm and count
  a_alarm_status :
  assert property (@(posedge clk) disable iff (!rst_n) alarm == lin_alarm);

  a_alarm_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) lin_alarm && !commit_edge |=> lin_alarm);

  a_alarm_cleared_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_edge |=> !lin_alarm);

  a_alarm_rises_with_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lin_alarm |=> !lin_alarm || (lin_rec_valid && lin_rec_mismatch));

  a_first_mismatch_raises_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) first_mismatch_now |=> lin_alarm);

  // Every mismatch of the current configuration leaves the alarm high in its own record cycle.
  a_mismatch_raises_alarm :
  assert property (@(posedge clk) disable iff (!rst_n)
      !commit_edge |=> !lin_rec_mismatch || lin_alarm);

  a_count_needs_alarm :
  assert property (@(posedge clk) disable iff (!rst_n) !lin_alarm |-> (mismatch_count == '0));

  a_count_cleared_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_edge |=> (mismatch_count == '0));

  a_count_steps_on_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_edge |=> (mismatch_count == $past(
      mismatch_count
  )) || (lin_rec_mismatch && (int'(mismatch_count) == int'($past(
      mismatch_count
  )) + 1)));

  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      !commit_edge && (mismatch_count == COUNT_MAX) |=> (mismatch_count == COUNT_MAX));

  // ---------------------------------------------------------------- report
  // The first mismatch's verdict is offered in the cycle of its record.
  a_report_with_first_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n) first_mismatch_q |-> new_report);

  a_report_with_its_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_report |-> lin_rec_valid && lin_rec_mismatch && first_mismatch_q);

  // The reported mismatch is the one mismatch that is not counted.
  a_reported_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) new_report && !commit_edge_q |-> $stable(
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
      new_report |-> (report_word.bits == R_BITS_W'(applied_q ^ lin_rec_u)));

  a_report_injected_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_report |-> (report_word.injected == injected_q));

  a_report_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid |-> (report_word.rtype == RTYPE_VERDICT) &&
      (report_word.status == ST_LIN_MISMATCH));

  a_report_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid |-> (report_word.bits != '0) && ((32'(report_word.bits) >> L) == '0));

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
  c_commit_waits_for_report :
  cover property (@(posedge clk) disable iff (!rst_n) commit && rep_valid);
  c_first_mismatch_in_commit_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) commit && first_mismatch_now);
  c_commit_with_sample :
  cover property (@(posedge clk) disable iff (!rst_n) commit_edge && lin_valid);
  c_injected_report :
  cover property (@(posedge clk) disable iff (!rst_n) new_report && report_word.injected);
  c_injected_counted :
  cover property (@(posedge clk) disable iff (!rst_n) injected_now && lin_alarm);
  c_inj_waits_in_flush :
  cover property (@(posedge clk) disable iff (!rst_n) lin_valid && !expect_checked && inj_ref);
  c_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) mismatch_count == COUNT_MAX);
  c_order_k_max :
  cover property (@(posedge clk) disable iff (!rst_n) lin_rec_checked && (int'(k_ref) == K_MAX));
endmodule

bind lin_chk lin_chk_chk #(
    .M(M),
    .L(L),
    .K_MAX(K_MAX)
) u_lin_chk_chk (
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
    .row_wr(ctl.row_wr),
    .row_idx(ctl.row_idx),
    .row_mask(ctl.row_mask),
    .commit(ctl.commit),
    .commit_k(ctl.commit_k),
    .commit_ack(ctl.commit_ack),
    .inj_arm(ctl.inj_arm),
    .inj_bits(ctl.inj_bits),
    .armed(ctl.armed),
    .alarm(ctl.alarm),
    .mismatch_count(ctl.mismatch_count),
    .rd_row(ctl.rd_row),
    .rd_staged_mask(ctl.rd_staged_mask),
    .rd_active_mask(ctl.rd_active_mask),
    .order_k(ctl.order_k),
    .inj_armed(ctl.inj_armed),
    .inj_pending_bits(ctl.inj_pending_bits),
    .rep_valid(rep.valid),
    .rep_ready(rep.ready),
    .rep_data(rep.data)
);
