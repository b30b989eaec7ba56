// twig_seq_pkg: opcodes, field positions, result codes and result word layouts of twig-seq.
// Field positions are fixed for every supported parameter set (doc/spec.rst, "Command encoding"
// and "Result words"); the parameters only narrow the legal range of a field.
package twig_seq_pkg;

  // ---------------------------------------------------------------- command word
  localparam int CMD_W = 32;
  localparam int OPC_LSB = 28;
  localparam int OPC_W = 4;
  localparam int BANK_BIT = 27;

  localparam logic [OPC_W-1:0] OPC_NOP = 4'h0;
  localparam logic [OPC_W-1:0] OPC_CLEAR = 4'h1;
  localparam logic [OPC_W-1:0] OPC_SET_WEIGHT = 4'h2;
  localparam logic [OPC_W-1:0] OPC_SET_YALPHA = 4'h3;
  localparam logic [OPC_W-1:0] OPC_WR_NODE = 4'h4;
  localparam logic [OPC_W-1:0] OPC_WR_BRANCH = 4'h5;
  localparam logic [OPC_W-1:0] OPC_SET_BUDGET = 4'h6;
  localparam logic [OPC_W-1:0] OPC_SET_LIN_ROW = 4'h7;
  localparam logic [OPC_W-1:0] OPC_SET_LIN = 4'h8;
  localparam logic [OPC_W-1:0] OPC_VALIDATE = 4'h9;
  localparam logic [OPC_W-1:0] OPC_SWAP = 4'hA;
  localparam logic [OPC_W-1:0] OPC_RUN = 4'hB;
  localparam logic [OPC_W-1:0] OPC_ABORT = 4'hC;
  localparam logic [OPC_W-1:0] OPC_STATUS = 4'hD;
  localparam logic [OPC_W-1:0] OPC_READ = 4'hE;
  localparam logic [OPC_W-1:0] OPC_EXT = 4'hF;  // page of sub-commands in F_SUB

  // Sub-opcodes of OPC_EXT; the other codes of the page are unknown opcodes.
  localparam int F_SUB_LSB = 24;
  localparam int F_SUB_W = 4;
  localparam logic [F_SUB_W-1:0] SUB_CLEAR_FAIL = 4'h0;
  localparam logic [F_SUB_W-1:0] SUB_LIN_TEST = 4'h1;
  localparam logic [F_SUB_W-1:0] SUB_TRACE_MODE = 4'h2;
  localparam logic [F_SUB_W-1:0] SUB_IRQ_MASK = 4'h3;
  localparam logic [F_SUB_W-1:0] SUB_IRQ_CLEAR = 4'h4;
  localparam logic [F_SUB_W-1:0] SUB_SET_PERIOD = 4'h5;
  localparam logic [F_SUB_W-1:0] SUB_READ_EXT = 4'h6;

  // Field LSBs and widths (widths are the widest the supported parameter ranges need).
  localparam int F_SYM_LSB = 8;  // SET_WEIGHT x, WR_NODE x
  localparam int F_SYM_W = 4;
  localparam int F_WEIGHT_LSB = 0;  // SET_WEIGHT w
  localparam int F_WEIGHT_W = 8;
  localparam int F_YALPHA_LSB = 0;  // SET_YALPHA set
  localparam int F_YALPHA_W = 16;
  localparam int F_NODE_LSB = 16;  // WR_NODE, WR_BRANCH node
  localparam int F_NODE_W = 5;
  localparam int F_SYNC_BIT = 12;  // WR_NODE sync
  localparam int F_RESP_LSB = 12;  // WR_BRANCH y (branch index)
  localparam int F_RESP_W = 4;
  localparam int F_KIND_LSB = 8;  // WR_BRANCH kind
  localparam int F_KIND_W = 2;
  localparam int F_VALUE_LSB = 0;  // WR_BRANCH value (child node or leaf label)
  localparam int F_VALUE_W = 8;
  localparam int F_BUDGET_LSB = 0;  // SET_BUDGET b
  localparam int F_BUDGET_W = 16;
  localparam int F_ROW_LSB = 24;  // SET_LIN_ROW row
  localparam int F_ROW_W = 3;
  localparam int F_MASK_LSB = 0;  // SET_LIN_ROW mask
  localparam int F_MASK_W = 24;
  localparam int F_K_LSB = 0;  // SET_LIN k
  localparam int F_K_W = 4;
  localparam int F_COUNT_LSB = 0;  // RUN n
  localparam int F_COUNT_W = 8;
  localparam int F_QUIET_BIT = 12;  // RUN quiet
  localparam int F_PERIODIC_BIT = 13;  // RUN periodic: starts the periodic check (quiet implied)
  localparam int F_STOP_BIT = 14;  // RUN periodic: end the check after its first failing period
  localparam int F_ACTIVE_BIT = 0;  // VALIDATE: 1 re-checks the active bank
  localparam int F_ITEM_LSB = 21;  // READ item; READ also uses bank, row, node, y and x
  localparam int F_ITEM_W = 3;
  localparam int F_INJ_LSB = 0;  // LIN_TEST bits
  localparam int F_INJ_W = 8;
  localparam int F_MODE_LSB = 0;  // TRACE_MODE mode
  localparam int F_MODE_W = 2;
  localparam int F_IRQ_LSB = 0;  // IRQ_MASK mask, IRQ_CLEAR bits
  localparam int F_IRQ_W = 16;
  localparam int F_PERIOD_LSB = 0;  // SET_PERIOD period
  localparam int F_PERIOD_W = 24;
  localparam int F_XITEM_LSB = 20;  // READ_EXT item
  localparam int F_XITEM_W = 4;
  localparam int F_TINDEX_LSB = 0;  // READ_EXT TRACE_ENTRY index
  localparam int F_TINDEX_W = 5;

  // READ_EXT items; higher codes are out of range.
  localparam logic [F_XITEM_W-1:0] XI_TRACE_HDR = 4'd0;
  localparam logic [F_XITEM_W-1:0] XI_TRACE_VERDICT = 4'd1;
  localparam logic [F_XITEM_W-1:0] XI_TRACE_ENTRY = 4'd2;
  localparam logic [F_XITEM_W-1:0] XI_IRQ = 4'd3;
  localparam logic [F_XITEM_W-1:0] XI_PERIOD = 4'd4;
  localparam logic [F_XITEM_W-1:0] XI_PER_DONE = 4'd5;
  localparam logic [F_XITEM_W-1:0] XI_PER_FAILED = 4'd6;
  localparam logic [F_XITEM_W-1:0] XI_PER_OVERRUN = 4'd7;
  localparam logic [F_XITEM_W-1:0] XI_STATE2 = 4'd8;
  localparam logic [F_XITEM_W-1:0] XI_LAST = XI_STATE2;

  // Trace modes (TRACE_MODE).
  localparam logic [F_MODE_W-1:0] TRACE_OFF = 2'd0;
  localparam logic [F_MODE_W-1:0] TRACE_FIRST_FAIL = 2'd1;
  localparam logic [F_MODE_W-1:0] TRACE_LAST_FAIL = 2'd2;
  localparam logic [F_MODE_W-1:0] TRACE_ALL = 2'd3;

  // Periodic check: period register width, its least legal value and its reset value.
  localparam int PER_W = 24;
  localparam logic [PER_W-1:0] PERIOD_MIN = PER_W'(64);
  localparam logic [PER_W-1:0] PERIOD_RESET = '1;

  // Interrupt sources: bit positions of the status and mask registers (doc/spec.rst, irq_ctl).
  localparam int IRQ_N = 9;
  localparam int IRQ_VERDICT = 0;
  localparam int IRQ_BANK_ERROR = 1;
  localparam int IRQ_LIN_ALARM = 2;
  localparam int IRQ_PERIOD_FAIL = 3;
  localparam int IRQ_OVERRUN = 4;
  localparam int IRQ_TRACE = 5;
  localparam int IRQ_ERROR = 6;
  localparam int IRQ_VALIDATE_DONE = 7;
  localparam int IRQ_RUN_DONE = 8;

  // READ items.
  localparam logic [F_ITEM_W-1:0] RD_LIN_K = 3'd0;
  localparam logic [F_ITEM_W-1:0] RD_NODE = 3'd1;
  localparam logic [F_ITEM_W-1:0] RD_BRANCH = 3'd2;
  localparam logic [F_ITEM_W-1:0] RD_WEIGHT = 3'd3;
  localparam logic [F_ITEM_W-1:0] RD_YALPHA = 3'd4;
  localparam logic [F_ITEM_W-1:0] RD_BUDGET = 3'd5;
  localparam logic [F_ITEM_W-1:0] RD_ROW_STAGED = 3'd6;
  localparam logic [F_ITEM_W-1:0] RD_ROW_ACTIVE = 3'd7;

  // Branch kinds (WR_BRANCH kind field and tree_bank storage).
  localparam logic [1:0] KIND_NONE = 2'd0;
  localparam logic [1:0] KIND_CHILD = 2'd1;
  localparam logic [1:0] KIND_LEAF = 2'd2;

  // Write operations on ctl_bank_if.wr_op.
  localparam logic [2:0] WROP_CLEAR = 3'd0;
  localparam logic [2:0] WROP_WEIGHT = 3'd1;
  localparam logic [2:0] WROP_YALPHA = 3'd2;
  localparam logic [2:0] WROP_NODE = 3'd3;
  localparam logic [2:0] WROP_BRANCH = 3'd4;

  // Bank names.
  localparam logic BANK_A = 1'b0;
  localparam logic BANK_B = 1'b1;

  // ---------------------------------------------------------------- result words
  localparam logic [1:0] RTYPE_VERDICT = 2'd0;
  localparam logic [1:0] RTYPE_ERROR = 2'd1;
  localparam logic [1:0] RTYPE_REPORT = 2'd2;  // VALIDATE and READ reports, kind in [29:27]
  localparam logic [1:0] RTYPE_STATUS = 2'd3;
  // Sub-type in [29:28] of an RTYPE_ERROR word: 0 the error word, 1 an extended report (READ_EXT).
  localparam logic [1:0] RSUB_ERROR = 2'd0;
  localparam logic [1:0] RSUB_EXT_REPORT = 2'd1;
  localparam int R_EXT_PAYLOAD_W = 24;

  // Report kinds (RTYPE_REPORT).
  localparam logic [2:0] RK_VALIDATE = 3'd0;
  localparam logic [2:0] RK_NODE = 3'd1;
  localparam logic [2:0] RK_BRANCH = 3'd2;
  localparam logic [2:0] RK_WEIGHT = 3'd3;
  localparam logic [2:0] RK_YALPHA = 3'd4;
  localparam logic [2:0] RK_SCALAR = 3'd5;
  localparam logic [2:0] RK_ROW_STAGED = 3'd6;
  localparam logic [2:0] RK_ROW_ACTIVE = 3'd7;
  // Items of an RK_SCALAR report.
  localparam logic [2:0] SC_BUDGET = 3'd0;
  localparam logic [2:0] SC_LIN_K = 3'd1;

  // Verdict status codes.
  localparam logic [2:0] ST_OK = 3'd0;
  localparam logic [2:0] ST_NO_MATCH = 3'd1;
  localparam logic [2:0] ST_ILLEGAL_Y = 3'd2;
  localparam logic [2:0] ST_TIMEOUT = 3'd3;
  localparam logic [2:0] ST_BUDGET = 3'd4;
  localparam logic [2:0] ST_LIN_MISMATCH = 3'd5;
  localparam logic [2:0] ST_BANK_ERROR = 3'd6;
  localparam logic [2:0] ST_SUMMARY = 3'd7;

  // Error word reasons.
  localparam logic [3:0] ERR_UNKNOWN_OP = 4'd1;
  localparam logic [3:0] ERR_RANGE = 4'd2;
  localparam logic [3:0] ERR_ACTIVE_BANK = 4'd3;
  localparam logic [3:0] ERR_NOT_VALIDATED = 4'd4;
  localparam logic [3:0] ERR_BUSY = 4'd5;
  localparam logic [3:0] ERR_NO_TREE = 4'd6;
  localparam logic [3:0] ERR_NOT_ARMED = 4'd7;
  localparam logic [3:0] ERR_PERIODIC = 4'd8;

  // VALIDATE fail reasons.
  localparam logic [3:0] VF_NONE = 4'd0;
  localparam logic [3:0] VF_BAD_SYMBOL = 4'd1;
  localparam logic [3:0] VF_BAD_CHILD = 4'd2;
  localparam logic [3:0] VF_NO_ROOT = 4'd3;
  localparam logic [3:0] VF_OVER_BUDGET = 4'd4;
  localparam logic [3:0] VF_PARITY = 4'd5;
  localparam logic [3:0] VF_TABLE_PARITY = 4'd6;

  // Walker state as reported by STATUS.
  localparam logic [1:0] WS_IDLE = 2'd0;
  localparam logic [1:0] WS_RUNNING = 2'd1;
  localparam logic [1:0] WS_VERDICT = 2'd2;
  localparam logic [1:0] WS_SUMMARY = 2'd3;

  // Result field widths (fixed; see doc/spec.rst "Result words").
  localparam int R_LEAF_W = 8;
  localparam int R_SUM_W = 13;
  localparam int R_STEPS_W = 6;
  localparam int R_SAMPLE_W = 18;
  localparam int R_BITS_W = 8;
  localparam int R_REPEATS_W = 8;
  localparam int R_LINCNT_W = 6;
  localparam int R_STRAY_W = 7;
  localparam int R_COUNT_W = 8;  // SUMMARY counts
  localparam int R_NODE_W = 5;  // node fields of reports

  typedef struct packed {
    logic [1:0] rtype;
    logic [2:0] status;
    logic [R_LEAF_W-1:0] leaf;
    logic [R_SUM_W-1:0] weight_sum;
    logic [R_STEPS_W-1:0] steps;
  } verdict_word_t;

  typedef struct packed {
    logic [1:0] rtype;
    logic [2:0] status;
    logic [R_COUNT_W-1:0] completed;
    logic [R_COUNT_W-1:0] non_ok;
    logic [2:0] first_status;
    logic [R_LEAF_W-1:0] first_leaf;
  } summary_word_t;

  typedef struct packed {
    logic [1:0] rtype;
    logic [2:0] status;
    logic injected;
    logic [R_SAMPLE_W-1:0] sample;
    logic [R_BITS_W-1:0] bits;
  } lin_verdict_word_t;

  typedef struct packed {
    logic [1:0] rtype;
    logic [1:0] zero_hi;
    logic [3:0] reason;
    logic [OPC_W-1:0] opcode;
    logic [F_SUB_W-1:0] sub;
    logic [15:0] zero_lo;
  } error_word_t;

  typedef struct packed {
    logic [1:0] rtype;
    logic [2:0] kind;
    logic pass;
    logic bank;
    logic recheck;
    logic [3:0] reason;
    logic [1:0] zero;
    logic [R_NODE_W-1:0] node;
    logic [R_SUM_W-1:0] weight;
  } validate_word_t;

  typedef struct packed {
    logic [1:0] rtype;
    logic active_bank;
    logic validated_a;
    logic validated_b;
    logic [1:0] walker_state;
    logic [R_REPEATS_W-1:0] repeats_left;
    logic lin_armed;
    logic lin_alarm;
    logic fail;
    logic bank_error;
    logic [R_LINCNT_W-1:0] lin_mismatch_count;
    logic [R_STRAY_W-1:0] stray_count;
  } status_word_t;

  // ---------------------------------------------------------------- word builders
  function automatic logic [CMD_W-1:0] make_verdict(
      input logic [2:0] status, input logic [R_LEAF_W-1:0] leaf,
      input logic [R_SUM_W-1:0] weight_sum, input logic [R_STEPS_W-1:0] steps);
    verdict_word_t word;
    word.rtype = RTYPE_VERDICT;
    word.status = status;
    word.leaf = leaf;
    word.weight_sum = weight_sum;
    word.steps = steps;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_summary(
      input logic [R_COUNT_W-1:0] completed, input logic [R_COUNT_W-1:0] non_ok,
      input logic [2:0] first_status, input logic [R_LEAF_W-1:0] first_leaf);
    summary_word_t word;
    word.rtype = RTYPE_VERDICT;
    word.status = ST_SUMMARY;
    word.completed = completed;
    word.non_ok = non_ok;
    word.first_status = first_status;
    word.first_leaf = first_leaf;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_lin_verdict(
      input logic injected, input logic [R_SAMPLE_W-1:0] sample, input logic [R_BITS_W-1:0] bits);
    lin_verdict_word_t word;
    word.rtype = RTYPE_VERDICT;
    word.status = ST_LIN_MISMATCH;
    word.injected = injected;
    word.sample = sample;
    word.bits = bits;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_error(
      input logic [3:0] reason, input logic [OPC_W-1:0] opcode, input logic [F_SUB_W-1:0] sub);
    error_word_t word;
    word = '0;
    word.rtype = RTYPE_ERROR;
    word.zero_hi = RSUB_ERROR;
    word.reason = reason;
    word.opcode = opcode;
    word.sub = sub;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_validate(
      input logic pass, input logic bank, input logic recheck, input logic [3:0] reason,
      input logic [R_NODE_W-1:0] node, input logic [R_SUM_W-1:0] weight);
    validate_word_t word;
    word = '0;
    word.rtype = RTYPE_REPORT;
    word.kind = RK_VALIDATE;
    word.pass = pass;
    word.bank = bank;
    word.recheck = recheck;
    word.reason = reason;
    word.node = node;
    word.weight = weight;
    return word;
  endfunction

  // READ reports: type, kind, then the item's fields at the positions of doc/spec.rst.
  function automatic logic [CMD_W-1:0] make_read_node(
      input logic bank, input logic perr, input logic [R_NODE_W-1:0] node, input logic used,
      input logic sync, input logic [F_SYM_W-1:0] sym);
    logic [CMD_W-1:0] word;
    word = '0;
    word[31:30] = RTYPE_REPORT;
    word[29:27] = RK_NODE;
    word[26] = bank;
    word[25] = perr;
    word[F_NODE_LSB+:R_NODE_W] = node;
    word[8] = used;
    word[4] = sync;
    word[3:0] = sym;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_read_branch(
      input logic bank, input logic perr, input logic [R_NODE_W-1:0] node,
      input logic [F_RESP_W-1:0] resp, input logic [F_KIND_W-1:0] kind,
      input logic [F_VALUE_W-1:0] value);
    logic [CMD_W-1:0] word;
    word = '0;
    word[31:30] = RTYPE_REPORT;
    word[29:27] = RK_BRANCH;
    word[26] = bank;
    word[25] = perr;
    word[F_NODE_LSB+:R_NODE_W] = node;
    word[F_RESP_LSB+:F_RESP_W] = resp;
    word[F_KIND_LSB+:F_KIND_W] = kind;
    word[F_VALUE_LSB+:F_VALUE_W] = value;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_read_weight(input logic bank, input logic perr,
                                                        input logic [F_SYM_W-1:0] sym,
                                                        input logic [F_WEIGHT_W-1:0] weight);
    logic [CMD_W-1:0] word;
    word = '0;
    word[31:30] = RTYPE_REPORT;
    word[29:27] = RK_WEIGHT;
    word[26] = bank;
    word[25] = perr;
    word[F_SYM_LSB+:F_SYM_W] = sym;
    word[F_WEIGHT_LSB+:F_WEIGHT_W] = weight;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_read_yalpha(input logic bank, input logic perr,
                                                        input logic [F_YALPHA_W-1:0] set);
    logic [CMD_W-1:0] word;
    word = '0;
    word[31:30] = RTYPE_REPORT;
    word[29:27] = RK_YALPHA;
    word[26] = bank;
    word[25] = perr;
    word[F_YALPHA_LSB+:F_YALPHA_W] = set;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_read_budget(input logic [F_BUDGET_W-1:0] budget);
    logic [CMD_W-1:0] word;
    word = '0;
    word[31:30] = RTYPE_REPORT;
    word[29:27] = RK_SCALAR;
    word[26:24] = SC_BUDGET;
    word[F_BUDGET_LSB+:F_BUDGET_W] = budget;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_read_lin_k(
      input logic [F_INJ_W-1:0] inj_bits, input logic inj_armed, input logic [F_K_W-1:0] order_k);
    logic [CMD_W-1:0] word;
    word = '0;
    word[31:30] = RTYPE_REPORT;
    word[29:27] = RK_SCALAR;
    word[26:24] = SC_LIN_K;
    word[23:16] = inj_bits;
    word[8] = inj_armed;
    word[F_K_LSB+:F_K_W] = order_k;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_read_row(
      input logic active, input logic [F_ROW_W-1:0] row, input logic [F_MASK_W-1:0] mask);
    logic [CMD_W-1:0] word;
    word = '0;
    word[31:30] = RTYPE_REPORT;
    word[29:27] = active ? RK_ROW_ACTIVE : RK_ROW_STAGED;
    word[F_ROW_LSB+:F_ROW_W] = row;
    word[F_MASK_LSB+:F_MASK_W] = mask;
    return word;
  endfunction

  // Extended report (READ_EXT): type 1, sub-type 1, the item in [27:24], the payload below it.
  function automatic logic [CMD_W-1:0] make_ext_report(input logic [F_XITEM_W-1:0] item,
                                                       input logic [R_EXT_PAYLOAD_W-1:0] payload);
    logic [CMD_W-1:0] word;
    word[31:30] = RTYPE_ERROR;
    word[29:28] = RSUB_EXT_REPORT;
    word[27:24] = item;
    word[23:0]  = payload;
    return word;
  endfunction

  // Extended report payloads at the positions of doc/spec.rst, "Result words".
  function automatic logic [R_EXT_PAYLOAD_W-1:0] make_trace_hdr(
      input logic [F_MODE_W-1:0] mode, input logic kept, input logic frozen, input logic [1:0] seq,
      input logic [2:0] status, input logic [7:0] index, input logic [5:0] length);
    logic [R_EXT_PAYLOAD_W-1:0] payload;
    payload = '0;
    payload[23:22] = mode;
    payload[21] = kept;
    payload[20] = frozen;
    payload[19:18] = seq;
    payload[17:15] = status;
    payload[14:7] = index;
    payload[5:0] = length;
    return payload;
  endfunction

  function automatic logic [R_EXT_PAYLOAD_W-1:0] make_trace_verdict(
      input logic [R_LEAF_W-1:0] leaf, input logic [1:0] seq, input logic [R_SUM_W-1:0] weight_sum);
    logic [R_EXT_PAYLOAD_W-1:0] payload;
    payload = '0;
    payload[23:16] = leaf;
    payload[15:14] = seq;
    payload[12:0] = weight_sum;
    return payload;
  endfunction

  function automatic logic [R_EXT_PAYLOAD_W-1:0] make_trace_entry(
      input logic [1:0] seq, input logic valid, input logic [R_NODE_W-1:0] node,
      input logic [F_TINDEX_W-1:0] index, input logic has_y, input logic [3:0] resp,
      input logic [3:0] sym);
    logic [R_EXT_PAYLOAD_W-1:0] payload;
    payload = '0;
    payload[23:22] = seq;
    payload[21] = valid;
    payload[20:16] = node;
    payload[14:10] = index;
    payload[8] = has_y;
    payload[7:4] = resp;
    payload[3:0] = sym;
    return payload;
  endfunction

  function automatic logic [R_EXT_PAYLOAD_W-1:0] make_irq_report(
      input logic irq, input logic [IRQ_N-1:0] mask, input logic [IRQ_N-1:0] status);
    logic [R_EXT_PAYLOAD_W-1:0] payload;
    payload = '0;
    payload[23] = irq;
    payload[20:12] = mask;
    payload[8:0] = status;
    return payload;
  endfunction

  function automatic logic [R_EXT_PAYLOAD_W-1:0] make_state2(
      input logic per_active, input logic per_pending, input logic per_stop,
      input logic [F_MODE_W-1:0] trace_mode, input logic trace_kept, input logic trace_frozen,
      input logic trace_recording, input logic [7:0] per_count);
    logic [R_EXT_PAYLOAD_W-1:0] payload;
    payload = '0;
    payload[23] = per_active;
    payload[22] = per_pending;
    payload[21] = per_stop;
    payload[20:19] = trace_mode;
    payload[18] = trace_kept;
    payload[17] = trace_frozen;
    payload[16] = trace_recording;
    payload[7:0] = per_count;
    return payload;
  endfunction

endpackage
