// ls_capture: takes the tap samples of a capture into the window, one per cycle at the tap's
// full rate and without ever stalling it, ends the capture on the T-th sample, a timeout or
// ABORT, and serves the stored samples on two read ports.
module ls_capture
  import lin_solve_pkg::*;
#(
    parameter int M = 4,
    parameter int L = 2,
    parameter int T_MAX = 16,
    parameter int CAPTURE_TIMEOUT = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic lin_valid,
    input logic [L-1:0] lin_u,
    input logic [M-1:0] lin_y,
    ls_ctl_if.capture ctl,
    ls_cap_if.capture cap,
    ls_win_if.store gen_rd,
    ls_win_if.store cmd_rd
);

  localparam int SAMPLE_BITS = L + M;
  localparam int GAP_W = $clog2(CAPTURE_TIMEOUT + 1);
  localparam logic [GAP_W-1:0] GAP_LIMIT = GAP_W'(CAPTURE_TIMEOUT);

  typedef enum logic {
    CAP_IDLE,
    CAP_RUN
  } cap_state_t;

  cap_state_t state_q;
  logic [LEN_W-1:0] taken_q;
  logic [LEN_W-1:0] length_q;
  logic [GAP_W-1:0] gap_q;  // capture cycles since the last sample (or the start)
  logic done_q;
  logic [ST_W-1:0] status_q;

  logic running;
  logic store;
  logic last_sample;
  logic gap_full;

  assign running = state_q == CAP_RUN;
  // ABORT wins over a sample in its strobe cycle.
  assign store = running && !ctl.op_abort && lin_valid;
  assign last_sample = (taken_q + 1'b1) == length_q;
  assign gap_full = (gap_q + 1'b1) == GAP_LIMIT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CAP_IDLE;
      taken_q <= '0;
      length_q <= '0;
      gap_q <= '0;
      done_q <= 1'b0;
      status_q <= ST_CAPTURED;
    end else begin
      done_q <= 1'b0;
      if (ctl.cap_start) begin
        state_q <= CAP_RUN;
        taken_q <= '0;
        length_q <= ctl.cap_len;
        gap_q <= '0;
      end else if (running) begin
        if (ctl.op_abort) begin
          state_q  <= CAP_IDLE;
          done_q   <= 1'b1;
          status_q <= ST_ABORTED;
        end else if (lin_valid) begin
          taken_q <= taken_q + 1'b1;
          gap_q   <= '0;
          if (last_sample) begin
            state_q  <= CAP_IDLE;
            done_q   <= 1'b1;
            status_q <= ST_CAPTURED;
          end
        end else begin
          gap_q <= gap_q + 1'b1;
          if (gap_full) begin
            state_q  <= CAP_IDLE;
            done_q   <= 1'b1;
            status_q <= ST_TIMEOUT;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- storage
  logic [SAMPLE_BITS-1:0] gen_word;
  logic [SAMPLE_BITS-1:0] cmd_word;

  ls_window #(
      .DEPTH  (T_MAX),
      .WIDTH  (SAMPLE_BITS),
      .INDEX_W(SAMPLE_W)
  ) u_window (
      .clk(clk),
      .wr_en(store),
      .wr_index(taken_q[SAMPLE_W-1:0]),
      .wr_data({lin_u, lin_y}),
      .rd_a_index(gen_rd.rd_index),
      .rd_a_data(gen_word),
      .rd_b_index(cmd_rd.rd_index),
      .rd_b_data(cmd_word)
  );

  assign gen_rd.rd_u = gen_word[M+:L];
  assign gen_rd.rd_y = gen_word[0+:M];
  assign cmd_rd.rd_u = cmd_word[M+:L];
  assign cmd_rd.rd_y = cmd_word[0+:M];

  // ---------------------------------------------------------------- end of capture
  assign cap.done = done_q;
  assign cap.status = status_q;
  assign cap.taken = taken_q;
  assign cap.length = length_q;

endmodule
