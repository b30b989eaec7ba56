// tb_common_pkg: widths, the per-cycle pin sample and result-word helpers of the top-level bench.
// Storage is sized for the widest value of every parameter range; cfg holds the values the
// bench top instances the design with (its parameters), set before any class is built.
package tb_common_pkg;
  import twig_seq_pkg::*;

  localparam int X_W_MAX = 4;
  localparam int Y_W_MAX = 4;
  localparam int NODES_MAX = 32;
  localparam int M_MAX = 8;
  localparam int L_MAX = 8;
  localparam int WIN_BITS_MAX = 24;  // M*K_MAX, limited by the SET_LIN_ROW mask field
  localparam int NUM_BANKS = 2;

  // The design's parameters and the widths derived from them (doc/spec.rst, "Parameters").
  typedef struct {
    int x_w;
    int y_w;
    int nodes;
    int w_w;
    int m;
    int l;
    int k_max;
    int timeout_cyc;
    int label_w;
    int run_w;
    int node_w;
    int val_w;
    int num_resp;
    int num_sym;
    int win_bits;
  } tb_cfg_t;

  tb_cfg_t cfg;

  function automatic void set_cfg(int x_w, int y_w, int nodes, int w_w, int m, int l, int k_max,
                                  int timeout_cyc, int label_w, int run_w);
    cfg.x_w = x_w;
    cfg.y_w = y_w;
    cfg.nodes = nodes;
    cfg.w_w = w_w;
    cfg.m = m;
    cfg.l = l;
    cfg.k_max = k_max;
    cfg.timeout_cyc = timeout_cyc;
    cfg.label_w = label_w;
    cfg.run_w = run_w;
    cfg.node_w = $clog2(nodes);
    cfg.val_w = (cfg.node_w > label_w) ? cfg.node_w : label_w;
    cfg.num_resp = 1 << y_w;
    cfg.num_sym = 1 << x_w;
    cfg.win_bits = m * k_max;
  endfunction

  // All-ones masks of the actual widths of L and M.
  function automatic logic [L_MAX-1:0] l_mask();
    return L_MAX'((1 << cfg.l) - 1);
  endfunction

  function automatic logic [M_MAX-1:0] m_mask();
    return M_MAX'((1 << cfg.m) - 1);
  endfunction

  // Result sources, in the order of res_tx's round robin.
  localparam int SRC_CMD = 0;
  localparam int SRC_WALK = 1;
  localparam int SRC_LIN = 2;
  localparam int NUM_SRC = 3;

  // Every top-level pin plus the walker's and lin_chk's word streams into res_tx, as seen in
  // one cycle (sampled at the rising edge that ends the cycle).
  typedef struct packed {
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
    logic cmd_word_valid;
    logic cmd_word_ready;
    logic [31:0] cmd_word_data;
    logic walk_valid;
    logic walk_ready;
    logic [31:0] walk_data;
    logic lin_word_valid;
    logic lin_word_ready;
    logic [31:0] lin_word_data;
  } pins_t;

  // Which source a result word comes from: type 0 with status LIN_MISMATCH is lin_chk, any
  // other verdict is the walker, error, VALIDATE and STATUS words are cmd_rx.
  function automatic int word_source(logic [31:0] word);
    if (word[31:30] != RTYPE_VERDICT) return SRC_CMD;
    if (word[29:27] == ST_LIN_MISMATCH) return SRC_LIN;
    return SRC_WALK;
  endfunction

  function automatic string src_name(int src);
    case (src)
      SRC_CMD:  return "c";
      SRC_WALK: return "w";
      default:  return "l";
    endcase
  endfunction

  function automatic int src_from_name(string name);
    if (name == "c") return SRC_CMD;
    if (name == "w") return SRC_WALK;
    if (name == "l") return SRC_LIN;
    return -1;
  endfunction

  function automatic string status_name(logic [2:0] status);
    case (status)
      ST_OK: return "OK";
      ST_NO_MATCH: return "NO_MATCH";
      ST_ILLEGAL_Y: return "ILLEGAL_Y";
      ST_TIMEOUT: return "TIMEOUT";
      ST_BUDGET: return "BUDGET";
      ST_LIN_MISMATCH: return "LIN_MISMATCH";
      ST_BANK_ERROR: return "BANK_ERROR";
      default: return "SUMMARY";
    endcase
  endfunction

  // Human-readable form of a result word, for failure messages.
  function automatic string word_str(logic [31:0] word);
    case (word[31:30])
      RTYPE_VERDICT: begin
        if (word[29:27] == ST_LIN_MISMATCH)
          return $sformatf(
              "LIN_MISMATCH ij=%0d sample=%0d bits=%02h", word[26], word[25:8], word[7:0]
          );
        if (word[29:27] == ST_SUMMARY)
          return $sformatf(
              "SUMMARY completed=%0d non_ok=%0d fstat=%0d fleaf=%0d",
              word[26:19],
              word[18:11],
              word[10:8],
              word[7:0]
          );
        return $sformatf(
            "%s leaf=%0d weight=%0d steps=%0d",
            status_name(
                word[29:27]
            ),
            word[26:19],
            word[18:6],
            word[5:0]
        );
      end
      RTYPE_ERROR:
      return $sformatf("error reason=%0d opcode=%h sub=%h", word[27:24], word[23:20], word[19:16]);
      RTYPE_REPORT: begin
        if (word[29:27] == RK_VALIDATE)
          return $sformatf(
              "VALIDATE pass=%0d bank=%0d recheck=%0d reason=%0d node=%0d weight=%0d",
              word[26],
              word[25],
              word[24],
              word[23:20],
              word[17:13],
              word[12:0]
          );
        return $sformatf("READ report kind=%0d fields=%07h", word[29:27], word[26:0]);
      end
      default:
      return $sformatf(
          "STATUS AB=%0d VA=%0d VB=%0d ws=%0d repeats=%0d LA=%0d AL=%0d FL=%0d BE=%0d lincnt=%0d stray=%0d",
          word[29],
          word[28],
          word[27],
          word[26:25],
          word[24:17],
          word[16],
          word[15],
          word[14],
          word[13],
          word[12:7],
          word[6:0]
      );
    endcase
  endfunction

  // tree_bank storage arrays a case may upset (hierarchical deposit), with their index shapes.
  typedef enum {
    UP_NODE_USED,
    UP_NODE_SYNC,
    UP_NODE_SYM,
    UP_NODE_HDR_PAR,
    UP_BRANCH_KIND,
    UP_BRANCH_VALUE,
    UP_BRANCH_PAR,
    UP_SYM_WEIGHT,
    UP_SYM_WEIGHT_PAR,
    UP_YALPHA,
    UP_YALPHA_PAR,
    // The walker's own registers (wupset): a candidate's branch value, the checked copies.
    UP_W_CAND_VALUE,
    UP_W_WCOPY,
    UP_W_YCOPY
  } upset_array_e;

  typedef struct {
    upset_array_e array;
    int bank;
    int index;  // node, or symbol for the weights
    int slot;  // branch slot (response)
    int bit_index;
  } upset_t;

  function automatic string upset_name(upset_array_e array);
    case (array)
      UP_NODE_USED: return "node_used";
      UP_NODE_SYNC: return "node_sync";
      UP_NODE_SYM: return "node_sym";
      UP_NODE_HDR_PAR: return "node_hdr_par";
      UP_BRANCH_KIND: return "branch_kind";
      UP_BRANCH_VALUE: return "branch_value";
      UP_BRANCH_PAR: return "branch_par";
      UP_SYM_WEIGHT: return "sym_weight";
      UP_SYM_WEIGHT_PAR: return "sym_weight_par";
      UP_YALPHA: return "yalpha";
      UP_W_CAND_VALUE: return "walker cand_value";
      UP_W_WCOPY: return "walker wcopy";
      UP_W_YCOPY: return "walker ycopy";
      default: return "yalpha_par";
    endcase
  endfunction

  // Parity of the set bits of a vector: one GF(2) inner product.
  function automatic bit parity64(logic [63:0] bits);
    return ^bits;
  endfunction

endpackage
