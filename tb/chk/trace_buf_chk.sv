// trace_buf_chk: bound assertions of trace_buf: the kept trace changes only at an exp_end or a
// re-arm, its length equals its verdict's steps and the steps recorded, entries are valid exactly
// below the length, nothing shows while no trace is kept, frozen only with a kept FIRST_FAIL
// trace, trace_kept only at an exp_end, and the reset values.
module trace_buf_chk
  import twig_seq_pkg::*;
#(
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8,
    localparam int NODE_W = $clog2(NODES),
    localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W,
    localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1),
    localparam int STEP_W = $clog2(NODES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic exp_start,
    input logic step_valid,
    input logic exp_end,
    input logic [STEP_W-1:0] end_steps,
    input logic mode_wr,
    input logic [NODE_W-1:0] rd_index,
    input logic [F_MODE_W-1:0] mode_q,
    input logic kept,
    input logic frozen,
    input logic [1:0] seq,
    input logic [2:0] hdr_status,
    input logic [VAL_W-1:0] hdr_leaf,
    input logic [SUM_W-1:0] hdr_weight_sum,
    input logic [STEP_W-1:0] hdr_length,
    input logic [RUN_W-1:0] hdr_index,
    input logic entry_valid,
    input logic trace_kept
);
  localparam int HDR_W = 1 + 2 + 3 + VAL_W + SUM_W + STEP_W + RUN_W;

  logic past_rst_n;
  logic changer_q;  // an exp_end or a re-arm at the previous edge
  logic kept_evt_q;
  logic [HDR_W-1:0] hdr;
  logic [HDR_W-1:0] hdr_q;
  logic [STEP_W:0] rec_steps;  // steps recorded since exp_start
  logic [STEP_W:0] end_count_q;  // steps of the experiment ended at the previous edge
  logic [STEP_W-1:0] end_steps_q;

  assign hdr = {kept, seq, hdr_status, hdr_leaf, hdr_weight_sum, hdr_length, hdr_index};

  always_ff @(posedge clk) begin
    past_rst_n <= rst_n;
    changer_q <= exp_end || mode_wr;
    kept_evt_q <= trace_kept;
    hdr_q <= hdr;
    end_count_q <= rec_steps + STEP_W'(step_valid);
    end_steps_q <= end_steps;
    if (!rst_n || exp_start) rec_steps <= '0;
    else if (step_valid) rec_steps <= rec_steps + 1'b1;
  end

  a_kept_changes_at_end_or_rearm :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n && !changer_q |-> hdr == hdr_q);

  a_length_is_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && kept_evt_q |-> kept && (hdr_length == end_steps_q) &&
                                   ((STEP_W + 1)'(hdr_length) == end_count_q));

  a_steps_within_nodes :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rec_steps) <= NODES);

  a_entry_valid_below_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid == (kept && ((STEP_W + 1)'(rd_index) < (STEP_W + 1)'(hdr_length))));

  a_nothing_without_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !kept |-> (hdr_status == '0) && (hdr_leaf == '0) && (hdr_weight_sum == '0) &&
                (hdr_length == '0) && (hdr_index == '0) && (seq == '0) && !frozen);

  a_frozen_first_fail :
  assert property (@(posedge clk) disable iff (!rst_n) frozen |-> kept && (mode_q == TRACE_FIRST_FAIL));

  a_kept_event_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) trace_kept |-> exp_end);

  a_rearm_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_rst_n && changer_q && !kept_evt_q && kept |-> hdr == hdr_q);

  a_reset_values :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_rst_n |-> (mode_q == TRACE_OFF) && !kept && !frozen && (seq == '0));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {kept, frozen, seq, mode_q, entry_valid, trace_kept}
  ));

  c_keep_with_last_step :
  cover property (@(posedge clk) disable iff (!rst_n) trace_kept && step_valid);
  c_rearm_at_end :
  cover property (@(posedge clk) disable iff (!rst_n) exp_end && mode_wr);
endmodule

bind trace_buf trace_buf_chk #(
    .NODES(NODES),
    .W_W(W_W),
    .LABEL_W(LABEL_W),
    .RUN_W(RUN_W)
) u_trace_buf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .exp_start(walk.exp_start),
    .step_valid(walk.step_valid),
    .exp_end(walk.exp_end),
    .end_steps(walk.end_steps),
    .mode_wr(ctl.mode_wr),
    .rd_index(ctl.rd_index),
    .mode_q(ctl.mode_q),
    .kept(ctl.kept),
    .frozen(ctl.frozen),
    .seq(ctl.seq),
    .hdr_status(ctl.hdr_status),
    .hdr_leaf(ctl.hdr_leaf),
    .hdr_weight_sum(ctl.hdr_weight_sum),
    .hdr_length(ctl.hdr_length),
    .hdr_index(ctl.hdr_index),
    .entry_valid(ctl.entry_valid),
    .trace_kept(evt.trace_kept)
);
