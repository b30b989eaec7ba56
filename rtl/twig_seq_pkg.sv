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
  localparam logic [1:0] RTYPE_VALIDATE = 2'd2;
  localparam logic [1:0] RTYPE_STATUS = 2'd3;

  // Verdict status codes.
  localparam logic [2:0] ST_OK = 3'd0;
  localparam logic [2:0] ST_NO_MATCH = 3'd1;
  localparam logic [2:0] ST_ILLEGAL_Y = 3'd2;
  localparam logic [2:0] ST_TIMEOUT = 3'd3;
  localparam logic [2:0] ST_BUDGET = 3'd4;
  localparam logic [2:0] ST_LIN_MISMATCH = 3'd5;

  // Error word reasons.
  localparam logic [3:0] ERR_UNKNOWN_OP = 4'd1;
  localparam logic [3:0] ERR_RANGE = 4'd2;
  localparam logic [3:0] ERR_ACTIVE_BANK = 4'd3;
  localparam logic [3:0] ERR_NOT_VALIDATED = 4'd4;
  localparam logic [3:0] ERR_BUSY = 4'd5;
  localparam logic [3:0] ERR_NO_TREE = 4'd6;

  // VALIDATE fail reasons.
  localparam logic [3:0] VF_NONE = 4'd0;
  localparam logic [3:0] VF_BAD_SYMBOL = 4'd1;
  localparam logic [3:0] VF_BAD_CHILD = 4'd2;
  localparam logic [3:0] VF_NO_ROOT = 4'd3;
  localparam logic [3:0] VF_OVER_BUDGET = 4'd4;

  // Walker state as reported by STATUS.
  localparam logic [1:0] WS_IDLE = 2'd0;
  localparam logic [1:0] WS_RUNNING = 2'd1;
  localparam logic [1:0] WS_VERDICT = 2'd2;

  // Result field widths (fixed; see doc/spec.rst "Result words").
  localparam int R_LEAF_W = 8;
  localparam int R_SUM_W = 13;
  localparam int R_STEPS_W = 6;
  localparam int R_SAMPLE_W = 19;
  localparam int R_BITS_W = 8;
  localparam int R_REPEATS_W = 8;
  localparam int R_LINCNT_W = 7;
  localparam int R_STRAY_W = 8;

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
    logic [R_SAMPLE_W-1:0] sample;
    logic [R_BITS_W-1:0] bits;
  } lin_verdict_word_t;

  typedef struct packed {
    logic [1:0] rtype;
    logic [1:0] zero_hi;
    logic [3:0] reason;
    logic [OPC_W-1:0] opcode;
    logic [19:0] zero_lo;
  } error_word_t;

  typedef struct packed {
    logic [1:0] rtype;
    logic pass;
    logic zero_hi;
    logic [3:0] reason;
    logic [7:0] node;
    logic [2:0] zero_lo;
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

  function automatic logic [CMD_W-1:0] make_lin_verdict(input logic [R_SAMPLE_W-1:0] sample,
                                                        input logic [R_BITS_W-1:0] bits);
    lin_verdict_word_t word;
    word.rtype  = RTYPE_VERDICT;
    word.status = ST_LIN_MISMATCH;
    word.sample = sample;
    word.bits   = bits;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_error(input logic [3:0] reason,
                                                  input logic [OPC_W-1:0] opcode);
    error_word_t word;
    word = '0;
    word.rtype = RTYPE_ERROR;
    word.reason = reason;
    word.opcode = opcode;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_validate(input logic pass, input logic [3:0] reason,
                                                     input logic [7:0] node,
                                                     input logic [R_SUM_W-1:0] weight);
    validate_word_t word;
    word = '0;
    word.rtype = RTYPE_VALIDATE;
    word.pass = pass;
    word.reason = reason;
    word.node = node;
    word.weight = weight;
    return word;
  endfunction

endpackage
