// lin_chk_props: the formal checker of lin_chk's flush and commit rules, bound into lin_chk for
// SymbiYosys, one clocked expression each; the twins in simulation are in tb/chk/lin_chk_chk.sv.
module lin_chk_props #(
    parameter int K_MAX = 4
) (
    input logic clk,
    input logic rst_n,
    input logic lin_valid,
    input logic lin_rec_valid,
    input logic lin_rec_checked,
    input logic commit,
    input logic commit_ack,
    input logic [3:0] commit_k,
    input logic rep_valid
);
  localparam int COUNT_W = $clog2(K_MAX + 2);
  localparam logic [COUNT_W-1:0] COUNT_SAT = COUNT_W'(K_MAX + 1);

  // Reference of the flush: the committed order and the samples taken since the commit.
  logic in_reset_q;
  logic [3:0] order_q;
  logic [COUNT_W-1:0] samples_q;
  logic expect_valid_q;
  logic expect_checked_q;
  logic [COUNT_W-1:0] sample_number;

  assign sample_number = (samples_q == COUNT_SAT) ? COUNT_SAT : samples_q + 1'b1;

  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
    if (!rst_n) begin
      order_q <= '0;
      samples_q <= '0;
      expect_valid_q <= 1'b0;
      expect_checked_q <= 1'b0;
    end else begin
      // A sample in the commit cycle still belongs to the old configuration.
      expect_valid_q   <= lin_valid;
      expect_checked_q <= lin_valid && (order_q != '0) && (COUNT_W'(order_q) <= sample_number);
      if (commit && commit_ack) begin
        order_q   <= commit_k;
        samples_q <= '0;
      end else if (lin_valid) begin
        samples_q <= sample_number;
      end
    end
  end

  // One record per sample, the cycle after it.
  a_fv_record_per_sample :
  assert property (@(posedge clk) !rst_n || in_reset_q || (lin_rec_valid == expect_valid_q));

  // After a commit of order k exactly the first k-1 records are unchecked, every later one checked.
  a_fv_flush_exact :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || !lin_rec_valid || (lin_rec_checked == expect_checked_q));

  // The commit never takes effect while a LIN_MISMATCH report is held.
  a_fv_commit_waits_for_report :
  assert property (@(posedge clk) !rst_n || !(commit && commit_ack && rep_valid));
endmodule

bind lin_chk lin_chk_props #(
    .K_MAX(K_MAX)
) u_lin_chk_props (
    .clk(clk),
    .rst_n(rst_n),
    .lin_valid(lin_valid),
    .lin_rec_valid(lin_rec_valid),
    .lin_rec_checked(lin_rec_checked),
    .commit(ctl.commit),
    .commit_ack(ctl.commit_ack),
    .commit_k(ctl.commit_k),
    .rep_valid(rep.valid)
);
