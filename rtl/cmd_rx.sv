// cmd_rx: command parser and table writer of twig-seq. Takes one command word per cycle, range-
// and state-checks it, and either performs it through registered one-cycle strobes to the units
// or rejects it with exactly one error word. Reports (error, VALIDATE, STATUS, READ, READ_EXT) go
// out on rep.
module cmd_rx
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
    output logic cmd_ready,
    input logic [CMD_W-1:0] cmd_data,
    ctl_bank_if.ctl bank,
    ctl_val_if.ctl val,
    ctl_walk_if.ctl walk,
    ctl_lin_if.ctl lin,
    ctl_per_if.ctl per,
    ctl_trace_if.ctl trace,
    ctl_irq_if.ctl irq,
    irq_evt_if.cmd evt,
    word_stream_if.src rep
);

  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam int NRESP = 2 ** Y_W;
  localparam int MASK_BITS = M * K_MAX;

  // Fields are sized for the widest supported parameters. A limit of the form 2^P becomes a
  // mask of the field bits at or above P: any of them set is out of range.
  localparam logic [F_SYM_W-1:0] SYM_BAD_BITS = ~F_SYM_W'((1 << X_W) - 1);
  localparam logic [F_WEIGHT_W-1:0] WEIGHT_BAD_BITS = ~F_WEIGHT_W'((1 << W_W) - 1);
  localparam logic [F_YALPHA_W-1:0] YALPHA_BAD_BITS = ~F_YALPHA_W'((1 << NRESP) - 1);
  localparam logic [F_RESP_W-1:0] RESP_BAD_BITS = ~F_RESP_W'((1 << Y_W) - 1);
  localparam logic [F_VALUE_W-1:0] LABEL_BAD_BITS = ~F_VALUE_W'((1 << LABEL_W) - 1);
  localparam logic [F_BUDGET_W-1:0] BUDGET_BAD_BITS = ~F_BUDGET_W'((1 << SUM_W) - 1);
  localparam logic [F_MASK_W-1:0] MASK_BAD_BITS = ~F_MASK_W'((1 << MASK_BITS) - 1);
  localparam logic [F_COUNT_W-1:0] COUNT_BAD_BITS = ~F_COUNT_W'((1 << RUN_W) - 1);
  localparam logic [F_INJ_W-1:0] INJ_BAD_BITS = ~F_INJ_W'((1 << L) - 1);
  localparam logic [F_IRQ_W-1:0] IRQ_BAD_BITS = ~F_IRQ_W'((1 << IRQ_N) - 1);
  // Limits that are not powers of two; one spare bit where the limit itself needs it.
  localparam logic [F_NODE_W:0] NODE_LIMIT = (F_NODE_W + 1)'(NODES);
  localparam logic [F_VALUE_W-1:0] CHILD_LIMIT = F_VALUE_W'(NODES);
  localparam logic [F_ROW_W:0] ROW_LIMIT = (F_ROW_W + 1)'(L);
  localparam logic [F_K_W-1:0] K_LIMIT = F_K_W'(K_MAX);
  localparam logic [F_TINDEX_W:0] TINDEX_LIMIT = (F_TINDEX_W + 1)'(NODES);

  localparam logic [3:0] ERR_NONE = 4'd0;
  localparam logic [F_KIND_W-1:0] KIND_RESERVED = 2'd3;

  // S_IDLE is the only state that takes command words; every other state is a command in
  // progress that holds cmd_ready low until it completes.
  typedef enum logic [2:0] {
    S_IDLE,      // taking command words
    S_REPORT,    // an error or report word waits on rep for res_tx
    S_VALIDATE,  // validator running, waiting for done
    S_SWAP,      // swap_req raised, waiting for swap_ack
    S_STATUS,    // one cycle for the strobes of earlier commands to land before the snapshot
    S_READ,      // as S_STATUS for READ and READ_EXT; a bank item waits for the validator
    S_COMMIT     // commit raised, waiting for commit_ack
  } state_t;

  state_t state_q;
  state_t state_d;

  // ---------------------------------------------------------------- command fields
  logic [OPC_W-1:0] opcode;
  logic cmd_bank;
  logic [F_SYM_W-1:0] f_sym;
  logic [F_WEIGHT_W-1:0] f_weight;
  logic [F_YALPHA_W-1:0] f_yalpha;
  logic [F_NODE_W-1:0] f_node;
  logic f_sync;
  logic [F_RESP_W-1:0] f_resp;
  logic [F_KIND_W-1:0] f_kind;
  logic [F_VALUE_W-1:0] f_value;
  logic [F_BUDGET_W-1:0] f_budget;
  logic [F_ROW_W-1:0] f_row;
  logic [F_MASK_W-1:0] f_mask;
  logic [F_K_W-1:0] f_k;
  logic [F_COUNT_W-1:0] f_count;
  logic f_quiet;
  logic f_periodic;
  logic f_stop;
  logic f_active;
  logic [F_ITEM_W-1:0] f_item;
  logic [F_SUB_W-1:0] f_sub;
  logic [F_INJ_W-1:0] f_inj;
  logic [F_MODE_W-1:0] f_mode;
  logic [F_IRQ_W-1:0] f_irq;
  logic [F_PERIOD_W-1:0] f_period;
  logic [F_XITEM_W-1:0] f_xitem;
  logic [F_TINDEX_W-1:0] f_tindex;

  assign opcode = cmd_data[OPC_LSB+:OPC_W];
  assign cmd_bank = cmd_data[BANK_BIT];
  assign f_sym = cmd_data[F_SYM_LSB+:F_SYM_W];
  assign f_weight = cmd_data[F_WEIGHT_LSB+:F_WEIGHT_W];
  assign f_yalpha = cmd_data[F_YALPHA_LSB+:F_YALPHA_W];
  assign f_node = cmd_data[F_NODE_LSB+:F_NODE_W];
  assign f_sync = cmd_data[F_SYNC_BIT];
  assign f_resp = cmd_data[F_RESP_LSB+:F_RESP_W];
  assign f_kind = cmd_data[F_KIND_LSB+:F_KIND_W];
  assign f_value = cmd_data[F_VALUE_LSB+:F_VALUE_W];
  assign f_budget = cmd_data[F_BUDGET_LSB+:F_BUDGET_W];
  assign f_row = cmd_data[F_ROW_LSB+:F_ROW_W];
  assign f_mask = cmd_data[F_MASK_LSB+:F_MASK_W];
  assign f_k = cmd_data[F_K_LSB+:F_K_W];
  assign f_count = cmd_data[F_COUNT_LSB+:F_COUNT_W];
  assign f_quiet = cmd_data[F_QUIET_BIT];
  assign f_periodic = cmd_data[F_PERIODIC_BIT];
  assign f_stop = cmd_data[F_STOP_BIT];
  assign f_active = cmd_data[F_ACTIVE_BIT];
  assign f_item = cmd_data[F_ITEM_LSB+:F_ITEM_W];
  assign f_sub = cmd_data[F_SUB_LSB+:F_SUB_W];
  assign f_inj = cmd_data[F_INJ_LSB+:F_INJ_W];
  assign f_mode = cmd_data[F_MODE_LSB+:F_MODE_W];
  assign f_irq = cmd_data[F_IRQ_LSB+:F_IRQ_W];
  assign f_period = cmd_data[F_PERIOD_LSB+:F_PERIOD_W];
  assign f_xitem = cmd_data[F_XITEM_LSB+:F_XITEM_W];
  assign f_tindex = cmd_data[F_TINDEX_LSB+:F_TINDEX_W];

  // ---------------------------------------------------------------- registers
  logic cmd_ready_q;
  logic wr_valid_q;
  logic [2:0] wr_op_q;
  logic wr_bank_q;
  logic [NODE_W-1:0] wr_node_q;
  logic [X_W-1:0] wr_sym_q;
  logic wr_sync_q;
  logic [Y_W-1:0] wr_resp_q;
  logic [1:0] wr_kind_q;
  logic [VAL_W-1:0] wr_value_q;
  logic [W_W-1:0] wr_weight_q;
  logic [NRESP-1:0] wr_yalpha_q;
  logic swap_req_q;
  logic val_start_q;
  logic val_active_q;
  logic run_start_q;
  logic [RUN_W-1:0] run_count_q;
  logic run_quiet_q;
  logic run_periodic_q;
  logic run_stop_q;
  logic arm_q;
  logic abort_q;
  logic run_sent_q;
  logic [SUM_W-1:0] budget_q;
  logic row_wr_q;
  logic [2:0] row_idx_q;
  logic [MASK_BITS-1:0] row_mask_q;
  logic commit_q;
  logic [3:0] commit_k_q;
  logic fail_clr_q;
  logic inj_arm_q;
  logic [L-1:0] inj_bits_q;
  logic mode_wr_q;
  logic [F_MODE_W-1:0] mode_q;
  logic mask_wr_q;
  logic irq_clr_q;
  logic [IRQ_N-1:0] irq_bits_q;
  logic period_wr_q;
  logic [PER_W-1:0] period_q;
  logic bank_error_q;
  logic rd_req_q;
  logic rd_of_bank_q;
  logic [F_ITEM_W-1:0] rd_item_q;
  logic rd_bank_q;
  logic [NODE_W-1:0] rd_node_q;
  logic [Y_W-1:0] rd_resp_q;
  logic [X_W-1:0] rd_sym_q;
  logic [2:0] rd_row_q;
  logic rd_ext_q;
  logic [F_XITEM_W-1:0] rd_xitem_q;
  logic [F_TINDEX_W-1:0] rd_tindex_q;
  logic rep_valid_q;
  logic [CMD_W-1:0] rep_data_q;

  // ---------------------------------------------------------------- checks
  logic cmd_take;
  logic opcode_known;
  logic is_bank_write;
  logic is_clear_fail;
  logic is_lin_test;
  logic is_trace_mode;
  logic is_irq_mask;
  logic is_irq_clear;
  logic is_set_period;
  logic is_read_ext;
  logic range_bad;
  logic read_of_bank;
  logic node_bad;
  logic shadow_validated;
  logic run_busy;
  logic periodic_busy;
  logic [3:0] reject_reason;
  logic accept;

  assign cmd_take = cmd_valid && cmd_ready_q;

  assign node_bad = {1'b0, f_node} >= NODE_LIMIT;

  // The READ items answered from the bank go through the validator's read port.
  assign read_of_bank = f_item inside {RD_NODE, RD_BRANCH, RD_WEIGHT, RD_YALPHA};

  always_comb begin
    opcode_known = 1'b1;
    is_bank_write = 1'b0;
    is_clear_fail = 1'b0;
    is_lin_test = 1'b0;
    is_trace_mode = 1'b0;
    is_irq_mask = 1'b0;
    is_irq_clear = 1'b0;
    is_set_period = 1'b0;
    is_read_ext = 1'b0;
    range_bad = 1'b0;
    unique case (opcode)
      OPC_NOP, OPC_VALIDATE, OPC_SWAP, OPC_ABORT, OPC_STATUS: ;
      OPC_CLEAR: is_bank_write = 1'b1;
      OPC_SET_WEIGHT: begin
        is_bank_write = 1'b1;
        range_bad = |(f_sym & SYM_BAD_BITS) || |(f_weight & WEIGHT_BAD_BITS);
      end
      OPC_SET_YALPHA: begin
        is_bank_write = 1'b1;
        range_bad = |(f_yalpha & YALPHA_BAD_BITS);
      end
      OPC_WR_NODE: begin
        is_bank_write = 1'b1;
        range_bad = node_bad || |(f_sym & SYM_BAD_BITS);
      end
      OPC_WR_BRANCH: begin
        is_bank_write = 1'b1;
        // The value field is checked against what the kind makes of it; NONE ignores it.
        range_bad = node_bad || |(f_resp & RESP_BAD_BITS)
            || (f_kind == KIND_RESERVED)
            || (f_kind == KIND_CHILD && f_value >= CHILD_LIMIT)
            || (f_kind == KIND_LEAF && |(f_value & LABEL_BAD_BITS));
      end
      OPC_SET_BUDGET: range_bad = |(f_budget & BUDGET_BAD_BITS);
      OPC_SET_LIN_ROW: range_bad = ({1'b0, f_row} >= ROW_LIMIT) || |(f_mask & MASK_BAD_BITS);
      OPC_SET_LIN: range_bad = f_k > K_LIMIT;
      OPC_RUN: range_bad = (f_count == '0) || |(f_count & COUNT_BAD_BITS);
      OPC_READ: begin
        // Only the fields the item uses are checked.
        unique case (f_item)
          RD_NODE: range_bad = node_bad;
          RD_BRANCH: range_bad = node_bad || |(f_resp & RESP_BAD_BITS);
          RD_WEIGHT: range_bad = |(f_sym & SYM_BAD_BITS);
          RD_ROW_STAGED, RD_ROW_ACTIVE: range_bad = {1'b0, f_row} >= ROW_LIMIT;
          RD_LIN_K, RD_YALPHA, RD_BUDGET: range_bad = 1'b0;
        endcase
      end
      OPC_EXT: begin
        unique case (f_sub)
          SUB_CLEAR_FAIL: is_clear_fail = 1'b1;
          SUB_LIN_TEST: begin
            is_lin_test = 1'b1;
            range_bad   = (f_inj == '0) || |(f_inj & INJ_BAD_BITS);
          end
          SUB_TRACE_MODE: is_trace_mode = 1'b1;
          SUB_IRQ_MASK: begin
            is_irq_mask = 1'b1;
            range_bad   = |(f_irq & IRQ_BAD_BITS);
          end
          SUB_IRQ_CLEAR: begin
            is_irq_clear = 1'b1;
            range_bad = |(f_irq & IRQ_BAD_BITS);
          end
          SUB_SET_PERIOD: begin
            is_set_period = 1'b1;
            range_bad = f_period < PERIOD_MIN;
          end
          SUB_READ_EXT: begin
            is_read_ext = 1'b1;
            range_bad = (f_xitem > XI_LAST)
                || ((f_xitem == XI_TRACE_ENTRY) && ({1'b0, f_tindex} >= TINDEX_LIMIT));
          end
          default: opcode_known = 1'b0;
        endcase
      end
      default: opcode_known = 1'b0;
    endcase
  end

  // A write strobe still in flight clears the shadow's validated flag at the end of this
  // cycle, so a SWAP right behind it must already see the bank as not validated.
  assign shadow_validated = bank.validated[!bank.active_bank]
      && !(wr_valid_q && wr_bank_q == !bank.active_bank);

  // busy rises the cycle after run_start; a RUN sent but not yet seen as busy counts as busy,
  // so two back-to-back RUN words cannot both start.
  assign run_busy = walk.busy || run_sent_q;

  // period_tmr shows active from the cycle after its arm strobe; a periodic RUN word whose arm is
  // still in flight counts as an active check, so a RUN right behind it is refused as PERIODIC.
  assign periodic_busy = per.active || arm_q;

  // First failing check names the reason: UNKNOWN_OP, RANGE, then the state checks.
  always_comb begin
    reject_reason = ERR_NONE;
    if (!opcode_known) begin
      reject_reason = ERR_UNKNOWN_OP;
    end else if (range_bad) begin
      reject_reason = ERR_RANGE;
    end else if (is_bank_write && cmd_bank == bank.active_bank) begin
      reject_reason = ERR_ACTIVE_BANK;
    end else if (opcode == OPC_SWAP && !shadow_validated) begin
      reject_reason = ERR_NOT_VALIDATED;
    end else if (opcode == OPC_RUN && periodic_busy) begin
      reject_reason = ERR_PERIODIC;
    end else if (opcode == OPC_RUN && run_busy) begin
      reject_reason = ERR_BUSY;
    end else if (opcode == OPC_RUN && !bank.validated[bank.active_bank]) begin
      reject_reason = ERR_NO_TREE;
    end else if (is_lin_test && !lin.armed) begin
      reject_reason = ERR_NOT_ARMED;
    end
  end

  assign accept = cmd_take && reject_reason == ERR_NONE;

  // Sticky bank error for STATUS: a walker BANK_ERROR, or a VALIDATE that found a parity fault.
  logic bank_error_set;

  assign bank_error_set = walk.bank_err_evt
      || (val.done && (val.reason == VF_PARITY || val.reason == VF_TABLE_PARITY));

  // ---------------------------------------------------------------- report words
  status_word_t status_word;

  always_comb begin
    status_word.rtype = RTYPE_STATUS;
    status_word.active_bank = bank.active_bank;
    status_word.validated_a = bank.validated[BANK_A];
    status_word.validated_b = bank.validated[BANK_B];
    status_word.walker_state = walk.state;
    status_word.repeats_left = R_REPEATS_W'(walk.repeats_left);
    status_word.lin_armed = lin.armed;
    status_word.lin_alarm = lin.alarm;
    status_word.fail = walk.fail;
    status_word.bank_error = bank_error_q;
    status_word.lin_mismatch_count = lin.mismatch_count;
    status_word.stray_count = walk.stray_count;
  end

  // READ answers: bank items from the validator's registered read port, the others from cmd_rx
  // and lin_chk in the cycle after the READ word, once earlier strobes have landed. READ_EXT is
  // answered the same way from the registers of period_tmr, trace_buf and irq_ctl.
  logic [CMD_W-1:0] read_bank_word;
  logic [CMD_W-1:0] read_local_word;
  logic [CMD_W-1:0] read_ext_word;
  logic [R_EXT_PAYLOAD_W-1:0] ext_payload;

  always_comb begin
    unique case (rd_item_q)
      RD_NODE: begin
        read_bank_word = make_read_node(
          rd_bank_q,
          val.rd_hdr_perr,
          R_NODE_W'(rd_node_q),
          val.rd_used,
          val.rd_sync,
          F_SYM_W'(val.rd_node_sym)
        );
      end
      RD_BRANCH: begin
        read_bank_word = make_read_branch(
          rd_bank_q,
          val.rd_br_perr,
          R_NODE_W'(rd_node_q),
          F_RESP_W'(rd_resp_q),
          val.rd_kind,
          F_VALUE_W'(val.rd_value)
        );
      end
      RD_WEIGHT: begin
        read_bank_word = make_read_weight(rd_bank_q, val.rd_weight_perr, F_SYM_W'(rd_sym_q),
                                          F_WEIGHT_W'(val.rd_weight));
      end
      default: begin
        read_bank_word =
            make_read_yalpha(rd_bank_q, val.rd_yalpha_perr, F_YALPHA_W'(val.rd_yalpha));
      end
    endcase
  end

  always_comb begin
    unique case (rd_item_q)
      RD_BUDGET: read_local_word = make_read_budget(F_BUDGET_W'(budget_q));
      RD_ROW_STAGED: read_local_word = make_read_row(1'b0, rd_row_q, F_MASK_W'(lin.rd_staged_mask));
      RD_ROW_ACTIVE: read_local_word = make_read_row(1'b1, rd_row_q, F_MASK_W'(lin.rd_active_mask));
      default: begin
        read_local_word =
            make_read_lin_k(F_INJ_W'(lin.inj_pending_bits), lin.inj_armed, lin.order_k);
      end
    endcase
  end

  always_comb begin
    case (rd_xitem_q)
      XI_TRACE_HDR: begin
        ext_payload = make_trace_hdr(
          trace.mode_q,
          trace.kept,
          trace.frozen,
          trace.seq,
          trace.hdr_status,
          8'(trace.hdr_index),
          6'(trace.hdr_length)
        );
      end
      XI_TRACE_VERDICT: begin
        ext_payload = make_trace_verdict(R_LEAF_W'(trace.hdr_leaf), trace.seq,
                                         R_SUM_W'(trace.hdr_weight_sum));
      end
      XI_TRACE_ENTRY: begin
        ext_payload = make_trace_entry(
          trace.seq,
          trace.entry_valid,
          R_NODE_W'(trace.entry_node),
          rd_tindex_q,
          trace.entry_has_y,
          4'(trace.entry_y),
          4'(trace.entry_x)
        );
      end
      XI_IRQ: ext_payload = make_irq_report(irq.irq, irq.mask_q, irq.status_q);
      XI_PERIOD: ext_payload = per.period_q;
      XI_PER_DONE: ext_payload = per.periods_done;
      XI_PER_FAILED: ext_payload = per.periods_failed;
      XI_PER_OVERRUN: ext_payload = per.overruns;
      default: begin
        ext_payload = make_state2(
          per.active,
          per.pending,
          per.stop,
          trace.mode_q,
          trace.kept,
          trace.frozen,
          trace.recording,
          8'(per.count)
        );
      end
    endcase
    // With no trace kept, a trace item reads all zero, its mode and index fields too.
    if (!trace.kept && (rd_xitem_q inside {XI_TRACE_HDR, XI_TRACE_VERDICT, XI_TRACE_ENTRY})) begin
      ext_payload = '0;
    end
    read_ext_word = make_ext_report(rd_xitem_q, ext_payload);
  end

  // ---------------------------------------------------------------- sequencing
  logic rep_load;
  logic [CMD_W-1:0] rep_word;

  always_comb begin
    state_d  = state_q;
    rep_load = 1'b0;
    rep_word = make_error(reject_reason, opcode, (opcode == OPC_EXT) ? f_sub : '0);
    unique case (state_q)
      S_IDLE: begin
        if (cmd_take) begin
          if (reject_reason != ERR_NONE) begin
            rep_load = 1'b1;
            state_d  = S_REPORT;
          end else if (opcode == OPC_VALIDATE) begin
            state_d = S_VALIDATE;
          end else if (opcode == OPC_SWAP) begin
            state_d = S_SWAP;
          end else if (opcode == OPC_STATUS) begin
            state_d = S_STATUS;
          end else if (opcode == OPC_READ || is_read_ext) begin
            state_d = S_READ;
          end else if (opcode == OPC_SET_LIN) begin
            state_d = S_COMMIT;
          end
        end
      end
      S_REPORT: begin
        if (rep.ready) begin
          state_d = S_IDLE;
        end
      end
      S_VALIDATE: begin
        if (val.done) begin
          rep_load = 1'b1;
          rep_word = make_validate(val.pass, val.bank, val.recheck, val.reason, R_NODE_W'(val.node),
                                   R_SUM_W'(val.weight));
          state_d = S_REPORT;
        end
      end
      S_SWAP: begin
        if (bank.swap_ack) begin
          state_d = S_IDLE;
        end
      end
      S_STATUS: begin
        rep_load = 1'b1;
        rep_word = status_word;
        state_d  = S_REPORT;
      end
      S_READ: begin
        // A bank item's rd_req is out in the first cycle here and rd_ack answers in the next.
        if (rd_ext_q) begin
          rep_load = 1'b1;
          rep_word = read_ext_word;
          state_d  = S_REPORT;
        end else if (!rd_of_bank_q) begin
          rep_load = 1'b1;
          rep_word = read_local_word;
          state_d  = S_REPORT;
        end else if (val.rd_ack) begin
          rep_load = 1'b1;
          rep_word = read_bank_word;
          state_d  = S_REPORT;
        end
      end
      S_COMMIT: begin
        if (lin.commit_ack) begin
          state_d = S_IDLE;
        end
      end
      default: state_d = S_IDLE;
    endcase
  end

  // Control state. The level outputs (cmd_ready, swap_req, commit, rep valid) are registered
  // copies of the next state, so no unit sees a decode of the state register. cmd_ready resets high so
  // that it is high in the first cycle after reset; a word offered during reset is dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      cmd_ready_q <= 1'b1;
      swap_req_q <= 1'b0;
      rep_valid_q <= 1'b0;
      wr_valid_q <= 1'b0;
      val_start_q <= 1'b0;
      run_start_q <= 1'b0;
      abort_q <= 1'b0;
      run_sent_q <= 1'b0;
      row_wr_q <= 1'b0;
      commit_q <= 1'b0;
      fail_clr_q <= 1'b0;
      inj_arm_q <= 1'b0;
      arm_q <= 1'b0;
      mode_wr_q <= 1'b0;
      mask_wr_q <= 1'b0;
      irq_clr_q <= 1'b0;
      period_wr_q <= 1'b0;
      rd_req_q <= 1'b0;
      bank_error_q <= 1'b0;
      budget_q <= '1;
    end else begin
      state_q <= state_d;
      cmd_ready_q <= state_d == S_IDLE;
      swap_req_q <= state_d == S_SWAP;
      rep_valid_q <= state_d == S_REPORT;
      wr_valid_q <= accept && is_bank_write;
      val_start_q <= accept && opcode == OPC_VALIDATE;
      run_start_q <= accept && opcode == OPC_RUN;
      abort_q <= accept && opcode == OPC_ABORT;
      row_wr_q <= accept && opcode == OPC_SET_LIN_ROW;
      commit_q <= state_d == S_COMMIT;
      fail_clr_q <= accept && is_clear_fail;
      inj_arm_q <= accept && is_lin_test;
      arm_q <= accept && opcode == OPC_RUN && f_periodic;
      mode_wr_q <= accept && is_trace_mode;
      mask_wr_q <= accept && is_irq_mask;
      irq_clr_q <= accept && is_irq_clear;
      period_wr_q <= accept && is_set_period;
      rd_req_q <= accept && opcode == OPC_READ && read_of_bank;
      // A bank error at the edge of a CLEAR_FAIL is a new one and stays visible.
      if (bank_error_set) begin
        bank_error_q <= 1'b1;
      end else if (fail_clr_q) begin
        bank_error_q <= 1'b0;
      end
      if (accept && opcode == OPC_RUN) begin
        run_sent_q <= 1'b1;
      end else if (walk.busy) begin
        run_sent_q <= 1'b0;
      end
      if (accept && opcode == OPC_SET_BUDGET) begin
        budget_q <= f_budget[SUM_W-1:0];
      end
    end
  end

  // Payload registers need no reset and load on every word taken, whatever the checks decide: a
  // payload is read only with its strobe (or its level, or in the state its command holds), so a
  // rejected word's payload is never used, and the checks stay off these enables. The error word
  // loads in the same way; rep valid, which waits for the checks, says whether it is sent.
  always_ff @(posedge clk) begin
    if (cmd_take) begin
      unique case (opcode)
        OPC_CLEAR: wr_op_q <= WROP_CLEAR;
        OPC_SET_WEIGHT: wr_op_q <= WROP_WEIGHT;
        OPC_SET_YALPHA: wr_op_q <= WROP_YALPHA;
        OPC_WR_NODE: wr_op_q <= WROP_NODE;
        default: wr_op_q <= WROP_BRANCH;
      endcase
      wr_bank_q <= cmd_bank;
      wr_node_q <= f_node[NODE_W-1:0];
      wr_sym_q <= f_sym[X_W-1:0];
      wr_sync_q <= f_sync;
      wr_resp_q <= f_resp[Y_W-1:0];
      wr_kind_q <= f_kind;
      wr_value_q <= f_value[VAL_W-1:0];
      wr_weight_q <= f_weight[W_W-1:0];
      wr_yalpha_q <= f_yalpha[NRESP-1:0];
      val_active_q <= f_active;
      run_count_q <= f_count[RUN_W-1:0];
      // A periodic RUN is quiet whatever its quiet bit says.
      run_quiet_q <= f_quiet || f_periodic;
      run_periodic_q <= f_periodic;
      run_stop_q <= f_stop;
      inj_bits_q <= f_inj[L-1:0];
      rd_of_bank_q <= read_of_bank;
      rd_ext_q <= opcode == OPC_EXT;
      rd_item_q <= f_item;
      rd_bank_q <= cmd_bank;
      rd_node_q <= f_node[NODE_W-1:0];
      rd_resp_q <= f_resp[Y_W-1:0];
      rd_sym_q <= f_sym[X_W-1:0];
      rd_row_q <= f_row;
      rd_xitem_q <= f_xitem;
      rd_tindex_q <= f_tindex;
      row_idx_q <= f_row;
      row_mask_q <= f_mask[MASK_BITS-1:0];
      commit_k_q <= f_k;
      mode_q <= f_mode;
      irq_bits_q <= f_irq[IRQ_N-1:0];
      period_q <= f_period;
    end
    if (cmd_take || rep_load) begin
      rep_data_q <= rep_word;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign cmd_ready = cmd_ready_q;

  assign bank.wr_valid = wr_valid_q;
  assign bank.wr_op = wr_op_q;
  assign bank.wr_bank = wr_bank_q;
  assign bank.wr_node = wr_node_q;
  assign bank.wr_sym = wr_sym_q;
  assign bank.wr_sync = wr_sync_q;
  assign bank.wr_resp = wr_resp_q;
  assign bank.wr_kind = wr_kind_q;
  assign bank.wr_value = wr_value_q;
  assign bank.wr_weight = wr_weight_q;
  assign bank.wr_yalpha = wr_yalpha_q;
  assign bank.swap_req = swap_req_q;

  assign val.start = val_start_q;
  assign val.start_active = val_active_q;
  assign val.budget = budget_q;
  assign val.rd_req = rd_req_q;
  assign val.rd_bank = rd_bank_q;
  assign val.rd_node = rd_node_q;
  assign val.rd_resp = rd_resp_q;
  assign val.rd_sym = rd_sym_q;

  assign walk.run_start = run_start_q;
  assign walk.run_count = run_count_q;
  assign walk.run_quiet = run_quiet_q;
  assign walk.run_periodic = run_periodic_q;
  assign walk.run_abort = abort_q;
  assign walk.fail_clr = fail_clr_q;
  assign walk.budget = budget_q;

  assign lin.row_wr = row_wr_q;
  assign lin.row_idx = row_idx_q;
  assign lin.row_mask = row_mask_q;
  assign lin.commit = commit_q;
  assign lin.commit_k = commit_k_q;
  assign lin.inj_arm = inj_arm_q;
  assign lin.inj_bits = inj_bits_q;
  assign lin.rd_row = rd_row_q;

  // A periodic RUN drives run_start and arm together, ABORT run_abort and abort together.
  assign per.period_wr = period_wr_q;
  assign per.period = period_q;
  assign per.arm = arm_q;
  assign per.arm_count = run_count_q;
  assign per.arm_stop = run_stop_q;
  assign per.abort = abort_q;

  assign trace.mode_wr = mode_wr_q;
  assign trace.mode = mode_q;
  assign trace.rd_index = rd_tindex_q[NODE_W-1:0];

  assign irq.mask_wr = mask_wr_q;
  assign irq.mask = irq_bits_q;
  assign irq.clr = irq_clr_q;
  assign irq.clr_bits = irq_bits_q;

  assign evt.bank_error = bank_error_set;
  // irq ERROR marks the edge the error word is loaded.
  assign evt.error_word = cmd_take && (reject_reason != ERR_NONE);
  assign evt.validate_done = val.done;

  assign rep.valid = rep_valid_q;
  assign rep.data = rep_data_q;

endmodule
