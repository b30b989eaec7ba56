// apb_regs_props: the formal checker of apb_regs's response and action rules, bound into apb_regs
// for SymbiYosys, one clocked expression each; the twins in simulation are in tb/apb/apb_regs_chk.sv.
// Transfers are tracked from the bus alone: a setup cycle, then an access cycle completes it.
module apb_regs_props (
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
    input logic res_unf
);
  localparam logic [11:0] ADDR_CMD = 12'h020;
  localparam logic [11:0] ADDR_RES = 12'h024;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h034;
  localparam logic [11:0] ADDR_IRQ_MASK = 12'h038;
  localparam logic [11:0] ADDR_RES_THRESH = 12'h03C;
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;
  // The job's bus task assumes a requester that keeps the APB protocol.
`ifdef APB_BUS_KEPT
  localparam bit BUS_KEPT = 1'b1;
`else
  localparam bit BUS_KEPT = 1'b0;
`endif

  // The transfer sampled at its setup edge.
  logic live_q;  // the previous cycle was out of reset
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

  // The previous edge: what completed at it and the registers before it.
  logic ovf_xfer_q;
  logic unf_xfer_q;
  logic mask_xfer_q;
  logic thresh_xfer_q;
  logic ovf_clear_q;
  logic unf_clear_q;
  logic [4:0] irq_mask_q;
  logic [7:0] res_thresh_q;
  logic [15:0] ovf_count_q;
  logic [15:0] unf_count_q;
  logic cmd_ovf_q;
  logic res_unf_q;

  always_ff @(posedge clk) begin
    live_q <= rst_n;
    setup_q <= rst_n && psel && !penable;
    write_q <= pwrite;
    addr_q <= paddr;
    wdata_q <= pwdata;
    strb_q <= pstrb;
    ovf_xfer_q <= ovf_xfer;
    unf_xfer_q <= unf_xfer;
    mask_xfer_q <= mask_xfer;
    thresh_xfer_q <= thresh_xfer;
    ovf_clear_q <= w1c_xfer && wdata_q[2];
    unf_clear_q <= w1c_xfer && wdata_q[3];
    irq_mask_q <= irq_mask;
    res_thresh_q <= res_thresh;
    ovf_count_q <= ovf_count;
    unf_count_q <= unf_count;
    cmd_ovf_q <= cmd_ovf;
    res_unf_q <= res_unf;
  end

  // No wait state, in any cycle.
  a_fv_pready :
  assert property (@(posedge clk) pready);

  // prdata and pslverr are 0 in every cycle that does not follow a setup cycle.
  a_fv_quiet_outside_response :
  assert property (@(posedge clk) !rst_n || !live_q || setup_q || (prdata == '0 && !pslverr));

  // A write's response carries prdata 0.
  a_fv_write_prdata_zero :
  assert property (@(posedge clk) !rst_n || !setup_q || !write_q || (prdata == '0));

  // One push per accepted CMD write, at its completion edge, of the word sampled at setup.
  a_fv_push_exact :
  assert property (@(posedge clk) !rst_n || (push_valid == (complete && !pslverr && cmd_write)));

  a_fv_push_data :
  assert property (@(posedge clk) !rst_n || !push_valid || (push_data == wdata_q));

  a_fv_push_has_room :
  assert property (@(posedge clk) !rst_n || !push_valid || push_ready);

  // One pop per accepted RES read, at its completion edge, of the word the read returns.
  a_fv_pop_exact :
  assert property (@(posedge clk) !rst_n || (pop_ready == (complete && !pslverr && res_read)));

  a_fv_pop_has_word :
  assert property (@(posedge clk) !rst_n || !pop_ready || pop_valid);

  a_fv_pop_data :
  assert property (@(posedge clk) !rst_n || !pop_ready || (prdata == pop_data));

  // A refused transfer changes no register: IRQ_MASK and RES_THRESH change only at an accepted
  // write to them, the counts and sticky flags only with the overflow or underflow they record.
  a_fv_mask_only_by_write :
  assert property (@(posedge clk) !rst_n || !live_q || mask_xfer_q || (irq_mask == irq_mask_q));

  a_fv_thresh_only_by_write :
  assert property (@(posedge clk)
      !rst_n || !live_q || thresh_xfer_q || (res_thresh == res_thresh_q));

  a_fv_ovf_count :
  assert property (@(posedge clk) !rst_n || !live_q || (ovf_count ==
      ((ovf_xfer_q && ovf_count_q != COUNT_MAX) ? ovf_count_q + 1'b1 : ovf_count_q)));

  a_fv_unf_count :
  assert property (@(posedge clk) !rst_n || !live_q || (unf_count ==
      ((unf_xfer_q && unf_count_q != COUNT_MAX) ? unf_count_q + 1'b1 : unf_count_q)));

  // Sticky flags: set by their event, cleared by a W1C naming them, set winning.
  a_fv_cmd_ovf :
  assert property (@(posedge clk)
      !rst_n || !live_q || (cmd_ovf == ((cmd_ovf_q && !ovf_clear_q) || ovf_xfer_q)));

  a_fv_res_unf :
  assert property (@(posedge clk)
      !rst_n || !live_q || (res_unf == ((res_unf_q && !unf_clear_q) || unf_xfer_q)));

  // With a requester that keeps the protocol: pslverr only in an access cycle, and prdata other
  // than 0 only in the access cycle of a read.
  if (BUS_KEPT) begin : g_bus_kept
    a_fv_pslverr_in_access :
    assert property (@(posedge clk) !rst_n || !pslverr || (psel && penable));

    a_fv_prdata_in_read_access :
    assert property (@(posedge clk) !rst_n || (prdata == '0) || (psel && penable && !pwrite));
  end
endmodule

bind apb_regs apb_regs_props u_apb_regs_props (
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
    .res_unf(res_unf_q)
);
