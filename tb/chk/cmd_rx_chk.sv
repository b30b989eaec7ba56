// cmd_rx_chk: bound assertions of cmd_rx: the rep stream, the strobes, one report word per
// reporting command, the swap handshake, cmd_ready in every state and legal FSM states.
module cmd_rx_chk
  import twig_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [CMD_W-1:0] cmd_data,
    // FSM state, one decode per state so the checker does not depend on the encoding
    input logic st_idle,
    input logic st_report,
    input logic st_validate,
    input logic st_swap,
    input logic st_status,
    input logic wr_valid,
    input logic wr_bank,
    input logic active_bank,
    input logic swap_req,
    input logic swap_ack,
    input logic val_start,
    input logic val_done,
    input logic run_start,
    input logic walk_busy,
    input logic abort,
    input logic row_wr,
    input logic commit,
    input logic rep_valid,
    input logic rep_ready,
    input logic [CMD_W-1:0] rep_data
);
  logic cmd_take;
  logic rep_take;
  logic [5:0] strobes;

  assign cmd_take = cmd_valid && cmd_ready;
  assign rep_take = rep_valid && rep_ready;
  assign strobes  = {wr_valid, val_start, run_start, abort, row_wr, commit};

  stream_chk #(
      .W(CMD_W)
  ) u_rep_stream (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rep_valid),
      .ready(rep_ready),
      .data(rep_data),
      .drop_ok(1'b0)
  );

  // ---------------------------------------------------------------- reset and known values
  a_reset_values :
  assert property (@(posedge clk)
      !rst_n |=> cmd_ready && st_idle && !swap_req && !rep_valid && (strobes == '0));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_valid, cmd_ready, strobes, swap_req, rep_valid}
  ));

  a_cmd_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> !$isunknown(cmd_data));

  // ---------------------------------------------------------------- FSM and level outputs
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      {st_idle, st_report, st_validate, st_swap, st_status}
  ));

  // Words are taken only in the idle state; every other state is a command in progress.
  a_ready_is_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready == st_idle);

  a_rep_valid_is_report :
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid == st_report);

  a_swap_req_is_swap :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req == st_swap);

  // ---------------------------------------------------------------- strobes
  // Each strobe is the registered effect of one command taken in the cycle before, at most one
  // strobe per command, and none for a rejected command (which goes straight to the report
  // state with its error word).
  a_strobe_needs_take :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (strobes != '0) |-> $past(
      cmd_take
  ));

  a_one_strobe_per_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(strobes));

  a_rejected_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      cmd_take
  ) && st_report |-> (strobes == '0));

  // A second VALIDATE or RUN cannot follow in the next cycle: VALIDATE stalls, a RUN right
  // behind a RUN is BUSY.
  a_val_start_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) val_start |=> !val_start);

  a_run_start_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |=> !run_start);

  a_run_start_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> !walk_busy);

  a_val_start_enters_validate :
  assert property (@(posedge clk) disable iff (!rst_n) val_start |-> st_validate);

  // cmd_rx never sends a write that tree_bank would have to refuse.
  a_write_names_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (wr_bank != active_bank));

  // ---------------------------------------------------------------- report words
  // An error word names the opcode of the command taken in the cycle before.
  a_error_word :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      cmd_take
  ) && st_report |-> (rep_data[31:30] == RTYPE_ERROR) && (rep_data[23:20] == $past(
      cmd_data[31:28]
  )));

  a_validate_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && st_validate && val_done |=> rep_valid && (rep_data[31:30] == RTYPE_VALIDATE));

  a_validate_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && st_validate && !val_done |=> st_validate);

  a_status_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && st_status |=> rep_valid && (rep_data[31:30] == RTYPE_STATUS));

  // Exactly one word per reporting command: the report state ends with its one transfer and
  // the next command is taken only after it.
  a_one_word :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rep_take |=> st_idle);

  // The cycle before: was it out of reset, was cmd_ready low, did a command complete in it.
  logic in_run_prev;
  logic ready_prev;
  logic completed_prev;

  always_ff @(posedge clk) begin
    in_run_prev <= rst_n;
    ready_prev <= cmd_ready;
    completed_prev <= rep_take || (swap_req && swap_ack);
  end

  // cmd_ready comes back only when its command completes; a reset in the middle of a command
  // also reopens it, as cmd_ready resets high.
  a_ready_rises_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && in_run_prev && !ready_prev && cmd_ready |-> completed_prev);

  // ---------------------------------------------------------------- swap
  a_swap_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req && !swap_ack |=> swap_req);

  a_swap_req_falls_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && swap_req && swap_ack |=> !swap_req);

  a_no_command_during_swap :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |-> !cmd_ready);

  // ---------------------------------------------------------------- coverage
  c_back_to_back_writes :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid ##1 wr_valid);

  c_error_word :
  cover property (@(posedge clk) disable iff (!rst_n) rep_take && rep_data[30]);

  c_swap_waits :
  cover property (@(posedge clk) disable iff (!rst_n) swap_req && !swap_ack);

  c_rep_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rep_valid && !rep_ready);
endmodule

bind cmd_rx cmd_rx_chk u_cmd_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_data(cmd_data),
    .st_idle(state_q == S_IDLE),
    .st_report(state_q == S_REPORT),
    .st_validate(state_q == S_VALIDATE),
    .st_swap(state_q == S_SWAP),
    .st_status(state_q == S_STATUS),
    .wr_valid(bank.wr_valid),
    .wr_bank(bank.wr_bank),
    .active_bank(bank.active_bank),
    .swap_req(bank.swap_req),
    .swap_ack(bank.swap_ack),
    .val_start(val.start),
    .val_done(val.done),
    .run_start(walk.run_start),
    .walk_busy(walk.busy),
    .abort(walk.run_abort),
    .row_wr(lin.row_wr),
    .commit(lin.commit),
    .rep_valid(rep.valid),
    .rep_ready(rep.ready),
    .rep_data(rep.data)
);
