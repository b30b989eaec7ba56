// cmd_rx_chk: bound assertions of cmd_rx: the rep stream, every strobe tied to its command, one
// word per command and the right error word for a field out of range or an unknown opcode, the
// commit request held until commit_ack, the swap handshake, cmd_ready, legal FSM states, and since
// 2.0 the periodic arm with its run_start, both aborts together, no RUN during a periodic check,
// extended reports answering READ_EXT and the interrupt events cmd_rx owns.
module cmd_rx_chk
  import twig_seq_pkg::*;
#(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int M = 4,
    parameter int L = 2,
    parameter int K_MAX = 4,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [CMD_W-1:0] cmd_data,
    // one decode per FSM state, so the checker does not depend on the encoding
    input logic [6:0] st_onehot,
    input logic wr_valid,
    input logic wr_bank,
    input logic active_bank,
    input logic swap_req,
    input logic swap_ack,
    input logic val_start,
    input logic val_done,
    input logic rd_req,
    input logic run_start,
    input logic walk_busy,
    input logic abort,
    input logic fail_clr,
    input logic row_wr,
    input logic commit,
    input logic [3:0] commit_k,
    input logic commit_ack,
    input logic inj_arm,
    input logic rep_valid,
    input logic rep_ready,
    input logic [CMD_W-1:0] rep_data,
    input logic run_periodic,
    input logic mode_wr,
    input logic mask_wr,
    input logic irq_clr,
    input logic period_wr,
    input logic [PER_W-1:0] period,
    input logic arm,
    input logic per_abort,
    input logic per_active,
    input logic val_pass,
    input logic [3:0] val_reason,
    input logic bank_err_evt,
    input logic evt_bank_error,
    input logic evt_error_word,
    input logic evt_validate_done
);
  localparam int NODE_LIMIT = NODES;
  localparam int NSYM = 2 ** X_W;
  localparam int NRESP = 2 ** Y_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);

  logic cmd_take;
  logic rep_take;
  logic [12:0] strobes;
  logic commit_rise;
  logic [3:0] opc;
  logic [3:0] sub;

  assign cmd_take = cmd_valid && cmd_ready;
  assign rep_take = rep_valid && rep_ready;
  assign opc = cmd_data[31:28];
  assign sub = cmd_data[27:24];

  // ---------------------------------------------------------------- static checks
  // UNKNOWN_OP and RANGE depend on the word alone (doc/spec.rst, "Command encoding"): the
  // checker's own decode of them.
  function automatic logic [3:0] static_reason(input logic [CMD_W-1:0] word);
    logic [3:0] code;
    logic [2:0] item;
    code = word[31:28];
    item = word[23:21];
    case (code)
      OPC_SET_WEIGHT: if (int'(word[11:8]) >= NSYM || int'(word[7:0]) >= 2 ** W_W) return ERR_RANGE;
      OPC_SET_YALPHA: if ((32'(word[15:0]) >> NRESP) != 0) return ERR_RANGE;
      OPC_WR_NODE:
      if (int'(word[20:16]) >= NODE_LIMIT || int'(word[11:8]) >= NSYM) return ERR_RANGE;
      OPC_WR_BRANCH:
      if (int'(word[20:16]) >= NODE_LIMIT || int'(word[15:12]) >= NRESP || word[9:8] == 2'd3
          || (word[9:8] == KIND_CHILD && int'(word[7:0]) >= NODE_LIMIT)
          || (word[9:8] == KIND_LEAF && int'(word[7:0]) >= 2 ** LABEL_W))
        return ERR_RANGE;
      OPC_SET_BUDGET: if (int'(word[15:0]) >= 2 ** SUM_W) return ERR_RANGE;
      OPC_SET_LIN_ROW:
      if (int'(word[26:24]) >= L || (32'(word[23:0]) >> (M * K_MAX)) != 0) return ERR_RANGE;
      OPC_SET_LIN: if (int'(word[3:0]) > K_MAX) return ERR_RANGE;
      OPC_RUN: if (word[7:0] == '0 || int'(word[7:0]) >= 2 ** RUN_W) return ERR_RANGE;
      OPC_READ:
      if (((item == RD_NODE || item == RD_BRANCH) && int'(word[20:16]) >= NODE_LIMIT)
          || (item == RD_BRANCH && int'(word[15:12]) >= NRESP)
          || (item == RD_WEIGHT && int'(word[11:8]) >= NSYM)
          || ((item == RD_ROW_STAGED || item == RD_ROW_ACTIVE) && int'(word[26:24]) >= L))
        return ERR_RANGE;
      OPC_EXT:
      case (word[27:24])
        SUB_CLEAR_FAIL, SUB_TRACE_MODE: ;
        SUB_LIN_TEST: if (word[7:0] == '0 || (32'(word[7:0]) >> L) != 0) return ERR_RANGE;
        SUB_IRQ_MASK, SUB_IRQ_CLEAR: if ((32'(word[15:0]) >> IRQ_N) != 0) return ERR_RANGE;
        SUB_SET_PERIOD: if (word[23:0] < PERIOD_MIN) return ERR_RANGE;
        SUB_READ_EXT:
        if (word[23:20] > XI_LAST || (word[23:20] == XI_TRACE_ENTRY && int'(word[4:0]) >= NODES))
          return ERR_RANGE;
        default: return ERR_UNKNOWN_OP;
      endcase
      default: ;
    endcase
    return 4'd0;
  endfunction

  // The report kind (with its SCALAR item) a READ item answers with.
  function automatic logic [5:0] read_kind(input logic [2:0] item);
    case (item)
      RD_LIN_K:  return {RK_SCALAR, SC_LIN_K};
      RD_BUDGET: return {RK_SCALAR, SC_BUDGET};
      default:   return {item, 3'd0};
    endcase
  endfunction

  // ---------------------------------------------------------------- last command taken
  logic [CMD_W-1:0] last_cmd;
  logic [3:0] last_static;
  logic err_owed;  // the last command failed a static check: its error word is still to come
  logic [1:0] words_since_take;
  logic val_running;
  logic [2:0] since_done;
  logic done_seen;
  logic error_evt_seen;  // an ERROR event since the last command was taken

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_cmd <= '0;
      last_static <= '0;
      err_owed <= 1'b0;
      words_since_take <= '0;
      val_running <= 1'b0;
      since_done <= '0;
      done_seen <= 1'b0;
      error_evt_seen <= 1'b0;
    end else begin
      if (cmd_take) error_evt_seen <= 1'b0;
      else if (evt_error_word) error_evt_seen <= 1'b1;
      if (cmd_take) begin
        last_cmd <= cmd_data;
        last_static <= static_reason(cmd_data);
        err_owed <= (static_reason(cmd_data) != 4'd0);
        words_since_take <= '0;
      end else if (rep_take) begin
        err_owed <= 1'b0;
        if (words_since_take != 2'd3) words_since_take <= words_since_take + 2'd1;
      end
      if (val_start) val_running <= 1'b1;
      else if (val_done) val_running <= 1'b0;
      if (val_done) begin
        done_seen  <= 1'b1;
        since_done <= '0;
      end else if (rep_valid) begin
        done_seen <= 1'b0;
      end else if (done_seen && since_done != 3'd7) begin
        since_done <= since_done + 3'd1;
      end
    end
  end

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
  assign strobes = {
    wr_valid,
    val_start,
    rd_req,
    run_start,
    abort,
    fail_clr,
    row_wr,
    inj_arm,
    commit_rise,
    mode_wr,
    mask_wr,
    irq_clr,
    period_wr
  };

  logic commit_q;
  always_ff @(posedge clk) begin
    if (!rst_n) commit_q <= 1'b0;
    else commit_q <= commit;
  end
  assign commit_rise = commit && !commit_q;

  a_reset_values :
  assert property (@(posedge clk)
      !rst_n |=> cmd_ready && !swap_req && !commit && !rep_valid && (strobes == '0));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_valid, cmd_ready, strobes, commit, swap_req, rep_valid}
  ));

  a_cmd_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> !$isunknown(cmd_data));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(st_onehot));

  // ---------------------------------------------------------------- strobes
  // Each strobe is the registered effect of the command taken in the cycle before, of the
  // opcode that has it, at most one per command, and none for a command that fails a static
  // check.
  a_strobe_needs_take :
  assert property (@(posedge clk) disable iff (!rst_n) (strobes != '0) |-> $past(cmd_take));

  a_one_strobe_per_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(strobes));

  a_static_reject_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take && (static_reason(
      cmd_data
  ) != 4'd0) |=> (strobes == '0));

  a_write_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> $past(
      opc
  ) inside {OPC_CLEAR, OPC_SET_WEIGHT, OPC_SET_YALPHA, OPC_WR_NODE, OPC_WR_BRANCH});

  a_row_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) row_wr |-> $past(opc) == OPC_SET_LIN_ROW);

  a_run_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> $past(opc) == OPC_RUN);

  a_abort_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> $past(opc) == OPC_ABORT);

  a_start_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) val_start |-> $past(opc) == OPC_VALIDATE);

  a_rd_req_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> $past(opc) == OPC_READ);

  a_fail_clr_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) fail_clr |-> ($past(
      opc
  ) == OPC_EXT) && ($past(
      sub
  ) == SUB_CLEAR_FAIL));

  a_inj_arm_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) inj_arm |-> ($past(
      opc
  ) == OPC_EXT) && ($past(
      sub
  ) == SUB_LIN_TEST));

  a_commit_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) commit_rise |-> $past(opc) == OPC_SET_LIN);

  // Commands whose only checks are static always act once they pass them.
  a_set_lin_commits :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && (opc == OPC_SET_LIN) && (static_reason(
      cmd_data
  ) == 4'd0) |=> commit_rise);

  a_row_strobed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && (opc == OPC_SET_LIN_ROW) && (static_reason(
      cmd_data
  ) == 4'd0) |=> row_wr);

  a_validate_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && (opc == OPC_VALIDATE) |=> val_start);

  a_clear_fail_strobed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && (opc == OPC_EXT) && (sub == SUB_CLEAR_FAIL) |=> fail_clr);

  a_read_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && (opc == OPC_READ) && (static_reason(
      cmd_data
  ) == 4'd0) && (cmd_data[23:21] inside {RD_NODE, RD_BRANCH, RD_WEIGHT, RD_YALPHA}) |=> rd_req);

  a_val_start_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) val_start |=> !val_start);

  a_run_start_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> !walk_busy);

  // The validator serves READ only while idle.
  a_rd_req_validator_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req |-> !val_running && !val_start);

  // cmd_rx never sends a write that tree_bank would have to refuse.
  a_write_names_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (wr_bank != active_bank));

  // ---------------------------------------------------------------- result words
  // Every word answers the last command taken: at most one word per command, taken before the
  // next command is, and of the type and kind that command answers with.
  a_word_holds_commands :
  assert property (@(posedge clk) disable iff (!rst_n) rep_valid |-> !cmd_ready);

  a_one_word_per_command :
  assert property (@(posedge clk) disable iff (!rst_n) rep_take |-> (words_since_take == '0));

  a_static_error_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_owed && rep_valid |-> rep_data == make_error(
      last_static, last_cmd[31:28], (last_cmd[31:28] == OPC_EXT) ? last_cmd[27:24] : 4'd0
  ));

  a_static_error_holds :
  assert property (@(posedge clk) disable iff (!rst_n) err_owed |-> !cmd_ready);

  a_error_word_names_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid && (rep_data[31:30] == RTYPE_ERROR) && (rep_data[29:28] == RSUB_ERROR) |->
      rep_data == make_error(
      rep_data[27:24], last_cmd[31:28], (last_cmd[31:28] == OPC_EXT) ? last_cmd[27:24] : 4'd0
  ) && (rep_data[27:24] != 4'd0) && (rep_data[27:24] <= ERR_PERIODIC));

  // An extended report answers a READ_EXT and names its item; type 1 sub-types 2 and 3 are never
  // sent.
  a_ext_report_answers_read_ext :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid && (rep_data[31:30] == RTYPE_ERROR) && (rep_data[29:28] != RSUB_ERROR) |->
      (rep_data[29:28] == RSUB_EXT_REPORT) && (last_cmd[31:28] == OPC_EXT) &&
      (last_cmd[27:24] == SUB_READ_EXT) && (rep_data[27:24] == last_cmd[23:20]));

  a_status_word_answers_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid && (rep_data[31:30] == RTYPE_STATUS) |-> last_cmd[31:28] == OPC_STATUS);

  a_validate_word_answers_validate :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid && (rep_data[31:30] == RTYPE_REPORT) && (rep_data[29:27] == RK_VALIDATE)
      |-> last_cmd[31:28] == OPC_VALIDATE);

  logic [5:0] last_read_kind;
  assign last_read_kind = read_kind(last_cmd[23:21]);

  a_read_word_answers_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid && (rep_data[31:30] == RTYPE_REPORT) && (rep_data[29:27] != RK_VALIDATE) |->
      (last_cmd[31:28] == OPC_READ) && (rep_data[29:27] == last_read_kind[5:3]) &&
      ((rep_data[29:27] != RK_SCALAR) || (rep_data[26:24] == last_read_kind[2:0])));

  a_no_verdict_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      rep_valid |-> rep_data[31:30] != RTYPE_VERDICT);

  // The VALIDATE report is offered within four cycles of the validator's answer.
  a_validate_report_follows :
  assert property (@(posedge clk) disable iff (!rst_n) done_seen |-> since_done < 3'd4);

  // ---------------------------------------------------------------- cmd_ready
  logic in_run_prev;
  logic ready_prev;
  logic completed_prev;

  always_ff @(posedge clk) begin
    in_run_prev <= rst_n;
    ready_prev <= cmd_ready;
    completed_prev <= rep_take || (swap_req && swap_ack) || (commit && commit_ack);
  end

  // cmd_ready comes back only when its command completes; a reset in the middle of a command
  // also reopens it, as cmd_ready resets high.
  a_ready_rises_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_run_prev && !ready_prev && cmd_ready |-> completed_prev);

  // Commands that produce a word, wait for the validator, the swap or the commit stall.
  a_stalling_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take && ((static_reason(
      cmd_data
  ) != 4'd0) || (opc inside {OPC_SET_LIN, OPC_VALIDATE, OPC_SWAP, OPC_STATUS, OPC_READ}) ||
      ((opc == OPC_EXT) && (sub == SUB_READ_EXT))) |=> !cmd_ready);

  // ---------------------------------------------------------------- release 2.0 commands
  a_mode_wr_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) mode_wr |-> ($past(
      opc
  ) == OPC_EXT) && ($past(
      sub
  ) == SUB_TRACE_MODE));

  a_mask_wr_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) mask_wr |-> ($past(
      opc
  ) == OPC_EXT) && ($past(
      sub
  ) == SUB_IRQ_MASK));

  a_irq_clr_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) irq_clr |-> ($past(
      opc
  ) == OPC_EXT) && ($past(
      sub
  ) == SUB_IRQ_CLEAR));

  a_period_wr_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) period_wr |-> ($past(
      opc
  ) == OPC_EXT) && ($past(
      sub
  ) == SUB_SET_PERIOD) && (period >= PERIOD_MIN));

  // Commands whose only checks are static always act once they pass them.
  a_ext_writes_strobed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && (opc == OPC_EXT) && (static_reason(
      cmd_data
  ) == 4'd0) && (sub inside {SUB_TRACE_MODE, SUB_IRQ_MASK, SUB_IRQ_CLEAR, SUB_SET_PERIOD}) |=>
      (mode_wr || mask_wr || irq_clr || period_wr));

  // A periodic RUN drives run_start with run_periodic and the arm together; ABORT drives both
  // aborts together; no RUN starts, and no arm is sent, while a periodic check is active.
  a_arm_with_run_start :
  assert property (@(posedge clk) disable iff (!rst_n) arm == (run_start && run_periodic));

  a_aborts_together :
  assert property (@(posedge clk) disable iff (!rst_n) abort == per_abort);

  a_no_run_during_check :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |-> !per_active);

  // The interrupt events: VALIDATE_DONE with done, BANK_ERROR at the edge the BE bit is set, and
  // ERROR only for a command that gives an error word, once.
  a_validate_done_event :
  assert property (@(posedge clk) disable iff (!rst_n) evt_validate_done == val_done);

  a_bank_error_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_bank_error == (bank_err_evt || (val_done && !val_pass &&
                                          (val_reason inside {VF_PARITY, VF_TABLE_PARITY}))));

  a_error_event_once :
  assert property (@(posedge clk) disable iff (!rst_n) evt_error_word |-> !error_evt_seen);

  // ---------------------------------------------------------------- commit
  a_commit_k_legal :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> (int'(commit_k) <= K_MAX));

  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n) commit && !commit_ack |=> commit && $stable(
      commit_k
  ));

  a_commit_falls_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n) commit && commit_ack |=> !commit);

  a_commit_stalls :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> !cmd_ready);

  a_ready_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit && commit_ack |=> cmd_ready);

  // ---------------------------------------------------------------- swap
  a_swap_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req && !swap_ack |=> swap_req);

  a_swap_req_falls_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req && swap_ack |=> !swap_req);

  a_no_command_during_swap :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req |-> !cmd_ready);

  a_ready_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) swap_req && swap_ack |=> cmd_ready);

  // ---------------------------------------------------------------- coverage
  c_back_to_back_writes :
  cover property (@(posedge clk) disable iff (!rst_n) wr_valid ##1 wr_valid);

  c_error_word :
  cover property (@(posedge clk) disable iff (!rst_n) rep_take && rep_data[31:30] == RTYPE_ERROR);

  c_swap_waits :
  cover property (@(posedge clk) disable iff (!rst_n) swap_req && !swap_ack);

  c_commit_waits :
  cover property (@(posedge clk) disable iff (!rst_n) commit && !commit_ack);

  c_commit_at_once :
  cover property (@(posedge clk) disable iff (!rst_n) commit_rise && commit_ack);

  c_read_bank_item :
  cover property (@(posedge clk) disable iff (!rst_n) rd_req);

  c_read_scalar :
  cover property (@(posedge clk) disable iff (!rst_n)
      rep_take && rep_data[31:30] == RTYPE_REPORT && rep_data[29:27] == RK_SCALAR);

  c_unknown_sub :
  cover property (@(posedge clk) disable iff (!rst_n)
      rep_take && rep_data[31:30] == RTYPE_ERROR && rep_data[27:24] == ERR_UNKNOWN_OP);

  c_rep_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) rep_valid && !rep_ready);
endmodule

bind cmd_rx cmd_rx_chk #(
    .X_W(X_W),
    .Y_W(Y_W),
    .NODES(NODES),
    .W_W(W_W),
    .M(M),
    .L(L),
    .K_MAX(K_MAX),
    .LABEL_W(LABEL_W),
    .RUN_W(RUN_W)
) u_cmd_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_data(cmd_data),
    .st_onehot({
      state_q == S_IDLE,
      state_q == S_REPORT,
      state_q == S_VALIDATE,
      state_q == S_SWAP,
      state_q == S_STATUS,
      state_q == S_READ,
      state_q == S_COMMIT
    }),
    .wr_valid(bank.wr_valid),
    .wr_bank(bank.wr_bank),
    .active_bank(bank.active_bank),
    .swap_req(bank.swap_req),
    .swap_ack(bank.swap_ack),
    .val_start(val.start),
    .val_done(val.done),
    .rd_req(val.rd_req),
    .run_start(walk.run_start),
    .walk_busy(walk.busy),
    .abort(walk.run_abort),
    .fail_clr(walk.fail_clr),
    .row_wr(lin.row_wr),
    .commit(lin.commit),
    .commit_k(lin.commit_k),
    .commit_ack(lin.commit_ack),
    .inj_arm(lin.inj_arm),
    .rep_valid(rep.valid),
    .rep_ready(rep.ready),
    .rep_data(rep.data),
    .run_periodic(walk.run_periodic),
    .mode_wr(trace.mode_wr),
    .mask_wr(irq.mask_wr),
    .irq_clr(irq.clr),
    .period_wr(per.period_wr),
    .period(per.period),
    .arm(per.arm),
    .per_abort(per.abort),
    .per_active(per.active),
    .val_pass(val.pass),
    .val_reason(val.reason),
    .bank_err_evt(walk.bank_err_evt),
    .evt_bank_error(evt.bank_error),
    .evt_error_word(evt.error_word),
    .evt_validate_done(evt.validate_done)
);
