// sync_fifo: single-clock FIFO of DEPTH x WIDTH flops (doc/twig_seq_apb.rst, "sync_fifo"). A
// full FIFO takes no word even in a cycle it gives one, so no path runs from pop_ready to
// push_ready or from push_valid to pop_valid.
module sync_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    fifo_if.fifo q
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);

  if (DEPTH < 2) begin : g_bad_depth
    $error("sync_fifo: DEPTH=%0d below 2", DEPTH);
  end

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic push;
  logic pop;

  assign push = q.push_valid && q.push_ready;
  assign pop  = q.pop_valid && q.pop_ready;

  // Pointers wrap at DEPTH, which need not be a power of two.
  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (push && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (pop && !push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // Payload only: an entry is read only after it was written, so the storage needs no reset.
  always_ff @(posedge clk) begin
    if (push) begin
      storage_q[wr_ptr_q] <= q.push_data;
    end
  end

  assign q.push_ready = (level_q != FULL_LEVEL);
  assign q.pop_valid  = (level_q != '0);
  assign q.pop_data   = storage_q[rd_ptr_q];
  assign q.level      = level_q;

endmodule
