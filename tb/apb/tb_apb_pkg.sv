// tb_apb_pkg: the twig_seq_apb bench's APB4 requester and its model of the register map
// (doc/twig_seq_apb.rst), written from the specification: offsets, access types, reset values,
// error order, FIFO levels, sticky bits, counters, the threshold and the interrupt merge.
package tb_apb_pkg;

  // ---------------------------------------------------------------- register map
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_PARAMS0 = 12'h004;
  localparam logic [11:0] A_PARAMS1 = 12'h008;
  localparam logic [11:0] A_PARAMS2 = 12'h00C;
  localparam logic [11:0] A_PARAMS3 = 12'h010;
  localparam logic [11:0] A_CMD = 12'h020;
  localparam logic [11:0] A_RES = 12'h024;
  localparam logic [11:0] A_FIFO_STATUS = 12'h028;
  localparam logic [11:0] A_ERR_COUNT = 12'h02C;
  localparam logic [11:0] A_CORE_STATUS = 12'h030;
  localparam logic [11:0] A_IRQ_STATUS = 12'h034;
  localparam logic [11:0] A_IRQ_MASK = 12'h038;
  localparam logic [11:0] A_RES_THRESH = 12'h03C;

  localparam int IRQ_RES_THR = 0;
  localparam int IRQ_CMD_ROOM = 1;
  localparam int IRQ_CMD_OVF = 2;
  localparam int IRQ_RES_UNF = 3;
  localparam int IRQ_CORE = 4;

  localparam logic [31:0] ID_VALUE = 32'h5453_0200;
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;

  // ---------------------------------------------------------------- errors and time
  int unsigned error_count = 0;
  longint unsigned cycle_now = 0;

  function automatic void tb_error(string text);
    error_count++;
    $display("ERROR [cycle %0d] %s", cycle_now, text);
    if (error_count >= 20) $fatal(1, "too many errors");
  endfunction

  // Every pin of the bus and of the core's FIFO sides in one cycle, sampled at the rising edge
  // that ends it.
  typedef struct {
    logic rst_n;
    logic psel;
    logic penable;
    logic pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
    logic pready;
    logic [31:0] prdata;
    logic pslverr;
    logic irq;
    logic busy;
    logic fail;
    logic lin_alarm;
    logic core_irq;
    logic cmd_valid;
    logic cmd_ready;
    logic [31:0] cmd_data;
    logic res_valid;
    logic res_ready;
    logic [31:0] res_data;
  } sample_t;

  // ---------------------------------------------------------------- requester
  // An APB4 requester: every transfer a setup cycle and an access cycle; between transfers a
  // random number of idle cycles or none (back to back); random PPROT; PSTRB low on reads.
  class apb_requester;
    virtual tb_apb_if.requester vif;
    int idle_max;
    int back_to_back_percent;
    int unsigned transfers;

    function new(virtual tb_apb_if.requester vif);
      this.vif = vif;
      idle_max = 3;
      back_to_back_percent = 30;
      transfers = 0;
    endfunction

    // Called at a rising edge (or before the first one): drives the bus idle from this edge.
    task automatic idle(int cycles);
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      repeat (cycles) @(posedge vif.clk);
    endtask

    task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
      if ($urandom_range(99, 0) >= back_to_back_percent) idle($urandom_range(idle_max, 1));
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? data : $urandom;  // ignored on reads
      vif.pstrb <= write ? strb : 4'b0000;
      vif.pprot <= 3'($urandom_range(7, 0));
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      @(posedge vif.clk);
      rdata = vif.prdata;
      err   = vif.pslverr;
      transfers++;
      // Idle from here unless the next transfer starts at this same edge.
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                         output bit err);
      logic [31:0] unused;
      transfer(1'b1, addr, data, strb, unused, err);
    endtask

    task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit err);
      transfer(1'b0, addr, '0, 4'b0000, data, err);
    endtask

    // A setup cycle, then the access cycle driven from this edge; the caller ends it (a reset
    // in the access cycle cuts the transfer) and drives the bus idle after it.
    task automatic setup_then_access(input bit write, input logic [11:0] addr,
                                     input logic [31:0] data);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= data;
      vif.pstrb <= write ? 4'hF : 4'h0;
      vif.pprot <= 3'($urandom_range(7, 0));
      @(posedge vif.clk);
      vif.penable <= 1'b1;
    endtask
  endclass

  // ---------------------------------------------------------------- register-map model
  typedef enum {
    ACT_NONE,
    ACT_PUSH,
    ACT_POP,
    ACT_OVF,
    ACT_UNF,
    ACT_W1C,
    ACT_MASK,
    ACT_THRESH
  } action_e;

  typedef struct {
    action_e kind;
    logic [31:0] value;
  } action_t;

  class apb_reg_model;
    int cmd_depth;
    int res_depth;
    logic [31:0] params_word[4];

    bit live;  // a reset edge has been seen: the expectations hold
    logic [31:0] cmd_q[$];
    logic [31:0] res_q[$];
    bit cmd_ovf;
    bit res_unf;
    logic [15:0] ovf_count;
    logic [15:0] unf_count;
    logic [4:0] irq_mask;
    logic [7:0] res_thresh;

    // What the cycle being sampled must show, from the previous cycle.
    logic [31:0] exp_prdata;
    bit exp_pslverr;
    bit exp_irq;
    bit prev_setup;
    action_t pending;

    // Figures for the cases and the report.
    int unsigned ovf_events;
    int unsigned unf_events;
    int unsigned refused;
    int unsigned accepted;
    int unsigned reads_checked;
    int unsigned irq_cycles;
    int unsigned core_cmds;  // command words the core took
    int unsigned core_words;  // result words the core gave

    function new(int cmd_depth, int res_depth, int x_w, int y_w, int nodes, int w_w, int m, int l,
                 int k_max, int timeout_cyc, int label_w, int run_w);
      this.cmd_depth = cmd_depth;
      this.res_depth = res_depth;
      params_word[0] = {8'(w_w), 8'(nodes), 8'(y_w), 8'(x_w)};
      params_word[1] = {8'(label_w), 8'(k_max), 8'(l), 8'(m)};
      params_word[2] = {8'd0, 8'(run_w), 16'(timeout_cyc)};
      params_word[3] = {16'd0, 8'(res_depth), 8'(cmd_depth)};
      live = 0;
      ovf_events = 0;
      unf_events = 0;
      refused = 0;
      accepted = 0;
      reads_checked = 0;
      irq_cycles = 0;
      core_cmds = 0;
      core_words = 0;
      reset_state();
    endfunction

    function void reset_state();
      cmd_q.delete();
      res_q.delete();
      cmd_ovf = 0;
      res_unf = 0;
      ovf_count = '0;
      unf_count = '0;
      irq_mask = '0;
      res_thresh = 8'd1;
      exp_prdata = '0;
      exp_pslverr = 0;
      exp_irq = 0;
      prev_setup = 0;
      pending.kind = ACT_NONE;
      pending.value = '0;
    endfunction

    function logic [4:0] irq_status(bit core_irq);
      logic [4:0] status;
      status[IRQ_RES_THR] = (res_q.size() >= int'(res_thresh));
      status[IRQ_CMD_ROOM] = (cmd_q.size() < cmd_depth);
      status[IRQ_CMD_OVF] = cmd_ovf;
      status[IRQ_RES_UNF] = res_unf;
      status[IRQ_CORE] = core_irq;
      return status;
    endfunction

    function logic [31:0] fifo_status();
      logic [31:0] word;
      word = '0;
      word[7:0] = 8'(cmd_q.size());
      word[8] = (cmd_q.size() == 0);
      word[9] = (cmd_q.size() == cmd_depth);
      word[10] = cmd_ovf;
      word[23:16] = 8'(res_q.size());
      word[24] = (res_q.size() == 0);
      word[25] = (res_q.size() == res_depth);
      word[26] = res_unf;
      return word;
    endfunction

    static function bit mapped(logic [11:0] addr);
      if (addr[1:0] != 2'b00) return 0;
      return addr <= A_PARAMS3 || (addr >= A_CMD && addr <= A_RES_THRESH);
    endfunction

    static function bit read_only(logic [11:0] addr);
      return addr <= A_PARAMS3 || addr == A_RES || addr == A_FIFO_STATUS || addr == A_ERR_COUNT
          || addr == A_CORE_STATUS;
    endfunction

    // The response and the action of a transfer whose setup cycle is `s`, from the state of
    // that cycle, in the specification's order of checks.
    function void decode(sample_t s, output logic [31:0] data, output bit err, output action_t act);
      data = '0;
      err = 0;
      act.kind = ACT_NONE;
      act.value = '0;
      if (!mapped(s.paddr)) begin
        err = 1;
      end else if (s.pwrite) begin
        if (read_only(s.paddr)) begin
          err = 1;
        end else if (s.paddr == A_CMD) begin
          if (s.pstrb != 4'hF) begin
            err = 1;
          end else if (cmd_q.size() >= cmd_depth) begin
            err = 1;
            act.kind = ACT_OVF;
          end else begin
            act.kind  = ACT_PUSH;
            act.value = s.pwdata;
          end
        end else if (s.pstrb[0]) begin
          case (s.paddr)
            A_IRQ_STATUS: begin
              act.kind  = ACT_W1C;
              act.value = s.pwdata;
            end
            A_IRQ_MASK: begin
              act.kind  = ACT_MASK;
              act.value = s.pwdata;
            end
            default: begin
              if (s.pwdata[7:0] >= 8'd1 && int'(s.pwdata[7:0]) <= res_depth) begin
                act.kind  = ACT_THRESH;
                act.value = s.pwdata;
              end else begin
                err = 1;
              end
            end
          endcase
        end
      end else begin
        case (s.paddr)
          A_ID: data = ID_VALUE;
          A_PARAMS0: data = params_word[0];
          A_PARAMS1: data = params_word[1];
          A_PARAMS2: data = params_word[2];
          A_PARAMS3: data = params_word[3];
          A_CMD: err = 1;
          A_RES: begin
            if (res_q.size() == 0) begin
              err = 1;
              act.kind = ACT_UNF;
            end else begin
              data = res_q[0];
              act.kind = ACT_POP;
            end
          end
          A_FIFO_STATUS: data = fifo_status();
          A_ERR_COUNT: data = {unf_count, ovf_count};
          A_CORE_STATUS: data = {28'd0, s.core_irq, s.lin_alarm, s.fail, s.busy};
          A_IRQ_STATUS: data = {27'd0, irq_status(s.core_irq)};
          A_IRQ_MASK: data = {27'd0, irq_mask};
          default: data = {24'd0, res_thresh};
        endcase
      end
    endfunction

    function void apply(action_t act);
      case (act.kind)
        ACT_PUSH: begin
          if (cmd_q.size() >= cmd_depth) tb_error("model: an accepted CMD write finds no room");
          cmd_q.push_back(act.value);
        end
        ACT_POP: begin
          if (res_q.size() == 0) tb_error("model: an accepted RES read finds no word");
          else void'(res_q.pop_front());
        end
        ACT_OVF: begin
          cmd_ovf = 1;
          if (ovf_count != COUNT_MAX) ovf_count++;
          ovf_events++;
        end
        ACT_UNF: begin
          res_unf = 1;
          if (unf_count != COUNT_MAX) unf_count++;
          unf_events++;
        end
        ACT_W1C: begin
          // The wrapper's sticky events are transfers themselves, so none can meet this clear.
          if (act.value[IRQ_CMD_OVF]) cmd_ovf = 0;
          if (act.value[IRQ_RES_UNF]) res_unf = 0;
        end
        ACT_MASK: irq_mask = act.value[4:0];
        ACT_THRESH: res_thresh = act.value[7:0];
        default: ;
      endcase
    endfunction

    // One cycle: check what `s` shows against the expectations, then step the state through
    // the edge that ends the cycle.
    function void tick(sample_t s);
      logic [31:0] next_prdata;
      bit next_pslverr;
      bit next_irq;
      bit setup;
      bit complete;
      bit res_room;  // the result FIFO's push_ready in this cycle
      action_t next_pending;
      // Messages are formatted only on a failure: this runs every cycle.
      if (s.pready !== 1'b1) tb_error("register model: pready is not 1");
      if (live) begin
        if (s.prdata !== exp_prdata || s.pslverr !== exp_pslverr)
          tb_error($sformatf(
                   "register model: prdata %08h pslverr %0b, expected %08h %0b (paddr %03h pwrite %0b)",
                   s.prdata,
                   s.pslverr,
                   exp_prdata,
                   exp_pslverr,
                   s.paddr,
                   s.pwrite
                   ));
        if (s.irq !== exp_irq)
          tb_error($sformatf("register model: irq %0b, expected %0b", s.irq, exp_irq));
        if (s.cmd_valid !== (cmd_q.size() > 0))
          tb_error($sformatf(
                   "register model: core's cmd_valid %0b with %0d words in the command FIFO",
                   s.cmd_valid,
                   cmd_q.size()
                   ));
        if (cmd_q.size() > 0 && s.cmd_data !== cmd_q[0])
          tb_error($sformatf(
                   "register model: core's cmd_data %08h, the oldest accepted CMD word is %08h",
                   s.cmd_data,
                   cmd_q[0]
                   ));
        if (s.res_ready !== (res_q.size() < res_depth))
          tb_error($sformatf(
                   "register model: core's res_ready %0b with %0d words in the result FIFO",
                   s.res_ready,
                   res_q.size()
                   ));
        if (s.psel && s.penable && prev_setup && !s.pwrite) reads_checked++;
        if (s.irq === 1'b1) irq_cycles++;
      end
      if (s.rst_n !== 1'b1) begin
        reset_state();
        live = 1;
        return;
      end
      if (!live) return;
      next_irq = |(irq_status(s.core_irq) & irq_mask);
      setup = s.psel && !s.penable;
      complete = prev_setup && s.psel && s.penable;
      next_prdata = '0;
      next_pslverr = 0;
      next_pending.kind = ACT_NONE;
      next_pending.value = '0;
      if (setup) decode(s, next_prdata, next_pslverr, next_pending);
      // At the edge: the core takes a command word, the bus transfer completes, the core adds a
      // result word; in that order, as a FIFO pops its old head.
      res_room = res_q.size() < res_depth;
      if (s.cmd_ready && cmd_q.size() > 0) begin
        void'(cmd_q.pop_front());
        core_cmds++;
      end
      if (complete) begin
        if (exp_pslverr) refused++;
        else accepted++;
        apply(pending);
      end
      if (s.res_valid && res_room) begin
        res_q.push_back(s.res_data);
        core_words++;
      end
      exp_prdata = next_prdata;
      exp_pslverr = next_pslverr;
      exp_irq = next_irq;
      prev_setup = setup;
      pending = next_pending;
    endfunction
  endclass

endpackage
