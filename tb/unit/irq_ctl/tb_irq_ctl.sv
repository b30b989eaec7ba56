// tb_irq_ctl: unit bench of irq_ctl. Drives the nine event sources, the lin_alarm level and the
// IRQ_MASK and IRQ_CLEAR strobes, and checks status, mask and irq in every cycle against a model
// written from doc/spec.rst ("irq_ctl"): sticky bits, write-one-to-clear losing to an event at the
// same edge, lin_alarm rise detection, irq registered one cycle after the event edge.
module tb_irq_ctl;
  import tb_unit_pkg::*;
  import twig_seq_pkg::IRQ_N;
  import twig_seq_pkg::IRQ_VERDICT;
  import twig_seq_pkg::IRQ_BANK_ERROR;
  import twig_seq_pkg::IRQ_LIN_ALARM;
  import twig_seq_pkg::IRQ_PERIOD_FAIL;
  import twig_seq_pkg::IRQ_OVERRUN;
  import twig_seq_pkg::IRQ_TRACE;
  import twig_seq_pkg::IRQ_ERROR;
  import twig_seq_pkg::IRQ_VALIDATE_DONE;
  import twig_seq_pkg::IRQ_RUN_DONE;

  localparam int WATCHDOG_CYC = 400_000;

  // ---------------------------------------------------------------- clock, reset, DUT
  tb_clk_rst_if #(.WATCHDOG_CYC(WATCHDOG_CYC)) cr ();
  logic clk;
  logic rst_n;
  assign clk   = cr.clk;
  assign rst_n = cr.rst_n;

  ctl_irq_if ctl_if ();
  irq_evt_if evt_if ();

  irq_ctl dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_if.irq_unit),
      .evt  (evt_if.irq_unit)
  );

  // ---------------------------------------------------------------- stimulus registers
  // One bit per source, in status-bit order; bit IRQ_LIN_ALARM is driven as the lin_alarm level.
  logic [IRQ_N-1:0] ev;
  logic lin_level;
  logic mask_wr;
  logic [IRQ_N-1:0] mask_bits;
  logic clr;
  logic [IRQ_N-1:0] clr_bits;

  assign evt_if.verdict_fail = ev[IRQ_VERDICT];
  assign evt_if.bank_error = ev[IRQ_BANK_ERROR];
  assign evt_if.period_fail = ev[IRQ_PERIOD_FAIL];
  assign evt_if.overrun = ev[IRQ_OVERRUN];
  assign evt_if.trace_kept = ev[IRQ_TRACE];
  assign evt_if.error_word = ev[IRQ_ERROR];
  assign evt_if.validate_done = ev[IRQ_VALIDATE_DONE];
  assign evt_if.run_done = ev[IRQ_RUN_DONE];
  assign evt_if.lin_alarm = lin_level;
  assign ctl_if.mask_wr = mask_wr;
  assign ctl_if.mask = mask_bits;
  assign ctl_if.clr = clr;
  assign ctl_if.clr_bits = clr_bits;

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  // ---------------------------------------------------------------- knobs
  string test_name;
  int ev_pct;  // per source and cycle, probability of an event strobe (random stimulus)
  int lin_flip_pct;  // per cycle, probability lin_alarm changes
  int mask_pct;  // per cycle, probability of an IRQ_MASK strobe
  int clr_pct;  // per cycle, probability of an IRQ_CLEAR strobe
  bit random_drive;  // the stimulus process drives random values every cycle
  bit lin_quiet;  // lin_alarm is held low (reset and the first cycle after it)

  logic d_lin;  // directed stimulus: the lin_alarm level

  // ---------------------------------------------------------------- reference model
  logic [IRQ_N-1:0] m_status;
  logic [IRQ_N-1:0] m_mask;
  logic m_lin_prev;
  bit m_fresh;  // first cycle after reset: outputs are the reset values
  int n_rise[IRQ_N];  // status bits set by an event, per source
  int n_irq_rise;
  int n_clr_kept;  // clears that lost to an event at the same edge
  int n_clr_done;
  int n_lin_rise;
  logic irq_prev;

  // Events of this cycle as irq_ctl must see them: the strobes, and lin_alarm high now and low
  // in the cycle before.
  function automatic logic [IRQ_N-1:0] events_now();
    logic [IRQ_N-1:0] vec;
    vec = ev;
    vec[IRQ_LIN_ALARM] = lin_level && !m_lin_prev;
    return vec;
  endfunction

  always @(posedge clk) begin : model
    logic [IRQ_N-1:0] evn;
    logic want_irq;
    if (!rst_n) begin
      m_status <= '0;
      m_mask <= '0;
      m_lin_prev <= 1'b0;
      m_fresh <= 1'b1;
    end else begin
      // Registered outputs of this cycle against the model state of this cycle.
      want_irq = |(m_status & m_mask);
      void'(check_known({ctl_if.irq, ctl_if.status_q, ctl_if.mask_q}, "irq_ctl outputs"));
      void'(check_eq(ctl_if.status_q, m_status, "status_q"));
      void'(check_eq(ctl_if.mask_q, m_mask, "mask_q"));
      void'(check_eq(ctl_if.irq, want_irq, "irq = OR(status AND mask) of the previous edge"));
      if (m_fresh) void'(check(ctl_if.irq === 1'b0, "irq not low out of reset"));
      if (ctl_if.irq && !irq_prev) n_irq_rise++;
      irq_prev <= ctl_if.irq;
      // The edge: events set, clears clear except where an event is at the same edge.
      evn = events_now();
      for (int b = 0; b < IRQ_N; b++) begin
        if (evn[b] && !m_status[b]) n_rise[b]++;
        if (clr && clr_bits[b] && m_status[b]) begin
          if (evn[b]) n_clr_kept++;
          else n_clr_done++;
        end
      end
      if (evn[IRQ_LIN_ALARM]) n_lin_rise++;
      m_status <= (m_status & ~(clr ? clr_bits : '0)) | evn;
      if (mask_wr) m_mask <= mask_bits;
      m_lin_prev <= lin_level;
      m_fresh <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- stimulus
  // Random stimulus: new values after every edge. Directed stimulus: drive_cycle sets the inputs
  // at the falling edge, so they hold for exactly one cycle.
  always @(posedge clk) begin : stimulus
    logic [IRQ_N-1:0] vec;
    if (random_drive) begin
      for (int b = 0; b < IRQ_N; b++) vec[b] = (rnd(0, 99) < ev_pct);
      ev <= vec;
      if (!rst_n || lin_quiet) lin_level <= 1'b0;
      else if (rnd(0, 99) < lin_flip_pct) lin_level <= !lin_level;
      mask_wr <= (rnd(0, 99) < mask_pct);
      mask_bits <= IRQ_N'($urandom());
      clr <= (rnd(0, 99) < clr_pct);
      // Clears name random bits, sometimes every bit.
      clr_bits <= (rnd(0, 3) == 0) ? '1 : IRQ_N'($urandom());
    end
  end

  // The outputs come from registers: change every input between the edges and look again.
  int n_probes;
  always @(posedge clk) begin : comb_probe
    logic [2*IRQ_N:0] outs_before;
    logic [IRQ_N-1:0] keep_ev;
    logic keep_lin;
    logic keep_mask_wr;
    logic keep_clr;
    if (rst_n) begin
      #2;
      outs_before = {ctl_if.irq, ctl_if.status_q, ctl_if.mask_q};
      keep_ev = ev;
      keep_lin = lin_level;
      keep_mask_wr = mask_wr;
      keep_clr = clr;
      ev = ~keep_ev;
      lin_level = !keep_lin;
      mask_wr = !keep_mask_wr;
      clr = !keep_clr;
      #1;
      if (outs_before !== {ctl_if.irq, ctl_if.status_q, ctl_if.mask_q})
        error("irq, status or mask follows an input in the same cycle");
      ev = keep_ev;
      lin_level = keep_lin;
      mask_wr = keep_mask_wr;
      clr = keep_clr;
      n_probes++;
    end
  end

  // ---------------------------------------------------------------- directed helpers
  // One cycle with the given strobes (lin_alarm at the level d_lin); returns at the edge that
  // ends it, so a check after #1 sees what that edge did.
  task automatic drive_cycle(logic [IRQ_N-1:0] events = '0, logic do_clr = 1'b0,
                             logic [IRQ_N-1:0] bits = '0, logic do_mask = 1'b0,
                             logic [IRQ_N-1:0] mask = '0);
    @(negedge clk);
    ev = events;
    lin_level = d_lin;
    clr = do_clr;
    clr_bits = do_clr ? bits : IRQ_N'($urandom());
    mask_wr = do_mask;
    mask_bits = do_mask ? mask : IRQ_N'($urandom());
    @(posedge clk);
  endtask

  task automatic idle(int cycles);
    if (random_drive) repeat (cycles) @(posedge clk);
    else repeat (cycles) drive_cycle();
  endtask

  task automatic apply_reset(int cycles);
    lin_quiet = 1'b1;
    d_lin = 1'b0;
    @(negedge clk);
    ev = '0;
    lin_level = 1'b0;
    clr = 1'b0;
    mask_wr = 1'b0;
    cr.reset(cycles);
    idle(2);
    lin_quiet = 1'b0;
  endtask

  // ---------------------------------------------------------------- tests
  task automatic t_reset_state();
    // Out of reset every source is masked: events set status, irq stays low.
    idle(5);
    void'(check(
        ctl_if.irq === 1'b0 && ctl_if.status_q === '0 && ctl_if.mask_q === '0, "reset values"
    ));
    d_lin = 1'b1;
    drive_cycle('1);
    idle(3);
    void'(check(ctl_if.status_q === '1, "events not recorded while masked"));
    d_lin = 1'b0;
    void'(check(ctl_if.irq === 1'b0, "irq high with every source masked"));
    // Reset in operation with status and mask set.
    drive_cycle('0, 1'b0, '0, 1'b1, '1);
    idle(2);
    void'(check(ctl_if.irq === 1'b1, "irq low with status and mask set"));
    apply_reset(2);
    void'(check(
        ctl_if.irq === 1'b0 && ctl_if.status_q === '0 && ctl_if.mask_q === '0, "reset in operation"
    ));
    idle(4);
  endtask

  task automatic t_sources();
    // Each source alone, masked in: status and irq from the cycle after the event.
    for (int b = 0; b < IRQ_N; b++) begin
      drive_cycle('0, 1'b0, '0, 1'b1, IRQ_N'(1) << b);
      idle(2);
      void'(check(ctl_if.irq === 1'b0, $sformatf("irq before the event of source %0d", b)));
      if (b == IRQ_LIN_ALARM) begin
        // lin_alarm high in this cycle, low in the one before: the rise is this cycle's.
        d_lin = 1'b1;
        drive_cycle();
      end else begin
        drive_cycle(IRQ_N'(1) << b);
      end
      #1;
      void'(check(
          ctl_if.irq === 1'b1 && ctl_if.status_q === IRQ_N'(1) << b,
          $sformatf(
              "source %0d: status bit and irq one cycle after the event", b)
      ));
      idle(3);
      // Other sources masked out: they set status only.
      drive_cycle(~(IRQ_N'(1) << b) & ~(IRQ_N'(1) << IRQ_LIN_ALARM));
      drive_cycle('0, 1'b1, IRQ_N'(1) << b);
      #1;
      void'(check(ctl_if.irq === 1'b0, $sformatf("irq after clearing source %0d", b)));
      void'(check(ctl_if.status_q[b] === 1'b0, $sformatf("status bit %0d not cleared", b)));
      drive_cycle('0, 1'b1, '1);
      d_lin = 1'b0;
      idle(2);
    end
  endtask

  task automatic t_w1c();
    drive_cycle('0, 1'b0, '0, 1'b1, '1);
    for (int b = 0; b < IRQ_N; b++) begin
      if (b == IRQ_LIN_ALARM) continue;
      // A clear at the edge of a new event: the bit stays set.
      drive_cycle(IRQ_N'(1) << b);
      drive_cycle(IRQ_N'(1) << b, 1'b1, IRQ_N'(1) << b);
      #1;
      void'(check(
          ctl_if.status_q[b] === 1'b1 && ctl_if.irq === 1'b1,
          $sformatf(
              "bit %0d cleared at the edge of its own event", b)
      ));
      // A clear with an event of another source: this bit clears, the other sets.
      drive_cycle(IRQ_N'(1) << ((b + 1) % IRQ_N), 1'b1, IRQ_N'(1) << b);
      #1;
      void'(check(ctl_if.status_q[b] === 1'b0, $sformatf("bit %0d not cleared", b)));
      // A clear of a bit that is not set, with the event in the same cycle: set.
      drive_cycle('0, 1'b1, '1);
      drive_cycle(IRQ_N'(1) << b, 1'b1, IRQ_N'(1) << b);
      #1;
      void'(check(
          ctl_if.status_q === IRQ_N'(1) << b, $sformatf("event with a clear of a clear bit %0d", b)
      ));
      drive_cycle('0, 1'b1, '1);
    end
    // lin_alarm rising at the edge of its clear.
    drive_cycle('0, 1'b0, '0);
    d_lin = 1'b1;
    drive_cycle('0, 1'b1, IRQ_N'(1) << IRQ_LIN_ALARM);
    #1;
    void'(check(ctl_if.status_q[IRQ_LIN_ALARM] === 1'b1, "lin_alarm rise lost to its clear"));
    // Held high: no second rise, so a clear now clears it.
    drive_cycle('0, 1'b1, IRQ_N'(1) << IRQ_LIN_ALARM);
    #1;
    void'(check(ctl_if.status_q[IRQ_LIN_ALARM] === 1'b0, "a held lin_alarm counted again"));
    d_lin = 1'b0;
    idle(3);
  endtask

  task automatic t_lin_alarm();
    int rises;
    drive_cycle('0, 1'b0, '0, 1'b1, IRQ_N'(1) << IRQ_LIN_ALARM);
    rises = n_lin_rise;
    // Held high for many cycles: one event.
    d_lin = 1'b1;
    idle(40);
    void'(check(n_lin_rise == rises + 1, "lin_alarm held high seen as more than one rise"));
    drive_cycle('0, 1'b1, '1);
    idle(20);
    void'(check(ctl_if.status_q === '0 && ctl_if.irq === 1'b0, "lin_alarm level, not its rise"));
    // Falls: no event; one-cycle pulses: one event each.
    d_lin = 1'b0;
    idle(5);
    void'(check(ctl_if.status_q === '0, "lin_alarm fall seen as an event"));
    for (int i = 0; i < 10; i++) begin
      d_lin = 1'b1;
      drive_cycle();
      d_lin = 1'b0;
      idle(1 + (i % 3));
      drive_cycle('0, 1'b1, '1);
    end
    void'(check(n_lin_rise == rises + 11, "lin_alarm pulses not counted one rise each"));
  endtask

  task automatic t_mask();
    // The mask replaces at the end of its strobe cycle; irq follows in the next.
    d_lin = 1'b1;
    drive_cycle('1);
    d_lin = 1'b0;
    idle(2);
    for (int b = 0; b < IRQ_N; b++) begin
      drive_cycle('0, 1'b0, '0, 1'b1, IRQ_N'(1) << b);
      #1;
      void'(check(
          ctl_if.irq === 1'b1 && ctl_if.mask_q === IRQ_N'(1) << b,
          $sformatf(
              "irq one cycle after masking in bit %0d", b)
      ));
    end
    drive_cycle('0, 1'b0, '0, 1'b1, '0);
    #1;
    void'(check(ctl_if.irq === 1'b0, "irq one cycle after masking every bit out"));
    // Status kept while masked out; mask and clear at the same edge.
    drive_cycle('0, 1'b1, 9'h0F0, 1'b1, 9'h0FF);
    #1;
    void'(check(ctl_if.status_q === 9'h10F && ctl_if.irq === 1'b1, "clear and mask at one edge"));
    drive_cycle('0, 1'b1, 9'h00F, 1'b1, 9'h1FF);
    #1;
    void'(check(ctl_if.irq === 1'b1, "status bit 8 masked in"));
    drive_cycle('0, 1'b1, '1, 1'b1, '1);
    #1;
    void'(check(ctl_if.irq === 1'b0, "irq after clearing every bit"));
  endtask

  task automatic t_random(int cycles);
    random_drive = 1'b1;
    for (int round = 0; round < 10; round++) begin
      ev_pct = rnd(0, 20);
      lin_flip_pct = rnd(0, 30);
      mask_pct = rnd(0, 20);
      clr_pct = rnd(0, 40);
      idle(cycles / 10);
      if (round % 3 == 2) begin
        random_drive = 1'b0;
        apply_reset(rnd(1, 4));
        random_drive = 1'b1;
      end
    end
    random_drive = 1'b0;
    idle(4);
    $display("status rises per source: %p, irq rises %0d, clears %0d, clears kept by an event %0d",
             n_rise, n_irq_rise, n_clr_done, n_clr_kept);
    for (int b = 0; b < IRQ_N; b++)
      void'(check(n_rise[b] > 0, $sformatf("source %0d never raised its bit", b)));
    void'(check(n_clr_kept > 0, "no clear at the edge of an event"));
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    int cycles;
    ev = '0;
    lin_level = 1'b0;
    mask_wr = 1'b0;
    mask_bits = '0;
    clr = 1'b0;
    clr_bits = '0;
    d_lin = 1'b0;
    random_drive = 1'b0;
    lin_quiet = 1'b1;
    ev_pct = 5;
    lin_flip_pct = 5;
    mask_pct = 5;
    clr_pct = 10;
    n_probes = 0;
    irq_prev = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) fatal_error("no +test=<name>");
    test_start(test_name);
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    cr.wait_cycles(4);
    cr.rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    lin_quiet = 1'b0;
    case (test_name)
      "reset_state": t_reset_state();
      "sources": t_sources();
      "w1c": t_w1c();
      "lin_alarm": t_lin_alarm();
      "mask": t_mask();
      "random": t_random(cycles);
      default: fatal_error($sformatf("unknown test %s", test_name));
    endcase
    idle(4);
    $display("%0d same-cycle independence probes", n_probes);
    test_finish(20);
  end
endmodule
