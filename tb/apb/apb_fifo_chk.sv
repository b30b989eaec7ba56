// apb_fifo_chk: bound assertions of sync_fifo, the concurrent twins of formal/apb_fifo_fv.sv: a
// reference queue of the words pushed sees every word leave in order, none lost or duplicated,
// and the level and both flags exact.
module apb_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_ready,
    input logic [WIDTH-1:0] push_data,
    input logic pop_valid,
    input logic pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] level
);
  logic [WIDTH-1:0] reference[$];
  int held;
  logic [WIDTH-1:0] head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference.delete();
    end else begin
      if (pop_valid && pop_ready && reference.size() > 0) void'(reference.pop_front());
      if (push_valid && push_ready) reference.push_back(push_data);
    end
  end

  always_comb begin
    held = reference.size();
    head = (held > 0) ? reference[0] : '0;
  end

  a_level_exact :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) == held);

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= DEPTH);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (held < DEPTH));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (held > 0));

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_data == head);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) held == DEPTH);
  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n) held == DEPTH && pop_valid && pop_ready);
endmodule

bind sync_fifo apb_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_apb_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(q.push_valid),
    .push_ready(q.push_ready),
    .push_data(q.push_data),
    .pop_valid(q.pop_valid),
    .pop_ready(q.pop_ready),
    .pop_data(q.pop_data),
    .level(q.level)
);
