// ls_stream_chk: valid/ready rules of one lin_solve stream, instanced by the unit checkers.
// A valid word that is not taken stays valid, with the same data, in the next cycle.
module ls_stream_chk #(
    parameter int W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input logic [W-1:0] data
);
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid);

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data));

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid) && !$isunknown(ready));

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(data));
endmodule
