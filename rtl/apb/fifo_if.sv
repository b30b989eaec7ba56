// fifo_if: the push side, pop side and occupancy of one sync_fifo. Both sides are valid/ready
// streams; push_ready and pop_valid come from the FIFO's registers alone.
interface fifo_if #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 8
);
  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic push_valid;
  logic push_ready;  // the FIFO is not full
  logic [WIDTH-1:0] push_data;
  logic pop_valid;  // the FIFO is not empty
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;  // the oldest word, held until popped
  logic [LEVEL_W-1:0] level;  // words held, 0..DEPTH

  modport fifo(
      input push_valid,
      output push_ready,
      input push_data,
      output pop_valid,
      input pop_ready,
      output pop_data,
      output level
  );
  modport producer(
      output push_valid,  // a word moves in a cycle with push_valid and push_ready
      input push_ready,
      output push_data,
      input level
  );
  modport consumer(
      input pop_valid,
      output pop_ready,  // a word moves in a cycle with pop_valid and pop_ready
      input pop_data,
      input level
  );
endinterface
