// ls_capture_chk: bound assertions of ls_capture: the tap is never stalled (every sample of a
// running capture is stored, at the next index, and none outside one), the end of a capture
// gives one done strobe with a status that matches the count, and the gap count stays in range.
module ls_capture_chk
  import lin_solve_pkg::*;
#(
    parameter int T_MAX = 16,
    parameter int CAPTURE_TIMEOUT = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic lin_valid,
    input logic running,
    input logic cap_start,
    input logic [LEN_W-1:0] cap_len,
    input logic op_abort,
    input logic store,
    input logic [LEN_W-1:0] taken,
    input logic [LEN_W-1:0] length,
    input logic [31:0] gap,
    input logic done,
    input logic [ST_W-1:0] status
);
  // The checker's own count of the samples stored since the capture started.
  logic [LEN_W-1:0] stored_count;
  logic running_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_count <= '0;
      running_q <= 1'b0;
    end else begin
      running_q <= running;
      if (cap_start) begin
        stored_count <= '0;
      end else if (store) begin
        stored_count <= stored_count + 1'b1;
      end
    end
  end

  a_tap_never_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) running && lin_valid && !op_abort |-> store);

  a_store_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> running && lin_valid);

  a_store_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> taken == stored_count);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> taken == stored_count);

  a_taken_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> taken < length && length >= 1 && int'(length) <= T_MAX);

  a_start_length :
  assert property (@(posedge clk) disable iff (!rst_n) cap_start |=> running && length == $past(
      cap_len
  ));

  a_gap_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> gap < 32'(CAPTURE_TIMEOUT));

  // done is exactly the cycle after a capture ended.
  a_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) done == (running_q && !running));

  a_done_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> (status == ST_CAPTURED && taken == length)
      || (status == ST_TIMEOUT && taken < length)
      || (status == ST_ABORTED && taken < length + 1'b1));

  a_abort_ends :
  assert property (@(posedge clk) disable iff (!rst_n) running && op_abort |=> !running && done
      && status == ST_ABORTED);

  a_running_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(running) && !$isunknown(done));

  c_captured :
  cover property (@(posedge clk) disable iff (!rst_n) done && status == ST_CAPTURED);

  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) done && status == ST_TIMEOUT);

  c_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) done && status == ST_ABORTED);
endmodule

bind ls_capture ls_capture_chk #(
    .T_MAX(T_MAX),
    .CAPTURE_TIMEOUT(CAPTURE_TIMEOUT)
) u_ls_capture_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lin_valid(lin_valid),
    .running(running),
    .cap_start(ctl.cap_start),
    .cap_len(ctl.cap_len),
    .op_abort(ctl.op_abort),
    .store(store),
    .taken(taken_q),
    .length(length_q),
    .gap(32'(gap_q)),
    .done(done_q),
    .status(status_q)
);
