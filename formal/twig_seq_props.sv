// twig_seq_props: the formal checker of bank isolation across units, bound into the top level for
// SymbiYosys, one clocked expression each; the twins in simulation are in tb/chk/walker_chk.sv.
module twig_seq_props (
    input logic clk,
    input logic rst_n,
    input logic walker_running,  // an experiment is in progress (x or y wait, CHECK)
    input logic walker_rd_bank,
    input logic active_bank,
    input logic wr_valid,
    input logic wr_bank
);
  // While an experiment is in progress the walker reads the active bank.
  a_fv_walker_reads_active :
  assert property (@(posedge clk) !rst_n || !walker_running || (walker_rd_bank == active_bank));

  // cmd_rx never sends a write naming the active bank, so tree_bank's own refusal is a second
  // line that is never needed.
  a_fv_no_write_to_active :
  assert property (@(posedge clk) !rst_n || !(wr_valid && (wr_bank == active_bank)));
endmodule

bind twig_seq twig_seq_props u_twig_seq_props (
    .clk(clk),
    .rst_n(rst_n),
    .walker_running(ctl_walk.state == twig_seq_pkg::WS_RUNNING),
    .walker_rd_bank(walk_bank.rd_bank),
    .active_bank(walk_bank.active_bank),
    .wr_valid(ctl_bank.wr_valid),
    .wr_bank(ctl_bank.wr_bank)
);
