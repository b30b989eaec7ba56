// apb_regs: AMBA APB4 completer and register file of twig_seq_apb (doc/twig_seq_apb.rst). Each
// transfer is decoded at the end of its setup cycle into a registered response and action; the
// action lands at the end of the access cycle. No wait states; prdata and pslverr are registers.
module apb_regs
  import twig_seq_apb_pkg::*;
#(
    parameter int X_W = 2,
    parameter int Y_W = 2,
    parameter int NODES = 32,
    parameter int W_W = 4,
    parameter int M = 4,
    parameter int L = 2,
    parameter int K_MAX = 4,
    parameter int TIMEOUT_CYC = 256,
    parameter int LABEL_W = 5,
    parameter int RUN_W = 8,
    parameter int CMD_DEPTH = 8,
    parameter int RES_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    // The specification ignores the protection type: every access is treated alike.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_PROT_W-1:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pslverr,
    fifo_if.producer cmd_q,
    fifo_if.consumer res_q,
    input logic core_busy,
    input logic core_fail,
    input logic core_lin_alarm,
    input logic core_irq,
    output logic irq
);

  localparam int RES_LEVEL_W = $clog2(RES_DEPTH + 1);
  localparam logic [LEVEL_FIELD_W-1:0] THRESH_MAX = LEVEL_FIELD_W'(RES_DEPTH);
  localparam logic [ERR_COUNT_W-1:0] COUNT_MAX = '1;

  // The action a transfer takes at its completion edge, decided at its setup edge. A transfer
  // refused with no side effect, and every read without one, is OP_NONE.
  typedef enum logic [2:0] {
    OP_NONE,       // no state change
    OP_CMD_PUSH,   // CMD write accepted: push the word
    OP_CMD_OVF,    // CMD write refused on a full FIFO: count it
    OP_RES_POP,    // RES read of a word: pop it
    OP_RES_UNF,    // RES read of an empty FIFO: count it
    OP_IRQ_CLEAR,  // IRQ_STATUS write: clear the sticky bits written 1
    OP_MASK_WR,    // IRQ_MASK write
    OP_THRESH_WR   // RES_THRESH write of a value in range
  } op_t;

  // ---------------------------------------------------------------- register state
  op_t op_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic pslverr_q;
  logic cmd_ovf_q;
  logic res_unf_q;
  logic [ERR_COUNT_W-1:0] ovf_count_q;
  logic [ERR_COUNT_W-1:0] unf_count_q;
  logic [IRQ_W-1:0] irq_mask_q;
  logic [RES_LEVEL_W-1:0] res_thresh_q;
  logic irq_q;

  // ---------------------------------------------------------------- register words
  logic [IRQ_W-1:0] irq_status;
  logic [APB_DATA_W-1:0] id_word;
  logic [APB_DATA_W-1:0] params0_word;
  logic [APB_DATA_W-1:0] params1_word;
  logic [APB_DATA_W-1:0] params2_word;
  logic [APB_DATA_W-1:0] params3_word;
  logic [APB_DATA_W-1:0] fifo_status_word;
  logic [APB_DATA_W-1:0] err_count_word;
  logic [APB_DATA_W-1:0] core_status_word;

  assign irq_status[IRQ_RES_THR] = (res_q.level >= res_thresh_q);
  assign irq_status[IRQ_CMD_ROOM] = cmd_q.push_ready;
  assign irq_status[IRQ_CMD_OVF] = cmd_ovf_q;
  assign irq_status[IRQ_RES_UNF] = res_unf_q;
  assign irq_status[IRQ_CORE] = core_irq;

  assign id_word = {BLOCK_ID, SPEC_MAJOR, SPEC_MINOR};
  assign params0_word = {
    PARAM_FIELD_W'(W_W), PARAM_FIELD_W'(NODES), PARAM_FIELD_W'(Y_W), PARAM_FIELD_W'(X_W)
  };
  assign params1_word = {
    PARAM_FIELD_W'(LABEL_W), PARAM_FIELD_W'(K_MAX), PARAM_FIELD_W'(L), PARAM_FIELD_W'(M)
  };
  assign params2_word = {PARAM_FIELD_W'(0), PARAM_FIELD_W'(RUN_W), TIMEOUT_FIELD_W'(TIMEOUT_CYC)};
  assign params3_word = {
    PARAM_FIELD_W'(0), PARAM_FIELD_W'(0), PARAM_FIELD_W'(RES_DEPTH), PARAM_FIELD_W'(CMD_DEPTH)
  };
  always_comb begin
    err_count_word = '0;
    err_count_word[EC_OVF_LSB+:ERR_COUNT_W] = ovf_count_q;
    err_count_word[EC_UNF_LSB+:ERR_COUNT_W] = unf_count_q;
  end

  always_comb begin
    fifo_status_word = '0;
    fifo_status_word[FS_CMD_LEVEL_LSB+:LEVEL_FIELD_W] = LEVEL_FIELD_W'(cmd_q.level);
    fifo_status_word[FS_CMD_EMPTY_BIT] = (cmd_q.level == '0);
    fifo_status_word[FS_CMD_FULL_BIT] = !cmd_q.push_ready;
    fifo_status_word[FS_CMD_OVF_BIT] = cmd_ovf_q;
    fifo_status_word[FS_RES_LEVEL_LSB+:LEVEL_FIELD_W] = LEVEL_FIELD_W'(res_q.level);
    fifo_status_word[FS_RES_EMPTY_BIT] = !res_q.pop_valid;
    fifo_status_word[FS_RES_FULL_BIT] = (res_q.level == RES_LEVEL_W'(RES_DEPTH));
    fifo_status_word[FS_RES_UNF_BIT] = res_unf_q;
  end

  always_comb begin
    core_status_word = '0;
    core_status_word[CS_BUSY_BIT] = core_busy;
    core_status_word[CS_FAIL_BIT] = core_fail;
    core_status_word[CS_LIN_ALARM_BIT] = core_lin_alarm;
    core_status_word[CS_IRQ_BIT] = core_irq;
  end

  // ---------------------------------------------------------------- setup-cycle decode
  // Checks in the specification's order: address, access type, strobes, then FIFO state and
  // value range. The FIFO decisions hold to the completion edge, since only the bus pushes the
  // command FIFO and pops the result FIFO.
  logic setup;
  logic complete;
  logic in_window;
  logic [REG_IDX_W-1:0] reg_idx;
  logic [LEVEL_FIELD_W-1:0] thresh_value;
  logic thresh_in_range;
  logic [APB_DATA_W-1:0] rd_word;
  logic decode_err;
  op_t decode_op;

  assign setup = psel && !penable;
  assign complete = psel && penable;  // pready is always high: every access cycle completes
  assign in_window = (paddr[REG_IDX_LSB-1:0] == '0)
      && (paddr[APB_ADDR_W-1:REG_IDX_LSB+REG_IDX_W] == '0);
  assign reg_idx = paddr[REG_IDX_LSB+:REG_IDX_W];
  assign thresh_value = pwdata[LEVEL_FIELD_W-1:0];
  assign thresh_in_range = (thresh_value != '0) && (thresh_value <= THRESH_MAX);

  // The word of each read-only register; the decode below answers all of them alike.
  logic [APB_DATA_W-1:0] ro_word;

  always_comb begin
    unique case (reg_idx)
      REG_ID: ro_word = id_word;
      REG_PARAMS0: ro_word = params0_word;
      REG_PARAMS1: ro_word = params1_word;
      REG_PARAMS2: ro_word = params2_word;
      REG_PARAMS3: ro_word = params3_word;
      REG_FIFO_STATUS: ro_word = fifo_status_word;
      REG_ERR_COUNT: ro_word = err_count_word;
      default: ro_word = core_status_word;
    endcase
  end

  always_comb begin
    rd_word = '0;
    decode_err = 1'b0;
    decode_op = OP_NONE;
    if (!in_window) begin
      decode_err = 1'b1;
    end else begin
      case (reg_idx)
        REG_ID, REG_PARAMS0, REG_PARAMS1, REG_PARAMS2, REG_PARAMS3, REG_FIFO_STATUS,
            REG_ERR_COUNT, REG_CORE_STATUS: begin
          decode_err = pwrite;
          rd_word = pwrite ? '0 : ro_word;
        end
        REG_CMD: begin
          if (!pwrite || pstrb != '1) begin
            decode_err = 1'b1;
          end else if (!cmd_q.push_ready) begin
            decode_err = 1'b1;
            decode_op  = OP_CMD_OVF;
          end else begin
            decode_op = OP_CMD_PUSH;
          end
        end
        REG_RES: begin
          if (pwrite) begin
            decode_err = 1'b1;
          end else if (!res_q.pop_valid) begin
            decode_err = 1'b1;
            decode_op  = OP_RES_UNF;
          end else begin
            rd_word   = res_q.pop_data;
            decode_op = OP_RES_POP;
          end
        end
        REG_IRQ_STATUS: begin
          if (!pwrite) begin
            rd_word = APB_DATA_W'(irq_status);
          end else if (pstrb[0]) begin
            decode_op = OP_IRQ_CLEAR;
          end
        end
        REG_IRQ_MASK: begin
          if (!pwrite) begin
            rd_word = APB_DATA_W'(irq_mask_q);
          end else if (pstrb[0]) begin
            decode_op = OP_MASK_WR;
          end
        end
        REG_RES_THRESH: begin
          if (!pwrite) begin
            rd_word = APB_DATA_W'(res_thresh_q);
          end else if (pstrb[0]) begin
            if (thresh_in_range) begin
              decode_op = OP_THRESH_WR;
            end else begin
              decode_err = 1'b1;
            end
          end
        end
        default: begin
          decode_err = 1'b1;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- response and actions
  logic do_push;
  logic do_pop;
  logic ovf_event;
  logic unf_event;
  logic irq_clear;
  logic ovf_clear;
  logic unf_clear;

  // op_q is OP_NONE except in the cycle after a setup cycle, so an access cycle without a
  // setup before it does nothing.
  assign do_push = complete && (op_q == OP_CMD_PUSH);
  assign do_pop = complete && (op_q == OP_RES_POP);
  assign ovf_event = complete && (op_q == OP_CMD_OVF);
  assign unf_event = complete && (op_q == OP_RES_UNF);
  assign irq_clear = complete && (op_q == OP_IRQ_CLEAR);
  assign ovf_clear = irq_clear && wdata_q[IRQ_CMD_OVF];
  assign unf_clear = irq_clear && wdata_q[IRQ_RES_UNF];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q <= OP_NONE;
      prdata_q <= '0;
      pslverr_q <= 1'b0;
      cmd_ovf_q <= 1'b0;
      res_unf_q <= 1'b0;
      ovf_count_q <= '0;
      unf_count_q <= '0;
      irq_mask_q <= '0;
      res_thresh_q <= RES_LEVEL_W'(1);
      irq_q <= 1'b0;
    end else begin
      op_q <= setup ? decode_op : OP_NONE;
      prdata_q <= setup ? rd_word : '0;
      pslverr_q <= setup && decode_err;
      // A new event at the edge of its clear keeps the bit set.
      cmd_ovf_q <= (cmd_ovf_q && !ovf_clear) || ovf_event;
      res_unf_q <= (res_unf_q && !unf_clear) || unf_event;
      if (ovf_event && ovf_count_q != COUNT_MAX) begin
        ovf_count_q <= ovf_count_q + 1'b1;
      end
      if (unf_event && unf_count_q != COUNT_MAX) begin
        unf_count_q <= unf_count_q + 1'b1;
      end
      if (complete && op_q == OP_MASK_WR) begin
        irq_mask_q <= wdata_q[IRQ_W-1:0];
      end
      if (complete && op_q == OP_THRESH_WR) begin
        res_thresh_q <= wdata_q[RES_LEVEL_W-1:0];
      end
      irq_q <= |(irq_status & irq_mask_q);
    end
  end

  // Write data of the transfer in its setup cycle; read only with an op_q that is a write.
  always_ff @(posedge clk) begin
    if (setup) begin
      wdata_q <= pwdata;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign cmd_q.push_valid = do_push;
  assign cmd_q.push_data = wdata_q;
  assign res_q.pop_ready = do_pop;

  assign pready = 1'b1;
  assign prdata = prdata_q;
  assign pslverr = pslverr_q;
  assign irq = irq_q;

endmodule
