// apb_regs_fv: formal environment of apb_regs: free bus and core inputs, the first cycle in
// reset, the two FIFOs of the top level around it, their core sides free. With APB_BUS_KEPT the
// requester keeps the APB protocol (an access cycle after every setup cycle and only then, the
// transfer's signals held); without it the bus inputs are free in every cycle.
module apb_regs_fv #(
    parameter int CMD_DEPTH = 2,
    parameter int RES_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic core_busy,
    input logic core_fail,
    input logic core_lin_alarm,
    input logic core_irq,
    input logic cmd_take,  // the core's cmd_ready
    input logic res_offer,  // the core's res_valid
    input logic [31:0] res_word
);
  fifo_if #(
      .WIDTH(32),
      .DEPTH(CMD_DEPTH)
  ) cmd_q ();

  fifo_if #(
      .WIDTH(32),
      .DEPTH(RES_DEPTH)
  ) res_q ();

  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  apb_regs #(
      .CMD_DEPTH(CMD_DEPTH),
      .RES_DEPTH(RES_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .cmd_q(cmd_q.producer),
      .res_q(res_q.consumer),
      .core_busy(core_busy),
      .core_fail(core_fail),
      .core_lin_alarm(core_lin_alarm),
      .core_irq(core_irq),
      .irq(irq)
  );

  sync_fifo #(
      .WIDTH(32),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .q(cmd_q.fifo)
  );

  sync_fifo #(
      .WIDTH(32),
      .DEPTH(RES_DEPTH)
  ) u_res_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .q(res_q.fifo)
  );

  assign cmd_q.pop_ready  = cmd_take;
  assign res_q.push_valid = res_offer;
  assign res_q.push_data  = res_word;

  logic started = 1'b0;  // formal start: the first cycle is in reset
  logic setup_q;
  logic write_q;
  logic [11:0] addr_q;
  logic [31:0] wdata_q;
  logic [3:0] strb_q;
  logic [2:0] prot_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    setup_q <= rst_n && psel && !penable;
    write_q <= pwrite;
    addr_q  <= paddr;
    wdata_q <= pwdata;
    strb_q  <= pstrb;
    prot_q  <= pprot;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
`ifdef APB_BUS_KEPT
    if (rst_n && setup_q) begin
      assume (psel && penable && pwrite == write_q && paddr == addr_q && pwdata == wdata_q
              && pstrb == strb_q && pprot == prot_q);
    end
    if (!setup_q) begin
      assume (!penable);
    end
`endif
  end
endmodule
