// ctl_val_if: cmd_rx to validator. A start strobe with the budget in force, and one done strobe
// per start carrying the result that cmd_rx turns into the VALIDATE report word.
interface ctl_val_if #(
    parameter int NODES = 32,
    parameter int W_W   = 4
);
  localparam int NODE_W = $clog2(NODES);
  localparam int SUM_W = $clog2(NODES * (2 ** W_W - 1) + 1);

  logic start;  // one-cycle strobe; sent only while the validator is idle
  logic [SUM_W-1:0] budget;  // budget register of cmd_rx, held during the pass
  logic done;  // one-cycle strobe, exactly one per start
  logic pass;
  logic [3:0] reason;  // VF_* code, VF_NONE on a pass
  logic [NODE_W-1:0] node;  // first faulty node, 0 on a pass
  logic [SUM_W-1:0] weight;  // heaviest root-to-leaf path weight (pass or OVER_BUDGET), else 0

  modport ctl(
      output start,
      output budget,
      input done,
      input pass,
      input reason,
      input node,
      input weight
  );

  modport validator(
      input start,
      input budget,
      output done,
      output pass,
      output reason,
      output node,
      output weight
  );
endinterface
