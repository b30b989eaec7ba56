// apb_regs_chk: bound assertions of apb_regs, the concurrent twins of formal/apb_regs_props.sv:
// responses only in the cycle after a setup cycle, one push per accepted CMD write and one pop
// per accepted RES read at the completion edge, no register changed by a refused transfer, and
// irq one cycle after the OR of IRQ_STATUS AND IRQ_MASK.
module apb_regs_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic [31:0] prdata,
    input logic pslverr,
    input logic push_valid,
    input logic push_ready,
    input logic [31:0] push_data,
    input logic pop_valid,
    input logic pop_ready,
    input logic [31:0] pop_data,
    input logic [4:0] irq_mask,
    input logic [7:0] res_thresh,
    input logic [15:0] ovf_count,
    input logic [15:0] unf_count,
    input logic cmd_ovf,
    input logic res_unf,
    input logic [4:0] irq_status,
    input logic irq
);
  localparam logic [11:0] ADDR_CMD = 12'h020;
  localparam logic [11:0] ADDR_RES = 12'h024;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h034;
  localparam logic [11:0] ADDR_IRQ_MASK = 12'h038;
  localparam logic [11:0] ADDR_RES_THRESH = 12'h03C;
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;

  logic live_q;
  logic setup_q;
  logic write_q;
  logic [11:0] addr_q;
  logic [31:0] wdata_q;
  logic [3:0] strb_q;
  logic complete;
  logic cmd_write;
  logic res_read;
  logic ovf_xfer;
  logic unf_xfer;
  logic mask_xfer;
  logic thresh_xfer;
  logic w1c_xfer;

  assign complete = rst_n && setup_q && psel && penable;
  assign cmd_write = write_q && (addr_q == ADDR_CMD);
  assign res_read = !write_q && (addr_q == ADDR_RES);
  assign ovf_xfer = complete && pslverr && cmd_write && (strb_q == 4'hF);
  assign unf_xfer = complete && pslverr && res_read;
  assign mask_xfer = complete && !pslverr && write_q && (addr_q == ADDR_IRQ_MASK) && strb_q[0];
  assign thresh_xfer = complete && !pslverr && write_q && (addr_q == ADDR_RES_THRESH) && strb_q[0];
  assign w1c_xfer = complete && !pslverr && write_q && (addr_q == ADDR_IRQ_STATUS) && strb_q[0];

  always_ff @(posedge clk) begin
    live_q  <= rst_n;
    setup_q <= rst_n && psel && !penable;
    write_q <= pwrite;
    addr_q  <= paddr;
    wdata_q <= pwdata;
    strb_q  <= pstrb;
  end

  a_pready :
  assert property (@(posedge clk) pready);

  a_quiet_outside_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_q && !setup_q |-> prdata == '0 && !pslverr);

  a_write_prdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n) setup_q && write_q |-> prdata == '0);

  a_push_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid == (complete && !pslverr && cmd_write));

  a_push_data :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_data == wdata_q);

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready);

  a_pop_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_ready == (complete && !pslverr && res_read));

  a_pop_has_word :
  assert property (@(posedge clk) disable iff (!rst_n) pop_ready |-> pop_valid);

  a_pop_data :
  assert property (@(posedge clk) disable iff (!rst_n) pop_ready |-> prdata == pop_data);

  a_mask_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_xfer |=> $stable(irq_mask));

  a_thresh_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) !thresh_xfer |=> $stable(res_thresh));

  a_ovf_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ovf_count == (($past(
      ovf_xfer
  ) && $past(
      ovf_count
  ) != COUNT_MAX) ? $past(
      ovf_count
  ) + 1'b1 : $past(
      ovf_count
  )));

  a_unf_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> unf_count == (($past(
      unf_xfer
  ) && $past(
      unf_count
  ) != COUNT_MAX) ? $past(
      unf_count
  ) + 1'b1 : $past(
      unf_count
  )));

  a_cmd_ovf :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> cmd_ovf == (($past(
      cmd_ovf
  ) && !$past(
      w1c_xfer && wdata_q[2]
  )) || $past(
      ovf_xfer
  )));

  a_res_unf :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> res_unf == (($past(
      res_unf
  ) && !$past(
      w1c_xfer && wdata_q[3]
  )) || $past(
      unf_xfer
  )));

  // The requester of the bench keeps the protocol, so these hold in every simulation.
  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  a_prdata_in_read_access :
  assert property (@(posedge clk) disable iff (!rst_n) prdata != '0 |-> psel && penable && !pwrite);

  a_irq_merge :
  assert property (@(posedge clk) disable iff (!rst_n) live_q |-> irq == $past(
      |(irq_status & irq_mask)
  ));
endmodule

bind apb_regs apb_regs_chk u_apb_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .push_valid(cmd_q.push_valid),
    .push_ready(cmd_q.push_ready),
    .push_data(cmd_q.push_data),
    .pop_valid(res_q.pop_valid),
    .pop_ready(res_q.pop_ready),
    .pop_data(res_q.pop_data),
    .irq_mask(irq_mask_q),
    .res_thresh(res_thresh_q),
    .ovf_count(ovf_count_q),
    .unf_count(unf_count_q),
    .cmd_ovf(cmd_ovf_q),
    .res_unf(res_unf_q),
    .irq_status(irq_status),
    .irq(irq)
);
