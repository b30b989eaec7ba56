// tb_apb_if: the APB4 bus between the bench's requester and twig_seq_apb (AMBA APB protocol
// specification, issue of APB4). The requester drives after a rising edge; everyone samples at it.
interface tb_apb_if (
    input logic clk
);
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  modport requester(
      input clk,
      input rst_n,
      output psel,
      output penable,
      output pwrite,
      output paddr,
      output pwdata,
      output pstrb,
      output pprot,
      input pready,
      input prdata,
      input pslverr
  );
  modport monitor(
      input clk,
      input rst_n,
      input psel,
      input penable,
      input pwrite,
      input paddr,
      input pwdata,
      input pstrb,
      input pprot,
      input pready,
      input prdata,
      input pslverr
  );
endinterface
