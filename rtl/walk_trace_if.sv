// walk_trace_if: walker to trace_buf. Registered one-cycle strobes: experiment start, one record
// per step (node, symbol, response) and experiment end with the verdict fields and the index of
// the experiment in its RUN (doc/spec.rst, "walker" trace port and "trace_buf").
interface walk_trace_if #(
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

  logic exp_start;  // first cycle of an experiment
  logic step_valid;  // the cycle after a step closed
  logic [NODE_W-1:0] step_node;
  logic [X_W-1:0] step_x;
  logic [Y_W-1:0] step_y;  // 0 when has_y is 0
  logic step_has_y;  // the response came (0: TIMEOUT or BANK_ERROR after x was taken)
  logic exp_end;  // the cycle after the verdict was made
  logic [2:0] end_status;
  logic [VAL_W-1:0] end_leaf;
  logic [SUM_W-1:0] end_weight_sum;
  logic [STEP_W-1:0] end_steps;
  logic [RUN_W-1:0] end_index;  // 1 for the first experiment of its RUN

  modport walker(
      output exp_start,
      output step_valid,
      output step_node,
      output step_x,
      output step_y,
      output step_has_y,
      output exp_end,
      output end_status,
      output end_leaf,
      output end_weight_sum,
      output end_steps,
      output end_index
  );

  modport trace(
      input exp_start,
      input step_valid,
      input step_node,
      input step_x,
      input step_y,
      input step_has_y,
      input exp_end,
      input end_status,
      input end_leaf,
      input end_weight_sum,
      input end_steps,
      input end_index
  );
endinterface
