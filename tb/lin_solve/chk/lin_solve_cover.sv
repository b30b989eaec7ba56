// lin_solve_cover: the cover points of lin_solve's test plan (doc/lin_solve_test_plan.rst),
// bound into the top level. `make coverage` reads their counts from lin_solve's coverage
// database; each name must be hit.
module lin_solve_cover
  import lin_solve_pkg::*;
#(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16,
    parameter int CAPTURE_TIMEOUT = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [CMD_W-1:0] cmd_data,
    input logic res_valid,
    input logic res_ready,
    input logic [CMD_W-1:0] res_data,
    input logic busy,
    input logic [1:0] op_state,
    input logic op_abort,
    input logic solve_start,
    input logic cap_start,
    input logic op_done,
    input logic [DIM_N_W-1:0] dim_n,
    input logic [DIM_M_W-1:0] dim_m,
    input logic [DIM_L_W-1:0] dim_l,
    input logic cap_running,
    input logic cap_store,
    input logic [31:0] cap_gap,
    input logic row_valid,
    input logic [KIND_W-1:0] row_kind,
    input logic row_last,
    input logic q_valid,
    input logic q_final,
    input logic q_known,
    input logic q_value,
    input logic rep_valid,
    input logic rep_ready
);
  logic cmd_take;
  logic res_take;
  logic [OPC_W-1:0] cmd_opcode;
  logic [TYPE_W-1:0] res_type;
  logic [ST_W-1:0] res_status;
  logic header_taken;
  logic capture_taken;
  logic error_taken;
  logic read_taken;
  logic status_taken;
  logic [RANK_W-1:0] header_rank;
  logic [LEN_W-1:0] header_length;
  logic [SAMPLE_W-1:0] header_sample;
  logic [OUT_W-1:0] header_output;
  logic [15:0] n_full;

  assign cmd_take = cmd_valid && cmd_ready;
  assign res_take = res_valid && res_ready;
  assign cmd_opcode = cmd_data[OPC_LSB+:OPC_W];
  assign res_type = res_data[31:28];
  assign res_status = res_data[27:25];
  assign header_taken = res_take && res_type == RT_HEADER;
  assign capture_taken = res_take && res_type == RT_CAPTURE;
  assign error_taken = res_take && res_type == RT_ERROR;
  assign read_taken = res_take && res_type == RT_READ;
  assign status_taken = res_take && res_type == RT_STATUS;
  assign header_rank = res_data[24:20];
  assign header_length = res_data[19:14];
  assign header_sample = res_data[13:9];
  assign header_output = res_data[8:6];
  assign n_full = 16'((32'd1 << dim_n) - 1);

  // The status of the group on res, for its state words; whether the window solved has been
  // solved before (a SOLVE again with no CAPTURE between).
  logic [ST_W-1:0] group_status;
  logic solved_once;
  logic row_phase_eq;  // ls_eqgen is emitting equation rows

  assign row_phase_eq = row_valid && row_kind == ROW_EQ;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_status <= ST_UNIQUE;
      solved_once  <= 1'b0;
    end else begin
      if (header_taken) begin
        group_status <= res_status;
      end
      if (cap_start) begin
        solved_once <= 1'b0;
      end else if (solve_start) begin
        solved_once <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- result kinds
  c_result_unique :
  cover property (@(posedge clk) disable iff (!rst_n) header_taken && res_status == ST_UNIQUE);
  c_result_partial :
  cover property (@(posedge clk) disable iff (!rst_n) header_taken && res_status == ST_PARTIAL);
  c_result_inconsistent :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_taken && res_status == ST_INCONSISTENT);
  c_result_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) header_taken && res_status == ST_ABORTED);
  c_capture_captured :
  cover property (@(posedge clk) disable iff (!rst_n) capture_taken && res_status == ST_CAPTURED);
  c_capture_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) capture_taken && res_status == ST_TIMEOUT);
  c_capture_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) capture_taken && res_status == ST_ABORTED);

  // ---------------------------------------------------------------- rank and state words
  c_rank_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_taken && res_status == ST_PARTIAL && header_rank == '0);
  c_rank_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_taken && res_status == ST_UNIQUE && header_rank == RANK_W'(dim_n));
  c_rank_n_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_taken && res_status == ST_UNIQUE && header_rank == RANK_W'(N));
  // The final state fully known while the initial one is not.
  c_final_known_partial :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_FINAL_MASK && group_status == ST_PARTIAL
      && res_data[15:0] == n_full);
  // Neither state has a determined bit.
  c_nothing_known :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_take && res_type == RT_FINAL_MASK && group_status == ST_PARTIAL
      && res_data[15:0] == '0);

  // ---------------------------------------------------------------- query results
  c_query_init_known :
  cover property (@(posedge clk) disable iff (!rst_n) q_valid && !q_final && q_known);
  c_query_init_known_one :
  cover property (@(posedge clk) disable iff (!rst_n) q_valid && !q_final && q_known && q_value);
  c_query_init_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) q_valid && !q_final && !q_known);
  c_query_final_known :
  cover property (@(posedge clk) disable iff (!rst_n) q_valid && q_final && q_known);
  c_query_final_known_one :
  cover property (@(posedge clk) disable iff (!rst_n) q_valid && q_final && q_known && q_value);
  c_query_final_unknown :
  cover property (@(posedge clk) disable iff (!rst_n) q_valid && q_final && !q_known);

  // ---------------------------------------------------------------- inconsistency position
  c_bad_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_taken && res_status == ST_INCONSISTENT && header_sample == '0
      && header_output == '0);
  c_bad_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_taken && res_status == ST_INCONSISTENT
      && header_sample == SAMPLE_W'(header_length - 1'b1) && header_output == OUT_W'(dim_m - 1'b1));

  // ---------------------------------------------------------------- errors
  c_error_unknown_op :
  cover property (@(posedge clk) disable iff (!rst_n) error_taken && res_data[27:24] == ERR_UNKNOWN_OP);
  c_error_range :
  cover property (@(posedge clk) disable iff (!rst_n) error_taken && res_data[27:24] == ERR_RANGE);
  c_error_busy :
  cover property (@(posedge clk) disable iff (!rst_n) error_taken && res_data[27:24] == ERR_BUSY);
  c_error_no_dim :
  cover property (@(posedge clk) disable iff (!rst_n) error_taken && res_data[27:24] == ERR_NO_DIM);
  c_error_no_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      error_taken && res_data[27:24] == ERR_NO_WINDOW);
  c_errors_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) status_taken && res_data[7:0] == 8'hFF);

  // ---------------------------------------------------------------- READ and STATUS
  c_read_a :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_data[26:24] == RD_A);
  c_read_b :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_data[26:24] == RD_B);
  c_read_c :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_data[26:24] == RD_C);
  c_read_d :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_data[26:24] == RD_D);
  c_read_sample :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_data[26:24] == RD_SAMPLE);
  c_read_dim :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && res_data[26:24] == RD_DIM);
  c_status_idle :
  cover property (@(posedge clk) disable iff (!rst_n) status_taken && res_data[27:26] == OP_IDLE);
  c_status_capture :
  cover property (@(posedge clk) disable iff (!rst_n)
      status_taken && res_data[27:26] == OP_CAPTURE);
  c_status_solve :
  cover property (@(posedge clk) disable iff (!rst_n) status_taken && res_data[27:26] == OP_SOLVE);

  // ---------------------------------------------------------------- ABORT in each phase
  c_abort_idle :
  cover property (@(posedge clk) disable iff (!rst_n) op_abort && op_state == OP_IDLE);
  c_abort_capture :
  cover property (@(posedge clk) disable iff (!rst_n) op_abort && cap_running);
  c_abort_capture_ended :
  cover property (@(posedge clk) disable iff (!rst_n)
      op_abort && op_state == OP_CAPTURE && !cap_running);
  c_abort_solve_equations :
  cover property (@(posedge clk) disable iff (!rst_n) op_abort && row_phase_eq);
  c_abort_solve_queries :
  cover property (@(posedge clk) disable iff (!rst_n) op_abort && row_valid && row_kind != ROW_EQ);
  c_abort_solve_outside_rows :
  cover property (@(posedge clk) disable iff (!rst_n)
      op_abort && op_state == OP_SOLVE && !row_valid && !solve_start);

  // ---------------------------------------------------------------- capture edges
  c_window_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      capture_taken && res_status == ST_CAPTURED && res_data[5:0] == 6'd1);
  c_window_t_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      capture_taken && res_status == ST_CAPTURED && res_data[5:0] == 6'(T_MAX));
  // A sample stored after CAPTURE_TIMEOUT-1 cycles without one: the boundary's taken side.
  c_sample_at_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      cap_store && cap_gap == 32'(CAPTURE_TIMEOUT - 1));

  // ---------------------------------------------------------------- dimensions of a SOLVE
  c_solve_n_one :
  cover property (@(posedge clk) disable iff (!rst_n) solve_start && dim_n == DIM_N_W'(1));
  c_solve_n_max :
  cover property (@(posedge clk) disable iff (!rst_n) solve_start && dim_n == DIM_N_W'(N));
  c_solve_m_one :
  cover property (@(posedge clk) disable iff (!rst_n) solve_start && dim_m == DIM_M_W'(1));
  c_solve_m_max :
  cover property (@(posedge clk) disable iff (!rst_n) solve_start && dim_m == DIM_M_W'(M));
  c_solve_l_zero :
  cover property (@(posedge clk) disable iff (!rst_n) solve_start && dim_l == '0);
  c_solve_l_max :
  cover property (@(posedge clk) disable iff (!rst_n) solve_start && dim_l == DIM_L_W'(L));
  c_solve_again :
  cover property (@(posedge clk) disable iff (!rst_n) solve_start && solved_once);

  // ---------------------------------------------------------------- flow and back-pressure
  c_cmd_at_op_done :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_take && op_done);
  c_group_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready && res_type >= RT_INIT_MASK && res_type <= RT_FINAL_VALUE);
  c_reply_behind_operation :
  cover property (@(posedge clk) disable iff (!rst_n)
      rep_valid && !rep_ready && res_valid && res_type <= RT_CAPTURE);
  // Two replies owed at once: one in ls_cmd's reply register behind an ERROR word that res holds.
  c_reply_behind_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      rep_valid && !rep_ready && res_valid && !res_ready && res_type == RT_ERROR);

  // ---------------------------------------------------------------- reset in operation
  // A run starts from random state with rst_n low: only a reset after the first one counts.
  // The bit has an initial value because it measures the run, not the design.
  logic after_first_reset = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      after_first_reset <= 1'b1;
    end
  end

  c_reset_capture :
  cover property (@(posedge clk) $fell(
      rst_n
  ) && after_first_reset && $past(
      op_state
  ) == OP_CAPTURE);
  c_reset_solve :
  cover property (@(posedge clk) $fell(rst_n) && after_first_reset && $past(op_state) == OP_SOLVE);
  c_reset_res_waiting :
  cover property (@(posedge clk) $fell(rst_n) && after_first_reset && $past(res_valid));

endmodule

bind lin_solve lin_solve_cover #(
    .N(N),
    .M(M),
    .L(L),
    .T_MAX(T_MAX),
    .CAPTURE_TIMEOUT(CAPTURE_TIMEOUT)
) u_lin_solve_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_data(cmd_data),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_data(res_data),
    .busy(busy),
    .op_state(u_ls_cmd.op_q),
    .op_abort(ctl.op_abort),
    .solve_start(ctl.solve_start),
    .cap_start(ctl.cap_start),
    .op_done(ctl.op_done),
    .dim_n(cfg.dim_n),
    .dim_m(cfg.dim_m),
    .dim_l(cfg.dim_l),
    .cap_running(u_ls_capture.running),
    .cap_store(u_ls_capture.store),
    .cap_gap(32'(u_ls_capture.gap_q)),
    .row_valid(rows.valid),
    .row_kind(rows.kind),
    .row_last(rows.last),
    .q_valid(sol.q_valid),
    .q_final(sol.q_final),
    .q_known(sol.q_known),
    .q_value(sol.q_value),
    .rep_valid(replies.valid),
    .rep_ready(replies.ready)
);
