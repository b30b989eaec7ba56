// tb_twig_seq_if: the top-level pins of twig_seq plus probes of the three word streams into
// res_tx, shared by the bench's drivers and monitors through a virtual interface. Sized for the
// widest parameters; the bench top connects the design's bits and ties the rest to 0.
interface tb_twig_seq_if
  import tb_common_pkg::*;
(
    input logic clk
);
  logic rst_n;
  logic cmd_valid;
  logic cmd_ready;
  logic [31:0] cmd_data;
  logic res_valid;
  logic res_ready;
  logic [31:0] res_data;
  logic x_valid;
  logic x_ready;
  logic [X_W_MAX-1:0] x_data;
  logic y_valid;
  logic y_ready;
  logic [Y_W_MAX-1:0] y_data;
  logic lin_valid;
  logic [L_MAX-1:0] lin_u;
  logic [M_MAX-1:0] lin_y;
  logic lin_rec_valid;
  logic [L_MAX-1:0] lin_rec_u;
  logic lin_rec_checked;
  logic lin_rec_mismatch;
  logic lin_alarm;
  logic busy;
  logic fail;
  logic irq;
  // Probes of the three word streams into res_tx (for the round-robin order, the
  // verdict-to-next-x gap and lin_chk's single pending report); every other check uses the pins.
  logic cmd_word_valid;
  logic cmd_word_ready;
  logic [31:0] cmd_word_data;
  logic walk_valid;
  logic walk_ready;
  logic [31:0] walk_data;
  logic lin_word_valid;
  logic lin_word_ready;
  logic [31:0] lin_word_data;
endinterface
