// stream_chk: valid/ready rules of one stream, instanced by the unit checkers.
// ALLOW_DROP lets valid fall without a transfer only in a cycle where drop_ok is high.
module stream_chk #(
    parameter int W = 32,
    parameter bit ALLOW_DROP = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input logic [W-1:0] data,
    input logic drop_ok
);
  // A valid word that is not taken stays valid, with the same data, in the next cycle.
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && !ready && !(ALLOW_DROP && drop_ok) |=> valid);

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && !ready && !(ALLOW_DROP && drop_ok) |=> $stable(
      data
  ));

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid));
endmodule
