// cmd_rx_props: the formal checker of one report word per rejected command, bound into cmd_rx for
// SymbiYosys, one clocked expression each; the twins in simulation are in tb/chk/cmd_rx_chk.sv.
// A command counts as rejected when its word is an error word; its opcode decides what it owes.
module cmd_rx_props
  import twig_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [CMD_W-1:0] cmd_data,
    input logic active_bank,
    input logic [15:0] strobes,  // every strobe and request level cmd_rx drives into the units
    input logic wr_valid,
    input logic rep_valid,
    input logic rep_ready,
    input logic [CMD_W-1:0] rep_data,
    input logic run_start,
    input logic run_periodic,
    input logic arm,
    input logic run_abort,
    input logic per_abort
);
  logic cmd_take;
  logic rep_take;
  logic [OPC_W-1:0] opcode;
  logic [F_SUB_W-1:0] sub;
  logic always_reports;  // VALIDATE, STATUS, READ, READ_EXT and unknown opcodes answer with one word
  logic unknown;
  logic bank_write;
  logic rep_is_error;

  assign cmd_take = cmd_valid && cmd_ready;
  assign rep_take = rep_valid && rep_ready;
  assign opcode = cmd_data[31:28];
  assign sub = cmd_data[27:24];
  assign unknown = (opcode == OPC_EXT) && (sub > SUB_READ_EXT);
  assign always_reports = unknown || (opcode == OPC_VALIDATE) || (opcode == OPC_STATUS)
      || (opcode == OPC_READ) || ((opcode == OPC_EXT) && (sub == SUB_READ_EXT));
  assign bank_write = (opcode inside {OPC_CLEAR, OPC_SET_WEIGHT, OPC_SET_YALPHA, OPC_WR_NODE,
                                      OPC_WR_BRANCH});
  // An error word, not an extended report (type 1, sub-type 0).
  assign rep_is_error = (rep_data[31:30] == RTYPE_ERROR) && (rep_data[29:28] == RSUB_ERROR);

  // Per command, from its take to the next take: the words it gave and whether it acted.
  logic in_reset_q;
  logic taken_q;
  logic [OPC_W-1:0] opcode_q;
  logic [F_SUB_W-1:0] sub_q;
  logic reports_q;
  logic unknown_q;
  logic active_write_q;  // a write naming the bank that was active when it was taken
  logic [1:0] words_q;
  logic acted_q;

  always_ff @(posedge clk) begin
    in_reset_q <= !rst_n;
    if (!rst_n) begin
      taken_q <= 1'b0;
      reports_q <= 1'b0;
      unknown_q <= 1'b0;
      active_write_q <= 1'b0;
      words_q <= '0;
      acted_q <= 1'b0;
    end else if (cmd_take) begin
      taken_q <= 1'b1;
      opcode_q <= opcode;
      sub_q <= sub;
      reports_q <= always_reports;
      unknown_q <= unknown;
      active_write_q <= bank_write && (cmd_data[BANK_BIT] == active_bank);
      words_q <= '0;
      acted_q <= 1'b0;
    end else begin
      if (rep_take && words_q != 2'd3) begin
        words_q <= words_q + 1'b1;
      end
      if (strobes != '0) begin
        acted_q <= 1'b1;
      end
    end
  end

  // No command gives two words, and no command is taken while a word is still held.
  a_fv_one_word_per_command :
  assert property (@(posedge clk) !rst_n || in_reset_q || !(rep_take && words_q != '0));
  a_fv_no_take_while_word_held :
  assert property (@(posedge clk) !rst_n || !(cmd_take && rep_valid));

  // A command that always answers (or an unknown one) has given its word before the next take.
  a_fv_answer_before_next :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || !(cmd_take && taken_q && reports_q && (words_q == '0)));

  // A rejected command has no other effect, and its error word names its opcode.
  a_fv_rejected_without_effect :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || !(rep_valid && rep_is_error && (acted_q || strobes != '0)));
  a_fv_error_names_opcode :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || !(rep_valid && rep_is_error && (rep_data[23:20] != opcode_q
      || rep_data[19:16] != ((opcode_q == OPC_EXT) ? sub_q : 4'd0))));

  // An unknown opcode is rejected as such; a write naming the active bank is never sent.
  a_fv_unknown_rejected :
  assert property (@(posedge clk)
      !rst_n || in_reset_q || !(rep_valid && unknown_q && !(rep_is_error
      && rep_data[27:24] == ERR_UNKNOWN_OP)));
  a_fv_active_write_not_sent :
  assert property (@(posedge clk) !rst_n || in_reset_q || !(wr_valid && active_write_q));

  // A periodic RUN drives run_start with run_periodic and the arm together; ABORT both aborts.
  a_fv_arm_with_periodic_start :
  assert property (@(posedge clk) !rst_n || (arm == (run_start && run_periodic)));
  a_fv_aborts_together :
  assert property (@(posedge clk) !rst_n || (run_abort == per_abort));
endmodule

bind cmd_rx cmd_rx_props u_cmd_rx_props (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_data(cmd_data),
    .active_bank(bank.active_bank),
    .strobes({
      bank.wr_valid,
      bank.swap_req,
      val.start,
      val.rd_req,
      walk.run_start,
      walk.run_abort,
      walk.fail_clr,
      lin.row_wr,
      lin.commit,
      lin.inj_arm,
      trace.mode_wr,
      irq.mask_wr,
      irq.clr,
      per.period_wr,
      per.arm,
      per.abort
    }),
    .wr_valid(bank.wr_valid),
    .rep_valid(rep.valid),
    .rep_ready(rep.ready),
    .rep_data(rep.data),
    .run_start(walk.run_start),
    .run_periodic(walk.run_periodic),
    .arm(per.arm),
    .run_abort(walk.run_abort),
    .per_abort(per.abort)
);
