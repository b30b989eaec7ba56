// ls_report_fv: formal environment of ls_report: any back-pressure on res, any query results,
// end fields and dimensions, a reply source that offers words at will and holds each until it is
// taken (types READ, STATUS or ERROR, any payload), and the end strobes held to what ls_cmd
// guarantees: one operation at a time, so no end strobe while the last one's words are still
// owed, and never both strobes at once. The first cycle is in reset.
module ls_report_fv
  import lin_solve_pkg::*;
#(
    parameter int N = 8
) (
    input logic clk,
    input logic rst_n,
    input logic res_ready,
    input logic solve_start,
    input logic sol_done,
    input logic cap_done,
    input logic [ST_W-1:0] cap_status,
    input logic [LEN_W-1:0] cap_taken,
    input logic [LEN_W-1:0] cap_length,
    input logic q_valid,
    input logic q_final,
    input logic [INDEX_W-1:0] q_index,
    input logic q_known,
    input logic q_value,
    input logic aborted,
    input logic inconsistent,
    input logic [RANK_W-1:0] rank,
    input logic [SAMPLE_W-1:0] bad_sample,
    input logic [OUT_W-1:0] bad_output,
    input logic [DIM_N_W-1:0] dim_n,
    input logic [LEN_W-1:0] win_len,
    input logic rep_offer,
    input logic [CMD_W-1:0] rep_word
);
  ls_ctl_if ctl ();
  ls_cfg_if #(.N(N)) cfg ();
  ls_cap_if cap ();
  ls_sol_if sol ();
  ls_word_if rep ();
  logic res_valid;
  logic [CMD_W-1:0] res_data;

  ls_report #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data(res_data),
      .ctl(ctl.report),
      .cfg(cfg.report),
      .cap(cap.report),
      .sol(sol.report),
      .rep(rep.dst)
  );

  assign ctl.cap_start = 1'b0;
  assign ctl.cap_len = '0;
  assign ctl.solve_start = solve_start;
  assign ctl.op_abort = 1'b0;
  assign cfg.a_rows = '0;
  assign cfg.b_rows = '0;
  assign cfg.c_rows = '0;
  assign cfg.d_rows = '0;
  assign cfg.dim_n = dim_n;
  assign cfg.dim_m = '0;
  assign cfg.dim_l = '0;
  assign cfg.win_len = win_len;
  assign cap.done = cap_done;
  assign cap.status = cap_status;
  assign cap.taken = cap_taken;
  assign cap.length = cap_length;
  assign sol.q_valid = q_valid;
  assign sol.q_final = q_final;
  assign sol.q_index = q_index;
  assign sol.q_known = q_known;
  assign sol.q_value = q_value;
  assign sol.done = sol_done;
  assign sol.aborted = aborted;
  assign sol.inconsistent = inconsistent;
  assign sol.rank = rank;
  assign sol.bad_sample = bad_sample;
  assign sol.bad_output = bad_output;

  logic started = 1'b0;
  logic rep_valid_q;
  logic [CMD_W-1:0] rep_data_q;
  logic op_open_q;  // an end strobe has come and the operation's last word is not yet taken

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      rep_valid_q <= 1'b0;
      op_open_q   <= 1'b0;
    end else begin
      if (!rep_valid_q || rep.ready) begin
        rep_valid_q <= rep_offer;
        rep_data_q  <= rep_word;
      end
      if (sol_done || cap_done) begin
        op_open_q <= 1'b1;
      end else if (ctl.op_done) begin
        op_open_q <= 1'b0;
      end
    end
  end

  assign rep.valid = rep_valid_q;
  assign rep.data  = rep_data_q;

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (rep_word[31:28] == RT_READ || rep_word[31:28] == RT_STATUS
            || rep_word[31:28] == RT_ERROR);
    assume (!(sol_done && cap_done));
    assume (!(op_open_q && !ctl.op_done && (sol_done || cap_done)));
  end
endmodule
