// ls_report: result words of lin_solve. Collects the query results into the state words, sends
// the five-word SOLVE group and the CAPTURE word back to back, fits ls_cmd's replies in between
// operations' words, and drives res from a one-word output register.
module ls_report
  import lin_solve_pkg::*;
#(
    parameter int N = 8
) (
    input logic clk,
    input logic rst_n,
    output logic res_valid,
    input logic res_ready,
    output logic [CMD_W-1:0] res_data,
    ls_ctl_if.report ctl,
    ls_cfg_if.report cfg,
    ls_cap_if.report cap,
    ls_sol_if.report sol,
    ls_word_if.dst rep
);

  // The next operation word to send; RP_NONE when none waits.
  typedef enum logic [2:0] {
    RP_NONE,
    RP_CAPTURE,
    RP_HEADER,
    RP_INIT_MASK,
    RP_INIT_VALUE,
    RP_FINAL_MASK,
    RP_FINAL_VALUE
  } rp_state_t;

  // ---------------------------------------------------------------- state words
  logic [N-1:0] init_mask_q;
  logic [N-1:0] init_value_q;
  logic [N-1:0] final_mask_q;
  logic [N-1:0] final_value_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_mask_q   <= '0;
      init_value_q  <= '0;
      final_mask_q  <= '0;
      final_value_q <= '0;
    end else if (ctl.solve_start) begin
      init_mask_q   <= '0;
      init_value_q  <= '0;
      final_mask_q  <= '0;
      final_value_q <= '0;
    end else if (sol.q_valid) begin
      for (int j = 0; j < N; j++) begin
        if (sol.q_index == INDEX_W'(j)) begin
          if (sol.q_final) begin
            final_mask_q[j]  <= sol.q_known;
            final_value_q[j] <= sol.q_value;
          end else begin
            init_mask_q[j]  <= sol.q_known;
            init_value_q[j] <= sol.q_value;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- words
  logic [ST_W-1:0] solve_status;
  logic solved;  // neither aborted nor inconsistent: the state words mean something

  always_comb begin
    if (sol.aborted) begin
      solve_status = ST_ABORTED;
    end else if (sol.inconsistent) begin
      solve_status = ST_INCONSISTENT;
    end else if ({1'b0, sol.rank} == 6'(cfg.dim_n)) begin
      solve_status = ST_UNIQUE;
    end else begin
      solve_status = ST_PARTIAL;
    end
  end

  assign solved = !sol.aborted && !sol.inconsistent;

  rp_state_t seq_q;
  rp_state_t seq_cur;
  rp_state_t seq_next;
  logic [CMD_W-1:0] op_word;

  // An end strobe is sent in the cycle it arrives when the output register is free, so the
  // HEADER is on res the cycle after ls_elim's done.
  always_comb begin
    seq_cur = seq_q;
    if (seq_q == RP_NONE) begin
      if (sol.done) begin
        seq_cur = RP_HEADER;
      end else if (cap.done) begin
        seq_cur = RP_CAPTURE;
      end
    end
  end

  always_comb begin
    op_word  = '0;
    seq_next = RP_NONE;
    unique case (seq_cur)
      RP_CAPTURE: begin
        op_word  = make_capture(cap.status, cap.taken, cap.length);
        seq_next = RP_NONE;
      end
      RP_HEADER: begin
        op_word = make_header(
          solve_status,
          sol.aborted ? '0 : sol.rank,
          cfg.win_len,
          sol.inconsistent ? sol.bad_sample : '0,
          sol.inconsistent ? sol.bad_output : '0
        );
        seq_next = RP_INIT_MASK;
      end
      RP_INIT_MASK: begin
        op_word  = make_state(RT_INIT_MASK, solved ? 16'(init_mask_q) : '0);
        seq_next = RP_INIT_VALUE;
      end
      RP_INIT_VALUE: begin
        op_word  = make_state(RT_INIT_VALUE, solved ? 16'(init_value_q) : '0);
        seq_next = RP_FINAL_MASK;
      end
      RP_FINAL_MASK: begin
        op_word  = make_state(RT_FINAL_MASK, solved ? 16'(final_mask_q) : '0);
        seq_next = RP_FINAL_VALUE;
      end
      RP_FINAL_VALUE: begin
        op_word  = make_state(RT_FINAL_VALUE, solved ? 16'(final_value_q) : '0);
        seq_next = RP_NONE;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------- output register
  // Refilled in the cycle its word is taken, so words leave one per cycle. res_ready reaches
  // only registers and the reply stream's ready, never an output port.
  logic out_valid_q;
  logic [CMD_W-1:0] out_data_q;
  logic out_last_q;  // the word on res ends the running operation
  logic out_free;
  logic op_pending;
  logic load_op;
  logic load_reply;

  assign out_free = !out_valid_q || res_ready;
  assign op_pending = seq_cur != RP_NONE;
  assign load_op = out_free && op_pending;
  assign load_reply = out_free && !op_pending && rep.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q <= RP_NONE;
      out_valid_q <= 1'b0;
      out_last_q <= 1'b0;
    end else begin
      seq_q <= load_op ? seq_next : seq_cur;
      if (out_free) begin
        out_valid_q <= load_op || load_reply;
        out_last_q  <= load_op && seq_next == RP_NONE;
      end
    end
  end

  // Reset keeps res_data known from the first cycle, which the netlist test checks from X.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_data_q <= '0;
    end else if (load_op) begin
      out_data_q <= op_word;
    end else if (load_reply) begin
      out_data_q <= rep.data;
    end
  end

  assign rep.ready = load_reply;
  assign ctl.op_done = out_valid_q && res_ready && out_last_q;

  assign res_valid = out_valid_q;
  assign res_data = out_data_q;

endmodule
