// twig_seq_cover: the cover points of the test plan (doc/test_plan.rst), bound into the top level.
// `make coverage` reads their counts from the coverage database; each name must be hit.
module twig_seq_cover
  import twig_seq_pkg::*;
#(
    parameter int K_MAX = 4,
    parameter int TIMEOUT_CYC = 256
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [CMD_W-1:0] cmd_data,
    input logic res_valid,
    input logic res_ready,
    input logic [CMD_W-1:0] res_data,
    input logic x_valid,
    input logic x_ready,
    input logic y_valid,
    input logic y_ready,
    input logic busy,
    input logic fail,
    input logic [1:0] walker_state,  // WS_* code
    input logic [CMD_W-1:0] walk_data,
    input logic walk_valid,
    input logic cmd_src_valid,
    input logic lin_src_valid,
    input logic commit,
    input logic commit_ack,
    input logic [3:0] commit_k,
    input logic [3:0] order_k,
    input logic [R_SUM_W-1:0] budget,
    // Release 2.0: the interrupt, the trace, the periodic check and the walker's parity checks.
    input logic [IRQ_N-1:0] irq_events,
    input logic irq_clr,
    input logic [IRQ_N-1:0] irq_clr_bits,
    input logic [IRQ_N-1:0] irq_status,
    input logic [1:0] trace_mode,
    input logic trace_kept,
    input logic [2:0] trace_status,
    input logic trace_keep_event,
    input logic per_active,
    input logic per_stop,
    input logic per_abort,
    input logic per_run_idle,
    input logic walker_parity_error,
    input logic walker_copy_fault,
    input logic walker_cand_fault,
    input logic walker_entry_fault
);
  logic cmd_take;
  logic res_take;
  logic [OPC_W-1:0] cmd_opcode;
  logic [1:0] res_type;
  logic [2:0] res_status;
  logic [3:0] res_reason;
  logic [2:0] res_kind;
  logic verdict_taken;
  logic error_taken;
  logic validate_taken;
  logic read_taken;
  logic swap_taken;
  logic response_taken;

  assign cmd_take = cmd_valid && cmd_ready;
  assign res_take = res_valid && res_ready;
  assign cmd_opcode = cmd_data[31:28];
  assign res_type = res_data[31:30];
  assign res_status = res_data[29:27];
  assign res_reason = res_data[27:24];
  assign res_kind = res_data[29:27];
  assign verdict_taken = res_take && (res_type == RTYPE_VERDICT);
  assign error_taken = res_take && (res_type == RTYPE_ERROR);
  assign validate_taken = res_take && (res_type == RTYPE_REPORT) && (res_kind == RK_VALIDATE);
  assign read_taken = res_take && (res_type == RTYPE_REPORT) && (res_kind != RK_VALIDATE);
  assign swap_taken = cmd_take && (cmd_opcode == OPC_SWAP);
  assign response_taken = y_valid && y_ready && (walker_state == WS_RUNNING) && !x_valid;

  // The timeout clock of the spec, from the pins: t = 1 in the first cycle x is valid for a step,
  // then one more every cycle until the next step.
  logic x_valid_q;
  logic [16:0] step_cycle_q;
  logic [16:0] step_cycle;

  assign step_cycle = (x_valid && !x_valid_q) ? 17'd1 : step_cycle_q + 17'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_valid_q <= 1'b0;
      step_cycle_q <= '1;
    end else begin
      x_valid_q <= x_valid;
      if (step_cycle_q != '1 || (x_valid && !x_valid_q)) begin
        step_cycle_q <= step_cycle;
      end
    end
  end

  // ---------------------------------------------------------------- verdicts and SUMMARY
  c_verdict_ok :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_taken && res_status == ST_OK);
  c_verdict_no_match :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_taken && res_status == ST_NO_MATCH);
  c_verdict_illegal_y :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_taken && res_status == ST_ILLEGAL_Y);
  c_verdict_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_taken && res_status == ST_TIMEOUT);
  c_verdict_budget :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_taken && res_status == ST_BUDGET);
  c_verdict_lin_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_taken && res_status == ST_LIN_MISMATCH && !res_data[26]);
  c_verdict_lin_injected :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_taken && res_status == ST_LIN_MISMATCH && res_data[26]);
  c_verdict_bank_error :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_taken && res_status == ST_BANK_ERROR);
  c_summary :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_taken && res_status == ST_SUMMARY);
  // An OK verdict whose path weighs exactly the budget in force, so sum = budget ran to its end.
  c_budget_equal :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_valid && walk_data[29:27] == ST_OK && walk_data[18:6] == budget);

  // ---------------------------------------------------------------- errors
  c_error_unknown_op :
  cover property (@(posedge clk) disable iff (!rst_n) error_taken && res_reason == ERR_UNKNOWN_OP);
  c_error_range :
  cover property (@(posedge clk) disable iff (!rst_n) error_taken && res_reason == ERR_RANGE);
  c_error_active_bank :
  cover property (@(posedge clk) disable iff (!rst_n) error_taken && res_reason == ERR_ACTIVE_BANK);
  c_error_not_validated :
  cover property (@(posedge clk) disable iff (!rst_n)
      error_taken && res_reason == ERR_NOT_VALIDATED);
  c_error_busy :
  cover property (@(posedge clk) disable iff (!rst_n) error_taken && res_reason == ERR_BUSY);
  c_error_no_tree :
  cover property (@(posedge clk) disable iff (!rst_n) error_taken && res_reason == ERR_NO_TREE);
  c_error_not_armed :
  cover property (@(posedge clk) disable iff (!rst_n) error_taken && res_reason == ERR_NOT_ARMED);

  // ---------------------------------------------------------------- VALIDATE and READ
  c_validate_pass :
  cover property (@(posedge clk) disable iff (!rst_n) validate_taken && res_data[26]);
  c_validate_recheck :
  cover property (@(posedge clk) disable iff (!rst_n) validate_taken && res_data[24]);
  c_vfail_bad_symbol :
  cover property (@(posedge clk) disable iff (!rst_n)
      validate_taken && res_data[23:20] == VF_BAD_SYMBOL);
  c_vfail_bad_child :
  cover property (@(posedge clk) disable iff (!rst_n)
      validate_taken && res_data[23:20] == VF_BAD_CHILD);
  c_vfail_no_root :
  cover property (@(posedge clk) disable iff (!rst_n)
      validate_taken && res_data[23:20] == VF_NO_ROOT);
  c_vfail_over_budget :
  cover property (@(posedge clk) disable iff (!rst_n)
      validate_taken && res_data[23:20] == VF_OVER_BUDGET);
  c_vfail_parity :
  cover property (@(posedge clk) disable iff (!rst_n)
      validate_taken && res_data[23:20] == VF_PARITY);
  c_vfail_table_parity :
  cover property (@(posedge clk) disable iff (!rst_n)
      validate_taken && res_data[23:20] == VF_TABLE_PARITY);
  c_read_node :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_kind == RK_NODE);
  c_read_branch :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_kind == RK_BRANCH);
  c_read_weight :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_kind == RK_WEIGHT);
  c_read_yalpha :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_kind == RK_YALPHA);
  c_read_scalar :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_kind == RK_SCALAR);
  c_read_row_staged :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_kind == RK_ROW_STAGED);
  c_read_row_active :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_kind == RK_ROW_ACTIVE);

  // ---------------------------------------------------------------- swap, timeout, fail
  c_swap_while_running :
  cover property (@(posedge clk) disable iff (!rst_n) swap_taken && busy);
  // SWAP taken in the cycle the experiment's last response is accepted: its verdict follows.
  c_swap_last_response :
  cover property (@(posedge clk) disable iff (!rst_n) swap_taken && response_taken ##1 walk_valid);
  c_response_at_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      response_taken && step_cycle == 17'(TIMEOUT_CYC));
  c_fail_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(fail));
  c_res_all_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      !res_ready && cmd_src_valid && walk_valid && lin_src_valid);
  c_commit_waits :
  cover property (@(posedge clk) disable iff (!rst_n) commit && !commit_ack);

  // ---------------------------------------------------------------- lin_chk order changes
  // Every order reached from a smaller and from a larger one, as far as 0..K_MAX allows.
  logic order_change;
  assign order_change = commit && commit_ack;

  c_lin_k0_down :
  cover property (@(posedge clk) disable iff (!rst_n)
      order_change && commit_k == 4'd0 && order_k > 4'd0);
  c_lin_k1_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      order_change && commit_k == 4'd1 && order_k < 4'd1);
  if (K_MAX > 1) begin : g_above_1
    c_lin_k1_down :
    cover property (@(posedge clk) disable iff (!rst_n)
        order_change && commit_k == 4'd1 && order_k > 4'd1);
    c_lin_k2_up :
    cover property (@(posedge clk) disable iff (!rst_n)
        order_change && commit_k == 4'd2 && order_k < 4'd2);
  end
  if (K_MAX > 2) begin : g_above_2
    c_lin_k2_down :
    cover property (@(posedge clk) disable iff (!rst_n)
        order_change && commit_k == 4'd2 && order_k > 4'd2);
    c_lin_k3_up :
    cover property (@(posedge clk) disable iff (!rst_n)
        order_change && commit_k == 4'd3 && order_k < 4'd3);
  end
  if (K_MAX > 3) begin : g_above_3
    c_lin_k3_down :
    cover property (@(posedge clk) disable iff (!rst_n)
        order_change && commit_k == 4'd3 && order_k > 4'd3);
    c_lin_k4_up :
    cover property (@(posedge clk) disable iff (!rst_n)
        order_change && commit_k == 4'd4 && order_k < 4'd4);
  end

  // ---------------------------------------------------------------- reset in operation
  c_reset_idle :
  cover property (@(posedge clk) $fell(rst_n) && $past(walker_state) == WS_IDLE && $past(busy));
  c_reset_wait_x :
  cover property (@(posedge clk) $fell(
      rst_n
  ) && $past(
      walker_state
  ) == WS_RUNNING && $past(
      x_valid
  ));
  c_reset_wait_y :
  cover property (@(posedge clk) $fell(
      rst_n
  ) && $past(
      walker_state
  ) == WS_RUNNING && !$past(
      x_valid
  ));
  c_reset_verdict :
  cover property (@(posedge clk) $fell(rst_n) && $past(walker_state) == WS_VERDICT);
  c_reset_summary :
  cover property (@(posedge clk) $fell(rst_n) && $past(walker_state) == WS_SUMMARY);

  // ---------------------------------------------------------------- interrupt (2.0)
  c_irq_set_verdict :
  cover property (@(posedge clk) disable iff (!rst_n)
      !irq_status[IRQ_VERDICT] ##1 irq_status[IRQ_VERDICT]);
  c_irq_cleared_verdict :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq_status[IRQ_VERDICT] && irq_clr && irq_clr_bits[IRQ_VERDICT] && !irq_events[IRQ_VERDICT]
      ##1 !irq_status[IRQ_VERDICT]);
  c_irq_set_bank_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      !irq_status[IRQ_BANK_ERROR] ##1 irq_status[IRQ_BANK_ERROR]);
  c_irq_cleared_bank_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq_status[IRQ_BANK_ERROR] && irq_clr && irq_clr_bits[IRQ_BANK_ERROR] && !irq_events[IRQ_BANK_ERROR]
      ##1 !irq_status[IRQ_BANK_ERROR]);
  c_irq_set_lin_alarm :
  cover property (@(posedge clk) disable iff (!rst_n)
      !irq_status[IRQ_LIN_ALARM] ##1 irq_status[IRQ_LIN_ALARM]);
  c_irq_cleared_lin_alarm :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq_status[IRQ_LIN_ALARM] && irq_clr && irq_clr_bits[IRQ_LIN_ALARM] && !irq_events[IRQ_LIN_ALARM]
      ##1 !irq_status[IRQ_LIN_ALARM]);
  c_irq_set_period_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      !irq_status[IRQ_PERIOD_FAIL] ##1 irq_status[IRQ_PERIOD_FAIL]);
  c_irq_cleared_period_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq_status[IRQ_PERIOD_FAIL] && irq_clr && irq_clr_bits[IRQ_PERIOD_FAIL] && !irq_events[IRQ_PERIOD_FAIL]
      ##1 !irq_status[IRQ_PERIOD_FAIL]);
  c_irq_set_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      !irq_status[IRQ_OVERRUN] ##1 irq_status[IRQ_OVERRUN]);
  c_irq_cleared_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq_status[IRQ_OVERRUN] && irq_clr && irq_clr_bits[IRQ_OVERRUN] && !irq_events[IRQ_OVERRUN]
      ##1 !irq_status[IRQ_OVERRUN]);
  c_irq_set_trace :
  cover property (@(posedge clk) disable iff (!rst_n)
      !irq_status[IRQ_TRACE] ##1 irq_status[IRQ_TRACE]);
  c_irq_cleared_trace :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq_status[IRQ_TRACE] && irq_clr && irq_clr_bits[IRQ_TRACE] && !irq_events[IRQ_TRACE]
      ##1 !irq_status[IRQ_TRACE]);
  c_irq_set_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      !irq_status[IRQ_ERROR] ##1 irq_status[IRQ_ERROR]);
  c_irq_cleared_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq_status[IRQ_ERROR] && irq_clr && irq_clr_bits[IRQ_ERROR] && !irq_events[IRQ_ERROR]
      ##1 !irq_status[IRQ_ERROR]);
  c_irq_set_validate_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      !irq_status[IRQ_VALIDATE_DONE] ##1 irq_status[IRQ_VALIDATE_DONE]);
  c_irq_cleared_validate_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq_status[IRQ_VALIDATE_DONE] && irq_clr && irq_clr_bits[IRQ_VALIDATE_DONE] && !irq_events[IRQ_VALIDATE_DONE]
      ##1 !irq_status[IRQ_VALIDATE_DONE]);
  c_irq_set_run_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      !irq_status[IRQ_RUN_DONE] ##1 irq_status[IRQ_RUN_DONE]);
  c_irq_cleared_run_done :
  cover property (@(posedge clk) disable iff (!rst_n)
      irq_status[IRQ_RUN_DONE] && irq_clr && irq_clr_bits[IRQ_RUN_DONE] && !irq_events[IRQ_RUN_DONE]
      ##1 !irq_status[IRQ_RUN_DONE]);
  // A clear naming a bit at the edge of a new event of that bit: it stays set.
  c_irq_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) irq_clr && |(irq_clr_bits & irq_events));

  // ---------------------------------------------------------------- failure trace (2.0)
  c_trace_keep_first_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      trace_keep_event && trace_mode == TRACE_FIRST_FAIL);
  c_trace_keep_last_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
      trace_keep_event && trace_mode == TRACE_LAST_FAIL);
  c_trace_keep_all :
  cover property (@(posedge clk) disable iff (!rst_n) trace_keep_event && trace_mode == TRACE_ALL);
  c_trace_kept_ok :
  cover property (@(posedge clk) disable iff (!rst_n) trace_kept && trace_status == ST_OK);
  c_trace_kept_no_match :
  cover property (@(posedge clk) disable iff (!rst_n) trace_kept && trace_status == ST_NO_MATCH);
  c_trace_kept_illegal_y :
  cover property (@(posedge clk) disable iff (!rst_n) trace_kept && trace_status == ST_ILLEGAL_Y);
  c_trace_kept_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) trace_kept && trace_status == ST_TIMEOUT);
  c_trace_kept_budget :
  cover property (@(posedge clk) disable iff (!rst_n) trace_kept && trace_status == ST_BUDGET);
  c_trace_kept_bank_error :
  cover property (@(posedge clk) disable iff (!rst_n) trace_kept && trace_status == ST_BANK_ERROR);

  // ---------------------------------------------------------------- periodic check (2.0)
  c_periodic_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[IRQ_OVERRUN]);
  c_periodic_fail :
  cover property (@(posedge clk) disable iff (!rst_n) irq_events[IRQ_PERIOD_FAIL]);
  // The check ends after a failing period with the stop flag, not by ABORT.
  c_periodic_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      per_active && per_stop && irq_events[IRQ_PERIOD_FAIL] && !per_abort ##1 !per_active);
  c_periodic_abort_between :
  cover property (@(posedge clk) disable iff (!rst_n) per_abort && per_active && per_run_idle);
  c_periodic_swap :
  cover property (@(posedge clk) disable iff (!rst_n) swap_taken && per_active);

  // ---------------------------------------------------------------- walker parity (2.0)
  c_bank_error_candidate :
  cover property (@(posedge clk) disable iff (!rst_n)
      walker_parity_error && walker_cand_fault && !walker_copy_fault && !walker_entry_fault);
  c_bank_error_copy :
  cover property (@(posedge clk) disable iff (!rst_n) walker_parity_error && walker_copy_fault);

endmodule

bind twig_seq twig_seq_cover #(
    .K_MAX(K_MAX),
    .TIMEOUT_CYC(TIMEOUT_CYC)
) u_twig_seq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_data(cmd_data),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_data(res_data),
    .x_valid(x_valid),
    .x_ready(x_ready),
    .y_valid(y_valid),
    .y_ready(y_ready),
    .busy(busy),
    .fail(fail),
    .walker_state(ctl_walk.state),
    .walk_data(walk_words.data),
    .walk_valid(walk_words.valid),
    .cmd_src_valid(cmd_words.valid),
    .lin_src_valid(lin_words.valid),
    .commit(ctl_lin.commit),
    .commit_ack(ctl_lin.commit_ack),
    .commit_k(ctl_lin.commit_k),
    .order_k(ctl_lin.order_k),
    .budget(twig_seq_pkg::R_SUM_W'(ctl_walk.budget)),
    .irq_events(u_irq_ctl.events),
    .irq_clr(ctl_irq.clr),
    .irq_clr_bits(ctl_irq.clr_bits),
    .irq_status(ctl_irq.status_q),
    .trace_mode(ctl_trace.mode_q),
    .trace_kept(ctl_trace.kept),
    .trace_status(ctl_trace.hdr_status),
    .trace_keep_event(irq_evt.trace_kept),
    .per_active(ctl_per.active),
    .per_stop(ctl_per.stop),
    .per_abort(ctl_per.abort),
    .per_run_idle(walk_per.run_idle),
    .walker_parity_error(u_walker.parity_error),
    .walker_copy_fault(u_walker.copy_fault),
    .walker_cand_fault(u_walker.sel_slot_fault),
    .walker_entry_fault(u_walker.hdr_fault || u_walker.slots_fault)
);
