// trace_buf: the failure trace. Two flop buffers of NODES steps in ping-pong: one records the
// experiment in progress from the walker's trace port, the other holds the kept trace that
// READ_EXT shows; keeping an experiment swaps their roles (doc/spec.rst, "trace_buf").
module trace_buf
  import twig_seq_pkg::*;
#(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8
) (
    input logic clk,
    input logic rst_n,
    ctl_trace_if.trace ctl,
    walk_trace_if.trace walk,
    irq_evt_if.trace evt
);

  localparam int NODE_W = $clog2(NODES);
  localparam int VAL_W = (NODE_W > LABEL_W) ? NODE_W : LABEL_W;
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);
  localparam int STEP_W = $clog2(NODES + 1);
  localparam int NBUF = 2;

  // ---------------------------------------------------------------- storage
  // Entries need no reset: nothing reads an entry of a trace not kept or beyond its length.
  logic [NBUF-1:0][NODES-1:0][NODE_W-1:0] entry_node;
  logic [NBUF-1:0][NODES-1:0][X_W-1:0] entry_x;
  logic [NBUF-1:0][NODES-1:0][Y_W-1:0] entry_y;
  logic [NBUF-1:0][NODES-1:0] entry_has_y;

  // The verdict record of the kept trace. The recording buffer needs none: the walker gives
  // every verdict field with exp_end, in the cycle the record is kept or dropped.
  logic [2:0] kept_status;
  logic [VAL_W-1:0] kept_leaf;
  logic [SUM_W-1:0] kept_weight_sum;
  logic [STEP_W-1:0] kept_length;
  logic [RUN_W-1:0] kept_index;

  // ---------------------------------------------------------------- control state
  logic kept_buf_q;  // the buffer holding the kept trace; the other one records
  logic [STEP_W-1:0] wr_ptr_q;  // next entry of the recording buffer
  logic [F_MODE_W-1:0] mode_q;
  logic kept_q;
  logic frozen_q;
  logic recording_q;
  logic [1:0] seq_q;

  logic rec_buf;
  logic [F_MODE_W-1:0] mode_now;
  logic frozen_now;
  logic not_ok;
  logic keep;
  logic step_write;

  assign rec_buf = !kept_buf_q;

  // A re-arm at the edge of an exp_end comes first: the new mode judges that experiment.
  assign mode_now = ctl.mode_wr ? ctl.mode : mode_q;
  assign frozen_now = ctl.mode_wr ? 1'b0 : frozen_q;
  assign not_ok = walk.end_status != ST_OK;

  always_comb begin
    keep = 1'b0;
    if (walk.exp_end) begin
      unique case (mode_now)
        TRACE_ALL: keep = 1'b1;
        TRACE_LAST_FAIL: keep = not_ok;
        TRACE_FIRST_FAIL: keep = not_ok && !frozen_now;
        default: keep = 1'b0;
      endcase
    end
  end

  // The walker never reports more than NODES steps in one experiment; the guard keeps a stray
  // record from wrapping onto the first entry.
  assign step_write = walk.step_valid && (int'(wr_ptr_q) < NODES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_buf_q <= 1'b0;
      wr_ptr_q <= '0;
      mode_q <= TRACE_OFF;
      kept_q <= 1'b0;
      frozen_q <= 1'b0;
      recording_q <= 1'b0;
      seq_q <= '0;
    end else begin
      if (walk.exp_start) begin
        wr_ptr_q <= '0;
      end else if (step_write) begin
        wr_ptr_q <= wr_ptr_q + STEP_W'(1);
      end
      if (walk.exp_start) begin
        recording_q <= 1'b1;
      end else if (walk.exp_end) begin
        recording_q <= 1'b0;
      end
      if (ctl.mode_wr) begin
        mode_q <= ctl.mode;
      end
      // The step of an exp_end cycle is written at the same edge, into the buffer being kept.
      if (keep) begin
        kept_buf_q <= rec_buf;
        kept_q <= 1'b1;
        frozen_q <= (mode_now == TRACE_FIRST_FAIL);
        seq_q <= seq_q + 2'd1;
      end else if (ctl.mode_wr) begin
        kept_q   <= 1'b0;
        frozen_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_write) begin
      entry_node[rec_buf][wr_ptr_q[NODE_W-1:0]] <= walk.step_node;
      entry_x[rec_buf][wr_ptr_q[NODE_W-1:0]] <= walk.step_x;
      entry_y[rec_buf][wr_ptr_q[NODE_W-1:0]] <= walk.step_has_y ? walk.step_y : '0;
      entry_has_y[rec_buf][wr_ptr_q[NODE_W-1:0]] <= walk.step_has_y;
    end
    if (keep) begin
      kept_status <= walk.end_status;
      kept_leaf <= walk.end_leaf;
      kept_weight_sum <= walk.end_weight_sum;
      kept_length <= walk.end_steps;
      kept_index <= walk.end_index;
    end
  end

  // ---------------------------------------------------------------- READ_EXT view
  // Only the kept trace is shown, so a READ never sees a record in the making. Every field of an
  // absent trace, and of an entry at or above its length, reads 0.
  logic entry_in_trace;

  assign entry_in_trace = kept_q && ({1'b0, ctl.rd_index} < (NODE_W + 1)'(kept_length));

  assign ctl.mode_q = mode_q;
  assign ctl.kept = kept_q;
  assign ctl.frozen = frozen_q;
  assign ctl.recording = recording_q;
  assign ctl.seq = kept_q ? seq_q : '0;
  assign ctl.hdr_status = kept_q ? kept_status : '0;
  assign ctl.hdr_leaf = kept_q ? kept_leaf : '0;
  assign ctl.hdr_weight_sum = kept_q ? kept_weight_sum : '0;
  assign ctl.hdr_length = kept_q ? kept_length : '0;
  assign ctl.hdr_index = kept_q ? kept_index : '0;
  assign ctl.entry_valid = entry_in_trace;
  assign ctl.entry_node = entry_in_trace ? entry_node[kept_buf_q][ctl.rd_index] : '0;
  assign ctl.entry_x = entry_in_trace ? entry_x[kept_buf_q][ctl.rd_index] : '0;
  assign ctl.entry_y = entry_in_trace ? entry_y[kept_buf_q][ctl.rd_index] : '0;
  assign ctl.entry_has_y = entry_in_trace ? entry_has_y[kept_buf_q][ctl.rd_index] : '0;

  assign evt.trace_kept = keep;

endmodule
