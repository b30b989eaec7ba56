// tb_twig_seq_apb: bench of twig_seq_apb. An APB4 requester plays one case (+test=<name>) with
// core vectors from the model (+vec=<folder>); a register-map model checks every cycle's
// response, irq and FIFO sides; a Mealy target and a lin tap drive the core's other ports.
module tb_twig_seq_apb #(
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
);
  import tb_common_pkg::*;
  import tb_target_pkg::*;
  import tb_apb_pkg::*;

  localparam int CLK_HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 4;
  localparam longint unsigned DEFAULT_MAX_CYCLES = 2_000_000;
  localparam int POLL_LIMIT = 20_000;  // polls of one wait before it gives up
  localparam logic [31:0] NOP_WORD = 32'h0000_0000;

  logic clk;
  longint unsigned max_cycles;

  tb_apb_if bus (.clk(clk));

  logic x_valid;
  logic x_ready;
  logic [X_W-1:0] x_data;
  logic y_valid;
  logic y_ready;
  logic [Y_W-1:0] y_data;
  logic lin_valid;
  logic [L-1:0] lin_u;
  logic [M-1:0] lin_y;
  logic lin_rec_valid;
  logic [L-1:0] lin_rec_u;
  logic lin_rec_checked;
  logic lin_rec_mismatch;
  logic lin_alarm;
  logic busy;
  logic fail;
  logic irq;

  twig_seq_apb #(
      .X_W(X_W),
      .Y_W(Y_W),
      .NODES(NODES),
      .W_W(W_W),
      .M(M),
      .L(L),
      .K_MAX(K_MAX),
      .TIMEOUT_CYC(TIMEOUT_CYC),
      .LABEL_W(LABEL_W),
      .RUN_W(RUN_W),
      .CMD_DEPTH(CMD_DEPTH),
      .RES_DEPTH(RES_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .paddr(bus.paddr),
      .pwdata(bus.pwdata),
      .pstrb(bus.pstrb),
      .pprot(bus.pprot),
      .pready(bus.pready),
      .prdata(bus.prdata),
      .pslverr(bus.pslverr),
      .x_valid(x_valid),
      .x_ready(x_ready),
      .x_data(x_data),
      .y_valid(y_valid),
      .y_ready(y_ready),
      .y_data(y_data),
      .lin_valid(lin_valid),
      .lin_u(lin_u),
      .lin_y(lin_y),
      .lin_rec_valid(lin_rec_valid),
      .lin_rec_u(lin_rec_u),
      .lin_rec_checked(lin_rec_checked),
      .lin_rec_mismatch(lin_rec_mismatch),
      .lin_alarm(lin_alarm),
      .busy(busy),
      .fail(fail),
      .irq(irq)
  );

  bind twig_seq_apb apb_protocol_chk u_apb_protocol_chk (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq)
  );

  apb_requester req;
  apb_reg_model regs;
  tb_target target;

  // Expected result words, oldest first, and expected lin_chk records {alarm, u, mismatch,
  // checked}.
  logic [31:0] expected_words[$];
  logic [L+2:0] expected_recs[$];
  int unsigned words_checked;
  int unsigned recs_checked;
  string test_name;
  string vec_dir;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PERIOD) clk = ~clk;
  end

  function automatic sample_t sample_pins();
    sample_t s;
    s.rst_n = bus.rst_n;
    s.psel = bus.psel;
    s.penable = bus.penable;
    s.pwrite = bus.pwrite;
    s.paddr = bus.paddr;
    s.pwdata = bus.pwdata;
    s.pstrb = bus.pstrb;
    s.pready = bus.pready;
    s.prdata = bus.prdata;
    s.pslverr = bus.pslverr;
    s.irq = irq;
    s.busy = busy;
    s.fail = fail;
    s.lin_alarm = lin_alarm;
    // The core's own pins, as the bench sees them behind the FIFOs.
    s.core_irq = dut.u_core.irq;
    s.cmd_valid = dut.u_core.cmd_valid;
    s.cmd_ready = dut.u_core.cmd_ready;
    s.cmd_data = dut.u_core.cmd_data;
    s.res_valid = dut.u_core.res_valid;
    s.res_ready = dut.u_core.res_ready;
    s.res_data = dut.u_core.res_data;
    return s;
  endfunction

  // Every rising edge: the register model and the peers see the cycle that just ended and
  // compute what the next cycle must show or is driven with. A task forked from the test
  // program, as the requester's tasks are, so both sample the same values at an edge.
  task automatic cycle_loop();
    sample_t s;
    pins_t   peer;
    forever begin
      @(posedge clk);
      cycle_now++;
      if (cycle_now > max_cycles)
        $fatal(1, "watchdog: %0d cycles without the case ending", max_cycles);
      s = sample_pins();
      regs.tick(s);
      peer = '0;
      peer.rst_n = bus.rst_n;
      peer.x_valid = x_valid;
      peer.x_ready = x_ready;
      peer.x_data = X_W_MAX'(x_data);
      peer.y_valid = y_valid;
      peer.y_ready = y_ready;
      target.tick(peer, cycle_now);
      x_ready <= target.x_ready_next;
      y_valid <= target.y_valid_next;
      y_data  <= Y_W'(target.y_data_next);
      if (bus.rst_n && lin_rec_valid) begin
        if (expected_recs.size() == 0) begin
          tb_error("lin_chk record with none expected");
        end else begin
          automatic logic [L+2:0] rec = expected_recs.pop_front();
          if (lin_rec_checked !== rec[0] || lin_rec_mismatch !== rec[1] || lin_alarm !== rec[L+2]
            || (rec[0] && lin_rec_u !== rec[L+1:2]))
            tb_error($sformatf(
                     "lin record checked %0b mismatch %0b u %0h alarm %0b, expected %0b %0b %0h %0b",
                     lin_rec_checked,
                     lin_rec_mismatch,
                     lin_rec_u,
                     lin_alarm,
                     rec[0],
                     rec[1],
                     rec[L+1:2],
                     rec[L+2]
                     ));
          recs_checked++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------- bus helpers
  task automatic rd(input logic [11:0] addr, output logic [31:0] data, output bit err);
    req.read(addr, data, err);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                    output bit err);
    req.write(addr, data, strb, err);
  endtask

  function automatic void expect_that(bit ok, string text);
    if (!ok) tb_error(text);
  endfunction

  task automatic wr_ok(input logic [11:0] addr, input logic [31:0] data);
    bit err;
    wr(addr, data, 4'hF, err);
    expect_that(!err, $sformatf("write of %08h to %03h refused", data, addr));
  endtask

  task automatic rd_value(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    rd(addr, data, err);
    expect_that(!err, $sformatf("read of %03h refused", addr));
  endtask

  // One command word into CMD; a write refused on a full FIFO is retried (the model has
  // checked the refusal, the overflow count and the flag).
  task automatic send_cmd(input logic [31:0] word);
    bit err;
    int tries;
    tries = 0;
    do begin
      wr(A_CMD, word, 4'hF, err);
      tries++;
      if (tries > POLL_LIMIT) $fatal(1, "CMD write of %08h refused %0d times", word, tries);
    end while (err);
  endtask

  // Pops one word from RES and checks it against the oldest expected word.
  task automatic pop_word();
    logic [31:0] word;
    bit err;
    rd(A_RES, word, err);
    if (err) begin
      tb_error("RES read refused while FIFO_STATUS showed a word");
    end else if (expected_words.size() == 0) begin
      tb_error($sformatf("result word %08h with none expected", word));
    end else begin
      automatic logic [31:0] want = expected_words.pop_front();
      expect_that(word === want, $sformatf("result word %08h, expected %08h", word, want));
      words_checked++;
    end
  endtask

  // Drains `count` expected words by polling FIFO_STATUS and reading RES.
  task automatic drain_polled(int count);
    logic [31:0] status;
    int polls;
    int level;
    polls = 0;
    while (count > 0) begin
      rd_value(A_FIFO_STATUS, status);
      level = int'(status[23:16]);
      for (int i = 0; i < level && count > 0; i++) begin
        pop_word();
        count--;
      end
      polls++;
      if (polls > POLL_LIMIT)
        $fatal(
            1,
            "%0d result words still expected after %0d polls (FIFO_STATUS %08h)",
            count,
            polls,
            status
        );
    end
  endtask

  // Drains every expected word by interrupt: RES_THR masked in at a threshold, the handler
  // reads RES while IRQ_STATUS shows it, and lowers the threshold to 1 once the core is idle.
  task automatic drain_by_irq(int thresh);
    logic [31:0] value;
    int waited;
    wr_ok(A_RES_THRESH, 32'(thresh));
    wr_ok(A_IRQ_MASK, 32'(1 << IRQ_RES_THR));
    waited = 0;
    while (expected_words.size() > 0) begin
      req.idle(1);
      if (irq === 1'b1) begin
        rd_value(A_IRQ_STATUS, value);
        while (value[IRQ_RES_THR] && expected_words.size() > 0) begin
          pop_word();
          rd_value(A_IRQ_STATUS, value);
        end
        waited = 0;
      end else if (++waited % 64 == 0) begin
        rd_value(A_CORE_STATUS, value);
        if (!value[0]) wr_ok(A_RES_THRESH, 32'd1);
        if (waited > 64 * POLL_LIMIT) $fatal(1, "no interrupt for %0d cycles", waited);
      end
    end
    wr_ok(A_IRQ_MASK, 32'd0);
    wr_ok(A_RES_THRESH, 32'd1);
  endtask

  task automatic reset_dut(int cycles);
    req.idle(0);
    bus.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    bus.rst_n <= 1'b1;
    expected_words.delete();
    expected_recs.delete();
    target.responses.delete();
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------- vectors
  typedef struct {
    string op;
    logic [31:0] arg[6];
  } vec_line_t;

  function automatic void load_vectors(string name, ref vec_line_t lines[$]);
    int fd;
    string text;
    string path;
    int next_state[];
    int output_of[];
    int states;
    int inputs;
    path = {vec_dir, "/", name};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    states = 0;
    inputs = 0;
    while ($fgets(
        text, fd
    )) begin
      vec_line_t line;
      string op;
      int fields;
      logic [31:0] a[6];
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      // Comments end the line; a final "#" makes the scan stop there rather than at the end of
      // the string, so it returns the number of fields read.
      for (int i = 0; i < text.len(); i++)
      if (text[i] == "#" || text[i] == "\n") begin
        text = text.substr(0, i - 1);
        break;
      end
      text   = {text, " #"};
      fields = $sscanf(text, "%s %h %h %h %h %h %h", op, a[0], a[1], a[2], a[3], a[4], a[5]);
      if (fields < 1) $fatal(1, "%s: unparsed line '%s'", path, text);
      line.op  = op;
      line.arg = a;
      if (op == "mealy") begin
        if (fields != 5) $fatal(1, "%s: unparsed line '%s'", path, text);
        states = (int'(a[0]) + 1 > states) ? int'(a[0]) + 1 : states;
        inputs = (int'(a[1]) + 1 > inputs) ? int'(a[1]) + 1 : inputs;
        next_state = new[states * 16] (next_state);
        output_of = new[states * 16] (output_of);
        next_state[a[0]*16+a[1]] = int'(a[2]);
        output_of[a[0]*16+a[1]] = int'(a[3]);
        continue;
      end
      if ((op == "cmd" || op == "res" || op == "init") && fields != 2
          || op == "lin" && fields != 7 || op == "read" && fields != 2)
        $fatal(1, "%s: unparsed line '%s'", path, text);
      if (!(op inside {"cmd", "res", "init", "lin", "read", "wait", "flood", "reset", "end"}))
        $fatal(1, "%s: unknown op in '%s'", path, text);
      lines.push_back(line);
    end
    $fclose(fd);
    if (lines.size() == 0 || lines[lines.size()-1].op != "end") $fatal(1, "%s: no end line", path);
    if (states > 0) begin
      int next_tab[] = new[states * inputs];
      int out_tab [] = new[states * inputs];
      for (int s = 0; s < states; s++)
      for (int x = 0; x < inputs; x++) begin
        next_tab[s*inputs+x] = next_state[s*16+x];
        out_tab[s*inputs+x]  = output_of[s*16+x];
      end
      target.set_table(states, inputs, states, next_tab, out_tab);
    end
  endfunction

  // Plays one vector file; `wait` drains by polling, or by interrupt with irq_thresh > 0;
  // `flood` writes flood_words NOPs into CMD without retry.
  task automatic play(string name, int irq_thresh, int flood_words);
    vec_line_t lines[$];
    int index;
    load_vectors(name, lines);
    index = 0;
    while (lines[index].op != "end") begin
      automatic vec_line_t line = lines[index];
      case (line.op)
        "cmd":   send_cmd(line.arg[0]);
        "res":   expected_words.push_back(line.arg[0]);
        "init":  target.set_state(int'(line.arg[0]));
        "read":  drain_polled(int'(line.arg[0]));
        "reset": reset_dut(RESET_CYCLES);
        "flood": flood(flood_words);
        "lin": begin
          // Consecutive lin lines are samples in consecutive cycles.
          while (lines[index].op == "lin" || lines[index].op == "res") begin
            if (lines[index].op == "res") begin
              expected_words.push_back(lines[index].arg[0]);
            end else begin
              @(posedge clk);
              lin_valid <= 1'b1;
              lin_u <= L'(lines[index].arg[0]);
              lin_y <= M'(lines[index].arg[1]);
              expected_recs.push_back({
                                      lines[index].arg[5][0],
                                      L'(lines[index].arg[4]),
                                      lines[index].arg[3][0],
                                      lines[index].arg[2][0]
                                      });
            end
            index++;
          end
          @(posedge clk);
          lin_valid <= 1'b0;
          index--;
        end
        default: begin  // wait
          if (irq_thresh > 0) drain_by_irq(irq_thresh);
          else drain_polled(expected_words.size());
          repeat (4) @(posedge clk);
          expect_that(expected_recs.size() == 0, $sformatf(
                      "%0d lin_chk records never came", expected_recs.size()));
        end
      endcase
      index++;
    end
  endtask

  // ---------------------------------------------------------------- case pieces
  task automatic flood(int words);
    int unsigned ovf_start;
    ovf_start = regs.ovf_events;
    if (words > 1000) req.back_to_back_percent = 100;
    for (int i = 0; i < words; i++) begin
      bit err;
      wr(A_CMD, NOP_WORD | 32'($urandom_range(32'h0FFF_FFFF, 0)), 4'hF, err);
    end
    @(posedge clk);
    expect_that(regs.ovf_events - ovf_start >= 1, "the flood of CMD found no full FIFO");
    $display("flood: %0d CMD writes, %0d refused as full", words, regs.ovf_events - ovf_start);
    check_sticky(IRQ_CMD_OVF, 12'd10);
  endtask

  task automatic check_sticky(int bit_index, logic [11:0] fifo_bit);
    logic [31:0] value;
    rd_value(A_IRQ_STATUS, value);
    expect_that(value[bit_index], $sformatf("IRQ_STATUS bit %0d not set", bit_index));
    rd_value(A_FIFO_STATUS, value);
    expect_that(value[fifo_bit], $sformatf("FIFO_STATUS bit %0d not set", fifo_bit));
    // Masked in: irq rises; cleared by W1C: irq falls (the model checks every cycle's irq).
    wr_ok(A_IRQ_MASK, 32'(1 << bit_index));
    repeat (3) @(posedge clk);
    expect_that(irq === 1'b1, "irq low with the sticky source masked in");
    wr_ok(A_IRQ_STATUS, 32'(1 << bit_index));
    repeat (3) @(posedge clk);
    expect_that(irq === 1'b0, "irq high after the W1C");
    rd_value(A_IRQ_STATUS, value);
    expect_that(!value[bit_index], $sformatf("IRQ_STATUS bit %0d set after W1C", bit_index));
    wr_ok(A_IRQ_MASK, 32'd0);
  endtask

  task automatic case_customer();
    play("customer.vec", 0, 0);
  endtask

  task automatic case_quiet_irq();
    play("quiet.vec", (RES_DEPTH < 3) ? RES_DEPTH : 3, 0);
    expect_that(regs.irq_cycles > 0, "irq never rose");
  endtask

  task automatic case_cmd_overflow(int flood_words);
    logic [31:0] value;
    play("stall.vec", 0, flood_words);
    rd_value(A_ERR_COUNT, value);
    expect_that(value[15:0] == regs.ovf_count, "ERR_COUNT.OVF_COUNT");
  endtask

  task automatic underflow(int reads, bit back_to_back);
    logic [31:0] data;
    bit err;
    int saved;
    saved = req.back_to_back_percent;
    if (back_to_back) req.back_to_back_percent = 100;
    for (int i = 0; i < reads; i++) begin
      rd(A_RES, data, err);
      if (!err || data !== '0) tb_error("RES read of an empty FIFO not refused with data 0");
    end
    req.back_to_back_percent = saved;
  endtask

  task automatic case_res_underflow();
    logic [31:0] value;
    underflow(5, 1'b0);
    underflow(5, 1'b1);
    rd_value(A_ERR_COUNT, value);
    expect_that(value == 32'h000A_0000, $sformatf("ERR_COUNT %08h, expected 000A0000", value));
    check_sticky(IRQ_RES_UNF, 12'd26);
    rd_value(A_ERR_COUNT, value);
    expect_that(value == 32'h000A_0000, "ERR_COUNT changed by a W1C");
  endtask

  task automatic case_err_saturate();
    logic [31:0] value;
    underflow(65540, 1'b1);
    rd_value(A_ERR_COUNT, value);
    expect_that(value[31:16] == COUNT_MAX, $sformatf("UNF_COUNT %04h not saturated", value[31:16]));
    // Enough writes that at least 65,536 of them find the stalled core's FIFO full.
    case_cmd_overflow(65540 + CMD_DEPTH);
    rd_value(A_ERR_COUNT, value);
    expect_that(value == 32'hFFFF_FFFF, $sformatf("ERR_COUNT %08h, both counts saturate", value));
  endtask

  // Every register's reset value and access type.
  task automatic case_reg_access();
    logic [31:0] value;
    bit err;
    logic [11:0] addrs[$];
    logic [11:0] ro[$];
    if (X_W == 2 && Y_W == 2 && NODES == 32 && W_W == 4 && M == 4 && L == 2 && K_MAX == 4
        && TIMEOUT_CYC == 256 && LABEL_W == 5 && RUN_W == 8 && CMD_DEPTH == 8 && RES_DEPTH == 16)
    begin
      // The specification's reset values at the defaults, typed in from its table.
      logic [31:0] table_value[13] = '{
          32'h5453_0200,
          32'h0420_0202,
          32'h0504_0204,
          32'h0008_0100,
          32'h0000_1008,
          32'h0,
          32'h0,
          32'h0100_0100,
          32'h0,
          32'h0,
          32'h0000_0002,
          32'h0,
          32'h0000_0001
      };
      logic [11:0] table_addr[13] = '{
          A_ID,
          A_PARAMS0,
          A_PARAMS1,
          A_PARAMS2,
          A_PARAMS3,
          A_CMD,
          A_RES,
          A_FIFO_STATUS,
          A_ERR_COUNT,
          A_CORE_STATUS,
          A_IRQ_STATUS,
          A_IRQ_MASK,
          A_RES_THRESH
      };
      for (int i = 0; i < 13; i++) begin
        if (table_addr[i] == A_CMD || table_addr[i] == A_RES) continue;
        rd(table_addr[i], value, err);
        expect_that(!err && value == table_value[i], $sformatf(
                    "reset value of %03h: %08h err %0b, the specification says %08h",
                    table_addr[i],
                    value,
                    err,
                    table_value[i]
                    ));
      end
    end
    // Every mapped register read (the model checks each value), twice in random order.
    addrs = '{
        A_ID,
        A_PARAMS0,
        A_PARAMS1,
        A_PARAMS2,
        A_PARAMS3,
        A_FIFO_STATUS,
        A_ERR_COUNT,
        A_CORE_STATUS,
        A_IRQ_STATUS,
        A_IRQ_MASK,
        A_RES_THRESH
    };
    repeat (2) begin
      addrs.shuffle();
      foreach (addrs[i]) rd_value(addrs[i], value);
    end
    // Writes to the read-only registers: refused, value unchanged (read back).
    ro = '{
        A_ID,
        A_PARAMS0,
        A_PARAMS1,
        A_PARAMS2,
        A_PARAMS3,
        A_RES,
        A_FIFO_STATUS,
        A_ERR_COUNT,
        A_CORE_STATUS
    };
    foreach (ro[i]) begin
      wr(ro[i], $urandom, 4'($urandom_range(15, 0)), err);
      expect_that(err, $sformatf("write to read-only %03h not refused", ro[i]));
      if (ro[i] != A_RES) rd_value(ro[i], value);
    end
    // Read of the write-only CMD.
    rd(A_CMD, value, err);
    expect_that(err && value == '0, "read of CMD not refused with data 0");
    // Unmapped offsets, reads and writes.
    addrs = '{12'h014, 12'h018, 12'h01C, 12'h040, 12'h044, 12'h3FC, 12'h800, 12'hFFC};
    repeat (8) addrs.push_back(12'h040 + 12'($urandom_range(32'h3EF, 0) << 2));
    foreach (addrs[i]) begin
      rd(addrs[i], value, err);
      expect_that(err && value == '0, $sformatf("read of unmapped %03h not refused", addrs[i]));
      wr(addrs[i], $urandom, 4'hF, err);
      expect_that(err, $sformatf("write to unmapped %03h not refused", addrs[i]));
    end
    // Misaligned addresses of every mapped register.
    for (int offset = 0; offset <= 12'h03C; offset += 4) begin
      for (int low = 1; low < 4; low++) begin
        rd(12'(offset + low), value, err);
        expect_that(err, $sformatf("misaligned read %03h not refused", offset + low));
        wr(12'(offset + low), 32'($urandom_range(32'h0FFF_FFFF, 0)), 4'hF, err);
        expect_that(err, $sformatf("misaligned write %03h not refused", offset + low));
      end
    end
    // Partial PSTRB to CMD: refused, not pushed, not counted.
    for (int strb = 0; strb < 15; strb++) begin
      wr(A_CMD, 32'($urandom_range(32'h0FFF_FFFF, 0)), 4'(strb), err);
      expect_that(err, $sformatf("CMD write with pstrb %04b not refused", strb));
    end
    rd_value(A_ERR_COUNT, value);
    expect_that(value == '0, "a partial CMD write was counted");
    // RES_THRESH: out of range refused, pstrb[0] = 0 ignored, upper bits ignored.
    wr(A_RES_THRESH, 32'd0, 4'hF, err);
    expect_that(err, "RES_THRESH 0 not refused");
    wr(A_RES_THRESH, 32'(RES_DEPTH + 1), 4'hF, err);
    expect_that(err, "RES_THRESH above RES_DEPTH not refused");
    wr(A_RES_THRESH, 32'h0000_00FF, 4'h1, err);
    expect_that(err, "RES_THRESH 255 not refused");
    wr(A_RES_THRESH, 32'h0000_0000, 4'hE, err);
    expect_that(!err, "RES_THRESH write with pstrb[0] = 0 refused");
    wr(A_RES_THRESH, 32'hFFFF_FF00 | 32'(RES_DEPTH), 4'h1, err);
    expect_that(!err, "RES_THRESH = RES_DEPTH refused");
    rd_value(A_RES_THRESH, value);
    expect_that(value == 32'(RES_DEPTH), "RES_THRESH not loaded");
    // IRQ_MASK: pstrb[0] = 0 ignored, upper bits ignored.
    wr(A_IRQ_MASK, 32'hFFFF_FFFF, 4'hE, err);
    expect_that(!err, "IRQ_MASK write refused");
    wr(A_IRQ_MASK, 32'hFFFF_FFE0, 4'hF, err);
    wr(A_IRQ_MASK, 32'h0000_001F, 4'h1, err);
    rd_value(A_IRQ_MASK, value);
    expect_that(value == 32'h1F, "IRQ_MASK not loaded");
    // IRQ_STATUS: 1s to the level bits do nothing; CMD_ROOM stays.
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, err);
    expect_that(!err, "IRQ_STATUS W1C refused");
    rd_value(A_IRQ_STATUS, value);
    expect_that(value[IRQ_CMD_ROOM], "CMD_ROOM cleared by a write");
    wr(A_IRQ_MASK, 32'h0, 4'hF, err);
    // Full CMD writes of NOPs go to the core; nothing comes back.
    repeat (4) send_cmd(32'($urandom_range(32'h0FFF_FFFF, 0)));
    repeat (20) @(posedge clk);
    rd_value(A_FIFO_STATUS, value);
    expect_that(value == 32'h0100_0100, $sformatf("FIFO_STATUS %08h after NOPs", value));
  endtask

  // The STATUS command of status.vec and its word.
  task automatic status_pair(output logic [31:0] cmd_word, output logic [31:0] res_word);
    vec_line_t lines[$];
    int found;
    load_vectors("status.vec", lines);
    found = 0;
    foreach (lines[i]) begin
      if (lines[i].op == "res") begin
        res_word = lines[i].arg[0];
        found |= 1;
      end
      if (lines[i].op == "cmd") begin
        cmd_word = lines[i].arg[0];
        found |= 2;
      end
    end
    if (found != 3) $fatal(1, "status.vec: no res and cmd line");
  endtask

  task automatic wait_res_level(int level);
    logic [31:0] value;
    int polls = 0;
    do begin
      rd_value(A_FIFO_STATUS, value);
      if (++polls > POLL_LIMIT) $fatal(1, "RES_LEVEL never reached %0d", level);
    end while (int'(value[23:16]) < level);
  endtask

  // The threshold interrupt at every level 1..RES_DEPTH.
  task automatic case_thresh_levels();
    logic [31:0] status_cmd;
    logic [31:0] status_word;
    logic [31:0] value;
    status_pair(status_cmd, status_word);
    wr_ok(A_IRQ_MASK, 32'(1 << IRQ_RES_THR));
    for (int thresh = 1; thresh <= RES_DEPTH; thresh++) begin
      wr_ok(A_RES_THRESH, 32'(thresh));
      for (int level = 1; level <= thresh; level++) begin
        expected_words.push_back(status_word);
        send_cmd(status_cmd);
        wait_res_level(level);
        rd_value(A_IRQ_STATUS, value);
        expect_that(value[IRQ_RES_THR] == (level >= thresh), $sformatf(
                    "RES_THR %0b at level %0d, threshold %0d", value[IRQ_RES_THR], level, thresh));
        repeat (2) @(posedge clk);
        expect_that(irq === (level >= thresh), $sformatf(
                    "irq %0b at level %0d, threshold %0d", irq, level, thresh));
      end
      // Reading RES below the threshold clears the source.
      for (int level = thresh; level > 0; level--) pop_word();
      repeat (2) @(posedge clk);
      expect_that(irq === 1'b0, $sformatf("irq high with RES empty, threshold %0d", thresh));
    end
    wr_ok(A_IRQ_MASK, 32'd0);
  endtask

  // W1C next to new events: the same edge cannot arise on the bus (doc/twig_seq_apb.rst,
  // "Interrupt"), so the nearest edges: an event at one completion edge and its clear at the
  // next (back to back), a clear and a new event back to back, and 1s written to level bits.
  task automatic case_w1c_edge();
    logic [31:0] value;
    bit err;
    int saved;
    saved = req.back_to_back_percent;
    req.back_to_back_percent = 100;
    wr_ok(A_IRQ_MASK, 32'h0C);
    underflow(1, 1'b1);
    wr_ok(A_IRQ_STATUS, 32'h08);
    rd_value(A_IRQ_STATUS, value);
    expect_that(!value[IRQ_RES_UNF], "RES_UNF set after event then W1C back to back");
    wr_ok(A_IRQ_STATUS, 32'h08);
    underflow(1, 1'b1);
    rd_value(A_IRQ_STATUS, value);
    expect_that(value[IRQ_RES_UNF], "RES_UNF clear after W1C then event back to back");
    // W1C with pstrb[0] = 0 clears nothing.
    wr(A_IRQ_STATUS, 32'h0C, 4'hE, err);
    rd_value(A_IRQ_STATUS, value);
    expect_that(value[IRQ_RES_UNF], "RES_UNF cleared by a write with pstrb[0] = 0");
    // Both sticky bits cleared at one edge.
    wr_ok(A_IRQ_STATUS, 32'h0C);
    rd_value(A_IRQ_STATUS, value);
    expect_that(value[3:2] == 2'b00, "sticky bits left after W1C of both");
    req.back_to_back_percent = saved;
    // A level source under W1C: CMD_ROOM and RES_THR stay as their conditions say.
    wr_ok(A_IRQ_MASK, 32'h03);
    repeat (3) @(posedge clk);
    expect_that(irq === 1'b1, "irq low with CMD_ROOM masked in");
    wr_ok(A_IRQ_STATUS, 32'h13);
    repeat (3) @(posedge clk);
    expect_that(irq === 1'b1, "a W1C cleared a level source");
    wr_ok(A_IRQ_MASK, 32'h00);
  endtask

  // Reset in operation: in the middle of a RUN, and with a transfer cut between its setup and
  // its access cycle, with both FIFOs holding words.
  task automatic case_reset_in_op();
    logic [31:0] status_cmd;
    logic [31:0] status_word;
    logic [31:0] value;
    play("reset_run.vec", 0, 0);
    status_pair(status_cmd, status_word);
    repeat (3) send_cmd(status_cmd);
    wait_res_level(1);
    wr_ok(A_IRQ_MASK, 32'h1F);
    wr_ok(A_RES_THRESH, 32'd1);
    req.setup_then_access(1'b1, A_CMD, status_cmd);
    bus.rst_n <= 1'b0;
    @(posedge clk);
    req.idle(RESET_CYCLES - 1);
    bus.rst_n <= 1'b1;
    target.responses.delete();
    @(posedge clk);
    expect_that(irq === 1'b0, "irq high after reset");
    rd_value(A_FIFO_STATUS, value);
    expect_that(value == 32'h0100_0100, $sformatf("FIFO_STATUS %08h after reset", value));
    rd_value(A_IRQ_STATUS, value);
    expect_that(value == 32'h0000_0002, $sformatf("IRQ_STATUS %08h after reset", value));
    rd_value(A_IRQ_MASK, value);
    expect_that(value == 32'h0, "IRQ_MASK after reset");
    rd_value(A_RES_THRESH, value);
    expect_that(value == 32'h1, "RES_THRESH after reset");
    // A read cut by reset pops nothing: fill RES, cut a RES read, the words are gone anyway;
    // then the block works as after any reset.
    expected_words.push_back(status_word);
    send_cmd(status_cmd);
    drain_polled(1);
  endtask

  // Random idle and back-to-back traffic over the whole map; every response checked by the
  // register model, every result word against the model's STATUS word.
  task automatic case_random_traffic(int transfers);
    logic [31:0] status_cmd;
    logic [31:0] status_word;
    logic [31:0] value;
    logic [11:0] map[$];
    bit err;
    status_pair(status_cmd, status_word);
    map = '{
        A_ID,
        A_PARAMS0,
        A_PARAMS1,
        A_PARAMS2,
        A_PARAMS3,
        A_CMD,
        A_RES,
        A_FIFO_STATUS,
        A_ERR_COUNT,
        A_CORE_STATUS,
        A_IRQ_STATUS,
        A_IRQ_MASK,
        A_RES_THRESH,
        12'h014,
        12'h044
    };
    req.idle_max = 4;
    req.back_to_back_percent = 50;
    for (int i = 0; i < transfers; i++) begin
      automatic logic [11:0] addr = map[$urandom_range(map.size()-1, 0)];
      automatic int pick = $urandom_range(99, 0);
      if (pick < 8) addr = addr | 12'($urandom_range(3, 1));
      if (addr == A_CMD && pick < 70) begin
        automatic logic [3:0] strb = (pick < 60) ? 4'hF : 4'($urandom_range(15, 0));
        automatic
        logic [31:0]
        word = (pick < 30) ? status_cmd : 32'($urandom_range(
            32'h0FFF_FFFF, 0
        ));
        wr(addr, word, strb, err);
        if (!err && word == status_cmd) expected_words.push_back(status_word);
      end else if (addr == A_RES) begin
        rd(A_RES, value, err);
        if (!err) begin
          if (expected_words.size() == 0) tb_error("result word with none expected");
          else begin
            automatic logic [31:0] want = expected_words.pop_front();
            expect_that(value === want, $sformatf("result %08h, expected %08h", value, want));
            words_checked++;
          end
        end
      end else if (pick < 45) begin
        automatic logic [31:0] data = $urandom;
        if (addr == A_RES_THRESH && pick < 35) data = 32'($urandom_range(RES_DEPTH + 1, 0));
        wr(addr, data, 4'($urandom_range(15, 0)), err);
      end else begin
        rd(addr, value, err);
      end
    end
    $display("random traffic: %0d transfers, %0d STATUS words left to drain", transfers,
             expected_words.size());
    drain_polled(expected_words.size());
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=<case> given");
    if (!$value$plusargs("vec=%s", vec_dir)) vec_dir = ".";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    set_cfg(X_W, Y_W, NODES, W_W, M, L, K_MAX, TIMEOUT_CYC, LABEL_W, RUN_W);
    $display(
        "bench: X_W=%0d Y_W=%0d NODES=%0d W_W=%0d M=%0d L=%0d K_MAX=%0d TIMEOUT_CYC=%0d LABEL_W=%0d RUN_W=%0d CMD_DEPTH=%0d RES_DEPTH=%0d",
        X_W, Y_W, NODES, W_W, M, L, K_MAX, TIMEOUT_CYC, LABEL_W, RUN_W, CMD_DEPTH, RES_DEPTH);
    req = new(bus);
    regs =
        new(CMD_DEPTH, RES_DEPTH, X_W, Y_W, NODES, W_W, M, L, K_MAX, TIMEOUT_CYC, LABEL_W, RUN_W);
    target = new();
    words_checked = 0;
    recs_checked = 0;
    bus.rst_n = 1'b0;
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite = 1'b0;
    bus.paddr = '0;
    bus.pwdata = '0;
    bus.pstrb = '0;
    bus.pprot = '0;
    x_ready = 1'b1;
    y_valid = 1'b0;
    y_data = '0;
    lin_valid = 1'b0;
    lin_u = '0;
    lin_y = '0;
    fork
      cycle_loop();
    join_none
    // Reset from the random initial state.
    repeat (RESET_CYCLES) @(posedge clk);
    bus.rst_n <= 1'b1;
    @(posedge clk);
    case (test_name)
      "customer": case_customer();
      "quiet_irq": case_quiet_irq();
      "cmd_overflow": case_cmd_overflow(CMD_DEPTH + 4);
      "res_underflow": case_res_underflow();
      "err_saturate": case_err_saturate();
      "reg_access": case_reg_access();
      "thresh_levels": case_thresh_levels();
      "w1c_edge": case_w1c_edge();
      "reset_in_op": case_reset_in_op();
      "random_traffic": case_random_traffic(3000);
      default: $fatal(1, "unknown case %s", test_name);
    endcase
    req.idle(10);
    expect_that(expected_words.size() == 0, $sformatf(
                "%0d result words never read", expected_words.size()));
    expect_that(expected_recs.size() == 0, $sformatf(
                "%0d lin_chk records never came", expected_recs.size()));
    $display(
        "bench: %0d transfers (%0d accepted, %0d refused; %0d overflows, %0d underflows), %0d reads checked; the core took %0d words and gave %0d; %0d result words and %0d lin records checked, %0d cycles with irq, %0d cycles",
        req.transfers, regs.accepted, regs.refused, regs.ovf_events, regs.unf_events,
        regs.reads_checked, regs.core_cmds, regs.core_words, words_checked, recs_checked,
        regs.irq_cycles, cycle_now);
    if (error_count == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %0d errors", test_name, error_count);
    $finish;
  end

endmodule
