// ctl_trace_if: cmd_rx to trace_buf. The TRACE_MODE strobe (which re-arms the trace) and the
// combinational READ_EXT view of the kept trace: its header and the entry cmd_rx names.
interface ctl_trace_if #(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8
);
  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam int STEP_W = $clog2(NODES + 1);
  localparam int MODE_W = twig_seq_pkg::F_MODE_W;

  logic mode_wr;  // one-cycle strobe (TRACE_MODE): new mode, kept and frozen cleared
  logic [MODE_W-1:0] mode;
  logic [NODE_W-1:0] rd_index;  // entry of the kept trace to show, held by cmd_rx
  logic [MODE_W-1:0] mode_q;
  logic kept;  // a whole trace is kept
  logic frozen;  // FIRST_FAIL has kept its trace
  logic recording;  // an experiment is being recorded
  logic [1:0] seq;  // traces kept, modulo 4
  logic [2:0] hdr_status;  // verdict fields of the kept trace (0 when none is kept)
  logic [VAL_W-1:0] hdr_leaf;
  logic [SUM_W-1:0] hdr_weight_sum;
  logic [STEP_W-1:0] hdr_length;
  logic [RUN_W-1:0] hdr_index;
  logic entry_valid;  // rd_index is below the kept trace's length
  logic [NODE_W-1:0] entry_node;
  logic [X_W-1:0] entry_x;
  logic [Y_W-1:0] entry_y;
  logic entry_has_y;

  modport ctl(
      output mode_wr,
      output mode,
      output rd_index,
      input mode_q,
      input kept,
      input frozen,
      input recording,
      input seq,
      input hdr_status,
      input hdr_leaf,
      input hdr_weight_sum,
      input hdr_length,
      input hdr_index,
      input entry_valid,
      input entry_node,
      input entry_x,
      input entry_y,
      input entry_has_y
  );

  modport trace(
      input mode_wr,
      input mode,
      input rd_index,
      output mode_q,
      output kept,
      output frozen,
      output recording,
      output seq,
      output hdr_status,
      output hdr_leaf,
      output hdr_weight_sum,
      output hdr_length,
      output hdr_index,
      output entry_valid,
      output entry_node,
      output entry_x,
      output entry_y,
      output entry_has_y
  );
endinterface
