// lin_solve_pkg: opcodes, field positions, codes, state encodings and result word layouts of
// lin_solve (doc/lin_solve.rst, "Command encoding" and "Result words"). Field positions are fixed
// for every supported parameter set; the parameters only narrow the legal range of a field.
package lin_solve_pkg;

  // ---------------------------------------------------------------- limits of the parameters
  localparam int N_LIMIT = 16;
  localparam int M_LIMIT = 8;
  localparam int L_LIMIT = 8;
  localparam int T_LIMIT = 32;

  // ---------------------------------------------------------------- command word
  localparam int CMD_W = 32;
  localparam int OPC_LSB = 28;
  localparam int OPC_W = 4;

  localparam logic [OPC_W-1:0] OPC_NOP = 4'h0;
  localparam logic [OPC_W-1:0] OPC_CLEAR = 4'h1;
  localparam logic [OPC_W-1:0] OPC_SET_DIM = 4'h2;
  localparam logic [OPC_W-1:0] OPC_WR_A = 4'h3;
  localparam logic [OPC_W-1:0] OPC_WR_B = 4'h4;
  localparam logic [OPC_W-1:0] OPC_WR_C = 4'h5;
  localparam logic [OPC_W-1:0] OPC_WR_D = 4'h6;
  localparam logic [OPC_W-1:0] OPC_CAPTURE = 4'h7;
  localparam logic [OPC_W-1:0] OPC_SOLVE = 4'h8;
  localparam logic [OPC_W-1:0] OPC_READ = 4'h9;
  localparam logic [OPC_W-1:0] OPC_STATUS = 4'hA;
  localparam logic [OPC_W-1:0] OPC_ABORT = 4'hB;

  // Field LSBs and widths, sized for the widest supported parameters.
  localparam int F_ROW_LSB = 16;  // WR_* row, READ index
  localparam int F_ROW_W = 5;
  localparam int F_SMASK_LSB = 0;  // WR_A, WR_C mask over state bits
  localparam int F_SMASK_W = 16;
  localparam int F_IMASK_LSB = 0;  // WR_B, WR_D mask over inputs
  localparam int F_IMASK_W = 8;
  localparam int F_DIM_N_LSB = 16;  // SET_DIM n
  localparam int F_DIM_N_W = 5;
  localparam int F_DIM_M_LSB = 8;  // SET_DIM m
  localparam int F_DIM_M_W = 4;
  localparam int F_DIM_L_LSB = 0;  // SET_DIM l
  localparam int F_DIM_L_W = 4;
  localparam int F_LEN_LSB = 0;  // CAPTURE T
  localparam int F_LEN_W = 6;
  localparam int F_TARGET_LSB = 24;  // READ target
  localparam int F_TARGET_W = 3;

  // READ targets.
  localparam logic [F_TARGET_W-1:0] RD_A = 3'd0;
  localparam logic [F_TARGET_W-1:0] RD_B = 3'd1;
  localparam logic [F_TARGET_W-1:0] RD_C = 3'd2;
  localparam logic [F_TARGET_W-1:0] RD_D = 3'd3;
  localparam logic [F_TARGET_W-1:0] RD_SAMPLE = 3'd4;
  localparam logic [F_TARGET_W-1:0] RD_DIM = 3'd5;

  // ---------------------------------------------------------------- internal widths
  localparam int LEN_W = 6;  // window length 0..32
  localparam int SAMPLE_W = 5;  // sample index 0..31
  localparam int INDEX_W = 4;  // output index or state bit
  localparam int OUT_W = 3;  // output index in the HEADER
  localparam int RANK_W = 5;  // 0..16
  localparam int DIM_N_W = 5;
  localparam int DIM_M_W = 4;
  localparam int DIM_L_W = 4;

  // ---------------------------------------------------------------- codes
  localparam int TYPE_W = 4;
  localparam logic [TYPE_W-1:0] RT_HEADER = 4'h1;
  localparam logic [TYPE_W-1:0] RT_INIT_MASK = 4'h2;
  localparam logic [TYPE_W-1:0] RT_INIT_VALUE = 4'h3;
  localparam logic [TYPE_W-1:0] RT_FINAL_MASK = 4'h4;
  localparam logic [TYPE_W-1:0] RT_FINAL_VALUE = 4'h5;
  localparam logic [TYPE_W-1:0] RT_CAPTURE = 4'h6;
  localparam logic [TYPE_W-1:0] RT_READ = 4'h7;
  localparam logic [TYPE_W-1:0] RT_STATUS = 4'h8;
  localparam logic [TYPE_W-1:0] RT_ERROR = 4'h9;

  localparam int ST_W = 3;
  localparam logic [ST_W-1:0] ST_UNIQUE = 3'd0;
  localparam logic [ST_W-1:0] ST_PARTIAL = 3'd1;
  localparam logic [ST_W-1:0] ST_INCONSISTENT = 3'd2;
  localparam logic [ST_W-1:0] ST_ABORTED = 3'd3;
  localparam logic [ST_W-1:0] ST_TIMEOUT = 3'd4;
  localparam logic [ST_W-1:0] ST_CAPTURED = 3'd5;

  localparam int ERR_W = 4;
  localparam logic [ERR_W-1:0] ERR_NONE = 4'd0;
  localparam logic [ERR_W-1:0] ERR_UNKNOWN_OP = 4'd1;
  localparam logic [ERR_W-1:0] ERR_RANGE = 4'd2;
  localparam logic [ERR_W-1:0] ERR_BUSY = 4'd3;
  localparam logic [ERR_W-1:0] ERR_NO_DIM = 4'd4;
  localparam logic [ERR_W-1:0] ERR_NO_WINDOW = 4'd5;

  // Row kinds on ls_row_if.
  localparam int KIND_W = 2;
  localparam logic [KIND_W-1:0] ROW_EQ = 2'd0;
  localparam logic [KIND_W-1:0] ROW_INIT = 2'd1;
  localparam logic [KIND_W-1:0] ROW_FINAL = 2'd2;

  // Operation state of ls_cmd, as STATUS reports it.
  typedef enum logic [1:0] {
    OP_IDLE = 2'd0,
    OP_CAPTURE = 2'd1,
    OP_SOLVE = 2'd2
  } op_state_t;

  // ---------------------------------------------------------------- result words
  typedef struct packed {
    logic [TYPE_W-1:0] rtype;
    logic [ST_W-1:0] status;
    logic [RANK_W-1:0] rank;
    logic [LEN_W-1:0] length;
    logic [SAMPLE_W-1:0] bad_sample;
    logic [OUT_W-1:0] bad_output;
    logic [5:0] zero;
  } header_word_t;

  typedef struct packed {
    logic [TYPE_W-1:0] rtype;
    logic [11:0] zero;
    logic [15:0] bits;
  } state_word_t;

  typedef struct packed {
    logic [TYPE_W-1:0] rtype;
    logic [ST_W-1:0] status;
    logic [2:0] zero_hi;
    logic [LEN_W-1:0] taken;
    logic [9:0] zero_lo;
    logic [LEN_W-1:0] length;
  } capture_word_t;

  typedef struct packed {
    logic [TYPE_W-1:0] rtype;
    logic zero_hi;
    logic [F_TARGET_W-1:0] target;
    logic [2:0] zero_lo;
    logic [F_ROW_W-1:0] index;
    logic [15:0] data;
  } read_word_t;

  typedef struct packed {
    logic [TYPE_W-1:0] rtype;
    logic [1:0] op;
    logic [LEN_W-1:0] win_len;
    logic [11:0] zero;
    logic [7:0] errors;
  } status_word_t;

  typedef struct packed {
    logic [TYPE_W-1:0] rtype;
    logic [ERR_W-1:0] reason;
    logic [OPC_W-1:0] opcode;
    logic [19:0] zero;
  } error_word_t;

  // ---------------------------------------------------------------- word builders
  function automatic logic [CMD_W-1:0] make_header(
      input logic [ST_W-1:0] status, input logic [RANK_W-1:0] rank, input logic [LEN_W-1:0] length,
      input logic [SAMPLE_W-1:0] bad_sample, input logic [OUT_W-1:0] bad_output);
    header_word_t word;
    word = '0;
    word.rtype = RT_HEADER;
    word.status = status;
    word.rank = rank;
    word.length = length;
    word.bad_sample = bad_sample;
    word.bad_output = bad_output;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_state(input logic [TYPE_W-1:0] rtype,
                                                  input logic [15:0] bits);
    state_word_t word;
    word = '0;
    word.rtype = rtype;
    word.bits = bits;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_capture(
      input logic [ST_W-1:0] status, input logic [LEN_W-1:0] taken, input logic [LEN_W-1:0] length);
    capture_word_t word;
    word = '0;
    word.rtype = RT_CAPTURE;
    word.status = status;
    word.taken = taken;
    word.length = length;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_read(input logic [F_TARGET_W-1:0] target,
                                                 input logic [F_ROW_W-1:0] index,
                                                 input logic [15:0] data);
    read_word_t word;
    word = '0;
    word.rtype = RT_READ;
    word.target = target;
    word.index = index;
    word.data = data;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_status(
      input op_state_t op, input logic [LEN_W-1:0] win_len, input logic [7:0] errors);
    status_word_t word;
    word = '0;
    word.rtype = RT_STATUS;
    word.op = op;
    word.win_len = win_len;
    word.errors = errors;
    return word;
  endfunction

  function automatic logic [CMD_W-1:0] make_error(input logic [ERR_W-1:0] reason,
                                                  input logic [OPC_W-1:0] opcode);
    error_word_t word;
    word = '0;
    word.rtype = RT_ERROR;
    word.reason = reason;
    word.opcode = opcode;
    return word;
  endfunction

endpackage
