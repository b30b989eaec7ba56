// tb_ls_common_pkg: the per-cycle pin sample of the lin_solve top-level bench and result-word
// helpers. Tap widths are the largest the parameters allow; the bench module zero-extends.
package tb_ls_common_pkg;

  localparam int TAP_W = 8;  // largest M and L
  localparam int STATE_W = 16;  // largest N

  // Word types (doc/lin_solve.rst, "Result words").
  localparam int T_HEADER = 1;
  localparam int T_INIT_MASK = 2;
  localparam int T_INIT_VALUE = 3;
  localparam int T_FINAL_MASK = 4;
  localparam int T_FINAL_VALUE = 5;
  localparam int T_CAPTURE = 6;
  localparam int T_READ = 7;
  localparam int T_STATUS = 8;
  localparam int T_ERROR = 9;

  // Every top-level pin in one cycle, sampled at the rising edge that ends it.
  typedef struct packed {
    logic rst_n;
    logic cmd_valid;
    logic cmd_ready;
    logic [31:0] cmd_data;
    logic res_valid;
    logic res_ready;
    logic [31:0] res_data;
    logic lin_valid;
    logic [TAP_W-1:0] lin_u;
    logic [TAP_W-1:0] lin_y;
    logic busy;
  } pins_t;

  // What the bench drives in the next cycle. The host, the tap stream and the res sink each
  // own their fields; the bench module puts them on the pins one time unit after the edge.
  class tb_ls_drive;
    bit rst_n;
    bit cmd_valid;
    logic [31:0] cmd_data;
    byte cmd_kind;  // "n" accepted, no reply; "r" gives a reply; "o" starts an operation
    bit res_ready;
    bit lin_valid;
    logic [TAP_W-1:0] lin_u;
    logic [TAP_W-1:0] lin_y;
  endclass

  // Operation words (CAPTURE and the SOLVE group) and ls_cmd's replies keep their order within
  // each class; between the classes the order follows res's arbitration.
  function automatic bit is_operation_word(logic [31:0] word);
    return word[31:28] >= T_HEADER && word[31:28] <= T_CAPTURE;
  endfunction

  function automatic bit is_reply_word(logic [31:0] word);
    return word[31:28] >= T_READ && word[31:28] <= T_ERROR;
  endfunction

  function automatic string status_name(int code);
    case (code)
      0: return "UNIQUE";
      1: return "PARTIAL";
      2: return "INCONSISTENT";
      3: return "ABORTED";
      4: return "TIMEOUT";
      5: return "CAPTURED";
      default: return "status?";
    endcase
  endfunction

  // Human-readable form of a result word, for the log and failure messages.
  function automatic string word_str(logic [31:0] word);
    case (int'(word[31:28]))
      T_HEADER:
      return $sformatf(
          "HEADER %s rank=%0d T=%0d sample=%0d out=%0d",
          status_name(
              word[27:25]
          ),
          word[24:20],
          word[19:14],
          word[13:9],
          word[8:6]
      );
      T_INIT_MASK: return $sformatf("INIT_MASK %04h", word[15:0]);
      T_INIT_VALUE: return $sformatf("INIT_VALUE %04h", word[15:0]);
      T_FINAL_MASK: return $sformatf("FINAL_MASK %04h", word[15:0]);
      T_FINAL_VALUE: return $sformatf("FINAL_VALUE %04h", word[15:0]);
      T_CAPTURE:
      return $sformatf(
          "CAPTURE %s taken=%0d T=%0d", status_name(word[27:25]), word[21:16], word[5:0]
      );
      T_READ:
      return $sformatf("READ target=%0d index=%0d data=%04h", word[26:24], word[20:16], word[15:0]);
      T_STATUS:
      return $sformatf("STATUS op=%0d winlen=%0d errors=%0d", word[27:26], word[25:20], word[7:0]);
      T_ERROR: return $sformatf("ERROR reason=%0d opcode=%h", word[27:24], word[23:20]);
      default: return "type?";
    endcase
  endfunction

endpackage
