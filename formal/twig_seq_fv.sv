// twig_seq_fv: formal environment of the whole block: every port free (any command stream, any
// target, any linear-block tap, any res back-pressure), the first cycle in reset.
module twig_seq_fv (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic [31:0] cmd_data,
    input logic res_ready,
    input logic x_ready,
    input logic y_valid,
    input logic [1:0] y_data,
    input logic lin_valid,
    input logic [1:0] lin_u,
    input logic [3:0] lin_y
);
  logic cmd_ready;
  logic res_valid;
  logic [31:0] res_data;
  logic x_valid;
  logic [1:0] x_data;
  logic y_ready;
  logic lin_rec_valid;
  logic [1:0] lin_rec_u;
  logic lin_rec_checked;
  logic lin_rec_mismatch;
  logic lin_alarm;
  logic busy;
  logic fail;
  logic irq;

  twig_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_data(cmd_data),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_data(res_data),
      .x_valid(x_valid),
      .x_ready(x_ready),
      .x_data(x_data),
      .y_valid(y_valid),
      .y_ready(y_ready),
      .y_data(y_data),
      .lin_valid(lin_valid),
      .lin_u(lin_u),
      .lin_y(lin_y),
      .lin_rec_valid(lin_rec_valid),
      .lin_rec_u(lin_rec_u),
      .lin_rec_checked(lin_rec_checked),
      .lin_rec_mismatch(lin_rec_mismatch),
      .lin_alarm(lin_alarm),
      .busy(busy),
      .fail(fail),
      .irq(irq)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end
endmodule
