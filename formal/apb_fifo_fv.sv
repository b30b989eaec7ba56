// apb_fifo_fv: formal environment and checker of sync_fifo. Each word pushed carries its rank
// (pushes since reset, modulo 2^WIDTH), so a word lost, duplicated or out of order shows as a
// wrong rank at the pop side; the FIFO never looks at its data, so the ranks lose no generality.
module apb_fifo_fv #(
    parameter int DEPTH = 3,
    parameter int WIDTH = 3   // ranks modulo 2^WIDTH: more than DEPTH words apart
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic pop_ready
);
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [LEVEL_W-1:0] FULL = LEVEL_W'(DEPTH);

  fifo_if #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) q ();

  sync_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .q(q.fifo)
  );

  logic started = 1'b0;  // formal start: the first cycle is in reset
  logic in_reset_q;
  logic [WIDTH-1:0] pushed_q;  // rank of the next word pushed
  logic [WIDTH-1:0] popped_q;  // rank of the next word popped
  logic [LEVEL_W-1:0] held_q;  // reference occupancy: pushes - pops since reset
  logic push;
  logic pop;

  assign q.push_valid = push_valid;
  assign q.push_data = pushed_q;
  assign q.pop_ready = pop_ready;
  assign push = q.push_valid && q.push_ready;
  assign pop = q.pop_valid && q.pop_ready;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    in_reset_q <= !rst_n;
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
      held_q   <= '0;
    end else begin
      if (push) pushed_q <= pushed_q + 1'b1;
      if (pop) popped_q <= popped_q + 1'b1;
      held_q <= held_q + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Level exact: pushes minus pops since reset, never above DEPTH.
  a_fv_level_exact :
  assert property (@(posedge clk) !rst_n || in_reset_q || (q.level == held_q));

  a_fv_level_bound :
  assert property (@(posedge clk) !rst_n || in_reset_q || (held_q <= FULL));

  // Flags exact: push_ready is "not full", pop_valid "not empty".
  a_fv_full_flag :
  assert property (@(posedge clk) !rst_n || in_reset_q || (q.push_ready == (held_q != FULL)));

  a_fv_empty_flag :
  assert property (@(posedge clk) !rst_n || in_reset_q || (q.pop_valid == (held_q != '0)));

  // No loss, no duplication, order kept: the word offered is always the next rank due.
  a_fv_order :
  assert property (@(posedge clk) !rst_n || in_reset_q || !q.pop_valid || (q.pop_data == popped_q));

  // The ranks in flight agree with the level, so no word is invented either.
  a_fv_ranks_in_flight :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || (LEVEL_W'(WIDTH'(pushed_q - popped_q)) == held_q));
endmodule
