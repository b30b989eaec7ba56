// apb_protocol_chk: AMBA APB4 protocol rules on twig_seq_apb's bus, bound into the top level: a
// setup cycle then one access cycle, the transfer's signals stable through it, the completer's
// response rules of doc/twig_seq_apb.rst ("Transfers", "Error responses") and no unknown values.
module apb_protocol_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic pready,
    input logic [31:0] prdata,
    input logic pslverr,
    input logic irq
);
  logic setup;
  logic access;
  logic out_of_reset_q;  // the previous cycle was out of reset: $past is meaningful

  assign setup  = psel && !penable;
  assign access = psel && penable;

  always_ff @(posedge clk) out_of_reset_q <= rst_n;

  // The specification's completer has no wait state, also in reset.
  a_pready_always :
  assert property (@(posedge clk) pready === 1'b1);

  a_psel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(psel));

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> !$isunknown(
      {penable, pwrite, paddr, pprot}
  ));

  a_write_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && pwrite |-> !$isunknown(
      {pwdata, pstrb}
  ));

  // PENABLE only in the cycle after a setup cycle.
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access && out_of_reset_q |-> $past(setup));

  a_penable_with_psel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  // A setup cycle is always followed by its access cycle.
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);

  // The transfer's address, direction, data, strobes and protection hold into the access cycle.
  a_stable_through_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ));

  // With PREADY high an access cycle is the last of its transfer.
  a_one_access_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable);

  // The requester drives every strobe low on a read.
  a_pstrb_low_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'b0000);

  // PSLVERR only with PREADY in an access cycle.
  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access && pready);

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pslverr, irq}));

  // No unknown bit on PRDATA in the completing access cycle of a read.
  a_prdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pwrite && pready |-> !$isunknown(
      prdata
  ));

  // prdata and pslverr are 0 in every cycle that does not follow a setup cycle.
  a_quiet_outside_response :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && !$past(
      setup
  ) |-> prdata == '0 && !pslverr);

  // A write's access cycle returns prdata 0.
  a_write_prdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) access && pwrite |-> prdata == '0);

  c_error_read :
  cover property (@(posedge clk) disable iff (!rst_n) access && !pwrite && pslverr);
  c_error_write :
  cover property (@(posedge clk) disable iff (!rst_n) access && pwrite && pslverr);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) access ##1 setup);
endmodule
