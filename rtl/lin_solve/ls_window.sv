// ls_window: the capture window storage, DEPTH words of WIDTH bits in flops, one write port and
// two combinational read ports. A wrapper so that a RAM macro can replace it without touching
// ls_capture; an index at or beyond DEPTH reads 0.
module ls_window #(
    parameter int DEPTH   = 16,
    parameter int WIDTH   = 6,
    parameter int INDEX_W = 5
) (
    input logic clk,
    input logic wr_en,
    input logic [INDEX_W-1:0] wr_index,
    input logic [WIDTH-1:0] wr_data,
    input logic [INDEX_W-1:0] rd_a_index,
    output logic [WIDTH-1:0] rd_a_data,
    input logic [INDEX_W-1:0] rd_b_index,
    output logic [WIDTH-1:0] rd_b_data
);

  // Data storage only: not reset, and never read below the written length by its users.
  logic [WIDTH-1:0] words[DEPTH];

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (wr_en && wr_index == INDEX_W'(slot)) begin
        words[slot] <= wr_data;
      end
    end
  end

  always_comb begin
    rd_a_data = '0;
    rd_b_data = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (rd_a_index == INDEX_W'(slot)) begin
        rd_a_data = words[slot];
      end
      if (rd_b_index == INDEX_W'(slot)) begin
        rd_b_data = words[slot];
      end
    end
  end

endmodule
